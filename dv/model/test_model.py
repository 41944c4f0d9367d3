"""Checks of the transaction model against rules worked out by hand."""

import numpy as np
import pytest

from . import regmap as rm
from .block import BlockModel
from .registers import ModelAmbiguity
from .script import Script
from .sequencer import first_late, rate_excess
from .stimulus import AdcStimulus, ToneTrain

DRIVE0 = rm.DRIVE_QUEUE_FIRST


def predict(script, adc=None, horizon=4000, build=rm.LARGE, **kwargs):
    adc = adc or AdcStimulus(build.n_lines)
    writes = script.timed()
    return BlockModel(build, writes, adc, horizon, **kwargs).predict(), writes


def envelope(script, channel, groups=8, ei=12000, eq=-3000):
    script.envelope(channel, [(ei, eq)] * (8 * groups))


def issues(prediction, queue):
    return prediction.queues[queue].issues


def test_idle_issue_and_pending_limit():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 4)
    for word in range(0, 11):
        s.push_drive(0, rm.play(8 * word, 0))
    s.wait(20)
    s.start()
    p, _ = predict(s)
    run = p.runs[0]
    got = issues(p, DRIVE0)
    # While idle W(c) is -16, so words 0 to 8 issue and fill the nine pending places
    assert [i.cycle < run.first for i in got] == [True] * 9 + [False] * 2
    # Word 0 reaches its unit at W = -15, in the second pre-roll cycle, which frees a place for word 9
    assert got[9].cycle == run.first + 1 == run.w0 - 15
    assert got[10].cycle == run.w0 - 14
    assert not any(i.late for i in got)
    assert [start.sample for start in p.players[(0, 0)].starts] == [8 * w for w in range(11)]


def test_pre_roll_issue_from_word_sixteen():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 4)
    for word in range(16, 27):
        s.push_drive(0, rm.play(8 * word, 0))
    s.wait(20)
    s.start()
    p, _ = predict(s)
    run = p.runs[0]
    got = issues(p, DRIVE0)
    # Word 16 is within LEAD + AHEAD from W = -8 on, word 16 is delivered at W = 1
    assert [i.cycle - run.w0 for i in got] == list(range(-8, 1)) + [1, 2]
    assert not any(i.late for i in got)


def test_push_to_issue_and_ahead_limit():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 4)
    s.start()
    s.wait(300)
    s.push_drive(0, rm.play(8 * 1000 + 3, 0))
    p, writes = predict(s)
    w0 = p.runs[0].w0
    push_cycle = writes[-1][0]
    (issue,) = issues(p, DRIVE0)
    assert push_cycle + 4 < w0 + 1000 - 24
    assert issue.cycle == w0 + 1000 - 24
    assert issue.sample == 8 * 1000 + 3 and not issue.late

    s = Script(rm.LARGE)
    s.start()
    s.wait(300)
    s.push_drive(0, rm.set_phase(8 * 5 + 6, 1))
    p, writes = predict(s)
    (issue,) = issues(p, DRIVE0)
    assert issue.cycle == writes[-1][0] + 4
    word = issue.cycle - p.runs[0].w0
    assert issue.late and issue.sample == 8 * (word + 16) + 6
    assert p.counters[rm.COUNT_LATE] == (1, 1)
    assert p.errors[0] >> rm.ERR_LATE & 1


def test_illegal_and_duplicate_kind():
    s = Script(rm.LARGE)
    s.push_tone(0, rm.play(8 * 20, 0))
    s.push_drive(0, rm.window(8 * 20, 8))
    s.push_drive(0, rm.set_freq(8 * 20 + 1, 5))
    s.push_drive(0, rm.set_freq(8 * 20 + 5, 7))
    s.push(DRIVE0, rm.Instruction(8 * 20, 0x77))
    s.start()
    p, _ = predict(s)
    assert [i.status for i in issues(p, 0)] == ["illegal"]
    assert [i.status for i in issues(p, DRIVE0)] == ["illegal", "command", "dropped", "illegal"]
    assert p.counters[rm.COUNT_ILLEGAL] == (4, 4)


def window_scenario(windows, stop_after=None, amplitude=20000, freq=0.0625, build=rm.LARGE):
    s = Script(build)
    s.push_tone(0, rm.set_freq(8 * 16, rm.freq_word(freq)))
    for start, length in windows:
        s.push_tone(0, rm.window(start, length))
    s.discriminator(0, shift=0, coef_a=1, thr0=0, thr1=1 << 40)
    s.start()
    if stop_after is not None:
        s.wait(stop_after)
        s.stop()
    n = np.arange(8 * 2000)
    x = np.round(amplitude * np.cos(2 * np.pi * freq * n)).astype(np.int64)
    adc = AdcStimulus(build.n_lines, {0: x})
    return predict(s, adc, horizon=3000)


def test_windows_back_to_back_truncated_and_aborted():
    p, _ = window_scenario([(8 * 20 + 7, 1), (8 * 21, 1), (8 * 22 + 3, 20), (8 * 24, 4), (8 * 30, 5000)],
                           stop_after=200)
    records = p.records[0]
    assert [(r.start, r.close) for r in records[:4]] == [(167, 167), (168, 168), (179, 191), (192, 195)]
    assert [r.seq for r in records] == [0, 1, 2, 3, 4]
    assert records[2].truncated and not records[2].aborted
    assert records[4].aborted
    stop_word = p.runs[0].stop_word
    assert records[4].close == 8 * stop_word + 7
    assert p.counters[rm.COUNT_OVERLAP] == (1, 1)
    # A cosine at the tone frequency integrates to about L * 20000 * 32767 / 2
    r = records[3]
    assert abs(r.i - 4 * 20000 * 32767 / 2) < 4 * 20000 * 32767 * 0.6
    assert r.states == {1}


