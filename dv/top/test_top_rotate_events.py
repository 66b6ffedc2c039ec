"""Rotation events and reset at the top level"""

import sys

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from env.camera import frame_beats
from env.flow import drain
from env.regs import REGS, REPO_ROOT
from env.scoreboard import compare_events_exact, describe_event
from rotate_util import (KIND_ROTATION, PAYLOAD_LOCKED, PAYLOAD_LOST, R, ROT_READ_BACK, ROT_REGISTERS, Scene,
                         bring_up, configure, constant, events_of, find_instance, finish_rotating,
                         frames_with, hex_disc, log_events, log_rotation, plan, rot_live, rotating_frames,
                         rotation_events)
from state_track_util import coast_word, levels_for, reset_then_read, run_seed, send_held, state_writes

sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
from pxt_model import held_stream_outcome  # noqa: E402

CORDIC_PORTS = ("cordic_start", "cordic_vector", "cordic_busy")
KIND_STATE_REPORT = 6
REPORT_LAST = 1 << 23


def jumping_angles(count, rate, jumps, size, first=0.2):
    """Crystal angle of each frame at a constant rate, with a lasting jump of size at each frame in jumps."""
    angles = []
    offset = 0.0
    for number in range(count):
        if number in jumps:
            offset += size
        angles.append(first + rate * number + offset)
    return angles


def full_queue_scene(seed):
    """Six ions at 0.05 rad a frame that jump by 0.4 rad five times, ROT_COAST 1."""
    rng = np.random.default_rng(seed)
    width, height, ions, count = 64, 32, 6, 19
    jumps = (4, 7, 10, 13, 16)
    points = hex_disc(ions, 8.0, rng)
    centre = (32.4, 15.7)
    photons = np.tile(rng.uniform(2500.0, 4000.0, ions), (count, 1))
    images, truths = rotating_frames(points, jumping_angles(count, 0.05, jumps, 0.4), constant(centre, count),
                                     constant((0, 0), count), photons, constant(1.5, ions), width, height, seed)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.ASSIGN_SKIP, 0x04000400)) + rot_live(coast=1)
    setup = dict(width=width, height=height, ions=ions, centre=centre, step=0.05, extra=extra)
    return Scene(images, setup, truths=truths, notes=dict(jumps=jumps, free=3))


def full_queue_plan(check, scene, records, raised):
    """The planned losses and locks, and a held stream on which rotation events merge and frame-done events drop."""
    want = []
    for jump in scene.notes["jumps"]:
        want += [(jump, PAYLOAD_LOST), (jump + 2, PAYLOAD_LOCKED)]
    seen = [item for item in rotation_events(raised) if item[0] >= scene.notes["free"]]
    check(seen == want, f"rotation events raised {seen}, planned {want}")
    check(frames_with(records, "lost") == list(scene.notes["jumps"]), f"lost in frames {frames_with(records, 'lost')}")
    expected, dropped, _ = held_stream_outcome([event for event in raised
                                                if event & 0xFFFFFFFF >= scene.notes["free"]])
    merged = [event for event in events_of(expected, KIND_ROTATION) if (event >> 56) & 0xF >= 2]
    check(merged and dropped > 0, f"{len(merged)} merged rotation events and {dropped} frame-done events dropped "
          "on the held stream, the test missed its point")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def full_queue_rotation_merged(dut):
    """Stream held while the rotation is lost and locked again five times: rotation events merge, frame-done events drop"""
    seed = run_seed(4201)
    scene = full_queue_scene(seed)
    tb, host = await bring_up(dut, seed, **scene.setup)

    # Hold the stream once the rotation is locked
    before, seen_before = await send_held(tb, host, scene.images, scene.notes["free"])

    tb.sync_model()
    records = tb.model.records()
    log_rotation(tb, records)
    raised = tb.model.events()[before:]
    log_events(tb, raised, "raised")
    expected, dropped, _ = held_stream_outcome(raised)
    full_queue_plan(lambda condition, message: plan(tb, condition, message), scene, records, tb.model.events())
    seen = tb.sink.events[seen_before:]
    for event in seen:
        dut._log.info("event %s", describe_event(event))
    compare_events_exact(tb, seen, expected)
    counted = await tb.read_ok(REGS.CNT_EVENTS_DROPPED)
    tb.checker.expect(counted == dropped, tb.cycle, f"CNT_EVENTS_DROPPED {counted}, expected {dropped}")
    await finish_rotating(tb, host, events="held")


