"""Decoder register map against the model."""

import cocotb
import pyuvm

from dec.tb.env import DecSequence, DecTest
from dec.tb.regs import STATUS_ACTIVE, name_of
from dec_model import regmap as rm
from dec.top.session_lib import seeded

ALL_ONES = 0xFFFFFFFF
RESP_SLVERR = 2
READ_ONLY = [rm.REG_ID, rm.REG_BUILD, rm.REG_STATUS, rm.REG_ROUNDS, rm.REG_SESSION]


def idle_only_registers(env):
    settings = [rm.REG_CONFIG, rm.REG_N_ROUNDS, rm.REG_ROUND_TIMEOUT, rm.REG_DECODE_LIMIT]
    return settings + [rm.map_addr(q) for q in range(env.geom.n_qubits)]


def walking(step, index, invert=False):
    value = 1 << ((step + index) % 32)
    return value ^ ALL_ONES if invert else value


class RegisterChecks:
    """Reads compared with the model's answer at their cycle, counted by kind."""

    def __init__(self, env):
        self.env = env
        self.reads = 0
        self.slverr = 0

    async def read(self, addrs, what, raw=False):
        """Read through the master, or on the pins one at a time, since the master
        would split an unaligned access into two."""
        env = self.env
        count = len(env.predictor.reads)
        if raw:
            for addr in addrs:
                await env.request("raw_read", addr)
        else:
            await env.read_many(addrs)
        await env.cycles(2)
        env.predictor.flush(before=env.cycle)
        reads = env.predictor.reads[count:]
        verdict = env.register_verdict
        if len(reads) != len(addrs):
            verdict.fail(f"{what}: {len(reads)} reads seen of {len(addrs)} made")
        for read in reads:
            if read.data != read.expected:
                verdict.fail(f"{what}: cycle {read.cycle}: {name_of(read.addr)} ({read.addr:#07x}) reads"
                             f" {read.data:#x}, expected {read.expected:#x}")
        self.reads += len(reads)
        self.slverr += sum(read.expected_resp == RESP_SLVERR for read in reads)
        return reads

    def expect_slverr(self, reads, what):
        """Test intent: the model answers every one of these reads with SLVERR."""
        answered = [read for read in reads if read.expected_resp != RESP_SLVERR]
        assert not answered, f"{what}: the model answers {name_of(answered[0].addr)} with OKAY"


class RegistersSequence(DecSequence):
    async def body(self):
        env = self.env
        rng = seeded(cocotb.RANDOM_SEED)
        await env.start()
        n_qubits = env.geom.n_qubits
        checks = RegisterChecks(env)
        writable = [rm.REG_IRQ_ENABLE] + idle_only_registers(env)

        async def steps():
            # Read the reset values
            reads = await checks.read([rm.REG_CTRL] + READ_ONLY + writable, "after reset")
            assert reads[0].expected == 0, "the model reads CTRL as nonzero"

            # Write every RW register with all ones, all zeros and walking ones and zeros
            patterns = [("all ones", lambda index: ALL_ONES), ("all zeros", lambda index: 0)]
            for step in range(32):
                patterns.append((f"walking one {step}", lambda index, s=step: walking(s, index)))
                patterns.append((f"walking zero {step}", lambda index, s=step: walking(s, index, True)))
            for name, pattern in patterns:
                await env.write_many([(addr, pattern(index)) for index, addr in enumerate(writable)])
                await checks.read(writable, name)
            env.log.info(f"registers: {len(patterns)} patterns on {len(writable)} RW registers")

            # Map entries at N_QUBITS and above are not there
            beyond = sorted({n_qubits, n_qubits + 1, n_qubits + 30, 127, 128, 255, 256, 1023})
            beyond = [rm.map_addr(q) for q in beyond] + [0xFFFFC]
            await env.write_many([(rm.map_addr(q), q * 0x01010101 & rm.MAP_MASK) for q in range(n_qubits)])
            await env.write_many([(addr, ALL_ONES) for addr in beyond])
            checks.expect_slverr(await checks.read(beyond, "map beyond N_QUBITS"), "map beyond N_QUBITS")
            await checks.read(writable, "after writes beyond the map")

            # Unaligned addresses answer SLVERR and change nothing
            unaligned = [addr + byte for addr in writable[:6] + [rm.map_addr(n_qubits - 1)] + READ_ONLY
                         for byte in (1, 2, 3)]
            for addr in unaligned:
                await env.raw_write(addr, int(rng.integers(0, 1 << 32)))
            checks.expect_slverr(await checks.read(unaligned, "unaligned", raw=True), "unaligned")
            await checks.read(writable, "after unaligned writes")

            # Writes to read-only registers are ignored
            await env.write_many([(addr, ALL_ONES) for addr in READ_ONLY])
            await checks.read([rm.REG_CTRL] + READ_ONLY, "after writes to read-only registers")

            # Start a session of N_ROUNDS = 0 that takes nothing
            await env.write_many([(rm.map_addr(q), 0) for q in range(n_qubits)]
                                 + [(rm.REG_CONFIG, 1), (rm.REG_N_ROUNDS, 0), (rm.REG_ROUND_TIMEOUT, 0),
                                    (rm.REG_DECODE_LIMIT, 0x1234)])
            _, number = await env.start_session()
            assert env.model.status() & STATUS_ACTIVE, "the model has no session after START"
            reads = await checks.read([rm.REG_CTRL, rm.REG_STATUS, rm.REG_SESSION], "in the session")

            # Idle-only writes in the session answer SLVERR and change nothing
            settings = idle_only_registers(env)
            before = await checks.read(settings, "settings in the session")
            for name, value in (("all ones", lambda index: ALL_ONES), ("walking one", lambda index: walking(0, index))):
                await env.write_many([(addr, value(index)) for index, addr in enumerate(settings)])
                reads = await checks.read(settings, f"{name} written in the session")
                changed = [read for read, old in zip(reads, before) if read.expected != old.expected]
                assert not changed, f"{name} in the session: the model took a write to {name_of(changed[0].addr)}"

            # IRQ_ENABLE and a second START are taken in the session
            await env.write_many([(rm.REG_IRQ_ENABLE, 0xA5), (rm.REG_CTRL, rm.CTRL_START)])
            reads = await checks.read([rm.REG_IRQ_ENABLE, rm.REG_CTRL, rm.REG_SESSION], "IRQ_ENABLE in the session")
            assert reads[0].expected == 0xA5 and reads[2].expected == number, "model: START or IRQ_ENABLE"

            # Stop, then the settings take writes again
            await env.stop_session()
            item = await env.wait_end(number)
            assert item is not None, "no end record after STOP"
            await env.cycles(8)
            await env.write_many([(addr, walking(5, index, True)) for index, addr in enumerate(settings)])
            reads = await checks.read([rm.REG_CTRL, rm.REG_STATUS] + settings, "after the session")
            assert not reads[1].expected & STATUS_ACTIVE, "the model is still in the session"
            env.log.info(f"registers: {checks.reads} reads compared with the model, {checks.slverr} of them"
                         f" SLVERR")
            await env.finish("registers")

        await env.run(steps(), max_cycles=400_000)


@pyuvm.test()
class registers(DecTest):
    """Every RW register with all ones, all zeros and walking patterns, map entries
    past the code, unaligned and read-only accesses, and idle-only writes in a
    session, all read back against the model."""

    sequence = RegistersSequence