def test_discriminator_either_near_threshold():
    s = Script(rm.LARGE)
    s.push_tone(0, rm.window(8 * 20, 8))
    s.discriminator(0, shift=0, coef_a=1, thr0=100, thr1=-(1 << 47))
    s.start()
    p, _ = predict(s)
    (record,) = p.records[0]
    assert record.i == 0.0 and record.tol == 8 * 65536
    assert record.states == {0, 1} and record.leaks == {1}


def branch_scenario(mask_tone=0, window_close=None, arm_word=40, timeout=100, skip=0, after=(),
                    table=None, extra=None, build=rm.LARGE):
    """Window on tone 0 over samples 8*60 .. window_close, arm on channel 0."""
    s = Script(build)
    for channel in range(2):
        envelope(s, channel)
        s.waveform(channel, 0, 0, 20)
        s.waveform(channel, 1, 1, 30)
    s.discriminator(0, shift=0, coef_a=1, thr0=0, thr1=1 << 46)
    for index, mask, value, actions in table or [(3, 1, 1, {1: 1})]:
        s.entry(index, mask, value, actions)
    if window_close is not None:
        s.push_tone(0, rm.window(8 * 60, window_close - 8 * 60 + 1))
    s.push_drive(0, rm.wait_branch(8 * arm_word + 2, 1 << mask_tone if mask_tone is not None else 0,
                                   0, 63, timeout, skip))
    for instr in after:
        s.push_drive(0, instr)
    if extra:
        extra(s)
    s.start()
    n = np.arange(8 * 2000)
    x = np.full(len(n), 20000)
    return predict(s, AdcStimulus(build.n_lines, {0: x}), horizon=3000, build=build)


def test_branch_taken_feedback_and_resume_distance():
    close = 8 * 70 + 5
    after = [rm.play(8 * (70 + 36), 0), rm.set_phase(8 * (70 + 37), 1), rm.set_freq(8 * (70 + 37), 2)]
    p, _ = branch_scenario(window_close=close, after=after)
    (arm,) = p.arms
    assert arm.satisfied_word == 70 and arm.taken and arm.entry == 3
    assert arm.resume_cycle == p.runs[0].w0 + 90
    assert arm.starts == [(1, 1, 102)]
    got = issues(p, DRIVE0)[1:]
    assert [i.cycle - p.runs[0].w0 for i in got] == [90, 91, 92]
    assert [i.late for i in got] == [False, False, True]
    assert got[2].sample == 8 * (92 + 16)
    (start,) = p.players[(0, 1)].starts
    assert start.sample == 8 * 102 and start.source == "feedback"
    word = p.dac_word(1, p.runs[0].w0 + 102)
    assert not np.isnan(word).any()
    assert np.isnan(p.dac_word(1, p.runs[0].w0 + 101)).all()


def test_branch_not_taken_and_result_before_arm():
    # The window closes at sample 8*40+1, one before the armed sample 8*40+2
    p, _ = branch_scenario(window_close=8 * 40 + 1, timeout=30)
    (arm,) = p.arms
    assert arm.timed_out and arm.resume_cycle == p.runs[0].w0 + 40 + 30 + 20
    assert p.counters[rm.COUNT_TIMEOUT] == (1, 1)
    p, _ = branch_scenario(window_close=8 * 70, table=[(3, 1, 0, {1: 1})])
    (arm,) = p.arms
    assert arm.satisfied_word == 70 and not arm.taken
    assert p.players[(0, 1)].starts == []


def test_skip_discards_future_pushes():
    def late_pushes(s):
        s.wait(600)
        s.push_drive(0, rm.play(8 * 400, 0))
        s.push_drive(0, rm.play(8 * 410, 1))

    p, _ = branch_scenario(window_close=8 * 70, skip=2, after=[rm.play(8 * 200, 0)], extra=late_pushes)
    got = issues(p, DRIVE0)
    assert [i.instr.sample for i in got] == [8 * 40 + 2, 8 * 410]
    reasons = [(d.instr.sample, d.reason) for d in p.queues[DRIVE0].discards]
    assert reasons == [(8 * 200, "skip"), (8 * 400, "skip")]


def test_empty_mask_and_collisions():
    def collide(s):
        s.push_drive(2, rm.wait_branch(8 * 40 + 2, 0, 5, 5, 10))
        s.push_drive(1, rm.play(8 * 72 + 3, 0))
        s.push_drive(1, rm.play(8 * 73 + 3, 0))

    table = [(3, 0, 0, {1: 1}), (5, 0, 0, {1: 0})]
    p, _ = branch_scenario(mask_tone=None, table=table, extra=collide)
    arms = sorted(p.arms, key=lambda a: a.queue)
    assert [a.satisfied_word for a in arms] == [40, 40]
    assert [a.entry for a in arms] == [3, 5]
    starts = p.players[(0, 1)].starts
    assert [(s.sample, s.source, s.owner.queue) for s in starts] == [(8 * 72, "feedback", DRIVE0),
                                                                     (8 * 73 + 3, "play", DRIVE0 + 1)]
    assert starts[0].end == 8 * 73 + 3
    # Both dropped starts are on channel 1 and word 72, which counts once
    assert len(p.dropped_starts) == 2
    assert p.counters[rm.COUNT_COLLISION] == (1, 1)


def test_stop_then_held_start():
    s = Script(rm.LARGE)
    s.start()
    s.wait(100)
    s.stop()
    s.wait(20)
    s.start()
    p, writes = predict(s)
    stop_accept = writes[1][0]
    assert len(p.runs) == 2
    assert p.runs[0].stop_cycle == stop_accept + 2
    # The held START's pre-roll begins when the drain ends
    assert p.runs[1].held and p.runs[1].first == stop_accept + 67 and p.runs[1].w0 == stop_accept + 83


