"""Sequencer results decoded with agent records, against both models."""

from dataclasses import dataclass, field

import cocotb
import numpy as np
import pyuvm
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Timer
from pyuvm import uvm_sequence, uvm_test

# Import system_env first, because it puts the top-level testbench on the path
from system_env import DecoderEnv, SequencerEnv, decoder_view, sequencer_view  # isort: skip
from dec.tb.regs import flag_names
from dec.tb.stimulus import Schedule, Tones, pack_record
from dec_model import SMALL, Geometry, make_noise_session
from dec_model import regmap as dm
from env import TopEnv, verify
from model import regmap as rm
from model.script import Script
from test_feedback_lib import Bench

SEQ_BUILD = rm.BUILDS["small"]
DEC_BUILD = SMALL
NAME = "dec_system"
RESET_CYCLES = 16
DEC_RELEASE_LEAD = 4

# Sessions as (basis, rounds), one sequencer run each
SESSIONS = ((1, 7), (0, 6), (1, 12), (0, 9))
ERROR_RATE = 0.03
ROUND_TIMEOUT = 400
END_WAIT = 2000

# Window placement in words: one slot per round, tones one after another on the line
FIRST_WORD = 16
ROUND_WORDS = 40
TONE_WORDS = 3
WINDOW_LENGTH = (12, 16)
RUN_GAP_WORDS = 24
AGENT_DELAY = (0, 24)

# Code qubits of the sequencer's tones: X1, Z0, the centre and a corner data qubit
SEQ_QUBITS = (("x", 1), ("z", 0), ("data", 4), ("data", 0))


@dataclass
class Planned:
    tone: int
    start: int
    length: int
    seq: int
    state: int
    label: str


@dataclass
class SessionPlan:
    basis: int
    n_rounds: int
    noise: object
    entries: dict
    windows: list = field(default_factory=list)
    schedule: Schedule = field(default_factory=Schedule)
    end_word: int = 0
    number: int = None

    def pushes(self):
        script = Script(SEQ_BUILD)
        for window in sorted(self.windows, key=lambda w: (w.tone, w.start)):
            script.push_tone(window.tone, rm.window(window.start, window.length))
        return [(addr, data) for _, addr, data in script.ops]

    def decoder_writes(self):
        writes = [(dm.map_addr(q), entry) for q, entry in sorted(self.entries.items())]
        writes += [(dm.REG_CONFIG, self.basis), (dm.REG_N_ROUNDS, self.n_rounds),
                   (dm.REG_ROUND_TIMEOUT, ROUND_TIMEOUT), (dm.REG_DECODE_LIMIT, 0)]
        return writes


class Wiring:
    """Which tone carries each code qubit: the sequencer's four on input 0, the
    rest on random agent tones of inputs 1 to 4, with the spare tones unmapped."""

    def __init__(self, geom, rng):
        self.geom = geom
        self.tone = {}
        for tone, (kind, index) in enumerate(SEQ_QUBITS):
            q = index if kind == "data" else geom.qubit_index(0 if kind == "x" else 1, index)
            self.tone[q] = (0, tone)
        agents = [(source, slot) for source in range(1, DEC_BUILD.n_src) for slot in range(DEC_BUILD.n_slots)]
        order = [agents[i] for i in rng.permutation(len(agents))]
        others = [q for q in range(geom.n_qubits) if q not in self.tone]
        for q, tone in zip(others, order):
            self.tone[q] = tone
        self.unmapped = order[len(others):]

    def is_data(self, q):
        return q < self.geom.n_data


