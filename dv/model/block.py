"""Whole-block transaction model of Etamine-QCS."""

import bisect
from dataclasses import dataclass

from . import regmap as rm
from .branch import BranchModel
from .player import SILENT, ChannelPlayer, Start, arbitrate
from .readout import NcoLaw, ToneReadout
from .registers import ModelAmbiguity, Registers
from .sequencer import QueueModel

# Counter events whose cycle the specification does not fix may land this far either side
CLEAR_MARGIN = 64
COUNTER_MAX = (1 << 32) - 1
ERROR_BITS = rm.ERR_DAC_STALL + 1
ERROR_MASK = (1 << ERROR_BITS) - 1

# Counters and ERROR take an event within four cycles of it, so an event of cycle
# e shows from some cycle in e + 1 to e + 5. A clear accepted in cycle A keeps
# the events from A on and may keep those of A - 4 to A - 1.
SHOW_FIRST = 1
SHOW_LAST = 5
CLEAR_WINDOW = 4

# Events raised in a cycle that the specification fixes
EXACT = {rm.ERR_LATE, rm.ERR_ILLEGAL, rm.ERR_QUEUE_FULL, rm.ERR_TIMEOUT, rm.ERR_ADC_GAP, rm.ERR_DAC_STALL}


class Events:
    """Counter and sticky error events with the cycle they are raised in.

    `margin` widens the cycle both ways, and an unsure event may or may not
    happen at all."""

    def __init__(self):
        self.stamps = {k: [] for k in range(ERROR_BITS)}
        self.unsure = {k: [] for k in range(ERROR_BITS)}
        self._sorted = None

    def add(self, error, cycle, count=1, sure=True, margin=None):
        if margin is None:
            margin = 0 if error in EXACT else CLEAR_MARGIN
        (self.stamps if sure else self.unsure)[error].extend([(cycle, margin)] * count)
        self._sorted = None

    def _groups(self):
        if self._sorted is None:
            self._sorted = {}
            for sure, table in ((True, self.stamps), (False, self.unsure)):
                for error, items in table.items():
                    groups = {}
                    for stamp, margin in items:
                        groups.setdefault(margin, []).append(stamp)
                    self._sorted[(sure, error)] = {m: sorted(v) for m, v in groups.items()}
        return self._sorted

    def count(self, error, cycle, clears):
        """(low, high) number of events held in a cycle after the given clearing writes."""
        last = max((a for a in clears if a <= cycle - 1), default=None)
        keep_sure = -(1 << 62) if last is None else last
        keep_may = -(1 << 62) if last is None else last - CLEAR_WINDOW
        groups = self._groups()
        low = high = 0
        for margin, stamps in groups[(True, error)].items():
            low += _between(stamps, keep_sure + margin, cycle - SHOW_LAST - margin)
            high += _between(stamps, keep_may - margin, cycle - SHOW_FIRST + margin)
        for margin, stamps in groups[(False, error)].items():
            high += _between(stamps, keep_may - margin, cycle - SHOW_FIRST + margin)
        return low, high


def _between(stamps, first, last):
    """Number of sorted stamps from first to last."""
    if last < first:
        return 0
    return bisect.bisect_right(stamps, last) - bisect.bisect_left(stamps, first)


@dataclass
class Prediction:
    build: rm.Build
    regs: Registers
    runs: list
    queues: dict
    records: dict
    arms: list
    players: dict
    dropped_starts: list
    counters: dict
    errors: tuple
    irq: tuple
    notes: list

    events: Events = None
    horizon: int = 0

    def dac_word(self, channel, cycle):
        """Ideal DAC samples in a cycle, NaN where the sample must be exactly zero."""
        for run in self.runs:
            if run.running(cycle):
                player = self.players.get((run.index, channel))
                if player is None:
                    break
                return player.word(cycle - run.w0)
        return SILENT

    def counter_range(self, counter, cycle):
        """(low, high) value of COUNT[counter] as held in a cycle."""
        error = next(e for e, k in rm.COUNT_OF_ERROR.items() if k == counter)
        clears = [a for a, k in self.regs.count_clears if k == counter]
        low, high = self.events.count(error, cycle, clears)
        return min(low, COUNTER_MAX), min(high, COUNTER_MAX)

    def error_range(self, cycle):
        """(must, may) bits of ERROR as held in a cycle."""
        must = may = 0
        for error in range(ERROR_BITS):
            clears = [a for a, mask in self.regs.error_clears if mask >> error & 1]
            low, high = self.events.count(error, cycle, clears)
            must |= int(low > 0) << error
            may |= int(high > 0) << error
        return must, may

    def irq_range(self, cycle):
        """(must, may) level of o_irq in a cycle, one cycle behind ERROR & IRQ_ENABLE."""
        must, may = self.error_range(cycle - 1)
        enable = self.regs.irq_enable.at(cycle - 2)
        return bool(must & enable), bool(may & enable)


