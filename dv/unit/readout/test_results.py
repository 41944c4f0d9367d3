"""Result path unit tests: close vectors in, fixed results and ordered records out."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from readout_bench import DiscCfg, guarded, random_cfg, unpack_result

SAMPLES_PER_WORD = 8
BOXCAR_LATENCY = 8
RESULT_LATENCY = 13
TAG_MASK = (1 << 24) - 1
RESULT_W = 144
CFG_W = 137

# A COMMIT accepted in cycle c reaches the live set in cycle c + 1. A result of close word W
# must use the old set when W <= c - 32 and the new one when W >= c + 16, so it is judged by
# a set that was in force in one cycle from W - 15 to W + 32.
COMMIT_OLD = 32
COMMIT_NEW = 16
LIVE_DELAY = 1
SET_FIRST = LIVE_DELAY - COMMIT_NEW
SET_LAST = COMMIT_OLD

# Close bound of one tone: eight in a word, k + 9 in k consecutive words
BURST_EXCESS = 9
DRAIN = 80


def read_result(handle):
    """Fields of a valid etq_result_t output, None when not valid."""
    text = str(handle.value)
    if text[0] not in "01":
        raise ValueError(f"valid bit {text[0]}")
    if text[0] == "0":
        return None
    if any(bit not in "01" for bit in text):
        raise ValueError(f"valid result with unknown bits {text}")
    return unpack_result(int(text, 2))


def pack_close(word, offset, seq, flags, i_sum, q_sum):
    """Pack a valid etq_result_t as the boxcar gives it, state and leak zero."""
    truncated, aborted = flags
    return (
        (1 << 143)
        | ((word & TAG_MASK) << 119)
        | ((offset & 7) << 116)
        | ((seq & 0xFFFF) << 100)
        | (truncated << 99)
        | (aborted << 98)
        | ((i_sum & ((1 << 48) - 1)) << 48)
        | (q_sum & ((1 << 48) - 1))
    )


class CloseBound:
    """Close bound of one tone over words filled in ascending order.

    With S(x) the closes up to word x, the bound holds when S(b) - b never exceeds the
    smallest S(a) - a of an earlier word a by more than BURST_EXCESS.
    """

    def __init__(self):
        self.word = None
        self.here = 0
        self.through = 0
        self.lowest = 0

    def _move(self, word):
        if self.word is None:
            self.lowest = -(word - 1)
        elif word > self.word:
            self.lowest = min(self.lowest, self.through - (word - 1))
        else:
            assert word == self.word, f"word {word} filled after word {self.word}"
            return
        self.word = word
        self.here = 0

    def fits(self, word, extra):
        self._move(word)
        if self.here + extra > SAMPLES_PER_WORD:
            return False
        return (self.through + extra - word) - self.lowest <= BURST_EXCESS

    def add(self, word, count):
        assert self.fits(word, count), f"word {word} breaks the close bound"
        self.here += count
        self.through += count


class ResultsRun:
    """One run: closes per word and the set driven in each cycle."""

    def __init__(self, name, words, base):
        self.name = name
        self.words = words
        self.base = base
        self.closes = {}
        self.counts = {}
        self.bound = CloseBound()
        self.sets = {0: DiscCfg()}
        self.seq = 0

    def add_word(self, word, offsets, rng, flags=None):
        """Closes of one word at the given offsets, with random sums."""
        offsets = sorted(offsets)
        self.bound.add(word, len(offsets))
        self.counts[word] = self.counts.get(word, 0) + len(offsets)
        entries = []
        for offset in offsets:
            # Keep the sums where a 2^30 shift still leaves the projection in play
            scale = rng.choice((20, 30, 40, 46))
            i_sum = rng.randrange(-(1 << scale), 1 << scale)
            q_sum = rng.randrange(-(1 << scale), 1 << scale)
            entry_flags = flags(offset) if flags else (0, 0)
            entries.append((offset, self.seq & 0xFFFF, entry_flags, i_sum, q_sum))
            self.seq += 1
        self.closes.setdefault(word, []).extend(entries)
        self.closes[word].sort()

    def add_sums(self, word, sums):
        """Closes of one word with the given (offset, I, Q)."""
        sums = sorted(sums)
        self.bound.add(word, len(sums))
        self.counts[word] = self.counts.get(word, 0) + len(sums)
        for offset, i_sum, q_sum in sums:
            self.closes.setdefault(word, []).append((offset, self.seq & 0xFFFF, (0, 0), i_sum, q_sum))
            self.seq += 1
        self.closes[word].sort()

    def set_cfg(self, cycle, cfg):
        self.sets[cycle] = cfg

    def cfg_at(self, cycle):
        current = self.sets[0]
        for start in sorted(self.sets):
            if start <= cycle:
                current = self.sets[start]
        return current

    def allowed(self, word):
        cfgs = []
        for cycle in range(word + SET_FIRST, word + SET_LAST + 1):
            cfg = self.cfg_at(cycle)
            if cfg not in cfgs:
                cfgs.append(cfg)
        return cfgs

    def expected(self):
        """Every close in window order, the word's last one marked."""
        order = []
        for word in sorted(self.closes):
            entries = self.closes[word]
            for index, (offset, seq, flags, i_sum, q_sum) in enumerate(entries):
                order.append(
                    {
                        "word": word,
                        "offset": offset,
                        "seq": seq,
                        "truncated": flags[0],
                        "aborted": flags[1],
                        "i": i_sum,
                        "q": q_sum,
                        "last": index == len(entries) - 1,
                    }
                )
        return order


