"""Shared helpers for the common-library cocotb tests."""

import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

CLK_NS = 3  # 333 MHz


async def start(dut, reset=True, zero=("in_valid", "in_data", "out_ready")):
    """Start the clock, drive the inputs named in zero to 0, and pulse rst_n
    low for a few cycles if the DUT has one."""
    for name in zero:
        if hasattr(dut, name):
            getattr(dut, name).value = 0
    Clock(dut.clk, CLK_NS, unit="ns").start()
    if reset and hasattr(dut, "rst_n"):
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 1)


def seed_rng(dut, salt=0):
    import cocotb

    seed = (cocotb.RANDOM_SEED + salt) & 0xFFFFFFFF
    dut._log.info("python random seed %d", seed)
    return random.Random(seed)


async def stream_test(dut, rng, beats, p_in, p_out, width, timeout_cycles=None):
    """Drive a ready/valid stream through a DUT with ports in_valid, in_ready,
    in_data, out_valid, out_ready, out_data, and check order and content.

    Inputs change on the falling edge; handshakes are sampled on the rising
    edge. The source obeys the AXI-Stream rule (valid holds until ready).
    Returns the number of cycles used."""
    mask = (1 << width) - 1
    sent = [rng.getrandbits(width) & mask for _ in range(beats)]
    got = []
    i = 0
    cycles = 0
    limit = timeout_cycles or (beats * 20 + 100)
    valid = False  # what the source drives (writes show only later)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    await FallingEdge(dut.clk)
    while len(got) < beats:
        # Drive for this cycle
        if not valid and i < beats and rng.random() < p_in:
            valid = True
            dut.in_valid.value = 1
            dut.in_data.value = sent[i]
        dut.out_ready.value = 1 if rng.random() < p_out else 0
        await RisingEdge(dut.clk)
        # Sample the handshakes at the edge
        in_fire = int(dut.in_valid.value) and int(dut.in_ready.value)
        out_fire = int(dut.out_valid.value) and int(dut.out_ready.value)
        out_data = int(dut.out_data.value) if out_fire else None
        await FallingEdge(dut.clk)
        if in_fire:
            i += 1
            valid = False
            dut.in_valid.value = 0
        if out_fire:
            got.append(out_data)
        cycles += 1
        assert cycles < limit, f"stream stuck: {len(got)} of {beats} beats out"
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    for n, (a, b) in enumerate(zip(sent, got)):
        assert a == b, f"beat {n}: got {b:#x}, sent {a:#x}"
    return cycles


async def settle(dut, n=2):
    await ClockCycles(dut.clk, n)
    await Timer(1, unit="ns")
