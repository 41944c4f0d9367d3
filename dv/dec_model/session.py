"""Decoder block at transaction level."""

from collections import deque
from dataclasses import dataclass, field

from . import regmap as rm
from .engine import EngineModel
from .geometry import TYPES, Geometry, parity
from .records import CommitRecord, EndRecord

# Cycles from an accepted CTRL write to the first transfer it acts on
CTRL_TO_RECORDS = 1


@dataclass(frozen=True)
class DecBuild:
    d: int
    n_src: int
    n_slots: int


LARGE = DecBuild(7, 7, 16)
SMALL = DecBuild(3, 5, 4)


@dataclass
class SessionLog:
    number: int
    basis: int
    n_rounds: int
    start_cycle: int
    commits: list = field(default_factory=lambda: [[], []])
    flags: int = 0
    end: EndRecord = None
    end_cycle: int = None
    ended_by_reset: bool = False
    made: list = None
    overrun_before: bool = None


class _Rounds:
    """Round assembly, data buffer and timers of one running session."""

    def __init__(self, n_anc, n_data):
        self.r0 = 0
        self.rows = {}
        self.full_at = {}
        self.previous = [0] * n_anc
        self.timer = {}
        self.timer_top = -1
        self.last_fill = None
        self.last_complete = None
        self.data = [None] * n_data
        self.data_filled = set()
        self.data_timer = None
        self.data_complete_at = None
        self.final_pushed = False


