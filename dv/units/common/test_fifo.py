"""pxt_fifo at the Width and Depth given by the test row (-G)."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from pxt_common_tb import seed_rng, start, stream_test


def params(dut):
    return int(dut.Width.value), int(dut.Depth.value)


@cocotb.test()
async def test_stream_random(dut):
    """Random valid and ready: every beat out once, in order, unchanged."""
    await start(dut)
    rng = seed_rng(dut)
    width, depth = params(dut)
    for p_in, p_out in ((0.5, 0.5), (0.9, 0.2), (0.2, 0.9), (1.0, 0.7), (0.7, 1.0)):
        await stream_test(dut, rng, 4 * depth + 50, p_in, p_out, width)


@cocotb.test()
async def test_full_throughput(dut):
    """Always valid, always ready: one beat a cycle after the latency."""
    await start(dut)
    rng = seed_rng(dut, 1)
    width, depth = params(dut)
    beats = 300
    cycles = await stream_test(dut, rng, beats, 1.0, 1.0, width)
    if depth >= 2:
        assert cycles <= beats + 2, f"{beats} beats took {cycles} cycles"


@cocotb.test()
async def test_stall_then_stream(dut):
    """Fill with the output stalled, then stream through a full FIFO:
    after the first beat, one beat a cycle also from the RAM."""
    await start(dut)
    rng = seed_rng(dut, 3)
    width, depth = params(dut)
    mask = (1 << width) - 1
    data = [rng.getrandbits(width) & mask for _ in range(depth)]
    await FallingEdge(dut.clk)
    for d in data:
        dut.in_valid.value = 1
        dut.in_data.value = d
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    dut.out_ready.value = 1
    got = []
    cycles = 0
    while len(got) < depth:
        await RisingEdge(dut.clk)
        if int(dut.out_valid.value):
            got.append(int(dut.out_data.value))
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles < 3 * depth + 10
    assert got == data
    assert cycles == depth, f"{depth} beats drained in {cycles} cycles"


@cocotb.test()
async def test_fill_and_drain(dut):
    """Fill to Depth: count, in_ready; a pop when full lets no push in."""
    await start(dut)
    rng = seed_rng(dut, 2)
    width, depth = params(dut)
    mask = (1 << width) - 1
    data = [rng.getrandbits(width) & mask for _ in range(depth + 1)]
    await FallingEdge(dut.clk)
    dut.out_ready.value = 0
    for n in range(depth):
        assert int(dut.count.value) == n
        assert int(dut.in_ready.value) == 1
        dut.in_valid.value = 1
        dut.in_data.value = data[n]
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
    dut.in_valid.value = 1
    dut.in_data.value = data[depth]
    await Timer(100, unit="ps")
    assert int(dut.count.value) == depth
    assert int(dut.in_ready.value) == 0, "in_ready high when full"
    # Pop and offer a push in the same cycle: the push must wait
    dut.out_ready.value = 1
    await Timer(100, unit="ps")
    assert int(dut.in_ready.value) == 0, "in_ready follows out_ready"
    await RisingEdge(dut.clk)
    got = [int(dut.out_data.value)]
    await FallingEdge(dut.clk)
    dut.out_ready.value = 0
    assert int(dut.count.value) == depth - 1
    assert int(dut.in_ready.value) == 1
    await RisingEdge(dut.clk)  # now the waiting beat enters
    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    assert int(dut.count.value) == depth
    dut.out_ready.value = 1
    while len(got) < depth + 1:
        await RisingEdge(dut.clk)
        if int(dut.out_valid.value):
            got.append(int(dut.out_data.value))
        await FallingEdge(dut.clk)
    assert got == data, "drain order or content wrong"
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.count.value) == 0
    assert int(dut.out_valid.value) == 0


@cocotb.test()
async def test_latency(dut):
    """A lone beat reaches the output of an empty FIFO after 1 cycle."""
    await start(dut)
    latency = 1
    await FallingEdge(dut.clk)
    dut.out_ready.value = 1
    dut.in_valid.value = 1
    dut.in_data.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    n = 0
    while not int(dut.out_valid.value):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        n += 1
        assert n < 10
    assert n + 1 == latency, f"latency {n + 1}, expected {latency}"
