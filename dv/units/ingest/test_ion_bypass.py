"""Ion bypass: candidates become unfitted ions, start and end of frame beats
pass with their context, and each end of frame releases its bank."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

SEED = 20250102
BEAT_SOF, BEAT_ITEM, BEAT_EOF = 0, 1, 2
CTX_BITS = 152
CAND_BITS = 56
ION_BITS = 138
CTX_BANK_BIT = 119


def cand_beat(kind, ctx, x, y, peak, background):
    cand = (x << 47) | (y << 40) | (peak << 16) | background
    return (kind << (CTX_BITS + CAND_BITS)) | (ctx << CAND_BITS) | cand


def expected_ion(kind, ctx, x, y):
    ion = 0
    if kind == BEAT_ITEM:
        ion = ((x << 8) << 120) | ((y << 8) << 102) | (0b1000 << 0)
    return (kind << (CTX_BITS + ION_BITS)) | (ctx << ION_BITS) | ion


def random_beats(rng, frames):
    beats = []
    for _ in range(frames):
        ctx = rng.getrandbits(CTX_BITS)
        beats.append((BEAT_SOF, ctx, 0, 0, 0, 0))
        for _ in range(rng.randrange(0, 6)):
            beats.append((BEAT_ITEM, ctx, rng.getrandbits(9), rng.getrandbits(7),
                          rng.getrandbits(24), rng.getrandbits(16)))
        beats.append((BEAT_EOF, ctx, 0, 0, 0, 0))
    return beats


@cocotb.test()
async def test_bypass(dut):
    rng = random.Random(SEED)
    Clock(dut.clk, 3, unit="ns").start()
    dut.rst_n.value = 0
    dut.s_axis_pix_tvalid.value = 0
    dut.det_match_valid.value = 0
    dut.det_match_beat.value = 0
    dut.fit_track_ready.value = 0
    # Keep ingest quiet and its inputs known
    for name in ("s_axis_pix_tdata", "s_axis_pix_tuser", "s_axis_pix_tlast", "regs_ingest_enable",
                 "regs_ingest_cfg", "regs_ingest_commit_pending", "regs_cal_offset",
                 "regs_cal_gain", "store_ingest_bank_free", "store_ingest_bank"):
        getattr(dut, name).value = 0
    dut.ingest_det_ctx_ready.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)

    for p_in, p_out in ((1.0, 1.0), (0.5, 0.5), (0.9, 0.3), (0.3, 0.9)):
        beats = random_beats(rng, 12)
        want = [expected_ion(k, c, x, y) for k, c, x, y, _, _ in beats]
        want_release = [(c >> CTX_BANK_BIT) & 1 for k, c, *_ in beats if k == BEAT_EOF]
        got, released = [], []
        offered = None
        sent = 0
        cycles = 0
        while len(got) < len(want) or len(released) < len(want_release):
            await FallingEdge(dut.clk)
            cycles += 1
            assert cycles < 20 * len(beats) + 100, "bypass stuck"
            if int(dut.match_store_release.value):
                released.append(int(dut.match_store_release_bank.value))
            ready = int(rng.random() < p_out)
            dut.fit_track_ready.value = ready
            if ready and int(dut.fit_track_valid.value):
                got.append(int(dut.fit_track_beat.value))
            if offered is None and sent < len(beats) and rng.random() < p_in:
                offered = beats[sent]
                dut.det_match_valid.value = 1
                dut.det_match_beat.value = cand_beat(*offered)
            if offered is not None and int(dut.det_match_ready.value):
                offered = None
                sent += 1
            elif offered is None:
                dut.det_match_valid.value = 0
        dut.det_match_valid.value = 0
        # Full rate: one beat in and one out per cycle
        if p_in == 1.0 and p_out == 1.0:
            assert cycles <= len(beats) + 4, f"{len(beats)} beats took {cycles} cycles"
        for n, (g, w) in enumerate(zip(got, want)):
            assert g == w, f"beat {n}: got {g:#x}, want {w:#x}"
        assert released == want_release, f"releases {released}, want {want_release}"
        dut._log.info("bypass with in %.1f out %.1f: %d beats, %d releases in %d cycles",
                      p_in, p_out, len(got), len(released), cycles)
