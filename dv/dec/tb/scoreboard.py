"""Scoreboards of the decoder: output records and registers against the model."""

from pyuvm import uvm_subscriber

from dec.tb.regs import END_DROP_BIT, name_of
from dec_model import regmap as rm
from dec_model import unpack_record

STOP_FLAGS = (1 << rm.FLAG_STOPPED) | (1 << rm.FLAG_BACKLOG)
DROP_MASK = ~(1 << END_DROP_BIT)


def describe(value):
    try:
        return repr(unpack_record(value))
    except ValueError as error:
        return str(error)


def subsequence(got, expected):
    """Positions in `expected` of the items of `got`, matched in order, or None."""
    positions = []
    index = 0
    for item in got:
        while index < len(expected) and expected[index] != item:
            index += 1
        if index == len(expected):
            return None
        positions.append(index)
        index += 1
    return positions


class Verdict:
    """Outcome of one scoreboard check."""

    def __init__(self, name):
        self.name = name
        self.failures = []
        self.commits = 0
        self.ends = 0
        self.dropped = 0
        self.sessions = 0
        self.outcomes = []

    def fail(self, message):
        self.failures.append(message)


class RecordBoard(uvm_subscriber):
    """Collects the records of the output stream and checks them per session
    against the model: the commit records of each type exactly and in order,
    then the end record, last of its session. After a STOP or BACKLOG each
    type's commits may be a prefix of the model's list. Where the sink held
    tready low, records may be missing (dropped), and the received ones must
    still appear in the model's order, with the end record's DROP flag set
    exactly when a commit record of its session is missing."""

    def build_phase(self):
        self.new_epoch(0)

    def write(self, item):
        self.records.append(item)
        if item.value & 0x3 == rm.KIND_END:
            self.ends[item.value >> 48 & 0xFF] = item

    def new_epoch(self, first_session):
        """Forget the records of the epoch that a reset ended. The model keeps the
        sessions of every epoch, and this epoch's begin at index `first_session`."""
        self.records = []
        self.ends = {}
        self.accounted = 0
        self.first_session = first_session

    def check(self, model, cycle, allow_drops=False, cut=False):
        """Check every record of the epoch so far. `cut`: the epoch ends with a
        reset, which may cut off the last session."""
        verdict = Verdict("records")
        sessions = model.sessions()[self.first_session:]
        rank = {number: index for index, number in enumerate(sessions)}
        groups = {number: [] for number in sessions}
        last_rank = -1
        for index, item in enumerate(self.records):
            kind = item.value & 0x3
            if kind == rm.KIND_COMMIT:
                session = item.value >> 56 & 0xFF
            elif kind == rm.KIND_END:
                session = item.value >> 48 & 0xFF
            else:
                verdict.fail(f"cycle {item.cycle}: record of kind {kind}: {item.value:#034x}")
                continue
            if session not in rank:
                verdict.fail(f"cycle {item.cycle}: record of session {session}, which was never started:"
                             f" {describe(item.value)}")
                continue
            if rank[session] < last_rank:
                verdict.fail(f"cycle {item.cycle}: record of session {session} after a record of a later session")
            last_rank = max(last_rank, rank[session])
            groups[session].append((index, item))

        dropped = 0
        for number in sessions:
            dropped += self.check_session(model, number, groups[number], verdict, allow_drops,
                                          cut and number == sessions[-1])
        verdict.sessions = len(sessions)
        verdict.dropped = dropped
        if dropped > self.accounted:
            model.dropped(cycle, dropped - self.accounted)
            self.accounted = dropped
        return verdict

    def check_session(self, model, number, items, verdict, allow_drops, cut):
        got = [[item.value for _, item in items if item.value & 0x3 == rm.KIND_COMMIT
                and item.value >> 2 & 1 == t] for t in (0, 1)]
        ends = [(index, item) for index, item in items if item.value & 0x3 == rm.KIND_END]
        expected = [[c.pack() for c in model.commits(number, t)] for t in (0, 1)]
        model_end = model.end_record(number)
        partial = cut or model_end is None
        if ends:
            partial |= bool(ends[0][1].value >> 32 & STOP_FLAGS)
        if model_end is not None:
            partial |= bool(model_end.flags & STOP_FLAGS)

        # Commit records of each type
        missing = [0, 0]
        made = [0, 0]
        for t, letter in enumerate("XZ"):
            if allow_drops:
                positions = subsequence(got[t], expected[t])
                if positions is None:
                    verdict.fail(f"session {number}: {letter} commit records out of the model's order"
                                 + self.first_difference(got[t], expected[t]))
                    continue
                made[t] = positions[-1] + 1 if partial and positions else (0 if partial else len(expected[t]))
                missing[t] = made[t] - len(got[t])
            else:
                made[t] = len(got[t]) if partial else len(expected[t])
                if got[t] != expected[t][:made[t]] or (not partial and len(got[t]) != len(expected[t])):
                    verdict.fail(f"session {number}: {letter} commit records differ from the model"
                                 f" ({len(got[t])} received, {len(expected[t])} expected)"
                                 + self.first_difference(got[t], expected[t]))
            verdict.commits += len(got[t])

        # End record
        if model_end is None:
            for _, item in ends:
                verdict.fail(f"session {number}: end record at cycle {item.cycle}, but the session has not"
                             f" ended in the model: {describe(item.value)}")
            return sum(missing)
        if partial and model_end.flags & STOP_FLAGS:
            model_end = model.end_record(number, made[0], made[1])
        expected_end = model_end.pack()
        if len(ends) > 1:
            verdict.fail(f"session {number}: {len(ends)} end records")
        if not ends:
            if cut:
                return sum(missing)
            if allow_drops:
                return sum(missing) + 1
            verdict.fail(f"session {number}: no end record, expected {describe(expected_end)}")
            return sum(missing)
        index, item = ends[0]
        if index != items[-1][0]:
            verdict.fail(f"session {number}: end record at cycle {item.cycle} is not the last of its session")
        if item.value & DROP_MASK != expected_end & DROP_MASK:
            verdict.fail(f"session {number}: end record at cycle {item.cycle} differs from the model\n"
                         f"      seen     {describe(item.value)}\n      expected {describe(expected_end)}")
        drop_flag = item.value >> END_DROP_BIT & 1
        if drop_flag != int(sum(missing) > 0):
            verdict.fail(f"session {number}: end record DROP flag {drop_flag} with {sum(missing)} commit"
                         f" records missing")
        verdict.ends += 1
        verdict.outcomes.append((number, item.cycle, model_end))
        return sum(missing)

    @staticmethod
    def first_difference(got, expected):
        for index, (seen, wanted) in enumerate(zip(got, expected)):
            if seen != wanted:
                return f"\n      first difference at record {index}:\n      seen     {describe(seen)}" \
                       f"\n      expected {describe(wanted)}"
        if len(got) > len(expected):
            return f"\n      extra record {describe(got[len(expected)])}"
        if len(got) < len(expected):
            return f"\n      missing record {describe(expected[len(got)])}"
        return ""


def check_reads(reads, verdict):
    """Compare the data of reads made while the block was quiet."""
    for read in reads:
        if read.data != read.expected:
            verdict.fail(f"cycle {read.cycle}: {name_of(read.addr)} reads {read.data:#x},"
                         f" expected {read.expected:#x}")
