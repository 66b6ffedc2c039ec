"""pxt_assign in 2D mode against SciPy's linear_sum_assignment."""

import json
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from assign_bench import reset, run_job
from assign_model import dp_reference
from km_model import FORBIDDEN, answer_total, brute_total, optimal_total, procedure_answer


def cycle_bound(sites, ions):
    """Last match beat after the last cost row, match ready held high."""
    size = max(sites, ions)
    return 2 * size * (size + 1) + sites + 12 if sites else 2


async def solve(dut, rng, cost, sites, ions, skip_site, skip_ion, p_valid=1.0, p_ready=1.0,
                limit=40000, linear=0, stop_after=None):
    """One job through the shared driver, 2D unless linear."""
    return await run_job(dut, rng, cost, sites, ions, skip_site, skip_ion, p_valid, p_ready,
                         limit=limit, linear=linear, stop_after=stop_after)


def check(label, beats, cost, sites, ions, skip_site, skip_ion):
    """Partial permutation, no forbidden pair, least total. Returns the total."""
    expected = optimal_total(cost, sites, ions, skip_site, skip_ion)
    if sites == 0:
        assert len(beats) == 1, f"{label}: S=0 answered with {len(beats)} beats"
        beat = beats[0]
        assert beat["matched"] == 0 and beat["site"] == 0 and beat["last"] == 1, (
            f"{label}: S=0 beat {beat}"
        )
        answer = []
    else:
        assert len(beats) == sites, f"{label}: {len(beats)} beats for {sites} sites"
        answer = []
        for i, beat in enumerate(beats):
            assert beat["site"] == i, f"{label}: beat {i} names site {beat['site']}"
            assert beat["last"] == int(i == sites - 1), f"{label}: last wrong on beat {i}"
            answer.append(beat["ion"] if beat["matched"] else None)
    used = [j for j in answer if j is not None]
    assert len(used) == len(set(used)), f"{label}: an ion is matched twice: {answer}"
    assert all(0 <= j < ions for j in used), f"{label}: ion out of range: {answer}"
    total = answer_total(cost, sites, ions, skip_site, skip_ion, answer)
    assert total is not None, f"{label}: a forbidden pair is matched: {answer}"
    if total != expected:
        where = save_case(label, cost, sites, ions, skip_site, skip_ion, answer)
        shown = f"cost {cost}" if sites * ions <= 36 else f"case in {where}"
        raise AssertionError(f"{label}: S={sites} N={ions} skip {skip_site}/{skip_ion}: total "
                             f"{total}, SciPy {expected}, answer {answer}, {shown}")

    # Same optimum, now the tie rule of the procedure
    procedure, _ = procedure_answer(cost, sites, ions, skip_site, skip_ion)
    if answer != procedure:
        where = save_case(label, cost, sites, ions, skip_site, skip_ion, answer)
        shown = f"cost {cost}" if sites * ions <= 36 else f"case in {where}"
        raise AssertionError(f"{label}: S={sites} N={ions} skip {skip_site}/{skip_ion}: "
                             f"optimal answer {answer} is not the procedure's {procedure}, {shown}")
    return total


def save_case(label, cost, sites, ions, skip_site, skip_ion, answer):
    """Write a failing job to the build folder so that it can be replayed."""
    folder = os.environ.get("PXT_BUILD_DIR", ".")
    path = os.path.join(folder, "km_" + label.replace(" ", "_") + ".json")
    with open(path, "w", encoding="utf-8") as fh:
        json.dump({"sites": sites, "ions": ions, "skip_site": skip_site, "skip_ion": skip_ion,
                   "cost": cost, "answer": answer}, fh)
    return os.path.relpath(path, os.environ.get("PXT_ROOT", "."))


