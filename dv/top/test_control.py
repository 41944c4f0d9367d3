"""Register tests at the ports of etq_top, through the software header's names."""

import pyuvm

from base_test import TopSequence, TopTest
from model import regmap as rm
from model.stimulus import AdcStimulus
from test_control_lib import (BUILD, DRIVE_FIRST, H, channels, check_all, envelope_writes, expect, instr_words,
                              push_instr, push_writes, read_many, rng_for, smooth_envelope, tone_signal, tones,
                              write_many)

DISC_OFFSETS = ["SHIFT", "COEF_A", "COEF_B", "THR0_LO", "THR0_HI", "THR1_LO", "THR1_HI"]
TBL_FIELDS = ["MASK", "VALUE", "ACT_ENABLE", "ACT_WAVE_LO", "ACT_WAVE_HI", "ENABLE"]


def disc_addr(tone, field):
    return H.value(f"ETQ_DISC_{field}", tone)


def live_addr(entry, field):
    return H.ETQ_TBL_LIVE_REG(entry, H.value(f"ETQ_TBL_{field}_OFF"))


def global_addrs():
    return ([H.ETQ_ID, H.ETQ_BUILD, H.ETQ_CTRL, H.ETQ_STATUS, H.ETQ_ERROR, H.ETQ_IRQ_ENABLE, H.ETQ_TIME_LO,
             H.ETQ_TIME_HI] + [H.ETQ_COUNT(k) for k in range(H.ETQ_COUNTERS)])


def reset_value_addrs():
    """Every register that the specification gives a reset value, in the present build."""
    addrs = global_addrs()
    for tone in tones():
        addrs += [disc_addr(tone, field) for field in DISC_OFFSETS + ["COMMIT"]]
    addrs += [H.value(f"ETQ_TBL_{field}") for field in TBL_FIELDS] + [H.ETQ_TBL_COMMIT]
    for entry in range(H.ETQ_TABLE_ENTRIES):
        addrs += [live_addr(entry, field) for field in TBL_FIELDS]
    for queue in BUILD.queues:
        addrs += [H.ETQ_QUEUE_PUSH(queue, w) for w in range(4)]
        addrs += [H.ETQ_QUEUE_LEVEL(queue), H.ETQ_QUEUE_CLEAR(queue)]
    for channel in channels():
        addrs += [H.ETQ_WAVE(channel, w) for w in range(H.ETQ_WAVES)]
    return addrs


def unmapped_addrs():
    """Addresses that must answer SLVERR: gaps of the map, absent units and unaligned ones."""
    addrs = [H.ETQ_COUNT(H.ETQ_COUNTERS), 0x000FC, 0x00FFC,
             H.ETQ_DISC(H.ETQ_MAX_TONES), H.ETQ_TBL_COMMIT + 4, H.ETQ_TBL_LIVE_BASE - 4,
             H.ETQ_TBL_LIVE(0) + 0x18, H.ETQ_TBL_LIVE(H.ETQ_TABLE_ENTRIES - 1) + 0x1C,
             H.ETQ_TBL_LIVE(H.ETQ_TABLE_ENTRIES), H.ETQ_QUEUE(0) + 0x18, H.ETQ_QUEUE(0) + 0x1C,
             H.ETQ_QUEUE(H.ETQ_MAX_QUEUES), 0x05000, H.ETQ_WAVE(H.ETQ_MAX_DRIVE, 0), 0x7FFFC,
             H.ETQ_ENV(H.ETQ_MAX_DRIVE, 0), 0xFFFFC]
    for tone in range(BUILD.n_tones, H.ETQ_MAX_TONES):
        addrs += [H.ETQ_DISC_SHIFT(tone), H.ETQ_DISC_COMMIT(tone), H.ETQ_QUEUE_PUSH(H.ETQ_QUEUE_OF_TONE(tone), 3),
                  H.ETQ_QUEUE_LEVEL(H.ETQ_QUEUE_OF_TONE(tone))]
    for channel in range(BUILD.n_drive, H.ETQ_MAX_DRIVE):
        queue = H.ETQ_QUEUE_OF_DRIVE(channel)
        addrs += [H.ETQ_QUEUE_PUSH(queue, 3), H.ETQ_QUEUE_CLEAR(queue), H.ETQ_WAVE(channel, 15),
                  H.ETQ_ENV(channel, 0), H.ETQ_ENV(channel, H.ETQ_ENV_SAMPLES - 1)]
    return addrs


