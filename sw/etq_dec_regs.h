/* Etamine-QCS decoder register map */

#ifndef ETQ_DEC_REGS_H
#define ETQ_DEC_REGS_H

/* Block identity */
#define ETQ_DEC_BLOCK_ID      0x45545144u
#define ETQ_DEC_BLOCK_VERSION 0x11u

/* Limits of every build */
#define ETQ_DEC_MAX_DATA      64u
#define ETQ_DEC_OUT_DEPTH     8u
#define ETQ_DEC_ROUND_SLOTS   4u

/* Global registers */
#define ETQ_DEC_ID            0x00000u
#define ETQ_DEC_BUILD         0x00004u
#define ETQ_DEC_CTRL          0x00008u
#define ETQ_DEC_STATUS        0x0000Cu
#define ETQ_DEC_ERROR         0x00010u
#define ETQ_DEC_IRQ_ENABLE    0x00014u
#define ETQ_DEC_CONFIG        0x00018u
#define ETQ_DEC_N_ROUNDS      0x0001Cu
#define ETQ_DEC_ROUND_TIMEOUT 0x00020u
#define ETQ_DEC_DECODE_LIMIT  0x00024u
#define ETQ_DEC_ROUNDS        0x00028u
#define ETQ_DEC_SESSION       0x0002Cu
#define ETQ_DEC_COUNT_BASE    0x00040u
#define ETQ_DEC_COUNT(k)      (ETQ_DEC_COUNT_BASE + 4u * (unsigned)(k))
#define ETQ_DEC_FRAME_X_BASE  0x00080u
#define ETQ_DEC_FRAME_X(w)    (ETQ_DEC_FRAME_X_BASE + 4u * (unsigned)(w))
#define ETQ_DEC_FRAME_Z_BASE  0x00090u
#define ETQ_DEC_FRAME_Z(w)    (ETQ_DEC_FRAME_Z_BASE + 4u * (unsigned)(w))
#define ETQ_DEC_FRAME_WORDS   2u

/* BUILD fields */
#define ETQ_DEC_BUILD_D_SHIFT       0u
#define ETQ_DEC_BUILD_D_MASK        0x000000FFu
#define ETQ_DEC_BUILD_N_SRC_SHIFT   8u
#define ETQ_DEC_BUILD_N_SRC_MASK    0x0000FF00u
#define ETQ_DEC_BUILD_N_SLOTS_SHIFT 16u
#define ETQ_DEC_BUILD_N_SLOTS_MASK  0x00FF0000u
#define ETQ_DEC_BUILD_VERSION_SHIFT 24u
#define ETQ_DEC_BUILD_VERSION_MASK  0xFF000000u
#define ETQ_DEC_BUILD_MINOR_SHIFT   24u
#define ETQ_DEC_BUILD_MINOR_MASK    0x0F000000u
#define ETQ_DEC_BUILD_MAJOR_SHIFT   28u
#define ETQ_DEC_BUILD_MAJOR_MASK    0xF0000000u

/* CTRL and STATUS bits */
#define ETQ_DEC_CTRL_START          (1u << 0)
#define ETQ_DEC_CTRL_STOP           (1u << 1)
#define ETQ_DEC_STATUS_RUNNING      (1u << 0)
#define ETQ_DEC_STATUS_STOPPING     (1u << 1)
#define ETQ_DEC_STATUS_X_BUSY       (1u << 2)
#define ETQ_DEC_STATUS_Z_BUSY       (1u << 3)
#define ETQ_DEC_STATUS_OUTCOME_VALID (1u << 4)
#define ETQ_DEC_STATUS_OUTCOME      (1u << 5)

/* Sticky error bit numbers, also the IRQ_ENABLE bits */
#define ETQ_DEC_ERR_STALE_BIT     0u
#define ETQ_DEC_ERR_EARLY_BIT     1u
#define ETQ_DEC_ERR_DUPLICATE_BIT 2u
#define ETQ_DEC_ERR_TIMEOUT_BIT   3u
#define ETQ_DEC_ERR_BACKLOG_BIT   4u
#define ETQ_DEC_ERR_OVERRUN_BIT   5u
#define ETQ_DEC_ERR_DROP_BIT      6u
#define ETQ_DEC_ERR_END_BIT       7u
#define ETQ_DEC_ERR_BITS          8u

/* Sticky error masks */
#define ETQ_DEC_ERR_STALE     (1u << ETQ_DEC_ERR_STALE_BIT)
#define ETQ_DEC_ERR_EARLY     (1u << ETQ_DEC_ERR_EARLY_BIT)
#define ETQ_DEC_ERR_DUPLICATE (1u << ETQ_DEC_ERR_DUPLICATE_BIT)
#define ETQ_DEC_ERR_TIMEOUT   (1u << ETQ_DEC_ERR_TIMEOUT_BIT)
#define ETQ_DEC_ERR_BACKLOG   (1u << ETQ_DEC_ERR_BACKLOG_BIT)
#define ETQ_DEC_ERR_OVERRUN   (1u << ETQ_DEC_ERR_OVERRUN_BIT)
#define ETQ_DEC_ERR_DROP      (1u << ETQ_DEC_ERR_DROP_BIT)
#define ETQ_DEC_ERR_END       (1u << ETQ_DEC_ERR_END_BIT)
#define ETQ_DEC_ERR_ALL       ((1u << ETQ_DEC_ERR_BITS) - 1u)