def random_costs(rng, sites, ions, style):
    np_rng = np.random.default_rng(rng.getrandbits(32))
    shape = (sites, ions)
    if style == "ties":
        cost = np_rng.integers(0, 4, size=shape)
        forbid = np_rng.random(shape) < 0.25
    elif style == "wide":
        cost = np_rng.integers(0, 0xFFFF, size=shape)
        forbid = np_rng.random(shape) < 0.2
    elif style == "sparse":
        cost = np_rng.integers(0, 5000, size=shape)
        forbid = np_rng.random(shape) < 0.85
    elif style == "crystal":
        # Squared distances between tracks and the drifted ions of a 2D crystal
        tracks = np_rng.uniform(0, 255, size=(max(sites, 1), 2))
        owner = np_rng.permutation(max(sites, ions))[:ions] % max(sites, 1)
        ions_at = tracks[owner] + np_rng.normal(0, 3, size=(ions, 2))
        dist = ((tracks[:sites, None, :] - ions_at[None, :, :]) ** 2).sum(axis=2) * 4
        cost = np.minimum(dist.astype(np.int64), 0xFFFE)
        forbid = dist > 4000
    elif style == "product":
        # Every insertion scans every held row
        cost = np.outer(np.arange(sites), np.arange(ions))
        forbid = np.zeros(shape, dtype=bool)
    elif style == "equal":
        cost = np.full(shape, 7)
        forbid = np.zeros(shape, dtype=bool)
    elif style == "max":
        cost = np.full(shape, 0xFFFE)
        forbid = np.zeros(shape, dtype=bool)
    else:
        cost = np.zeros(shape, dtype=np.int64)
        forbid = np.ones(shape, dtype=bool)
    cost = np.where(forbid, FORBIDDEN, np.minimum(cost, 0xFFFE))
    return [[int(c) for c in row] for row in cost]


def forbid_rows(rng, cost, count):
    """Make `count` random rows all forbidden."""
    for i in rng.sample(range(len(cost)), min(count, len(cost))):
        cost[i] = [FORBIDDEN] * len(cost[i])
    return cost


@cocotb.test()
async def test_km_model(dut):
    """The extended SciPy problem agrees with an exhaustive search on small jobs."""
    rng = random.Random(21)
    for _ in range(300):
        sites, ions = rng.randint(0, 4), rng.randint(0, 4)
        skip_site, skip_ion = rng.randint(0, 9), rng.randint(0, 9)
        cost = random_costs(rng, sites, ions, rng.choice(["ties", "sparse", "forbid"]))
        want = brute_total(cost, sites, ions, skip_site, skip_ion)
        got = optimal_total(cost, sites, ions, skip_site, skip_ion)
        assert got == want, f"model S={sites} N={ions}: SciPy {got}, exhaustive {want}, {cost}"
    dut._log.info("model: 300 small jobs agree with the exhaustive search")