def plan_session(geom, wiring, tones, bench, rng, basis, n_rounds, base_word):
    """Sequence numbers, noise, the sequencer's windows with their states and the agents' records.

    Every tone measures once before round 0 (the reset measurement), once per
    round, and a data tone once more at the end. The sequencer numbers its
    windows from 0 at each START, and each agent tone goes on from its last number."""
    first_seq = [0] * geom.n_qubits
    data_seq = [0] * geom.n_data
    base = {}
    for q, (source, slot) in wiring.tone.items():
        count = 1 + n_rounds + (1 if wiring.is_data(q) else 0)
        base[q] = 0 if source == 0 else tones.take((source, slot), count)
        if wiring.is_data(q):
            data_seq[q] = (base[q] + 1 + n_rounds) % dm.SEQ_MOD
        else:
            first_seq[q] = (base[q] + 1) % dm.SEQ_MOD
    spare = {tone: tones.take(tone, 1 + n_rounds) for tone in wiring.unmapped}
    noise = make_noise_session(geom, basis, n_rounds, ERROR_RATE, rng, first_seq=first_seq, data_seq=data_seq)
    entries = {q: dm.map_entry(data_seq[q] if wiring.is_data(q) else first_seq[q], *wiring.tone[q])
               for q in range(geom.n_qubits)}
    plan = SessionPlan(basis, n_rounds, noise, entries)

    def measured(q, slot):
        """(seq, state, label) of qubit q's record in a slot, or None."""
        if slot == 0:
            return base[q] % dm.SEQ_MOD, int(rng.integers(2)), "reset"
        if slot <= n_rounds:
            if wiring.is_data(q):
                return (base[q] + slot) % dm.SEQ_MOD, int(rng.integers(2)), f"round {slot - 1}"
            seq, state = noise.records[q][slot - 1]
            return seq, state, f"round {slot - 1}"
        if wiring.is_data(q):
            seq, state = noise.records[q][0]
            return seq, state, "final"
        return None

    seq_qubits = sorted((tone, q) for q, (source, tone) in wiring.tone.items() if source == 0)
    for slot in range(n_rounds + 2):
        word = base_word + slot * ROUND_WORDS

        # Sequencer windows of the slot, one tone after another on the line
        close_word = word
        for tone, q in seq_qubits:
            record = measured(q, slot)
            if record is None:
                continue
            seq, state, label = record
            start = 8 * (word + TONE_WORDS * tone) + int(rng.integers(8))
            length = int(rng.integers(WINDOW_LENGTH[0], WINDOW_LENGTH[1] + 1))
            bench.window(tone, start, length, state)
            plan.windows.append(Planned(tone, start, length, seq, state, label))
            close_word = max(close_word, (start + length - 1) >> 3)

        # Agent records of the same slot, a little after the sequencer's last close
        for q, (source, tone) in wiring.tone.items():
            record = measured(q, slot) if source else None
            if record is not None:
                seq, state, _ = record
                when = close_word + int(rng.integers(*AGENT_DELAY))
                plan.schedule.place(when, source, tone, pack_record(seq, state, tone, rng=rng))
        if slot <= n_rounds:
            for (source, tone), first in spare.items():
                when = close_word + int(rng.integers(*AGENT_DELAY))
                record = pack_record((first + slot) % dm.SEQ_MOD, int(rng.integers(2)), tone, rng=rng)
                plan.schedule.place(when, source, tone, record)
        plan.end_word = close_word + AGENT_DELAY[1] + 16
    return plan


class SystemSequence(uvm_sequence):
    """Decoder sessions, each fed by one sequencer run on input 0 and by the agents."""

    def __init__(self, name="scenario"):
        super().__init__(name)
        self.seq_env = None
        self.dec_env = None

    async def body(self):
        dec = self.dec_env
        log = dec.log
        rng = np.random.default_rng(cocotb.RANDOM_SEED)
        geom = Geometry(DEC_BUILD.d)
        bench = Bench(SEQ_BUILD, int(rng.integers(1 << 31)), table=False)
        wiring = Wiring(geom, rng)
        tones = Tones(DEC_BUILD, rng)
        plans = []
        base_word = FIRST_WORD
        for basis, n_rounds in SESSIONS:
            plans.append(plan_session(geom, wiring, tones, bench, rng, basis, n_rounds, base_word))
            base_word = plans[-1].end_word + RUN_GAP_WORDS
        seq = TopEnv(self.seq_env.dut, SEQ_BUILD, bench.adc(), log=log, uvm_env=self.seq_env)
        await bring_up(seq, dec)
        mapping = ", ".join(f"tone {tone}: map {q}" for q, (source, tone) in sorted(wiring.tone.items())
                            if source == 0)
        log.info(f"input 0 carries {mapping}; agents carry {geom.n_qubits - len(SEQ_QUBITS)} qubits"
                 f" and {len(wiring.unmapped)} unmapped tones")

        async def steps():
            settings = Script(SEQ_BUILD)
            for tone, tone_settings in bench.tones.items():
                settings.discriminator(tone, shift=tone_settings.shift, coef_a=tone_settings.coef_a,
                                       coef_b=tone_settings.coef_b, thr0=0, thr1=tone_settings.thr1)
            await seq.write_many([(addr, data) for _, addr, data in settings.ops])
            for index, plan in enumerate(plans):
                await run_session(seq, dec, plan, index)
            await check_all(seq, dec, plans)

        await seq.run(steps(), max_cycles=30000)


