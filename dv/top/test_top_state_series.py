"""Report series of three events against a partly full queue and an occupied pending register"""

import sys

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS, REPO_ROOT
from env.scene import frames
from env.scoreboard import compare_events_exact, describe_event
from env.state import chain_positions, gate_registers, report_events, state_registers
from state_track_util import KIND_ION_LOST, KIND_STATE_REPORT, check_window, coast_word, events_of, run_seed

sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
from pxt_model import EVENT_QUEUE_DEPTH, EventQueue, _offer, offers, scheduled_outcome  # noqa: E402

WIDTH, HEIGHT = 256, 16
IONS = 24
SIGMA = 1.2
PHOTONS = 2500.0
BACKGROUND = 3.0
FREE_FRAMES = 5
COAST = 2


def chain_frames(count, seed, gone_ion, gone_from, jitter=0.05):
    """A chain of IONS bright ions, of which gone_ion goes dark for good from frame gone_from."""
    rng = np.random.default_rng(seed)
    x, y = chain_positions(IONS, WIDTH, HEIGHT)
    images = []
    for number in range(count):
        photons = np.full(IONS, PHOTONS)
        if number >= gone_from:
            photons[gone_ion] = 0.0
        truth = frames.Truth(x=x + rng.normal(0.0, jitter, IONS), y=y + rng.normal(0.0, jitter, IONS),
                             photons=photons, sigma=SIGMA, background=BACKGROUND)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
    return images


async def take_beats(tb, count):
    """Let the sequencer take about count beats, then hold the stream again; returns the beats taken."""
    start = len(tb.sink.events)
    tb.sink.release()
    # Hold one beat early, because the ready of the cycle in which the hold is set is already driven
    while True:
        await tb.wait_cycles(1)
        if len(tb.sink.events) >= start + count - 1:
            break
    tb.sink.hold()
    await tb.wait_cycles(8)
    return len(tb.sink.events) - start


def series_meetings(raised, taken_before):
    """(queue fill, pending occupied, taken) of every state series offer, replayed on the model's queue."""
    queue = EventQueue(EVENT_QUEUE_DEPTH)
    meetings = []
    for first, events in offers(raised):
        for _ in range(sum(taken_before[first:first + len(events)])):
            queue.pop()
        if events[0] >> 60 == KIND_STATE_REPORT:
            queue._refill()
            fill, pending = len(queue.queue), bool(queue.pending)
            before = queue.state_dropped
            _offer(queue, events)
            meetings.append((fill, pending, queue.state_dropped == before, len(events)))
        else:
            _offer(queue, events)
    return meetings



@cocotb.test(timeout_time=120, timeout_unit="ms")
async def three_event_series_held(dut):
    """24 tracks under a held stream: series dropped on a partly full queue and behind an ion-lost event held pending"""
    seed = run_seed(2701)
    gone_ion, gone_from, count = 9, 9, 16
    images = chain_frames(count, seed, gone_ion, gone_from)
    registers = state_registers(aperture=5, rate=2, dark=16 * 75, bright=16 * 2300, band=(16 * 500, 16 * 2200))
    extra = ((REGS.TRACK_COAST, coast_word([COAST] * 4)),) + gate_registers(IONS) + registers
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, extra=extra)

    # Acquisition and its events with the stream free
    for number, image in enumerate(images[:FREE_FRAMES]):
        tb.camera.send(frame_beats(image))
        await drain(tb, host, settle_cycles=100)
        await check_window(tb, f"frame {number}")
    tb.sync_model()
    before = len(tb.model.events())
    tb.checker.expect(len(tb.sink.events) == before, tb.cycle,
                      f"{len(tb.sink.events)} events taken on a free stream, model raised {before}")
    seen_before = len(tb.sink.events)

    # Held stream: two frames fill the queue, two beats leave, and then an ion is lost while it is full
    # The series after the lost frame meets the ion-lost event in its pending register, and one beat then frees it
    tb.sink.hold()
    taken_log = []
    lost_frame = None
    for number in range(FREE_FRAMES, count):
        tb.camera.send(frame_beats(images[number]))
        await drain(tb, host, settle_cycles=100)
        await check_window(tb, f"frame {number}")
        tb.sync_model()
        raised_now = len(tb.model.events()) - before
        if lost_frame is None and events_of(tb.model.events()[before:], KIND_ION_LOST):
            lost_frame = number
        beats = 2 if number == FREE_FRAMES + 1 else 1 if lost_frame is not None and number == lost_frame + 1 else 0
        if beats:
            taken = await take_beats(tb, beats)
            taken_log.append((raised_now, taken))
            dut._log.info("frame %d: %d events raised since the hold, %d beats taken", number, raised_now, taken)
    tb.sync_model()
    raised = tb.model.events()[before:]
    taken_before = [0] * len(raised)
    for index, taken in taken_log:
        if index < len(raised):
            taken_before[index] += taken
    tb.sink.release()
    await tb.wait_cycles(400)

    # Compare with the model's queue on the same schedule
    expected, dropped, state_dropped = scheduled_outcome(raised, taken_before)
    seen = tb.sink.events[seen_before:]
    for event in seen:
        dut._log.info("event %s", describe_event(event))
    meetings = series_meetings(raised, taken_before)
    dut._log.info("series offers (queue fill, pending occupied, taken, events): %s", meetings)
    series = report_events(raised)
    tb.checker.expect(all(events == 3 for _, _, _, events in meetings), tb.cycle,
                      f"series of other than three events: {meetings}")
    tb.checker.expect(any(0 < fill < EVENT_QUEUE_DEPTH and not pending and not taken
                          for fill, pending, taken, _ in meetings), tb.cycle,
                      "no series was dropped on a partly full queue")
    tb.checker.expect(any(pending and not taken for _, pending, taken, _ in meetings), tb.cycle,
                      "no series met an occupied pending register")
    tb.checker.expect(len(events_of(raised, KIND_ION_LOST)) == 1, tb.cycle,
                      f"{len(events_of(raised, KIND_ION_LOST))} ion-lost events, expected one")
    compare_events_exact(tb, seen, expected)
    counted = await tb.read_ok(REGS.CNT_STATE_DROPPED)
    tb.checker.expect(counted == state_dropped, tb.cycle, f"CNT_STATE_DROPPED {counted}, expected {state_dropped}")
    counted = await tb.read_ok(REGS.CNT_EVENTS_DROPPED)
    tb.checker.expect(counted == dropped, tb.cycle, f"CNT_EVENTS_DROPPED {counted}, expected {dropped}")
    dut._log.info("%d series events raised, %d series and %d frame-done events dropped", len(series),
                  state_dropped, dropped)
    await finish(tb, host, events="held")