class DecoderModel:
    def __init__(self, build, decode_cycles=None):
        self.build = build
        self.geom = Geometry(build.d)
        self.decode_cycles = decode_cycles
        self.n_anc = 2 * self.geom.n_stab
        self.engines = [EngineModel(self.geom, t, False) for t in TYPES]
        self.log = []
        self.reset(None)

    # Reset and registers

    def reset(self, cycle):
        if getattr(self, "session", None) is not None:
            self.session.ended_by_reset = True
        self.config = 0
        self.n_rounds = 0
        self.round_timeout = 0
        self.decode_limit = 0
        self.irq_enable = 0
        self.error_bits = 0
        self.counts = [0] * rm.COUNTERS
        self.map = [0] * self.geom.n_qubits
        self.session_number = 0
        self.rounds_done = 0
        self.frame = [0, 0]
        self.outcome_valid = 0
        self.outcome = 0
        self.session = None
        self.running = False
        self.rounds = None

    def _count(self, index, amount=1):
        self.counts[index] = min(rm.COUNT_MAX, self.counts[index] + amount)

    def _flag(self, flag):
        self.session.flags |= 1 << flag

    def _error(self, bit):
        self.error_bits |= 1 << bit

    def _event(self, counter, flag, error=None):
        self._count(counter)
        self._flag(flag)
        if error is not None:
            self._error(error)

    def write(self, cycle, addr, data):
        self._catch_up(cycle)
        data &= 0xFFFFFFFF
        if addr % 4 or not self._mapped(addr):
            return "SLVERR"
        idle_only = {
            rm.REG_CONFIG: ("config", rm.CONFIG_MASK),
            rm.REG_N_ROUNDS: ("n_rounds", rm.N_ROUNDS_MASK),
            rm.REG_ROUND_TIMEOUT: ("round_timeout", rm.ROUND_TIMEOUT_MASK),
            rm.REG_DECODE_LIMIT: ("decode_limit", rm.DECODE_LIMIT_MASK),
        }
        if addr in idle_only or addr >= rm.REG_MAP_BASE:
            if self.running:
                return "SLVERR"
            if addr >= rm.REG_MAP_BASE:
                self.map[(addr - rm.REG_MAP_BASE) // 4] = data & rm.MAP_MASK
            else:
                name, mask = idle_only[addr]
                setattr(self, name, data & mask)
        elif addr == rm.REG_CTRL:
            if data & rm.CTRL_STOP:
                if self.running:
                    self._end(cycle, rm.FLAG_STOPPED)
            elif data & rm.CTRL_START and not self.running:
                self._start(cycle)
        elif addr == rm.REG_ERROR:
            self.error_bits &= ~data
        elif addr == rm.REG_IRQ_ENABLE:
            self.irq_enable = data & rm.IRQ_ENABLE_MASK
        elif rm.REG_COUNT_BASE <= addr < rm.REG_COUNT_BASE + 4 * rm.COUNTERS:
            self.counts[(addr - rm.REG_COUNT_BASE) // 4] = 0
        return "OKAY"

    def _mapped(self, addr):
        if addr >= rm.REG_MAP_BASE:
            return (addr - rm.REG_MAP_BASE) // 4 < self.geom.n_qubits
        frames = {rm.frame_addr(t, w) for t in TYPES for w in range(rm.FRAME_WORDS)}
        return (addr <= rm.REG_SESSION or addr in frames
                or rm.REG_COUNT_BASE <= addr < rm.REG_COUNT_BASE + 4 * rm.COUNTERS)

    def read(self, cycle, addr):
        self._catch_up(cycle)
        if addr % 4 or not self._mapped(addr):
            return 0, "SLVERR"
        if addr >= rm.REG_MAP_BASE:
            return self.map[(addr - rm.REG_MAP_BASE) // 4], "OKAY"
        if rm.REG_COUNT_BASE <= addr < rm.REG_COUNT_BASE + 4 * rm.COUNTERS:
            return self.counts[(addr - rm.REG_COUNT_BASE) // 4], "OKAY"
        for t in TYPES:
            for word in range(rm.FRAME_WORDS):
                if addr == rm.frame_addr(t, word):
                    return self.frame[t] >> (32 * word) & 0xFFFFFFFF, "OKAY"
        values = {
            rm.REG_ID: rm.BLOCK_ID,
            rm.REG_BUILD: rm.build_word(self.build.d, self.build.n_src, self.build.n_slots),
            rm.REG_CTRL: 0,
            rm.REG_STATUS: self.status(),
            rm.REG_ERROR: self.error_bits,
            rm.REG_IRQ_ENABLE: self.irq_enable,
            rm.REG_CONFIG: self.config,
            rm.REG_N_ROUNDS: self.n_rounds,
            rm.REG_ROUND_TIMEOUT: self.round_timeout,
            rm.REG_DECODE_LIMIT: self.decode_limit,
            rm.REG_ROUNDS: self.rounds_done & rm.ROUND_MASK,
            rm.REG_SESSION: self.session_number,
        }
        return values[addr], "OKAY"

    def status(self):
        return (int(self.running) << rm.STATUS_RUNNING
                | self.outcome_valid << rm.STATUS_OUTCOME_VALID
                | self.outcome << rm.STATUS_OUTCOME)

    def irq(self):
        return int(bool(self.error_bits & self.irq_enable))

    def error(self):
        return self.error_bits

    def counters(self):
        return dict(zip(rm.COUNTER_NAMES, self.counts))

    def frames(self, t):
        return self.frame[t]

    # Sessions

    def _start(self, cycle):
        self.session_number = (self.session_number + 1) % rm.SESSION_MOD
        basis = self.config & 1
        self.session = SessionLog(self.session_number, basis, self.n_rounds, cycle)
        self.log.append(self.session)
        self.running = True
        self.rounds = _Rounds(self.n_anc, self.geom.n_data)
        self.rounds_done = 0
        self.frame = [0, 0]
        self.engines = [EngineModel(self.geom, t, t != basis) for t in TYPES]
        for engine in self.engines:
            engine.overrun_all = 1 <= self.decode_limit <= rm.MIN_DECODE_CYCLES
        self.fifo = [deque(), deque()]
        self.engine_free = [cycle, cycle]
        self.window_fill = [0, 0]

        # Qubits of each source and slot
        self.listeners = {}
        for index, entry in enumerate(self.map):
            source, slot = entry >> 20 & 0x7, entry >> 16 & 0xF
            if entry >> 31 and source < self.build.n_src and slot < self.build.n_slots:
                self.listeners.setdefault((source, slot), []).append(index)

    def _end(self, cycle, reason=None):
        session = self.session
        rounds = self.rounds
        if reason is not None:
            self._flag(reason)
            for engine in self.engines:
                engine.stop()
        basis = session.basis
        valid = int(reason is None)
        data_parity = frame_parity = 0
        if valid:
            data = sum(rounds.data[q] << q for q in range(self.geom.n_data))
            data_parity = parity(data & self.geom.logical_mask[basis])
            frame_parity = parity(self.frame[basis] & self.geom.logical_mask[basis])
        session.end = EndRecord(valid, data_parity ^ frame_parity, data_parity, frame_parity, basis,
                                self.rounds_done & rm.ROUND_MASK, session.flags, session.number)
        session.end_cycle = cycle
        session.made = [len(session.commits[t]) for t in TYPES]
        self._error(rm.ERR_END)
        self.outcome_valid = valid
        self.outcome = data_parity ^ frame_parity
        self.running = False

    def _finished(self):
        session = self.session
        rounds = self.rounds
        if session.n_rounds == 0 or rounds.r0 < session.n_rounds or not rounds.final_pushed:
            return False
        return all(engine.done or (t != session.basis and session.n_rounds == 1)
                   for t, engine in enumerate(self.engines))

    # Records in

    def record(self, cycle, source, slot, seq, state, aborted=False):
        self._catch_up(cycle - 1)
        session = self.session
        if not self.running or cycle < session.start_cycle + CTRL_TO_RECORDS:
            return
        for index in self.listeners.get((source, slot), ()):
            offset = (seq - self.map[index]) % rm.SEQ_MOD
            if index < self.geom.n_data:
                self._data_record(cycle, index, offset, state, aborted)
            else:
                self._ancilla_record(cycle, index - self.geom.n_data, offset, state, aborted)

    def _data_record(self, cycle, q, offset, state, aborted):
        rounds = self.rounds
        if self.session.n_rounds == 0 or offset != 0:
            return
        if q in rounds.data_filled:
            self._event(rm.COUNT_STALE, rm.FLAG_STALE, rm.ERR_STALE)
            return
        if rounds.data[q] is not None:
            self._event(rm.COUNT_DUPLICATE, rm.FLAG_DUPLICATE, rm.ERR_DUPLICATE)
            return
        if aborted:
            self._event(rm.COUNT_MISSING, rm.FLAG_MISSING)
        rounds.data[q] = 0 if aborted else state & 1
        if rounds.data_timer is None:
            rounds.data_timer = cycle
        if all(bit is not None for bit in rounds.data):
            rounds.data_complete_at = cycle

    def _ancilla_record(self, cycle, a, offset, state, aborted):
        rounds = self.rounds
        n_rounds = self.session.n_rounds
        delta = (offset - rounds.r0) % rm.SEQ_MOD
        if delta >= rm.SEQ_MOD // 2:
            delta -= rm.SEQ_MOD
        r = rounds.r0 + delta

        # Classify in the order of the rules
        if r < 0 or (n_rounds and r >= n_rounds):
            return
        if r < rounds.r0:
            self._event(rm.COUNT_STALE, rm.FLAG_STALE, rm.ERR_STALE)
            return
        if r > rounds.r0 + rm.ROUND_SLOTS - 1:
            self._event(rm.COUNT_EARLY, rm.FLAG_EARLY, rm.ERR_EARLY)
            return
        if self._row(r)[a] is not None:
            self._event(rm.COUNT_DUPLICATE, rm.FLAG_DUPLICATE, rm.ERR_DUPLICATE)
            return

        # Fill what was lost upstream, then place
        for earlier in range(rounds.r0, r):
            if self._row(earlier)[a] is None:
                self._fill(earlier, a)
        if aborted:
            self._fill(r, a)
        else:
            self._row(r)[a] = state & 1

        # Start the timers up to this round
        for later in range(max(rounds.r0, rounds.timer_top + 1), r + 1):
            rounds.timer[later] = cycle
        rounds.timer_top = max(rounds.timer_top, r)
        for later in range(rounds.r0, r + 1):
            if later not in rounds.full_at and None not in self._row(later):
                rounds.full_at[later] = cycle

    def _row(self, r):
        return self.rounds.rows.setdefault(r, [None] * self.n_anc)

    def _fill(self, r, a):
        rounds = self.rounds
        before = rounds.previous[a] if r == rounds.r0 else rounds.rows[r - 1][a]
        self._row(r)[a] = before
        self._event(rm.COUNT_MISSING, rm.FLAG_MISSING)

    # Timers and round completion

    def advance(self, cycle):
        self._catch_up(cycle)

    def _catch_up(self, limit):
        """Carry out every fill, completion and end due up to cycle limit."""
        while self.running and limit is not None:
            rounds = self.rounds
            n_rounds = self.session.n_rounds
            timeout = self.round_timeout
            events = []
            r0 = rounds.r0
            # Complete every full round in order, several in one cycle if a
            # record fills them together, so R0 moves past them all in the next cycle
            if r0 in rounds.full_at:
                after = rounds.last_complete if rounds.last_complete is not None else -1 << 62
                events.append((max(rounds.full_at[r0], after), 0))
            elif timeout and r0 in rounds.timer and not (n_rounds and r0 >= n_rounds):
                after = rounds.last_fill + 1 if rounds.last_fill is not None else -1 << 62
                events.append((max(rounds.timer[r0] + timeout, after), 1))
            if (timeout and rounds.data_timer is not None and rounds.data_complete_at is None
                    and n_rounds):
                events.append((rounds.data_timer + timeout, 2))
            if (n_rounds and not rounds.final_pushed and rounds.r0 >= n_rounds
                    and rounds.data_complete_at is not None):
                events.append((max(rounds.data_complete_at, rounds.last_complete), 3))
            if not events:
                return
            when, kind = min(events)
            if when > limit:
                return
            if kind == 0:
                self._complete(when)
            elif kind == 1:
                self._timeout_fill(when)
            elif kind == 2:
                self._data_timeout(when)
            else:
                self._final_row(when)
            if self.running and self._finished():
                self._end(when)

    def _timeout_fill(self, cycle):
        rounds = self.rounds
        r0 = rounds.r0
        for a in range(self.n_anc):
            if self._row(r0)[a] is None:
                self._fill(r0, a)
        self._flag(rm.FLAG_TIMEOUT)
        self._error(rm.ERR_TIMEOUT)
        rounds.last_fill = cycle
        rounds.full_at[r0] = cycle

    def _data_timeout(self, cycle):
        rounds = self.rounds
        for q, bit in enumerate(rounds.data):
            if bit is None:
                rounds.data[q] = 0
                rounds.data_filled.add(q)
                self._event(rm.COUNT_MISSING, rm.FLAG_MISSING)
        self._flag(rm.FLAG_TIMEOUT)
        self._error(rm.ERR_TIMEOUT)
        rounds.data_complete_at = cycle

    def _complete(self, cycle):
        rounds = self.rounds
        session = self.session
        r = rounds.r0
        bits = rounds.rows.pop(r)
        del rounds.full_at[r]
        stabs = self.geom.n_stab
        rows = []
        for t in TYPES:
            if t == session.basis or r >= 1:
                det = 0
                for k in range(stabs):
                    det |= (bits[t * stabs + k] ^ rounds.previous[t * stabs + k]) << k
                last = t != session.basis and session.n_rounds and r == session.n_rounds - 1
                rows.append((t, det, bool(last)))
        rounds.previous = bits
        rounds.r0 += 1
        rounds.last_complete = cycle
        self.rounds_done = rounds.r0
        if session.n_rounds and rounds.r0 == session.n_rounds and rounds.data_timer is None:
            rounds.data_timer = cycle
        self._push_rows(cycle, r, rows)

    def _final_row(self, cycle):
        rounds = self.rounds
        basis = self.session.basis
        data = sum(rounds.data[q] << q for q in range(self.geom.n_data))
        det = 0
        for k, support in enumerate(self.geom.support_mask[basis]):
            det |= (parity(data & support) ^ rounds.previous[basis * self.geom.n_stab + k]) << k
        rounds.final_pushed = True
        self._push_rows(cycle, self.session.n_rounds, [(basis, det, True)])

    # FIFOs and engines

    def _push_rows(self, cycle, round_number, rows):
        for t, _, _ in rows:
            if self._fifo_level(t, cycle) >= self.geom.window_rows:
                self._error(rm.ERR_BACKLOG)
                self._end(cycle, rm.FLAG_BACKLOG)
                return
        for t, det, last in rows:
            if self.decode_cycles is not None:
                self.fifo[t].append((cycle, last))
            for commit in self.engines[t].push_row(det, last, round_number):
                self._commit(t, commit)

    def _fifo_level(self, t, cycle):
        """Rows held in the FIFO of type t at cycle, with decodes of decode_cycles each.

        With decode_cycles None the engines keep up and the FIFOs never fill.
        """
        if self.decode_cycles is None:
            return 0
        fifo = self.fifo[t]
        while fifo:
            pushed, last = fifo[0]
            load = max(pushed + 1, self.engine_free[t])
            if load > cycle:
                break
            fifo.popleft()
            self.window_fill[t] += 1
            self.engine_free[t] = load + 1
            if self.window_fill[t] == self.geom.window_rows or last:
                self.engine_free[t] = load + 1 + self.decode_cycles
                self.window_fill[t] = 0 if last else self.window_fill[t] - self.geom.d
        return len(fifo)

    def _commit(self, t, commit):
        session = self.session
        self.frame[t] ^= commit.flips
        self._count(rm.COUNT_DECODES)
        if commit.overrun:
            if session.overrun_before is None:
                session.overrun_before = bool(self.error_bits >> rm.ERR_OVERRUN & 1)
            self._event(rm.COUNT_OVERRUN, rm.FLAG_OVERRUN, rm.ERR_OVERRUN)
        session.commits[t].append(CommitRecord(
            stab_type=t,
            overrun=int(commit.overrun),
            logical_flip=parity(commit.flips & self.geom.logical_mask[t]),
            last=int(commit.last),
            first_round=commit.rows[0] & rm.ROUND_MASK,
            last_round=commit.rows[-1] & rm.ROUND_MASK,
            session=session.number,
            flips=commit.flips,
        ))

    # Output side

    def dropped(self, cycle, count=1):
        """Records dropped at the output staging, as seen by the testbench."""
        self._catch_up(cycle)
        self._count(rm.COUNT_DROP, count)
        self._error(rm.ERR_DROP)
        if self.running:
            self._flag(rm.FLAG_DROP)

    # Expected output

    def sessions(self):
        return [log.number for log in self.log]

    def _log(self, session):
        for log in reversed(self.log):
            if log.number == session:
                return log
        raise KeyError(f"no session {session}")

    def commits(self, session, t):
        return list(self._log(session).commits[t])

    def end_record(self, session, n_commits_x=None, n_commits_z=None):
        """End record, or None before the end.

        With counts given, only those prefixes of the commit lists were made (a STOP or
        BACKLOG ended the session first), and the frames, counters and ERROR of the
        model follow them.
        """
        log = self._log(session)
        if log.end is None:
            return None
        made = [len(log.commits[t]) if n is None else n
                for t, n in zip(TYPES, (n_commits_x, n_commits_z))]
        if made != log.made:
            self._settle(log, made)
        flags = log.end.flags & ~(1 << rm.FLAG_OVERRUN)
        if any(c.overrun for t in TYPES for c in log.commits[t][:made[t]]):
            flags |= 1 << rm.FLAG_OVERRUN
        end = log.end
        return EndRecord(end.outcome_valid, end.outcome, end.data_parity, end.frame_parity,
                         end.basis, end.rounds, flags, end.session)

    def _settle(self, log, made):
        for t in TYPES:
            lists = log.commits[t]
            if not 0 <= made[t] <= len(lists):
                raise ValueError(f"{made[t]} commits of type {t}, model has {len(lists)}")
            low, high = sorted((made[t], log.made[t]))
            sign = 1 if made[t] > log.made[t] else -1
            changed = lists[low:high]
            self.counts[rm.COUNT_DECODES] = max(0, self.counts[rm.COUNT_DECODES]
                                                + sign * len(changed))
            overruns = sum(c.overrun for c in changed)
            self.counts[rm.COUNT_OVERRUN] = max(0, self.counts[rm.COUNT_OVERRUN]
                                                + sign * overruns)
            if log is self.log[-1]:
                self.frame[t] = 0
                for commit in lists[:made[t]]:
                    self.frame[t] ^= commit.flips

        # Take back the OVERRUN error that only unmade decodes raised
        if log.overrun_before is False and not any(
                c.overrun for t in TYPES for c in log.commits[t][:made[t]]):
            self.error_bits &= ~(1 << rm.ERR_OVERRUN)
        log.made = made
