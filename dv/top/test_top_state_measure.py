"""State report latency, 2D throughput and record latency with discrimination on, on 512x64 frames"""

import copy
import time

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish, watch_head
from env.regs import REGS
from env.scene import frames, species_psf_word
from env.state import NEVER_LOST, report_events, state_registers
from state_track_util import run_seed

WIDTH, HEIGHT = 512, 64
REPORT_LIMIT = 1_000
LATENCY_LIMIT = 20_000
STATE_ALL = ((REGS.TRACK_COAST, NEVER_LOST),) + state_registers(enable=0xF, aperture=9, rate=2)


def lattice_frames(columns, rows, count, seed, bottom):
    """Frames of a rows x columns lattice of four species whose last row lies at y = bottom."""
    rng = np.random.default_rng(seed)
    x = np.tile(12.0 + (WIDTH - 24.0) / max(columns - 1, 1) * np.arange(columns), rows)
    y = np.repeat(bottom - 12.0 * np.arange(rows)[::-1], columns)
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


def tracked_lattice(tb, columns, count, seed, bottom, draws=16):
    """Frames of a one-row lattice that the model tracks in full on its own fit, and the seed they came from.

    The lattice is drawn from seed, then from seed + 1, seed + 2 and so on, and the first draw on
    whose frames after the first a copy of the configured model holds columns tracks is kept. A
    draw in which an ion stays untracked cannot show the latency of a full report."""
    for draw in range(draws):
        images = lattice_frames(columns, 1, count, seed + draw, bottom)
        model = copy.deepcopy(tb.model)
        model.ion_source = None
        beats = []
        for image in images:
            beats += frame_beats(image)
        model.push_beats(beats)
        model.flush()
        held = [len(state.tracks) for state in model.discriminator.history]
        tb.log.info("lattice from seed %d: the model holds %s tracks per frame", seed + draw, held)
        if held[1:] and all(tracks == columns for tracks in held[1:]):
            return images, seed + draw
    raise AssertionError(f"no lattice from seeds {seed} to {seed + draws - 1} is tracked in full by the model")


async def bring_up_heavy(dut, seed, ions, mode=0, watchdog=800_000, poll_cycles=2000):
    """Four 9x9 species, four rounds and every species discriminated with 9x9 apertures."""
    return await bring_up(dut, seed, WIDTH, HEIGHT, ions, mode=mode, species=4, fit_iters=4, poll_cycles=poll_cycles,
                          watchdog_cycles=watchdog, extra=((REGS.SH_PSF, species_psf_word(4)),) + STATE_ALL)


def report_latencies(tb, first_beat, count):
    """Cycles from each frame's last pixel to the last event of its state series, None when none left."""
    pixels = WIDTH * HEIGHT
    arrivals = {}
    for event, cycle in zip(tb.sink.events, tb.sink.cycles):
        if event >> 60 == 6 and (event >> 55) & 1:
            arrivals[event & 0xFFFFFFFF] = cycle
    latencies = []
    for number in range(count):
        last_pixel = tb.camera.taken_cycles[first_beat + (number + 1) * pixels - 1]
        arrival = arrivals.get(number)
        latencies.append(None if arrival is None else arrival - last_pixel)
    return latencies