def test_stop_flushes_and_keeps_later_pushes():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 4)
    s.push_drive(0, rm.play(8 * 500, 0))
    s.start()
    s.wait(100)
    s.stop()
    s.push_drive(0, rm.play(8 * 5, 0))
    s.wait(100)
    s.start()
    p, writes = predict(s)
    assert [d.reason for d in p.queues[DRIVE0].discards] == ["stop"]
    # The push lands in the drain and issues there for the next run, because word 5
    # is within LEAD + AHEAD of the W = -16 that the drain counts as
    (issue,) = issues(p, DRIVE0)
    push_cycle = writes[-2][0]
    assert p.runs[0].stopping(push_cycle + 4)
    assert issue.run is p.runs[1] and issue.cycle == push_cycle + 4 and not issue.late


def test_table_commit_near_evaluation():
    s = Script(rm.LARGE)
    envelope(s, 1)
    s.waveform(1, 1, 1, 30)
    s.discriminator(0, coef_a=1)
    s.entry(3, 1, 1, {1: 1})
    s.push_tone(0, rm.window(8 * 60, 8 * 10 + 1))
    s.push_drive(0, rm.wait_branch(8 * 40, 1, 0, 63, 100))
    s.start()
    writes = s.timed()
    w0 = writes[-1][0] + rm.START_TO_WORD0
    change = Script(rm.LARGE)
    change.entry(3, 1, 1, {})
    n = np.arange(8 * 2000)
    adc = AdcStimulus(2, {0: np.full(len(n), 20000)})

    def commit_at(cycle):
        return [(cycle - 6 + k, a, d) for k, (_, a, d) in enumerate(change.timed(spacing=1))]

    # The window closes in word 70. A commit accepted by that word's cycle is seen.
    for cycle in (w0 + 30, w0 + 70):
        p = BlockModel(rm.LARGE, writes + commit_at(cycle), adc, 3000).predict()
        (arm,) = p.arms
        assert arm.satisfied_word == 70 and arm.taken and arm.starts == []

    # Within the next 31 cycles either entry may be seen
    for cycle in (w0 + 71, w0 + 101):
        with pytest.raises(ModelAmbiguity):
            BlockModel(rm.LARGE, writes + commit_at(cycle), adc, 3000).predict()

    # From 32 cycles on the old entry is seen
    p = BlockModel(rm.LARGE, writes + commit_at(w0 + 102), adc, 3000).predict()
    (arm,) = p.arms
    assert arm.taken and arm.starts == [(1, 1, 102)]


def test_small_build_ignores_absent_tones():
    s = Script(rm.SMALL)
    s.push_drive(0, rm.wait_branch(8 * 30, 0xFFF0, 0, 0, 5))
    s.entry(0, 0, 0, {1: 0, 9: 0})
    envelope(s, 1)
    s.waveform(1, 0, 0, 10)
    s.start()
    p, writes = predict(s, build=rm.SMALL)
    (arm,) = p.arms
    assert arm.tones == () and arm.satisfied_word == 30 and arm.starts == [(1, 0, 62)]
    assert any(w[1] == rm.env_addr(1, 0) for w in writes)


def test_discriminator_commit_window():
    s = Script(rm.LARGE)
    s.push_tone(0, rm.set_freq(8 * 16, rm.freq_word(0.0625)))
    s.push_tone(0, rm.window(8 * 30, 64))
    s.push_tone(0, rm.window(8 * 100, 64))
    s.push_tone(0, rm.window(8 * 200, 64))
    s.discriminator(0, coef_a=1, thr0=0, thr1=1 << 46)
    s.start()
    writes = s.timed()
    w0 = writes[-1][0] + rm.START_TO_WORD0
    change = Script(rm.LARGE)
    change.discriminator(0, coef_a=-1, thr0=0, thr1=1 << 46)
    # COMMIT accepted in word 110: windows closing at 37 and 207 are settled, 107 is not
    commit = [(w0 + 110 - 7 + k, a, d) for k, (_, a, d) in enumerate(change.timed(spacing=1))]
    assert commit[-1][0] == w0 + 110
    x = np.round(20000 * np.cos(2 * np.pi * 0.0625 * np.arange(8 * 400))).astype(np.int64)
    p = BlockModel(rm.LARGE, writes + commit, AdcStimulus(2, {0: x}), 1000).predict()
    first, second, third = p.records[0]
    assert first.states == {1} and len(first.settings) == 1
    assert second.states == {0, 1} and len(second.settings) == 2
    assert third.states == {0} and third.settings[0].coef_a == -1


def test_adc_gaps_read_as_zero_and_count():
    valid = np.ones(400, dtype=bool)
    valid[[31, 32, 110]] = False
    x = np.full(8 * 400, 1000)
    s = Script(rm.LARGE)
    s.push_tone(0, rm.window(8 * 30, 24))
    s.start()
    s.wait(100)
    s.stop()
    writes = s.timed()
    p = BlockModel(rm.LARGE, writes, AdcStimulus(2, {0: x}, {0: valid}), 1000).predict()
    (record,) = p.records[0]
    assert record.i == pytest.approx(8 * 1000 * 32767)
    # Word 110 falls in the drain, which does not count
    assert p.runs[0].stop_word < 110
    assert p.counters[rm.COUNT_ADC_GAP] == (2, 2)


def test_waveform_write_near_start():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 8)
    s.push_drive(0, rm.play(8 * 40, 0))
    s.start()
    writes = s.timed()
    w0 = writes[-1][0] + rm.START_TO_WORD0
    used = (w0 + 40 - 13, rm.wave_addr(0, 0), rm.wave_word(1, 8))
    unused = (w0 + 40 - 12, rm.wave_addr(0, 0), rm.wave_word(1, 8))
    p = BlockModel(rm.LARGE, writes + [used], AdcStimulus(2), 1000).predict()
    assert p.players[(0, 0)].starts[0].wave_start == 1
    p = BlockModel(rm.LARGE, writes + [unused], AdcStimulus(2), 1000).predict()
    assert p.players[(0, 0)].starts[0].wave_start == 0


