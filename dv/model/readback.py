"""Register read values predicted from the model."""

from dataclasses import dataclass, field

from . import regmap as rm
from .player import ENV_SETTLE

TIME_MASK = (1 << 64) - 1


@dataclass
class ReadExpectation:
    """Values that a read may return. `ranges` holds (low, high) pairs for
    counters and (must, may) bit pairs for ERROR; `values` is a set otherwise.
    None in `values` means the model does not predict the read."""

    addr: int
    resp: int
    name: str
    values: set = field(default_factory=set)
    ranges: list = field(default_factory=list)
    bits: list = field(default_factory=list)
    unknown: bool = False

    def accepts(self, value):
        if self.unknown:
            return True
        if value in self.values:
            return True
        if any(low <= value <= high for low, high in self.ranges):
            return True
        return any(value & must == must and not value & ~may for must, may in self.bits)

    def describe(self):
        if self.unknown:
            return "any value"
        parts = [f"{v:#x}" for v in sorted(self.values)[:6]]
        if len(self.values) > 6:
            parts.append(f"... ({len(self.values)} values)")
        parts += [f"{low}..{high}" for low, high in sorted(set(self.ranges))]
        parts += [f"bits {must:#05x} to {may:#05x}" for must, may in sorted(set(self.bits))]
        return " or ".join(parts)


