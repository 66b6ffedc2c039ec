"""Result stream held across state-changing and frame-done events"""

import random
import sys

import cocotb

from env.camera import frame_beats, malformed_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS, REPO_ROOT
from env.scene import dark_ion_frames
from env.scoreboard import KIND_ION_LOST, compare_events_exact, describe_event
from env.tb import seed_from_env

sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
from pxt_model import held_stream_events

# One coast limit for every species
EVERY_SPECIES = 0x01010101

WIDTH, HEIGHT, IONS = 96, 24, 4
FRAMES = 14


def stream(seed, rng):
    """Frames where ion 1 goes dark for good, with three malformed frames in between."""
    images = dark_ion_frames(IONS, FRAMES, WIDTH, HEIGHT, seed, dark_index=1, dark_frames=(3, FRAMES))
    chunks = []
    for number, image in enumerate(images):
        if number in (2, 6, 9):
            chunks.append(malformed_beats(image, ("short_line", "long_line", "missing_start")[number % 3], rng)[0])
        chunks.append(frame_beats(image))
    return chunks


async def send_one_at_a_time(tb, host, chunks):
    """Let each frame finish before the next, so events are raised in the model's order."""
    for chunk in chunks:
        tb.camera.send(chunk)
        await drain(tb, host, settle_cycles=100)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def events_held_throughout(dut):
    """Every event is raised while the sequencer holds the stream, then it lets go"""
    seed = seed_from_env(701)
    rng = random.Random(seed)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, extra=((REGS.TRACK_COAST, EVERY_SPECIES),))
    tb.sink.hold()
    await send_one_at_a_time(tb, host, stream(seed, rng))
    dut._log.info("cycle %d: all frames done, %d beats offered while held", tb.cycle, tb.sink.valid_cycles)
    tb.checker.expect(not tb.sink.events, tb.cycle, "events taken while tready was low")
    tb.sink.release()
    await tb.wait_cycles(200)

    tb.sync_model()
    raised = tb.model.events()
    expected, dropped = held_stream_events(raised)
    kinds = [event >> 60 for event in raised]
    tb.checker.expect(KIND_ION_LOST in kinds and len(raised) > 8, tb.cycle,
                      f"the scene raised {len(raised)} events, kinds {kinds}: not enough to fill the queue")
    for event in tb.sink.events:
        dut._log.info("event %s", describe_event(event))
    compare_events_exact(tb, tb.sink.events, expected)
    counted = await tb.read_ok(REGS.CNT_EVENTS_DROPPED)
    tb.checker.expect(counted == dropped, tb.cycle, f"CNT_EVENTS_DROPPED {counted}, expected {dropped}")
    status = await tb.read_ok(REGS.IRQ_STATUS)
    tb.checker.expect(bool(status & REGS.IRQ_EVENT_DROPPED) == bool(dropped), tb.cycle,
                      f"IRQ_STATUS {status:#x} with {dropped} events dropped")
    await finish(tb, host, events="held")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def events_long_random_holds(dut):
    """Random holds of hundreds to thousands of cycles: merge and drop rules"""
    seed = seed_from_env(702)
    rng = random.Random(seed)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, extra=((REGS.TRACK_COAST, EVERY_SPECIES),),
                              result_ready=0.6)
    tb.sink.long_hold = (0.002, (500, 4000))
    await send_one_at_a_time(tb, host, stream(seed, rng))
    tb.sink.long_hold = None
    await tb.wait_cycles(4200)
    dut._log.info("cycle %d: %d events taken", tb.cycle, len(tb.sink.events))
    await finish(tb, host, events="held")