def test_stop_cancels_arm_and_drops_later_commands():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 8)
    s.push_tone(0, rm.window(8 * 20, 8 * 200))
    s.push_drive(0, rm.wait_branch(8 * 20, 1, 0, 63, 1000))
    s.push_drive(0, rm.play(8 * 400, 0))
    s.start()
    s.wait(100)
    s.stop()
    p, _ = predict(s)
    (arm,) = p.arms
    assert arm.cancelled and arm.resume_cycle is None
    (record,) = p.records[0]
    assert record.aborted and record.close == 8 * p.runs[0].stop_word + 7
    assert [d.reason for d in p.queues[DRIVE0].discards] == ["stop"]
    assert p.counters[rm.COUNT_TIMEOUT] == (0, 0)


def test_late_continuation_takes_retargeted_word():
    # The second instruction after the wait sits at W + 36 but needs W + 37, so it moves there
    close = 8 * 70 + 7
    after = [rm.set_phase(8 * 106, 5), rm.play(8 * 106 + 4, 0)]
    p, _ = branch_scenario(window_close=close, after=after)
    got = issues(p, DRIVE0)[1:]
    assert [i.late for i in got] == [False, True]
    assert got[1].sample == 8 * (70 + 21 + 16) + 4


def test_issue_in_drain_for_the_held_run():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 4)
    s.start()
    s.wait(100)
    s.stop()
    s.start()
    for word in range(0, 3):
        s.push_drive(0, rm.play(8 * word, 0))
    p, writes = predict(s)
    first, second = p.runs
    assert second.held and second.w0 == first.stop_accept + 83
    got = issues(p, DRIVE0)
    assert [i.cycle for i in got] == [w[0] + 4 for w in writes[-9::4]]
    assert all(first.stopping(i.cycle) and i.run is second and not i.late for i in got)
    assert [start.sample for start in p.players[(1, 0)].starts] == [8 * w for w in range(0, 3)]


def test_on_time_in_idle_and_late_in_pre_roll():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 4)
    s.push_drive(0, rm.play(8 * 0 + 5, 0))
    s.push_drive(0, rm.play(8 * 14 + 1, 0))
    s.start()
    s.push_drive(0, rm.play(8 * 2 + 3, 0))
    s.push_drive(0, rm.play(8 * 3 + 6, 0))
    p, writes = predict(s)
    run = p.runs[0]
    early, ahead, dropped, late = issues(p, DRIVE0)
    assert early.cycle < run.first and not early.late and early.sample == 5
    # Word 14 comes within LEAD + AHEAD at W = -10
    assert ahead.cycle - run.w0 == -10 and not ahead.late
    # Pushed in the pre-roll, the PLAY on word 2 issues four cycles after PUSH3 at W = -2,
    # is late for word 14 and is dropped there with ILLEGAL as well
    assert dropped.cycle == writes[-5][0] + 4 and dropped.cycle - run.w0 == -2
    assert dropped.late and dropped.status == "dropped" and dropped.sample == 8 * 14 + 3
    # The last one issues while running and moves to W + 16 at its own offset
    word = late.cycle - run.w0
    assert word > 0 and late.late and late.status == "command" and late.sample == 8 * (word + 16) + 6
    assert p.counters[rm.COUNT_LATE] == (2, 2) and p.counters[rm.COUNT_ILLEGAL] == (1, 1)
    assert [start.sample for start in p.players[(0, 0)].starts] == [5, 8 * 14 + 1, 8 * (word + 16) + 6]


def test_push_staging_kept_and_cleared():
    s = Script(rm.LARGE)
    instr = rm.set_phase(8 * 500 + 3, 0x1234)
    s.push_drive(0, instr)
    s.write(rm.queue_addr(DRIVE0, rm.QUEUE_PUSH3), instr.push_words()[3])
    s.write(rm.queue_addr(DRIVE0, rm.QUEUE_CLEAR), 1)
    s.write(rm.queue_addr(DRIVE0, rm.QUEUE_PUSH3), 7)
    p, writes = predict(s)
    events = p.regs.queue_events[DRIVE0]
    pushed = [event[2] for event in events if event[0] == "push"]
    assert pushed[:2] == [instr, instr]
    assert pushed[2] == rm.Instruction(0, 0, 7)
    assert p.queues[DRIVE0].level(writes[5][0]) == 2
    assert p.queues[DRIVE0].level(writes[5][0] + 2) == 0
    # The zero instruction issues four cycles after its push, as an illegal one
    assert p.queues[DRIVE0].level(writes[6][0] + 1) == 1
    assert p.queues[DRIVE0].level(writes[6][0] + 5) == 0


def test_full_queue_refuses_push():
    s = Script(rm.SMALL)
    for k in range(rm.QUEUE_DEPTH + 1):
        s.push_tone(1, rm.set_freq(8 * (1000 + k), k))
    p, writes = predict(s, build=rm.SMALL, horizon=6000)
    assert [w.resp for w in p.regs.writes].count(rm.RESP_SLVERR) == 1
    assert p.regs.writes[-1].resp == rm.RESP_SLVERR
    refused = writes[-1][0]
    bit = 1 << rm.ERR_QUEUE_FULL
    assert p.queues[1].level(refused + 1) == rm.QUEUE_DEPTH
    assert p.error_range(refused) == (0, 0)
    assert p.error_range(refused + 1) == (0, bit)
    assert p.error_range(refused + 5) == (bit, bit)


