"""Bindings of cocotbext-axi to the i_/o_ prefixed ports of the block."""

from cocotbext.axi import AxiLiteBus
from cocotbext.axi.axil_channels import AxiLiteReadBus, AxiLiteWriteBus


class PortBus:
    """Signal bundle for cocotbext-axi built from explicit handles, since the
    port names carry i_ and o_ prefixes that its name matching cannot follow."""

    _optional_signals = []

    def __init__(self, dut, name, **handles):
        self._entity = dut
        self._name = name
        self._signals = dict(handles)
        for attr, handle in handles.items():
            setattr(self, attr, handle)

    def drive(self, obj):
        for attr, handle in self._signals.items():
            if hasattr(obj, attr):
                handle.value = getattr(obj, attr)

    def sample(self, obj):
        for attr, handle in self._signals.items():
            if hasattr(obj, attr):
                setattr(obj, attr, handle.value)


def axil_bus(dut):
    """AXI4-Lite bus over the block's s_axil ports."""
    aw = PortBus(dut, "s_axil", awaddr=dut.i_s_axil_awaddr, awprot=dut.i_s_axil_awprot,
                 awvalid=dut.i_s_axil_awvalid, awready=dut.o_s_axil_awready)
    w = PortBus(dut, "s_axil", wdata=dut.i_s_axil_wdata, wstrb=dut.i_s_axil_wstrb,
                wvalid=dut.i_s_axil_wvalid, wready=dut.o_s_axil_wready)
    b = PortBus(dut, "s_axil", bresp=dut.o_s_axil_bresp, bvalid=dut.o_s_axil_bvalid,
                bready=dut.i_s_axil_bready)
    ar = PortBus(dut, "s_axil", araddr=dut.i_s_axil_araddr, arprot=dut.i_s_axil_arprot,
                 arvalid=dut.i_s_axil_arvalid, arready=dut.o_s_axil_arready)
    r = PortBus(dut, "s_axil", rdata=dut.o_s_axil_rdata, rresp=dut.o_s_axil_rresp,
                rvalid=dut.o_s_axil_rvalid, rready=dut.i_s_axil_rready)
    return AxiLiteBus(AxiLiteWriteBus(aw, w, b), AxiLiteReadBus(ar, r))
