"""Boxcar integrator tests."""

import cocotb
import numpy as np

from boxcar_bench import Plan, run_plan
from boxcar_ref import MAX_LENGTH, PRODUCT_LIMIT, SAMPLES_PER_WORD


def expect(plan, reference, run, checks):
    """Assert that the reference gives the windows of a run the flags that a test intends."""
    by_start = {w.start: w for w in run.windows}
    for start, (end, truncated, aborted) in checks.items():
        window = by_start[start]
        got = (window.end, window.truncated, window.aborted)
        assert got == (end, truncated, aborted), f"test intent: window at {start} gives {got}"


@cocotb.test()
async def test_back_to_back_four(dut):
    """Two 4-sample windows at samples 800 and 804 give two results."""
    plan = Plan("back_to_back_four", seed=11)
    plan.idle(3)
    run = plan.run({800: 4, 804: 4}, stop_word=110)
    await run_plan(dut, plan, lambda p, r: expect(
        p, r, run, {800: (803, False, False), 804: (807, False, False)}))


@cocotb.test()
async def test_eight_single_samples(dut):
    """Eight one-sample windows fill one word, then again at the start of the run."""
    plan = Plan("eight_single_samples", seed=12)
    plan.idle(2)
    starts = {8 * 40 + offset: 1 for offset in range(8)}
    starts.update({offset: 1 for offset in range(8)})
    run = plan.run(starts, stop_word=45)
    await run_plan(dut, plan, lambda p, r: expect(
        p, r, run, {s: (s, False, False) for s in starts}))


@cocotb.test()
async def test_carried_then_singles(dut):
    """A window carried from earlier words closes on sample 0, then seven one-sample windows."""
    plan = Plan("carried_then_singles", seed=13)
    plan.idle(2)
    word = 30
    starts = {8 * word - 21: 22}
    starts.update({8 * word + offset: 1 for offset in range(1, 8)})
    # The same after a window that spans exactly one word boundary
    starts.update({8 * (word + 3) - 1: 2})
    starts.update({8 * (word + 3) + offset: 1 for offset in range(1, 8)})
    run = plan.run(starts, stop_word=word + 6)
    await run_plan(dut, plan, lambda p, r: expect(
        p, r, run, {8 * word - 21: (8 * word, False, False),
                    8 * (word + 3) - 1: (8 * (word + 3), False, False)}))


@cocotb.test()
async def test_every_length(dut):
    """Every length 1 to 16 back to back over many words, mixed with long windows."""
    plan = Plan("every_length", seed=14)
    plan.idle(2)
    starts = {}
    sample = 3
    longs = [MAX_LENGTH, 17, 1000, 4095, 8, 65535, 9, 12345]
    for round_index in range(4):
        for length in range(1, 17):
            starts[sample] = length
            sample += length
        for length in (range(16, 0, -1) if round_index % 2 else range(1, 17)):
            starts[sample] = length
            sample += length
        long = longs[2 * round_index]
        starts[sample] = long
        sample += long
        starts[sample] = longs[2 * round_index + 1]
        sample += longs[2 * round_index + 1]
    stop_word = sample // SAMPLES_PER_WORD + 3
    run = plan.run(starts, stop_word=stop_word)

    def intent(p, r):
        assert not any(w.truncated or w.aborted for w in run.windows)
        assert len(run.windows) == len(starts)

    await run_plan(dut, plan, intent)


@cocotb.test()
async def test_truncation(dut):
    """Cuts inside one word, by a start on sample 0 of the next word, and of a long window."""
    plan = Plan("truncation", seed=15)
    plan.idle(2)
    starts = {
        # Inside word 10: 81 cut by 83, which is cut by 86
        81: 6, 83: 10, 86: 2,
        # Sample 0 of word 21 cuts the window from 165 at offset 7 of word 20
        165: 20, 168: 3,
        # A long window cut several words later, on sample 0 and on sample 5
        240: 5000, 320: 4, 400: 3000, 533: 1,
        # Back to back on the boundary is no cut
        600: 8, 608: 1,
        # A chain of cuts over every sample of one word
        703: 9, 704: 9, 705: 9, 706: 9, 707: 9, 708: 9, 709: 9, 710: 9, 711: 9,
    }
    run = plan.run(starts, stop_word=100)
    await run_plan(dut, plan, lambda p, r: expect(p, r, run, {
        81: (82, True, False), 83: (85, True, False), 86: (87, False, False),
        165: (167, True, False), 240: (319, True, False), 400: (532, True, False),
        600: (607, False, False), 703: (703, True, False), 711: (719, False, False)}))