def test_clear_timing_of_counters_and_irq():
    s = Script(rm.LARGE)
    s.write(rm.REG_IRQ_ENABLE, 1 << rm.ERR_ILLEGAL)
    s.push_tone(0, rm.play(8 * 20, 0))
    s.start()
    p, writes = predict(s)
    (issue,) = issues(p, 0)
    event = issue.cycle
    # The event shows from one to five cycles after it, and o_irq a cycle later
    assert p.counter_range(rm.COUNT_ILLEGAL, event) == (0, 0)
    assert p.counter_range(rm.COUNT_ILLEGAL, event + 1) == (0, 1)
    assert p.counter_range(rm.COUNT_ILLEGAL, event + 5) == (1, 1)
    assert p.irq_range(event + 1) == (False, False)
    assert p.irq_range(event + 2) == (False, True)
    assert p.irq_range(event + 6) == (True, True)

    # A clear accepted in the event's cycle keeps it, one four cycles later may, five cycles later loses it
    for clear, kept in ((event, (1, 1)), (event + 1, (0, 1)), (event + 4, (0, 1)), (event + 5, (0, 0))):
        extra = [(clear, rm.REG_COUNT_BASE + 4 * rm.COUNT_ILLEGAL, 0), (clear, rm.REG_ERROR, 0x1FF)]
        q = BlockModel(rm.LARGE, sorted(writes + extra), AdcStimulus(2), 4000).predict()
        assert q.counter_range(rm.COUNT_ILLEGAL, event + 10) == kept
        assert q.error_range(event + 10) == tuple(k << rm.ERR_ILLEGAL for k in kept)


def test_status_and_held_start():
    s = Script(rm.LARGE)
    s.start()
    s.wait(50)
    s.stop()
    s.write(rm.REG_CTRL, rm.CTRL_STOP)
    s.start()
    s.start()
    p, writes = predict(s)
    start, stop, second_stop, held, ignored = (w[0] for w in writes)
    first, second = p.runs
    timebase = p.regs.timebase
    assert first.stop_accept == stop and second.start_accept == held
    assert timebase.status(start + 1) == 0
    assert timebase.status(start + 2) == rm.STATUS_RUNNING
    assert timebase.status(stop + 2) == rm.STATUS_RUNNING
    assert timebase.status(stop + 3) == rm.STATUS_STOPPING
    assert timebase.status(held + 1) == rm.STATUS_STOPPING | rm.STATUS_START_HELD
    assert timebase.status(stop + 66) == rm.STATUS_STOPPING | rm.STATUS_START_HELD
    assert timebase.status(stop + 67) == rm.STATUS_RUNNING
    assert second.first == stop + 67 and second.w0 == stop + 83 and len(p.runs) == 2


def test_collisions_count_per_channel_and_word():
    def three_arms(s):
        s.push_drive(2, rm.wait_branch(8 * 40 + 2, 0, 5, 5, 10))
        s.push_drive(3, rm.wait_branch(8 * 40 + 2, 0, 5, 5, 10))
        s.push_drive(1, rm.play(8 * 72 + 3, 0))

    table = [(3, 0, 0, {1: 1}), (5, 0, 0, {1: 0, 0: 0})]
    p, _ = branch_scenario(mask_tone=None, table=table, extra=three_arms)
    assert len(p.dropped_starts) == 4
    # Channel 1 loses two arm starts and a PLAY on word 72, channel 0 one arm start
    assert p.counters[rm.COUNT_COLLISION] == (2, 2)


def test_header_matches_register_map():
    from pathlib import Path

    from .cheader import Header

    h = Header.read(Path(__file__).resolve().parents[2] / "sw" / "etq_regs.h")
    assert h.ETQ_BLOCK_ID == rm.BLOCK_ID and h.ETQ_LEAD == rm.LEAD and h.ETQ_AHEAD == rm.AHEAD
    assert [h.ETQ_ID, h.ETQ_CTRL, h.ETQ_ERROR, h.ETQ_TIME_HI] == [rm.REG_ID, rm.REG_CTRL, rm.REG_ERROR,
                                                                  rm.REG_TIME_HI]
    assert h.ETQ_COUNT(rm.COUNT_ILLEGAL) == rm.REG_COUNT_BASE + 4 * rm.COUNT_ILLEGAL
    assert h.ETQ_DISC_THR1_HI(5) == rm.disc_addr(5, rm.DISC_THR1_HI)
    assert h.ETQ_TBL_LIVE_REG(63, h.ETQ_TBL_ENABLE_OFF) == rm.REG_TBL_LIVE + 63 * rm.TBL_STRIDE + rm.TBL_ENABLE
    assert h.ETQ_QUEUE_LEVEL(h.ETQ_QUEUE_OF_DRIVE(3)) == rm.queue_addr(rm.DRIVE_QUEUE_FIRST + 3, rm.QUEUE_LEVEL)
    assert h.ETQ_WAVE_VALUE(7, 100) == rm.wave_word(7, 100)
    assert h.ETQ_ENV(2, 4095) == rm.env_addr(2, 4095) and h.ETQ_ENV_SAMPLE(-5, 9) == rm.env_word(-5, 9)
    assert h.ETQ_TBL_ACT_WAVE_OFF(9) == rm.TBL_ACT_WAVE_HI and h.ETQ_TBL_ACT_WAVE_SHIFT(9) == 4
    instr = rm.wait_branch(0x123456789, 0xBEEF, 3, 60, 999, skip=7)
    words = instr.push_words()
    assert [h.ETQ_INSTR_SAMPLE_LO(instr.sample), h.ETQ_INSTR_SAMPLE_HI(instr.sample),
            h.ETQ_INSTR_CONTROL(instr.opcode, instr.skip, instr.tone_mask),
            h.ETQ_ARG_WAIT(3, 60, 999)] == words
    assert [h.value(f"ETQ_ERR_{name}_BIT") for name in rm.ERR_NAMES] == list(range(9))
    assert [h.value(f"ETQ_COUNT_{name}") for name in rm.COUNT_NAMES] == list(range(8))


