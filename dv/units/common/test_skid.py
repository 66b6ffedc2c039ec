"""pxt_skid: order, content, full throughput, in_ready from a flop."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from pxt_common_tb import seed_rng, start, stream_test


@cocotb.test()
async def test_full_throughput(dut):
    """With both sides always ready, one beat a cycle flows."""
    await start(dut)
    rng = seed_rng(dut)
    width = len(dut.in_data)
    cycles = await stream_test(dut, rng, 200, 1.0, 1.0, width)
    # Latency one cycle plus a little start-up
    assert cycles <= 203, f"200 beats took {cycles} cycles"


@cocotb.test()
async def test_random_stalls(dut):
    """Random valid and ready: every beat out once, in order."""
    await start(dut)
    rng = seed_rng(dut, 1)
    width = len(dut.in_data)
    for p_in, p_out in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 0.5)):
        await stream_test(dut, rng, 300, p_in, p_out, width)


@cocotb.test()
async def test_ready_is_registered(dut):
    """in_ready does not follow out_ready within a cycle; two beats fit."""
    await start(dut)
    dut.out_ready.value = 0
    dut.in_valid.value = 1
    dut.in_data.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    second = 2 & ((1 << len(dut.in_data)) - 1)
    dut.in_data.value = second
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.in_ready.value) == 0, "two beats inside, in_ready must be low"
    assert int(dut.out_valid.value) == 1
    # Raising out_ready does not raise in_ready in the same cycle
    dut.in_valid.value = 0
    dut.out_ready.value = 1
    await cocotb.triggers.Timer(1, unit="ns")
    assert int(dut.in_ready.value) == 0, "in_ready changed combinationally"
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.in_ready.value) == 1
    assert int(dut.out_data.value) == second
