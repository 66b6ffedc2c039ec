"""pxt_reset_sync: asynchronous assertion, release on the second edge."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer


@cocotb.test()
async def test_assert_async_release_sync(dut):
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    assert int(dut.rst_sync_n.value) == 0, "no clock yet: reset must hold"
    Clock(dut.clk, 3, unit="ns").start()
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    assert int(dut.rst_sync_n.value) == 0, "released after one edge"
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    assert int(dut.rst_sync_n.value) == 1, "not released after two edges"
    # Assertion between clock edges acts at once
    await FallingEdge(dut.clk)
    await Timer(500, unit="ps")
    dut.rst_n.value = 0
    await Timer(100, unit="ps")
    assert int(dut.rst_sync_n.value) == 0, "reset did not assert asynchronously"
    # Short pulse: the output stays low until two edges after release
    await Timer(200, unit="ps")
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    assert int(dut.rst_sync_n.value) == 0
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    assert int(dut.rst_sync_n.value) == 1
