"""Readout line testbench components."""

import random

from cocotb.triggers import RisingEdge
from pyuvm import (
    ConfigDB,
    uvm_analysis_port,
    uvm_get_port,
    uvm_subscriber,
    uvm_tlm_analysis_fifo,
)

from cycle_env import CycleDriver, CycleEnv, CycleItem, CycleMonitor, CycleSequence, CycleTest, ResetItem
from model import dsp
from readout_bench import (
    CFG_W,
    CMD_LEAD,
    CMD_W,
    DRAIN_CYCLES,
    FULL_SCALE_PER_SAMPLE,
    IDLE_CYCLES,
    PREROLL,
    SAMPLES_PER_WORD,
    WINDOW_CMD_W,
    WORD_MASK,
    as_int,
    guarded,
    pack_cmd,
    pack_window_cmd,
    read_results,
    tones,
)
from readout_ref import ReadoutModel

RESET_CYCLES = 5
IDLE_AFTER = 6


def budget(*scenarios):
    """Cycle watchdog limit for a test made of these runs."""
    return sum(sc.words + DRAIN_CYCLES + 40 for sc in scenarios) + IDLE_CYCLES + 100


class IdleItem(CycleItem):
    """One idle cycle, ADC valid low in the first gap cycles of the stretch."""

    kind = "idle"

    def __init__(self, name, index, gap, last):
        super().__init__(name, last)
        self.index = index
        self.tvalid = int(index >= gap)
        # The first cycle of a stretch is not sampled
        self.observe = index > 0


class RunItem(CycleItem):
    """Every input of the readout line in one cycle of a run, from pre-roll to drain."""

    kind = "run"

    def __init__(self, name, scenario, word, first, last):
        super().__init__(name, last)
        self.scenario = scenario
        self.word = word
        self.first = first
        self.running = word <= scenario.stop_word
        self.preroll = word < 0
        self.start = word == -PREROLL
        self.stop = word == scenario.stop_word
        self.tdata = 0
        self.tvalid = 1
        self.window = 0
        self.freq = 0
        self.phase = 0
        self.cfg = 0


class Observation:
    """The item driven in a cycle and the outputs sampled at its end, if it is sampled."""

    def __init__(self, item, outputs):
        self.item = item
        self.outputs = outputs


class ReadoutSequence(CycleSequence):
    """Base of the scenarios: reset, idle stretches and runs with their pre-roll and drain."""

    async def reset(self):
        await self.send(ResetItem("reset", RESET_CYCLES))
        await self.idle(IDLE_CYCLES)

    async def idle(self, cycles, gap_cycles=0):
        """Idle cycles, the first gap_cycles with ADC valid low."""
        item = None
        for index in range(cycles):
            item = IdleItem(f"idle_{self.count}", index, gap_cycles, index == cycles - 1)
            await self.send(item)
        # Wait for the stretch's checks
        await item.done.wait()

    async def run(self, sc, idle_after=IDLE_AFTER):
        """Drive one run with its pre-roll and drain. The scoreboard checks it in the idle after."""
        adc = sc.adc_words()
        stop = sc.stop_word
        junk = random.Random(sc.words)
        first_word = -PREROLL
        last_word = stop + DRAIN_CYCLES
        for word in range(first_word, last_word + 1):
            item = RunItem(f"run_{self.count}", sc, word, word == first_word, word == last_word)
            running = item.running
            if item.preroll:
                # Words offered in the pre-roll are ignored and their gaps never counted
                item.tdata = junk.getrandbits(128)
                item.tvalid = junk.getrandbits(1)
            else:
                item.tdata = adc[word] if running else 0
                item.tvalid = int(not (running and word in sc.gaps))
            window = freq = phase = 0
            cfg = 0
            target = word + CMD_LEAD
            for tone in range(sc.tones):
                shift = CMD_W * tone
                if word < stop:
                    if target in sc.windows[tone]:
                        window |= pack_window_cmd(target, sc.windows[tone][target]) << (
                            WINDOW_CMD_W * tone
                        )
                    for table, name in ((sc.freq_cmds[tone], "freq"), (sc.phase_cmds[tone], "phase")):
                        if target in table:
                            offset, arg = table[target]
                            if name == "freq":
                                freq |= pack_cmd(target, offset, arg) << shift
                            else:
                                phase |= pack_cmd(target, offset, arg) << shift
                cfg |= sc.cfg_at(tone, max(word, 0)).pack() << (CFG_W * tone)
            item.window = window
            item.freq = freq
            item.phase = phase
            item.cfg = cfg
            await self.send(item)
        await self.idle(idle_after)

    async def run_all(self, name, scenarios):
        """Reset, then each run in turn, all under the cycle watchdog."""
        self.begin(name)
        board = self.board

        async def steps():
            await self.reset()
            for sc in scenarios:
                await self.run(sc)
            print(
                f"{name}: {board.results_checked} fixed results and {board.records_checked} records "
                "checked"
            )

        await guarded(self.dut, steps(), budget(*scenarios), name)
        return board


