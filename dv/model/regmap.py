"""Etamine-QCS builds, register map and encodings."""

from dataclasses import dataclass

# Timing contract
SAMPLES_PER_WORD = 8
LEAD = 16
AHEAD = 8
CMD_LEAD = LEAD - 1
PENDING_LIMIT = AHEAD + 1
RATE_RESERVE = PENDING_LIMIT - 1
PUSH_TO_ISSUE = 4
HANDOFF = 20
FEEDBACK_LATENCY = 32
WAVE_READ_LEAD = 12
WAVE_WRITE_USED = WAVE_READ_LEAD + 1
DISC_COMMIT_SEEN = 16
DISC_COMMIT_UNSEEN = 32
TABLE_COMMIT_WORDS = 32
START_TO_PREROLL = 2
PREROLL = LEAD
START_TO_WORD0 = START_TO_PREROLL + PREROLL
STOP_TO_STOP_CYCLE = 2
IDLE_WORD = -PREROLL
STOP_DRAIN = 64
QUEUE_DEPTH = 256

# Sizes
MAX_TONES = 16
MAX_DRIVE = 16
DRIVE_QUEUE_FIRST = 16
TABLE_ENTRIES = 64
WAVES = 16
ENV_SAMPLES = 4096
SEQ_MOD = 1 << 16
STAGING_RECORDS = 16

# Opcodes
OP_PLAY = 0x01
OP_WINDOW = 0x02
OP_SET_FREQ = 0x03
OP_SET_PHASE = 0x04
OP_WAIT_BRANCH = 0x05
TONE_OPCODES = (OP_WINDOW, OP_SET_FREQ, OP_SET_PHASE)
DRIVE_OPCODES = (OP_PLAY, OP_SET_FREQ, OP_SET_PHASE, OP_WAIT_BRANCH)
OPCODE_NAMES = {
    OP_PLAY: "PLAY",
    OP_WINDOW: "WINDOW",
    OP_SET_FREQ: "SET_FREQ",
    OP_SET_PHASE: "SET_PHASE",
    OP_WAIT_BRANCH: "WAIT_BRANCH",
}

# Global registers
REG_ID = 0x00000
REG_BUILD = 0x00004
REG_CTRL = 0x00008
REG_STATUS = 0x0000C
REG_ERROR = 0x00010
REG_IRQ_ENABLE = 0x00014
REG_TIME_LO = 0x00018
REG_TIME_HI = 0x0001C
REG_COUNT_BASE = 0x00020
COUNTERS = 8
BLOCK_ID = 0x45545143
BLOCK_VERSION = 0x11
CTRL_START = 0x1
CTRL_STOP = 0x2
STATUS_RUNNING = 0x1
STATUS_STOPPING = 0x2
STATUS_START_HELD = 0x4

# Sticky error bits and their counters
ERR_LATE = 0
ERR_ILLEGAL = 1
ERR_QUEUE_FULL = 2
ERR_TIMEOUT = 3
ERR_OVERLAP = 4
ERR_COLLISION = 5
ERR_DROP = 6
ERR_ADC_GAP = 7
ERR_DAC_STALL = 8
ERR_NAMES = ["LATE", "ILLEGAL", "QUEUE_FULL", "TIMEOUT", "OVERLAP",
             "COLLISION", "DROP", "ADC_GAP", "DAC_STALL"]
COUNT_LATE = 0
COUNT_TIMEOUT = 1
COUNT_DROP = 2
COUNT_COLLISION = 3
COUNT_OVERLAP = 4
COUNT_ILLEGAL = 5
COUNT_ADC_GAP = 6
COUNT_DAC_STALL = 7
COUNT_NAMES = ["LATE", "TIMEOUT", "DROP", "COLLISION", "OVERLAP", "ILLEGAL",
               "ADC_GAP", "DAC_STALL"]
COUNT_OF_ERROR = {
    ERR_LATE: COUNT_LATE,
    ERR_ILLEGAL: COUNT_ILLEGAL,
    ERR_TIMEOUT: COUNT_TIMEOUT,
    ERR_OVERLAP: COUNT_OVERLAP,
    ERR_COLLISION: COUNT_COLLISION,
    ERR_DROP: COUNT_DROP,
    ERR_ADC_GAP: COUNT_ADC_GAP,
    ERR_DAC_STALL: COUNT_DAC_STALL,
}

# Discriminator settings
REG_DISC_BASE = 0x01000
DISC_STRIDE = 0x20
DISC_SHIFT = 0x00
DISC_COEF_A = 0x04
DISC_COEF_B = 0x08
DISC_THR0_LO = 0x0C
DISC_THR0_HI = 0x10
DISC_THR1_LO = 0x14
DISC_THR1_HI = 0x18
DISC_COMMIT = 0x1C

# Branch table
REG_TBL_SHADOW = 0x02000
TBL_MASK = 0x00
TBL_VALUE = 0x04
TBL_ACT_ENABLE = 0x08
TBL_ACT_WAVE_LO = 0x0C
TBL_ACT_WAVE_HI = 0x10
TBL_ENABLE = 0x14
REG_TBL_COMMIT = 0x02018
REG_TBL_LIVE = 0x02800
TBL_STRIDE = 0x20

