/* Etamine-QCS register map */

#ifndef ETQ_REGS_H
#define ETQ_REGS_H

/* Block identity */
#define ETQ_BLOCK_ID      0x45545143u
#define ETQ_BLOCK_VERSION 0x11u

/* Build limits */
#define ETQ_SAMPLES_PER_WORD  8u
#define ETQ_MAX_TONES         16u
#define ETQ_MAX_DRIVE         16u
#define ETQ_MAX_QUEUES        32u
#define ETQ_QUEUE_DEPTH       256u
#define ETQ_TABLE_ENTRIES     64u
#define ETQ_WAVES             16u
#define ETQ_ENV_SAMPLES       4096u

/* Timing rules in words */
#define ETQ_LEAD              16u
#define ETQ_AHEAD             8u
#define ETQ_FEEDBACK_LATENCY  32u
#define ETQ_RESUME_DISTANCE   36u
#define ETQ_STOP_DRAIN        64u

/* Global registers */
#define ETQ_ID         0x00000u
#define ETQ_BUILD      0x00004u
#define ETQ_CTRL       0x00008u
#define ETQ_STATUS     0x0000Cu
#define ETQ_ERROR      0x00010u
#define ETQ_IRQ_ENABLE 0x00014u
#define ETQ_TIME_LO    0x00018u
#define ETQ_TIME_HI    0x0001Cu
#define ETQ_COUNT_BASE 0x00020u
#define ETQ_COUNT(k)   (ETQ_COUNT_BASE + 4u * (unsigned)(k))

/* BUILD fields */
#define ETQ_BUILD_N_LINES_SHIFT        0u
#define ETQ_BUILD_N_LINES_MASK         0x000000FFu
#define ETQ_BUILD_TONES_PER_LINE_SHIFT 8u
#define ETQ_BUILD_TONES_PER_LINE_MASK  0x0000FF00u
#define ETQ_BUILD_N_DRIVE_SHIFT        16u
#define ETQ_BUILD_N_DRIVE_MASK         0x00FF0000u
#define ETQ_BUILD_VERSION_SHIFT        24u
#define ETQ_BUILD_VERSION_MASK         0xFF000000u
#define ETQ_BUILD_MINOR_SHIFT          24u
#define ETQ_BUILD_MINOR_MASK           0x0F000000u
#define ETQ_BUILD_MAJOR_SHIFT          28u
#define ETQ_BUILD_MAJOR_MASK           0xF0000000u

/* CTRL and STATUS bits */
#define ETQ_CTRL_START        (1u << 0)
#define ETQ_CTRL_STOP         (1u << 1)
#define ETQ_STATUS_RUNNING    (1u << 0)
#define ETQ_STATUS_STOPPING   (1u << 1)
#define ETQ_STATUS_START_HELD (1u << 2)

/* Sticky error bit numbers, also the IRQ_ENABLE bits */
#define ETQ_ERR_LATE_BIT       0u
#define ETQ_ERR_ILLEGAL_BIT    1u
#define ETQ_ERR_QUEUE_FULL_BIT 2u
#define ETQ_ERR_TIMEOUT_BIT    3u
#define ETQ_ERR_OVERLAP_BIT    4u
#define ETQ_ERR_COLLISION_BIT  5u
#define ETQ_ERR_DROP_BIT       6u
#define ETQ_ERR_ADC_GAP_BIT    7u
#define ETQ_ERR_DAC_STALL_BIT  8u
#define ETQ_ERR_BITS           9u

/* Sticky error masks */
#define ETQ_ERR_LATE       (1u << ETQ_ERR_LATE_BIT)
#define ETQ_ERR_ILLEGAL    (1u << ETQ_ERR_ILLEGAL_BIT)
#define ETQ_ERR_QUEUE_FULL (1u << ETQ_ERR_QUEUE_FULL_BIT)
#define ETQ_ERR_TIMEOUT    (1u << ETQ_ERR_TIMEOUT_BIT)
#define ETQ_ERR_OVERLAP    (1u << ETQ_ERR_OVERLAP_BIT)
#define ETQ_ERR_COLLISION  (1u << ETQ_ERR_COLLISION_BIT)
#define ETQ_ERR_DROP       (1u << ETQ_ERR_DROP_BIT)
#define ETQ_ERR_ADC_GAP    (1u << ETQ_ERR_ADC_GAP_BIT)
#define ETQ_ERR_DAC_STALL  (1u << ETQ_ERR_DAC_STALL_BIT)
#define ETQ_ERR_ALL        ((1u << ETQ_ERR_BITS) - 1u)