def register_name(build, addr):
    """Name of a register as in the register tables."""
    if addr & 3:
        return f"unaligned {addr:#07x}"
    globals_ = {rm.REG_ID: "ID", rm.REG_BUILD: "BUILD", rm.REG_CTRL: "CTRL", rm.REG_STATUS: "STATUS",
                rm.REG_ERROR: "ERROR", rm.REG_IRQ_ENABLE: "IRQ_ENABLE", rm.REG_TIME_LO: "TIME_LO",
                rm.REG_TIME_HI: "TIME_HI"}
    if addr in globals_:
        return globals_[addr]
    if rm.REG_COUNT_BASE <= addr < rm.REG_COUNT_BASE + 4 * rm.COUNTERS:
        return f"COUNT[{(addr - rm.REG_COUNT_BASE) // 4}]"
    if rm.REG_DISC_BASE <= addr < rm.REG_DISC_BASE + rm.DISC_STRIDE * rm.MAX_TONES:
        tone, offset = divmod(addr - rm.REG_DISC_BASE, rm.DISC_STRIDE)
        names = ["SHIFT", "COEF_A", "COEF_B", "THR0_LO", "THR0_HI", "THR1_LO", "THR1_HI", "COMMIT"]
        return f"DISC[{tone}].{names[offset // 4]}"
    if rm.REG_TBL_SHADOW <= addr <= rm.REG_TBL_COMMIT:
        names = ["TBL_MASK", "TBL_VALUE", "TBL_ACT_ENABLE", "TBL_ACT_WAVE_LO", "TBL_ACT_WAVE_HI", "TBL_ENABLE",
                 "TBL_COMMIT"]
        return names[(addr - rm.REG_TBL_SHADOW) // 4]
    if rm.REG_TBL_LIVE <= addr < rm.REG_TBL_LIVE + rm.TBL_STRIDE * rm.TABLE_ENTRIES:
        entry, offset = divmod(addr - rm.REG_TBL_LIVE, rm.TBL_STRIDE)
        return f"entry[{entry}]+{offset:#04x}"
    if rm.REG_QUEUE_BASE <= addr < rm.REG_QUEUE_BASE + rm.QUEUE_STRIDE * 32:
        queue, offset = divmod(addr - rm.REG_QUEUE_BASE, rm.QUEUE_STRIDE)
        names = ["PUSH0", "PUSH1", "PUSH2", "PUSH3", "LEVEL", "CLEAR", "+0x18", "+0x1c"]
        return f"QUEUE[{queue}].{names[offset // 4]}"
    if rm.REG_WAVE_BASE <= addr < rm.REG_WAVE_BASE + rm.WAVE_STRIDE * rm.MAX_DRIVE:
        channel, offset = divmod(addr - rm.REG_WAVE_BASE, rm.WAVE_STRIDE)
        return f"WAVE[{channel}][{offset // 4}]"
    if rm.REG_ENV_BASE <= addr < rm.REG_ENV_BASE + rm.ENV_STRIDE * rm.MAX_DRIVE:
        channel, offset = divmod(addr - rm.REG_ENV_BASE, rm.ENV_STRIDE)
        return f"ENV[{channel}][{offset // 4}]"
    return f"{addr:#07x}"


class ReadModel:
    """Predicts the data of register reads from a model prediction.

    A read whose AR handshake is in cycle `first` and whose R handshake is in
    cycle `last` may return the register as held in any cycle from `first` to
    `last`. A register holds a write accepted in cycle A from cycle A + 1 on.
    """

    def __init__(self, prediction):
        self.prediction = prediction
        self.build = prediction.build
        self.regs = prediction.regs
        self.timebase = prediction.regs.timebase
        # High words that the last TIME_LO read may have captured, zero from reset
        self.captured = {0}

    def expect(self, addr, first, last):
        """Expected data of one read. Call it for the reads in the order of their
        responses, because TIME_HI returns what the last TIME_LO read captured."""
        regs = self.regs
        resp = regs.read_resp(addr)
        item = ReadExpectation(addr, resp, register_name(self.build, addr))
        if resp != rm.RESP_OKAY:
            item.values = {0}
            return item
        if addr == rm.REG_TIME_LO:
            self.captured = set()
        for cycle in range(first, last + 1):
            self._at(item, addr, cycle)
        return item

    def _rw(self, addr, cycle):
        timeline = self.regs.rw.get(addr)
        return 0 if timeline is None else timeline.at(cycle - 1)

    def _at(self, item, addr, cycle):
        regs = self.regs
        prediction = self.prediction
        fixed = regs.fixed_read(addr)
        if fixed is not None:
            item.values.add(fixed)
        elif addr == rm.REG_CTRL:
            item.values.add(0)
        elif addr == rm.REG_STATUS:
            item.values.add(self.timebase.status(cycle))
        elif addr == rm.REG_ERROR:
            item.bits.append(prediction.error_range(cycle))
        elif addr == rm.REG_IRQ_ENABLE:
            item.values.add(self._rw(addr, cycle))
        elif addr == rm.REG_TIME_LO:
            self._time(item, cycle)
        elif addr == rm.REG_TIME_HI:
            if self.captured is None:
                item.unknown = True
            else:
                item.values |= self.captured
        elif rm.REG_COUNT_BASE <= addr < rm.REG_COUNT_BASE + 4 * rm.COUNTERS:
            item.ranges.append(prediction.counter_range((addr - rm.REG_COUNT_BASE) // 4, cycle))
        elif rm.REG_DISC_BASE <= addr < rm.REG_DISC_BASE + rm.DISC_STRIDE * rm.MAX_TONES:
            offset = (addr - rm.REG_DISC_BASE) % rm.DISC_STRIDE
            item.values.add(0 if offset == rm.DISC_COMMIT else self._rw(addr, cycle))
        elif rm.REG_TBL_SHADOW <= addr <= rm.REG_TBL_COMMIT:
            item.values.add(0 if addr == rm.REG_TBL_COMMIT else self._rw(addr, cycle))
        elif rm.REG_TBL_LIVE <= addr < rm.REG_TBL_LIVE + rm.TBL_STRIDE * rm.TABLE_ENTRIES:
            index, offset = divmod(addr - rm.REG_TBL_LIVE, rm.TBL_STRIDE)
            item.values.add(entry_field(regs.table[index].at(cycle - 1), offset))
        elif rm.REG_QUEUE_BASE <= addr < rm.REG_QUEUE_BASE + rm.QUEUE_STRIDE * 32:
            queue, offset = divmod(addr - rm.REG_QUEUE_BASE, rm.QUEUE_STRIDE)
            if offset == rm.QUEUE_LEVEL:
                item.values.add(prediction.queues[queue].level(cycle))
            else:
                item.values.add(0)
        elif rm.REG_WAVE_BASE <= addr < rm.REG_WAVE_BASE + rm.WAVE_STRIDE * rm.MAX_DRIVE:
            item.values.add(self._rw(addr, cycle))
        elif rm.REG_ENV_BASE <= addr < rm.REG_ENV_BASE + rm.ENV_STRIDE * rm.MAX_DRIVE:
            self._envelope(item, addr, cycle)
        else:
            item.unknown = True

    def _time(self, item, cycle):
        run = self.timebase.run_at(cycle)
        if run is None:
            count = 0
        elif run.running(cycle):
            # The pre-roll reads 8W modulo 2^64 with W from -16 to -1
            count = (8 * (cycle - run.w0)) & TIME_MASK
        else:
            # The specification gives W only while running and while idle
            item.unknown = True
            self.captured = None
            return
        item.values.add(count & 0xFFFFFFFF)
        if self.captured is not None:
            self.captured.add(count >> 32)

    def _envelope(self, item, addr, cycle):
        channel, offset = divmod(addr - rm.REG_ENV_BASE, rm.ENV_STRIDE)
        index = offset // 4
        group, position = divmod(index, 8)
        history = self.regs.env_groups[channel].get(group, [])
        settled = [data for when, data in history if when <= cycle - ENV_SETTLE]
        unsettled = [data for when, data in history if cycle - ENV_SETTLE < when < cycle]
        options = ([settled[-1]] if settled else [None]) + unsettled
        for data in options:
            if data is None:
                # RAM contents that were never written are not trusted
                item.unknown = True
            else:
                ei, eq = data[position]
                item.values.add(rm.env_word(ei, eq))


def entry_field(entry, offset):
    """A live table entry's field at its shadow offset."""
    if offset == rm.TBL_MASK:
        return entry.mask & 0xFFFFFFFF
    if offset == rm.TBL_VALUE:
        return entry.value & 0xFFFFFFFF
    if offset == rm.TBL_ACT_ENABLE:
        return entry.act_enable & 0xFFFF
    if offset in (rm.TBL_ACT_WAVE_LO, rm.TBL_ACT_WAVE_HI):
        first = 0 if offset == rm.TBL_ACT_WAVE_LO else 8
        return sum((entry.act_wave[first + k] & 0xF) << (4 * k) for k in range(8))
    if offset == rm.TBL_ENABLE:
        return entry.enable & 1
    raise ValueError(f"no entry field at offset {offset:#x}")
