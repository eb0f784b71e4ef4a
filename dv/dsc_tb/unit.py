"""Clock, reset and stimulus helpers shared by the unit benches."""

import numpy as np
from cocotb.triggers import FallingEdge

from dsc_tb.env import start_clock


def drive(dut, values):
    """Set each named input of `dut` to its value."""
    for name, value in values.items():
        getattr(dut, name).value = value


async def start_unit(dut, inputs, cycles):
    """Hold reset with `inputs` driven, start the clock and release reset after `cycles` falling edges."""
    dut.rst.value = 1
    drive(dut, inputs)
    start_clock(dut.clk)
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst.value = 0


async def hold_reset(dut, inputs, cycles, check=None):
    """Assert reset under traffic with `inputs` driven and release it after `cycles` falling edges.

    check() runs at every falling edge while reset is held.
    """
    dut.rst.value = 1
    drive(dut, inputs)
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        if check is not None:
            check()
    dut.rst.value = 0


def saturated_parts(matrix):
    """A 2x2 complex matrix as the eight 32-bit parts of a tone matrix word, row by row, saturated."""
    parts = []
    for value in np.asarray(matrix).reshape(4):
        parts += [int(np.clip(round(value.real), -(2**31), 2**31 - 1)), int(np.clip(round(value.imag), -(2**31), 2**31 - 1))]
    return parts
