"""Matched and fitted ions in the records"""

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import psf_word, scene, species_psf_word
from env.tb import seed_from_env

FLAG_CONVERGED = 1 << 4
FLAG_CLIPPED = 1 << 5


def entry(words, site):
    """(x, y, species, flags) of entry site, positions in pixels."""
    first, second = words[4 + 2 * site], words[5 + 2 * site]
    return ((first & 0x3FFFF) / 256, ((first >> 32) & 0x3FFFF) / 256, (second >> 38) & 3,
            (second >> 40) & 0xFF)


async def run_frames(dut, seed, images, ion_count, extra=(), min_compared=1, **options):
    height, width = images[0].shape
    tb, host = await bring_up(dut, seed, width, height, ion_count, extra=extra, **options)
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        dut._log.info("cycle %d: frame %d queued", tb.cycle, number)
        while tb.camera.pending() > 2 * width * height:
            await tb.wait_cycles(256)
    accepted, records, overflow = await drain(tb, host)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)
    tb.checker.expect(accepted == len(images), tb.cycle, f"{accepted} frames accepted of {len(images)} sent")
    await finish(tb, host)
    compared = len(tb.model.position_deviations)
    tb.checker.expect(compared >= min_compared, tb.cycle,
                      f"only {compared} fitted positions compared, the test needs {min_compared}")
    tb.report_errors()
    return tb, host


def log_truth_error(tb, truths):
    """RMS distance of the model's fitted ions from the truth, for the log."""
    errors = []
    for entry_log, truth in zip(tb.model.frame_log, truths):
        for fitted in entry_log["fitted"]:
            distance = np.hypot(truth.x - fitted.fit.x, truth.y - fitted.fit.y)
            errors.append(float(np.min(distance)))
    if errors:
        tb.log.info("float64 fit against truth: %d ions, RMS %.4f px, worst %.4f px", len(errors),
                    float(np.sqrt(np.mean(np.square(errors)))), max(errors))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def fitted_positions_chain(dut):
    """128x32 chain of 8 ions, four fit rounds, PSF programmed to the scene's width"""
    seed = seed_from_env(1201)
    images, truths = scene("chain", n_ions=8, n_frames=6, height=32, width=128, seed=seed)
    sigma = float(np.atleast_1d(truths[0].sigma)[0])
    tb, _ = await run_frames(dut, seed, images, 8, extra=((REGS.SH_PSF, psf_word([sigma] * 4)),),
                             fit_iters=4, min_compared=40, camera_gap=0.03, result_ready=0.8)
    log_truth_error(tb, truths)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def fitted_positions_one_round(dut):
    """64x16 chain of 4 ions with one fit round and the reset PSF width"""
    seed = seed_from_env(1202)
    images, _ = scene("chain", n_ions=4, n_frames=6, height=16, width=64, seed=seed)
    await run_frames(dut, seed, images, 4, min_compared=20)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def mixed_species_chain(dut):
    """Two species of different widths in one chain: species in every record, acquired order"""
    seed = seed_from_env(1203)
    species = (0, 1, 1, 0, 1, 0)
    images, truths = scene("species", species=species, n_frames=6, height=32, width=128, seed=seed)
    tb, host = await run_frames(dut, seed, images, len(species), species=2, fit_iters=2, min_compared=30,
                                extra=((REGS.SH_PSF, species_psf_word(2)), (REGS.ACQUIRE, 0x00030400)))
    _, _, words = host.records[-1]
    seen = [entry(words, site)[2] for site in range(len(species))]
    confirmed = [(words[5 + 2 * site] >> 56) & 3 for site in range(len(species))]
    dut._log.info("last record: species %s, confirmed %s, truth %s", seen, confirmed, list(species))
    tb.checker.expect(seen == list(species), tb.cycle, f"species {seen}, the scene has {list(species)}")
    tb.checker.expect(confirmed == list(species), tb.cycle, f"confirmed {confirmed}, the scene has {list(species)}")
    acquired = [event for event in tb.sink.events if event >> 60 == 1]
    tb.checker.expect(len(acquired) >= 1, tb.cycle, "no order-acquired event")
    tb.report_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def edge_ion_clipped_template(dut):
    """Ions on both edges and in a corner: clipped templates and windows, clamped fits"""
    seed = seed_from_env(1204)
    images, truths = scene("edge", n_frames=4, height=32, width=64, seed=seed)
    tb, _ = await run_frames(dut, seed, images, 4, fit_iters=3, min_compared=8)
    near_edge = [fitted for log in tb.model.frame_log for fitted in log["fitted"]
                 if min(fitted.match.x, fitted.match.y, 63 - fitted.match.x, 31 - fitted.match.y) < 4]
    dut._log.info("%d ions with a window past the frame edge", len(near_edge))
    tb.checker.expect(len(near_edge) >= 4, tb.cycle, "the scene put no ion window past the edge")
    tb.report_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def saturated_pixels(dut):
    """A clipping ion: flagged pixels excluded from the score and the fit"""
    seed = seed_from_env(1205)
    images, _ = scene("saturated", n_ions=4, n_frames=4, height=32, width=96, seed=seed)
    tb, _ = await run_frames(dut, seed, images, 4, fit_iters=2, min_compared=8)
    flagged = await tb.read_ok(REGS.CNT_FLAGGED_PIXELS)
    dut._log.info("CNT_FLAGGED_PIXELS %d", flagged)
    tb.checker.expect(flagged > 0, tb.cycle, "the scene flagged no pixel, it tests nothing")
    tb.report_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def close_pair_within_psf(dut):
    """Two ions 0.8 widths apart beside an isolated one: neighbour subtraction"""
    seed = seed_from_env(1206)
    images, truths = scene("close_pair", n_frames=4, height=32, width=64, seed=seed)
    sigma = float(np.atleast_1d(truths[0].sigma)[0])
    await run_frames(dut, seed, images, 3, fit_iters=4, min_compared=4,
                     extra=((REGS.SH_PSF, psf_word([sigma] * 4)),))