/* Counter indices for ETQ_COUNT(k) */
#define ETQ_COUNT_LATE      0u
#define ETQ_COUNT_TIMEOUT   1u
#define ETQ_COUNT_DROP      2u
#define ETQ_COUNT_COLLISION 3u
#define ETQ_COUNT_OVERLAP   4u
#define ETQ_COUNT_ILLEGAL   5u
#define ETQ_COUNT_ADC_GAP   6u
#define ETQ_COUNT_DAC_STALL 7u
#define ETQ_COUNTERS        8u

/* Discriminator settings of tone t */
#define ETQ_DISC_BASE         0x01000u
#define ETQ_DISC_STRIDE       0x20u
#define ETQ_DISC(t)           (ETQ_DISC_BASE + ETQ_DISC_STRIDE * (unsigned)(t))
#define ETQ_DISC_SHIFT_OFF    0x00u
#define ETQ_DISC_COEF_A_OFF   0x04u
#define ETQ_DISC_COEF_B_OFF   0x08u
#define ETQ_DISC_THR0_LO_OFF  0x0Cu
#define ETQ_DISC_THR0_HI_OFF  0x10u
#define ETQ_DISC_THR1_LO_OFF  0x14u
#define ETQ_DISC_THR1_HI_OFF  0x18u
#define ETQ_DISC_COMMIT_OFF   0x1Cu
#define ETQ_DISC_SHIFT(t)     (ETQ_DISC(t) + ETQ_DISC_SHIFT_OFF)
#define ETQ_DISC_COEF_A(t)    (ETQ_DISC(t) + ETQ_DISC_COEF_A_OFF)
#define ETQ_DISC_COEF_B(t)    (ETQ_DISC(t) + ETQ_DISC_COEF_B_OFF)
#define ETQ_DISC_THR0_LO(t)   (ETQ_DISC(t) + ETQ_DISC_THR0_LO_OFF)
#define ETQ_DISC_THR0_HI(t)   (ETQ_DISC(t) + ETQ_DISC_THR0_HI_OFF)
#define ETQ_DISC_THR1_LO(t)   (ETQ_DISC(t) + ETQ_DISC_THR1_LO_OFF)
#define ETQ_DISC_THR1_HI(t)   (ETQ_DISC(t) + ETQ_DISC_THR1_HI_OFF)
#define ETQ_DISC_COMMIT(t)    (ETQ_DISC(t) + ETQ_DISC_COMMIT_OFF)
#define ETQ_DISC_SHIFT_MASK   0x1Fu
#define ETQ_DISC_SHIFT_MAX    24u
#define ETQ_DISC_COEF_MASK    0x3FFFFu
#define ETQ_DISC_THR_HI_MASK  0xFFFFu

/* Branch table shadow entry */
#define ETQ_TBL_SHADOW             0x02000u
#define ETQ_TBL_MASK_OFF           0x00u
#define ETQ_TBL_VALUE_OFF          0x04u
#define ETQ_TBL_ACT_ENABLE_OFF     0x08u
#define ETQ_TBL_ACT_WAVE_LO_OFF    0x0Cu
#define ETQ_TBL_ACT_WAVE_HI_OFF    0x10u
#define ETQ_TBL_ENABLE_OFF         0x14u
#define ETQ_TBL_MASK               (ETQ_TBL_SHADOW + ETQ_TBL_MASK_OFF)
#define ETQ_TBL_VALUE              (ETQ_TBL_SHADOW + ETQ_TBL_VALUE_OFF)
#define ETQ_TBL_ACT_ENABLE         (ETQ_TBL_SHADOW + ETQ_TBL_ACT_ENABLE_OFF)
#define ETQ_TBL_ACT_WAVE_LO        (ETQ_TBL_SHADOW + ETQ_TBL_ACT_WAVE_LO_OFF)
#define ETQ_TBL_ACT_WAVE_HI        (ETQ_TBL_SHADOW + ETQ_TBL_ACT_WAVE_HI_OFF)
#define ETQ_TBL_ENABLE             (ETQ_TBL_SHADOW + ETQ_TBL_ENABLE_OFF)
#define ETQ_TBL_COMMIT             0x02018u
#define ETQ_TBL_COMMIT_ENTRY_MASK  0x3Fu
#define ETQ_TBL_ACT_ENABLE_MASK    0xFFFFu
#define ETQ_TBL_ENABLE_BIT         (1u << 0)

