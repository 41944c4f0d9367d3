"""Register-level programs for the block, as ordered AXI4-Lite writes."""

from . import regmap as rm


class Script:
    """Collects register writes. The testbench performs them over AXI4-Lite and
    records the cycle in which each was accepted, and model tests give them
    cycles of their own with `timed`."""

    def __init__(self, build):
        self.build = build
        self.ops = []

    def write(self, addr, data):
        self.ops.append(("write", addr, data & 0xFFFFFFFF))

    def wait(self, cycles):
        self.ops.append(("wait", cycles, 0))

    def push(self, queue, instr):
        for index, word in enumerate(instr.push_words()):
            self.write(rm.queue_addr(queue, 4 * index), word)

    def push_tone(self, tone, instr):
        self.push(tone, instr)

    def push_drive(self, channel, instr):
        self.push(rm.DRIVE_QUEUE_FIRST + channel, instr)

    def envelope(self, channel, samples, first=0):
        """Write (EI, EQ) pairs from sample `first` on, whole groups only."""
        if first % 8 or len(samples) % 8:
            raise ValueError("envelope writes cover whole groups of eight")
        for index, (ei, eq) in enumerate(samples):
            self.write(rm.env_addr(channel, first + index), rm.env_word(ei, eq))

    def waveform(self, channel, wave, start, length):
        self.write(rm.wave_addr(channel, wave), rm.wave_word(start, length))

    def discriminator(self, tone, shift=0, coef_a=0, coef_b=0, thr0=0, thr1=0):
        self.write(rm.disc_addr(tone, rm.DISC_SHIFT), shift)
        self.write(rm.disc_addr(tone, rm.DISC_COEF_A), coef_a & 0x3FFFF)
        self.write(rm.disc_addr(tone, rm.DISC_COEF_B), coef_b & 0x3FFFF)
        self.write(rm.disc_addr(tone, rm.DISC_THR0_LO), thr0 & 0xFFFFFFFF)
        self.write(rm.disc_addr(tone, rm.DISC_THR0_HI), (thr0 >> 32) & 0xFFFF)
        self.write(rm.disc_addr(tone, rm.DISC_THR1_LO), thr1 & 0xFFFFFFFF)
        self.write(rm.disc_addr(tone, rm.DISC_THR1_HI), (thr1 >> 32) & 0xFFFF)
        self.write(rm.disc_addr(tone, rm.DISC_COMMIT), 1)

    def entry(self, index, mask, value, actions=None, enable=1):
        """Table entry with `actions` mapping a drive channel to its waveform."""
        actions = actions or {}
        act_enable = 0
        low = high = 0
        for channel, wave in actions.items():
            act_enable |= 1 << channel
            if channel < 8:
                low |= (wave & 0xF) << (4 * channel)
            else:
                high |= (wave & 0xF) << (4 * (channel - 8))
        base = rm.REG_TBL_SHADOW
        self.write(base + rm.TBL_MASK, mask)
        self.write(base + rm.TBL_VALUE, value)
        self.write(base + rm.TBL_ACT_ENABLE, act_enable)
        self.write(base + rm.TBL_ACT_WAVE_LO, low)
        self.write(base + rm.TBL_ACT_WAVE_HI, high)
        self.write(base + rm.TBL_ENABLE, enable)
        self.write(rm.REG_TBL_COMMIT, index)

    def start(self):
        self.write(rm.REG_CTRL, rm.CTRL_START)

    def stop(self):
        self.write(rm.REG_CTRL, rm.CTRL_STOP)

    def timed(self, first=20, spacing=3):
        """(cycle, addr, data) writes, one every `spacing` cycles."""
        cycle = first
        writes = []
        for kind, a, b in self.ops:
            if kind == "wait":
                cycle += a
                continue
            writes.append((cycle, a, b))
            cycle += spacing
        return writes
