"""Latency with 32 fitted ions in a line, a dense chain and two rows, and 2D throughput with 64 ions, on 512x64 frames"""

import time

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish, watch_head
from env.regs import REGS
from env.scene import frames, species_psf_word
from env.tb import seed_from_env

import fit_model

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


def chain_frames(count, seed, widths, sigma, row):
    """Frames of 32 ions of one species along x at a spacing of widths PSF widths, with their truths."""
    rng = np.random.default_rng(seed)
    pitch = widths * sigma
    x = WIDTH / 2 - pitch * 31 / 2 + pitch * np.arange(32) + rng.uniform(0.0, 1.0)
    y = np.full(32, row)
    photons = rng.uniform(2000.0, 5000.0, 32)
    background = float(rng.uniform(2.0, 20.0))
    images, truths = [], []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.05, 32), y=y + rng.normal(0.0, 0.05, 32),
                             photons=photons, sigma=sigma, background=background)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
        truths.append(truth)
    return images, truths


def crystal_frames(columns, rows, count, seed, widths, sigma):
    """Frames of a compact triangular crystal of one species at a spacing of widths PSF widths."""
    rng = np.random.default_rng(seed)
    pitch = widths * sigma
    x = np.array([pitch * (c + 0.5 * (r % 2)) for r in range(rows) for c in range(columns)])
    y = np.array([pitch * np.sqrt(3.0) / 2.0 * r for r in range(rows) for _ in range(columns)])
    x += WIDTH / 2 - x.mean() + rng.uniform(0.0, 1.0)
    y += HEIGHT / 2 - y.mean() + rng.uniform(0.0, 1.0)
    photons = rng.uniform(500.0, 5000.0, x.size)
    background = float(rng.uniform(2.0, 20.0))
    images = []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.05, x.size), y=y + rng.normal(0.0, 0.05, x.size),
                             photons=photons, sigma=sigma, background=background)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
    return images


def truth_neighbour_counts(truth, sigma):
    """Neighbour count of every ion by the fitter's rule, from its rounded true position."""
    ions = [fit_model.FitIon(species=0, x=int(np.floor(x + 0.5)), y=int(np.floor(y + 0.5)), amplitude=0,
                             background=0) for x, y in zip(truth.x, truth.y)]
    config = fit_model.FitConfig(psf_code=(frames.psf_code(sigma),) * 4, win_width=WIDTH, win_height=HEIGHT)
    return sorted(len(found) for found in fit_model.find_neighbours(ions, config))


def fitted_neighbour_counts(tb):
    """Neighbour counts of the ions that the float64 model fitted, frame by frame."""
    return [sorted(len(ion.fit.neighbours) for ion in entry["fitted"]) for entry in tb.model.frame_log]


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


