"""State report series on a full event queue and under result-stream backpressure"""

import sys

import cocotb

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS, REPO_ROOT
from env.scoreboard import compare_events_exact, describe_event
from env.state import (NEVER_LOST, chain_positions, expected_levels, gate_registers, readout_frames, report_events,
                       state_registers)
from state_track_util import run_seed, send_held

sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
from pxt_model import held_stream_outcome  # noqa: E402

WIDTH, HEIGHT, IONS = 96, 24, 4


def scene(seed, count, ions=IONS, width=WIDTH, height=HEIGHT, bright_probability=0.5, readout=None):
    x, y = chain_positions(ions, width, height)
    images, states, background = readout_frames(x, y, count, width, height, seed, sigma=1.2, readout=readout,
                                                background=(2.0, 5.0), bright_probability=bright_probability)
    photons = 140.0 if readout else 2500.0
    dark, bright = expected_levels(photons, background, 1.2, 5, error=(0.2, -0.2))
    registers = state_registers(aperture=5, rate=2, dark=dark, bright=bright, band=(16 * 20, 16 * 3000))
    return images, ((REGS.TRACK_COAST, NEVER_LOST),) + gate_registers(ions) + registers


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def full_queue_drops_series(dut):
    """Stream held while frames finish one at a time: series that find the queue full are dropped and counted"""
    seed = run_seed(2301)
    images, extra = scene(seed, 12, bright_probability=1.0)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, extra=extra)

    # Hold the stream once acquisition has passed
    before, seen_before = await send_held(tb, host, images, 5)

    tb.sync_model()
    raised = tb.model.events()[before:]
    expected, dropped, state_dropped = held_stream_outcome(raised)
    seen = tb.sink.events[seen_before:]
    for event in seen:
        dut._log.info("event %s", describe_event(event))
    tb.checker.expect(len(report_events(raised)) == len(images) - 5, tb.cycle,
                      f"model raised {len(report_events(raised))} state reports for {len(images) - 5} frames")
    tb.checker.expect(state_dropped > 0, tb.cycle, "no state series met a full queue, the test missed its point")
    compare_events_exact(tb, seen, expected)
    counted = await tb.read_ok(REGS.CNT_STATE_DROPPED)
    tb.checker.expect(counted == state_dropped, tb.cycle, f"CNT_STATE_DROPPED {counted}, expected {state_dropped}")
    counted = await tb.read_ok(REGS.CNT_EVENTS_DROPPED)
    tb.checker.expect(counted == dropped, tb.cycle, f"CNT_EVENTS_DROPPED {counted}, expected {dropped}")
    dut._log.info("%d state series and %d frame-done events dropped", state_dropped, dropped)
    await finish(tb, host, events="held")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def result_backpressure(dut):
    """Back-to-back frames of 8 ions while the sequencer takes events at random and holds for long"""
    seed = run_seed(2302)
    width, height = 128, 32
    images, extra = scene(seed, 20, ions=8, width=width, height=height, readout=(80.0, 200.0))
    tb, host = await bring_up(dut, seed, width, height, 8, extra=extra, result_ready=0.4, camera_gap=0.02)
    tb.sink.long_hold = (0.001, (800, 5000))
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        if number % 4 == 3:
            while tb.camera.pending() > 2 * width * height:
                await tb.wait_cycles(256)
    await drain(tb, host)
    tb.sink.long_hold = None
    tb.sink.ready_probability = 1.0
    await tb.wait_cycles(5200)
    held = tb.sink.valid_cycles - len(tb.sink.events)
    dut._log.info("cycle %d: %d events taken, %d cycles offered without ready", tb.cycle, len(tb.sink.events), held)
    tb.checker.expect(held > 100, tb.cycle, f"the stream was held for only {held} offered cycles")
    await finish(tb, host, events="held")