async def bring_up(seq, dec):
    """Start the clock and release the decoder's reset a few cycles before the
    sequencer's, so that input 0 is ready once the sequencer's stream comes up."""
    dut = cocotb.top
    dut.i_seq_rst_n.value = Immediate(0)
    dut.i_dec_rst_n.value = Immediate(0)
    dut.i_rec_tready.value = 0
    seq.uvm.adc.driver.idle()
    seq.uvm.dac.driver.idle()
    seq.uvm.started.set()

    # Let the sequencer's sampling loop reach its first edge, so both number the edges alike
    await Timer(1, unit="ns")
    dec.clock.start()
    await ClockCycles(dut.i_clk, RESET_CYCLES)
    dut.i_dec_rst_n.value = 1
    await ClockCycles(dut.i_clk, DEC_RELEASE_LEAD)
    dut.i_seq_rst_n.value = 1
    await ClockCycles(dut.i_clk, 3)
    assert seq.cycle == dec.cycle, f"cycle numbers differ: sequencer {seq.cycle}, decoder {dec.cycle}"
    dec.log.info(f"cycle {dec.cycle}: resets released, decoder after edge {dec.reset_monitor.last_reset},"
                 f" sequencer from cycle {seq.reset_release}")


async def run_session(seq, dec, plan, index):
    log = dec.log
    log.info(f"session {index + 1}: basis {'XZ'[plan.basis]}, {plan.n_rounds} rounds,"
             f" {len(plan.windows)} sequencer windows, {plan.schedule.count()} agent records")

    # Load the run's windows while the sequencer is idle
    await seq.write_many(plan.pushes())

    # Start the decoder's session, then the sequencer's run
    await dec.write_many(plan.decoder_writes())
    _, number = await dec.start_session()
    await seq.write(rm.REG_CTRL, rm.CTRL_START)
    run = seq.timebase.runs[-1]
    log.info(f"cycle {seq.cycle}: sequencer run {run.index} started, word 0 in cycle {run.w0}")
    dec.play(plan.schedule, run.w0)

    # Wait for the last records, then for the end record
    await seq.until_word(plan.end_word)
    ends = dec.record_board.ends
    item = ends.get(number)
    if item is None:
        item = await dec.clock.poll(16, lambda: ends.get(number), limit=END_WAIT // 16 - 1)
        if item is None:
            await dec.cycles(16)
    dec.predictor.flush(before=dec.cycle)
    dec.model.advance(dec.cycle - 1)
    expected = dec.model.end_record(number)
    plan.number = number
    if item is None:
        log.error(f"session {number}: no end record within {END_WAIT} cycles of word {plan.end_word},"
                  f" model expects {expected}")
    else:
        end = item.value
        log.info(f"cycle {item.cycle}: session {number} ended, outcome {end >> 3 & 1}"
                 f" (model {None if expected is None else expected.outcome}), prepared"
                 f" {plan.noise.true_logical}, flags {flag_names(end >> 32 & 0xFFFF)},"
                 f" commits X {len(dec.model.commits(number, 0))} Z {len(dec.model.commits(number, 1))}")

    await seq.write(rm.REG_CTRL, rm.CTRL_STOP)
    await seq.cycles(rm.STOP_DRAIN + 8)
    await dec.check_registers(f"after session {number}")


def check_plan(log, prediction, plans):
    """Every planned window gives one record with its sequence number and state."""
    problems = []
    for run, plan in enumerate(plans):
        for tone in range(SEQ_BUILD.n_tones):
            records = {r.start: r for r in prediction.records[tone] if r.run == run}
            planned = [w for w in plan.windows if w.tone == tone]
            if len(records) != len(planned):
                problems.append(f"run {run} tone {tone}: {len(records)} windows in the model, {len(planned)} planned")
            for window in planned:
                record = records.get(window.start)
                where = f"run {run} tone {tone} {window.label} at sample {window.start}"
                if record is None:
                    problems.append(f"{where}: no window in the model")
                    continue
                if record.issue.late or record.truncated or record.aborted:
                    problems.append(f"{where}: late, truncated or aborted")
                if record.seq != window.seq or record.states != {window.state}:
                    problems.append(f"{where}: model gives seq {record.seq} states {sorted(record.states)},"
                                    f" planned seq {window.seq} state {window.state}")
                if record.observed is None:
                    problems.append(f"{where}: no record received")
                elif record.observed.state != window.state:
                    problems.append(f"{where}: state {record.observed.state} received, {window.state} planned")
    for problem in problems[:20]:
        log.error(f"plan: {problem}")
    log.info(f"plan: {sum(len(p.windows) for p in plans)} windows checked, {len(problems)} problems")
    return problems


def check_tap(log, tap_board, plans):
    """The decoder took on input 0 exactly the sequencer's records, in window order per tone."""
    problems = []
    for tone in range(SEQ_BUILD.n_tones):
        wanted = [(w.seq, w.state, 0) for plan in plans for w in plan.windows if w.tone == tone]
        seen = [(r.seq, r.state, r.aborted) for r in tap_board.records.get(tone, [])]
        if seen != wanted:
            first = next((i for i, (a, b) in enumerate(zip(seen, wanted)) if a != b), min(len(seen), len(wanted)))
            problems.append(f"slot {tone}: {len(seen)} records taken, {len(wanted)} planned, first difference"
                            f" at {first}: seen {seen[first:first + 1]}, planned {wanted[first:first + 1]}")
    for problem in problems:
        log.error(f"input 0: {problem}")
    log.info(f"input 0: {sum(len(v) for v in tap_board.records.values())} records taken, {len(problems)} problems")
    return problems


def check_clean(log, dec, plans):
    """The stimulus loses, repeats and delays nothing, so every session must end
    normally with no flag set. This checks the plan, not the decoder."""
    problems = []
    for plan in plans:
        end = dec.model.end_record(plan.number)
        if end is None or not end.outcome_valid or end.flags:
            problems.append(f"session {plan.number}: the model ends it with {end}")
    for problem in problems:
        log.error(f"stimulus: {problem}")
    return problems


async def check_all(seq, dec, plans):
    log = dec.log
    failures = []
    prediction = None
    try:
        prediction = await verify(seq, NAME)
    except AssertionError as error:
        failures.append(f"sequencer: {error}")
    if prediction is not None:
        failures += check_plan(log, prediction, plans)
    failures += check_tap(log, dec.tap_board, plans)
    failures += check_clean(log, dec, plans)
    try:
        await dec.finish(NAME, len(seq.transfers))
    except AssertionError as error:
        failures.append(f"decoder: {error}")
    assert not failures, "; ".join(str(f) for f in failures[:4])


class SystemTest(uvm_test):
    """Builds both environments on the system harness and runs the class's `sequence`."""

    sequence = None

    def build_phase(self):
        dut = cocotb.top
        self.seq_env = SequencerEnv("seq", self)
        self.seq_env.dut = sequencer_view(dut)
        self.seq_env.build = SEQ_BUILD
        self.seq_env.log = dut._log
        self.dec_env = DecoderEnv("dec", self)
        self.dec_env.dut = decoder_view(dut, DEC_BUILD.n_src)
        self.dec_env.build = DEC_BUILD
        self.dec_env.log = dut._log

    async def run_phase(self):
        self.raise_objection()
        sequence = self.sequence("scenario")
        sequence.seq_env = self.seq_env
        sequence.dec_env = self.dec_env
        self.dec_env.log.info(f"{type(self).__name__}: running {type(sequence).__name__}")
        try:
            await sequence.start()
        finally:
            self.drop_objection()


@pyuvm.test()
class sequencer_feeds_decoder(SystemTest):
    """Z and X memory sessions of D = 3, with four code qubits measured by the
    sequencer through its ADC model and the rest sent by the source agents."""

    sequence = SystemSequence
