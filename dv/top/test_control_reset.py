"""Reset in mid-traffic and the first cycles after reset."""

import pyuvm
from cocotb.triggers import RisingEdge

from base_test import TopSequence, TopTest
from env import _int
from model import regmap as rm
from model.block import BlockModel
from model.stimulus import AdcStimulus
from scoreboard import Checker, DacScoreboard, ResultScoreboard
from test_control_lib import (BUILD, H, check_all, envelope_writes, push_instr, push_writes, read_many, rng_for,
                              smooth_envelope, tone_signal, tones, write_many)

TONE_FREQ = rm.freq_word(0.0625)
LAST_CHANNEL = BUILD.n_drive - 1
# W reads 0 after the two cycles to the pre-roll and the pre-roll itself
START_TO_WORD_0 = 2 + rm.LEAD


def drive_queue(channel):
    return H.ETQ_QUEUE_OF_DRIVE(channel)


def setup(rng, channels, tone_list):
    """Envelopes, waveforms, discriminators and a table entry."""
    writes = []
    for channel in channels:
        writes += envelope_writes(channel, smooth_envelope(rng, 64))
        for wave in range(4):
            writes.append((H.ETQ_WAVE(channel, wave), H.ETQ_WAVE_VALUE(wave % 2, 12 + 3 * wave)))
    for tone in tone_list:
        values = [8, 1, 0, 0, 0, 0, 0x4000, 1]
        names = ["SHIFT", "COEF_A", "COEF_B", "THR0_LO", "THR0_HI", "THR1_LO", "THR1_HI", "COMMIT"]
        writes += [(H.value(f"ETQ_DISC_{n}", tone), v) for n, v in zip(names, values)]
    writes += [(H.ETQ_TBL_MASK, 1), (H.ETQ_TBL_VALUE, 1), (H.ETQ_TBL_ACT_ENABLE, 1 << channels[0]),
               (H.ETQ_TBL_ACT_WAVE_LO if channels[0] < 8 else H.ETQ_TBL_ACT_WAVE_HI,
                2 << H.ETQ_TBL_ACT_WAVE_SHIFT(channels[0])),
               (H.ETQ_TBL_ENABLE, 1), (H.ETQ_TBL_COMMIT, 5)]
    return writes


