"""The decoder model as the predictor of the environment."""

from pyuvm import uvm_subscriber

from dec.tb.agents import SourceRecord
from dec_model import DecoderModel
from tb.axil import RegAccess

RESP_CODES = {"OKAY": 0, "EXOKAY": 1, "SLVERR": 2, "DECERR": 3}
# Order of the events of one cycle: records and reads happened before the write takes effect
EVENT_ORDER = {"record": 0, "read": 1, "write": 2, "response": 3}


def resp_code(resp):
    return RESP_CODES[resp] if isinstance(resp, str) else int(resp)


class ReadCheck:
    """A register read seen on the pins beside the model's answer at that cycle."""

    def __init__(self, cycle, addr, data, resp, expected, expected_resp):
        self.cycle = cycle
        self.addr = addr
        self.data = data
        self.resp = resp
        self.expected = expected
        self.expected_resp = expected_resp


class ModelPredictor(uvm_subscriber):
    """Feeds the model, in cycle order, every write accepted on the register port
    and every filled slot of every transfer taken from a source, answers every
    read and write response with the model's, and keeps the reads for the
    register scoreboard. Events of one cycle are held until a later cycle
    begins, so that every monitor of that cycle has published."""

    def build_phase(self):
        self.pending = []
        self.model = None
        self.errors = []
        self.reads = []
        self.writes = []
        self.expected_resps = []
        self.records_fed = 0
        self.record_cycles = []

    def new_model(self, build):
        self.model = DecoderModel(build)
        return self.model

    def write(self, item):
        if isinstance(item, SourceRecord):
            event = ("record", item.cycle, item)
        elif isinstance(item, RegAccess):
            event = (item.kind, item.cycle, item)
        else:
            raise TypeError(f"predictor cannot take {type(item).__name__}")
        self.flush(before=event[1])
        self.pending.append(event)

    def flush(self, before=None):
        """Hand the model every event of a cycle earlier than `before` (all with None)."""
        if not self.pending:
            return
        ready = [e for e in self.pending if before is None or e[1] < before]
        if not ready:
            return
        self.pending = [e for e in self.pending if not (before is None or e[1] < before)]
        ready.sort(key=lambda e: (e[1], EVENT_ORDER[e[0]]))
        for kind, cycle, item in ready:
            getattr(self, f"take_{kind}")(cycle, item)

    def take_record(self, cycle, item):
        self.model.record(cycle, item.source, item.slot, item.seq, item.state, bool(item.aborted))
        self.records_fed += 1

    def take_write(self, cycle, item):
        resp = resp_code(self.model.write(cycle, item.addr, item.data))
        self.writes.append((cycle, item.addr, item.data))
        self.expected_resps.append((cycle, item.addr, item.data, resp))

    def take_response(self, cycle, item):
        if not self.expected_resps:
            self.errors.append(f"cycle {cycle}: write response without a write")
            return
        write_cycle, addr, data, resp = self.expected_resps.pop(0)
        if item.resp != resp:
            self.errors.append(f"cycle {cycle}: write of {data:#x} to {addr:#07x} in cycle {write_cycle}"
                               f" answered {item.resp}, expected {resp}")

    def take_read(self, cycle, item):
        data, resp = self.model.read(cycle, item.addr)
        check = ReadCheck(cycle, item.addr, item.data, item.resp, data, resp_code(resp))
        self.reads.append(check)
        if check.resp != check.expected_resp:
            self.errors.append(f"cycle {cycle}: read of {item.addr:#07x} answered {check.resp},"
                               f" expected {check.expected_resp}")

    def reset(self, cycle):
        """A reset: hand over what came before it, drop the accesses it cut off."""
        self.flush()
        self.model.reset(cycle)
        self.expected_resps = []
