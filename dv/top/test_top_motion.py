"""Micromotion averages, alarms, events and record words"""

import copy
import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

from env.apb import ApbTransfer
from env.camera import frame_beats, malformed_beats
from env.flow import bring_up, drain, finish
from env.motion import (
    chain_ions,
    entry_near,
    log_motion,
    motion_entries,
    motion_events,
    motion_registers,
    moving,
    render_scene,
)
from env.regs import REGS
from env.scene import SCENE_REGISTERS, SCENE_SETUP, psf_word, species_psf_word
from env.scoreboard import KIND_REORDER, compare_events_exact, describe_event
from env.tb import RESET_QUIET_CYCLES, mode_word, seed_from_env
from env.width_probe import WidthRoundProbe
from review_util import check_before_reset, frames as frames_module, pxt_model as pm

# One coast limit for every species
EVERY_SPECIES = 0x01010101

ACQUIRE = 0x00030400
REORDER = 0x00020400


def scene_registers(species=1, coast=3, **motion):
    return ((REGS.SH_PSF, species_psf_word(species)), (REGS.TRACK_COAST, coast * EVERY_SPECIES)) + \
        motion_registers(**motion)


# Scenes

def alarm_scene(seed):
    """Ion 1 of 4 moves diagonally in frames 2 to 7 and is still before and after.

    At the default seed its alarm rises in frame 2, the frame of the order-acquired event."""
    ions = chain_ions(4, 96, 24)
    ions[1].amplitude = moving(range(2, 8), 1.2)
    ions[1].direction = np.pi / 6
    return ions, render_scene(ions, 14, 96, 24, seed)


def lost_and_merged_scene(seed):
    """Ion 2 of 5 moves along y throughout; ion 1 goes dark, is lost and comes back as a new track."""
    ions = chain_ions(5, 128, 32)
    ions[2].amplitude = moving(range(1, 14), 1.2)
    ions[2].direction = np.pi / 2
    ions[1].dark = tuple(range(5, 10))
    return ions, render_scene(ions, 14, 128, 32, seed)


def reorder_scene(seed, swap_frame=4, transit=3, offset=0.6):
    """Ions 1 and 2 trade places while ion 3, beside them, moves along y."""
    ions = chain_ions(5, 128, 32, photons=4000.0, species=(0, 1, 0, 1, 0))
    ions[3].amplitude = moving(range(0, 12), 1.3)
    ions[3].direction = np.pi / 2
    left, right = ions[1], ions[2]
    for frame in range(12):
        step = min(max(frame - swap_frame + 1, 0), transit + 1) / (transit + 1)
        shift = step * (right.x - left.x)
        lift = offset * np.sin(np.pi * step)
        left.path[frame] = (left.x + shift, left.y + lift)
        right.path[frame] = (right.x - shift, right.y - lift)
    return ions, render_scene(ions, 12, 128, 32, seed)


def steady_scene(seed, count=4, width=96, height=24, frames=12, mover=1, amplitude=1.2):
    """One ion of a chain moves along x in every frame."""
    ions = chain_ions(count, width, height)
    ions[mover].amplitude = moving(range(frames), amplitude)
    return ions, render_scene(ions, frames, width, height, seed)


def toggling_scene(seed, frames=6):
    """Eight ions that all move in odd frames and stand still in even ones."""
    ions = chain_ions(8, 128, 24, margin=10.0)
    for ion in ions:
        ion.amplitude = moving(range(1, frames, 2), 1.3)
    return ions, render_scene(ions, frames, 128, 24, seed)


# Steps

async def send_all(tb, images):
    height, width = images[0].shape
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        tb.log.info("cycle %d: frame %d queued", tb.cycle, number)
        while tb.camera.pending() > 2 * width * height:
            await tb.wait_cycles(256)


async def send_one_at_a_time(tb, host, chunks):
    for chunk in chunks:
        tb.camera.send(chunk)
        await drain(tb, host, settle_cycles=100)


def model_motion(tb):
    tb.sync_model()
    return motion_events(tb.model.events())


def expect_motion(tb, want, label):
    """The model's motion events must be want, so that the scene tests what it claims."""
    seen = model_motion(tb)
    tb.log.info("model motion events (frame, site, rose): %s", seen)
    tb.checker.expect(seen == want, tb.cycle, f"{label}: model motion events {seen}, scene planned {want}")
    return seen


def expect_motion_shape(tb, rule, plan, label):
    """The model's motion events must fit rule, a test of the list that plan describes."""
    seen = model_motion(tb)
    tb.log.info("model motion events (frame, site, rose): %s", seen)
    tb.checker.expect(rule(seen), tb.cycle, f"{label}: model motion events {seen}, scene planned {plan}")
    return seen


def preview(tb, segments):
    """A copy of the configured model run on its own fit over segments of (writes, images)."""
    model = copy.deepcopy(tb.model)
    model.ion_source = None
    for writes, images in segments:
        for addr, value in writes:
            model.write(addr, value)
        beats = []
        for image in images:
            beats += frame_beats(image)
        model.push_beats(beats)
        model.flush()
    return model