def traffic(channels, tone_list, first_word, words):
    """Windows on every tone in use and a pulse every few words on every channel in use."""
    writes = []
    for tone in tone_list:
        writes += push_instr(tone, rm.set_freq(8 * 16, TONE_FREQ))
        for k in range(words // 12):
            writes += push_instr(tone, rm.window(8 * (first_word + 12 * k) + tone % 8, 80))
    for channel in channels:
        queue = drive_queue(channel)
        writes += push_instr(queue, rm.set_freq(8 * 16, rm.freq_word(0.03 + 0.01 * channel)))
        for k in range(words // 7):
            writes += push_instr(queue, rm.play(8 * (first_word + 7 * k) + k % 8, k % 4))
    return writes


def all_registers():
    addrs = [H.ETQ_ID, H.ETQ_BUILD, H.ETQ_STATUS, H.ETQ_ERROR, H.ETQ_IRQ_ENABLE, H.ETQ_TIME_LO, H.ETQ_TIME_HI]
    addrs += [H.ETQ_COUNT(k) for k in range(H.ETQ_COUNTERS)]
    for tone in tones():
        addrs += [H.ETQ_DISC_SHIFT(tone), H.ETQ_DISC_COEF_A(tone), H.ETQ_DISC_THR1_HI(tone)]
    addrs += [H.ETQ_TBL_MASK, H.ETQ_TBL_ACT_ENABLE, H.ETQ_TBL_ENABLE]
    addrs += [H.ETQ_TBL_LIVE_REG(5, off) for off in range(0, 0x18, 4)]
    addrs += [H.ETQ_QUEUE_LEVEL(q) for q in BUILD.queues]
    addrs += [H.ETQ_WAVE(c, w) for c in range(BUILD.n_drive) for w in (0, 3)]
    return addrs


def check_epoch(env, epoch, log):
    """Outputs before a reset against a model of that epoch cut at the reset: DAC words
    up to the cycle that sampled reset, and records as a prefix with drops allowed."""
    checker = Checker(log, "before reset")
    horizon = epoch.last_cycle
    model = BlockModel(BUILD, epoch.writes, env.adc, horizon, dac_stall=epoch.dac_stall, res_stall=True)
    received = {tone: [] for tone in range(BUILD.n_tones)}
    for frame in epoch.frames:
        data = bytes(frame.tdata)
        keep = list(frame.tkeep)
        for tone in range(BUILD.n_tones):
            if all(keep[16 * tone:16 * tone + 16]):
                received[tone].append((env.edge_cycle.get(frame.sim_time_start),
                                       rm.Record.unpack(int.from_bytes(data[16 * tone:16 * tone + 16], "little"))))
    results = ResultScoreboard(log, BUILD, model.readout(), received, stalled=True)
    prediction = model.predict(results.observed)
    dac = DacScoreboard(log, prediction, env, first_cycle=epoch.first_cycle, last_cycle=horizon)
    log.info(f"before reset: {results.matched} records matched, {dac.compared} DAC samples compared up to"
             f" cycle {horizon}")
    return [c.summary() for c in (checker, results, dac)], results.matched, prediction


class ResetInMidTrafficSequence(TopSequence):
    async def body(self):
        rng = rng_for(51)
        words = 600
        signals = {line: tone_signal(rng, words, [TONE_FREQ]) for line in range(BUILD.n_lines)}
        env = self.bench(AdcStimulus(BUILD.n_lines, signals))
        await env.start()
        channels = sorted({0, LAST_CHANNEL})
        arm_channel = 1
        tone_list = sorted({0, BUILD.n_tones - 1})
        hold = {"on": False}

        def pauses():
            while True:
                yield hold["on"]

        env.stream.set_pause_generator(pauses())

        async def steps():
            writes = setup(rng, channels, tone_list) + [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_ALL)]
            # Raise o_irq and arm a branch from word 100 to word 1000
            writes += push_writes(drive_queue(channels[0]), [8 * 28, 0, 0x99, 0])
            writes += push_instr(drive_queue(arm_channel), rm.wait_branch(8 * 100, 1 << 1, 0, 63, 900))
            writes += traffic(channels, tone_list, 30, 160)
            await env.write_burst(writes)
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(110)
            hold["on"] = True
            await env.until_word(130)
            env.log.info(f"before reset: o_irq {env.irq[-1]}, stream held for 20 words,"
                         f" {env.stream.count()} transfers taken")
            await env.reset(cycles=12)
            hold["on"] = False

            # Read reset values and wait for stale records
            await read_many(env, all_registers())
            await env.cycles(200)
            stale = env.stream.count()
            env.log.info(f"after reset: {stale} transfers in 200 cycles, o_irq {env.irq[-1]}")
            assert stale == 0, f"{stale} result transfers after reset"

            # Load everything again, since RAM contents are not trusted
            writes = setup(rng, channels, tone_list) + traffic(channels, tone_list, 20, 120)
            await env.write_burst(writes)
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(160)
            verdicts, matched, before = check_epoch(env, env.epochs[-1], env.log)
            horizon_word = before.horizon - before.runs[0].w0
            arms = [arm for arm in before.arms if arm.word is not None and arm.word <= horizon_word]
            waiting = before.queues[drive_queue(arm_channel)].level(before.horizon)
            env.log.info(f"before reset: {len(arms)} arm armed, {waiting} instructions waiting behind it")
            prediction = await check_all(env, "reset_in_mid_traffic")
            env.log.info(f"clean run: {sum(len(v) for v in prediction.records.values())} windows,"
                         f" {sum(len(p.starts) for p in prediction.players.values())} pulses")
            assert all(verdicts), "outputs before the reset differ from the model"
            assert matched > 0 and len(arms) == 1

        await env.run(steps(), max_cycles=40000)


@pyuvm.test()
class reset_in_mid_traffic(TopTest):
    """Reset alone while queues issue, pulses play, windows are open, the stream is
    held and a branch is armed. Every port is quiet during reset, nothing of the
    old run comes out after it, registers read their reset values, and a clean
    run then matches the model."""

    sequence = ResetInMidTrafficSequence


class FirstCycleAfterResetSequence(TopSequence):
    async def body(self):
        dut = self.dut
        rng = rng_for(52)
        words = 400
        env = self.bench(AdcStimulus(BUILD.n_lines, {0: tone_signal(rng, words, [TONE_FREQ])}))
        await env.start()
        seen = {}

        async def release():
            # Offer every transfer with the release and watch three cycles
            dut.i_rst_n.value = 1
            dut.i_s_axil_awaddr.value = H.ETQ_CTRL
            dut.i_s_axil_awprot.value = 0
            dut.i_s_axil_awvalid.value = 1
            dut.i_s_axil_wdata.value = H.ETQ_CTRL_START
            dut.i_s_axil_wstrb.value = 0xF
            dut.i_s_axil_wvalid.value = 1
            dut.i_s_axil_araddr.value = H.ETQ_ID
            dut.i_s_axil_arprot.value = 0
            dut.i_s_axil_arvalid.value = 1
            for _ in range(3):
                await RisingEdge(dut.i_clk)
                cycle = env.edge()
                seen[cycle] = {name: _int(getattr(dut, name)) for name in
                               ("o_s_axil_awready", "o_s_axil_wready", "o_s_axil_arready", "o_adc_tready",
                                "o_dac_tvalid")}
                if seen[cycle]["o_s_axil_awready"] == 1:
                    dut.i_s_axil_awvalid.value = 0
                if seen[cycle]["o_s_axil_wready"] == 1:
                    dut.i_s_axil_wvalid.value = 0
                if seen[cycle]["o_s_axil_arready"] == 1:
                    dut.i_s_axil_arvalid.value = 0
            await env.cycles(3)
            env.axil.write_if.b_channel.clear()
            env.axil.read_if.r_channel.clear()

        async def steps():
            await env.cycles(20)
            await env.reset(cycles=10, release=release)
            release_cycle = env.reset_release
            for cycle, values in sorted(seen.items()):
                env.log.info(f"cycle {cycle}: {values}")
            offered = min(seen)
            env.log.info(f"first cycle sampling i_rst_n high {release_cycle}, offers made in cycle {offered}")
            accepted = [w[0] for w in env.writes]
            reads = [(r[0], r[2]) for r in env.reads]
            env.log.info(f"write accepted in {accepted}, read accepted in {reads}")
            assert offered == release_cycle
            assert accepted[:1] == [release_cycle + 1], "the write was not accepted one cycle after it was offered"
            assert reads[:1] == [(release_cycle + 1, H.ETQ_ID)], \
                "the read was not accepted one cycle after it was offered"
            full = {"o_s_axil_awready": 1, "o_s_axil_wready": 1, "o_s_axil_arready": 1,
                    "o_adc_tready": (1 << BUILD.n_lines) - 1, "o_dac_tvalid": (1 << BUILD.n_drive) - 1}
            assert all(v == 0 for v in seen[release_cycle].values()), \
                f"ready in the release cycle: {seen[release_cycle]}"
            assert seen[release_cycle + 1] == full, f"ready one cycle later: {seen[release_cycle + 1]}"

            # Push for words well ahead of the run that the write started
            writes = setup(rng, [LAST_CHANNEL], [0])
            writes += push_instr(0, rm.set_freq(8 * 300, TONE_FREQ))
            writes += push_instr(0, rm.window(8 * 310 + 3, 64))
            writes += push_instr(drive_queue(LAST_CHANNEL), rm.play(8 * 320 + 5, 1))
            accepted = await env.write_burst(writes)
            env.log.info(f"program pushed by word {accepted[-1] - (release_cycle + 1 + START_TO_WORD_0)}")
            await env.until_word(340)
            prediction = await check_all(env, "first_cycle_after_reset")
            env.log.info(f"run W = 0 in cycle {prediction.runs[0].w0}")
            assert prediction.runs[0].w0 == release_cycle + 1 + START_TO_WORD_0

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class first_cycle_after_reset(TopTest):
    """A write, a read and an ADC word offered in the first cycle after reset ends are
    accepted one cycle later, every ready rises then, and the run that the write
    starts matches the model."""

    sequence = FirstCycleAfterResetSequence


class ResetClearsHeldStartAndStagingSequence(TopSequence):
    async def body(self):
        rng = rng_for(53)
        env = self.bench()
        await env.start()
        channel = LAST_CHANNEL
        queue = drive_queue(channel)

        async def steps():
            writes = setup(rng, [channel], [0])
            writes += [w for k in range(4) for w in push_instr(queue, rm.play(8 * (30 + 10 * k), k))]
            await env.write_burst(writes)
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(60)
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_STOP), (H.ETQ_CTRL, H.ETQ_CTRL_START)]
                                  + push_writes(queue, [8 * 300 + 1, 0, H.ETQ_OP_PLAY])[:3])
            await read_many(env, [H.ETQ_STATUS])
            await env.reset(cycles=8)
            await env.cycles(100)
            await read_many(env, [H.ETQ_STATUS, H.ETQ_TIME_LO, H.ETQ_QUEUE_LEVEL(queue)])

            # Commit the zero staging: opcode 0 at sample 0
            await write_many(env, [(H.ETQ_QUEUE_PUSH(queue, 3), 1)])
            await env.cycles(10)
            await read_many(env, [H.ETQ_QUEUE_LEVEL(queue), H.ETQ_ERROR, H.ETQ_COUNT(H.ETQ_COUNT_ILLEGAL)])
            writes = setup(rng, [channel], [0])
            writes += push_instr(queue, rm.play(8 * 20 + 2, 1))
            await env.write_burst(writes)
            await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(50)
            prediction = await check_all(env, "reset_clears_held_start_and_staging")
            env.log.info(f"after reset: {len(prediction.runs)} run, ILLEGAL {prediction.counters[rm.COUNT_ILLEGAL]}")
            assert len(prediction.runs) == 1 and prediction.counters[rm.COUNT_ILLEGAL] == (1, 1)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class reset_clears_held_start_and_staging(TopTest):
    """Reset during a drain with a START held, and with a partial push staged: after
    reset the block is idle, nothing starts, and a PUSH3 alone commits zero words."""

    sequence = ResetClearsHeldStartAndStagingSequence
