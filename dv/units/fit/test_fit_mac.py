"""pxt_fit_mac against the multiply unit of the fitter chapter"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from fit_bench import PERIOD_NS, stimulus_seed

A_BITS = 40
B_BITS = 42
OUT_BITS = 56
FRACTION = 24

# Operation codes of pxt_fit_mac_op_e
MUL32, MUL40, SUB32, SUB40, RAW = range(5)

# Operands are driven a cycle before the issue, and the result of an issue at
# t is read at t + 2 with its operation and third operand
RESULT_DELAY = 3


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def expected(a, b, op, c):
    """The chapter's unit: a * b rounded half up to 24 fraction bits, then the operation."""
    product = (a * b + (1 << (FRACTION - 1))) >> FRACTION
    if op == MUL32:
        return saturate(product, 32)
    if op == MUL40:
        return saturate(product, 40)
    if op == SUB32:
        return saturate(c - saturate(product, 34), 32)
    if op == SUB40:
        return saturate(c - saturate(product, 42), 40)
    return product & ((1 << OUT_BITS) - 1)


def operand(rng, bits):
    """A signed operand: full range, a slice edge, or an extreme value."""
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    kind = rng.random()
    if kind < 0.6:
        return rng.randint(low, high)
    if kind < 0.8:
        edge = 1 << rng.choice([13, 14, 27, 28, bits - 2, bits - 1])
        return max(low, min(high, edge + rng.randint(-2, 1)))
    return rng.choice([low, high, 0, -1, 1])


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


async def run_stream(dut, seed, count, p_valid):
    """Issue count operand pairs with random gaps and compare every result."""
    rng = random.Random(seed)
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.a.value = 0
    dut.b.value = 0
    dut.op.value = RAW
    dut.c.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    issued = []
    checked = 0
    errors = []
    cycle = 0
    while checked < count:
        await FallingEdge(dut.clk)

        # Give the issue of RESULT_DELAY cycles ago its operation and c, then read it
        slot = cycle - RESULT_DELAY
        entry = issued[slot] if 0 <= slot < len(issued) else None
        op = rng.randrange(5)
        c = operand(rng, A_BITS)
        dut.op.value = op
        dut.c.value = c & ((1 << A_BITS) - 1)
        await Timer(1, unit="ns")
        if entry is not None:
            a, b = entry
            want = expected(a, b, op, c)
            got = int(dut.out.value)
            got = got if op == RAW else signed(got, OUT_BITS)
            if got != want and len(errors) < 10:
                errors.append(f"a {a}, b {b}, op {op}, c {c}: {got}, expected {want}")
            checked += 1

        # Drive the next pair, or a gap with other values on the operands
        valid = rng.random() < p_valid
        a = operand(rng, A_BITS)
        b = operand(rng, B_BITS)
        dut.in_valid.value = int(valid)
        dut.a.value = a & ((1 << A_BITS) - 1)
        dut.b.value = b & ((1 << B_BITS) - 1)
        issued.append((a, b) if valid else None)
        cycle += 1
    return checked, errors


@cocotb.test()
async def test_products(dut):
    """Full-range 40 x 42-bit products, every operation, issued back to back and with gaps."""
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    for p_valid, base in ((1.0, 8301), (0.6, 8302), (0.2, 8303)):
        checked, errors = await run_stream(dut, stimulus_seed(base), 3000, p_valid)
        dut._log.info("issue probability %.1f: %d results compared, %d wrong", p_valid, checked,
                      len(errors))
        assert not errors, "; ".join(errors)