def test_read_values():
    from .readback import ReadModel

    s = Script(rm.SMALL)
    s.write(rm.disc_addr(1, rm.DISC_SHIFT), 0xFFFFFFFF)
    s.write(rm.REG_TBL_SHADOW + rm.TBL_ACT_ENABLE, 0x12345678)
    s.write(rm.REG_TBL_COMMIT, 0xC5)
    s.write(rm.wave_addr(2, 15), 0xFFFFFFFF)
    s.envelope(3, [(k, -k) for k in range(8)], first=64)
    s.waveform(3, 0, 4, 8)
    s.push_drive(3, rm.play(8 * 500, 0))
    s.start()
    s.wait(100)
    p, writes = predict(s, build=rm.SMALL, horizon=1000)
    model = ReadModel(p)
    start = writes[-1][0]
    push = writes[-2][0]

    def one(addr, cycle):
        item = model.expect(addr, cycle, cycle)
        assert not item.unknown and len(item.values) == 1, item
        return next(iter(item.values))

    assert one(rm.disc_addr(1, rm.DISC_SHIFT), start) == 0x1F
    assert one(rm.disc_addr(1, rm.DISC_COMMIT), start) == 0
    assert one(rm.REG_TBL_LIVE + 5 * rm.TBL_STRIDE + rm.TBL_ACT_ENABLE, start) == 0x5678
    assert one(rm.REG_TBL_LIVE + 6 * rm.TBL_STRIDE + rm.TBL_ACT_ENABLE, start) == 0
    assert one(rm.wave_addr(2, 15), start) == 0x0FFF00FF
    # An envelope group reads back once its writes have settled, and never-written RAM is not predicted
    assert model.expect(rm.env_addr(3, 64 + 5), start, start).unknown
    assert one(rm.env_addr(3, 64 + 5), start + 60) == rm.env_word(5, -5)
    assert model.expect(rm.env_addr(3, 0), start + 60, start + 60).unknown
    assert one(rm.queue_addr(rm.DRIVE_QUEUE_FIRST + 3, rm.QUEUE_LEVEL), push) == 0
    assert one(rm.queue_addr(rm.DRIVE_QUEUE_FIRST + 3, rm.QUEUE_LEVEL), push + 1) == 1
    assert one(rm.REG_STATUS, start + 1) == 0 and one(rm.REG_STATUS, start + 2) == rm.STATUS_RUNNING
    # TIME reads 8W modulo 2^64 in the pre-roll, and TIME_HI returns the captured high word
    assert one(rm.REG_TIME_HI, start) == 0
    assert one(rm.REG_TIME_LO, start + 1) == 0
    assert one(rm.REG_TIME_LO, start + 12) == (-48) & 0xFFFFFFFF
    assert one(rm.REG_TIME_HI, start + 14) == 0xFFFFFFFF
    assert model.expect(rm.REG_TIME_LO, start + 17, start + 19).values == {(-8) & 0xFFFFFFFF, 0, 8}
    assert model.expect(rm.REG_TIME_HI, start + 20, start + 20).values == {0, 0xFFFFFFFF}
    assert one(rm.REG_TIME_LO, start + 30) == 96
    assert one(rm.REG_TIME_HI, start + 12) == 0
    unmapped = model.expect(rm.disc_addr(4, rm.DISC_SHIFT), start, start)
    assert unmapped.resp == rm.RESP_SLVERR and unmapped.values == {0}
    assert model.expect(rm.REG_CTRL + 2, start, start).resp == rm.RESP_SLVERR


def rate_program(rng):
    """Time-ordered tone program of windows and retunes on distinct slots."""
    sample = 8 * int(rng.integers(0, 30)) + int(rng.integers(8))
    taken = set()
    program = []
    for _ in range(int(rng.integers(5, 60))):
        sample += int(rng.choice([0, 1, 1, 1, 2, 3, 8, 20]))
        kind = str(rng.choice(["window", "window", "window", "freq", "phase"]))
        slot = (kind, sample if kind == "window" else sample >> 3)
        if slot in taken:
            continue
        taken.add(slot)
        program.append({"window": rm.window(sample, 1), "freq": rm.set_freq(sample, 5),
                        "phase": rm.set_phase(sample, 7)}[kind])
    return program


def test_rate_bound_matches_the_issue_rules():
    # The specification's closed rule and the cycle-by-cycle issue rules name the same first late one
    compared = lates = 0
    for seed in range(150):
        rng = np.random.default_rng(seed)
        program = rate_program(rng)
        s = Script(rm.LARGE)
        for instr in program:
            s.push_tone(0, instr)
        s.wait(int(rng.integers(0, 50)))
        s.start()
        writes = s.timed(spacing=int(rng.choice([2, 3])))
        p = BlockModel(rm.LARGE, writes, AdcStimulus(2), writes[-1][0] + 3000).predict()
        got = next((k for k, issue in enumerate(issues(p, 0)) if issue.late), None)
        assert got == first_late([instr.word for instr in program]), seed
        compared += 1
        lates += got is not None
    assert compared == 150 and 20 < lates < 130


def test_rate_bound_examples():
    assert first_late([0] * 9) is None and first_late([0] * 10) == 9
    assert first_late([0] * 8 + [1] * 2) is None and first_late([0] * 8 + [1] * 3) == 10
    # Seventeen 4-sample windows back to back fit in nine words, the eighteenth does not
    assert first_late([(4 * k) >> 3 for k in range(17)]) is None
    assert first_late([(4 * k) >> 3 for k in range(18)]) == 17
    # Windows of eight samples follow each other without end
    assert first_late(list(range(1000))) is None
    # A train of one-sample windows from offset 0 to 5 holds ten on time, from offset 6 or 7 eleven
    for offset in range(8):
        on_time = 10 if offset < 6 else 11
        train = [(8 * 40 + offset + k) >> 3 for k in range(on_time + 1)]
        assert first_late(train[:on_time]) is None and first_late(train) == on_time, offset
    # A gap of k words gives back k places
    assert first_late([0] * 9 + [3] * 3) is None and first_late([0] * 9 + [3] * 4) == 12