def unaligned_addrs():
    return [H.ETQ_ID + 1, H.ETQ_CTRL + 2, H.ETQ_IRQ_ENABLE + 3, H.ETQ_DISC_SHIFT(0) + 1,
            H.ETQ_QUEUE_PUSH(0, 3) + 2, H.ETQ_QUEUE_CLEAR(DRIVE_FIRST) + 1, H.ETQ_WAVE(0, 0) + 2,
            H.ETQ_ENV(0, 8) + 1, H.ETQ_TBL_COMMIT + 3]


class RegisterMapSequence(TopSequence):
    async def body(self):
        rng = rng_for(1)
        freq = rm.freq_word(0.0625)
        adc = AdcStimulus(BUILD.n_lines, {line: tone_signal(rng, 400, [freq]) for line in range(BUILD.n_lines)})
        env = self.bench(adc)
        await env.start()
        failures = []

        async def steps():
            # Decode ID and BUILD with the header's masks
            (ident, _), (build, _) = await read_many(env, [H.ETQ_ID, H.ETQ_BUILD])

            def decode(word):
                return {name: (word & H.value(f"ETQ_BUILD_{name}_MASK")) >> H.value(f"ETQ_BUILD_{name}_SHIFT")
                        for name in ("N_LINES", "TONES_PER_LINE", "N_DRIVE", "VERSION")}

            env.log.info(f"ID {ident:#010x}, BUILD {build:#010x} {decode(build)}")
            expect(ident == rm.BLOCK_ID, f"ID reads {ident:#x}, expected {rm.BLOCK_ID:#x}", failures, env.log)
            expect(decode(build) == decode(BUILD.build_word()),
                   f"BUILD fields {decode(build)}, expected {decode(BUILD.build_word())}", failures, env.log)

            # Read every reset value
            addrs = reset_value_addrs()
            results = await read_many(env, addrs)
            nonzero = sum(1 for d, _ in results if d)
            env.log.info(f"reset values: {len(addrs)} registers read, {nonzero} nonzero")

            # Write and read IRQ_ENABLE
            await write_many(env, [(H.ETQ_IRQ_ENABLE, 0xFFFFFFFF)])
            await read_many(env, [H.ETQ_IRQ_ENABLE])
            await write_many(env, [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_ALL & 0x0AA)])
            await read_many(env, [H.ETQ_IRQ_ENABLE])
            await write_many(env, [(H.ETQ_IRQ_ENABLE, 0)])

            # Commit discriminator sets, then rewrite the shadows
            committed = {}
            for tone in tones():
                committed[tone] = dict(SHIFT=int(rng.integers(8, 16)), COEF_A=int(rng.integers(-(1 << 17), 1 << 17)),
                                       COEF_B=int(rng.integers(-(1 << 17), 1 << 17)))
                thr0 = int(rng.integers(-(1 << 40), 1 << 40))
                thr1 = int(rng.integers(1 << 40, 1 << 46))
                values = [committed[tone]["SHIFT"], committed[tone]["COEF_A"], committed[tone]["COEF_B"],
                          thr0 & 0xFFFFFFFF, (thr0 >> 32) & H.ETQ_DISC_THR_HI_MASK, thr1 & 0xFFFFFFFF,
                          (thr1 >> 32) & H.ETQ_DISC_THR_HI_MASK]
                await write_many(env, [(disc_addr(tone, f), v) for f, v in zip(DISC_OFFSETS, values)])
                await write_many(env, [(H.ETQ_DISC_COMMIT(tone), 1)])
            await read_many(env, [disc_addr(t, f) for t in tones() for f in DISC_OFFSETS + ["COMMIT"]])
            shadow = [(disc_addr(t, f), int(rng.integers(1 << 32))) for t in tones() for f in DISC_OFFSETS]
            await write_many(env, shadow)
            await read_many(env, [a for a, _ in shadow])
            env.log.info(f"discriminators: {len(tones())} sets committed, then every shadow field rewritten")

            # Commit three table entries and read all 64
            entries = [int(rng.integers(H.ETQ_TABLE_ENTRIES)) for _ in range(3)]
            for entry in entries:
                values = [int(v) for v in rng.integers(1 << 32, size=len(TBL_FIELDS))]
                await write_many(env, [(H.value(f"ETQ_TBL_{f}"), v) for f, v in zip(TBL_FIELDS, values)])
                await read_many(env, [H.value(f"ETQ_TBL_{f}") for f in TBL_FIELDS])
                # Set bits above the entry index
                await write_many(env, [(H.ETQ_TBL_COMMIT, entry | 0xFFFFFFC0)])
            await read_many(env, [live_addr(e, f) for e in range(H.ETQ_TABLE_ENTRIES) for f in TBL_FIELDS]
                            + [H.ETQ_TBL_COMMIT])
            env.log.info(f"table: entries {entries} committed, 64 live entries read back")

            # Push twice, clear without and with bit 0
            writes = []
            for queue in BUILD.queues:
                writes += push_writes(queue, instr_words(8 * (3000 + queue), H.ETQ_OP_SET_PHASE, queue))
                writes += push_writes(queue, instr_words(8 * (3001 + queue) + 5, H.ETQ_OP_SET_FREQ, queue))
            await write_many(env, writes)
            await read_many(env, [H.ETQ_QUEUE_LEVEL(q) for q in BUILD.queues]
                            + [H.ETQ_QUEUE_PUSH(q, w) for q in BUILD.queues[:3] for w in range(4)])
            await write_many(env, [(H.ETQ_QUEUE_CLEAR(q), 0xFFFFFFFE) for q in BUILD.queues])
            await read_many(env, [H.ETQ_QUEUE_LEVEL(q) for q in BUILD.queues])
            await write_many(env, [(H.ETQ_QUEUE_CLEAR(q), H.ETQ_QUEUE_CLEAR_BIT) for q in BUILD.queues])
            await read_many(env, [H.ETQ_QUEUE_LEVEL(q) for q in BUILD.queues]
                            + [H.ETQ_QUEUE_CLEAR(q) for q in BUILD.queues[:3]])
            env.log.info(f"queues: two pushes and a CLEAR on each of {len(BUILD.queues)} queues")

            # Write and read every waveform entry
            waves = [(H.ETQ_WAVE(c, w), int(rng.integers(1 << 32))) for c in channels() for w in range(H.ETQ_WAVES)]
            await write_many(env, waves)
            await read_many(env, [a for a, _ in waves])

            # Write one envelope group per channel and read it back
            groups = {}
            for channel in channels():
                group = int(rng.integers(H.ETQ_ENV_SAMPLES // H.ETQ_ENV_GROUP))
                groups[channel] = group
                samples = [tuple(int(v) for v in pair) for pair in rng.integers(-32768, 32768, (8, 2))]
                await write_many(env, envelope_writes(channel, samples, first=H.ETQ_ENV_GROUP * group))
            await env.cycles(80)
            await read_many(env, [H.ETQ_ENV(c, H.ETQ_ENV_GROUP * g + k) for c, g in groups.items() for k in range(8)])
            env.log.info(f"envelopes: groups {groups} written and read back")

            # Run with the committed sets and the waveforms
            writes = []
            for channel in channels():
                writes += envelope_writes(channel, smooth_envelope(rng, 32))
                writes += [(H.ETQ_WAVE(channel, 1), H.ETQ_WAVE_VALUE(0, 20)),
                           (H.ETQ_WAVE(channel, 2), H.ETQ_WAVE_VALUE(1, 9))]
                queue = H.ETQ_QUEUE_OF_DRIVE(channel)
                writes += push_instr(queue, rm.set_freq(8 * 16, rm.freq_word(0.03 + 0.01 * channel)))
                writes += push_instr(queue, rm.play(8 * 30 + channel % 8, 1))
                writes += push_instr(queue, rm.play(8 * 40 + 3, 2))
            for tone in tones():
                queue = H.ETQ_QUEUE_OF_TONE(tone)
                writes += push_instr(queue, rm.set_freq(8 * 16, freq))
                writes += push_instr(queue, rm.window(8 * 30 + tone % 8, 64))
                writes += push_instr(queue, rm.window(8 * 40 + 2, 200))
            await write_many(env, writes)
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(80)
            await read_many(env, [H.ETQ_STATUS] + [H.ETQ_QUEUE_LEVEL(q) for q in BUILD.queues])
            prediction = await check_all(env, "register_map")
            states = [r.state for rs in prediction.records.values() for r in rs if r.state is not None]
            env.log.info(f"run: {sum(len(v) for v in prediction.records.values())} results judged by the committed"
                         f" sets, {sum(states)} of {len(states)} in state 1")
            assert not failures, f"{len(failures)} checks failed: {failures[:4]}"

        await env.run(steps(), max_cycles=60000)


@pyuvm.test()
class register_map(TopTest):
    """Reset values, read-back of every read-write register, shadow and live settings,
    queue LEVEL and CLEAR, waveform tables and envelope read-back, then a run
    that uses the committed settings."""

    sequence = RegisterMapSequence


class UnmappedAndReadOnlySequence(TopSequence):
    async def body(self):
        env = self.bench()
        await env.start()

        async def steps():
            # Access unmapped and absent addresses
            addrs = unmapped_addrs()
            env.log.info(f"{len(addrs)} unmapped addresses, {BUILD.n_tones} tones and {BUILD.n_drive} channels present")
            await read_many(env, addrs)
            await write_many(env, [(a, 0xFFFFFFFF) for a in addrs])

            # Drive unaligned addresses on the pins, since the master would split them
            for addr in unaligned_addrs():
                data, resp = await env.raw_read(addr)
                env.log.info(f"unaligned read {addr:#07x}: data {data:#x} resp {resp}")
                _, resp = await env.raw_write(addr, H.ETQ_CTRL_START if addr == H.ETQ_CTRL + 2 else 0xFFFFFFFF)
                env.log.info(f"unaligned write {addr:#07x}: resp {resp}")

            # Check that nothing started, pushed or changed
            await read_many(env, [H.ETQ_STATUS, H.ETQ_IRQ_ENABLE, H.ETQ_DISC_SHIFT(0), H.ETQ_WAVE(0, 0),
                                  H.ETQ_QUEUE_LEVEL(0), H.ETQ_QUEUE_LEVEL(DRIVE_FIRST), H.ETQ_TBL_LIVE_REG(63, 0)])

            # Write read-only registers, read write-only ones
            read_only = [H.ETQ_ID, H.ETQ_BUILD, H.ETQ_STATUS, H.ETQ_TIME_LO, H.ETQ_TIME_HI,
                         H.ETQ_QUEUE_LEVEL(0), H.ETQ_QUEUE_LEVEL(DRIVE_FIRST + BUILD.n_drive - 1)]
            read_only += [live_addr(0, f) for f in TBL_FIELDS] + [live_addr(63, "MASK")]
            await write_many(env, [(a, 0xFFFFFFFF) for a in read_only])
            await read_many(env, read_only)
            write_only = [H.ETQ_CTRL, H.ETQ_DISC_COMMIT(0), H.ETQ_TBL_COMMIT, H.ETQ_QUEUE_PUSH(0, 0),
                          H.ETQ_QUEUE_PUSH(0, 1), H.ETQ_QUEUE_PUSH(0, 2), H.ETQ_QUEUE_CLEAR(0)]
            await write_many(env, [(H.ETQ_QUEUE_PUSH(0, w), 0x5A5A0000 + w) for w in range(3)])
            await read_many(env, write_only)
            await check_all(env, "unmapped_and_read_only")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class unmapped_and_read_only(TopTest):
    """SLVERR and zero data for unmapped, absent and unaligned addresses; writes to
    read-only registers answered OKAY and ignored; write-only registers read zero."""

    sequence = UnmappedAndReadOnlySequence


class RunStatusErrorsAndCountersSequence(TopSequence):
    async def body(self):
        rng = rng_for(3)
        env = self.bench()
        await env.start()
        channel = BUILD.n_drive - 1
        drive = H.ETQ_QUEUE_OF_DRIVE(channel)

        async def steps():
            writes = envelope_writes(channel, smooth_envelope(rng, 16))
            writes += [(H.ETQ_WAVE(channel, 0), H.ETQ_WAVE_VALUE(0, 12))]
            writes += [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_ILLEGAL | H.ETQ_ERR_LATE)]
            writes += push_instr(drive, rm.play(8 * 40, 0))
            # Push an unknown opcode, issued at W = 26
            writes += push_writes(drive, instr_words(8 * 50, 0x77))
            writes += push_instr(drive, rm.play(8 * 60 + 6, 0))
            await write_many(env, writes)
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await read_many(env, [H.ETQ_STATUS, H.ETQ_TIME_LO, H.ETQ_TIME_HI, H.ETQ_TIME_LO, H.ETQ_TIME_HI])
            await env.until_word(100)
            await read_many(env, [H.ETQ_ERROR, H.ETQ_COUNT(H.ETQ_COUNT_ILLEGAL), H.ETQ_COUNT(H.ETQ_COUNT_LATE)])
            env.log.info(f"o_irq is {env.irq[-1]} after the illegal instruction")

            # Clear a bit that is not set, then ILLEGAL
            await write_many(env, [(H.ETQ_ERROR, H.ETQ_ERR_LATE)])
            await read_many(env, [H.ETQ_ERROR])
            await write_many(env, [(H.ETQ_ERROR, H.ETQ_ERR_ILLEGAL)])
            await read_many(env, [H.ETQ_ERROR, H.ETQ_COUNT(H.ETQ_COUNT_ILLEGAL)])
            await write_many(env, [(H.ETQ_COUNT(H.ETQ_COUNT_ILLEGAL), 0)])
            await read_many(env, [H.ETQ_COUNT(H.ETQ_COUNT_ILLEGAL), H.ETQ_STATUS, H.ETQ_TIME_LO])

            # Push a late PLAY and write START while running
            await write_many(env, push_instr(drive, rm.play(8 * (env.timebase.word(env.cycle) + 4) + 1, 0)))
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.cycles(40)
            await read_many(env, [H.ETQ_ERROR, H.ETQ_COUNT(H.ETQ_COUNT_LATE), H.ETQ_STATUS, H.ETQ_TIME_LO])

            # Stop, then hold a START in the drain
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            await read_many(env, [H.ETQ_STATUS])
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await read_many(env, [H.ETQ_STATUS, H.ETQ_STATUS])
            await env.cycles(80)
            await read_many(env, [H.ETQ_STATUS, H.ETQ_TIME_LO, H.ETQ_TIME_HI])

            # Write STOP with START, then STOP while idle
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_STOP | H.ETQ_CTRL_START)])
            await env.cycles(80)
            await read_many(env, [H.ETQ_STATUS, H.ETQ_TIME_LO])
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            await read_many(env, [H.ETQ_STATUS])
            await write_many(env, [(H.ETQ_IRQ_ENABLE, H.ETQ_ERR_ALL)])
            await read_many(env, [H.ETQ_ERROR] + [H.ETQ_COUNT(k) for k in range(H.ETQ_COUNTERS)])

            # Clear every counter
            await write_many(env, [(H.ETQ_COUNT(k), 0xFFFFFFFF - k) for k in range(H.ETQ_COUNTERS)])
            await read_many(env, [H.ETQ_ERROR] + [H.ETQ_COUNT(k) for k in range(H.ETQ_COUNTERS)])
            await env.write(rm.REG_CTRL, rm.CTRL_START)
            await env.until_word(30)
            prediction = await check_all(env, "run_status_errors_and_counters")
            env.log.info(f"runs: {[(r.w0, r.stop_accept) for r in prediction.runs]}")
            assert len(prediction.runs) == 3

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class run_status_errors_and_counters(TopTest):
    """STATUS through a run, a drain and a held START, TIME_LO and TIME_HI, ERROR
    with write-one-to-clear, IRQ_ENABLE and o_irq, and counters cleared by writes."""

    sequence = RunStatusErrorsAndCountersSequence