class ReadoutDriver(CycleDriver):
    """Drives the timebase, ADC words, commands and sets of one readout line."""

    def idle_inputs(self):
        dut = self.dut
        dut.i_word.value = 0
        dut.i_running.value = 0
        dut.i_preroll.value = 0
        dut.i_start.value = 0
        dut.i_stop.value = 0
        dut.i_adc_tdata.value = 0
        dut.i_adc_tvalid.value = 1
        dut.i_window_cmd.value = 0
        dut.i_freq_cmd.value = 0
        dut.i_phase_cmd.value = 0

    async def reset(self, item):
        dut = self.dut
        self.idle_inputs()
        dut.i_disc_cfg.value = 0
        dut.i_rst_n.value = 0
        self.context.item = item
        for _ in range(item.cycles):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive_run(self, item):
        dut = self.dut
        dut.i_word.value = item.word & WORD_MASK
        dut.i_running.value = int(item.running)
        dut.i_preroll.value = int(item.preroll)
        dut.i_start.value = int(item.start)
        dut.i_stop.value = int(item.stop)
        dut.i_adc_tdata.value = item.tdata
        dut.i_adc_tvalid.value = item.tvalid
        dut.i_window_cmd.value = item.window
        dut.i_freq_cmd.value = item.freq
        dut.i_phase_cmd.value = item.phase
        dut.i_disc_cfg.value = item.cfg

    def apply(self, item):
        if item.kind == "idle":
            # The sets stay as the last run left them
            self.idle_inputs()
            self.dut.i_adc_tvalid.value = item.tvalid
        else:
            self.drive_run(item)


class ReadoutMonitor(CycleMonitor):
    """Samples the result, overlap, gap and ready outputs at the end of every driven cycle."""

    def build_phase(self):
        super().build_phase()
        self.tones = tones()

    def unsampled(self, item):
        return Observation(item, None)

    def sample(self, item):
        """Fixed results, records, overlap and gap pulses and ready of this cycle."""
        dut = self.dut
        name = self.context.name
        fixed = read_results(dut.o_fixed, self.tones, name)
        records = read_results(dut.o_record, self.tones, name)
        try:
            overlap = as_int(dut.o_overlap)
            gap = as_int(dut.o_adc_gap)
            ready = as_int(dut.o_adc_tready)
        except ValueError as error:
            raise AssertionError(f"{name}: unknown control output: {error}") from error
        return Observation(item, (fixed, records, overlap, gap, ready))


class ReadoutPredictor(uvm_subscriber):
    """Runs the reference on each run's scenario, from the NCO state the last run left."""

    def build_phase(self):
        self.tones = tones()
        self.nco_state = [(0, 0)] * self.tones
        self.context = ConfigDB().get(self, "", "CONTEXT")
        self.ap = uvm_analysis_port("ap", self)

    def write(self, observation):
        item = observation.item
        if item.kind == "reset":
            self.nco_state = [(0, 0)] * self.tones
        elif item.kind == "run" and item.first:
            sc = item.scenario
            model = ReadoutModel(sc, self.nco_state)
            print(
                f"{self.context.name}: run of {sc.words} words after a pre-roll of {PREROLL}, "
                f"stop word {sc.stop_word}, {len(model.results)} results expected"
            )
            self.nco_state = model.nco_end
            self.ap.write(model)