async def send_back_to_back(tb, images):
    beats = []
    for image in images:
        beats += frame_beats(image)
    first = len(tb.camera.taken)
    tb.camera.send(beats)
    await tb.wait_cycles(1)
    tb.camera.measure = True
    while tb.camera.pending():
        await tb.wait_cycles(256)
    tb.camera.measure = False
    return first, len(beats)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def report_latency_32_ions_linear(dut):
    """32 ions on the last rows of back-to-back 512x64 frames: each state report within 1,000 cycles of the last pixel

    The lattice is the first draw that the model tracks in full (see tracked_lattice), so the run
    still checks that the block holds all 32 tracks."""
    seed = run_seed(2501)
    started = time.time()
    tb, host = await bring_up_heavy(dut, seed, 32)
    tb.require_model()
    images, drawn = tracked_lattice(tb, 32, 4, seed, HEIGHT - 5.0)
    dut._log.info("lattice drawn from seed %d", drawn)
    first, count = await send_back_to_back(tb, images)
    await drain(tb, host, limit=200_000)
    latencies = report_latencies(tb, first, len(images))
    for number, latency in enumerate(latencies):
        tb.log.info("frame %d: state report %s cycles after its last pixel", number, latency)
    worst = max((value for value in latencies if value is not None), default=None)
    dut._log.info("32 ions, linear, back-to-back 512x64: worst state report latency %s cycles, limit %d; "
                  "tready low for %d cycles; %.0f s of wall time", worst, REPORT_LIMIT, tb.camera.ready_low_cycles,
                  time.time() - started)
    tb.checker.expect(None not in latencies and worst <= REPORT_LIMIT, tb.cycle,
                      f"state report latencies {latencies}, limit {REPORT_LIMIT}")
    tb.sync_model()
    held = [len(state.tracks) for state in tb.model.discriminator.history]
    dut._log.info("tracks held per frame: %s", held)
    tb.checker.expect(len(held) == len(images) and all(tracks == 32 for tracks in held[1:]), tb.cycle,
                      f"the model held {held} tracks per frame, not 32 from the second frame on")
    await finish(tb, host)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def throughput_64_ions_2d(dut):
    """Back-to-back 512x64 frames of a 4x16 crystal in 2D mode with discrimination on: tready stays high"""
    seed = run_seed(2502)
    started = time.time()
    tb, host = await bring_up_heavy(dut, seed, 64, mode=1)
    images = lattice_frames(16, 4, 3, seed, HEIGHT - 8.0)
    first, count = await send_back_to_back(tb, images)
    cycles = tb.camera.taken_cycles[-1] - tb.camera.taken_cycles[first] + 1
    dut._log.info("64 ions in 2D with discrimination: %d pixels in %d cycles, tready low for %d cycles "
                  "(first at %s); %.0f s", count, cycles, tb.camera.ready_low_cycles, tb.camera.ready_low_first,
                  time.time() - started)
    tb.checker.expect(tb.camera.ready_low_cycles == 0, tb.cycle,
                      f"tready low for {tb.camera.ready_low_cycles} cycles, first at {tb.camera.ready_low_first}")
    await drain(tb, host, limit=300_000)
    latencies = report_latencies(tb, first, len(images))
    dut._log.info("64 ions in 2D: state report latencies %s cycles", latencies)
    tb.checker.expect(len(report_events(tb.sink.events)) >= 7 * (len(images) - 1), tb.cycle,
                      f"{len(report_events(tb.sink.events))} state report events for {len(images)} frames of 64 tracks")
    await finish(tb, host)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def record_latency_32_ions(dut):
    """32 ions on the last rows, frames sent alone: record within 20,000 cycles of the last pixel with discrimination on"""
    seed = run_seed(2503)
    started = time.time()
    tb, host = await bring_up_heavy(dut, seed, 32, watchdog=600_000, poll_cycles=5000)
    changes, stop = [], []
    cocotb.start_soon(watch_head(tb, changes, stop))
    latencies = []
    for number, image in enumerate(lattice_frames(32, 1, 3, seed, HEIGHT - 6.0)):
        tb.camera.send(frame_beats(image))
        while tb.camera.pending():
            await tb.wait_cycles(64)
        last_pixel = tb.camera.taken_cycles[-1]
        while len(changes) <= number:
            await tb.wait_cycles(16)
        latencies.append(changes[number][0] - last_pixel)
        dut._log.info("frame %d: last pixel at cycle %d, record published by cycle %d: %d cycles",
                      number, last_pixel, changes[number][0], latencies[-1])
    stop.append(True)
    dut._log.info("32-ion record latency with discrimination on: worst %d cycles, limit %d (RING_HEAD read back "
                  "to back); %.0f s of wall time", max(latencies), LATENCY_LIMIT, time.time() - started)
    tb.checker.expect(max(latencies) <= LATENCY_LIMIT, tb.cycle,
                      f"record latency {max(latencies)} cycles, the specification's limit is {LATENCY_LIMIT}")
    await drain(tb, host, limit=100_000)
    await finish(tb, host)
