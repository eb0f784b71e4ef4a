import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

RESET_CYCLES = int(os.environ.get("DSC_RESET_CYCLES", "16"))
CHECK_CYCLES = int(os.environ.get("DSC_CHECK_CYCLES", "64"))
CONTROL_OUTPUTS = [name for name in os.environ["DSC_CONTROL_OUTPUTS"].split(",") if name]
QUIET_INPUTS = [name for name in os.environ["DSC_QUIET_INPUTS"].split(",") if name]
# inputs raised once the reset ends, such as a unit's tick, so that words move
HIGH_INPUTS = [name for name in os.environ.get("DSC_HIGH_INPUTS", "").split(",") if name]


@cocotb.test()
async def control_known_after_reset(dut):
    """From unknown state, every control output is 0 or 1 in each cycle after the reset is released."""
    assert CONTROL_OUTPUTS and QUIET_INPUTS, "no outputs to check or no inputs to drive"
    for name in QUIET_INPUTS:
        getattr(dut, name).value = 0
    dut.rst.value = 1
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())

    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    dut.rst.value = 0
    for name in HIGH_INPUTS:
        getattr(dut, name).value = 1

    unknown = {}
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        for name in CONTROL_OUTPUTS:
            value = getattr(dut, name).value
            if not value.is_resolvable:
                first, _, text = unknown.get(name, (cycle, cycle, str(value)))
                unknown[name] = (first, cycle, text)
    report = ", ".join(f"{name} = {text} in cycles {first} to {last}" for name, (first, last, text) in unknown.items())
    assert not unknown, f"unknown after reset: {report}"
    dut._log.info("%d control outputs known in each of %d cycles after a %d-cycle reset, %s raised",
                  len(CONTROL_OUTPUTS), CHECK_CYCLES, RESET_CYCLES, ", ".join(HIGH_INPUTS) or "no input")
