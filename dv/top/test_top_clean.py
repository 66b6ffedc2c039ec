"""Clean linear-chain frames end to end"""

import cocotb

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import chain_frames, saturated_frames
from env.tb import seed_from_env


async def run_chain(dut, seed, width, height, ions, frames, images=None, programmed=None, **options):
    tb, host = await bring_up(dut, seed, width, height, programmed or ions, **options)
    if images is None:
        images = chain_frames(ions, frames, width, height, seed)
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        if number % 4 == 3:
            dut._log.info("cycle %d: %d frames queued, %d beats taken", tb.cycle, number + 1, len(tb.camera.taken))
            while tb.camera.pending() > 2 * width * height:
                await tb.wait_cycles(256)
    accepted, records, overflow = await drain(tb, host)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)
    tb.checker.expect(accepted == frames, tb.cycle, f"{accepted} frames accepted of {frames} sent")
    tb.checker.expect(overflow == 0, tb.cycle, f"{overflow} record overflows on a ring with room")
    await finish(tb, host)
    return tb


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def clean_chain_8_ions(dut):
    """128x32 frames, 8 ions, camera gaps, AXI and result backpressure"""
    await run_chain(dut, seed_from_env(101), 128, 32, 8, 32, camera_gap=0.05, awready=0.6, wready=0.7,
                    b_latency=(0, 12), result_ready=0.7)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def clean_chain_4_ions(dut):
    """64x16 frames, 4 ions, no gaps and a ready bus"""
    await run_chain(dut, seed_from_env(102), 64, 16, 4, 16)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def full_record_64_sites(dut):
    """ION_COUNT 64 with 6 ions: 198-word records in 13 bursts, empty entries, zero motion words past the tracks and zero rotation words"""
    await run_chain(dut, seed_from_env(103), 96, 24, 6, 5, programmed=64, awready=0.7, wready=0.8,
                    b_latency=(0, 6))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def saturated_ion(dut):
    """A clipping ion: flagged pixels counted, still detected and tracked"""
    seed = seed_from_env(104)
    tb = await run_chain(dut, seed, 96, 32, 4, 4, images=saturated_frames(4, 4, 96, 32, seed))
    flagged = await tb.read_ok(REGS.CNT_FLAGGED_PIXELS)
    dut._log.info("CNT_FLAGGED_PIXELS %d", flagged)
    tb.checker.expect(flagged > 0, tb.cycle, "the scene flagged no pixel, it tests nothing")
    tb.report_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def crowded_frames(dut):
    """No smoothing and thresholds at the noise: candidate and ion overflow on every frame"""
    seed = seed_from_env(105)
    # Accept every candidate as an ion, whatever its template score
    tb = await run_chain(dut, seed, 128, 32, 8, 3, extra=((REGS.DET_TAPS, 0xFF), (REGS.DET_THRESHOLD, 1),
                                                          (REGS.MATCH_THRESHOLD, 0x8000)))
    cand = await tb.read_ok(REGS.CNT_CAND_OVERFLOW)
    ions = await tb.read_ok(REGS.CNT_ION_OVERFLOW)
    dut._log.info("CNT_CAND_OVERFLOW %d, CNT_ION_OVERFLOW %d", cand, ions)
    tb.checker.expect(cand == 3 and ions == 3, tb.cycle, "the scene did not overflow the candidate and ion limits")
    tb.report_errors()