/* Waveform index of channel c in TBL_ACT_WAVE_LO (c < 8) or _HI */
#define ETQ_TBL_ACT_WAVE_OFF(c)    ((c) < 8u ? ETQ_TBL_ACT_WAVE_LO_OFF : ETQ_TBL_ACT_WAVE_HI_OFF)
#define ETQ_TBL_ACT_WAVE_SHIFT(c)  (4u * ((unsigned)(c) & 7u))
#define ETQ_TBL_ACT_WAVE_MASK(c)   (0xFu << ETQ_TBL_ACT_WAVE_SHIFT(c))

/* Live entry e, read only, fields at the shadow offsets */
#define ETQ_TBL_LIVE_BASE          0x02800u
#define ETQ_TBL_STRIDE             0x20u
#define ETQ_TBL_LIVE(e)            (ETQ_TBL_LIVE_BASE + ETQ_TBL_STRIDE * (unsigned)(e))
#define ETQ_TBL_LIVE_REG(e, off)   (ETQ_TBL_LIVE(e) + (off))

/* Result vector bits of tone t */
#define ETQ_RV_STATE(t)            (1u << (unsigned)(t))
#define ETQ_RV_LEAK(t)             (1u << (16u + (unsigned)(t)))

/* Instruction queues: tone t owns queue t, drive channel d queue 16 + d */
#define ETQ_QUEUE_BASE             0x04000u
#define ETQ_QUEUE_STRIDE           0x20u
#define ETQ_DRIVE_QUEUE_FIRST      16u
#define ETQ_QUEUE_OF_TONE(t)       ((unsigned)(t))
#define ETQ_QUEUE_OF_DRIVE(d)      (ETQ_DRIVE_QUEUE_FIRST + (unsigned)(d))
#define ETQ_QUEUE(q)               (ETQ_QUEUE_BASE + ETQ_QUEUE_STRIDE * (unsigned)(q))
#define ETQ_QUEUE_PUSH0_OFF        0x00u
#define ETQ_QUEUE_PUSH1_OFF        0x04u
#define ETQ_QUEUE_PUSH2_OFF        0x08u
#define ETQ_QUEUE_PUSH3_OFF        0x0Cu
#define ETQ_QUEUE_LEVEL_OFF        0x10u
#define ETQ_QUEUE_CLEAR_OFF        0x14u
#define ETQ_QUEUE_PUSH(q, w)       (ETQ_QUEUE(q) + 4u * (unsigned)(w))
#define ETQ_QUEUE_LEVEL(q)         (ETQ_QUEUE(q) + ETQ_QUEUE_LEVEL_OFF)
#define ETQ_QUEUE_CLEAR(q)         (ETQ_QUEUE(q) + ETQ_QUEUE_CLEAR_OFF)
#define ETQ_QUEUE_LEVEL_MASK       0x1FFu
#define ETQ_QUEUE_CLEAR_BIT        (1u << 0)

/* Waveform w of drive channel d */
#define ETQ_WAVE_BASE              0x06000u
#define ETQ_WAVE_STRIDE            0x40u
#define ETQ_WAVE(d, w)             (ETQ_WAVE_BASE + ETQ_WAVE_STRIDE * (unsigned)(d) + 4u * (unsigned)(w))
#define ETQ_WAVE_START_SHIFT       0u
#define ETQ_WAVE_START_MASK        0x000000FFu
#define ETQ_WAVE_LEN_M1_SHIFT      16u
#define ETQ_WAVE_LEN_M1_MASK       0x0FFF0000u
#define ETQ_WAVE_START_UNIT        16u
#define ETQ_WAVE_VALUE(start, length) \
  ((((unsigned)(start) << ETQ_WAVE_START_SHIFT) & ETQ_WAVE_START_MASK) | \
   ((((unsigned)(length) - 1u) << ETQ_WAVE_LEN_M1_SHIFT) & ETQ_WAVE_LEN_M1_MASK))