def first_scene(tb, seed, draw, meets, label, draws=8):
    """The first of draws 0, 1, 2 and so on whose preview in the model meets the scene's plan.

    Draw 0 is the scene of seed itself, so a seed whose scene meets the plan
    runs that scene unchanged. A scene can still miss the plan on the
    block's own ions, and the checks after the run then fail it instead of
    passing unseen."""
    for number in range(draws):
        scene = draw(number)
        if meets(preview(tb, scene[-1]), scene[0]):
            tb.log.info("%s: draw %d of seed %d meets its plan in the model", label, number, seed)
            return scene
        tb.log.info("%s: draw %d of seed %d misses its plan in the model, drawing again", label, number, seed)
    raise AssertionError(f"no {label} of {draws} draws from seed {seed} meets its plan in the model")


def log_estimates(tb):
    deviations = tb.model.motion_deviations
    worst = max((max(abs(dx), abs(dy)) for dx, dy in deviations), default=0.0)
    cases = tb.model.motion_cases
    tb.log.info("%d motion estimates compared with the float64 width rounds, largest offset %.5f px^2 "
                "(limit %.5f), %d with a singular last round, %d of them clipped before", len(deviations), worst,
                pm.MOTION_TOLERANCE, cases["singular last round"], cases["clip before a singular last round"])
    tb.checker.expect(deviations, tb.cycle, "no motion estimate was compared with the float64 width rounds")


def first_alarm(alarms):
    """Index of the first record with the alarm set, or None."""
    return alarms.index(1) if 1 in alarms else None


def alarm_frames(records, x):
    """Alarm of the entry nearest x in every record, None where there is none."""
    out = []
    for _, _, words in records:
        entry = entry_near(words, x)
        out.append(None if entry is None else entry.alarm)
    return out