@cocotb.test()
async def test_km_corners(dut):
    """Empty shapes, all-forbidden rows, full and saturated costs, extreme skips."""
    await reset(dut)
    rng = random.Random(22)
    cases = [
        (0, 0, "ties", 5, 7),
        (0, 64, "ties", 5, 7),
        (0, 9, "ties", 0xFFFF, 0xFFFF),
        (9, 0, "ties", 5, 7),
        (64, 0, "ties", 0xFFFF, 0),
        (1, 1, "ties", 3, 3),
        (1, 1, "forbid", 3, 3),
        (5, 5, "forbid", 3, 4),
        (64, 64, "forbid", 0x100, 0x100),
        (64, 64, "max", 0xFFFF, 0xFFFF),
        (64, 64, "max", 0x7FFF, 0x7FFF),
        (64, 64, "max", 0, 0),
        (64, 64, "wide", 0xFFFF, 0xFFFF),
        (64, 64, "wide", 0, 0xFFFF),
        (64, 64, "wide", 0xFFFF, 0),
        (64, 64, "equal", 0xFFFF, 0xFFFF),
        (64, 64, "equal", 3, 4),
        (64, 64, "ties", 1, 1),
        (64, 1, "wide", 0x8000, 0x8000),
        (1, 64, "wide", 0x8000, 0x8000),
        (64, 64, "product", 0xFFFF, 0xFFFF),
        (64, 64, "sparse", 0xFFFF, 0xFFFF),
    ]
    for n, (sites, ions, style, skip_site, skip_ion) in enumerate(cases):
        cost = random_costs(rng, sites, ions, style)
        beats, cycles = await solve(dut, rng, cost, sites, ions, skip_site, skip_ion)
        total = check(f"corner {n}", beats, cost, sites, ions, skip_site, skip_ion)
        dut._log.info("corner %d: S=%d N=%d %s skip %d/%d: total %d, %d cycles", n, sites, ions,
                      style, skip_site, skip_ion, total, cycles)
        assert cycles <= cycle_bound(sites, ions), (
            f"corner {n}: {cycles} cycles, bound {cycle_bound(sites, ions)}"
        )

    # All-forbidden rows among feasible ones
    for sites, ions, count in ((8, 8, 1), (8, 8, 8), (64, 64, 5), (40, 64, 40), (64, 30, 63)):
        cost = forbid_rows(rng, random_costs(rng, sites, ions, "wide"), count)
        beats, cycles = await solve(dut, rng, cost, sites, ions, 0x4000, 0x4000)
        total = check("forbidden rows", beats, cost, sites, ions, 0x4000, 0x4000)
        dut._log.info("forbidden rows: S=%d N=%d with %d rows forbidden: total %d, %d cycles",
                      sites, ions, count, total, cycles)


@cocotb.test()
async def test_km_small(dut):
    """Small jobs with ties and forbidden pairs, random valid and ready."""
    await reset(dut)
    rng = random.Random(23)
    for n in range(200):
        sites, ions = rng.randint(0, 6), rng.randint(0, 6)
        skip_site, skip_ion = rng.randint(0, 8), rng.randint(0, 8)
        cost = random_costs(rng, sites, ions, rng.choice(["ties", "ties", "sparse", "forbid"]))
        beats, _ = await solve(dut, rng, cost, sites, ions, skip_site, skip_ion, 0.7, 0.7)
        check(f"small {n}", beats, cost, sites, ions, skip_site, skip_ion)
        if n % 50 == 49:
            dut._log.info("small: %d jobs checked", n + 1)


@cocotb.test()
async def test_km_random(dut):
    """Random shapes up to 64x64 (S != N included) with random valid and ready."""
    await reset(dut)
    rng = random.Random(24)
    for n in range(40):
        sites = rng.choice([0, 1, 64, rng.randint(0, 64), rng.randint(0, 64)])
        ions = rng.choice([0, 1, 64, rng.randint(0, 64), rng.randint(0, 64)])
        skip_site = rng.choice([0, 1, 0x100, 0xFFFF, rng.randint(0, 0xFFFF)])
        skip_ion = rng.choice([0, 1, 0x100, 0xFFFF, rng.randint(0, 0xFFFF)])
        style = rng.choice(["ties", "wide", "sparse", "crystal", "crystal"])
        cost = random_costs(rng, sites, ions, style)
        if sites and rng.random() < 0.3:
            cost = forbid_rows(rng, cost, rng.randint(1, 3))
        p_valid = rng.choice([1.0, 0.5])
        p_ready = rng.choice([1.0, 0.5, 0.2])
        beats, cycles = await solve(dut, rng, cost, sites, ions, skip_site, skip_ion,
                                    p_valid, p_ready)
        total = check(f"random {n}", beats, cost, sites, ions, skip_site, skip_ion)
        dut._log.info("random %d: S=%d N=%d %s skip %d/%d: total %d, %d cycles", n, sites, ions,
                      style, skip_site, skip_ion, total, cycles)
        if p_ready == 1.0:
            assert cycles <= cycle_bound(sites, ions), (
                f"random {n}: {cycles} cycles, bound {cycle_bound(sites, ions)}"
            )