class ResultsBench:
    """Drives etq_tone_results as the boxcar and the register file do."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.checked = 0
        self.worst_wait = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_word.value = 0
        dut.i_start.value = 0
        dut.i_close.value = 0
        dut.i_cfg.value = 0
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)

    async def run(self, run):
        dut = self.dut
        fixed_seen = {}
        records = []
        total = run.words + DRAIN
        print(f"{self.name}: {total} cycles from word {run.base}, "
              f"{sum(len(v) for v in run.closes.values())} closes")
        for cycle in range(total):
            await RisingEdge(dut.i_clk)
            word = run.base + cycle
            dut.i_word.value = word
            dut.i_start.value = int(cycle == 0)
            close_word = cycle - BOXCAR_LATENCY
            vector = 0
            for offset, seq, flags, i_sum, q_sum in run.closes.get(close_word, []):
                packed = pack_close(run.base + close_word, offset, seq, flags, i_sum, q_sum)
                vector |= packed << (RESULT_W * offset)
            dut.i_close.value = vector
            dut.i_cfg.value = run.cfg_at(cycle).pack()
            await ReadOnly()
            try:
                fixed = read_result(dut.o_fixed)
                record = read_result(dut.o_record)
            except ValueError as error:
                raise AssertionError(f"{self.name}: unknown output in cycle {cycle}: {error}")
            if fixed:
                fixed_seen.setdefault(cycle, []).append(fixed)
            if record:
                records.append((cycle, record))
            if cycle and cycle % 1000 == 0:
                print(f"{self.name}: cycle {cycle}, {len(records)} records so far")
        self.check(run, fixed_seen, records)

    def check(self, run, fixed_seen, records):
        errors = []
        # Fixed path: the last close of each word, RESULT_LATENCY cycles after it
        fixed_bits = {}
        for word in sorted(run.closes):
            cycle = word + RESULT_LATENCY
            got = fixed_seen.pop(cycle, [])
            last = run.closes[word][-1]
            if len(got) != 1:
                errors.append(f"word {word}: {len(got)} fixed results in cycle {cycle}")
                continue
            result = got[0]
            offset, seq, flags, i_sum, q_sum = last
            want = {"word": (run.base + word) & TAG_MASK, "offset": offset, "seq": seq,
                    "truncated": flags[0], "aborted": flags[1], "i": i_sum, "q": q_sum}
            for name, value in want.items():
                if result[name] != value:
                    errors.append(f"word {word} fixed: {name} {result[name]} expected {value}")
            verdicts = [cfg.judge(i_sum, q_sum) for cfg in run.allowed(word)]
            bits = (bool(result["state"]), bool(result["leak"]))
            if bits not in verdicts:
                errors.append(f"word {word} fixed: state/leak {bits} not in {verdicts}")
            fixed_bits[word] = bits
        for cycle, extra in fixed_seen.items():
            errors.append(f"cycle {cycle}: unexpected fixed result {extra}")
        # Records: every close once, in window order
        order = run.expected()
        if len(records) != len(order):
            errors.append(f"{len(records)} records, expected {len(order)}")
        for (cycle, record), want in zip(records, order):
            label = f"record seq {want['seq']} word {want['word']} offset {want['offset']}"
            for name in ("offset", "seq", "truncated", "aborted", "i", "q"):
                if record[name] != want[name]:
                    errors.append(f"{label}: {name} {record[name]} expected {want[name]}")
            if record["word"] != (run.base + want["word"]) & TAG_MASK:
                errors.append(f"{label}: word tag {record['word']}")
            bits = (bool(record["state"]), bool(record["leak"]))
            verdicts = [cfg.judge(want["i"], want["q"]) for cfg in run.allowed(want["word"])]
            if bits not in verdicts:
                errors.append(f"{label}: state/leak {bits} not in {verdicts}")
            if want["last"] and want["word"] in fixed_bits and bits != fixed_bits[want["word"]]:
                errors.append(f"{label}: last close carries {bits}, fixed path gave "
                              f"{fixed_bits[want['word']]}")
            self.worst_wait = max(self.worst_wait, cycle - want["word"])
            self.checked += 1
        print(f"{self.name}: {len(records)} records, {len(order)} expected, "
              f"longest close word to record {self.worst_wait} cycles")
        for line in errors[:25]:
            print(f"{self.name}: MISMATCH {line}")
        assert not errors, f"{self.name}: {len(errors)} mismatches"


async def run_one(dut, name, run, limit=None):
    bench = ResultsBench(dut, name)

    async def body():
        await bench.reset()
        await bench.run(run)

    await guarded(dut, body(), limit or run.words + DRAIN + 100, name)
    return bench


def random_offsets(rng, count):
    return rng.sample(range(SAMPLES_PER_WORD), count)


@cocotb.test()
async def test_eight_closes_in_one_word(dut):
    """Eight one-sample closes in one word, a carried close and seven, and single closes."""
    rng = random.Random(201)
    run = ResultsRun("eight_closes", 400, 1000)
    run.set_cfg(0, random_cfg(rng))
    word = 20
    for pattern in ([0, 1, 2, 3, 4, 5, 6, 7], [0, 1, 2, 3, 4, 5, 6, 7], [7], [0],
                    [3, 7], [0, 2, 4, 6], [1, 2, 3, 4, 5, 6, 7], [5]):
        run.add_word(word, pattern, rng)
        word += 12
    # Two full words as close as the bound allows, the second with flags
    run.add_word(word, range(8), rng)
    run.add_word(word + 7, range(8), rng, flags=lambda o: (int(o == 3), int(o == 7)))
    print("eight_closes: full words, partial words and flags")
    await run_one(dut, "eight_closes", run)


@cocotb.test()
async def test_bursts_at_the_bound(dut):
    """Random closes up to the bound, random sets changing under traffic, tags wrapping."""
    rng = random.Random(202)
    words = 3000
    run = ResultsRun("bursts", words, TAG_MASK + 1 - 1500)
    for cycle in range(0, words, 37):
        run.set_cfg(cycle, random_cfg(rng))
    for word in range(16, words - 40):
        room = SAMPLES_PER_WORD
        while room and not run.bound.fits(word, room):
            room -= 1
        if room == 0:
            continue
        choice = rng.random()
        if choice < 0.25:
            count = room
        elif choice < 0.5:
            count = 0
        else:
            count = rng.randint(1, room)
        if count:
            run.add_word(word, random_offsets(rng, count), rng)
    print(f"bursts: {sum(run.counts.values())} closes in {len(run.counts)} words")
    bench = await run_one(dut, "bursts", run)
    print(f"bursts: {bench.checked} records checked")


@cocotb.test()
async def test_commit_around_burst(dut):
    """A set change in each cycle from 24 before to 40 after a burst of eight closes."""
    rng = random.Random(203)
    spacing = 100
    delays = list(range(-24, 41))
    words = 40 + spacing * len(delays)
    run = ResultsRun("commit_burst", words, 5000)
    # The two sets disagree on the state of nearly every result
    first = DiscCfg(10, 90000, 30000, 0, 1 << 35)
    second = DiscCfg(10, -90000, -30000, 0, -(1 << 35))
    run.set_cfg(0, first)
    current = first
    required = {"old": 0, "new": 0, "either": 0}
    word = 30
    for delay in delays:
        # Eight closes in the burst word, three more in the next, the most the bound allows
        run.add_word(word, range(8), rng)
        run.add_word(word + 1, [1, 4, 6], rng)
        commit = word + delay
        following = second if current == first else first
        run.set_cfg(commit + LIVE_DELAY, following)
        current = following
        for close_word in (word, word + 1):
            if close_word <= commit - COMMIT_OLD:
                required["old"] += 1
            elif close_word >= commit + COMMIT_NEW:
                required["new"] += 1
            else:
                required["either"] += 1
        word += spacing
    print(f"commit_burst: {len(delays)} bursts, close words needing the old set "
          f"{required['old']}, the new set {required['new']}, either {required['either']}")
    bench = await run_one(dut, "commit_burst", run)
    print(f"commit_burst: {bench.checked} records checked")


@cocotb.test()
async def test_saturation_boundaries(dut):
    """Inputs just inside and just outside the 24-bit range after every shift, on both paths."""
    rng = random.Random(204)
    limit = 1 << 23
    values = [limit - 1, limit, 2 * limit - 1, 2 * limit, 1 << 40, -limit, -limit - 1,
              -2 * limit, -2 * limit - 1, -(1 << 40), 0, -1]
    spacing = 60
    groups = []
    for shift in range(32):
        for part in ("i", "q"):
            groups.append((shift, part))
    run = ResultsRun("saturation", 40 + spacing * len(groups), 3000)
    cases = 0
    for index, (shift, part) in enumerate(groups):
        amount = min(shift, 24)
        # A 1 on the tested part: state is P at the top of the range, leak is P above the bottom
        cfg = DiscCfg(shift, int(part == "i"), int(part == "q"), limit - 2, -limit)
        word = 30 + spacing * index
        run.set_cfg(0 if index == 0 else word - 20, cfg)
        sums = []
        for value in values:
            scaled = value * (1 << amount) + rng.randrange(1 << amount)
            if not -(1 << 47) <= scaled < (1 << 47):
                continue
            other = rng.randrange(-(1 << 47), 1 << 47)
            sums.append((scaled, other) if part == "i" else (other, scaled))
        # Three closes in each of four words, so some take the fixed path and some the serial
        for group in range(0, len(sums), 3):
            chunk = sums[group : group + 3]
            offsets = sorted(rng.sample(range(8), len(chunk)))
            run.add_sums(word + group // 3 * 2, [(o, i, q) for o, (i, q) in zip(offsets, chunk)])
            cases += len(chunk)
    print(f"saturation: {cases} closes over shifts 0 to 31 on I and on Q")
    bench = await run_one(dut, "saturation", run)
    print(f"saturation: {bench.checked} records checked")