def backpressure_scene(seed):
    """Eight ions at 0.5 rad a frame, discrimination on, jumps of 0.45 rad at frames 8 and 16, ROT_COAST 2."""
    rng = np.random.default_rng(seed)
    width, height, ions, count = 96, 32, 8, 24
    points = hex_disc(ions, 7.0, rng)
    centre = (47.6, 16.3)
    level = rng.uniform(2500.0, 4000.0, ions)
    photons = np.tile(level, (count, 1))
    for number in range(3, count):
        photons[number] = np.where(rng.random(ions) < 0.85, level, 0.0)

    # Light every ion around a jump, so that no track of an acquiring frame is missing an ion
    for jump in (8, 16):
        photons[jump - 1:jump + 4] = level
    images, truths = rotating_frames(points, jumping_angles(count, 0.5, (8, 16), 0.45), constant(centre, count),
                                     constant((0, 0), count), photons, constant(1.5, ions), width, height, seed)
    dark, bright = levels_for(3200.0, 4.0, 1.5, 5)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.ASSIGN_SKIP, 0x04000400))
    extra += state_writes(0x1, 5, dark, bright, rate=2, band=(16 * 300, 0xFFFF)) + rot_live(coast=2)
    setup = dict(width=width, height=height, ions=ions, centre=centre, step=0.5, extra=extra, result_ready=0.4,
                 camera_gap=0.02)
    return Scene(images, setup, truths=truths, photons=photons)


