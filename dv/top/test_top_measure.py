"""Latency with 32 fitted ions in a line and in two dense rows, and 2D throughput with 64 ions, on 512x64 frames"""

import time

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish, watch_head
from env.regs import REGS
from env.scene import frames, species_psf_word
from env.tb import seed_from_env

WIDTH, HEIGHT = 512, 64
LATENCY_LIMIT = 20_000


def render_frames(x, y, count, rng):
    """Frames of ions of random species placed at x, y, each frame with fresh jitter and noise."""
    species = rng.integers(0, 4, x.size)
    sigmas = np.array([frames.SPECIES_SIGMA[k] for k in species])
    photons = rng.uniform(500.0, 5000.0, x.size)
    background = float(rng.uniform(2.0, 20.0))
    images = []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.1, x.size), y=y + rng.normal(0.0, 0.1, x.size),
                             photons=photons, sigma=sigmas, background=background)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
    return images


def lattice_frames(columns, rows, count, seed, top):
    """Frames of a rows x columns lattice of four species whose last row lies at y = top."""
    rng = np.random.default_rng(seed)
    x = np.tile(12.0 + (WIDTH - 24.0) / max(columns - 1, 1) * np.arange(columns), rows)
    y = np.repeat(top - 12.0 * np.arange(rows)[::-1], columns)
    return render_frames(x, y, count, rng)


def zigzag_frames(count, seed, pitch, bottom):
    """Frames of 32 ions of four species in two staggered rows, the lower one at y = bottom."""
    rng = np.random.default_rng(seed)
    index = np.arange(32)
    x = WIDTH / 2 - pitch * 31 / 4 + pitch * (index // 2) + pitch / 2 * (index % 2)
    y = bottom - pitch * (index % 2)
    return render_frames(x, y, count, rng)


async def record_latencies(dut, tb, images):
    """Send each frame alone and measure its last pixel to its published record"""
    changes, stop = [], []
    cocotb.start_soon(watch_head(tb, changes, stop))
    latencies = []
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        while tb.camera.pending():
            await tb.wait_cycles(64)
        last_pixel = tb.camera.taken_cycles[-1]
        while len(changes) <= number:
            await tb.wait_cycles(16)
        latency = changes[number][0] - last_pixel
        latencies.append(latency)
        dut._log.info("frame %d: last pixel at cycle %d, record published by cycle %d: %d cycles",
                      number, last_pixel, changes[number][0], latency)
    stop.append(True)
    return latencies


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def latency_32_ions_linear(dut):
    """32 ions on the last rows, four 9x9 species, four rounds: record within 20,000 cycles of the last pixel"""
    seed = seed_from_env(1601)
    started = time.time()
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 32, species=4, fit_iters=4, poll_cycles=5000,
                              watchdog_cycles=600_000, extra=((REGS.SH_PSF, species_psf_word(4)),))
    latencies = await record_latencies(dut, tb, lattice_frames(32, 1, 2, seed, HEIGHT - 6.0))
    dut._log.info("32-ion record latency on 512x64: worst %d cycles, limit %d (RING_HEAD read back to back); "
                  "%.0f s of wall time", max(latencies), LATENCY_LIMIT, time.time() - started)
    tb.checker.expect(max(latencies) <= LATENCY_LIMIT, tb.cycle,
                      f"record latency {max(latencies)} cycles, the specification's limit is {LATENCY_LIMIT}")
    await drain(tb, host, limit=100_000)
    await finish(tb, host)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def throughput_64_ions_2d(dut):
    """Back-to-back 512x64 frames of a 4x16 crystal in 2D mode, four species and rounds: tready stays high"""
    seed = seed_from_env(1602)
    started = time.time()
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 64, mode=1, species=4, fit_iters=4, poll_cycles=2000,
                              watchdog_cycles=800_000, extra=((REGS.SH_PSF, species_psf_word(4)),))
    beats = []
    for image in lattice_frames(16, 4, 3, seed, HEIGHT - 8.0):
        beats += frame_beats(image)
    tb.camera.send(beats)
    await tb.wait_cycles(1)
    tb.camera.measure = True
    while tb.camera.pending():
        await tb.wait_cycles(256)
    tb.camera.measure = False
    cycles = tb.camera.taken_cycles[-1] - tb.camera.taken_cycles[0] + 1
    dut._log.info("64 ions in 2D: %d pixels in %d cycles, tready low for %d cycles (first at %s); %.0f s",
                  len(beats), cycles, tb.camera.ready_low_cycles, tb.camera.ready_low_first,
                  time.time() - started)
    tb.checker.expect(tb.camera.ready_low_cycles == 0, tb.cycle,
                      f"tready low for {tb.camera.ready_low_cycles} cycles, first at {tb.camera.ready_low_first}")
    await drain(tb, host, limit=200_000)
    await finish(tb, host)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def latency_32_ions_dense(dut):
    """32 ions in two staggered rows 7 pixels apart, four 9x9 species, four rounds: record within 20,000 cycles"""
    seed = seed_from_env(1603)
    started = time.time()
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 32, species=4, fit_iters=4, poll_cycles=5000,
                              watchdog_cycles=600_000, extra=((REGS.SH_PSF, species_psf_word(4)),))
    latencies = await record_latencies(dut, tb, zigzag_frames(2, seed, 7.0, HEIGHT - 6.0))

    dut._log.info("32-ion dense record latency on 512x64: worst %d cycles, limit %d; %.0f s of wall time",
                  max(latencies), LATENCY_LIMIT, time.time() - started)
    tb.checker.expect(max(latencies) <= LATENCY_LIMIT, tb.cycle,
                      f"record latency {max(latencies)} cycles, the specification's limit is {LATENCY_LIMIT}")
    await drain(tb, host, limit=100_000)

    # Report how heavy the fit was, from the float64 model of the same frames
    fitted = [entry["fitted"] for entry in tb.model.frame_log if entry["fitted"]]
    counts = [len(ion.fit.neighbours) for ion in fitted[-1]] if fitted else []
    dut._log.info("dense rows: %d ions fitted in the last frame, neighbours per ion %s", len(counts),
                  sorted(counts))
    tb.checker.expect(len(counts) >= 20, tb.cycle, f"only {len(counts)} ions reached the fitter")
    await finish(tb, host)
