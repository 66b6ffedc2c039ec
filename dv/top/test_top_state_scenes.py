"""State discrimination of readout scenes: window edges, saturated pixels and a species left out"""

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import frames, species_psf_word
from env.state import (NEVER_LOST, chain_positions, expected_levels, gate_registers, readout_frames, state_registers,
                       state_summary)
from state_track_util import run_seed

READOUT = (80.0, 200.0)
BACKGROUND = (2.0, 5.0)


async def run_readout(dut, seed, width, height, ions, images, registers, species=1, **options):
    """Send the frames back to back and compare records and events with the model."""
    extra = ((REGS.TRACK_COAST, NEVER_LOST), (REGS.SH_PSF, species_psf_word(species))) + gate_registers(ions)
    extra += tuple(registers)
    tb, host = await bring_up(dut, seed, width, height, ions, extra=extra, species=species, **options)
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        if number % 4 == 3:
            dut._log.info("cycle %d: %d frames queued, %d beats taken", tb.cycle, number + 1, len(tb.camera.taken))
            while tb.camera.pending() > 2 * width * height:
                await tb.wait_cycles(256)
    accepted, records, overflow = await drain(tb, host)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)
    tb.checker.expect(accepted == len(images), tb.cycle, f"{accepted} frames accepted of {len(images)} sent")
    tb.sync_model()
    totals = state_summary(tb.model.records())
    dut._log.info("model record state fields: %s", totals)
    await finish(tb, host)
    return tb, totals


def track_thresholds(tb, track):
    """Thresholds of one track of the model, frame by frame, where it was discriminated."""
    values = []
    for state in tb.model.discriminator.history:
        if track < len(state.tracks) and state.tracks[track].discriminated:
            values.append(state.tracks[track].threshold)
    return values


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def edge_ion_clipped_aperture(dut):
    """Ions on the left edge, in mid-window and in the bottom right corner with 9x9 apertures"""
    seed = run_seed(2201)
    width, height = 64, 32
    x, y = [0.3, width / 2, width - 1.0], [height / 2, height / 2, height - 0.6]
    images, states, background = readout_frames(x, y, 14, width, height, seed, sigma=1.2, readout=READOUT,
                                                background=BACKGROUND)
    dark, bright = expected_levels(140.0, background, 1.2, 9, error=(0.2, -0.2))
    registers = state_registers(aperture=9, rate=2, dark=dark, bright=bright, band=(16 * 20, 16 * 300))
    tb, totals = await run_readout(dut, seed, width, height, 3, images, registers, camera_gap=0.02)
    tb.checker.expect(totals["clipped"] > 0 and totals["discriminated"] > totals["clipped"], tb.cycle,
                      f"scene gave {totals}: no clipped aperture or no whole one")
    tb.checker.expect(totals["bright"] > 0 and totals["dark"] > 0, tb.cycle, f"scene gave {totals}: one class only")
    moved = track_thresholds(tb, 1)
    tb.checker.expect(len(set(moved)) > 2, tb.cycle, f"the middle track's threshold never moved: {moved}")
    tb.report_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def saturated_pixel_in_aperture(dut):
    """Ion 1 of 4 saturates the camera whenever it is bright: flagged, summed at the code values, levels held"""
    seed = run_seed(2202)
    width, height = 96, 32
    x, y = chain_positions(4, width, height, margin=12.0)
    images, states, background = readout_frames(x, y, 12, width, height, seed, sigma=1.2, readout=READOUT,
                                                background=BACKGROUND, extra_photons={1: frames.SATURATED_PHOTONS})
    dark, bright = expected_levels(140.0, background, 1.2, 7, error=(-0.2, 0.2))
    registers = state_registers(aperture=7, rate=1, dark=dark, bright=bright, band=(16 * 20, 16 * 300))
    tb, totals = await run_readout(dut, seed, width, height, 4, images, registers)
    tb.checker.expect(totals["saturated"] > 0, tb.cycle, f"scene gave {totals}: no saturated aperture")
    tb.checker.expect(totals["bright"] > 0 and totals["dark"] > 0, tb.cycle, f"scene gave {totals}: one class only")
    held = track_thresholds(tb, 1)
    tb.checker.expect(len(held) > 3, tb.cycle, f"the saturating track was discriminated in {len(held)} frames")
    tb.report_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def species_left_out(dut):
    """Six ions of two species, only species 0 enabled: species 1 reads no state, acquisition resets levels"""
    seed = run_seed(2203)
    width, height = 128, 32
    x, y = chain_positions(6, width, height)
    sigmas = np.array([1.2, 2.0] * 3)
    images, states, background = readout_frames(x, y, 16, width, height, seed, sigma=sigmas, readout=READOUT,
                                                background=BACKGROUND)
    dark, bright = expected_levels(140.0, background, 1.2, 5, error=(0.3, -0.3))
    registers = state_registers(enable=0x1, aperture=(5, 7, 5, 5), rate=(2, 2, 2, 2), dark=dark, bright=bright,
                                band=(16 * 20, 16 * 300))
    tb, totals = await run_readout(dut, seed, width, height, 6, images, registers, species=2,
                                   sizes=(7, 9, 9, 9))
    species = [(words[5 + 2 * n] >> 38) & 3 for _, _, words in tb.model.records() for n in range(6)]
    tb.checker.expect(0 < totals["discriminated"] < len(species), tb.cycle,
                      f"{totals['discriminated']} entries discriminated of {len(species)}, species {set(species)}")
    tb.checker.expect(totals["bright"] > 0 and totals["dark"] > 0, tb.cycle, f"scene gave {totals}: one class only")
    tb.report_errors()
