"""Job driver of pxt_assign shared by the dynamic-program and Kuhn-Munkres tests."""

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from assign_model import FORBIDDEN

MAX_IONS = 64
COST_W = 16


def pack_job(sites, ions, skip_site, skip_ion, linear):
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


async def run_job(dut, rng, cost, sites, ions, skip_site, skip_ion, p_valid=1.0, p_ready=1.0,
                  limit=40000, linear=0, stop_after=None):
    """Send one job (2D unless linear) and its rows, return the beats and the solve cycles.

    Inputs change on the falling edge, handshakes are sampled on the rising
    edge. The cycles run from the last cost row taken (the job, when S = 0)
    to the last match beat taken. With stop_after the job is left running
    after that many cycles and nothing is returned."""
    rows = []
    for i in range(sites):
        row = [FORBIDDEN] * MAX_IONS
        row[:ions] = cost[i]
        rows.append(pack_row(i, row))
    dut.track_assign_job.value = pack_job(sites, ions, skip_site, skip_ion, linear)
    dut.track_assign_job_valid.value = 1
    job_taken = False
    row_index = 0
    row_offered = False
    beats = []
    cycle = 0
    ref_cycle = None
    end_cycle = None
    while True:
        if job_taken and not row_offered and row_index < sites and rng.random() < p_valid:
            dut.track_assign_cost.value = rows[row_index]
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
            row_index += 1
            row_offered = False
            dut.track_assign_cost_valid.value = 0
            if row_index == sites:
                ref_cycle = cycle
        if beat is not None:
            beats.append(beat)
            if beat["last"]:
                end_cycle = cycle
                break
        assert cycle < limit, f"job S={sites} N={ions} stuck after {len(beats)} beats"
        if stop_after is not None and cycle >= stop_after:
            return None, None
    dut.assign_track_match_ready.value = 0
    return beats, end_cycle - ref_cycle
