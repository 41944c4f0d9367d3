"""Checks of the transaction model against rules worked out by hand."""

import numpy as np
import pytest

from . import regmap as rm
from .block import BlockModel
from .registers import ModelAmbiguity
from .script import Script
from .stimulus import AdcStimulus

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
    for word in range(16, 27):
        s.push_drive(0, rm.play(8 * word, 0))
    s.wait(20)
    s.start()
    p, _ = predict(s)
    w0 = p.runs[0].w0
    got = issues(p, DRIVE0)
    assert [i.cycle < w0 for i in got] == [True] * 9 + [False] * 2
    # Word 16 reaches its unit at W = 1, which frees one slot for word 25
    assert got[9].cycle == w0 + 1
    assert got[10].cycle == w0 + 2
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
    assert len(p.dropped_starts) == 2
    assert p.counters[rm.COUNT_COLLISION] == (2, 2)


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
    assert p.runs[1].held and p.runs[1].w0 == stop_accept + 67


def test_stop_flushes_and_keeps_later_pushes():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 4)
    s.push_drive(0, rm.play(8 * 500, 0))
    s.start()
    s.wait(100)
    s.stop()
    s.push_drive(0, rm.play(8 * 20, 0))
    s.wait(100)
    s.start()
    p, _ = predict(s)
    assert [d.reason for d in p.queues[DRIVE0].discards] == ["stop"]
    (issue,) = issues(p, DRIVE0)
    assert issue.run is p.runs[1] and issue.cycle > p.runs[0].drain_end


def test_table_commit_near_evaluation_is_refused():
    s = Script(rm.LARGE)
    envelope(s, 1)
    s.waveform(1, 1, 1, 30)
    s.discriminator(0, coef_a=1)
    s.entry(3, 1, 1, {1: 1})
    s.push_tone(0, rm.window(8 * 60, 8 * 10 + 1))
    s.push_drive(0, rm.wait_branch(8 * 40, 1, 0, 63, 100))
    s.start()
    writes = s.timed()
    w0 = writes[-1][0] + 2
    change = Script(rm.LARGE)
    change.entry(3, 1, 1, {})
    n = np.arange(8 * 2000)
    adc = AdcStimulus(2, {0: np.full(len(n), 20000)})

    # Committed 40 words before the satisfying close word: the new entry for sure
    early = [(w0 + 30 + k, a, d) for k, (_, a, d) in enumerate(change.timed(spacing=1))]
    p = BlockModel(rm.LARGE, writes + early, adc, 3000).predict()
    (arm,) = p.arms
    assert arm.taken and arm.starts == []

    # Committed in the satisfying word: either entry may be seen
    near = [(w0 + 63 + k, a, d) for k, (_, a, d) in enumerate(change.timed(spacing=1))]
    with pytest.raises(ModelAmbiguity):
        BlockModel(rm.LARGE, writes + near, adc, 3000).predict()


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
    w0 = writes[-1][0] + 2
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
    # Word 110 falls in the drain, which may or may not count
    assert p.counters[rm.COUNT_ADC_GAP] == (2, 3)


def test_waveform_write_near_start_is_refused():
    s = Script(rm.LARGE)
    envelope(s, 0)
    s.waveform(0, 0, 0, 8)
    s.push_drive(0, rm.play(8 * 40, 0))
    s.start()
    writes = s.timed()
    w0 = writes[-1][0] + 2
    late = (w0 + 40 - 14, rm.wave_addr(0, 0), rm.wave_word(1, 8))
    early = (w0 + 40 - 16, rm.wave_addr(0, 0), rm.wave_word(1, 8))
    p = BlockModel(rm.LARGE, writes + [early], AdcStimulus(2), 1000).predict()
    assert p.players[(0, 0)].starts[0].wave_start == 1
    with pytest.raises(ModelAmbiguity):
        BlockModel(rm.LARGE, writes + [late], AdcStimulus(2), 1000).predict()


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
