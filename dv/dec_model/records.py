"""Input and output records."""

from dataclasses import dataclass

from . import regmap as rm

RECORD_BITS = 128
FLIPS_LSB = 64


@dataclass(frozen=True)
class CommitRecord:
    stab_type: int
    overrun: int
    logical_flip: int
    last: int
    first_round: int
    last_round: int
    session: int
    flips: int

    def pack(self):
        return (rm.KIND_COMMIT
                | (self.stab_type & 1) << 2
                | (self.overrun & 1) << 3
                | (self.logical_flip & 1) << 4
                | (self.last & 1) << 5
                | (self.first_round & rm.ROUND_MASK) << 8
                | (self.last_round & rm.ROUND_MASK) << 32
                | (self.session & 0xFF) << 56
                | (self.flips & ((1 << 64) - 1)) << FLIPS_LSB)


@dataclass(frozen=True)
class EndRecord:
    outcome_valid: int
    outcome: int
    data_parity: int
    frame_parity: int
    basis: int
    rounds: int
    flags: int
    session: int

    def pack(self):
        return (rm.KIND_END
                | (self.outcome_valid & 1) << 2
                | (self.outcome & 1) << 3
                | (self.data_parity & 1) << 4
                | (self.frame_parity & 1) << 5
                | (self.basis & 1) << 6
                | (self.rounds & rm.ROUND_MASK) << 8
                | (self.flags & 0xFFFF) << 32
                | (self.session & 0xFF) << 48)

    def flag_names(self):
        return [name for bit, name in enumerate(rm.FLAG_NAMES) if self.flags >> bit & 1]


def unpack_record(value):
    kind = value & 0x3
    if kind == rm.KIND_COMMIT:
        return CommitRecord(
            stab_type=value >> 2 & 1,
            overrun=value >> 3 & 1,
            logical_flip=value >> 4 & 1,
            last=value >> 5 & 1,
            first_round=value >> 8 & rm.ROUND_MASK,
            last_round=value >> 32 & rm.ROUND_MASK,
            session=value >> 56 & 0xFF,
            flips=value >> FLIPS_LSB & ((1 << 64) - 1),
        )
    if kind == rm.KIND_END:
        return EndRecord(
            outcome_valid=value >> 2 & 1,
            outcome=value >> 3 & 1,
            data_parity=value >> 4 & 1,
            frame_parity=value >> 5 & 1,
            basis=value >> 6 & 1,
            rounds=value >> 8 & rm.ROUND_MASK,
            flags=value >> 32 & 0xFFFF,
            session=value >> 48 & 0xFF,
        )
    raise ValueError(f"record kind {kind} in {value:#034x}")


def pack_slot(seq, state, aborted=False, tone=0):
    """A 128-bit result record in the sequencer's layout, I and Q left at zero."""
    return ((seq & 0xFFFF) << 96 | (tone & 0xF) << 112 | (state & 1) << 116
            | int(bool(aborted)) << 119)
