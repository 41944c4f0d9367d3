"""Whole-block transaction model of Etamine-QCS."""

from dataclasses import dataclass, field

import numpy as np

from . import regmap as rm
from .branch import BranchModel
from .player import ChannelPlayer, Start, arbitrate
from .readout import NcoLaw, ToneReadout
from .registers import ModelAmbiguity, Registers
from .sequencer import QueueModel

# Counter events this close to a clearing write may land on either side of it
CLEAR_MARGIN = 64
COUNTER_MAX = (1 << 32) - 1


@dataclass
class Events:
    """Counter and sticky error events with the cycle they are raised in."""

    stamps: dict = field(default_factory=lambda: {k: [] for k in range(rm.ERR_DAC_STALL + 1)})
    unsure: dict = field(default_factory=lambda: {k: [] for k in range(rm.ERR_DAC_STALL + 1)})

    def add(self, error, cycle, count=1, sure=True):
        (self.stamps if sure else self.unsure)[error].extend([cycle] * count)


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

    def dac_word(self, channel, cycle):
        """Ideal DAC samples in a cycle, NaN where the sample must be exactly zero."""
        for run in self.runs:
            if run.running(cycle):
                player = self.players.get((run.index, channel))
                if player is None:
                    break
                return player.word(cycle - run.w0)
        return np.full(8, np.nan)


class BlockModel:
    """Predicts the ports of etq_top from the accepted register writes and the stimulus.

    `writes` holds (cycle, address, data) for every write in the order of
    acceptance, with the cycle in which the later of its AW and W handshakes
    completed. `horizon` is the last cycle of interest. `dac_stall` maps a
    channel to the cycles in which its tready is low, and `res_stall` is True
    when the result stream's tready is ever low.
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

        counters, errors, irq = self._counters(regs, runs, queues, branch, overlaps, dropped, records)
        return Prediction(build, regs, runs, queues, records, branch.arms, players, dropped,
                          counters, errors, irq, notes)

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
            events.add(rm.ERR_LATE, self.horizon, model.late_unsure, sure=False)
            events.add(rm.ERR_ILLEGAL, self.horizon, model.illegal_unsure, sure=False)
        for arm in branch.arms:
            if arm.timed_out and not arm.cancelled:
                events.add(rm.ERR_TIMEOUT, arm.resume_cycle)
        for cycle in overlaps:
            events.add(rm.ERR_OVERLAP, cycle)
        for run, start in dropped:
            events.add(rm.ERR_COLLISION, run.cycle_of_word(start.word))
        if self.res_stall:
            total = sum(len(v) for v in records.values())
            events.add(rm.ERR_DROP, self.horizon, total, sure=False)
        for run in runs:
            last = run.stop_word if run.stop_word is not None else self.horizon - run.w0
            drain_last = last + rm.STOP_DRAIN if run.stop_word is not None else last
            for line in range(self.build.n_lines):
                for word in self.adc.gap_words(line, 0, last):
                    events.add(rm.ERR_ADC_GAP, run.cycle_of_word(word))
                for word in self.adc.gap_words(line, last + 1, drain_last):
                    events.add(rm.ERR_ADC_GAP, run.cycle_of_word(word), sure=False)
            for channel, cycles in self.dac_stall.items():
                if channel >= self.build.n_drive:
                    continue
                for cycle in cycles:
                    if run.running(cycle):
                        events.add(rm.ERR_DAC_STALL, cycle)
                    elif run.stopping(cycle):
                        events.add(rm.ERR_DAC_STALL, cycle, sure=False)

        counters = {}
        for error, counter in rm.COUNT_OF_ERROR.items():
            clears = [cycle for cycle, k in regs.count_clears if k == counter]
            low, high = self._surviving(events, error, clears)
            counters[counter] = (min(low, COUNTER_MAX), min(high, COUNTER_MAX))
        must = may = 0
        for error in range(rm.ERR_DAC_STALL + 1):
            clears = [cycle for cycle, mask in regs.error_clears if mask >> error & 1]
            low, high = self._surviving(events, error, clears)
            if low:
                must |= 1 << error
            if high:
                may |= 1 << error
        enable = regs.irq_enable.at(self.horizon)
        irq = (bool(must & enable), bool(may & enable))
        return counters, (must, may), irq

    @staticmethod
    def _surviving(events, error, clears):
        last = max(clears) if clears else None
        low = high = 0
        for cycle in events.stamps[error]:
            if last is None or cycle > last + CLEAR_MARGIN:
                low += 1
                high += 1
            elif cycle >= last - CLEAR_MARGIN:
                high += 1
        for cycle in events.unsure[error]:
            if last is None or cycle >= last - CLEAR_MARGIN:
                high += 1
        return low, high


__all__ = ["BlockModel", "ModelAmbiguity", "Prediction"]