/* Counter indices for ETQ_DEC_COUNT(k) */
#define ETQ_DEC_COUNT_STALE     0u
#define ETQ_DEC_COUNT_EARLY     1u
#define ETQ_DEC_COUNT_DUPLICATE 2u
#define ETQ_DEC_COUNT_MISSING   3u
#define ETQ_DEC_COUNT_OVERRUN   4u
#define ETQ_DEC_COUNT_DROP      5u
#define ETQ_DEC_COUNT_DECODES   6u
#define ETQ_DEC_COUNTERS        7u

/* Settings fields */
#define ETQ_DEC_CONFIG_BASIS_Z      (1u << 0)
#define ETQ_DEC_N_ROUNDS_MASK       0x00FFFFFFu
#define ETQ_DEC_ROUND_TIMEOUT_MASK  0x00FFFFFFu
#define ETQ_DEC_DECODE_LIMIT_MASK   0x0000FFFFu

/* Qubit map entry of code qubit q */
#define ETQ_DEC_MAP_BASE            0x01000u
#define ETQ_DEC_MAP(q)              (ETQ_DEC_MAP_BASE + 4u * (unsigned)(q))
#define ETQ_DEC_MAP_SEQ_SHIFT       0u
#define ETQ_DEC_MAP_SEQ_MASK        0x0000FFFFu
#define ETQ_DEC_MAP_SLOT_SHIFT      16u
#define ETQ_DEC_MAP_SLOT_MASK       0x000F0000u
#define ETQ_DEC_MAP_SOURCE_SHIFT    20u
#define ETQ_DEC_MAP_SOURCE_MASK     0x00700000u
#define ETQ_DEC_MAP_MAPPED          (1u << 31)
#define ETQ_DEC_MAP_ENTRY(source, slot, seq) \
  (ETQ_DEC_MAP_MAPPED | \
   (((unsigned)(source) << ETQ_DEC_MAP_SOURCE_SHIFT) & ETQ_DEC_MAP_SOURCE_MASK) | \
   (((unsigned)(slot) << ETQ_DEC_MAP_SLOT_SHIFT) & ETQ_DEC_MAP_SLOT_MASK) | \
   (((unsigned)(seq) << ETQ_DEC_MAP_SEQ_SHIFT) & ETQ_DEC_MAP_SEQ_MASK))

/* Map index of a code qubit, with n_data = D*D and n_stab = (D*D - 1)/2 */
#define ETQ_DEC_MAP_DATA(q)                  ((unsigned)(q))
#define ETQ_DEC_MAP_X_STAB(n_data, k)        ((unsigned)(n_data) + (unsigned)(k))
#define ETQ_DEC_MAP_Z_STAB(n_data, n_stab, k) \
  ((unsigned)(n_data) + (unsigned)(n_stab) + (unsigned)(k))

/* Output record, 128 bits, as four 32-bit words with bits 31:0 first */
#define ETQ_DEC_REC_WORDS           4u
#define ETQ_DEC_REC_KIND_MASK       0x00000003u
#define ETQ_DEC_REC_KIND_COMMIT     1u
#define ETQ_DEC_REC_KIND_END        2u

/* Commit record word 0 */
#define ETQ_DEC_COMMIT_TYPE_Z       (1u << 2)
#define ETQ_DEC_COMMIT_OVERRUN      (1u << 3)
#define ETQ_DEC_COMMIT_LOGICAL_FLIP (1u << 4)
#define ETQ_DEC_COMMIT_LAST         (1u << 5)
#define ETQ_DEC_COMMIT_FIRST_SHIFT  8u
#define ETQ_DEC_COMMIT_FIRST_MASK   0xFFFFFF00u

/* Commit record word 1; words 2 and 3 hold the flips of data qubits 0 to 63 */
#define ETQ_DEC_COMMIT_LAST_ROUND_MASK 0x00FFFFFFu
#define ETQ_DEC_COMMIT_SESSION_SHIFT   24u
#define ETQ_DEC_COMMIT_SESSION_MASK    0xFF000000u

/* End record word 0 */
#define ETQ_DEC_END_OUTCOME_VALID   (1u << 2)
#define ETQ_DEC_END_OUTCOME         (1u << 3)
#define ETQ_DEC_END_DATA_PARITY     (1u << 4)
#define ETQ_DEC_END_FRAME_PARITY    (1u << 5)
#define ETQ_DEC_END_BASIS_Z         (1u << 6)
#define ETQ_DEC_END_ROUNDS_SHIFT    8u
#define ETQ_DEC_END_ROUNDS_MASK     0xFFFFFF00u

/* End record word 1 */
#define ETQ_DEC_END_FLAGS_MASK      0x0000FFFFu
#define ETQ_DEC_END_SESSION_SHIFT   16u
#define ETQ_DEC_END_SESSION_MASK    0x00FF0000u

/* Session flags of the end record */
#define ETQ_DEC_FLAG_STALE          (1u << 0)
#define ETQ_DEC_FLAG_EARLY          (1u << 1)
#define ETQ_DEC_FLAG_DUPLICATE      (1u << 2)
#define ETQ_DEC_FLAG_MISSING        (1u << 3)
#define ETQ_DEC_FLAG_TIMEOUT        (1u << 4)
#define ETQ_DEC_FLAG_BACKLOG        (1u << 5)
#define ETQ_DEC_FLAG_OVERRUN        (1u << 6)
#define ETQ_DEC_FLAG_STOPPED        (1u << 7)
#define ETQ_DEC_FLAG_DROP           (1u << 8)

#endif /* ETQ_DEC_REGS_H */
