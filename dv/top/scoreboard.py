"""Scoreboards of the top-level tests: results, DAC words, branches, counters."""

import numpy as np
from pyuvm import uvm_subscriber

from model import regmap as rm
from model.dsp import PLAYER_TOLERANCE
from model.player import SILENT
from model.readback import ReadModel

SHOW = 12


class Checker:
    def __init__(self, log, name):
        self.log = log
        self.name = name
        self.failures = []

    def fail(self, message):
        self.failures.append(message)
        if len(self.failures) <= SHOW:
            self.log.error(f"{self.name}: {message}")

    def summary(self):
        if len(self.failures) > SHOW:
            self.log.error(f"{self.name}: {len(self.failures) - SHOW} more failures not shown")
        return not self.failures


class ResultScoreboard(Checker):
    """Exactly one result per opened window, in window order per tone, each
    within the integral bound and judged by the discriminator rule."""

    def __init__(self, log, build, records, received, stalled=False):
        super().__init__(log, "results")
        self.observed = {}
        self.arrivals = {}
        self.worst = 0.0
        self.matched = 0
        self.missing = 0
        for tone in range(build.n_tones):
            self._tone(tone, records[tone], received.get(tone, []), stalled)

    def _tone(self, tone, expected, got, stalled):
        if not stalled and len(got) != len(expected):
            self.fail(f"tone {tone}: {len(got)} records for {len(expected)} windows")
        position = 0
        for cycle, record in got:
            # With the stream stalled a record may be dropped, never reordered
            while stalled and position < len(expected) and expected[position].seq != record.seq:
                position += 1
                self.missing += 1
            if position >= len(expected):
                self.fail(f"tone {tone}: record seq {record.seq} in cycle {cycle} has no window")
                continue
            want = expected[position]
            errors = want.check(record)
            for error in errors:
                self.fail(f"{want.describe()} (cycle {cycle}): {error}")
            self.worst = max(self.worst, want.integral_error(record))
            self.observed[(want.run, want.tone, want.number)] = record
            self.arrivals[(want.run, want.tone, want.number)] = cycle
            self.matched += 1
            position += 1
        if stalled:
            self.missing += len(expected) - position


class DacScoreboard(Checker):
    """Every DAC sample of every channel in every cycle: exactly zero outside
    pulses and within the player's tolerance inside them."""

    def __init__(self, log, prediction, env, first_cycle, last_cycle=None):
        super().__init__(log, "dac")
        self.bad_samples = set()
        self.compared = 0
        self.played = 0
        build = prediction.build
        last_cycle = env.cycle if last_cycle is None else last_cycle
        mask = (1 << 128) - 1
        for cycle in range(first_cycle, last_cycle + 1):
            raw = env.dac[cycle - 1]
            for channel in range(build.n_drive):
                want = prediction.dac_word(channel, cycle)
                self.compared += 8
                if raw is None:
                    self.fail(f"cycle {cycle}: channel {channel} DAC word is not known (X or Z)")
                    continue
                word = (raw >> (128 * channel)) & mask
                # Test the shared silent word first, as most words lie outside pulses
                if want is SILENT or np.isnan(want).all():
                    if word:
                        self.fail(f"cycle {cycle}: channel {channel} DAC word {rm.unpack_word(word)},"
                                  f" expected all zero")
                        self._mark(prediction, channel, cycle, range(8))
                    continue
                zero = np.isnan(want)
                got = np.array(rm.unpack_word(word), dtype=np.float64)
                target = np.clip(want, -32768, 32767)
                bad = [k for k in range(8) if (zero[k] and got[k] != 0)
                       or (not zero[k] and abs(got[k] - target[k]) > PLAYER_TOLERANCE)]
                self.played += int((~zero).sum())
                if bad:
                    shown = ["0" if zero[k] else f"{want[k]:.1f}" for k in range(8)]
                    self.fail(f"cycle {cycle}: channel {channel} DAC word {[int(v) for v in got]},"
                              f" expected {shown} (samples {bad} off)")
                    self._mark(prediction, channel, cycle, bad)

    def _mark(self, prediction, channel, cycle, offsets):
        for run in prediction.runs:
            if run.running(cycle):
                word = cycle - run.w0
                for offset in offsets:
                    self.bad_samples.add((run.index, channel, 8 * word + offset))