async def send_back_to_back(dut, tb, images, label):
    """Send the frames with no gap and check that tready never went low."""
    beats = []
    for image in images:
        beats += frame_beats(image)
    tb.camera.send(beats)
    await tb.wait_cycles(1)
    tb.camera.measure = True
    while tb.camera.pending():
        await tb.wait_cycles(256)
    tb.camera.measure = False
    cycles = tb.camera.taken_cycles[-1] - tb.camera.taken_cycles[0] + 1
    dut._log.info("%s: %d pixels in %d cycles, tready low for %d cycles (first at %s)", label, len(beats),
                  cycles, tb.camera.ready_low_cycles, tb.camera.ready_low_first)
    tb.checker.expect(tb.camera.ready_low_cycles == 0, tb.cycle,
                      f"tready low for {tb.camera.ready_low_cycles} cycles, first at {tb.camera.ready_low_first}")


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
    await send_back_to_back(dut, tb, lattice_frames(16, 4, 3, seed, HEIGHT - 8.0), "64 ions in 2D")
    dut._log.info("64 ions in 2D: %.0f s of wall time", time.time() - started)
    await drain(tb, host, limit=200_000)
    await finish(tb, host)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def throughput_compact_crystal_2d(dut):
    """Back-to-back 512x64 frames of a compact 64-ion crystal at two widths, width 1.2, 9x9, four rounds"""
    seed = seed_from_env(1604)
    started = time.time()
    sigma = frames.SPECIES_SIGMA[0]
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 64, mode=1, species=1, fit_iters=4, poll_cycles=2000,
                              watchdog_cycles=800_000, extra=((REGS.SH_PSF, species_psf_word(1)),))
    await send_back_to_back(dut, tb, crystal_frames(8, 8, 3, seed, 2.0, sigma), "compact crystal in 2D")
    await drain(tb, host, limit=200_000)

    # Report how many ions the detector resolved and how heavy their fit was
    for number, counts in enumerate(fitted_neighbour_counts(tb)):
        dut._log.info("compact crystal frame %d: %d of 64 ions fitted, neighbours per ion %s", number,
                      len(counts), counts)
    dut._log.info("compact crystal: %.0f s of wall time", time.time() - started)
    await finish(tb, host)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def latency_32_ions_dense(dut):
    """32 ions of width 1.2 in a chain at five widths, 9x9, four rounds: every ion fitted, record within 20,000 cycles"""
    seed = seed_from_env(1605)
    started = time.time()
    sigma = frames.SPECIES_SIGMA[0]
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 32, species=1, fit_iters=4, poll_cycles=5000,
                              watchdog_cycles=600_000, extra=((REGS.SH_PSF, species_psf_word(1)),))
    images, truths = chain_frames(2, seed, 5.0, sigma, HEIGHT - 6.0)
    latencies = await record_latencies(dut, tb, images)
    dut._log.info("32-ion dense chain record latency on 512x64: worst %d cycles, limit %d; %.0f s of wall time",
                  max(latencies), LATENCY_LIMIT, time.time() - started)
    tb.checker.expect(max(latencies) <= LATENCY_LIMIT, tb.cycle,
                      f"record latency {max(latencies)} cycles, the specification's limit is {LATENCY_LIMIT}")
    await drain(tb, host, limit=100_000)

    # Check that the detector resolved every ion and every ion had all of its neighbours
    fitted = fitted_neighbour_counts(tb)
    for number, (counts, truth) in enumerate(zip(fitted, truths)):
        full = truth_neighbour_counts(truth, sigma)
        dut._log.info("dense chain frame %d: %d ions fitted, neighbours per ion %s, from the truth %s", number,
                      len(counts), counts, full)
        tb.checker.expect(counts == full, tb.cycle,
                          f"frame {number}: neighbour counts {counts}, the full chain gives {full}")
    tb.checker.expect(len(fitted) == len(truths), tb.cycle, f"{len(fitted)} frames fitted, {len(truths)} sent")
    await finish(tb, host)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def latency_32_ions_rows(dut):
    """32 ions in two staggered rows 7 pixels apart, four 9x9 species, four rounds: record within 20,000 cycles"""
    seed = seed_from_env(1603)
    started = time.time()
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 32, species=4, fit_iters=4, poll_cycles=5000,
                              watchdog_cycles=600_000, extra=((REGS.SH_PSF, species_psf_word(4)),))
    latencies = await record_latencies(dut, tb, zigzag_frames(2, seed, 7.0, HEIGHT - 6.0))
    dut._log.info("32-ion two-row record latency on 512x64: worst %d cycles, limit %d; %.0f s of wall time",
                  max(latencies), LATENCY_LIMIT, time.time() - started)
    tb.checker.expect(max(latencies) <= LATENCY_LIMIT, tb.cycle,
                      f"record latency {max(latencies)} cycles, the specification's limit is {LATENCY_LIMIT}")
    await drain(tb, host, limit=100_000)
    for number, counts in enumerate(fitted_neighbour_counts(tb)):
        dut._log.info("two rows frame %d: %d ions fitted, neighbours per ion %s", number, len(counts), counts)
    await finish(tb, host)