def tone_script(instructions, build=rm.LARGE, start=True):
    s = Script(build)
    s.discriminator(0, shift=0, coef_a=1, thr0=0, thr1=1 << 46)
    for instr in instructions:
        s.push_tone(0, instr)
    s.wait(20)
    if start:
        s.start()
    return s


def test_reserve_on_word_zero():
    # Nine instructions on word 0 are on time, the tenth is late and moves to word 1
    program = [rm.set_freq(0, 5), rm.set_phase(0, 9)] + [rm.window(k, 1) for k in range(8)]
    p, _ = predict(tone_script(program))
    run = p.runs[0]
    got = issues(p, 0)
    assert [i.late for i in got] == [False] * 9 + [True]
    assert got[9].cycle == run.first + 1 and got[9].sample == 8 + 7
    assert [(r.start, r.close) for r in p.records[0]] == [(k, k) for k in range(7)] + [(15, 15)]

    # Ten one-sample windows on samples 0 to 9 are on time, the eleventh moves to word 2
    p, _ = predict(tone_script([rm.window(k, 1) for k in range(11)]))
    got = issues(p, 0)
    assert [i.late for i in got] == [False] * 10 + [True]
    assert got[10].cycle == p.runs[0].w0 - 14 and got[10].sample == 16 + 2
    assert [r.seq for r in p.records[0]] == list(range(11))
    assert p.counters[rm.COUNT_LATE] == (1, 1)


def constant_adc(levels, build=rm.LARGE):
    """ADC line 0 holding a level per sample, zero past the list."""
    return AdcStimulus(build.n_lines, {0: np.array(levels, dtype=np.int64)})


def test_window_starts_on_every_sample_of_a_word():
    levels = np.arange(1, 8 * 120 + 1) * 10
    program = [rm.window(800, 4), rm.window(804, 4)] + [rm.window(824 + k, 1) for k in range(8)]
    program.append(rm.window(827, 1))
    p, _ = predict(tone_script(program), constant_adc(levels))
    records = p.records[0]
    assert [(r.start, r.close, r.seq) for r in records] == \
        [(800, 803, 0), (804, 807, 1)] + [(824 + k, 824 + k, 2 + k) for k in range(8)]
    # F = 0 gives C = 32767 and S = 0, so I is the window's sum times 32767
    for record in records:
        assert record.i == 32767 * int(levels[record.start:record.close + 1].sum()) and record.q == 0
        assert not record.truncated and not record.aborted
    # A second WINDOW on sample 827 is dropped with ILLEGAL and gives no result
    assert issues(p, 0)[-1].status == "dropped"
    assert p.counters[rm.COUNT_ILLEGAL] == (1, 1) and p.counters[rm.COUNT_OVERLAP] == (0, 0)


def test_carried_window_and_truncation_inside_a_word():
    levels = np.full(8 * 120, 1000)
    program = [rm.window(790, 11)] + [rm.window(801 + k, 1) for k in range(7)]
    program += [rm.window(808, 6), rm.window(811, 2), rm.window(813, 3)]
    p, _ = predict(tone_script(program), constant_adc(levels))
    records = p.records[0]
    assert [(r.start, r.close) for r in records] == \
        [(790, 800)] + [(801 + k, 801 + k) for k in range(7)] + [(808, 810), (811, 812), (813, 815)]
    assert [r.truncated for r in records] == [False] * 8 + [True, False, False]
    assert records[0].i == 11 * 1000 * 32767 and records[8].i == 3 * 1000 * 32767
    assert p.counters[rm.COUNT_OVERLAP] == (1, 1)


def test_stop_in_the_pre_roll():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 8)
    s.push_drive(0, rm.set_phase(0, 1 << 30))
    s.push_drive(0, rm.play(0, 0))
    s.push_tone(0, rm.window(0, 8))
    s.wait(10)
    s.start()
    s.stop()
    s.wait(100)
    s.push_drive(0, rm.play(3, 0))
    s.push_tone(0, rm.window(5, 2))
    s.wait(10)
    s.start()
    writes = s.timed()
    start, stop = [w[0] for w in writes if w[1] == rm.REG_CTRL][:2]
    stall = {0: list(range(start + 2, start + 30))}
    p = BlockModel(rm.LARGE, writes, AdcStimulus(2), writes[-1][0] + 500, dac_stall=stall).predict()
    first, second = p.runs
    assert first.first == start + 2 and first.stop_cycle == stop + 2 and first.stop_word == stop + 2 - first.w0 < 0
    timebase = p.regs.timebase
    assert timebase.status(start + 2) == rm.STATUS_RUNNING and timebase.status(stop + 3) == rm.STATUS_STOPPING
    # Nothing of the first run takes effect, and the next run is normal
    assert [r.run for r in p.records[0]] == [1] and p.records[0][0].start == 5
    assert (0, 0) not in p.players and [st.sample for st in p.players[(1, 0)].starts] == [3]
    assert all(np.isnan(p.dac_word(0, c)).all() for c in range(start, second.first))
    # Pre-roll cycles are not counted against the converter ports
    assert p.counters[rm.COUNT_DAC_STALL] == (0, 0)