# Queues
REG_QUEUE_BASE = 0x04000
QUEUE_STRIDE = 0x20
QUEUE_PUSH0 = 0x00
QUEUE_PUSH3 = 0x0C
QUEUE_LEVEL = 0x10
QUEUE_CLEAR = 0x14

# Waveform tables and envelopes
REG_WAVE_BASE = 0x06000
WAVE_STRIDE = 0x40
REG_ENV_BASE = 0x80000
ENV_STRIDE = 0x4000

RESP_OKAY = 0
RESP_SLVERR = 2


@dataclass(frozen=True)
class Build:
    name: str
    n_lines: int
    tones_per_line: int
    n_drive: int

    @property
    def n_tones(self):
        return self.n_lines * self.tones_per_line

    @property
    def tone_queues(self):
        return list(range(self.n_tones))

    @property
    def drive_queues(self):
        return [DRIVE_QUEUE_FIRST + d for d in range(self.n_drive)]

    @property
    def queues(self):
        return self.tone_queues + self.drive_queues

    def line_of(self, tone):
        return tone // self.tones_per_line

    def build_word(self):
        return (self.n_lines | (self.tones_per_line << 8) | (self.n_drive << 16)
                | (BLOCK_VERSION << 24))


LARGE = Build("large", 2, 8, 16)
SMALL = Build("small", 1, 4, 4)
BUILDS = {"large": LARGE, "small": SMALL}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass(frozen=True)
class Instruction:
    sample: int
    opcode: int
    arg: int = 0
    skip: int = 0
    tone_mask: int = 0

    @property
    def word(self):
        return self.sample >> 3

    @property
    def offset(self):
        return self.sample & 7

    def push_words(self):
        return [
            self.sample & 0xFFFFFFFF,
            (self.sample >> 32) & 0xFFFFFFFF,
            (self.opcode & 0xFF) | ((self.skip & 0xFF) << 8) | ((self.tone_mask & 0xFFFF) << 16),
            self.arg & 0xFFFFFFFF,
        ]

    @classmethod
    def from_words(cls, words):
        return cls(
            sample=words[0] | (words[1] << 32),
            opcode=words[2] & 0xFF,
            skip=(words[2] >> 8) & 0xFF,
            tone_mask=(words[2] >> 16) & 0xFFFF,
            arg=words[3],
        )

    def describe(self):
        name = OPCODE_NAMES.get(self.opcode, f"op{self.opcode:#04x}")
        return f"{name}@{self.sample}({self.word}.{self.offset}) arg={self.arg:#x}"


def play(sample, wave):
    return Instruction(sample, OP_PLAY, wave & 0xF)


def window(sample, length):
    return Instruction(sample, OP_WINDOW, (length - 1) & 0xFFFF)


def set_freq(sample, freq):
    return Instruction(sample, OP_SET_FREQ, freq & 0xFFFFFFFF)


def set_phase(sample, phase):
    return Instruction(sample, OP_SET_PHASE, phase & 0xFFFFFFFF)


def wait_branch(sample, tone_mask, first, last, timeout, skip=0):
    arg = (first & 0x3F) | ((last & 0x3F) << 8) | ((timeout & 0xFFFF) << 16)
    return Instruction(sample, OP_WAIT_BRANCH, arg, skip, tone_mask)


def freq_word(cycles_per_sample):
    """Frequency word for a frequency in cycles per sample (-0.5 to 0.5)."""
    return int(round(cycles_per_sample * (1 << 32))) & 0xFFFFFFFF


def queue_addr(queue, offset):
    return REG_QUEUE_BASE + QUEUE_STRIDE * queue + offset


def disc_addr(tone, offset):
    return REG_DISC_BASE + DISC_STRIDE * tone + offset


def wave_addr(channel, wave):
    return REG_WAVE_BASE + WAVE_STRIDE * channel + 4 * wave


def env_addr(channel, index):
    return REG_ENV_BASE + ENV_STRIDE * channel + 4 * index


def wave_word(start, length):
    return (start & 0xFF) | (((length - 1) & 0xFFF) << 16)


def env_word(ei, eq):
    return (ei & 0xFFFF) | ((eq & 0xFFFF) << 16)


@dataclass(frozen=True)
class Record:
    i: int
    q: int
    seq: int
    tone: int
    state: int
    leak: int
    truncated: int
    aborted: int
    reserved: int

    @classmethod
    def unpack(cls, value):
        return cls(
            i=signed(value, 48),
            q=signed(value >> 48, 48),
            seq=(value >> 96) & 0xFFFF,
            tone=(value >> 112) & 0xF,
            state=(value >> 116) & 1,
            leak=(value >> 117) & 1,
            truncated=(value >> 118) & 1,
            aborted=(value >> 119) & 1,
            reserved=(value >> 120) & 0xFF,
        )


def pack_word(samples):
    """Pack eight signed 16-bit samples into a 128-bit converter word."""
    value = 0
    for index, sample in enumerate(samples):
        value |= (int(sample) & 0xFFFF) << (16 * index)
    return value


def unpack_word(value):
    return [signed(value >> (16 * index), 16) for index in range(SAMPLES_PER_WORD)]
