"""Top-level testbench environment for etq_top."""

import json
import logging
import warnings

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteMaster, AxiStreamSink

from axil_ports import PortBus, axil_bus
from model import regmap as rm
from model.block import BlockModel
from model.stimulus import AdcStimulus
from model.timebase import Timebase
from scoreboard import (BranchScoreboard, Checker, DacScoreboard, ResultScoreboard, check_counters, check_irq_trace,
                        check_read_responses, check_read_values, check_write_responses)

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext.axi")

CLOCK_NS = 2
RESET_CYCLES = 16
HANDSHAKE_LIMIT = 500


class WatchdogExpired(Exception):
    pass


class Epoch:
    """What the testbench saw between two resets, kept when a reset ends it."""

    def __init__(self, env, last_cycle):
        self.first_cycle = env.epoch_first
        self.last_cycle = last_cycle
        self.writes = env.writes
        self.write_resps = env.write_resps
        self.reads = env.reads
        self.dac_stall = env.dac_stall
        self.frames = []


def _drain(channel):
    """Take responses of accesses driven on the pins out of the master's queue."""
    while not channel.empty():
        channel.recv_nowait()


def _int(handle):
    value = handle.value
    try:
        return int(value)
    except ValueError:
        return None


class TopEnv:
    """Drives and watches every port of etq_top.

    Cycle k is the clock period that ends with rising edge k. Every monitor
    samples right after the edge, so it sees the values that the edge sampled.
    """

    def __init__(self, dut, build, adc=None, log=None):
        self.dut = dut
        self.build = build
        self.log = log or dut._log
        self.adc = adc or AdcStimulus(build.n_lines)
        self.cycle = 0
        self.reset_release = None
        self.reset_cycles = set()
        self.writes = []
        self.write_resps = []
        self.reads = []
        self.timebase = Timebase()
        self.dac = []
        self.irq = []
        self.res_ready_low = False
        self.protocol_errors = []
        self.edge_cycle = {}
        self._aw = []
        self._w = []
        self._ar = []
        self._held = None
        self.dac_ready = None
        self.dac_stall = {}
        self.adc_idle_valid = None
        self.transfers = []
        self.epochs = []
        self.epoch_first = None
        self._reference = None
        self.reset_start = None

        bus = axil_bus(dut)
        self.axil = AxiLiteMaster(bus, dut.i_clk, dut.i_rst_n, reset_active_level=False)
        stream = PortBus(dut, "res", tdata=dut.o_res_tdata, tkeep=dut.o_res_tkeep,
                         tvalid=dut.o_res_tvalid, tready=dut.i_res_tready)
        self.stream = AxiStreamSink(stream, dut.i_clk, dut.i_rst_n, reset_active_level=False)
        for name in ("cocotb.etq_top.s_axil", "cocotb.etq_top.res"):
            logging.getLogger(name).setLevel(logging.WARNING)

    # Bring the block out of reset
    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_adc_tdata.value = 0
        dut.i_adc_tvalid.value = (1 << self.build.n_lines) - 1
        dut.i_dac_tready.value = (1 << self.build.n_drive) - 1
        Clock(dut.i_clk, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(self._monitor())
        await ClockCycles(dut.i_clk, RESET_CYCLES)
        dut.i_rst_n.value = 1
        await ClockCycles(dut.i_clk, 3)
        self.log.info(f"reset released, first cycle sampling i_rst_n high is {self.reset_release}")

    async def reset(self, cycles=RESET_CYCLES, release=None):
        """Assert reset in mid-test for `cycles` edges and begin a new epoch.

        The epoch that ends is kept in `epochs` with the stream transfers taken
        before the reset. `release`, if given, is awaited in place of the
        ordinary release and must raise i_rst_n itself."""
        dut = self.dut
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 2)
        epoch = Epoch(self, self.reset_start)
        while not self.stream.empty():
            epoch.frames.append(self.stream.recv_nowait(compact=False))
        self.epochs.append(epoch)
        self.log.info(f"cycle {self.reset_start}: reset asserted, epoch of cycles {epoch.first_cycle} to"
                      f" {epoch.last_cycle} kept with {len(epoch.writes)} writes")
        self.epoch_first = self.reset_start + 1
        self.writes = []
        self.write_resps = []
        self.reads = []
        self.timebase = Timebase()
        self.dac_stall = {}
        self.res_ready_low = False
        self.transfers = []
        self._aw = []
        self._w = []
        self._ar = []
        await ClockCycles(dut.i_clk, max(cycles - 2, 0))
        if release is None:
            dut.i_rst_n.value = 1
            await ClockCycles(dut.i_clk, 3)
        else:
            await release()
        self.log.info(f"reset released, first cycle sampling i_rst_n high is {self.reset_release}")

    def check_from(self):
        """First cycle whose outputs follow the reset that began this epoch."""
        return self.reset_start + 1

    async def run(self, body, max_cycles):
        """Run a test body under a cycle watchdog."""
        task = cocotb.start_soon(body)
        expiry = ClockCycles(self.dut.i_clk, max_cycles)
        done = await First(task, expiry)
        if done is expiry:
            task.cancel()
            raise WatchdogExpired(f"cycle watchdog: test did not finish within {max_cycles} cycles")
        return task.result()

    # Watch the ports and drive the ADC
    async def _monitor(self):
        dut = self.dut
        n_lines = self.build.n_lines
        clock = dut.i_clk
        while True:
            await RisingEdge(clock)
            self.cycle += 1
            cycle = self.cycle
            self.edge_cycle[get_sim_time()] = cycle
            if self._reference is None:
                self._reference = (get_sim_time(unit="ps"), cycle)
            reset_n = _int(dut.i_rst_n)
            if reset_n == 0:
                if cycle - 1 not in self.reset_cycles:
                    self.reset_start = cycle
                    if self.epoch_first is None:
                        self.epoch_first = cycle + 1
                self.reset_cycles.add(cycle)
                self.reset_release = None
            elif reset_n == 1 and self.reset_release is None and self.reset_cycles:
                self.reset_release = cycle

            # Log register handshakes
            if _int(dut.i_s_axil_awvalid) == 1 and _int(dut.o_s_axil_awready) == 1:
                self._aw.append((cycle, _int(dut.i_s_axil_awaddr)))
            if _int(dut.i_s_axil_wvalid) == 1 and _int(dut.o_s_axil_wready) == 1:
                self._w.append((cycle, _int(dut.i_s_axil_wdata)))
            while self._aw and self._w:
                (aw_cycle, addr), (w_cycle, data) = self._aw.pop(0), self._w.pop(0)
                accepted = max(aw_cycle, w_cycle)
                self.writes.append((accepted, addr, data))
                if addr == rm.REG_CTRL:
                    self.timebase.ctrl(accepted, data)
                    self.log.info(f"cycle {accepted}: CTRL write {data:#x} accepted")
            if _int(dut.o_s_axil_bvalid) == 1 and _int(dut.i_s_axil_bready) == 1:
                self.write_resps.append((cycle, _int(dut.o_s_axil_bresp)))
            if _int(dut.i_s_axil_arvalid) == 1 and _int(dut.o_s_axil_arready) == 1:
                self._ar.append((cycle, _int(dut.i_s_axil_araddr)))
            if _int(dut.o_s_axil_rvalid) == 1 and _int(dut.i_s_axil_rready) == 1 and self._ar:
                ar_cycle, addr = self._ar.pop(0)
                self.reads.append((ar_cycle, cycle, addr, _int(dut.o_s_axil_rdata), _int(dut.o_s_axil_rresp)))

            # Capture converter and stream ports
            self.dac.append(_int(dut.o_dac_tdata))
            self.irq.append(_int(dut.o_irq))
            self._check_stream(cycle)
            self._check_ready_valid(cycle)

            # Drive the ADC word of the next cycle
            following = cycle + 1
            if self.timebase.run_at(following) is not None:
                word = self.timebase.word(following)
                value = 0
                valid = 0
                for line in range(n_lines):
                    value |= rm.pack_word(self.adc.port_word(line, word)) << (128 * line)
                    valid |= int(self.adc.word_valid(line, word)) << line
            else:
                value = 0
                valid = (1 << n_lines) - 1 if self.adc_idle_valid is None else self.adc_idle_valid(following)
            dut.i_adc_tdata.value = value
            dut.i_adc_tvalid.value = valid

            # Drive DAC tready of the next cycle
            if self.dac_ready is not None:
                ready = self.dac_ready(following)
                dut.i_dac_tready.value = ready
                for channel in range(self.build.n_drive):
                    if not ready >> channel & 1:
                        self.dac_stall.setdefault(channel, []).append(following)

    def _check_stream(self, cycle):
        dut = self.dut
        valid = _int(dut.o_res_tvalid)
        ready = _int(dut.i_res_tready)
        if ready == 0 and self.reset_release is not None and cycle > self.reset_release:
            self.res_ready_low = True
        # A transfer is held only out of reset, and reset may withdraw it
        if self.reset_release is None or cycle <= self.reset_release:
            self._held = None
            return
        if valid == 1 and ready == 1:
            keep = _int(dut.o_res_tkeep)
            self.transfers.append((cycle, None if keep is None else bin(keep).count("1") // 16))
        if self._held is not None:
            if valid != 1 or (_int(dut.o_res_tdata), _int(dut.o_res_tkeep)) != self._held:
                self.protocol_errors.append(f"cycle {cycle}: result transfer changed before it was accepted")
            self._held = None
        if valid == 1 and ready == 0:
            self._held = (_int(dut.o_res_tdata), _int(dut.o_res_tkeep))

    def _check_ready_valid(self, cycle):
        dut = self.dut
        # Outputs in cycle k follow the reset sampled by edge k-1
        if cycle - 1 in self.reset_cycles:
            for name in ("o_s_axil_awready", "o_s_axil_wready", "o_s_axil_bvalid", "o_s_axil_arready",
                         "o_s_axil_rvalid", "o_adc_tready", "o_dac_tvalid", "o_res_tvalid", "o_irq",
                         "o_dac_tdata"):
                if _int(getattr(dut, name)) != 0:
                    self.protocol_errors.append(f"cycle {cycle}: {name} is not low in reset")
        if self.reset_release is not None and cycle > self.reset_release:
            if _int(dut.o_adc_tready) != (1 << self.build.n_lines) - 1:
                self.protocol_errors.append(f"cycle {cycle}: o_adc_tready is not high out of reset")
            if _int(dut.o_dac_tvalid) != (1 << self.build.n_drive) - 1:
                self.protocol_errors.append(f"cycle {cycle}: o_dac_tvalid is not high out of reset")

    # Access registers
    async def perform(self, script):
        """Carry out a script's writes and waits in order."""
        for kind, a, b in script.ops:
            if kind == "wait":
                await ClockCycles(self.dut.i_clk, a)
            else:
                await self.write(a, b)
        script.ops = []

    async def write(self, addr, data):
        return await self.axil.write(addr, (data & 0xFFFFFFFF).to_bytes(4, "little"))

    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def raw_write(self, addr, data):
        """One write driven on the pins from the current cycle, AW and W together.
        For unaligned addresses and for writes that must land in a chosen cycle;
        call it right after a rising edge and only while the master is idle."""
        (accepted,) = await self.write_burst([(addr, data)])
        return accepted, self.write_resps[-1][1]

    async def raw_read(self, addr):
        """One read driven on the pins from the current cycle."""
        dut = self.dut
        dut.i_s_axil_araddr.value = addr
        dut.i_s_axil_arprot.value = 0
        dut.i_s_axil_arvalid.value = 1
        for _ in range(HANDSHAKE_LIMIT + 1):
            await RisingEdge(dut.i_clk)
            if _int(dut.o_s_axil_arready) == 1:
                dut.i_s_axil_arvalid.value = 0
                break
        else:
            raise RuntimeError(f"read {addr:#07x} not accepted within {HANDSHAKE_LIMIT} cycles")
        for _ in range(HANDSHAKE_LIMIT + 1):
            await RisingEdge(dut.i_clk)
            if _int(dut.o_s_axil_rvalid) == 1 and _int(dut.i_s_axil_rready) == 1:
                data, resp = _int(dut.o_s_axil_rdata), _int(dut.o_s_axil_rresp)
                break
        else:
            raise RuntimeError(f"read {addr:#07x} not answered within {HANDSHAKE_LIMIT} cycles")
        await RisingEdge(dut.i_clk)
        _drain(self.axil.read_if.r_channel)
        return data, resp

    def edge(self):
        """Number of the latest rising edge, from the simulation time. Right after
        an edge it is that edge's cycle, whether or not the monitor has run yet."""
        time, cycle = self._reference
        return cycle + round(get_sim_time(unit="ps") - time) // (CLOCK_NS * 1000)

    async def to_edge(self, cycle):
        """Wait for rising edge `cycle`, so that what is driven next lands in cycle + 1."""
        while self.edge() < cycle:
            await RisingEdge(self.dut.i_clk)
        if self.edge() != cycle:
            raise RuntimeError(f"edge {cycle} has passed, now at edge {self.edge()}")

    async def write_burst(self, writes):
        """Writes driven on the pins back to back, each offered in the cycle after the
        previous one is accepted. Returns the cycles of acceptance."""
        dut = self.dut
        accepted = []
        responses = len(self.write_resps)
        for addr, data in writes:
            dut.i_s_axil_awaddr.value = addr
            dut.i_s_axil_awprot.value = 0
            dut.i_s_axil_awvalid.value = 1
            dut.i_s_axil_wdata.value = data & 0xFFFFFFFF
            dut.i_s_axil_wstrb.value = 0xF
            dut.i_s_axil_wvalid.value = 1
            aw_done = w_done = False
            waited = 0
            while not (aw_done and w_done):
                await RisingEdge(dut.i_clk)
                # The master's B queue holds two responses, so take them as they come
                _drain(self.axil.write_if.b_channel)
                waited += 1
                if not aw_done and _int(dut.o_s_axil_awready) == 1:
                    aw_done = True
                    dut.i_s_axil_awvalid.value = 0
                if not w_done and _int(dut.o_s_axil_wready) == 1:
                    w_done = True
                    dut.i_s_axil_wvalid.value = 0
                if waited > HANDSHAKE_LIMIT:
                    raise RuntimeError(f"write {addr:#07x} not accepted within {HANDSHAKE_LIMIT} cycles")
            accepted.append(self.edge())
        waited = 0
        while len(self.write_resps) < responses + len(writes):
            await RisingEdge(dut.i_clk)
            _drain(self.axil.write_if.b_channel)
            waited += 1
            if waited > HANDSHAKE_LIMIT:
                raise RuntimeError(f"{responses + len(writes) - len(self.write_resps)} write responses missing"
                                   f" after {HANDSHAKE_LIMIT} cycles, bready {_int(dut.i_s_axil_bready)}")
        await RisingEdge(dut.i_clk)
        _drain(self.axil.write_if.b_channel)
        return accepted

    async def until_word(self, word):
        """Wait for the first cycle in which the timebase reads `word`."""
        while True:
            run = self.timebase.run_at(self.cycle + 1)
            if run is not None and self.cycle + 1 - run.w0 >= word:
                await RisingEdge(self.dut.i_clk)
                return
            await RisingEdge(self.dut.i_clk)

    async def cycles(self, count):
        await ClockCycles(self.dut.i_clk, count)

    # Collect received data
    def received_records(self):
        """Records taken from the stream, as (cycle, record) per tone in arrival order."""
        per_tone = {tone: [] for tone in range(self.build.n_tones)}
        while not self.stream.empty():
            frame = self.stream.recv_nowait(compact=False)
            cycle = self.edge_cycle.get(frame.sim_time_start)
            data = bytes(frame.tdata)
            keep = list(frame.tkeep)
            for tone in range(len(data) // 16):
                slot_keep = keep[16 * tone:16 * tone + 16]
                slot = int.from_bytes(data[16 * tone:16 * tone + 16], "little")
                if all(slot_keep):
                    if tone >= self.build.n_tones:
                        self.protocol_errors.append(f"cycle {cycle}: slot {tone} of an absent tone is filled")
                        continue
                    per_tone[tone].append((cycle, rm.Record.unpack(slot)))
                elif any(slot_keep):
                    self.protocol_errors.append(f"cycle {cycle}: slot {tone} has a partial tkeep")
                elif slot:
                    self.protocol_errors.append(f"cycle {cycle}: unfilled slot {tone} has nonzero tdata")
            if not any(keep):
                self.protocol_errors.append(f"cycle {cycle}: transfer with no filled slot")
        return per_tone

    def dac_word(self, cycle, channel):
        value = self.dac[cycle - 1]
        if value is None:
            return None
        return rm.unpack_word(value >> (128 * channel))

    def save(self, name):
        """Keep the model's inputs beside the results, to rerun the model offline."""
        with open(name, "w") as handle:
            json.dump({"build": self.build.name, "horizon": self.cycle, "writes": self.writes,
                       "res_stall": self.res_ready_low, "dac_stall": self.dac_stall,
                       "reads": self.reads, "irq": self.irq, "first_cycle": self.check_from()}, handle)

    def model(self):
        return BlockModel(self.build, self.writes, self.adc, self.cycle, dac_stall=self.dac_stall,
                          res_stall=self.res_ready_low)


async def verify(env, name, check_values=False):
    """Stop the run, let it drain, and check every port against the model.

    With `check_values`, the data of every register read and o_irq in every
    cycle are checked against the model too."""
    log = env.log
    await env.write(rm.REG_CTRL, rm.CTRL_STOP)
    await env.cycles(rm.STOP_DRAIN + 60)
    horizon = env.cycle
    env.save(f"{name}_writes.json")
    model = env.model()
    log.info(f"model: predicting {horizon} cycles from {len(env.writes)} writes")
    received = env.received_records()
    results = ResultScoreboard(log, env.build, model.readout(), received, stalled=env.res_ready_low)
    prediction = model.predict(results.observed)
    for note in prediction.notes:
        log.info(f"model: {note}")
    first = env.check_from()
    dac = DacScoreboard(log, prediction, env, first_cycle=first)
    branch = BranchScoreboard(log, prediction, dac)
    other = Checker(log, "ports")
    for error in env.protocol_errors:
        other.fail(error)
    check_write_responses(env, prediction, other)
    check_read_responses(env, prediction, other)
    must, may = prediction.irq
    if not must <= bool(env.irq[-1]) <= may:
        other.fail(f"o_irq is {env.irq[-1]} at the end, expected {int(must)}" + (" or 1" if may != must else ""))
    if not any(data for _, addr, data in env.writes if addr == rm.REG_IRQ_ENABLE):
        high = [cycle for cycle, value in enumerate(env.irq, 1) if value and cycle >= first]
        if high:
            other.fail(f"o_irq is high in cycle {high[0]} with every interrupt disabled")
    if check_values:
        check_read_values(env, prediction, other)
        check_irq_trace(env, prediction, other, first, horizon)
    await check_counters(env, prediction, other, drops=results.missing if env.res_ready_low else None)
    total = sum(len(v) for v in prediction.records.values())
    log.info(f"results: {results.matched} records matched of {total} windows,"
             f" worst integral error {results.worst:.4f} of the bound")
    delays = []
    for tone, expected in prediction.records.items():
        for record in expected:
            cycle = results.arrivals.get((record.run, tone, record.number))
            if cycle is not None:
                delays.append(cycle - prediction.runs[record.run].cycle_of_word(record.close_word))
    if delays:
        log.info(f"results: stream transfer {min(delays)} to {max(delays)} cycles after the close word")
    log.info(f"dac: {dac.compared} samples compared, {dac.played} inside pulses")
    log.info(f"branch: {branch.satisfied} arms satisfied, {branch.actions} actions seen")
    verdicts = [checker.summary() for checker in (results, dac, branch, other)]
    failures = sum(len(checker.failures) for checker in (results, dac, branch, other))
    assert all(verdicts), f"{failures} mismatches against the model"
    return prediction