@cocotb.test()
async def test_stop_in_burst(dut):
    """STOP in the middle of a burst aborts the open window alone and drops later starts."""
    plan = Plan("stop_in_burst", seed=16)
    plan.idle(2)
    stop = 50
    starts = {8 * stop + offset: 1 for offset in range(0, 6)}
    starts[8 * stop + 6] = 30
    # Starts after the stop word, some already delivered when STOP arrives
    starts.update({8 * (stop + 1) + offset: 1 for offset in range(8)})
    starts[8 * (stop + 5) + 2] = 4
    starts[8 * (stop + 20)] = 4
    # A window that ends on the last sample of the stop word ends normally
    run = plan.run(starts, stop_word=stop)
    second = plan.run({8 * 3 + 4: 4, 8 * 4 + 1: 100, 8 * 6 + 7: 1}, stop_word=6)
    third = plan.run({8 * 2 + 7: 1, 8 * 2 + 3: 5}, stop_word=2)

    def intent(p, r):
        expect(p, r, run, {8 * stop + 6: (8 * stop + 7, False, True)})
        expect(p, r, second, {8 * 4 + 1: (8 * 6 + 6, True, False), 8 * 6 + 7: (8 * 6 + 7,
                                                                                False, False)})
        expect(p, r, third, {8 * 2 + 3: (8 * 2 + 6, True, False)})
        assert len(run.windows) == 7 and r.aborted == 1

    await run_plan(dut, plan, intent)


@cocotb.test()
async def test_full_scale_longest(dut):
    """Full-scale products over the longest window reach 2^46 exactly."""
    plan = Plan("full_scale_longest", seed=17)
    plan.idle(2)

    def full(samples, sign):
        return (np.full(samples, sign * PRODUCT_LIMIT), np.full(samples, -sign * PRODUCT_LIMIT))

    first = plan.run({5: MAX_LENGTH}, stop_word=MAX_LENGTH // 8 + 2,
                     products=lambda n: full(n, 1))
    second = plan.run({0: MAX_LENGTH, MAX_LENGTH: MAX_LENGTH},
                      stop_word=MAX_LENGTH // 8 * 2 + 1, products=lambda n: full(n, -1))

    def intent(p, r):
        assert first.windows[0].i == 1 << 46 and first.windows[0].q == -(1 << 46)
        assert all(w.i == -(1 << 46) and w.q == 1 << 46 for w in second.windows)

    await run_plan(dut, plan, intent)


@cocotb.test()
async def test_start_after_reset(dut):
    """A run that starts in the first cycle after reset, with a window on sample 0."""
    plan = Plan("start_after_reset", seed=18)
    run = plan.run({0: 1, 1: 7, 8: 16, 24: 3}, stop_word=5)
    await run_plan(dut, plan, lambda p, r: expect(p, r, run, {0: (0, False, False)}))


def random_starts(rng, words, mode):
    """A random window program: at most eight starts per word, any lengths."""
    starts = {}
    sample = rng.randrange(8)
    limit = SAMPLES_PER_WORD * words
    while sample < limit:
        pick = rng.random()
        if pick < 0.6:
            length = rng.randint(1, 16)
        elif pick < 0.9:
            length = rng.randint(17, 300)
        elif pick < 0.98:
            length = rng.randint(301, 5000)
        else:
            length = rng.randint(5001, MAX_LENGTH)
        starts[sample] = length
        if mode == "back to back":
            gap = length
        elif mode == "dense":
            gap = rng.choice([1, 1, 1, 2, 3, length, length + 1, rng.randint(1, 40)])
        else:
            gap = rng.choice([1, 2, 5, length, length + rng.randint(1, 20), rng.randint(1, 400)])
        sample += max(1, min(gap, 20000))
    return starts


@cocotb.test()
async def test_random_programs(dut):
    """Random window programs with random STOP, several runs each, on fixed seeds."""
    modes = ["back to back", "dense", "mixed"]
    total = 0
    for seed in range(1, 13):
        plan = Plan(f"random_{seed}", seed=1000 + seed)
        rng = plan.rng
        plan.idle(rng.randint(0, 5))
        for _ in range(rng.randint(2, 4)):
            words = rng.randint(20, 700)
            starts = random_starts(rng, words, modes[rng.randrange(3)])
            # STOP at the end of the program or in the middle of it
            stop_word = words + 3 if rng.random() < 0.3 else rng.randint(0, words)
            plan.run(starts, stop_word=stop_word)
            plan.idle(rng.randint(0, 3))
        _, reference = await run_plan(dut, plan)
        total += reference.windows
    print(f"random programs: {total} windows checked")
