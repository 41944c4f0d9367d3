"""Register file: decodes the accepted AXI4-Lite writes into timelines."""

from dataclasses import dataclass

from . import regmap as rm
from .regmap import signed
from .timebase import Timebase


class ModelAmbiguity(Exception):
    """The specification leaves an outcome open that the model does not carry."""


# Bits that the read-write registers hold
DISC_FIELDS = {
    rm.DISC_SHIFT: 0x1F,
    rm.DISC_COEF_A: 0x3FFFF,
    rm.DISC_COEF_B: 0x3FFFF,
    rm.DISC_THR0_LO: 0xFFFFFFFF,
    rm.DISC_THR0_HI: 0xFFFF,
    rm.DISC_THR1_LO: 0xFFFFFFFF,
    rm.DISC_THR1_HI: 0xFFFF,
}
TBL_FIELDS = {
    rm.TBL_MASK: 0xFFFFFFFF,
    rm.TBL_VALUE: 0xFFFFFFFF,
    rm.TBL_ACT_ENABLE: 0xFFFF,
    rm.TBL_ACT_WAVE_LO: 0xFFFFFFFF,
    rm.TBL_ACT_WAVE_HI: 0xFFFFFFFF,
    rm.TBL_ENABLE: 0x1,
}
WAVE_FIELDS = 0x0FFF00FF


@dataclass(frozen=True)
class DiscSettings:
    shift: int = 0
    coef_a: int = 0
    coef_b: int = 0
    thr0: int = 0
    thr1: int = 0

    @classmethod
    def from_shadow(cls, regs):
        return cls(
            shift=regs[rm.DISC_SHIFT] & 0x1F,
            coef_a=signed(regs[rm.DISC_COEF_A], 18),
            coef_b=signed(regs[rm.DISC_COEF_B], 18),
            thr0=signed(regs[rm.DISC_THR0_LO] | ((regs[rm.DISC_THR0_HI] & 0xFFFF) << 32), 48),
            thr1=signed(regs[rm.DISC_THR1_LO] | ((regs[rm.DISC_THR1_HI] & 0xFFFF) << 32), 48),
        )


@dataclass(frozen=True)
class Entry:
    enable: int = 0
    mask: int = 0
    value: int = 0
    act_enable: int = 0
    act_wave: tuple = (0,) * rm.MAX_DRIVE

    @classmethod
    def from_shadow(cls, regs):
        waves = tuple(((regs[rm.TBL_ACT_WAVE_LO] if c < 8 else regs[rm.TBL_ACT_WAVE_HI])
                       >> (4 * (c % 8))) & 0xF for c in range(rm.MAX_DRIVE))
        return cls(
            enable=regs[rm.TBL_ENABLE] & 1,
            mask=regs[rm.TBL_MASK],
            value=regs[rm.TBL_VALUE],
            act_enable=regs[rm.TBL_ACT_ENABLE] & 0xFFFF,
            act_wave=waves,
        )


class Timeline:
    """Values of one setting by the cycle of the write that set them."""

    def __init__(self, initial):
        self.changes = [(-1 << 62, initial)]

    def set(self, cycle, value):
        self.changes.append((cycle, value))

    def at(self, cycle):
        value = self.changes[0][1]
        for when, new in self.changes:
            if when <= cycle:
                value = new
        return value

    def candidates(self, settled, unsettled):
        """Values seen by a use that sees writes up to `settled` for sure and
        may see writes up to `unsettled`."""
        values = [self.at(settled)]
        for when, new in self.changes:
            if settled < when <= unsettled and new not in values:
                values.append(new)
        return values


@dataclass
class Write:
    cycle: int
    addr: int
    data: int
    resp: int = rm.RESP_OKAY
    what: str = ""


