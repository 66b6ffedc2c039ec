"""Throughput with a dense 64-ion crystal that the detector resolves in full"""

import os
import time

import cocotb
import numpy as np

from env.flow import bring_up, drain, finish, watch_head
from env.regs import REGS
from env.scene import species_psf_word
from env.tb import seed_from_env

import dense_crystal
from test_top_measure import BankReleaseProbe, bank_margins, fitted_neighbour_counts, send_back_to_back

COLUMNS, ROWS = 8, 8
PITCH = 6.5
SIGMA = 2.0
PHOTONS = (5000.0, 5000.0)
FRAMES = 4

# Stimulus seed at PXT_SEED 1, and the step between run seeds
BASE_SEED = 1606
SEED_STEP = 1000


def stimulus_seed():
    """Seed of the crystal and its noise, drawn from the run seed PXT_SEED (1 gives the base seed)."""
    run_seed = int(os.environ.get("PXT_SEED", "1"))
    return seed_from_env(BASE_SEED + SEED_STEP * (run_seed - 1))


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def throughput_dense_crystal_2d(dut):
    """Back-to-back 512x64 frames of an 8x8 square crystal at 6.5 px, width 2.0, four 9x9 species, four rounds"""
    seed = stimulus_seed()
    dut._log.info("run seed PXT_SEED %s, stimulus seed %d", os.environ.get("PXT_SEED", "1"), seed)
    started = time.time()
    images, truths = dense_crystal.dense_frames(COLUMNS, ROWS, PITCH, SIGMA, PHOTONS, FRAMES, seed)

    # Check that the model's detector and matcher resolve every ion
    expected = []
    for number, (image, truth) in enumerate(zip(images, truths)):
        result = dense_crystal.resolve(image, truth)
        expected.append(sorted(result["neighbours"]))
        dut._log.info("frame %d before the run: %d candidates, %d accepted, every ion resolved %s, "
                      "neighbours per ion mean %.2f largest %d", number, result["candidates"], result["accepted"],
                      result["whole"], np.mean(result["neighbours"]), max(result["neighbours"], default=0))
        assert result["whole"], f"seed {seed}: frame {number} is not resolved in full, pick another seed"

    tb, host = await bring_up(dut, seed, dense_crystal.WIDTH, dense_crystal.HEIGHT, 64, mode=1,
                              species=dense_crystal.SPECIES, fit_iters=dense_crystal.ROUNDS, poll_cycles=2000,
                              watchdog_cycles=1_000_000,
                              extra=((REGS.SH_PSF, species_psf_word(dense_crystal.SPECIES)),))

    # Send the frames back to back while RING_HEAD is watched
    changes, stop = [], []
    cocotb.start_soon(watch_head(tb, changes, stop))
    probe = BankReleaseProbe(tb)
    await send_back_to_back(dut, tb, images, "dense crystal in 2D")
    await drain(tb, host, limit=200_000)
    stop.append(True)
    bank_margins(dut, tb, probe, dense_crystal.WIDTH * dense_crystal.HEIGHT, "dense crystal in 2D")

    # Last pixel of each frame to its published record
    frame_pixels = dense_crystal.WIDTH * dense_crystal.HEIGHT
    taken = tb.camera.taken_cycles
    for number in range(FRAMES):
        last_pixel = taken[(number + 1) * frame_pixels - 1]
        if number < len(changes):
            dut._log.info("dense crystal frame %d: last pixel at cycle %d, record published by cycle %d: "
                          "%d cycles", number, last_pixel, changes[number][0], changes[number][0] - last_pixel)
    tb.checker.expect(len(changes) >= FRAMES, tb.cycle, f"RING_HEAD moved {len(changes)} times for {FRAMES} frames")

    # Check that every ion reached the fitter with its neighbours
    fitted = fitted_neighbour_counts(tb)
    for number, counts in enumerate(fitted):
        seen = len(tb.model.frame_log[number]["ions"])
        dut._log.info("dense crystal frame %d: %d of 64 ions fitted, %d on the ion stream, neighbours per ion "
                      "mean %.2f largest %d", number, len(counts), seen, np.mean(counts) if counts else 0.0,
                      max(counts, default=0))
        tb.checker.expect(len(counts) == 64 and seen == 64, tb.cycle,
                          f"frame {number}: {len(counts)} ions fitted by the model, {seen} seen, 64 expected")
        if number < len(expected):
            tb.checker.expect(counts == expected[number], tb.cycle,
                              f"frame {number}: neighbour counts differ from the detector's resolution")
    tb.checker.expect(len(fitted) == FRAMES, tb.cycle, f"{len(fitted)} frames fitted, {FRAMES} sent")
    dut._log.info("dense crystal: %.0f s of wall time", time.time() - started)
    await finish(tb, host)