/* Envelope sample k of drive channel d, written in aligned groups of eight */
#define ETQ_ENV_BASE               0x80000u
#define ETQ_ENV_STRIDE             0x4000u
#define ETQ_ENV(d, k)              (ETQ_ENV_BASE + ETQ_ENV_STRIDE * (unsigned)(d) + 4u * (unsigned)(k))
#define ETQ_ENV_GROUP              8u
#define ETQ_ENV_EI_SHIFT           0u
#define ETQ_ENV_EI_MASK            0x0000FFFFu
#define ETQ_ENV_EQ_SHIFT           16u
#define ETQ_ENV_EQ_MASK            0xFFFF0000u
#define ETQ_ENV_SAMPLE(ei, eq) \
  (((unsigned)(ei) & 0xFFFFu) | (((unsigned)(eq) & 0xFFFFu) << ETQ_ENV_EQ_SHIFT))

/* Opcodes */
#define ETQ_OP_PLAY                0x01u
#define ETQ_OP_WINDOW              0x02u
#define ETQ_OP_SET_FREQ            0x03u
#define ETQ_OP_SET_PHASE           0x04u
#define ETQ_OP_WAIT_BRANCH         0x05u

/* Instruction as four push words: sample low, sample high, control, argument */
#define ETQ_INSTR_WORDS            4u
#define ETQ_INSTR_SAMPLE_LO(s)     ((unsigned)((s) & 0xFFFFFFFFu))
#define ETQ_INSTR_SAMPLE_HI(s)     ((unsigned)(((s) >> 32) & 0xFFFFFFFFu))
#define ETQ_INSTR_OPCODE_SHIFT     0u
#define ETQ_INSTR_OPCODE_MASK      0x000000FFu
#define ETQ_INSTR_SKIP_SHIFT       8u
#define ETQ_INSTR_SKIP_MASK        0x0000FF00u
#define ETQ_INSTR_TONE_MASK_SHIFT  16u
#define ETQ_INSTR_TONE_MASK_MASK   0xFFFF0000u
#define ETQ_INSTR_CONTROL(opcode, skip, tone_mask) \
  ((((unsigned)(opcode) << ETQ_INSTR_OPCODE_SHIFT) & ETQ_INSTR_OPCODE_MASK) | \
   (((unsigned)(skip) << ETQ_INSTR_SKIP_SHIFT) & ETQ_INSTR_SKIP_MASK) | \
   (((unsigned)(tone_mask) << ETQ_INSTR_TONE_MASK_SHIFT) & ETQ_INSTR_TONE_MASK_MASK))

/* Argument fields */
#define ETQ_ARG_WAVE_MASK          0x0000000Fu
#define ETQ_ARG_WINDOW_LEN_M1_MASK 0x0000FFFFu
#define ETQ_ARG_WAIT_FIRST_SHIFT   0u
#define ETQ_ARG_WAIT_FIRST_MASK    0x0000003Fu
#define ETQ_ARG_WAIT_LAST_SHIFT    8u
#define ETQ_ARG_WAIT_LAST_MASK     0x00003F00u
#define ETQ_ARG_WAIT_TIMEOUT_SHIFT 16u
#define ETQ_ARG_WAIT_TIMEOUT_MASK  0xFFFF0000u
#define ETQ_ARG_WAIT(first, last, timeout) \
  ((((unsigned)(first) << ETQ_ARG_WAIT_FIRST_SHIFT) & ETQ_ARG_WAIT_FIRST_MASK) | \
   (((unsigned)(last) << ETQ_ARG_WAIT_LAST_SHIFT) & ETQ_ARG_WAIT_LAST_MASK) | \
   (((unsigned)(timeout) << ETQ_ARG_WAIT_TIMEOUT_SHIFT) & ETQ_ARG_WAIT_TIMEOUT_MASK))

/* Result record, 128 bits, as four 32-bit words with bits 31:0 first */
#define ETQ_REC_WORDS              4u
#define ETQ_REC_BYTES              16u
#define ETQ_REC_I_LSB              0u
#define ETQ_REC_Q_LSB              48u
#define ETQ_REC_IQ_BITS            48u

/* Fields of record word 3, bits 127:96 */
#define ETQ_REC_SEQ_SHIFT          0u
#define ETQ_REC_SEQ_MASK           0x0000FFFFu
#define ETQ_REC_TONE_SHIFT         16u
#define ETQ_REC_TONE_MASK          0x000F0000u
#define ETQ_REC_STATE              (1u << 20)
#define ETQ_REC_LEAK               (1u << 21)
#define ETQ_REC_TRUNCATED          (1u << 22)
#define ETQ_REC_ABORTED            (1u << 23)

#endif /* ETQ_REGS_H */