class ReadoutScoreboard(uvm_subscriber):
    """Collects each run's outputs and checks them against the reference when the run's
    trailing idle cycles end. Idle cycles must be quiet with ADC ready high."""

    def build_phase(self):
        self.context = ConfigDB().get(self, "", "CONTEXT")
        self.expected = uvm_tlm_analysis_fifo("expected", self)
        self.expected_port = uvm_get_port("expected_port", self)
        self.worst_fraction = 0.0
        self.results_checked = 0
        self.records_checked = 0
        self.worst_record_delay = 0
        self.stray = []
        self.collected = None
        self.pending = None
        self.expected_export = self.expected.analysis_export

    def connect_phase(self):
        self.expected_port.connect(self.expected.get_export)

    @property
    def test_name(self):
        return self.context.name

    def write(self, observation):
        item = observation.item
        if item.kind == "idle":
            self.idle_cycle(item, observation.outputs)
        elif item.kind == "run":
            self.run_cycle(item, observation.outputs)

    def idle_cycle(self, item, outputs):
        if outputs is not None:
            fixed, records, overlap, gap, ready = outputs
            if fixed or records or overlap or gap:
                self.stray.append((item.index, fixed, records, overlap, gap))
            assert ready == 1, f"{self.test_name}: o_adc_tready low in an idle cycle"
        if not item.last:
            return
        stray = self.stray
        self.stray = []
        assert not stray, f"{self.test_name}: outputs while idle: {stray[:4]}"
        if self.pending is not None:
            collected = self.pending
            self.pending = None
            got, model = self.expected_port.try_get()
            assert got, f"{self.test_name}: no reference for the run"
            self.check(collected["scenario"], model, collected["fixed"], collected["records"],
                       collected["overlaps"], collected["gaps"])
        item.done.set()

    def run_cycle(self, item, outputs):
        sc = item.scenario
        word = item.word
        if item.first:
            self.collected = {"scenario": sc, "fixed": [], "records": [],
                              "overlaps": [0] * sc.tones, "gaps": []}
        collected = self.collected
        fixed, records, overlap, gap, ready = outputs
        if item.running and word > -PREROLL:
            assert ready == 1, f"{self.test_name}: o_adc_tready low in cycle W={word}"
        for tone, fields in fixed:
            collected["fixed"].append((word, tone, fields))
        for tone, fields in records:
            collected["records"].append((word, tone, fields))
        for tone in range(sc.tones):
            collected["overlaps"][tone] += bin(
                (overlap >> (SAMPLES_PER_WORD * tone)) & 0xFF
            ).count("1")
        if gap:
            collected["gaps"].append(word)
        if word > 0 and word % 2048 == 0:
            print(f"{self.test_name}: cycle W={word}, {len(collected['records'])} records so far")
        if item.last:
            self.pending = collected
            self.collected = None

    def _check_sums(self, label, fields, result, errors):
        """Fields and I/Q of one observed result against its expected window."""
        for name in ("word", "offset", "seq", "truncated", "aborted"):
            if fields[name] != result[name]:
                errors.append(f"{label}: {name} {fields[name]} expected {result[name]}")
        tolerance = dsp.integral_tolerance(result["length"])
        worst = 0.0
        for name in ("i", "q"):
            error = abs(fields[name] - result[name])
            worst = max(worst, error / (result["length"] * FULL_SCALE_PER_SAMPLE))
            if error > tolerance:
                errors.append(
                    f"{label}: {name.upper()} {fields[name]} expected {result[name]:.1f} "
                    f"error {error:.0f} over the tolerance {tolerance}"
                )
        return worst

    def check(self, sc, model, fixed_seen, records_seen, overlaps, gaps):
        errors = []
        worst = 0.0
        # Fixed path: the last close of each tone and word, RESULT_LATENCY after the word
        last_close = {}
        for result in model.results:
            key = (result["tone"], result["cycle"])
            if key not in last_close or result["offset"] > last_close[key]["offset"]:
                last_close[key] = result
        seen = {}
        for cycle, tone, fields in fixed_seen:
            seen.setdefault((tone, cycle), []).append(fields)
        fixed_bits = {}
        for key in sorted(set(last_close) | set(seen)):
            tone, cycle = key
            got = seen.get(key, [])
            if key not in last_close or len(got) != 1:
                errors.append(f"tone {tone} cycle W={cycle}: {len(got)} fixed results, expected "
                              f"{int(key in last_close)}")
                continue
            result = last_close[key]
            fields = got[0]
            label = f"tone {tone} seq {result['seq']} fixed close {result['end']}"
            worst = max(worst, self._check_sums(label, fields, result, errors))
            verdicts = [cfg.judge(fields["i"], fields["q"]) for cfg in result["cfgs"]]
            bits = (bool(fields["state"]), bool(fields["leak"]))
            if bits not in verdicts:
                errors.append(f"{label}: state/leak {bits}, expected one of {verdicts} "
                              f"for I {fields['i']} Q {fields['q']}")
            fixed_bits[(tone, result["seq"])] = bits
            self.results_checked += 1
        # Records: every window once per tone, in window order
        for tone in range(sc.tones):
            want = [r for r in model.results if r["tone"] == tone]
            got = [(cycle, fields) for cycle, t, fields in records_seen if t == tone]
            if len(got) != len(want):
                errors.append(f"tone {tone}: {len(got)} records, expected {len(want)}")
            for (cycle, fields), result in zip(got, want):
                label = f"tone {tone} seq {result['seq']} record close {result['end']}"
                worst = max(worst, self._check_sums(label, fields, result, errors))
                verdicts = [cfg.judge(fields["i"], fields["q"]) for cfg in result["record_cfgs"]]
                bits = (bool(fields["state"]), bool(fields["leak"]))
                if bits not in verdicts:
                    errors.append(f"{label}: state/leak {bits}, expected one of {verdicts}")
                marked = fixed_bits.get((tone, result["seq"]))
                if marked is not None and bits != marked:
                    errors.append(f"{label}: last close carries {bits}, fixed path gave {marked}")
                self.worst_record_delay = max(self.worst_record_delay, cycle - result["end"] // 8)
                self.records_checked += 1
        for tone in range(sc.tones):
            if overlaps[tone] != model.truncations[tone]:
                errors.append(
                    f"tone {tone}: {overlaps[tone]} overlap bits, expected {model.truncations[tone]}"
                )
        running_gaps = len([w for w in sc.gaps if w <= sc.stop_word])
        if len(gaps) != running_gaps:
            errors.append(
                f"{len(gaps)} ADC gap pulses in cycles {gaps[:8]}, expected {running_gaps}"
            )
        self.worst_fraction = max(self.worst_fraction, worst)
        print(
            f"{self.test_name}: {len(fixed_seen)} fixed results and {len(records_seen)} records seen, "
            f"{len(model.results)} windows expected, worst I/Q error {worst:.3e} of full scale "
            f"(limit {2.0**-14:.3e}), overlap bits {overlaps}, gap pulses {len(gaps)}, "
            f"longest close word to record {self.worst_record_delay} cycles"
        )
        for line in errors[:25]:
            print(f"{self.test_name}: MISMATCH {line}")
        assert not errors, f"{self.test_name}: {len(errors)} mismatches"


class ReadoutEnv(CycleEnv):
    driver_class = ReadoutDriver
    monitor_class = ReadoutMonitor
    predictor_class = ReadoutPredictor
    scoreboard_class = ReadoutScoreboard


class ReadoutTest(CycleTest):
    env_class = ReadoutEnv
