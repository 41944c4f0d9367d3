"""Sliding-window engine of one stabilizer type."""

from dataclasses import dataclass

from .window import decode_window


@dataclass(frozen=True)
class Commit:
    flips: int
    rows: tuple
    last: bool
    overrun: bool


class EngineModel:
    """Rows in, one commit per decode, with the toggles carried between windows."""

    def __init__(self, geom, t, time_boundary):
        self.geom = geom
        self.t = t
        self.time_boundary = bool(time_boundary)
        self.overrun_all = False
        self.session_start()

    def session_start(self):
        self.window = []
        self.rounds = []
        self.first = True
        self.done = False
        self.stopped = False
        self.pushed = 0
        self.commits = []

    def stop(self):
        self.stopped = True

    def push_row(self, defects, last, round_number=None):
        if self.done or self.stopped:
            return []
        self.window.append(defects)
        self.rounds.append(self.pushed if round_number is None else round_number)
        self.pushed += 1
        if len(self.window) < self.geom.window_rows and not last:
            return []
        return [self._decode(bool(last))]

    def _decode(self, last):
        count = len(self.window) if last else self.geom.d
        if self.overrun_all:
            flips, toggles = 0, 0
        else:
            result = decode_window(self.geom, self.t, self.window,
                                   self.time_boundary and self.first,
                                   self.time_boundary and last, count)
            flips, toggles = result.flips, result.toggles
        commit = Commit(flips, tuple(self.rounds[:count]), last, self.overrun_all)

        # Slide, carrying the toggles into the new row 0
        self.window = self.window[count:]
        self.rounds = self.rounds[count:]
        if self.window:
            self.window[0] ^= toggles
        self.first = False
        self.done = last
        self.commits.append(commit)
        return commit
