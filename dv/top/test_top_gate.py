"""Short end-to-end runs for the gate-level netlist"""

import cocotb
from cocotb.triggers import FallingEdge, Timer

from env.tb import CLOCK_NS, PxtTb, seed_from_env
from test_top_clean import run_chain

# Outputs that a bus partner acts on, and must be known from reset on
CONTROL_OUTPUTS = (
    "s_axis_pix_tready",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_wlast",
    "m_axi_bready",
    "m_axi_arvalid",
    "m_axi_rready",
    "pready",
    "pslverr",
    "m_axis_res_tvalid",
    "m_axis_res_tlast",
    "irq",
)
CHECK_CYCLES = 32


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def control_outputs_known_after_reset(dut):
    """Every control output is 0 or 1 on each of the first cycles after reset"""
    tb = PxtTb(dut, seed_from_env(1601))
    await tb.start()
    unknown = {}
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        for name in CONTROL_OUTPUTS:
            value = getattr(dut, name).value
            if not value.is_resolvable and name not in unknown:
                unknown[name] = (cycle, str(value))
    for name, (cycle, value) in unknown.items():
        dut._log.error("%s is %s on cycle %d after reset", name, value, cycle)
    dut._log.info("%d control outputs checked on %d cycles after reset", len(CONTROL_OUTPUTS), CHECK_CYCLES)
    assert not unknown, f"unknown after reset: {', '.join(sorted(unknown))}"
    await Timer(CLOCK_NS, unit="ns")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def linear_chain_64x16(dut):
    """Linear mode: 64x16 frames with 3 ions, records against the model"""
    await run_chain(dut, seed_from_env(1602), 64, 16, 3, 4)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def assignment_2d_64x16(dut):
    """2D mode: 64x16 frames with 3 ions, records against the model"""
    await run_chain(dut, seed_from_env(1603), 64, 16, 3, 4, mode=1)