class BlockModel:
    """Predicts the ports of etq_top from the accepted register writes and the stimulus.

    `writes` holds (cycle, address, data) for every write in the order of
    acceptance, with the cycle in which the later of its AW and W handshakes
    completed. `horizon` is the last cycle of interest. `dac_stall` maps a
    channel to the cycles in which its tready is low, and `res_stall` is True
    when the result stream's tready is ever low.

    Reset returns every register, queue, counter and run to its start, so a
    reset in mid-traffic begins a new model fed with the writes after it. The
    model of the traffic before it holds up to the cycle that first sampled
    reset, with the results that closed by then as a prefix.
    """

    def __init__(self, build, writes, adc, horizon, dac_stall=None, res_stall=False):
        self.build = build
        self.writes = list(writes)
        self.adc = adc
        self.horizon = horizon
        self.dac_stall = dac_stall or {}
        self.res_stall = res_stall

    def readout(self):
        """Expected records per tone. They do not depend on the drive side."""
        regs = self._registers()
        return self._readout(regs, {}, None)[0]

    def predict(self, observed=None):
        """Run the model. `observed` maps (run, tone, window number) to a received
        record and settles states that the tolerance leaves open."""
        build = self.build
        regs = self._registers()
        timebase = regs.timebase
        runs = timebase.runs
        notes = list(timebase.notes) + list(regs.notes)
        queues = {}
        records, records_by_run, overlaps = self._readout(regs, queues, observed)

        # Run the drive queues with their arms
        branch = BranchModel(build, regs, records_by_run)
        for queue in build.drive_queues:
            queues[queue] = QueueModel(queue, timebase, regs.queue_events[queue], self.horizon,
                                       arm_resolver=branch.resolve)

        # Play every channel
        players = {}
        dropped = []
        state = {channel: (0, 0) for channel in range(build.n_drive)}
        for run in runs:
            last_word = run.stop_word if run.stop_word is not None else self.horizon - run.w0
            if last_word < 0:
                continue
            for channel in range(build.n_drive):
                queue = rm.DRIVE_QUEUE_FIRST + channel
                commands = [i for i in queues[queue].commands() if i.run is run]
                law = self._law(state[channel], commands)
                state[channel] = law.final()
                plays = [Start(channel, i.sample, i.instr.arg & 0xF, "play", i)
                         for i in commands if i.instr.opcode == rm.OP_PLAY]
                feedback = [Start(channel, 8 * word, wave, "feedback", arm)
                            for arm in branch.arms if arm.run is run and arm.taken and not arm.cancelled
                            for ch, wave, word in arm.starts if ch == channel and run.word_applies(word)]
                kept, lost = arbitrate(plays, feedback)
                dropped += [(run, start) for start in lost]
                players[(run.index, channel)] = ChannelPlayer(regs, run, channel, kept, law, last_word)

        counters, errors, irq, events = self._counters(regs, runs, queues, branch, overlaps, dropped, records)
        return Prediction(build, regs, runs, queues, records, branch.arms, players, dropped,
                          counters, errors, irq, notes, events, self.horizon)

    def _registers(self):
        regs = Registers(self.build)
        for cycle, addr, data in self.writes:
            regs.write(cycle, addr, data)
        return regs

    def _readout(self, regs, queues, observed):
        build = self.build
        timebase = regs.timebase
        for queue in build.tone_queues:
            queues[queue] = QueueModel(queue, timebase, regs.queue_events[queue], self.horizon)
        records = {tone: [] for tone in range(build.n_tones)}
        records_by_run = {}
        overlaps = []
        state = {tone: (0, 0) for tone in range(build.n_tones)}
        for run in timebase.runs:
            records_by_run[run.index] = {}
            for tone in range(build.n_tones):
                commands = [i for i in queues[tone].commands() if i.run is run]
                law = self._law(state[tone], commands)
                state[tone] = law.final()
                readout = ToneReadout(build, regs, run, tone, commands, law, self.adc)
                overlaps += readout.overlaps
                if observed:
                    for record in readout.records:
                        record.observed = observed.get((run.index, tone, record.number))
                records_by_run[run.index][tone] = readout.records
                records[tone] += readout.records
        return records, records_by_run, overlaps

    @staticmethod
    def _law(initial, commands):
        freq = [(i.sample, i.instr.arg) for i in commands if i.instr.opcode == rm.OP_SET_FREQ]
        phase = [(i.sample, i.instr.arg) for i in commands if i.instr.opcode == rm.OP_SET_PHASE]
        return NcoLaw(initial[0], initial[1], freq, phase)

    def _counters(self, regs, runs, queues, branch, overlaps, dropped, records):
        events = Events()
        for model in queues.values():
            for issue in model.issues:
                if issue.late:
                    events.add(rm.ERR_LATE, issue.cycle)
                if issue.status in ("illegal", "dropped"):
                    events.add(rm.ERR_ILLEGAL, issue.cycle)
            for push_cycle, _ in model.refused:
                events.add(rm.ERR_QUEUE_FULL, push_cycle)
        for arm in branch.arms:
            if arm.timed_out and not arm.cancelled:
                events.add(rm.ERR_TIMEOUT, arm.resume_cycle)
        for cycle in overlaps:
            events.add(rm.ERR_OVERLAP, cycle)
        # One collision per channel and word on which any start was dropped
        collided = {}
        for run, start in dropped:
            collided[(run.index, start.channel, start.word)] = run.cycle_of_word(start.word)
        for cycle in collided.values():
            events.add(rm.ERR_COLLISION, cycle)
        if self.res_stall:
            total = sum(len(v) for v in records.values())
            events.add(rm.ERR_DROP, self.horizon, total, sure=False, margin=self.horizon)

        # Gaps and stalls count in running cycles only, from W = 0 to the stop cycle
        for run in runs:
            last = run.stop_word if run.stop_word is not None else self.horizon - run.w0
            for line in range(self.build.n_lines):
                for word in self.adc.gap_words(line, 0, last):
                    events.add(rm.ERR_ADC_GAP, run.cycle_of_word(word))
            for channel, cycles in self.dac_stall.items():
                if channel >= self.build.n_drive:
                    continue
                for cycle in cycles:
                    if run.converting(cycle):
                        events.add(rm.ERR_DAC_STALL, cycle)

        # Values at the end, after every event has shown
        end = max([self.horizon] + [a for a, _ in regs.count_clears] + [a for a, _ in regs.error_clears])
        end += CLEAR_MARGIN + SHOW_LAST + 1
        counters = {}
        for error, counter in rm.COUNT_OF_ERROR.items():
            clears = [cycle for cycle, k in regs.count_clears if k == counter]
            low, high = events.count(error, end, clears)
            counters[counter] = (min(low, COUNTER_MAX), min(high, COUNTER_MAX))
        must = may = 0
        for error in range(ERROR_BITS):
            clears = [cycle for cycle, mask in regs.error_clears if mask >> error & 1]
            low, high = events.count(error, end, clears)
            must |= int(low > 0) << error
            may |= int(high > 0) << error
        enable = regs.irq_enable.at(end)
        irq = (bool(must & enable), bool(may & enable))
        return counters, (must, may), irq, events


__all__ = ["BlockModel", "ModelAmbiguity", "Prediction"]