def test_converter_counts_start_at_word_zero():
    s = Script(rm.LARGE)
    s.start()
    writes = s.timed()
    start = writes[-1][0]
    w0 = start + rm.START_TO_WORD0
    valid = np.ones(10, dtype=bool)
    valid[[0, 3]] = False
    adc = AdcStimulus(2, {0: np.zeros(80)}, {0: valid})
    stall = {1: [w0 - 1, w0, w0 + 5], 2: [start + 5]}
    p = BlockModel(rm.LARGE, writes, adc, w0 + 200, dac_stall=stall).predict()
    assert p.counters[rm.COUNT_DAC_STALL] == (2, 2) and p.counters[rm.COUNT_ADC_GAP] == (2, 2)
    # DAC words are zero in the pre-roll
    assert all(np.isnan(p.dac_word(0, c)).all() for c in range(start + 2, w0))


def test_settings_commit_window():
    levels = np.full(8 * 400, 1000)
    s = tone_script([rm.window(8 * 100 + 3, 5)])
    writes = s.timed()
    w0 = writes[-1][0] + rm.START_TO_WORD0
    close = w0 + 100
    change = Script(rm.LARGE)
    change.discriminator(0, shift=0, coef_a=-1, thr0=0, thr1=1 << 46)
    expected = {close - 40: {0}, close - 16: {0}, close - 15: {0, 1}, close + 31: {0, 1},
                close + 32: {1}, close + 60: {1}}
    for commit, states in expected.items():
        timed = change.timed(spacing=2)
        shift = commit - timed[-1][0]
        late = [(c + shift, a, d) for c, a, d in timed]
        p = BlockModel(rm.LARGE, writes + late, constant_adc(levels), w0 + 400).predict()
        (record,) = p.records[0]
        assert record.states == states, commit - close


def wait_in_burst_scenario(arm_sample):
    """Tone 0 closes windows at 801, 803 and 805 with states 1, 0, 1, then one at 823
    with state 0. Channel 0 waits on tone 0 and entry 0 starts channel 1 on state 1."""
    levels = np.zeros(8 * 300, dtype=np.int64)
    levels[800:802] = 1000
    levels[802:804] = -1000
    levels[804:806] = 1000
    levels[816:824] = -1000
    s = Script(rm.LARGE)
    envelope(s, 1)
    s.waveform(1, 0, 0, 8)
    s.discriminator(0, shift=0, coef_a=1, thr0=0, thr1=1 << 46)
    s.entry(0, 1, 1, {1: 0})
    for start, length in ((800, 2), (802, 2), (804, 2), (816, 8)):
        s.push_tone(0, rm.window(start, length))
    s.push_drive(0, rm.wait_branch(arm_sample, 1, 0, 0, 50))
    s.start()
    return predict(s, constant_adc(levels), horizon=2000)


def test_wait_on_several_closes_in_its_word():
    # Before and between the closes the wait is satisfied in word 100 by the last close (state 1)
    for arm_sample in (800, 803, 805):
        p, _ = wait_in_burst_scenario(arm_sample)
        (arm,) = p.arms
        assert arm.satisfied_word == 100 and arm.result_vector & 1 == 1 and arm.taken, arm_sample
        assert arm.resume_cycle == p.runs[0].w0 + 120 and arm.starts == [(1, 0, 132)]
    # After the last close of the word the next result decides (state 0, not taken)
    p, _ = wait_in_burst_scenario(806)
    (arm,) = p.arms
    assert arm.satisfied_word == 102 and arm.result_vector & 1 == 0 and not arm.taken and not arm.timed_out


def test_stop_in_a_burst():
    program = [rm.window(8 * 60 + k, 1) for k in range(6)] + [rm.window(8 * 60 + 6, 10), rm.window(8 * 62, 4)]
    s = tone_script(program)
    writes = s.timed()
    w0 = writes[-1][0] + rm.START_TO_WORD0
    # STOP accepted two cycles before W = 60 makes word 60 the stop word
    stop = (w0 + 58, rm.REG_CTRL, rm.CTRL_STOP)
    p = BlockModel(rm.LARGE, writes + [stop], AdcStimulus(2), w0 + 400).predict()
    assert p.runs[0].stop_word == 60
    records = p.records[0]
    assert [(r.start, r.close, r.aborted) for r in records] == \
        [(480 + k, 480 + k, False) for k in range(6)] + [(486, 487, True)]


def test_tone_train_keeps_the_rate_bound():
    for seed in range(4):
        rng = np.random.default_rng(seed)
        train = ToneTrain(rng, longest=300, long_share=0.05, gap_share=0.1, retune_share=0.15).fill(120)
        assert train.windows[0][0] == 0
        assert train.lengths()[:16] == list(range(1, 17)) and train.starts_per_word() >= 3
        assert first_late([instr.word for instr in train.instructions]) is None
        s = tone_script(train.instructions)
        p, _ = predict(s, horizon=s.timed()[-1][0] + 8000)
        assert not any(issue.late or issue.status != "command" for issue in issues(p, 0))
        assert [(r.start, r.count) for r in p.records[0]] == train.windows
        # An on-time tone closes at most eight windows in a word and k + 9 in k words
        closes = [r.close_word for r in p.records[0]]
        per_word = np.bincount(closes)
        assert per_word.max() <= 8 and max(rate_excess(closes)) <= rm.RATE_RESERVE + 1


def test_windows_numbered_in_start_order():
    # The queue holds the later window first, so the earlier one is numbered 0 and truncated by nothing
    levels = np.full(8 * 150, 1000)
    program = [rm.window(900, 4), rm.window(850, 60), rm.window(860, 2)]
    p, _ = predict(tone_script(program), constant_adc(levels))
    records = p.records[0]
    assert [(r.start, r.close, r.seq, r.truncated) for r in records] == \
        [(850, 859, 0, True), (860, 861, 1, False), (900, 903, 2, False)]
    assert p.counters[rm.COUNT_OVERLAP] == (1, 1)
