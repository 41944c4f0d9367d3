"""Output checks of the gate-level runs from an unknown start."""

from cocotb.triggers import FallingEdge, RisingEdge


def text_of(handle):
    return str(handle.value)


def known(handle):
    return handle.value.is_resolvable


def control_values(dut, control):
    return ", ".join(f"{name} {text_of(getattr(dut, name))}" for name in control)


class Cycles:
    """Numbers the rising edges and samples the outputs half a period after each.

    `control` names the outputs that must be known in every cycle, and `data`
    maps each data output to the valid under which it must be known, or to
    None where it must always be known."""

    def __init__(self, dut, control, data):
        self.dut = dut
        self.control = control
        self.data = data
        self.cycle = 0
        self.errors = []

    async def next(self):
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1
        await FallingEdge(self.dut.i_clk)

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle + 1}: {text}")
        self.dut._log.error(f"cycle {self.cycle + 1}: {text}")

    def check_known(self):
        """Every control output known, and every data output known where the
        specification asks for it."""
        dut = self.dut
        unknown = [name for name in self.control if not known(getattr(dut, name))]
        for name in unknown:
            self.fail(f"control output {name} is {text_of(getattr(dut, name))}")
        for name, valid in self.data.items():
            handle = getattr(dut, name)
            if known(handle):
                continue
            if valid is None or not known(getattr(dut, valid)) or int(getattr(dut, valid).value):
                self.fail(f"data output {name} has unknown bits: {text_of(handle)}")
        return not unknown

    def expect(self, name, value):
        handle = getattr(self.dut, name)
        if not known(handle) or int(handle.value) != value:
            self.fail(f"{name} is {text_of(handle)}, expected {value:#x}")

    async def watch(self, count, first_known):
        """Check the outputs of `count` more cycles against the block's idle
        values, and give the first cycle with every control output known."""
        for _ in range(count):
            await self.next()
            if self.check_known() and first_known is None:
                first_known = self.cycle + 1
            self.idle()
        return first_known

    def log_data_unknown(self):
        """Log how many bits of each data output are unknown."""
        for name, valid in self.data.items():
            bits = text_of(getattr(self.dut, name)).upper()
            unknown = bits.count("X") + bits.count("Z")
            where = f" under {valid} {text_of(getattr(self.dut, valid))}" if valid else ""
            self.dut._log.info(f"data output {name}: {unknown} of {len(bits)} bits unknown{where}")
