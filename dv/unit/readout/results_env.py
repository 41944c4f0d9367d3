"""Result path testbench components."""

from cocotb.triggers import RisingEdge
from pyuvm import (
    ConfigDB,
    uvm_analysis_port,
    uvm_get_port,
    uvm_subscriber,
    uvm_tlm_analysis_fifo,
)

from cycle_env import CycleDriver, CycleEnv, CycleItem, CycleMonitor, CycleSequence, CycleTest, ResetItem
from readout_bench import guarded
from results_bench import (
    BOXCAR_LATENCY,
    DRAIN,
    RESULT_LATENCY,
    RESULT_W,
    TAG_MASK,
    pack_close,
    read_result,
)

RESET_CYCLES = 4


class CloseItem(CycleItem):
    """Word, start, close vector and set of one cycle of a run."""

    kind = "run"

    def __init__(self, name, run, cycle, close, first, last):
        super().__init__(name, last)
        self.run = run
        self.cycle = cycle
        self.word = run.base + cycle
        self.start = int(cycle == 0)
        self.close = close
        self.cfg = run.cfg_at(cycle).pack()
        self.first = first


class Observation:
    """The item of a cycle and the fixed result and record seen at its end."""

    def __init__(self, item, fixed, record):
        self.item = item
        self.fixed = fixed
        self.record = record


class Prediction:
    """Expected fixed results by word and records in window order, each with its verdicts."""

    def __init__(self, fixed, records):
        self.fixed = fixed
        self.records = records


class ResultsSequence(CycleSequence):
    """Base of the scenarios: a reset and one run of closes."""

    async def reset(self):
        await self.send(ResetItem("reset", RESET_CYCLES))

    async def run(self, run):
        total = run.words + DRAIN
        print(f"{self.env.context.name}: {total} cycles from word {run.base}, "
              f"{sum(len(v) for v in run.closes.values())} closes")
        item = None
        for cycle in range(total):
            close_word = cycle - BOXCAR_LATENCY
            vector = 0
            for offset, seq, flags, i_sum, q_sum in run.closes.get(close_word, []):
                packed = pack_close(run.base + close_word, offset, seq, flags, i_sum, q_sum)
                vector |= packed << (RESULT_W * offset)
            item = CloseItem(f"cycle_{cycle}", run, cycle, vector, cycle == 0, cycle == total - 1)
            await self.send(item)
        # Wait for the run's checks
        await item.done.wait()

    async def run_one(self, name, run, limit=None):
        self.begin(name)

        async def steps():
            await self.reset()
            await self.run(run)

        await guarded(self.dut, steps(), limit or run.words + DRAIN + 100, name)
        return self.board


class ResultsDriver(CycleDriver):
    """Drives the closes as the boxcar does and the set as the register file does."""

    async def reset(self, item):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_word.value = 0
        dut.i_start.value = 0
        dut.i_close.value = 0
        dut.i_cfg.value = 0
        self.context.item = item
        for _ in range(item.cycles):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)

    def apply(self, item):
        dut = self.dut
        dut.i_word.value = item.word
        dut.i_start.value = item.start
        dut.i_close.value = item.close
        dut.i_cfg.value = item.cfg


class ResultsMonitor(CycleMonitor):
    """Samples o_fixed and o_record at the end of every driven cycle."""

    def unsampled(self, item):
        return Observation(item, None, None)

    def sample(self, item):
        dut = self.dut
        try:
            fixed = read_result(dut.o_fixed)
            record = read_result(dut.o_record)
        except ValueError as error:
            raise AssertionError(
                f"{self.context.name}: unknown output in cycle {item.cycle}: {error}"
            ) from error
        return Observation(item, fixed, record)