class BranchScoreboard(Checker):
    """Exactly one action per satisfied branch and none otherwise: every start of
    a taken arm shows on the DAC as predicted, and the DAC check already
    rejects any pulse that no arm or PLAY started."""

    def __init__(self, log, prediction, dac):
        super().__init__(log, "branch")
        self.actions = 0
        self.satisfied = 0
        for arm in prediction.arms:
            log.info(f"branch: {arm.describe()}")
            if arm.satisfied_word is not None and not arm.cancelled:
                self.satisfied += 1
            if not arm.taken or arm.cancelled:
                continue
            shown = True
            for run_index, channel, start in self._starts(prediction, arm):
                span = range(start.sample, start.end)
                if any((run_index, channel, n) in dac.bad_samples for n in span):
                    shown = False
                    self.fail(f"{arm.describe()}: the start on channel {channel} at sample"
                              f" {start.sample} is not on the DAC as predicted")
            if shown:
                self.actions += 1

    @staticmethod
    def _starts(prediction, arm):
        for (run_index, channel), player in prediction.players.items():
            for start in player.starts:
                if start.source == "feedback" and start.owner is arm:
                    yield run_index, channel, start


async def check_counters(env, prediction, checker, drops=None):
    """Read every counter and ERROR at the end and compare with the model's range.
    With the stream stalled, DROP must equal the records that did not arrive."""
    for counter in range(rm.COUNTERS):
        value, resp = await env.read(rm.REG_COUNT_BASE + 4 * counter)
        low, high = prediction.counters[counter]
        if counter == rm.COUNT_DROP and drops is not None:
            low = high = drops
        name = rm.COUNT_NAMES[counter]
        if resp != rm.RESP_OKAY:
            checker.fail(f"COUNT[{counter}] {name} read answered {resp}")
        elif not low <= value <= high:
            checker.fail(f"COUNT[{counter}] {name} is {value}, expected {low}"
                         + (f" to {high}" if high != low else ""))
        else:
            env.log.info(f"counter {name} = {value}")
    value, resp = await env.read(rm.REG_ERROR)
    must, may = prediction.errors
    if resp != rm.RESP_OKAY or value & must != must or value & ~may:
        names = [rm.ERR_NAMES[b] for b in range(9) if value >> b & 1]
        checker.fail(f"ERROR is {value:#05x} {names}, expected at least {must:#05x} and at most {may:#05x}")
    else:
        env.log.info(f"ERROR = {value:#05x}")


def check_write_responses(env, prediction, checker):
    expected = [item.resp for item in prediction.regs.writes]
    got = [resp for _, resp in env.write_resps]
    if len(got) != len(expected):
        checker.fail(f"{len(got)} write responses for {len(expected)} accepted writes")
    for index, (want, have) in enumerate(zip(expected, got)):
        if want != have:
            item = prediction.regs.writes[index]
            checker.fail(f"write {item.addr:#07x} ({item.what}) in cycle {item.cycle} answered {have},"
                         f" expected {want}")


def check_read_responses(env, prediction, checker):
    """Responses of the reads so far, and the values of the constant registers."""
    for _, cycle, addr, data, resp in env.reads:
        want = prediction.regs.read_resp(addr)
        if resp != want:
            checker.fail(f"read {addr:#07x} in cycle {cycle} answered {resp}, expected {want}")
        fixed = prediction.regs.fixed_read(addr)
        if want == rm.RESP_SLVERR and data != 0:
            checker.fail(f"unmapped read {addr:#07x} in cycle {cycle} returned {data:#x}, expected zero")
        if fixed is not None and data != fixed:
            checker.fail(f"read {addr:#07x} in cycle {cycle} returned {data:#x}, expected {fixed:#x}")


