"""pxt_assign: the dynamic program against a reference recurrence and a brute-force search."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from assign_model import FORBIDDEN, brute_force, dp_reference, matching_cost

MAX_IONS = 64
COST_W = 16


def pack_job(sites, ions, skip_site, skip_ion, linear=1):
    return (linear << 46) | (sites << 39) | (ions << 32) | (skip_site << 16) | skip_ion


def pack_row(site, row):
    value = site << (MAX_IONS * COST_W)
    for j, c in enumerate(row):
        value |= int(c) << (COST_W * j)
    return value


def unpack_match(value):
    return {
        "site": (value >> 8) & 0x3F,
        "matched": (value >> 7) & 1,
        "ion": (value >> 1) & 0x3F,
        "last": value & 1,
    }


async def reset(dut):
    dut.track_assign_job_valid.value = 0
    dut.track_assign_job.value = 0
    dut.track_assign_cost_valid.value = 0
    dut.track_assign_cost.value = 0
    dut.assign_track_match_ready.value = 0
    Clock(dut.clk, 3, unit="ns").start()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)


async def run_job(dut, rng, cost, sites, ions, skip_site, skip_ion, p_valid=1.0, p_ready=1.0):
    """Send one job and its rows, collect the match beats.

    Inputs change on the falling edge and handshakes are sampled on the
    rising edge. Returns the beats and the cycles from the last cost row
    taken (or the job, with no sites) to the last beat taken."""
    rows = []
    for i in range(sites):
        row = [FORBIDDEN] * MAX_IONS
        row[:ions] = cost[i]
        rows.append(pack_row(i, row))
    dut.track_assign_job.value = pack_job(sites, ions, skip_site, skip_ion)
    dut.track_assign_job_valid.value = 1
    job_taken = False
    row_idx = 0
    row_offered = False
    beats = []
    cycle = 0
    ref_cycle = None
    end_cycle = None
    while True:
        if job_taken and not row_offered and row_idx < sites and rng.random() < p_valid:
            dut.track_assign_cost.value = rows[row_idx]
            dut.track_assign_cost_valid.value = 1
            row_offered = True
        dut.assign_track_match_ready.value = 1 if rng.random() < p_ready else 0
        await RisingEdge(dut.clk)
        cycle += 1
        job_fire = int(dut.track_assign_job_valid.value) and int(dut.track_assign_job_ready.value)
        cost_fire = int(dut.track_assign_cost_valid.value) and int(
            dut.track_assign_cost_ready.value
        )
        match_fire = int(dut.assign_track_match_valid.value) and int(
            dut.assign_track_match_ready.value
        )
        beat = unpack_match(int(dut.assign_track_match.value)) if match_fire else None
        await FallingEdge(dut.clk)
        if job_fire:
            job_taken = True
            dut.track_assign_job_valid.value = 0
            if sites == 0:
                ref_cycle = cycle
        if cost_fire:
            row_idx += 1
            row_offered = False
            dut.track_assign_cost_valid.value = 0
            if row_idx == sites:
                ref_cycle = cycle
        if beat is not None:
            beats.append(beat)
            if beat["last"]:
                end_cycle = cycle
                break
        assert cycle < 5000, f"job S={sites} N={ions} stuck after {len(beats)} beats"
    dut.assign_track_match_ready.value = 0
    return beats, end_cycle - ref_cycle


def check_job(dut, beats, cost, sites, ions, skip_site, skip_ion, brute=False):
    total_ref, match_ref = dp_reference(cost, sites, ions, skip_site, skip_ion)
    if sites == 0:
        assert len(beats) == 1, f"S=0: {len(beats)} beats"
        assert beats[0]["matched"] == 0 and beats[0]["site"] == 0 and beats[0]["last"] == 1
        got = []
    else:
        assert len(beats) == sites, f"{len(beats)} beats for {sites} sites"
        got = []
        for i, beat in enumerate(beats):
            assert beat["site"] == i, f"beat {i} is for site {beat['site']}"
            assert beat["last"] == (1 if i == sites - 1 else 0), f"last wrong on beat {i}"
            got.append(beat["ion"] if beat["matched"] else None)
    # Partial permutation in chain order
    matched = [j for j in got if j is not None]
    assert matched == sorted(set(matched)), f"ions not strictly increasing: {matched}"
    assert all(0 <= j < ions for j in matched), f"ion out of range: {matched}"
    total = matching_cost(cost, sites, ions, skip_site, skip_ion, got) if sites else ions * skip_ion
    assert total is not None, "a forbidden pair was matched"
    assert total == total_ref, f"cost {total}, least is {total_ref}"
    assert got == match_ref, f"matching differs from the reference recurrence:\n{got}\n{match_ref}"
    if brute:
        best = brute_force(cost, sites, ions, skip_site, skip_ion)
        assert best == total_ref, f"brute force {best}, recurrence {total_ref}"
    return total_ref


def random_costs(rng, sites, ions, style):
    np_rng = np.random.default_rng(rng.getrandbits(32))
    if style == "small":
        cost = np_rng.integers(0, 6, size=(sites, ions))
        forbid = np_rng.random((sites, ions)) < 0.3
    elif style == "wide":
        cost = np_rng.integers(0, 0xFFFF, size=(sites, ions))
        forbid = np_rng.random((sites, ions)) < 0.2
    elif style == "chain":
        # Near-diagonal costs like a tracked chain, with some ions far off
        pos_s = np.sort(np_rng.integers(0, 4000, size=sites))
        pos_i = np.sort(np_rng.integers(0, 4000, size=ions))
        cost = np.minimum(np.abs(pos_s[:, None] - pos_i[None, :]) ** 2 >> 4, 0xFFFE)
        forbid = cost > 3000
    else:
        cost = np.zeros((sites, ions), dtype=np.int64)
        forbid = np.ones((sites, ions), dtype=bool)
    cost = np.where(forbid, FORBIDDEN, np.minimum(cost, 0xFFFE))
    return [[int(c) for c in row] for row in cost]


@cocotb.test()
async def test_corners(dut):
    """Empty jobs, all forbidden, the largest job and the largest sums."""
    await reset(dut)
    rng = random.Random(11)
    cases = [
        (0, 0, "small", 5, 7),
        (0, 9, "small", 5, 7),
        (7, 0, "small", 5, 7),
        (1, 1, "small", 3, 3),
        (5, 5, "forbid", 3, 4),
        (64, 64, "forbid", 0x100, 0x100),
        (64, 64, "wide", 0xFFFF, 0xFFFF),
        (64, 64, "small", 2, 3),
        (64, 1, "small", 2, 3),
        (1, 64, "small", 2, 3),
        (64, 64, "chain", 0x100, 0x100),
        (64, 64, "max", 0xFFFF, 0xFFFF),
    ]
    for sites, ions, style, skip_site, skip_ion in cases:
        if style == "max":
            cost = [[0xFFFE] * ions for _ in range(sites)]
        else:
            cost = random_costs(rng, sites, ions, style)
        beats, cycles = await run_job(dut, rng, cost, sites, ions, skip_site, skip_ion)
        total = check_job(dut, beats, cost, sites, ions, skip_site, skip_ion)
        dut._log.info(
            "corner S=%d N=%d %s: total %d, %d cycles after the last row",
            sites, ions, style, total, cycles,
        )


@cocotb.test()
async def test_brute_force(dut):
    """Small jobs against an exhaustive search, with ties and forbidden pairs."""
    await reset(dut)
    rng = random.Random(12)
    for n in range(150):
        sites = rng.randint(0, 5)
        ions = rng.randint(0, 5)
        skip_site = rng.randint(0, 6)
        skip_ion = rng.randint(0, 6)
        cost = random_costs(rng, sites, ions, rng.choice(["small", "small", "wide", "forbid"]))
        beats, _ = await run_job(dut, rng, cost, sites, ions, skip_site, skip_ion, 0.7, 0.7)
        check_job(dut, beats, cost, sites, ions, skip_site, skip_ion, brute=True)
        if n % 25 == 0:
            dut._log.info("brute force: %d jobs checked", n + 1)


@cocotb.test()
async def test_random(dut):
    """Random sizes 0 to 64 with random valid and ready."""
    await reset(dut)
    rng = random.Random(13)
    for n in range(40):
        sites = rng.randint(0, 64)
        ions = rng.randint(0, 64)
        skip_site = rng.choice([0, 1, 0x100, rng.randint(0, 0xFFFF)])
        skip_ion = rng.choice([0, 1, 0x100, rng.randint(0, 0xFFFF)])
        style = rng.choice(["small", "wide", "chain"])
        cost = random_costs(rng, sites, ions, style)
        p_valid = rng.choice([1.0, 0.5])
        p_ready = rng.choice([1.0, 0.5, 0.2])
        beats, _ = await run_job(
            dut, rng, cost, sites, ions, skip_site, skip_ion, p_valid, p_ready
        )
        total = check_job(dut, beats, cost, sites, ions, skip_site, skip_ion)
        dut._log.info("random job %d: S=%d N=%d %s total %d", n, sites, ions, style, total)


@cocotb.test()
async def test_cycles(dut):
    """Cycles from the last cost row to the last match beat, rows back to back."""
    await reset(dut)
    rng = random.Random(14)
    for sites, ions in ((0, 0), (0, 64), (1, 1), (1, 64), (8, 8), (32, 32), (64, 64), (64, 8), (8, 64)):
        cost = random_costs(rng, sites, ions, "chain")
        beats, cycles = await run_job(dut, rng, cost, sites, ions, 0x100, 0x100)
        check_job(dut, beats, cost, sites, ions, 0x100, 0x100)
        bound = 9 * sites + ions + 12 if sites else 2
        dut._log.info("S=%d N=%d: %d cycles, bound %d", sites, ions, cycles, bound)
        assert cycles <= bound, f"S={sites} N={ions}: {cycles} cycles over the bound {bound}"