class ResultsPredictor(uvm_subscriber):
    """Gives the reference of a run when it starts: each word's last close on the fixed
    path, every close in window order on the records, and the discriminator verdicts of the
    sets that may judge each one."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def write(self, observation):
        item = observation.item
        if item.kind != "run" or not item.first:
            return
        run = item.run
        fixed = []
        for word in sorted(run.closes):
            offset, seq, flags, i_sum, q_sum = run.closes[word][-1]
            want = {"word": (run.base + word) & TAG_MASK, "offset": offset, "seq": seq,
                    "truncated": flags[0], "aborted": flags[1], "i": i_sum, "q": q_sum}
            verdicts = [cfg.judge(i_sum, q_sum) for cfg in run.allowed(word)]
            fixed.append((word, word + RESULT_LATENCY, want, verdicts))
        records = run.expected()
        for want in records:
            want["tag"] = (run.base + want["word"]) & TAG_MASK
            want["verdicts"] = [cfg.judge(want["i"], want["q"]) for cfg in run.allowed(want["word"])]
        self.ap.write(Prediction(fixed, records))


class ResultsScoreboard(uvm_subscriber):
    """Collects a run's fixed results and records, and checks them when the run ends."""

    def build_phase(self):
        self.context = ConfigDB().get(self, "", "CONTEXT")
        self.expected = uvm_tlm_analysis_fifo("expected", self)
        self.expected_port = uvm_get_port("expected_port", self)
        self.expected_export = self.expected.analysis_export
        self.checked = 0
        self.worst_wait = 0
        self.fixed_seen = {}
        self.records = []

    def connect_phase(self):
        self.expected_port.connect(self.expected.get_export)

    @property
    def test_name(self):
        return self.context.name

    def write(self, observation):
        item = observation.item
        if item.kind != "run":
            return
        cycle = item.cycle
        if item.first:
            self.fixed_seen = {}
            self.records = []
        if observation.fixed:
            self.fixed_seen.setdefault(cycle, []).append(observation.fixed)
        if observation.record:
            self.records.append((cycle, observation.record))
        if cycle and cycle % 1000 == 0:
            print(f"{self.test_name}: cycle {cycle}, {len(self.records)} records so far")
        if item.last:
            got, prediction = self.expected_port.try_get()
            assert got, f"{self.test_name}: no reference for the run"
            self.check(prediction, self.fixed_seen, self.records)
            item.done.set()

    def check(self, prediction, fixed_seen, records):
        errors = []
        # Fixed path: the last close of each word, RESULT_LATENCY cycles after it
        fixed_bits = {}
        for word, cycle, want, verdicts in prediction.fixed:
            got = fixed_seen.pop(cycle, [])
            if len(got) != 1:
                errors.append(f"word {word}: {len(got)} fixed results in cycle {cycle}")
                continue
            result = got[0]
            for name, value in want.items():
                if result[name] != value:
                    errors.append(f"word {word} fixed: {name} {result[name]} expected {value}")
            bits = (bool(result["state"]), bool(result["leak"]))
            if bits not in verdicts:
                errors.append(f"word {word} fixed: state/leak {bits} not in {verdicts}")
            fixed_bits[word] = bits
        for cycle, extra in fixed_seen.items():
            errors.append(f"cycle {cycle}: unexpected fixed result {extra}")
        # Records: every close once, in window order
        order = prediction.records
        if len(records) != len(order):
            errors.append(f"{len(records)} records, expected {len(order)}")
        for (cycle, record), want in zip(records, order):
            label = f"record seq {want['seq']} word {want['word']} offset {want['offset']}"
            for name in ("offset", "seq", "truncated", "aborted", "i", "q"):
                if record[name] != want[name]:
                    errors.append(f"{label}: {name} {record[name]} expected {want[name]}")
            if record["word"] != want["tag"]:
                errors.append(f"{label}: word tag {record['word']}")
            bits = (bool(record["state"]), bool(record["leak"]))
            verdicts = want["verdicts"]
            if bits not in verdicts:
                errors.append(f"{label}: state/leak {bits} not in {verdicts}")
            if want["last"] and want["word"] in fixed_bits and bits != fixed_bits[want["word"]]:
                errors.append(f"{label}: last close carries {bits}, fixed path gave "
                              f"{fixed_bits[want['word']]}")
            self.worst_wait = max(self.worst_wait, cycle - want["word"])
            self.checked += 1
        print(f"{self.test_name}: {len(records)} records, {len(order)} expected, "
              f"longest close word to record {self.worst_wait} cycles")
        for line in errors[:25]:
            print(f"{self.test_name}: MISMATCH {line}")
        assert not errors, f"{self.test_name}: {len(errors)} mismatches"


class ResultsEnv(CycleEnv):
    driver_class = ResultsDriver
    monitor_class = ResultsMonitor
    predictor_class = ResultsPredictor
    scoreboard_class = ResultsScoreboard


class ResultsTest(CycleTest):
    env_class = ResultsEnv
