"""Levels read through the level window after every frame, at both ends of the band"""

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import frames
from env.state import NEVER_LOST, chain_positions, expected_levels, gate_registers, state_registers
from state_track_util import check_window, clamp_counts, run_seed

WIDTH, HEIGHT = 96, 24
SIGMA = 1.2
PHOTONS = 2500.0
APERTURE = 5
LOW_END = 16 * 20


def readout(x, y, count, seed, backgrounds, bright_probability, always_bright=(), tracking=3, jitter=0.05):
    """Frames with a background per frame; ions in always_bright are bright throughout."""
    rng = np.random.default_rng(seed)
    states = rng.random((count, x.size)) < bright_probability
    states[:tracking] = True
    states[:, list(always_bright)] = True
    images = []
    for number in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, jitter, x.size), y=y + rng.normal(0.0, jitter, y.size),
                             photons=np.where(states[number], PHOTONS, 0.0), sigma=SIGMA,
                             background=backgrounds[number])
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
    return images, states


async def run_frames(dut, seed, ions, images, registers):
    """Send the frames one at a time and compare the level window with the model after each."""
    extra = ((REGS.TRACK_COAST, NEVER_LOST),) + gate_registers(ions) + tuple(registers)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, ions, extra=extra)
    await check_window(tb, "after reset")
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        await drain(tb, host, settle_cycles=100)
        await check_window(tb, f"frame {number}")
    return tb, host


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def upper_band_end(dut):
    """Four ions bright throughout at a slow rate sit on the upper band end, and a background step drags the dark level"""
    seed = run_seed(2601)
    ions, count, step = 6, 20, 12
    backgrounds = [3.0] * step + [8.0] * (count - step)
    x, y = chain_positions(ions, WIDTH, HEIGHT)
    images, states = readout(x, y, count, seed, backgrounds, 0.5, always_bright=range(4))
    dark, bright = expected_levels(PHOTONS, backgrounds[0], SIGMA, APERTURE)
    high = (bright - dark) // 2
    registers = state_registers(aperture=APERTURE, rate=5, dark=dark, bright=bright, band=(LOW_END, high))
    dut._log.info("levels %d and %d, band %d to %d (Q15.4), background %.1f then %.1f from frame %d",
                  dark, bright, LOW_END, high, backgrounds[0], backgrounds[-1], step)
    tb, host = await run_frames(dut, seed, ions, images, registers)

    # The scene must hold both kinds of upper-end move, and some after the step
    counts = clamp_counts(tb.model, LOW_END, high)
    after_step = clamp_counts(tb.model, LOW_END, high, since=step)
    dut._log.info("updates ending on a band end (end, bright): %s, from the step on %s", counts, after_step)
    tb.checker.expect(counts.get(("high", 1), 0) >= 20 and counts.get(("high", 0), 0) > 0, tb.cycle,
                      f"too few updates on the upper band end: {counts}")
    tb.checker.expect(after_step.get(("high", 1), 0) > 0, tb.cycle,
                      "no bright update dragged the dark level after the background step")
    await finish(tb, host, events="exact")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def lower_band_end(dut):
    """A band whose lower end lies above the separation, so that every update pushes the other level out to it"""
    seed = run_seed(2602)
    ions, count = 4, 16
    backgrounds = [3.0] * count
    x, y = chain_positions(ions, WIDTH, HEIGHT)
    images, states = readout(x, y, count, seed, backgrounds, 0.5)
    dark, bright = expected_levels(PHOTONS, backgrounds[0], SIGMA, APERTURE)
    low = min(0xFFFF, 3 * (bright - dark) // 2)
    registers = state_registers(aperture=APERTURE, rate=2, dark=dark, bright=bright, band=(low, 0xFFFF))
    dut._log.info("levels %d and %d, band %d to %d (Q15.4)", dark, bright, low, 0xFFFF)
    tb, host = await run_frames(dut, seed, ions, images, registers)

    counts = clamp_counts(tb.model, low, 0xFFFF)
    dut._log.info("updates ending on a band end (end, bright): %s", counts)
    tb.checker.expect(counts.get(("low", 1), 0) > 0 and counts.get(("low", 0), 0) > 0, tb.cycle,
                      f"no bright or no dark update on the lower band end: {counts}")
    await finish(tb, host, events="exact")
