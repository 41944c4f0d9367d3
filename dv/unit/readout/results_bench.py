"""Result path stimulus and close bound."""

from readout_bench import DiscCfg, unpack_result

SAMPLES_PER_WORD = 8
BOXCAR_LATENCY = 8
RESULT_LATENCY = 13
TAG_MASK = (1 << 24) - 1
RESULT_W = 144
CFG_W = 137

# A COMMIT accepted in cycle c reaches the live set in cycle c + 1. A result of close word W
# must use the old set when W <= c - 32 and the new one when W >= c + 16, so it is judged by
# a set that was in force in one cycle from W - 15 to W + 32.
COMMIT_OLD = 32
COMMIT_NEW = 16
LIVE_DELAY = 1
SET_FIRST = LIVE_DELAY - COMMIT_NEW
SET_LAST = COMMIT_OLD

# Close bound of one tone: eight in a word, k + 9 in k consecutive words
BURST_EXCESS = 9
DRAIN = 80


def read_result(handle):
    """Fields of a valid etq_result_t output, None when not valid."""
    text = str(handle.value)
    if text[0] not in "01":
        raise ValueError(f"valid bit {text[0]}")
    if text[0] == "0":
        return None
    if any(bit not in "01" for bit in text):
        raise ValueError(f"valid result with unknown bits {text}")
    return unpack_result(int(text, 2))


def pack_close(word, offset, seq, flags, i_sum, q_sum):
    """Pack a valid etq_result_t as the boxcar gives it, state and leak zero."""
    truncated, aborted = flags
    return (
        (1 << 143)
        | ((word & TAG_MASK) << 119)
        | ((offset & 7) << 116)
        | ((seq & 0xFFFF) << 100)
        | (truncated << 99)
        | (aborted << 98)
        | ((i_sum & ((1 << 48) - 1)) << 48)
        | (q_sum & ((1 << 48) - 1))
    )


class CloseBound:
    """Close bound of one tone over words filled in ascending order.

    With S(x) the closes up to word x, the bound holds when S(b) - b never exceeds the
    smallest S(a) - a of an earlier word a by more than BURST_EXCESS.
    """

    def __init__(self):
        self.word = None
        self.here = 0
        self.through = 0
        self.lowest = 0

    def _move(self, word):
        if self.word is None:
            self.lowest = -(word - 1)
        elif word > self.word:
            self.lowest = min(self.lowest, self.through - (word - 1))
        else:
            assert word == self.word, f"word {word} filled after word {self.word}"
            return
        self.word = word
        self.here = 0

    def fits(self, word, extra):
        self._move(word)
        if self.here + extra > SAMPLES_PER_WORD:
            return False
        return (self.through + extra - word) - self.lowest <= BURST_EXCESS

    def add(self, word, count):
        assert self.fits(word, count), f"word {word} breaks the close bound"
        self.here += count
        self.through += count


class ResultsRun:
    """One run: closes per word and the set driven in each cycle."""

    def __init__(self, name, words, base):
        self.name = name
        self.words = words
        self.base = base
        self.closes = {}
        self.counts = {}
        self.bound = CloseBound()
        self.sets = {0: DiscCfg()}
        self.seq = 0

    def add_word(self, word, offsets, rng, flags=None):
        """Closes of one word at the given offsets, with random sums."""
        offsets = sorted(offsets)
        self.bound.add(word, len(offsets))
        self.counts[word] = self.counts.get(word, 0) + len(offsets)
        entries = []
        for offset in offsets:
            # Keep the sums where a 2^30 shift still leaves the projection in play
            scale = rng.choice((20, 30, 40, 46))
            i_sum = rng.randrange(-(1 << scale), 1 << scale)
            q_sum = rng.randrange(-(1 << scale), 1 << scale)
            entry_flags = flags(offset) if flags else (0, 0)
            entries.append((offset, self.seq & 0xFFFF, entry_flags, i_sum, q_sum))
            self.seq += 1
        self.closes.setdefault(word, []).extend(entries)
        self.closes[word].sort()

    def add_sums(self, word, sums):
        """Closes of one word with the given (offset, I, Q)."""
        sums = sorted(sums)
        self.bound.add(word, len(sums))
        self.counts[word] = self.counts.get(word, 0) + len(sums)
        for offset, i_sum, q_sum in sums:
            self.closes.setdefault(word, []).append((offset, self.seq & 0xFFFF, (0, 0), i_sum, q_sum))
            self.seq += 1
        self.closes[word].sort()

    def set_cfg(self, cycle, cfg):
        self.sets[cycle] = cfg

    def cfg_at(self, cycle):
        current = self.sets[0]
        for start in sorted(self.sets):
            if start <= cycle:
                current = self.sets[start]
        return current

    def allowed(self, word):
        cfgs = []
        for cycle in range(word + SET_FIRST, word + SET_LAST + 1):
            cfg = self.cfg_at(cycle)
            if cfg not in cfgs:
                cfgs.append(cfg)
        return cfgs

    def expected(self):
        """Every close in window order, the word's last one marked."""
        order = []
        for word in sorted(self.closes):
            entries = self.closes[word]
            for index, (offset, seq, flags, i_sum, q_sum) in enumerate(entries):
                order.append(
                    {
                        "word": word,
                        "offset": offset,
                        "seq": seq,
                        "truncated": flags[0],
                        "aborted": flags[1],
                        "i": i_sum,
                        "q": q_sum,
                        "last": index == len(entries) - 1,
                    }
                )
        return order