class Registers:
    def __init__(self, build):
        self.build = build
        self.timebase = Timebase()
        self.writes = []
        self.queue_events = {q: [] for q in build.queues}
        self.push_staging = {q: [0] * 4 for q in build.queues}
        self.rw = {}
        self.disc_shadow = {t: {o: 0 for o in range(0, 0x1C, 4)} for t in range(build.n_tones)}
        self.disc_live = {t: Timeline(DiscSettings()) for t in range(build.n_tones)}
        self.tbl_shadow = {o: 0 for o in range(0, 0x18, 4)}
        self.table = [Timeline(Entry()) for _ in range(rm.TABLE_ENTRIES)]
        self.waves = {(d, w): Timeline((0, 1)) for d in range(build.n_drive) for w in range(rm.WAVES)}
        self.env_groups = {d: {} for d in range(build.n_drive)}
        self.env_staging = []
        self.error_clears = []
        self.count_clears = []
        self.irq_enable = Timeline(0)
        self.notes = []

    # Decode writes
    def write(self, cycle, addr, data):
        item = Write(cycle, addr, data & 0xFFFFFFFF)
        self.writes.append(item)
        item.what = self._decode(item)
        if item.what is None:
            item.resp = rm.RESP_SLVERR
            item.what = "unmapped"
        return item

    def _decode(self, item):
        build = self.build
        cycle, addr, data = item.cycle, item.addr, item.data
        if addr & 3:
            return None
        if addr < rm.REG_COUNT_BASE + 4 * rm.COUNTERS:
            return self._global(cycle, addr, data)
        if rm.REG_DISC_BASE <= addr < rm.REG_DISC_BASE + rm.DISC_STRIDE * rm.MAX_TONES:
            tone, offset = divmod(addr - rm.REG_DISC_BASE, rm.DISC_STRIDE)
            if tone >= build.n_tones:
                return None
            if offset == rm.DISC_COMMIT:
                self.disc_live[tone].set(cycle, DiscSettings.from_shadow(self.disc_shadow[tone]))
                return f"DISC_COMMIT[{tone}]"
            self.disc_shadow[tone][offset] = data
            self._keep(cycle, addr, data & DISC_FIELDS[offset])
            return f"DISC[{tone}]+{offset:#x}"
        if rm.REG_TBL_SHADOW <= addr <= rm.REG_TBL_COMMIT:
            offset = addr - rm.REG_TBL_SHADOW
            if addr == rm.REG_TBL_COMMIT:
                index = data & 0x3F
                self.table[index].set(cycle, Entry.from_shadow(self.tbl_shadow))
                return f"TBL_COMMIT[{index}]"
            self.tbl_shadow[offset] = data
            self._keep(cycle, addr, data & TBL_FIELDS[offset])
            return f"TBL+{offset:#x}"
        if rm.REG_TBL_LIVE <= addr < rm.REG_TBL_LIVE + rm.TBL_STRIDE * rm.TABLE_ENTRIES:
            return "read-only" if (addr - rm.REG_TBL_LIVE) % rm.TBL_STRIDE <= 0x14 else None
        if rm.REG_QUEUE_BASE <= addr < rm.REG_QUEUE_BASE + rm.QUEUE_STRIDE * 32:
            queue, offset = divmod(addr - rm.REG_QUEUE_BASE, rm.QUEUE_STRIDE)
            if queue not in self.queue_events or offset > rm.QUEUE_CLEAR:
                return None
            if offset <= rm.QUEUE_PUSH3:
                # The staging keeps its words after PUSH3, so a refused PUSH3 can be repeated alone
                staging = self.push_staging[queue]
                staging[offset // 4] = data
                if offset == rm.QUEUE_PUSH3:
                    instr = rm.Instruction.from_words(staging)
                    self.queue_events[queue].append(("push", cycle, instr, item))
                    return f"PUSH[{queue}] {instr.describe()}"
                return f"PUSH{offset // 4}[{queue}]"
            if offset == rm.QUEUE_CLEAR:
                if data & 1:
                    self.push_staging[queue] = [0] * 4
                    self.queue_events[queue].append(("clear", cycle, None, item))
                return f"CLEAR[{queue}]"
            return "read-only"
        if rm.REG_WAVE_BASE <= addr < rm.REG_WAVE_BASE + rm.WAVE_STRIDE * rm.MAX_DRIVE:
            channel, offset = divmod(addr - rm.REG_WAVE_BASE, rm.WAVE_STRIDE)
            if channel >= build.n_drive:
                return None
            self.waves[(channel, offset // 4)].set(cycle, (data & 0xFF, ((data >> 16) & 0xFFF) + 1))
            self._keep(cycle, addr, data & WAVE_FIELDS)
            return f"WAVE[{channel}][{offset // 4}]"
        if rm.REG_ENV_BASE <= addr < rm.REG_ENV_BASE + rm.ENV_STRIDE * rm.MAX_DRIVE:
            channel, offset = divmod(addr - rm.REG_ENV_BASE, rm.ENV_STRIDE)
            if channel >= build.n_drive:
                return None
            self._envelope(cycle, channel, offset // 4, data)
            return f"ENV[{channel}][{offset // 4}]"
        return None

    def _global(self, cycle, addr, data):
        if addr == rm.REG_CTRL:
            self.timebase.ctrl(cycle, data)
            if data & rm.CTRL_STOP:
                self._stop_flush(cycle)
            return "CTRL"
        if addr == rm.REG_ERROR:
            self.error_clears.append((cycle, data & 0x1FF))
            return "ERROR"
        if addr == rm.REG_IRQ_ENABLE:
            self.irq_enable.set(cycle, data & 0x1FF)
            self._keep(cycle, addr, data & 0x1FF)
            return "IRQ_ENABLE"
        if addr >= rm.REG_COUNT_BASE:
            self.count_clears.append((cycle, (addr - rm.REG_COUNT_BASE) // 4))
            return "COUNT"
        if addr in (rm.REG_ID, rm.REG_BUILD, rm.REG_STATUS, rm.REG_TIME_LO, rm.REG_TIME_HI):
            return "read-only"
        return None

    def _stop_flush(self, cycle):
        # A STOP that acts sets every push staging to zero
        run = self.timebase.run_at(cycle)
        if run is not None and run.stop_accept == cycle:
            for queue in self.push_staging:
                self.push_staging[queue] = [0] * 4

    def _keep(self, cycle, addr, value):
        self.rw.setdefault(addr, Timeline(0)).set(cycle, value)

    def _envelope(self, cycle, channel, index, data):
        group, position = divmod(index, 8)
        if self.env_staging and (self.env_staging[0][0] != channel
                                 or self.env_staging[0][1] != group
                                 or len(self.env_staging) != position):
            self.notes.append(f"cycle {cycle}: envelope write out of order, group staging restarts")
            self.env_staging = []
        if position == len(self.env_staging) and (position == 0 or self.env_staging):
            self.env_staging.append((channel, group, signed(data, 16), signed(data >> 16, 16)))
        if position == 7:
            if len(self.env_staging) == 8:
                samples = [(ei, eq) for _, _, ei, eq in self.env_staging]
            else:
                samples = None
            self.env_groups[channel].setdefault(group, []).append((cycle, samples))
            self.env_staging = []

    # Predict reads
    def fixed_read(self, addr):
        if addr == rm.REG_ID:
            return rm.BLOCK_ID
        if addr == rm.REG_BUILD:
            return self.build.build_word()
        return None

    def read_resp(self, addr):
        """Expected response of a read: OKAY or SLVERR."""
        build = self.build
        if addr & 3:
            return rm.RESP_SLVERR
        if addr < rm.REG_COUNT_BASE + 4 * rm.COUNTERS:
            return rm.RESP_OKAY
        if rm.REG_DISC_BASE <= addr < rm.REG_DISC_BASE + rm.DISC_STRIDE * rm.MAX_TONES:
            return rm.RESP_OKAY if (addr - rm.REG_DISC_BASE) // rm.DISC_STRIDE < build.n_tones else rm.RESP_SLVERR
        if rm.REG_TBL_SHADOW <= addr <= rm.REG_TBL_COMMIT:
            return rm.RESP_OKAY
        if rm.REG_TBL_LIVE <= addr < rm.REG_TBL_LIVE + rm.TBL_STRIDE * rm.TABLE_ENTRIES:
            return rm.RESP_OKAY if (addr - rm.REG_TBL_LIVE) % rm.TBL_STRIDE <= 0x14 else rm.RESP_SLVERR
        if rm.REG_QUEUE_BASE <= addr < rm.REG_QUEUE_BASE + rm.QUEUE_STRIDE * 32:
            queue, offset = divmod(addr - rm.REG_QUEUE_BASE, rm.QUEUE_STRIDE)
            return rm.RESP_OKAY if queue in self.queue_events and offset <= rm.QUEUE_CLEAR else rm.RESP_SLVERR
        if rm.REG_WAVE_BASE <= addr < rm.REG_WAVE_BASE + rm.WAVE_STRIDE * rm.MAX_DRIVE:
            return rm.RESP_OKAY if (addr - rm.REG_WAVE_BASE) // rm.WAVE_STRIDE < build.n_drive else rm.RESP_SLVERR
        if rm.REG_ENV_BASE <= addr < rm.REG_ENV_BASE + rm.ENV_STRIDE * rm.MAX_DRIVE:
            return rm.RESP_OKAY if (addr - rm.REG_ENV_BASE) // rm.ENV_STRIDE < build.n_drive else rm.RESP_SLVERR
        return rm.RESP_SLVERR