def backpressure_plan(check, scene, records, events):
    want = [(1, PAYLOAD_LOCKED), (9, PAYLOAD_LOST), (11, PAYLOAD_LOCKED), (17, PAYLOAD_LOST), (19, PAYLOAD_LOCKED)]
    check(rotation_events(events) == want, f"rotation events {rotation_events(events)}, planned {want}")

    # Expect nothing discriminated in the frame after a loss, as in the first frame of a new MODE
    reports = {event & 0xFFFFFFFF: [(e >> 32) & 0xFFFFFF for e in events_of(events, KIND_STATE_REPORT)
                                    if e & 0xFFFFFFFF == event & 0xFFFFFFFF]
               for event in events_of(events, KIND_STATE_REPORT)}
    for frame in (10, 18):
        check(reports.get(frame) == [REPORT_LAST], f"state report of acquiring frame {frame}: {reports.get(frame)}")
    check(any(payload & 0xFFFFF for frame in (11, 19) for payload in reports.get(frame, [])),
          f"no track discriminated in the frames after the acquiring ones: {reports.get(11)}, {reports.get(19)}")


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def result_backpressure(dut):
    """Eight ions at 0.5 rad a frame, discrimination on, two jumps lost and locked again, under random and long holds"""
    seed = run_seed(4202)
    scene = backpressure_scene(seed)
    width, height = scene.setup["width"], scene.setup["height"]
    images = scene.images
    tb, host = await bring_up(dut, seed, **scene.setup)
    tb.sink.long_hold = (0.001, (800, 5000))
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        if number % 4 == 3:
            while tb.camera.pending() > 2 * width * height:
                await tb.wait_cycles(256)
    await drain(tb, host, limit=60_000)
    tb.sink.long_hold = None
    tb.sink.ready_probability = 1.0
    await tb.wait_cycles(5200)
    held_cycles = tb.sink.valid_cycles - len(tb.sink.events)
    dut._log.info("cycle %d: %d events taken, %d cycles offered without ready", tb.cycle, len(tb.sink.events),
                  held_cycles)
    tb.checker.expect(held_cycles > 100, tb.cycle, f"the stream was held for only {held_cycles} offered cycles")

    tb.sync_model()
    records = tb.model.records()
    log_rotation(tb, records)
    backpressure_plan(lambda condition, message: plan(tb, condition, message), scene, records, tb.model.events())
    await finish_rotating(tb, host, events="held")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def reset_during_angle_estimate(dut):
    """Reset while the angle of a frame is being estimated; ROT_ANGLE read and a pixel offered in the first cycle after it"""
    seed = run_seed(4203)
    rng = np.random.default_rng(seed)
    width, height, ions, count, target = 64, 32, 6, 14, 5
    points = hex_disc(ions, 8.0, rng)
    centre = (31.8, 16.2)
    angles = [0.3 + 0.5 * number for number in range(count)]
    photons = np.tile(rng.uniform(2500.0, 4000.0, ions), (count, 1))
    images, _ = rotating_frames(points, angles, constant(centre, count), constant((0, 0), count), photons,
                                constant(1.5, ions), width, height, seed)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.ASSIGN_SKIP, 0x02000200))
    tb, host = await bring_up(dut, seed, width, height, ions, centre=centre, step=0.5, extra=extra,
                              camera_gap=0.02)
    cordic = find_instance(dut, CORDIC_PORTS)
    tb.checker.expect(cordic is not None, tb.cycle, f"no instance with {CORDIC_PORTS} in the design, so the "
                                                    "angle estimate cannot be found")
    assert cordic is not None, "angle estimate not observable"
    tb.log.info("angle unit found at %s", cordic._path)
    for image in images[:target]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    estimates_before = frames_with(tb.model.records(), "accepted")
    tb.log.info("accepted before the reset: %s", estimates_before)

    # Wait for the vectoring run of the target frame, then reset in the middle of it
    tb.camera.send(frame_beats(images[target]))
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        waited += 1
        assert waited < 200_000, "no vectoring run started for the frame"
        if int(cordic.cordic_start.value) == 1 and int(cordic.cordic_vector.value) == 1:
            break
    started = tb.cycle
    await tb.wait_cycles(6)
    busy = int(cordic.cordic_busy.value)
    tb.log.info("cycle %d: vectoring run started at cycle %d, busy %d", tb.cycle, started, busy)
    tb.checker.expect(busy == 1, tb.cycle, "the angle unit was not busy six cycles after its vectoring start")
    read = await reset_then_read(tb, host, R.ROT_ANGLE, "ROT_ANGLE", images[target + 1])
    tb.checker.expect(read.rdata == 0 and read.slverr == 0, tb.cycle,
                      f"ROT_ANGLE after reset: {read.rdata} slverr {read.slverr}, reset value 0")
    while tb.camera.pending():
        await tb.wait_cycles(16)

    # Read every rotating-mode register at its reset value, then run the scene again from a clear
    for name, addr in ROT_REGISTERS.items():
        value = await tb.read_ok(addr)
        want, _ = tb.model.read(addr)
        tb.checker.expect(value == want, tb.cycle, f"{name} = {value} after reset, reset value {want}")
    for name in ROT_READ_BACK:
        want, _ = tb.model.read(ROT_REGISTERS[name])
        tb.checker.expect(want == 0, tb.cycle, f"model {name} {want} after reset")
    host.start()
    await configure(tb, width, height, ions, centre=centre, step=0.5, extra=extra, ring_slots=tb.ring_slots)
    for image in images[target + 2:]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    records = tb.model.records()
    log_rotation(tb, records)
    numbers = [frame for _, frame, _ in records]
    plan(tb, frames_with(records, "acquired") == numbers[:1] and frames_with(records, "locked") == numbers[1:2],
         f"after reset: frames {numbers}, acquired {frames_with(records, 'acquired')}, "
         f"locked {frames_with(records, 'locked')}")
    await finish_rotating(tb, host)


SCENES = {
    "full_queue": (full_queue_scene, full_queue_plan, 4201),
    "backpressure": (backpressure_scene, backpressure_plan, 4202),
}