def check_read_values(env, prediction, checker, reads=None):
    """Data of every register read against the model: the register as it stands in the
    cycle of its AR handshake or the next, or for an envelope read up to the cycle of
    its R handshake."""
    model = ReadModel(prediction)
    checked = unknown = 0
    for first, last, addr, data, resp in env.reads if reads is None else reads:
        want = model.expect(addr, first, last if addr >= rm.REG_ENV_BASE else min(last, first + 1))
        if want.unknown:
            unknown += 1
            continue
        checked += 1
        if data is None or not want.accepts(data):
            shown = "X" if data is None else f"{data:#x}"
            checker.fail(f"read {want.name} ({addr:#07x}) in cycles {first} to {last} returned {shown},"
                         f" expected {want.describe()}")
    env.log.info(f"register reads: {checked} values checked, {unknown} not predicted by the model")
    return checked


def check_irq_trace(env, prediction, checker, first, last):
    """o_irq in every cycle against ERROR & IRQ_ENABLE of the cycle before."""
    high = 0
    for cycle in range(first, last + 1):
        got = env.irq[cycle - 1]
        high += bool(got)
        must, may = prediction.irq_range(cycle)
        if got is None or not must <= bool(got) <= may:
            checker.fail(f"cycle {cycle}: o_irq is {got}, expected {int(must)}" + (" or 1" if may != must else ""))
    env.log.info(f"o_irq: {last - first + 1} cycles checked, high in {high}")


# Subscribers of the environment's monitors

class ResultBoard(uvm_subscriber):
    """Takes the records that the stream monitor publishes, per tone in arrival
    order, and checks them against the model's windows."""

    def build_phase(self):
        self.received = {}

    def write(self, item):
        self.received.setdefault(item.tone, []).append((item.cycle, item.record))

    def take(self, n_tones):
        """Records received since the last call, as (cycle, record) per tone."""
        taken = {tone: self.received.get(tone, []) for tone in range(n_tones)}
        self.received = {}
        return taken

    def check(self, log, build, windows, received, stalled):
        return ResultScoreboard(log, build, windows, received, stalled=stalled)


class DacBoard(uvm_subscriber):
    """Keeps the DAC port of every cycle and checks every sample against the model."""

    def build_phase(self):
        self.trace = []

    def write(self, item):
        self.trace.append(item.tdata)

    def check(self, log, prediction, env, first_cycle, last_cycle=None):
        return DacScoreboard(log, prediction, env, first_cycle=first_cycle, last_cycle=last_cycle)


class BranchBoard(uvm_subscriber):
    """Counts the pulse edges seen on each DAC channel, and checks that every
    action of a satisfied branch shows on the DAC as the model predicts."""

    def build_phase(self):
        self.n_drive = 0
        self.edges = {}
        self._active = {}

    def write(self, item):
        if item.tdata is None:
            return
        for channel in range(self.n_drive):
            active = bool(item.tdata >> (128 * channel) & ((1 << 128) - 1))
            if active and not self._active.get(channel, False):
                self.edges[channel] = self.edges.get(channel, 0) + 1
            self._active[channel] = active

    def check(self, log, prediction, dac):
        return BranchScoreboard(log, prediction, dac)


class AdcBoard(uvm_subscriber):
    """Counts the ADC words the block accepts and the cycles with a line's tvalid low."""

    def build_phase(self):
        self.accepted = 0
        self.gaps = 0
        self.n_lines = 0

    def write(self, item):
        if item.tvalid is None or item.tready is None:
            return
        for line in range(self.n_lines):
            if item.tready >> line & 1:
                if item.tvalid >> line & 1:
                    self.accepted += 1
                else:
                    self.gaps += 1
