"""pxt_assign: the dynamic program against a reference recurrence and a brute-force search."""

import random

import cocotb
import numpy as np

from assign_bench import reset
from assign_bench import run_job as bench_run_job
from assign_model import FORBIDDEN, brute_force, dp_reference, matching_cost


async def run_job(dut, rng, cost, sites, ions, skip_site, skip_ion, p_valid=1.0, p_ready=1.0):
    """One linear job through the shared driver."""
    return await bench_run_job(dut, rng, cost, sites, ions, skip_site, skip_ion, p_valid,
                               p_ready, limit=5000, linear=1)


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
