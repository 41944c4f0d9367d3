"""Envelope window tests of the top level."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from base_test import TopSequence, TopTest
from env import _int
from model import regmap as rm
from model.player import GROUP_READ_LEAD, BankHold
from tb.axil import pin_read, pin_write
from test_control_lib import (BUILD, H, check_all, envelope_writes, push_instr, read_many, rng_for,
                              smooth_envelope, write_many)

# Bounds of the specification's "Envelope window" and "Registers"
ENV_WAIT = 32
COMMIT_LAST = ENV_WAIT + 1
READ_LAST = ENV_WAIT + 5
READ_REFUSED = ENV_WAIT + 2
WRITE_ANSWER = 1
READ_ANSWER = 2

DENSE_FIRST = 40
DENSE_WORDS = 250
# Groups rewritten under playback, played in a later run as waveform 8
REWRITTEN = list(range(300, 306))
SPARE_WAVE = 8

# Placement windows and answer delays of the specification's "Envelope window"
COMMIT_PLACE = (1, ENV_WAIT)
READ_PLACE = (2, ENV_WAIT + 1)
COMMIT_PLACED_ANSWER = 1
READ_PLACED_ANSWER = 4

# Meetings of a read and a commit, under starts on every word of channel 0 from MEET_FIRST
MEET_FIRST = 30
MEET_WORDS = 240
MEET_GROUPS = 32
MEET_LENGTH = 64


def env_index(addr):
    """Channel and sample index of an envelope address of a present channel, or None."""
    if not rm.REG_ENV_BASE <= addr < rm.REG_ENV_BASE + rm.ENV_STRIDE * BUILD.n_drive or addr & 3:
        return None
    channel, offset = divmod(addr - rm.REG_ENV_BASE, rm.ENV_STRIDE)
    return channel, offset // 4


def is_commit(addr):
    index = env_index(addr)
    return index is not None and index[1] % 8 == 7


class ResponseWatch:
    """Cycles in which BVALID and RVALID rise for each response, in order."""

    def __init__(self, env):
        self.env = env
        self.write_answers = []
        self.read_answers = []
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        bvalid_before = rvalid_before = 0
        while True:
            await RisingEdge(dut.i_clk)
            cycle = self.env.edge()
            bvalid, rvalid = _int(dut.o_s_axil_bvalid), _int(dut.o_s_axil_rvalid)
            if bvalid == 1 and not bvalid_before:
                self.write_answers.append(cycle)
            if rvalid == 1 and not rvalid_before:
                self.read_answers.append(cycle)
            bready, rready = _int(dut.i_s_axil_bready), _int(dut.i_s_axil_rready)
            bvalid_before = bvalid == 1 and bready != 1
            rvalid_before = rvalid == 1 and rready != 1

    def reset(self):
        self.write_answers = []
        self.read_answers = []


def check_bounds(env, watch, failures):
    """Every response against the register and envelope bounds. Returns the refused
    commits and reads."""
    log = env.log
    refused_writes = []
    refused_reads = []
    if len(watch.write_answers) != len(env.writes) or len(env.write_resps) != len(env.writes):
        failures.append(f"{len(env.writes)} writes, {len(watch.write_answers)} BVALID rises,"
                        f" {len(env.write_resps)} B handshakes")
    for (accepted, addr, _), answered, (_, resp) in zip(env.writes, watch.write_answers, env.write_resps):
        delay = answered - accepted
        if is_commit(addr):
            if resp == rm.RESP_SLVERR:
                refused_writes.append(accepted)
                ok = delay == COMMIT_LAST
            else:
                ok = resp == rm.RESP_OKAY and 1 <= delay <= COMMIT_LAST
        else:
            ok = delay == WRITE_ANSWER
        if not ok:
            failures.append(f"write {addr:#07x} accepted in cycle {accepted} answered {resp} in cycle {answered}")
    if len(watch.read_answers) != len(env.reads):
        failures.append(f"{len(env.reads)} reads, {len(watch.read_answers)} RVALID rises")
    for (first, _, addr, data, resp), answered in zip(env.reads, watch.read_answers):
        delay = answered - first
        if env_index(addr) is not None:
            if resp == rm.RESP_SLVERR:
                refused_reads.append(first)
                ok = delay == READ_REFUSED and data == 0
            else:
                ok = resp == rm.RESP_OKAY and READ_ANSWER <= delay <= READ_LAST
        else:
            ok = delay == READ_ANSWER
        if not ok:
            failures.append(f"read {addr:#07x} accepted in cycle {first} answered {resp} with {data:#x}"
                            f" in cycle {answered}")
    commits = [w for w in env.writes if is_commit(w[1])]
    env_reads = [r for r in env.reads if env_index(r[2]) is not None]
    log.info(f"bounds: {len(env.writes)} writes and {len(env.reads)} reads checked, {len(commits)} commits"
             f" ({len(refused_writes)} refused), {len(env_reads)} envelope reads ({len(refused_reads)} refused)")
    delays = [answered - accepted for (accepted, addr, _), answered in zip(env.writes, watch.write_answers)
              if is_commit(addr)]
    if delays:
        log.info(f"bounds: commits answered {min(delays)} to {max(delays)} cycles after acceptance")
    return refused_writes, refused_reads


def forget_refused(env, refused_writes, refused_reads):
    """Take refused accesses out of the record given to the model, since they have no effect."""
    keep = [index for index, write in enumerate(env.writes)
            if not (is_commit(write[1]) and write[0] in refused_writes)]
    env.writes[:] = [env.writes[index] for index in keep]
    env.write_resps[:] = [env.write_resps[index] for index in keep]
    env.reads[:] = [r for r in env.reads if not (env_index(r[2]) is not None and r[0] in refused_reads)]


class Groups:
    """Envelope samples as the tests expect them, from the writes and their answers."""

    def __init__(self):
        self.samples = {}

    def set(self, channel, first, samples):
        for k, (ei, eq) in enumerate(samples):
            self.samples[(channel, first + k)] = H.ETQ_ENV_SAMPLE(ei, eq)

    async def commit(self, env, channel, group, samples):
        """Write a whole group; the test's copy changes only if the commit is answered OKAY."""
        await write_many(env, envelope_writes(channel, samples, first=8 * group))
        (accepted, addr, _), (_, resp) = env.writes[-1], env.write_resps[-1]
        assert addr == H.ETQ_ENV(channel, 8 * group + 7)
        if resp == rm.RESP_OKAY:
            self.set(channel, 8 * group, samples)
        env.log.info(f"commit of channel {channel} group {group} accepted in cycle {accepted}, answered {resp}")
        return resp

    async def read(self, env, pairs, failures):
        """Read (channel, sample) pairs and compare every OKAY answer with the test's copy."""
        answers = await read_many(env, [H.ETQ_ENV(channel, k) for channel, k in pairs])
        for (channel, k), (data, resp) in zip(pairs, answers):
            want = self.samples.get((channel, k))
            if resp == rm.RESP_OKAY and want is not None and data != want:
                failures.append(f"channel {channel} sample {k} read as {data:#010x}, expected {want:#010x}")
        return answers