# Tests

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def alarm_rises_and_falls(dut):
    """A moving ion's alarm rises with the order-acquired event and falls once the ion has stood still"""
    seed = seed_from_env(3101)
    ions, (images, _) = alarm_scene(seed)
    tb, host = await bring_up(dut, seed, 96, 24, 4, extra=scene_registers(rounds=2, rate=1, limit=0.4),
                              result_ready=0.8)
    await send_all(tb, images)
    await drain(tb, host)
    log_motion(tb, host.records, [ion.x for ion in ions])
    events = expect_motion_shape(
        tb, lambda seen: [event[1:] for event in seen] == [(1, 1), (1, 0)] and 2 <= seen[0][0] <= 7 <= seen[1][0],
        "a rise of site 1 while it moves and its fall once it stands still", "alarm scene")
    acquired = [pm.decode_event(e)[3] for e in tb.model.events() if e >> 60 == pm.EV_ORDER_ACQUIRED]
    tb.checker.expect(acquired == [2], tb.cycle, f"model order acquired in frames {acquired}")
    seen = motion_events(tb.sink.events)
    tb.checker.expect(seen == events, tb.cycle, f"motion events {seen}, model {events}")
    log_estimates(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def lost_and_merged_beside_mover(dut):
    """A track lost and a new one merged in beside a moving ion: its average and alarm follow the track"""
    seed = seed_from_env(3102)
    ions, (images, _) = lost_and_merged_scene(seed)
    tb, host = await bring_up(dut, seed, 128, 32, 5, extra=scene_registers(coast=1, rounds=1, rate=1, limit=0.4))
    await send_all(tb, images)
    await drain(tb, host)
    log_motion(tb, host.records, [ion.x for ion in ions])
    tb.sync_model()
    model_records = tb.model.records()

    # The scene must renumber the moving ion while its alarm is set
    mover = ions[2].x
    sites = [entry_near(words, mover).site for _, _, words in model_records]
    alarms = alarm_frames(model_records, mover)
    tb.log.info("moving ion's site %s, alarm %s", sites, alarms)
    tb.checker.expect(sites[4] == 2 and 1 in sites and sites[-1] == 2, tb.cycle,
                      f"moving ion at sites {sites}: the scene did not renumber it")
    rise = first_alarm(alarms)
    tb.checker.expect(rise is not None and rise <= 4 and all(alarms[rise:]), tb.cycle,
                      f"model alarm of the moving ion {alarms}")
    expect_motion(tb, [(rise, 2, 1)] if rise is not None else [], "lost and merged scene")
    lost = [pm.decode_event(e)[2] for e in tb.model.events() if e >> 60 == pm.EV_ION_LOST]
    tb.checker.expect(lost == [1], tb.cycle, f"model ion-lost payloads {lost}")

    # The block's own records show the same
    seen = alarm_frames(host.records, mover)
    tb.checker.expect(seen == alarms, tb.cycle, f"alarm of the entry at the moving ion {seen}, model {alarms}")
    log_estimates(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def reorder_beside_mover(dut):
    """Two ions trade places beside a moving ion: the reorder leaves the averages with their tracks"""
    seed = seed_from_env(3103)
    extra = scene_registers(species=2, rounds=2, enable=0x3, rate=1, limit=0.35) + \
        ((REGS.ACQUIRE, ACQUIRE), (REGS.REORDER, REORDER))
    tb, host = await bring_up(dut, seed, 128, 32, 5, species=2, fit_iters=2, extra=extra)

    # Draw a scene with a reorder and one rise of the mover only
    def draw(number):
        ions, (images, _) = reorder_scene(seed + number)
        return ions, [((), images)]

    def meets(model, ions):
        reorders = [e for e in model.events() if e >> 60 == KIND_REORDER]
        rise = first_alarm(alarm_frames(model.records(), ions[3].x))
        return bool(reorders) and rise is not None and rise <= 3 and \
            motion_events(model.events()) == [(rise, 3, 1)]

    ions, [(_, images)] = first_scene(tb, seed, draw, meets, "reorder scene")
    await send_all(tb, images)
    await drain(tb, host)
    for event in tb.sink.events:
        if event >> 60:
            dut._log.info("event %s", describe_event(event))
    log_motion(tb, host.records, [ion.x for ion in ions])
    tb.sync_model()
    reorders = [pm.decode_event(e)[3] for e in tb.model.events() if e >> 60 == KIND_REORDER]
    tb.checker.expect(reorders, tb.cycle, "the model declared no reorder, the scene tests nothing")

    # The moving ion's average runs on across the reorder, in the model and in the block
    mover = ions[3].x
    rises = {}
    for label, records in (("model", tb.model.records()), ("block", host.records)):
        averages = [entry_near(words, mover).average for _, _, words in records]
        alarms = alarm_frames(records, mover)
        tb.log.info("%s: moving ion's alarm %s", label, alarms)
        rise = rises[label] = first_alarm(alarms)
        tb.checker.expect(rise is not None and rise <= 3 and all(alarms[rise:]), tb.cycle,
                          f"{label}: alarm of the moving ion {alarms}")
        for frame in reorders:
            if 0 < frame < len(averages):
                before, after = sum(averages[frame - 1]), sum(averages[frame])
                tb.checker.expect(after >= before / 2, tb.cycle,
                                  f"{label}: average of the moving ion {before:.3f} before the reorder of "
                                  f"frame {frame}, {after:.3f} after it")
    rise = rises["model"]
    expect_motion(tb, [(rise, 3, 1)] if rise is not None else [], "reorder scene")
    log_estimates(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def mode_change_clears(dut):
    """A change to 2D mode clears the tracks: the alarm goes without an event and rises again"""
    seed = seed_from_env(3104)
    ions, (images, _) = steady_scene(seed, frames=12, mover=2)
    tb, host = await bring_up(dut, seed, 96, 24, 4, extra=scene_registers(rounds=1, rate=1, limit=0.4))
    await send_one_at_a_time(tb, host, [frame_beats(image) for image in images[:6]])
    await tb.write(REGS.SH_MODE, mode_word(4, 1), expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0)
    await send_one_at_a_time(tb, host, [frame_beats(image) for image in images[6:]])
    log_motion(tb, host.records, [ion.x for ion in ions])
    tb.sync_model()
    cleared = [frame for _, frame, words in tb.model.records() if words[1] & pm.STATUS_TRACKS_CLEARED]
    tb.checker.expect(cleared == [0, 6], tb.cycle, f"model cleared the tracks in frames {cleared}")
    words = tb.model.records()[6][2]
    tb.checker.expect(not any(entry.alarm for entry in motion_entries(words)), tb.cycle,
                      "model alarm set in the frame that cleared the tracks")
    expect_motion_shape(
        tb, lambda seen: [event[1:] for event in seen] == [(2, 1), (2, 1)] and seen[0][0] < 6 <= seen[1][0],
        "one rise of site 2 before the clear in frame 6 and one after it", "mode change scene")
    log_estimates(tb)
    await finish(tb, host, events="exact")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def aborted_frames_move_nothing(dut):
    """Frames aborted in mid-frame beside a moving ion change no average, count or alarm"""
    seed = seed_from_env(3105)
    rng = random.Random(seed)
    ions, (images, _) = steady_scene(seed, frames=12, mover=1)
    tb, host = await bring_up(dut, seed, 96, 24, 4, extra=scene_registers(coast=1, rounds=2, rate=2, limit=0.4))
    chunks = []
    for number, image in enumerate(images):
        if number in (2, 5):
            chunks.append(malformed_beats(image, "short_line", rng)[0])
        if number == 8:
            chunks.append(malformed_beats(image, "line_count", rng)[0])
        chunks.append(frame_beats(image))
    await send_one_at_a_time(tb, host, chunks)
    log_motion(tb, host.records, [ion.x for ion in ions])
    tb.sync_model()

    # With a rate of 2 the alarm needs four estimates, so aborted frames counted as estimates would show
    frames = [frame for _, frame, _ in tb.model.records()]
    tb.checker.expect(len(frames) == 12 and frames[-1] == 14, tb.cycle, f"model records of frames {frames}")
    alarms = alarm_frames(tb.model.records(), ions[1].x)
    tb.log.info("model alarm of the moving ion %s", alarms)
    tb.checker.expect(first_alarm(alarms) == 3, tb.cycle, f"model alarm of the moving ion {alarms}")
    expect_motion(tb, [(4, 1, 1)], "aborted frame scene")
    log_estimates(tb)
    await finish(tb, host, events="exact")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def motion_events_merged_when_full(dut):
    """Eight alarms toggle every frame while the stream is held: motion events merge, frame-done ones drop"""
    seed = seed_from_env(3106)
    ions, (images, _) = toggling_scene(seed)
    tb, host = await bring_up(dut, seed, 128, 24, 8, extra=scene_registers(rounds=1, rate=0, limit=0.4))
    tb.sink.hold()
    await send_one_at_a_time(tb, host, [frame_beats(image) for image in images])
    tb.checker.expect(not tb.sink.events, tb.cycle, "events taken while tready was low")
    tb.sink.release()
    await tb.wait_cycles(200)
    log_motion(tb, host.records, [ion.x for ion in ions])

    tb.sync_model()
    raised = tb.model.events()
    expected, dropped = pm.held_stream_events(raised)
    rises = [event for event in motion_events(raised) if event[2]]
    tb.checker.expect(len(rises) >= 12 and len(motion_events(raised)) > 2 * pm.EVENT_QUEUE_DEPTH, tb.cycle,
                      f"the scene raised {len(motion_events(raised))} motion events: not enough to merge")
    merged = [event for event in expected if event >> 60 == pm.EV_MOTION and (event >> 56) & 0xF > 1]
    tb.checker.expect(merged, tb.cycle, "the model merged no motion events")
    for event in tb.sink.events:
        dut._log.info("event %s", describe_event(event))
    compare_events_exact(tb, tb.sink.events, expected)
    counted = await tb.read_ok(REGS.CNT_EVENTS_DROPPED)
    tb.checker.expect(counted == dropped, tb.cycle, f"CNT_EVENTS_DROPPED {counted}, expected {dropped}")
    log_estimates(tb)
    await finish(tb, host, events="held")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def motion_events_under_backpressure(dut):
    """The same toggling alarms with frames back to back, random ready and long holds of the result stream"""
    seed = seed_from_env(3107)
    ions, (images, _) = toggling_scene(seed, frames=10)
    tb, host = await bring_up(dut, seed, 128, 24, 8, extra=scene_registers(rounds=2, rate=0, limit=0.4),
                              result_ready=0.3)
    tb.sink.long_hold = (0.002, (300, 2000))
    await send_all(tb, images)
    await drain(tb, host)
    tb.sink.long_hold = None
    await tb.wait_cycles(2200)
    tb.log.info("cycle %d: %d events taken", tb.cycle, len(tb.sink.events))
    tb.checker.expect(len(model_motion(tb)) > 2 * pm.EVENT_QUEUE_DEPTH, tb.cycle,
                      f"the scene raised {len(model_motion(tb))} motion events")
    log_estimates(tb)
    await finish(tb, host, events="held")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def registers_changed_between_frames(dut):
    """ROUNDS, ENABLE, MOTION_RATE and MOTION_LIMIT changed between frames; estimator off clears without an event"""
    seed = seed_from_env(3108)
    ions, (images, _) = steady_scene(seed, frames=13, mover=1)
    tb, host = await bring_up(dut, seed, 96, 24, 4, extra=scene_registers(rounds=1, rate=1, limit=0.4))
    steps = {
        3: motion_registers(rounds=2, rate=1, limit=0.4),
        5: motion_registers(rounds=2, enable=0x2, rate=1, limit=0.4),
        7: motion_registers(rounds=1, rate=0, limit=0.4),
        9: motion_registers(rounds=1, rate=0, limit=2.0),
        11: motion_registers(rounds=0, rate=0, limit=0.4),
    }
    for number, image in enumerate(images):
        for addr, value in steps.get(number, ()):
            await tb.write(addr, value, expect_error=False)
        await send_one_at_a_time(tb, host, [frame_beats(image)])
    log_motion(tb, host.records, [ion.x for ion in ions])
    tb.sync_model()

    # Off for species 0 in frames 5, 6, 11 and 12: every motion word 0
    for _, frame, words in tb.model.records():
        if frame in (5, 6, 11, 12):
            count = (words[0] >> 32) & 0xFF
            tb.checker.expect(words[4 + 2 * count:4 + 3 * count] == [0] * count, tb.cycle,
                              f"model motion words of frame {frame} with the estimator off")
    expect_motion(tb, [(1, 1, 1), (7, 1, 1), (9, 1, 0)], "register scene")
    log_estimates(tb)
    await finish(tb, host, events="exact")


async def reset_in_width_round(dut, seed, width_round):
    """Reset inside frame 5's width round width_round, MOTION_CTRL read in cycle 1, then the scene again."""
    ions, (images, _) = steady_scene(seed, count=3, width=64, height=16, frames=12, mover=1)
    extra = scene_registers(rounds=2, rate=1, limit=0.4)
    tb, host = await bring_up(dut, seed, 64, 16, 3, extra=extra, fit_iters=2)
    probe = WidthRoundProbe(tb)
    for image in images[:5]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)

    # Time the width rounds of frame 4 against its ion stream
    fit = tb.ions.frames[4]
    after = tb.ions.frames[3].cycle
    rounds = {number: [run for run in probe.runs_after(after, number) if run[2] < fit.first_ion_cycle]
              for number in (1, 2)}
    tb.log.info("frame 4: start beat in cycle %d, width round 1 %s, width round 2 %s, first ion in cycle %d",
                fit.start_cycle, rounds[1], rounds[2], fit.first_ion_cycle)
    assert rounds[width_round], (
        f"frame 4: u_fitter.width_q showed no width round {width_round} between frame 3's end beat "
        f"(cycle {after}) and frame 4's first ion (cycle {fit.first_ion_cycle})")
    _, first, last = rounds[width_round][-1]
    length = last - first + 1
    into = random.Random(seed).randint(max(length // 4, 1), max(3 * length // 4, 1))
    tb.log.info("frame 4: width round %d ran %d cycles, so frame 5 is reset %d cycles into its own",
                width_round, length, into)

    # Wait for that cycle of frame 5's round
    sent = tb.cycle
    tb.camera.send(frame_beats(images[5]))
    depth = None
    while depth is None or depth < into:
        await tb.wait_cycles(1)
        depth = probe.running(width_round, tb.cycle)
        assert tb.ions.take(5) is None and tb.cycle - sent < 20_000, (
            f"frame 5 sent in cycle {sent}: u_fitter.width_q never ran width round {width_round} for {into} "
            f"cycles (runs since: {probe.runs_after(sent, 1) + probe.runs_after(sent, 2)}, "
            f"frame 5 {'complete' if tb.ions.take(5) else 'not complete'} in cycle {tb.cycle})")
    tb.checker.expect(tb.ions.current is None and tb.ions.take(5) is None, tb.cycle,
                      "frame 5 sent its start beat to the track table before the reset")

    # Reset in the round, after checking it still runs
    host.stop()
    await Timer(0.5, unit="ns")
    at_reset = probe.read()
    await tb.assert_reset(offset_ns=0.5)
    tb.log.info("cycle %d: reset %d cycles into width round %s of frame 5 (width round %d started in cycle %d)",
                tb.cycle, depth, at_reset, width_round, probe.runs[-1][1])
    tb.checker.expect(at_reset == width_round, tb.cycle,
                      f"u_fitter.width_q {at_reset} when rst_n fell, width round {width_round} expected")
    tb.camera.flush()
    await tb.wait_cycles(3)
    in_reset = probe.read()
    tb.checker.expect(in_reset == 0, tb.cycle, f"u_fitter.width_q {in_reset} with rst_n low, expected 0")
    old_model = tb.renew_model()
    host.after_reset()
    check_before_reset(tb, host, old_model)
    read = tb.apb.submit(ApbTransfer(REGS.MOTION_CTRL, False))
    await RisingEdge(tb.dut.clk)
    await Timer(0.5, unit="ns")
    tb.rst_n.set(1)
    rise_cycle = tb.cycle
    tb.log.info("cycle %d: rst_n released, MOTION_CTRL read offered from cycle 1", rise_cycle)
    await read.done.wait()
    read_end = None if read.end_cycle is None else read.end_cycle - rise_cycle
    tb.checker.expect(read_end == RESET_QUIET_CYCLES + 2 and not read.aborted, tb.cycle,
                      f"APB read offered in cycle 1 ended in cycle {read_end}, expected {RESET_QUIET_CYCLES + 2}")
    tb.checker.expect(read.rdata == REGS.MOTION_CTRL_RESET and read.slverr == 0, tb.cycle,
                      f"MOTION_CTRL after reset: {read.rdata} slverr {read.slverr}, reset value "
                      f"{REGS.MOTION_CTRL_RESET:#x}")
    for addr in (REGS.MOTION_RATE, REGS.MOTION_LIMIT(0), REGS.MOTION_BASE(0), REGS.MOTION_CONVERGE):
        value = await tb.read_ok(addr)
        want, _ = tb.model.read(addr)
        tb.checker.expect(value == want, tb.cycle, f"register {addr:#x} = {value} after reset, reset value {want:#x}")

    # The scene again: tracks and averages start afresh
    host.start()
    await tb.configure(64, 16, 3, ring_slots=tb.ring_slots, cal_offset=SCENE_SETUP["cal_offset"],
                       extra=SCENE_REGISTERS + extra, fit_iters=2)
    for image in images[6:]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    log_motion(tb, host.records, [ion.x for ion in ions])
    expect_motion(tb, [(1, 1, 1)], "scene after reset")
    log_estimates(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def reset_in_width_round_1(dut):
    """Reset inside frame 5's width round 1, seen in the fitter, MOTION_CTRL read in cycle 1, then the scene again"""
    await reset_in_width_round(dut, seed_from_env(3109), 1)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def reset_in_width_round_2(dut):
    """Reset inside frame 5's width round 2, seen in the fitter, MOTION_CTRL read in cycle 1, then the scene again"""
    await reset_in_width_round(dut, seed_from_env(3109), 2)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def limit_changed_on_coasting_track(dut):
    """A moving ion goes dark: a raised limit drops its alarm and a lowered one raises it while it coasts"""
    seed = seed_from_env(3112)
    ions = chain_ions(4, 96, 24)
    ions[1].amplitude = moving(range(0, 4), 1.2)
    ions[1].dark = tuple(range(4, 8))
    images, _ = render_scene(ions, 12, 96, 24, seed)
    tb, host = await bring_up(dut, seed, 96, 24, 4, extra=scene_registers(coast=6, rounds=1, rate=1, limit=0.4))
    steps = {5: motion_registers(rounds=1, rate=1, limit=3.0), 6: motion_registers(rounds=1, rate=1, limit=0.2),
             8: motion_registers(rounds=1, rate=1, limit=0.4)}
    for number, image in enumerate(images):
        for addr, value in steps.get(number, ()):
            await tb.write(addr, value, expect_error=False)
        await send_one_at_a_time(tb, host, [frame_beats(image)])
    log_motion(tb, host.records, [ion.x for ion in ions])
    tb.sync_model()
    coasting = [frame for _, frame, words in tb.model.records()
                if not motion_entries(words)[1].present]
    tb.checker.expect(coasting == [4, 5, 6, 7], tb.cycle, f"model: site 1 coasts in frames {coasting}")
    expect_motion_shape(tb, lambda seen: seen[:3] == [(1, 1, 1), (5, 1, 0), (6, 1, 1)] and len(seen) == 4
                        and seen[3][1:] == (1, 0) and seen[3][0] >= 8,
                        "a rise in frame 1, a fall in 5 and a rise in 6 while site 1 coasts, and a fall once "
                        "it is back and still", "coasting scene")
    log_estimates(tb)
    await finish(tb, host, events="exact")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def saturated_mover_never_averaged(dut):
    """A moving ion bright enough to saturate carries the saturated flag: no estimate, no alarm"""
    seed = seed_from_env(3113)
    ions = chain_ions(4, 96, 24)
    for ion in ions[1:3]:
        ion.amplitude = moving(range(0, 8), 1.2)
    ions[1].photons = frames_module.SATURATED_PHOTONS
    images, _ = render_scene(ions, 8, 96, 24, seed)
    tb, host = await bring_up(dut, seed, 96, 24, 4, extra=scene_registers(rounds=2, rate=0, limit=0.4))
    await send_all(tb, images)
    await drain(tb, host)
    log_motion(tb, host.records, [ion.x for ion in ions])
    flagged = await tb.read_ok(REGS.CNT_FLAGGED_PIXELS)
    tb.checker.expect(flagged, tb.cycle, "the bright ion flagged no pixel, the scene tests nothing")
    tb.sync_model()
    for _, frame, words in tb.model.records():
        entry = entry_near(words, ions[1].x)
        tb.checker.expect(entry is not None and entry.flags & pm.MOTION_SATURATED and entry.average == (0.0, 0.0),
                          tb.cycle, f"model frame {frame}: saturated mover {entry}")
    expect_motion(tb, [(0, 2, 1)], "saturated scene")
    log_estimates(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def clip_before_singular_last_round(dut):
    """A saturated ion of width 1.2 fitted as 2.0 clips in width round 1 and is singular in round 2

    Its steps in round 1 pass the 2 px² clip by about 1.8 px². The widths
    then shrink to 2 px², where the valid pixels around the flagged core hold
    a shape energy of about 0.016, below the 1/16 of a singular window. Every
    frame's estimate of that ion must carry the clip of round 1 with
    converged clear, which the model's comparison of every ion checks."""
    seed = seed_from_env(3115)
    frame_count = 4
    ions = chain_ions(4, 96, 24)
    ions[1].photons = 1.0e6
    images, _ = render_scene(ions, frame_count, 96, 24, seed)
    extra = ((REGS.SH_PSF, psf_word((2.0, 1.5, 1.5, 1.5))), (REGS.TRACK_COAST, 3 * EVERY_SPECIES)) + \
        motion_registers(rounds=2, rate=0, limit=0.4)
    tb, host = await bring_up(dut, seed, 96, 24, 4, fit_iters=4, extra=extra)
    await send_all(tb, images)
    await drain(tb, host)
    log_motion(tb, host.records, [ion.x for ion in ions])

    # Check that the model met the case in every frame
    tb.sync_model()
    tb.model.flush(partial=True)
    log_estimates(tb)
    reached = tb.model.motion_cases["clip before a singular last round"]
    tb.checker.expect(reached >= frame_count, tb.cycle,
                      f"{reached} estimates clipped before a singular last round, the scene planned {frame_count}")
    for _, frame, words in tb.model.records():
        entry = entry_near(words, ions[1].x)
        spoiled = pm.MOTION_CLIPPED | pm.MOTION_SINGULAR | pm.MOTION_SATURATED
        tb.checker.expect(entry is not None and entry.flags & spoiled == spoiled
                          and not entry.flags & pm.MOTION_CONVERGED, tb.cycle,
                          f"model frame {frame}: bright ion {entry}")
    expect_motion(tb, [], "singular scene")
    await finish(tb, host)


def random_segment(rng, seed, count, width, height, frames, species):
    """A chain whose ions start and stop moving at random, with random amplitude and direction."""
    ions = chain_ions(count, width, height, photons=float(rng.uniform(2500.0, 5000.0)), species=species)
    for ion in ions:
        amplitude = 0.0
        for frame in range(frames):
            if rng.random() < 0.3:
                amplitude = float(rng.choice([0.0, 0.6, 1.0, 1.4, 1.4]))
                ion.direction = float(rng.uniform(0.0, np.pi))
            if amplitude:
                ion.amplitude[frame] = amplitude
    return ions, render_scene(ions, frames, width, height, seed)


def random_motion_registers(rng, warm_up=False):
    """Random ROUNDS, enables, rates, limits, baselines and width threshold for two species.

    Most values let alarms change within a segment. Now and then a baseline of 0 or 15.9 px^2
    gives large positive or negative estimates, a rate of 7 holds an alarm down for 128
    estimates, and a limit of 0 or 63.9 px^2 keeps it up or down. With warm_up set both
    species are on and take rates of 2 to 4 (7 now and then), where the shifts of the warm-up
    differ from the rate, so that the averages of young tracks depend on the warm-up.

    Returns the writes and the four rates."""
    def pick(common, rare):
        return rare[int(rng.integers(0, len(rare)))] if rng.random() < 0.1 else \
            common[int(rng.integers(0, len(common)))]

    bases = [pick([sigma ** 2 + 1 / 12], [0.0, 15.9, float(rng.uniform(0.0, 8.0))])
             for sigma in (1.2, 2.0, 1.6, 1.4)]
    enable = 0x3 if warm_up else pick([0x3], [0x1, 0x2])
    rates = tuple(pick([2, 2, 3, 4], [7]) if warm_up and species < 2 else pick([0, 1, 1, 2], [3, 7])
                  for species in range(4))
    writes = motion_registers(rounds=int(rng.integers(1, 3)), enable=enable, rate=rates,
                              limit=tuple(pick([0.2, 0.4, 0.4, 0.8], [0.0, 63.9]) for _ in range(4)),
                              base=tuple(bases), converge=float(rng.choice([0.004, 0.0156, 0.25])))
    return writes, rates


SIZES = ((64, 16, 4), (96, 24, 6), (128, 32, 8))


def log_registers(tb, label, writes):
    tb.log.info("%s: %s", label, ", ".join(f"{addr:#x}={value:#x}" for addr, value in writes))


def rules_differ(records, ions, species, rates, frames):
    """Ions whose averages over the first frames differ between the warm-up and the first
    estimate at full weight, worked from their reported frame estimates."""
    spoiled = pm.MOTION_CLIPPED | pm.MOTION_SINGULAR | pm.MOTION_SATURATED
    ordered = sorted(records, key=lambda record: record[1])[:frames]
    differ = []
    for number, ion in enumerate(ions):
        entries = [entry_near(words, ion.x) for _, _, words in ordered]
        if any(entry is None for entry in entries):
            continue
        estimates = [(round(entry.frame[0] * 512), round(entry.frame[1] * 512),
                      bool(entry.present and entry.flags & pm.MOTION_ESTIMATED and not entry.flags & spoiled))
                     for entry in entries]
        rate = rates[species[number]]
        if averages_by_rule(estimates, rate) != averages_by_rule(estimates, rate, warm_up=False):
            differ.append(number)
    return differ


async def run_random(dut, seed, mode):
    rng = np.random.default_rng(seed)
    width, height, most = SIZES[int(rng.integers(0, len(SIZES)))]
    count = int(rng.integers(2, most + 1))
    species = tuple(int(s) for s in rng.integers(0, 2, count))
    writes, first_rates = random_motion_registers(rng, warm_up=True)
    extra = ((REGS.SH_PSF, species_psf_word(2)), (REGS.TRACK_COAST, 2 * EVERY_SPECIES)) + writes
    tb, host = await bring_up(dut, seed, width, height, count, mode=mode, species=2, fit_iters=2, extra=extra,
                              camera_gap=0.05, awready=0.7, wready=0.8, b_latency=(0, 8), result_ready=0.7)
    tb.log.info("%dx%d, mode %d, %d ions of species %s", width, height, mode, count, species)

    # Draw the segments, again from another seed while the model misses the plan
    def draw(number):
        source = rng if number == 0 else np.random.default_rng((seed, number))
        segments, first_ions = [], None
        for segment in range(4):
            segment_writes = random_motion_registers(source, warm_up=source.random() < 0.25)[0] \
                if segment else ()
            ions, (images, _) = random_segment(source, seed * 10 + segment + 100 * number, count, width, height, 8,
                                               species)
            first_ions = first_ions or ions
            segments.append((segment_writes, images))
        return (first_ions, ions), segments

    def meets(model, drawn):
        rises = [event for event in motion_events(model.events()) if event[2]]
        return len(rises) >= 2 and bool(rules_differ(model.records(), drawn[0], species, first_rates, 8))

    (first_ions, ions), segments = first_scene(tb, seed, draw, meets, "random segments")
    for segment, (segment_writes, images) in enumerate(segments):
        for addr, value in segment_writes:
            await tb.write(addr, value, expect_error=False)
        log_registers(tb, f"segment {segment}", segment_writes or writes)
        await send_all(tb, images)
        await drain(tb, host)
    log_motion(tb, host.records, [ion.x for ion in ions])
    events = model_motion(tb)
    tb.log.info("model motion events (frame, site, rose): %s", events)
    tb.checker.expect(len([event for event in events if event[2]]) >= 2, tb.cycle,
                      f"the random scenes raised only {events}")

    # Check that the first segment's averages depend on the warm-up
    differ = rules_differ(host.records, first_ions, species, first_rates, 8)
    tb.log.info("rates %s in segment 0, ions whose averages tell the rules apart: %s", first_rates[:2], differ)
    tb.checker.expect(differ, tb.cycle, "no ion of segment 0 tells the warm-up from the first estimate at full weight")
    log_estimates(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def random_motion_segments(dut):
    """Random chains and motion, random MOTION_* registers per segment, camera gaps and bus backpressure"""
    await run_random(dut, seed_from_env(3110), mode=0)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def random_motion_segments_2d(dut):
    """The random segments in 2D mode, where the events name tracks"""
    await run_random(dut, seed_from_env(3111), mode=1)


def averages_by_rule(estimates, rate, warm_up=True):
    """Reported averages, count and alarm of one track after each frame, worked from the tracking chapter.

    estimates holds (vx, vy, usable) per frame as Q5.9 integers. With warm_up
    clear the first estimate sets the average and every later one moves it by
    2^-rate, the rule before the warm-up, so that a scene can show that it
    tells the two apart."""
    means = [0, 0]
    count = 0
    out = []
    for vx, vy, usable in estimates:
        if usable:
            shift = min(rate, count.bit_length()) if warm_up else (0 if count == 0 else rate)
            means = [mean + ((value * 128 - mean) >> shift) for mean, value in zip(means, (vx, vy))]
            count = min(count + 1, 255)
        out.append((means[0] >> 7, means[1] >> 7, count))
    return out


def alarms_by_rule(averages, rate, limit):
    """Alarm after each frame from the averages and counts, with the rise and fall of the tracking chapter."""
    alarm = 0
    out = []
    for average_x, average_y, count in averages:
        total = average_x + average_y
        if not alarm and count >= 1 << rate and total >= limit:
            alarm = 1
        elif alarm and 4 * total < 3 * limit:
            alarm = 0
        out.append(alarm)
    return out


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def warm_up_weighs_early_estimates_alike(dut):
    """An ion that moves in frame 0 only, with k = 3: the warm-up of the average

    The record's averages of the mover must follow s = min(k, bit_length(c))
    on its own frame estimates, so frame 0 reports its estimate and frame 1
    the floor of the mean of the first two. The alarm must stay clear, where
    the first estimate at full weight would still hold the average above the
    limit when the count first allows the alarm (frame 7)."""
    seed = seed_from_env(3114)
    rate = 3
    limit = 0.36
    ions = chain_ions(4, 96, 24)
    ions[1].amplitude = moving(range(0, 1), 1.5)
    images, _ = render_scene(ions, 10, 96, 24, seed)
    tb, host = await bring_up(dut, seed, 96, 24, 4, extra=scene_registers(rounds=2, rate=rate, limit=limit))
    await send_all(tb, images)
    await drain(tb, host)
    log_motion(tb, host.records, [ion.x for ion in ions])

    # Collect the mover's own frame estimates and reported fields in Q5.9
    entries = [entry_near(words, ions[1].x) for _, _, words in sorted(host.records, key=lambda record: record[1])]
    missing = [frame for frame, entry in enumerate(entries) if entry is None or not entry.present]
    tb.checker.expect(len(entries) == 10 and not missing, tb.cycle,
                      f"{len(entries)} records, the mover is missing in frames {missing}")
    entries = [entry for entry in entries if entry is not None]
    spoiled = pm.MOTION_CLIPPED | pm.MOTION_SINGULAR | pm.MOTION_SATURATED
    estimates = [(round(entry.frame[0] * 512), round(entry.frame[1] * 512),
                  bool(entry.flags & pm.MOTION_ESTIMATED and not entry.flags & spoiled)) for entry in entries]
    reported = [(round(entry.average[0] * 512), round(entry.average[1] * 512), entry.alarm) for entry in entries]
    tb.checker.expect(len(estimates) >= 2 and estimates[0][2] and estimates[1][2], tb.cycle,
                      f"the scene needs its first two estimates taken, saw {estimates[:2]}")

    # Compare the averages and alarm with the rule worked from the specification
    limit_word = round(limit * 512)
    warm = averages_by_rule(estimates, rate)
    alarms = alarms_by_rule(warm, rate, limit_word)
    for frame, ((average_x, average_y, _), alarm, seen) in enumerate(zip(warm, alarms, reported)):
        tb.log.info("frame %d: estimate %s, average %d,%d alarm %d expected, %s seen", frame, estimates[frame][:2],
                    average_x, average_y, alarm, seen)
        tb.checker.expect(seen == (average_x, average_y, alarm), tb.cycle,
                          f"frame {frame}: average and alarm {seen}, the warm-up rule gives "
                          f"{(average_x, average_y, alarm)}")
    if len(estimates) >= 2 and estimates[0][2] and estimates[1][2]:
        first, second = estimates[0], estimates[1]
        tb.checker.expect(reported[0][:2] == first[:2], tb.cycle,
                          f"frame 0 average {reported[0][:2]}, the first estimate is {first[:2]}")
        mean = ((first[0] + second[0]) >> 1, (first[1] + second[1]) >> 1)
        tb.checker.expect(reported[1][:2] == mean, tb.cycle,
                          f"frame 1 average {reported[1][:2]}, the mean of the first two estimates is {mean}")

    # Check that the scene tells the rules apart
    full_weight = alarms_by_rule(averages_by_rule(estimates, rate, warm_up=False), rate, limit_word)
    tb.log.info("alarms with the warm-up %s, with the first estimate at full weight %s", alarms, full_weight)
    tb.checker.expect(not any(alarms) and first_alarm(full_weight) == 7, tb.cycle,
                      f"scene planned no alarm with the warm-up and a rise in frame 7 without it, "
                      f"worked {alarms} and {full_weight}")
    expect_motion(tb, [], "warm-up scene")
    seen = motion_events(tb.sink.events)
    tb.checker.expect(seen == [], tb.cycle, f"motion events {seen}, none expected")
    log_estimates(tb)
    await finish(tb, host)