@cocotb.test()
async def test_km_linear_after_2d(dut):
    """Linear jobs between 2D jobs keep the order-preserving answer."""
    await reset(dut)
    rng = random.Random(25)
    for n in range(6):
        sites, ions = rng.randint(1, 12), rng.randint(1, 12)
        cost = random_costs(rng, sites, ions, "ties")
        beats, _ = await solve(dut, rng, cost, sites, ions, 3, 3)
        check(f"2D {n}", beats, cost, sites, ions, 3, 3)
        beats, _ = await solve(dut, rng, cost, sites, ions, 3, 3, linear=1)
        answer = [b["ion"] if b["matched"] else None for b in beats]
        total, expected = dp_reference(cost, sites, ions, 3, 3)
        assert answer == expected, f"linear job {n} after 2D: answer {answer}, expected {expected}"
        dut._log.info("linear job %d after a 2D job: S=%d N=%d total %d", n, sites, ions, total)


@cocotb.test()
async def test_km_cycles(dut):
    """Solve cycles against the bound, rows back to back and match ready held high."""
    await reset(dut)
    rng = random.Random(26)
    over = []
    worst = (0, None)
    jobs = [(64, 64, style, skips) for style in ("crystal", "wide", "ties", "product", "equal",
                                                 "sparse", "max", "forbid")
            for skips in ((0xFFFF, 0xFFFF), (0x200, 0x200))]
    jobs += [(s, n, "product", (0xFFFF, 0xFFFF)) for s, n in ((64, 32), (32, 64), (1, 64),
                                                                (64, 1), (33, 17))]
    jobs += [(32, 32, "crystal", (0xFFFF, 0xFFFF)), (0, 64, "wide", (1, 1))]
    for sites, ions, style, skips in jobs:
        cost = random_costs(rng, sites, ions, style)
        beats, cycles = await solve(dut, rng, cost, sites, ions, *skips)
        check(f"cycles {style}", beats, cost, sites, ions, *skips)
        _, scans = procedure_answer(cost, sites, ions, *skips)
        bound = cycle_bound(sites, ions)
        dut._log.info("S=%d N=%d %s skip %#x/%#x: %d row scans, %d cycles after the last cost "
                      "row, bound %d", sites, ions, style, skips[0], skips[1], scans, cycles,
                      bound)
        if cycles > bound:
            over.append(f"S={sites} N={ions} {style}: {cycles} cycles, bound {bound}")
        if sites == 64 and ions == 64 and cycles > worst[0]:
            worst = (cycles, style)
    dut._log.info("worst 64x64 solve: %d cycles (%s), bound %d", worst[0], worst[1],
                  cycle_bound(64, 64))
    assert not over, "over the cycle bound: " + "; ".join(over)


@cocotb.test()
async def test_km_reset(dut):
    """Reset in mid-solve, then a job presented in the first cycle after reset."""
    await reset(dut)
    rng = random.Random(27)
    in_reset = set()
    for stop in (30, 200, 1500):
        cost = random_costs(rng, 64, 64, "product")
        await solve(dut, rng, cost, 64, 64, 0xFFFF, 0xFFFF, stop_after=stop)
        dut.track_assign_job_valid.value = 0
        dut.track_assign_cost_valid.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
            for name in ("track_assign_job_ready", "track_assign_cost_ready",
                         "assign_track_match_valid"):
                if int(getattr(dut, name).value):
                    in_reset.add(name)
        dut.rst_n.value = 1
        cost = random_costs(rng, 20, 30, "wide")
        beats, cycles = await solve(dut, rng, cost, 20, 30, 0x300, 0x300)
        total = check("after reset", beats, cost, 20, 30, 0x300, 0x300)
        dut._log.info("reset %d cycles into a 64x64 solve, then S=20 N=30: total %d, %d cycles",
                      stop, total, cycles)
    assert not in_reset, f"high while rst_n is low: {sorted(in_reset)}"