def load(rng, channels, groups):
    """Envelopes of the played groups and of the groups rewritten later, and the waveforms."""
    writes = []
    for channel in channels:
        writes += envelope_writes(channel, smooth_envelope(rng, 8 * 20))
        for group in REWRITTEN:
            samples = smooth_envelope(rng, 8)
            groups.set(channel, 8 * group, samples)
            writes += envelope_writes(channel, samples, first=8 * group)
        for wave in range(4):
            writes.append((H.ETQ_WAVE(channel, wave), H.ETQ_WAVE_VALUE(2 * wave, 24 + 8 * wave)))
        writes.append((H.ETQ_WAVE(channel, SPARE_WAVE),
                       H.ETQ_WAVE_VALUE(8 * REWRITTEN[0] // 16, 8 * len(REWRITTEN))))
    return writes


def dense_program(channel, offsets):
    """A PLAY on every word from DENSE_FIRST, at the offsets that `offsets` gives."""
    queue = H.ETQ_QUEUE_OF_DRIVE(channel)
    writes = push_instr(queue, rm.set_freq(8 * 16, rm.freq_word(0.05 + 0.01 * channel)))
    for k in range(DENSE_WORDS):
        writes += push_instr(queue, rm.play(8 * (DENSE_FIRST + k) + offsets(k), k % 4))
    return writes


def spare_program(channel, word):
    return push_instr(H.ETQ_QUEUE_OF_DRIVE(channel), rm.play(8 * word + channel, SPARE_WAVE))


async def finish(env, watch, name, failures):
    """Check the bounds, drop refused accesses from the model's record and check the rest."""
    refused = check_bounds(env, watch, failures)
    forget_refused(env, *refused)
    for failure in failures:
        env.log.error(failure)
    prediction = await check_all(env, name)
    assert not failures, f"{name}: {len(failures)} failures"
    return prediction, refused


class StopBehindEnvelopeCommitSequence(TopSequence):
    async def body(self):
        dut = self.dut
        rng = rng_for(71)
        env = self.bench()
        await env.start()
        watch = ResponseWatch(env)
        channel = 0
        groups = Groups()
        failures = []

        async def steps():
            await write_many(env, load(rng, [channel], groups))
            await write_many(env, dense_program(channel, lambda k: (3 * k) % 8))
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(DENSE_FIRST + 40)

            # Stage a bank 0 group, then commit it with a STOP right behind
            group = REWRITTEN[0]
            samples = smooth_envelope(rng, 8)
            await write_many(env, envelope_writes(channel, samples[:7], first=8 * group))
            await RisingEdge(dut.i_clk)
            commit, stop = await env.write_burst(
                [(H.ETQ_ENV(channel, 8 * group + 7), H.ETQ_ENV_SAMPLE(*samples[7])), (H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            resp = env.write_resps[-2][1]
            if resp == rm.RESP_OKAY:
                groups.set(channel, 8 * group, samples)
            env.log.info(f"commit accepted in cycle {commit}, answered {resp}, STOP accepted in cycle {stop}"
                         f" ({stop - commit} cycles later)")
            if stop - commit > COMMIT_LAST + 1:
                failures.append(f"STOP accepted {stop - commit} cycles after the commit, bound {COMMIT_LAST + 1}")
            if resp != rm.RESP_SLVERR:
                env.log.info("the commit found a free cycle in spite of the starts on every word")

            # Read the group back once idle, then play it in a second run
            await env.cycles(80)
            await groups.read(env, [(channel, 8 * group + k) for k in range(8)], failures)
            await write_many(env, spare_program(channel, 30) + [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(60)
            prediction, (refused_writes, _) = await finish(env, watch, "stop_behind_envelope_commit", failures)
            assert len(prediction.runs) == 2
            env.log.info(f"stop: {len(refused_writes)} commit refused, the second run played the group as held")

        await env.run(steps(), max_cycles=30000)


@pyuvm.test()
class stop_behind_envelope_commit(TopTest):
    """A STOP offered while an envelope commit waits on a bank that starts on every word
    hold busy is accepted within the bound, and the commit ends as specified."""

    sequence = StopBehindEnvelopeCommitSequence


class EnvelopeAccessDenseSequence(TopSequence):
    async def body(self):
        rng = rng_for(72)
        env = self.bench()
        await env.start()
        watch = ResponseWatch(env)
        channels = [0, 1]
        groups = Groups()
        failures = []

        async def steps():
            await write_many(env, load(rng, channels, groups))
            # Channel 0 steps its offsets so that both banks are taken at times, channel 1 keeps offset 0
            await write_many(env, dense_program(0, lambda k: (3 * k) % 8))
            await write_many(env, dense_program(1, lambda k: 0))
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(DENSE_FIRST)

            # Rewrite a bank 0 and a bank 1 group of channel 0 and a bank 1 group of channel 1,
            # each read back at once
            for channel, group in ((0, REWRITTEN[0]), (0, REWRITTEN[1]), (1, REWRITTEN[1])):
                await groups.commit(env, channel, group, smooth_envelope(rng, 8))
                await groups.read(env, [(channel, 8 * group + 2)], failures)

            # Queue a STATUS read behind an envelope read of a bank 0 group
            await read_many(env, [H.ETQ_ENV(0, 8 * REWRITTEN[0] + 1), H.ETQ_STATUS])
            (env_first, _, _, _, env_resp), (status_first, _, _, _, _) = env.reads[-2:]
            env.log.info(f"envelope read accepted in cycle {env_first} answered {env_resp},"
                         f" STATUS read behind it accepted in cycle {status_first}")
            if status_first - env_first > READ_LAST + 1:
                failures.append(f"STATUS read accepted {status_first - env_first} cycles after the envelope read,"
                                f" bound {READ_LAST + 1}")

            # Commit a bank 0 group of channel 0 while two reads wait, the second in the same group.
            # That read may see the old or the new group, so it is checked only against the model.
            group = REWRITTEN[2]
            samples = smooth_envelope(rng, 7) + [(1000, -1000)]
            await write_many(env, envelope_writes(0, samples[:7], first=8 * group))
            read = cocotb.start_soon(groups.read(env, [(1, 8 * group + 13)], failures))
            later = cocotb.start_soon(read_many(env, [H.ETQ_ENV(0, 8 * group)]))
            await write_many(env, envelope_writes(0, samples[7:], first=8 * group + 7))
            if env.write_resps[-1][1] == rm.RESP_OKAY:
                groups.set(0, 8 * group, samples)
            await read
            await later
            word = env.timebase.word(env.cycle)
            env.log.info(f"accesses done by word {word}, dense playback ends at word {DENSE_FIRST + DENSE_WORDS}")
            if word >= DENSE_FIRST + DENSE_WORDS:
                failures.append(f"accesses ran past the dense playback, to word {word}")

            # Stop, read every rewritten group back and play it
            await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
            await env.cycles(80)
            for channel in channels:
                await groups.read(env, [(channel, 8 * g + k) for g in REWRITTEN for k in (0, 7)], failures)
            await write_many(env, spare_program(0, 30) + spare_program(1, 40) + [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(70)
            prediction, (refused_writes, refused_reads) = await finish(env, watch, "envelope_access_dense", failures)
            env.log.info(f"dense: {len(refused_writes)} commits and {len(refused_reads)} reads refused")
            assert refused_writes or refused_reads, "dense: nothing was refused, so the stimulus misses its purpose"

        await env.run(steps(), max_cycles=40000)


@pyuvm.test()
class envelope_access_dense(TopTest):
    """Envelope commits and reads on two channels that start a pulse on every word, alone
    and at once: each is answered within its bound, as placed or refused, and a refused
    commit leaves the group as it was."""

    sequence = EnvelopeAccessDenseSequence


class EnvelopeFirstCycleAfterResetSequence(TopSequence):
    async def body(self):
        dut = self.dut
        rng = rng_for(73)
        env = self.bench()
        await env.start()
        watch = ResponseWatch(env)
        channel = BUILD.n_drive - 1
        samples = smooth_envelope(rng, 8)
        group = 12
        seen = {}
        failures = []

        async def release():
            # Offer both accesses with the release and watch three cycles
            dut.i_rst_n.value = 1
            dut.i_s_axil_awaddr.value = H.ETQ_ENV(channel, 8 * group)
            dut.i_s_axil_awprot.value = 0
            dut.i_s_axil_awvalid.value = 1
            dut.i_s_axil_wdata.value = H.ETQ_ENV_SAMPLE(*samples[0])
            dut.i_s_axil_wstrb.value = 0xF
            dut.i_s_axil_wvalid.value = 1
            dut.i_s_axil_araddr.value = H.ETQ_ENV(channel, 8 * group + 3)
            dut.i_s_axil_arprot.value = 0
            dut.i_s_axil_arvalid.value = 1
            for _ in range(3):
                await RisingEdge(dut.i_clk)
                cycle = env.edge()
                seen[cycle] = {name: _int(getattr(dut, name)) for name in
                               ("o_s_axil_awready", "o_s_axil_wready", "o_s_axil_arready")}
                if seen[cycle]["o_s_axil_awready"] == 1:
                    dut.i_s_axil_awvalid.value = 0
                if seen[cycle]["o_s_axil_wready"] == 1:
                    dut.i_s_axil_wvalid.value = 0
                if seen[cycle]["o_s_axil_arready"] == 1:
                    dut.i_s_axil_arvalid.value = 0
            await env.cycles(READ_LAST + 4)
            env.axil.write_if.b_channel.clear()
            env.axil.read_if.r_channel.clear()

        async def steps():
            await env.cycles(20)
            watch.reset()
            await env.reset(cycles=10, release=release)
            release_cycle = env.reset_release
            for cycle, values in sorted(seen.items()):
                env.log.info(f"cycle {cycle}: {values}")
            accepted = [w[0] for w in env.writes]
            reads = [(r[0], r[2]) for r in env.reads]
            env.log.info(f"release cycle {release_cycle}, write accepted in {accepted}, read accepted in {reads}")
            if min(seen) != release_cycle:
                failures.append(f"offers made in cycle {min(seen)}, not in the release cycle {release_cycle}")
            if accepted[:1] != [release_cycle + 1]:
                failures.append("the envelope write was not accepted one cycle after it was offered")
            if reads[:1] != [(release_cycle + 1, H.ETQ_ENV(channel, 8 * group + 3))]:
                failures.append("the envelope read was not accepted one cycle after it was offered")

            # Finish the group, commit it with a read at once, and read it back
            await write_many(env, envelope_writes(channel, samples[1:7], first=8 * group + 1))
            read = cocotb.start_soon(read_many(env, [H.ETQ_ENV(channel, 8 * group + 6)]))
            await write_many(env, envelope_writes(channel, samples[7:], first=8 * group + 7))
            await read
            readback = await read_many(env, [H.ETQ_ENV(channel, 8 * group + k) for k in range(8)])
            got = [data for data, _ in readback]
            want = [H.ETQ_ENV_SAMPLE(ei, eq) for ei, eq in samples]
            if got != want:
                failures.append(f"group read back as {[hex(v) for v in got]}, written {[hex(v) for v in want]}")
            await finish(env, watch, "envelope_first_cycle_after_reset", failures)

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class envelope_first_cycle_after_reset(TopTest):
    """An envelope write and an envelope read offered in the first cycle after reset ends are
    accepted one cycle later and answered within their bounds."""

    sequence = EnvelopeFirstCycleAfterResetSequence


def meet_program(channel, offsets):
    """A PLAY of waveform 0 on every word from MEET_FIRST, at the offsets that `offsets` gives.
    Returns the writes and the (word, offset) of every start."""
    queue = H.ETQ_QUEUE_OF_DRIVE(channel)
    writes = []
    starts = []
    for k in range(MEET_WORDS):
        word, offset = MEET_FIRST + k, offsets(k)
        writes += push_instr(queue, rm.play(8 * word + offset, 0))
        starts.append((word, offset))
    return writes, starts


def hold_run(env, hold, starts, group=0, length=MEET_LENGTH):
    """Give `hold` the pulses of the run that is on now."""
    run = env.timebase.run_at(env.cycle)
    hold.add_run([(run.cycle_of_word(word), word, offset, group, length) for word, offset in starts])


async def offer_read(env, cycle, addr):
    """Drive a read on the pins so that it can be accepted in `cycle`. Returns the cycle of its AR handshake."""
    await env.to_edge(cycle - 1)
    await pin_read(env.dut, addr)
    return env.edge()


async def offer_write(env, cycle, addr, data):
    """Drive a write on the pins so that it can be accepted in `cycle`. Returns the cycle of acceptance."""
    await env.to_edge(cycle - 1)
    await pin_write(env.dut, addr, data)
    return env.edge()


class Meeting:
    """An envelope read and a commit offered on the pins `offset` cycles apart (A - R), with their
    answers as the bank holds give them."""

    def __init__(self, read_addr, channel, group, samples, offset):
        self.read_addr = read_addr
        self.channel = channel
        self.group = group
        self.samples = samples
        self.offset = offset
        self.read_cycle = None
        self.commit_cycle = None
        self.read_answer = None
        self.commit_answer = None
        self.name = f"channel {channel} group {group}, A - R = {offset}"

    @property
    def commit_addr(self):
        return H.ETQ_ENV(self.channel, 8 * self.group + 7)

    def expect(self, holds):
        """Expected (response, cycle) of the read and of the commit."""
        read_channel, read_index = env_index(self.read_addr)
        read_hold = holds.get(read_channel, BankHold())
        commit_hold = holds.get(self.channel, BankHold())
        start, end = READ_PLACE
        read_placed = read_hold.first_free((read_index // 8) % 2, self.read_cycle + start, self.read_cycle + end)
        # The read goes first where both could be placed on one channel
        taken = read_placed if read_channel == self.channel else None
        start, end = COMMIT_PLACE
        commit_placed = commit_hold.first_free(self.group % 2, self.commit_cycle + start,
                                               self.commit_cycle + end, taken)
        if read_placed is None:
            self.read_answer = (rm.RESP_SLVERR, self.read_cycle + READ_REFUSED)
        else:
            self.read_answer = (rm.RESP_OKAY, read_placed + READ_PLACED_ANSWER)
        if commit_placed is None:
            self.commit_answer = (rm.RESP_SLVERR, self.commit_cycle + COMMIT_LAST)
        else:
            self.commit_answer = (rm.RESP_OKAY, commit_placed + COMMIT_PLACED_ANSWER)

    async def run(self, env, groups, holds):
        await write_many(env, envelope_writes(self.channel, self.samples[:7], first=8 * self.group))

        # Offer both at the planned distance, then wait out both bounds
        first = env.edge() + 3
        read = cocotb.start_soon(offer_read(env, first + max(0, -self.offset), self.read_addr))
        commit = cocotb.start_soon(offer_write(env, first + max(0, self.offset), self.commit_addr,
                                               H.ETQ_ENV_SAMPLE(*self.samples[7])))
        self.read_cycle = await read
        self.commit_cycle = await commit
        await env.to_edge(max(self.read_cycle + READ_LAST, self.commit_cycle + COMMIT_LAST) + 3)
        env.axil.write_if.b_channel.clear()
        env.axil.read_if.r_channel.clear()

        self.expect(holds)
        if self.commit_answer[0] == rm.RESP_OKAY:
            groups.set(self.channel, 8 * self.group, self.samples)
        env.log.info(f"{self.name}: read {self.read_addr:#07x} accepted in cycle {self.read_cycle}"
                     f" (word {env.timebase.word(self.read_cycle)}), commit in cycle {self.commit_cycle},"
                     f" expected answers {self.read_answer} and {self.commit_answer}")

    def check(self, env, watch, groups, failures):
        """Both answers against the expected ones. Returns the read's record if it was refused."""
        if self.commit_cycle - self.read_cycle != self.offset:
            failures.append(f"{self.name}: read accepted in cycle {self.read_cycle} and commit in"
                            f" {self.commit_cycle}, not at the planned distance")
        reads = [index for index, r in enumerate(env.reads) if r[0] == self.read_cycle and r[2] == self.read_addr]
        writes = [index for index, w in enumerate(env.writes) if w[0] == self.commit_cycle and w[1] == self.commit_addr]
        if len(reads) != 1 or len(writes) != 1:
            failures.append(f"{self.name}: read or commit not seen on the pins")
            return None
        read, write = reads[0], writes[0]
        if read >= len(watch.read_answers) or write >= len(watch.write_answers):
            failures.append(f"{self.name}: no RVALID or BVALID rise for the read or the commit")
            return None
        _, _, _, data, read_resp = env.reads[read]
        read_seen = (read_resp, watch.read_answers[read])
        commit_seen = (env.write_resps[write][1], watch.write_answers[write])
        env.log.info(f"{self.name}: read answered {read_seen[0]} with {data:#x} in cycle {read_seen[1]}"
                     f" (R + {read_seen[1] - self.read_cycle}), commit answered {commit_seen[0]} in cycle"
                     f" {commit_seen[1]} (A + {commit_seen[1] - self.commit_cycle})")
        if read_seen != self.read_answer:
            failures.append(f"{self.name}: read answered {read_seen[0]} in cycle {read_seen[1]}, expected"
                            f" {self.read_answer[0]} in cycle {self.read_answer[1]}")
        index = env_index(self.read_addr)
        want = 0 if self.read_answer[0] == rm.RESP_SLVERR else groups.samples.get(index)
        if read_seen[0] == self.read_answer[0] and want is not None and data != want:
            failures.append(f"{self.name}: read returned {data:#010x}, expected {want:#010x}")
        if commit_seen != self.commit_answer:
            failures.append(f"{self.name}: commit answered {commit_seen[0]} in cycle {commit_seen[1]}, expected"
                            f" {self.commit_answer[0]} in cycle {self.commit_answer[1]}")
        return env.reads[read] if read_resp == rm.RESP_SLVERR else None


async def read_back(env, groups, channel, group_list, failures):
    """Read whole groups while idle, when every read is placed, and compare them with the test's copy."""
    pairs = [(channel, 8 * g + k) for g in group_list for k in range(8)]
    answers = await read_many(env, [H.ETQ_ENV(channel, k) for channel, k in pairs])
    wrong = 0
    for (channel, k), (data, resp) in zip(pairs, answers):
        want = groups.samples[(channel, k)]
        if resp != rm.RESP_OKAY or data != want:
            wrong += 1
            failures.append(f"channel {channel} sample {k} read back {resp} {data:#010x}, expected OKAY {want:#010x}")
    env.log.info(f"read back {len(pairs)} samples of channel {channel} groups {group_list}, {wrong} wrong")


async def stop_and_idle(env):
    await write_many(env, [(H.ETQ_CTRL, H.ETQ_CTRL_STOP)])
    await env.cycles(rm.STOP_DRAIN + 8)


async def meeting_runs(env, rng, groups, holds, plans, read_addr, channel, offsets, failures):
    """One run of channel 0's starts per plan, with the plan's meetings during it and a read-back after."""
    meetings = []
    for plan in plans:
        writes, starts = meet_program(0, offsets)
        await write_many(env, writes + [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
        await env.until_word(MEET_FIRST + 4)
        hold_run(env, holds.setdefault(0, BankHold()), starts)
        for offset, group in plan:
            meeting = Meeting(read_addr, channel, group, smooth_envelope(rng, 8), offset)
            await meeting.run(env, groups, holds)
            meetings.append(meeting)

        # Keep every meeting well inside the starts, so that bank 0 stays held throughout
        last = env.timebase.word(env.cycle)
        env.log.info(f"meetings of this run done by word {last}, starts end at word {MEET_FIRST + MEET_WORDS}")
        if last + GROUP_READ_LEAD + 4 >= MEET_FIRST + MEET_WORDS:
            failures.append(f"meetings ran too close to the end of the starts, to word {last}")
        await stop_and_idle(env)
        await read_back(env, groups, channel, sorted({group for _, group in plan}), failures)
    return meetings


async def close_meetings(env, watch, groups, meetings, name, failures):
    """Check every answer's bounds and each meeting's answers, then give the model every access but the
    refused reads, and check the ports."""
    check_bounds(env, watch, failures)
    refused = [meeting.check(env, watch, groups, failures) for meeting in meetings]
    env.reads[:] = [r for r in env.reads if r not in refused]
    env.log.info(f"{name}: {len(meetings)} meetings checked, {len(failures)} failures before the model")
    for failure in failures:
        env.log.error(failure)
    prediction = await check_all(env, name)
    assert not failures, f"{name}: {len(failures)} failures"
    return prediction


def load_meeting_envelopes(rng, groups, channel_groups):
    """Envelope writes of whole groups 0 up, waveform 0 of channel 0 and 1, and waveform 1 of each channel
    over its groups."""
    writes = []
    for channel, count in channel_groups:
        samples = smooth_envelope(rng, 8 * count)
        groups.set(channel, 0, samples)
        writes += envelope_writes(channel, samples)
        writes.append((H.ETQ_WAVE(channel, 0), H.ETQ_WAVE_VALUE(0, MEET_LENGTH)))
        writes.append((H.ETQ_WAVE(channel, 1), H.ETQ_WAVE_VALUE(0, 8 * count)))
    return writes


class ReadAndCommitAcrossChannelsSequence(TopSequence):
    async def body(self):
        rng = rng_for(74)
        env = self.bench()
        await env.start()
        watch = ResponseWatch(env)
        groups = Groups()
        holds = {}
        failures = []
        # A negative offset puts the commit first
        plans = [[(0, 4), (1, 9), (2, 14)], [(10, 19), (-1, 24), (-3, 29)]]

        async def steps():
            await write_many(env, load_meeting_envelopes(rng, groups, [(0, MEET_LENGTH // 8), (1, MEET_GROUPS)]))
            meetings = await meeting_runs(env, rng, groups, holds, plans, H.ETQ_ENV(0, 3), 1, lambda k: 0,
                                          failures)

            # Play every group of channel 1, the rewritten ones among them
            await write_many(env, push_instr(H.ETQ_QUEUE_OF_DRIVE(1), rm.play(8 * MEET_FIRST, 1))
                             + [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(MEET_FIRST + MEET_GROUPS + 4)
            prediction = await close_meetings(env, watch, groups, meetings, "read_and_commit_across_channels",
                                              failures)
            env.log.info(f"across channels: {len(prediction.runs)} runs checked")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class read_and_commit_across_channels(TopTest):
    """A read of a bank that playback never leaves waits out its bound and is refused, while a
    commit to a channel that plays nothing, offered before, with or after it, is placed in its
    first cycle."""

    sequence = ReadAndCommitAcrossChannelsSequence


class ReadAndCommitOneChannelSequence(TopSequence):
    async def body(self):
        rng = rng_for(75)
        env = self.bench()
        await env.start()
        watch = ResponseWatch(env)
        groups = Groups()
        holds = {}
        failures = []
        # Bank 1 groups of channel 0, whose bank 1 is held every other cycle
        plans = [[(1, 9), (2, 11), (0, 13)], [(-1, 15), (10, 9), (3, 11)]]

        async def steps():
            await write_many(env, load_meeting_envelopes(rng, groups, [(0, 2 * MEET_LENGTH // 8)]))
            # Offsets 0 and 3 alternate, so every start on offset 0 also reads group 1
            meetings = await meeting_runs(env, rng, groups, holds, plans, H.ETQ_ENV(0, 3), 0,
                                          lambda k: 3 * (k % 2), failures)

            # Meet once more while idle, where both banks are free and the read goes first
            idle = [Meeting(H.ETQ_ENV(0, 5), 0, 2, smooth_envelope(rng, 8), 1),
                    Meeting(H.ETQ_ENV(0, 5), 0, 3, smooth_envelope(rng, 8), 1),
                    Meeting(H.ETQ_ENV(0, 5), 0, 4, smooth_envelope(rng, 8), 2)]
            for meeting in idle:
                await meeting.run(env, groups, holds)
            await read_back(env, groups, 0, [2, 3, 4], failures)

            # Play groups 0 to 15 of channel 0
            await write_many(env, push_instr(H.ETQ_QUEUE_OF_DRIVE(0), rm.play(8 * MEET_FIRST, 1))
                             + [(H.ETQ_CTRL, H.ETQ_CTRL_START)])
            await env.until_word(MEET_FIRST + 2 * MEET_LENGTH // 8 + 4)
            prediction = await close_meetings(env, watch, groups, meetings + idle, "read_and_commit_one_channel",
                                              failures)
            env.log.info(f"one channel: {len(prediction.runs)} runs checked")

        await env.run(steps(), max_cycles=20000)


@pyuvm.test()
class read_and_commit_one_channel(TopTest):
    """A read of a channel's bank 0, held by starts on every word, is refused while a commit to
    the channel's bank 1 is placed in the first cycle that bank 1 has free, and the read goes
    first where both can be placed in one cycle."""

    sequence = ReadAndCommitOneChannelSequence