class StopTwiceSequence(TopSequence):
    async def body(self):
        env = self.bench()
        await env.start()
        drive = H.ETQ_QUEUE_OF_DRIVE(0)

        async def steps():
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(40)

            # Write STOP twice at the full write rate, so the second lands in the stop cycle
            accepted = await env.write_burst([(H.ETQ_CTRL, H.ETQ_CTRL_STOP), (H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            env.log.info(f"STOP writes accepted in cycles {accepted}")
            assert accepted[1] - accepted[0] == 2, f"STOP writes accepted in cycles {accepted}"

            # Stage three push words in the drain and commit them after a read of STATUS
            words = instr_words(8 * 20, rm.OP_PLAY)
            await write_many(env, [(H.ETQ_QUEUE_PUSH(drive, k), words[k]) for k in range(3)])
            await read_many(env, [H.ETQ_STATUS])
            await env.cycles(80)
            await write_many(env, [(H.ETQ_QUEUE_PUSH(drive, 3), words[3])])
            await read_many(env, [H.ETQ_STATUS, H.ETQ_QUEUE_LEVEL(drive)])
            prediction = await check_all(env, "stop_twice_in_a_row")
            assert len(prediction.runs) == 1
            env.log.info(f"stop word {prediction.runs[0].stop_word}, staged push kept")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class stop_twice_in_a_row(TopTest):
    """A second STOP accepted in the stop cycle is ignored like any STOP while stopping,
    so the drain keeps its length and a push staged after it is kept."""

    sequence = StopTwiceSequence
