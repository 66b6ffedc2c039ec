"""Rotating mode at the top level"""

import cocotb
import numpy as np

from env.flow import drain
from env.regs import REGS
from rotate_util import (ACQUIRE, FLAG_COASTING, FLAG_NEW, FLAG_PRESENT, KIND_REORDER, MODE_2D, MODE_LINEAR,
                         MODE_ROTATE, PAYLOAD_LOCKED, PAYLOAD_LOST, R, REORDER, Scene, angle_of, bring_up,
                         centre_words, check_angle_sequence, check_register_follows_record, cleared_frames,
                         compare_rotation_registers, constant, discriminated, entry_flags, events_of,
                         finish_rotating, frames_with, held, hex_disc, log_events, log_rotation, mode_of, mode_word,
                         plan, radians_of, rotating_frames, rotation, rotation_events, rot_live, send_scene,
                         signed24, species_sigmas, step_word, watch_angle)
from state_track_util import coast_word, levels_for, run_seed, state_writes

KIND_EXCHANGE = 6
EVERY_SPECIES = 0x01010101
NEVER_LOST = ((REGS.TRACK_COAST, coast_word((255,) * 4)),)


def steady_angles(count, rate, first=0.3):
    """Crystal angle of each frame for a constant rate."""
    return [first + rate * number for number in range(count)]


def readout(rng, level, count, first, probability):
    """Photons of each ion and frame: all lit before frame first, then each lit with probability."""
    photons = np.tile(level, (count, 1))
    for number in range(first, count):
        photons[number] = np.where(rng.random(level.size) < probability, level, 0.0)
    return photons


def state_on(photons=3200.0, background=4.0):
    dark, bright = levels_for(photons, background, 1.5, 5)
    return state_writes(0x1, 5, dark, bright, rate=2, band=(16 * 300, 0xFFFF))


def nearest_truth(truth, words, site):
    """Index of the truth ion nearest to an entry's reported position, and the distance."""
    word = words[4 + 2 * site]
    x, y = (word & 0x3FFFF) / 256, ((word >> 32) & 0x3FFFF) / 256
    distance = np.hypot(truth.x - x, truth.y - y)
    return int(np.argmin(distance)), float(np.min(distance))


def neighbour_pair(points, species):
    """The closest pair of ions of different species."""
    best = None
    for a in range(len(points)):
        for b in range(a + 1, len(points)):
            if species[a] == species[b]:
                continue
            distance = float(np.hypot(*(points[a] - points[b])))
            if best is None or distance < best[0]:
                best = (distance, a, b)
    return best[1], best[2]


def model_records(tb):
    tb.sync_model()
    return tb.model.records()


# Scenes, each with its plan
def swap_scene(seed):
    """Seven ions of two species at 0.5 rad a frame; two neighbours of different species exchange at frame 8."""
    rng = np.random.default_rng(seed)
    width, height, count, swap_frame = 64, 32, 16, 8
    species = [0, 1, 0, 1, 1, 0, 1]
    points = hex_disc(len(species), 8.5, rng)
    a, b = neighbour_pair(points, species)
    origin = (100, 40)
    centre = (100 + 32.4, 40 + 16.3)
    angles = steady_angles(count, 0.5)
    images, truths = [], []
    for number in range(count):
        placed = points.copy()
        if number >= swap_frame:
            placed[[a, b]] = placed[[b, a]]
        image, truth = rotating_frames(placed, [angles[number]], [centre], [origin],
                                       [rng.uniform(4000.0, 5000.0, len(species))], species_sigmas(species),
                                       width, height, seed + number)
        images += image
        truths += truth
    extra = ((REGS.ACQUIRE, ACQUIRE), (REGS.REORDER, REORDER), (REGS.TRACK_COAST, 3 * EVERY_SPECIES),
             (REGS.ASSIGN_SKIP, 0x02000200))
    setup = dict(width=width, height=height, ions=len(species), species=2, centre=centre,
                 step=0.5 * 1.004 + 0.002, origin=origin, extra=extra)
    return Scene(images, setup, truths=truths, notes=dict(species=species, swap_frame=swap_frame, rate=0.5))


def swap_plan(check, scene, records, events):
    count, swap_frame = len(scene.images), scene.notes["swap_frame"]
    check(frames_with(records, "acquired") == [0], f"acquiring frames {frames_with(records, 'acquired')}")
    check(frames_with(records, "locked") == [1], f"locked frames {frames_with(records, 'locked')}")
    check(frames_with(records, "accepted") == list(range(1, count)),
          f"accepted frames {frames_with(records, 'accepted')}")
    reorders = [(event & 0xFFFFFFFF, (event >> 53) & 7) for event in events_of(events, KIND_REORDER)]
    check(len(reorders) == 1 and reorders[0][1] == KIND_EXCHANGE and swap_frame <= reorders[0][0] <= swap_frame + 2,
          f"reorders {reorders}, exchange planted in frame {swap_frame}, to be declared within three frames")
    check(rotation_events(events) == [(1, PAYLOAD_LOCKED)], f"rotation events {rotation_events(events)}")
    rate, step = scene.notes["rate"], scene.setup["step"]
    omega = radians_of(rotation(records[-1][2])["omega"]) if records else 0.0
    check(abs(omega - rate) < abs(step - rate), f"ROT_RATE {omega:.5f} rad never moved from {step:.5f} towards "
          f"the true {rate}")


def aborted_scene(seed):
    """Six ions at 2.0 rad a frame with discrimination on; frame 6 aborted on its last line."""
    rng = np.random.default_rng(seed)
    width, height, ions, count, aborted = 64, 32, 6, 13, 6
    points = hex_disc(ions, 8.0, rng)
    centre = (31.6, 15.8)
    level = rng.uniform(2500.0, 4000.0, ions)
    photons = readout(rng, level, count, 4, 0.8)
    photons[aborted:aborted + 2] = level

    # The aborted frame takes a frame number, so the crystal turns through it
    images, truths = rotating_frames(points, steady_angles(count, 2.0), constant(centre, count),
                                     constant((0, 0), count), photons, constant(1.5, ions), width, height, seed)
    setup = dict(width=width, height=height, ions=ions, centre=centre, step=2.0, extra=NEVER_LOST + state_on())
    return Scene(images, setup, cut=(aborted,), truths=truths, photons=photons, notes=dict(aborted=aborted))


def aborted_plan(check, scene, records, events):
    aborted, ions = scene.notes["aborted"], scene.setup["ions"]
    by_frame = {frame: words for _, frame, words in records}
    check(aborted not in by_frame and aborted + 1 in by_frame, f"records of frames {sorted(by_frame)}")
    after = by_frame.get(aborted + 1)
    if after is not None:
        fields = rotation(after)
        check(fields["k"] == 2 and "accepted" in fields["names"],
              f"frame {aborted + 1}: k {fields['k']}, {fields['names']}")
        check(not any(discriminated(after, site) for site in range(held(after))),
              f"frame {aborted + 1} has discriminated tracks behind an aborted frame")
    for frame in (aborted - 1, aborted + 2):
        words = by_frame.get(frame)
        lit = [] if words is None else [site for site in range(held(words)) if discriminated(words, site)]
        check(len(lit) == ions, f"frame {frame}: tracks {lit} discriminated, every one expected")
    others = [frame for frame in by_frame if frame not in (0, aborted + 1)]
    check(all(rotation(by_frame[frame])["k"] == 1 for frame in others), "k is not 1 on a frame without a gap")

    # Compare each discriminated track's bright bit with the ion under it
    agree = total = 0
    for frame, words in by_frame.items():
        for site in range(held(words)):
            if discriminated(words, site):
                nearest, _ = nearest_truth(scene.truths[frame], words, site)
                total += 1
                agree += int((words[4 + 2 * site] >> 50) & 1 == int(scene.photons[frame][nearest] > 0))
    check(total >= 40 and agree == total, f"{agree} of {total} discriminated tracks read their ion's state")


def dark_scene(seed):
    """Six still ions at step 0 read out with most of them dark from frame 4 to 15."""
    rng = np.random.default_rng(seed)
    width, height, ions, count = 64, 32, 6, 18
    points = hex_disc(ions, 8.0, rng)
    centre = (32.2, 16.1)
    level = rng.uniform(2500.0, 4000.0, ions)
    photons = readout(rng, level, count, 4, 0.3)
    photons[count - 2:] = level
    images, truths = rotating_frames(points, constant(0.7, count), constant(centre, count), constant((0, 0), count),
                                     photons, constant(1.5, ions), width, height, seed)
    extra = NEVER_LOST + ((REGS.ASSIGN_SKIP, 0x01000100),) + state_on() + rot_live(minimum=3, coast=3)
    setup = dict(width=width, height=height, ions=ions, centre=centre, step=0.0, extra=extra, camera_gap=0.02)
    return Scene(images, setup, truths=truths, photons=photons)


def dark_plan(check, scene, records, events):
    ions = scene.setup["ions"]
    coasted = frames_with(records, "coasted")
    check(len(coasted) >= 4, f"only frames {coasted} coasted, the scene should starve the angle estimate")
    check(not frames_with(records, "rejected") and not frames_with(records, "lost"),
          f"rejected {frames_with(records, 'rejected')}, lost {frames_with(records, 'lost')}")
    check(all(held(words) == ions for _, frame, words in records),
          f"tracks held {[held(words) for _, _, words in records]}")
    check(cleared_frames(records) == [0], f"tracks cleared in frames {cleared_frames(records)}")
    theta = sorted({rotation(words)["theta"] for _, frame, words in records if frame > 0})
    furthest = max((abs(signed24(value)) for value in theta), default=0)
    check(furthest < angle_of(0.02), f"theta strayed to {[hex(value) for value in theta]} on a still crystal, "
          f"{radians_of(furthest):.4f} rad at most")


def jump_scene(seed):
    """Seven ions at 0.05 rad a frame that jump by 0.35 rad at frame 6 and stay there."""
    rng = np.random.default_rng(seed)
    width, height, ions, count, jump = 64, 32, 7, 15, 6
    points = hex_disc(ions, 7.0, rng)
    centre = (32.3, 16.4)
    angles = [0.2 + 0.05 * number + (0.35 if number >= jump else 0.0) for number in range(count)]
    photons = np.tile(rng.uniform(2500.0, 4000.0, ions), (count, 1))
    images, truths = rotating_frames(points, angles, constant(centre, count), constant((0, 0), count), photons,
                                     constant(1.5, ions), width, height, seed)
    extra = NEVER_LOST + ((REGS.ASSIGN_SKIP, 0x04000400),) + rot_live(limit=0x040000, coast=3)
    setup = dict(width=width, height=height, ions=ions, centre=centre, step=0.05, extra=extra, result_ready=0.8)
    return Scene(images, setup, truths=truths, notes=dict(jump=jump))


def jump_plan(check, scene, records, events):
    jump = scene.notes["jump"]
    check(frames_with(records, "rejected") == [jump, jump + 1, jump + 2],
          f"rejected frames {frames_with(records, 'rejected')}")
    check(frames_with(records, "lost") == [jump + 2], f"lost in frames {frames_with(records, 'lost')}")
    check(frames_with(records, "acquired") == [0, jump + 3], f"acquired {frames_with(records, 'acquired')}")
    check(cleared_frames(records) == [0, jump + 3], f"cleared {cleared_frames(records)}")
    check(frames_with(records, "locked") == [1, jump + 4], f"locked {frames_with(records, 'locked')}")
    want = [(1, PAYLOAD_LOCKED), (jump + 2, PAYLOAD_LOST), (jump + 4, PAYLOAD_LOCKED)]
    check(rotation_events(events) == want, f"rotation events {rotation_events(events)}")


def commit_scene(seed):
    """Seven ions turning 0.5 rad a frame, then 0.3 rad from frame 6, whose centre moves at frame 10."""
    rng = np.random.default_rng(seed)
    width, height, ions, count = 64, 32, 7, 14
    step_change, centre_change = 6, 10
    points = hex_disc(ions, 7.0, rng)
    first_centre = (30.7, 15.3)
    moved_centre = (first_centre[0] + 1.25, first_centre[1] - 0.75)
    angles = [0.1]
    for number in range(1, count):
        angles.append(angles[-1] + (0.5 if number < step_change else 0.3))
    centres = [first_centre if number < centre_change else moved_centre for number in range(count)]
    photons = np.tile(rng.uniform(2500.0, 4000.0, ions), (count, 1))
    images, truths = rotating_frames(points, angles, centres, constant((0, 0), count), photons,
                                     constant(1.5, ions), width, height, seed)
    setup = dict(width=width, height=height, ions=ions, centre=first_centre, step=0.5,
                 extra=NEVER_LOST + ((REGS.ASSIGN_SKIP, 0x02000200),))
    commits = {step_change: ((R.SH_ROT_STEP, step_word(0.3)),), centre_change: centre_words(*moved_centre)}
    return Scene(images, setup, commits=commits, truths=truths,
                 notes=dict(step_change=step_change, centre_change=centre_change))


def commit_plan(check, scene, records, events):
    count = len(scene.images)
    check(cleared_frames(records) == [0], f"cleared {cleared_frames(records)}")
    check(frames_with(records, "accepted") == list(range(1, count)), f"accepted {frames_with(records, 'accepted')}")
    residuals = [rotation(words)["residual"] for _, frame, words in records if frame >= scene.notes["centre_change"]]
    check(residuals and max(residuals) < 0x40, f"residuals {[hex(value) for value in residuals]} after the centre "
          f"moved with the crystal, {max(residuals, default=0):#x} at most")


def step_turn_plan(check, scene, records):
    """Omega and the turn of the first frame that carries the committed ROT_STEP."""
    step_change = scene.notes["step_change"]
    by_frame = {frame: words for _, frame, words in records}
    check(step_change in by_frame and step_change - 1 in by_frame, f"records of frames {sorted(by_frame)}")
    if step_change in by_frame and step_change - 1 in by_frame:
        fields = rotation(by_frame[step_change])
        turned = radians_of(fields["theta"] - rotation(by_frame[step_change - 1])["theta"])
        check(abs(radians_of(fields["omega"]) - 0.3) < 0.01 and abs(turned - 0.3) < 0.01,
              f"frame {step_change}: omega {radians_of(fields['omega']):.4f} rad, turned {turned:.4f} rad")


def window_scene(seed):
    """Seven ions fixed on the sensor at 0.5 rad a frame, the window moved at frames 5 and 9, discrimination on."""
    rng = np.random.default_rng(seed)
    width, height, ions, count = 96, 32, 7, 14
    points = hex_disc(ions, 7.0, rng)
    centre = (68.4, 46.2)
    origins = [(20, 30)] * 5 + [(26, 28)] * 4 + [(14, 33)] * 5
    photons = readout(rng, rng.uniform(2500.0, 4000.0, ions), count, 3, 0.85)
    images, truths = rotating_frames(points, steady_angles(count, 0.5), constant(centre, count), origins, photons,
                                     constant(1.5, ions), width, height, seed)
    setup = dict(width=width, height=height, ions=ions, centre=centre, step=0.5, origin=origins[0],
                 extra=NEVER_LOST + ((REGS.ASSIGN_SKIP, 0x02000200),) + state_on())
    commits = {number: ((REGS.SH_WIN_ORIGIN, origins[number][0] | origins[number][1] << 16),)
               for number in range(1, count) if origins[number] != origins[number - 1]}
    return Scene(images, setup, commits=commits, truths=truths, photons=photons)


def window_plan(check, scene, records, events):
    ions = scene.setup["ions"]
    check(cleared_frames(records) == [0], f"cleared {cleared_frames(records)}")
    check(not frames_with(records, "rejected"), f"rejected {frames_with(records, 'rejected')}")

    # Find a track over every ion in the frame's own window, and lit ions read bright
    for _, frame, words in records:
        truth = scene.truths[frame]
        distances = [nearest_truth(truth, words, site)[1] for site in range(held(words))]
        check(held(words) == ions and max(distances, default=9.0) < 1.0,
              f"frame {frame}: {held(words)} tracks, furthest {max(distances, default=0):.2f} px from an ion")
        if frame in (5, 9, 10):
            for site in range(held(words)):
                nearest, _ = nearest_truth(truth, words, site)
                bright = (words[4 + 2 * site] >> 50) & 1
                check(discriminated(words, site) and bright == int(scene.photons[frame][nearest] > 0),
                      f"frame {frame} site {site}: discriminated {discriminated(words, site)} bright {bright}")


MODE_PLAN = [MODE_LINEAR] * 3 + [MODE_ROTATE] * 6 + [MODE_2D] * 3 + [MODE_ROTATE] * 5 + [MODE_LINEAR] * 2


def mode_scene(seed):
    """Six ions, still in linear and 2D frames and turning 0.5 rad a frame in rotating frames."""
    rng = np.random.default_rng(seed)
    width, height, ions, count = 64, 32, 6, len(MODE_PLAN)
    points = hex_disc(ions, 8.0, rng)
    centre = (32.1, 15.9)
    angles = [0.4]
    for number in range(1, count):
        angles.append(angles[-1] + (0.5 if MODE_PLAN[number] == MODE_ROTATE else 0.0))
    photons = np.tile(rng.uniform(2500.0, 4000.0, ions), (count, 1))
    images, truths = rotating_frames(points, angles, constant(centre, count), constant((0, 0), count), photons,
                                     constant(1.5, ions), width, height, seed)
    setup = dict(width=width, height=height, ions=ions, mode=MODE_LINEAR, centre=centre, step=0.5,
                 extra=NEVER_LOST + ((REGS.ASSIGN_SKIP, 0x02000200),))
    commits = {number: ((REGS.SH_MODE, mode_word(ions, MODE_PLAN[number], 1, 2)),)
               for number in range(1, count) if MODE_PLAN[number] != MODE_PLAN[number - 1]}
    return Scene(images, setup, commits=commits, truths=truths)


def mode_plan(check, scene, records, events):
    count = len(MODE_PLAN)
    changes = [number for number in range(count) if number == 0 or MODE_PLAN[number] != MODE_PLAN[number - 1]]
    check(cleared_frames(records) == changes, f"cleared {cleared_frames(records)}, mode changes at {changes}")
    check([mode_of(words) for _, _, words in records] == MODE_PLAN,
          f"record modes {[mode_of(words) for _, _, words in records]}")
    starts = [number for number in changes if MODE_PLAN[number] == MODE_ROTATE]
    check(frames_with(records, "acquired") == starts, f"acquired {frames_with(records, 'acquired')}")
    check(frames_with(records, "locked") == [number + 1 for number in starts],
          f"locked {frames_with(records, 'locked')}")
    by_frame = {frame: words for _, frame, words in records}
    for number in starts:
        if number in by_frame:
            fields = rotation(by_frame[number])
            check(fields["theta"] == 0 and fields["omega"] == signed24(step_word(0.5)) and fields["k"] == 0,
                  f"acquiring frame {number}: theta {fields['theta']:#x} omega {fields['omega']:#x} k {fields['k']}")


SCENES = {
    "swap": (swap_scene, swap_plan, 4101),
    "aborted": (aborted_scene, aborted_plan, 4102),
    "dark": (dark_scene, dark_plan, 4103),
    "jump": (jump_scene, jump_plan, 4104),
    "commit": (commit_scene, commit_plan, 4105),
    "window": (window_scene, window_plan, 4106),
    "mode": (mode_scene, mode_plan, 4107),
}


async def run_scene(dut, name, drain_each=False, after_frame=None, **options):
    """Bring up, send the scene, drain, and check its plan on the model's records and events."""
    build, check_plan, default = SCENES[name]
    seed = run_seed(default)
    scene = build(seed)
    setup = dict(scene.setup)
    setup.update(options)
    tb, host = await bring_up(dut, seed, **setup)
    callback = None if after_frame is None else (lambda number: after_frame(tb, host, number))
    await send_scene(tb, host, scene, drain_each=drain_each, after_frame=callback)
    await drain(tb, host)
    records = model_records(tb)
    log_rotation(tb, records)
    log_events(tb, tb.model.events(), "model event")
    check_plan(lambda condition, message: plan(tb, condition, message), scene, records, tb.model.events())
    return tb, host, scene


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def swap_at_half_radian(dut):
    """Seven ions of two species at 0.5 rad a frame: acquisition, lock, and a planted exchange declared within three frames"""
    tb, host, scene = await run_scene(dut, "swap", camera_gap=0.02, result_ready=0.7)

    # Check the confirmed species of the ion under each track in the block's last record
    species = scene.notes["species"]
    if host.records:
        words = host.records[-1][2]
        for site in range(held(words)):
            nearest, distance = nearest_truth(scene.truths[-1], words, site)
            confirmed = (words[5 + 2 * site] >> 47) & 1
            conf_species = (words[5 + 2 * site] >> 56) & 3
            tb.checker.expect(confirmed and conf_species == species[nearest] and distance < 1.0, tb.cycle,
                              f"last record site {site}: confirmed {confirmed} species {conf_species}, ion "
                              f"{nearest} of species {species[nearest]} at {distance:.2f} px")
    await finish_rotating(tb, host)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def aborted_frame_two_radians(dut):
    """Six ions at 2.0 rad a frame with discrimination on: a frame aborted, k = 2 and the next frame not discriminated"""
    tb, host, _ = await run_scene(dut, "aborted")
    await finish_rotating(tb, host)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def dark_readout_step_zero(dut):
    """Six still ions read out with most of them dark: too few tracks coast the angle, nothing is lost"""
    tb, host, _ = await run_scene(dut, "dark")
    await finish_rotating(tb, host)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def jump_lost_and_reacquired(dut):
    """A crystal at 0.05 rad a frame jumps by 0.35 rad: three frames rejected, the rotation lost, then acquired and locked"""
    tb, host, scene = await run_scene(dut, "jump")

    # Check that a rejected frame shows every held track coasting, as it was
    jump = scene.notes["jump"]
    for _, frame, words in host.records:
        if frame not in (jump, jump + 1, jump + 2):
            continue
        tb.checker.expect((words[1] >> 8) & 0xFF == 0 and (words[1] >> 16) & 0xFFFFFF == 0, tb.cycle,
                          f"rejected frame {frame}: header word 1 {words[1]:#x}, 0 matched and a cost of 0 expected")
        for site in range(held(words)):
            flags = entry_flags(words, site)
            tb.checker.expect(flags & (FLAG_PRESENT | FLAG_NEW | FLAG_COASTING) == FLAG_COASTING, tb.cycle,
                              f"rejected frame {frame} site {site}: flags {flags:#04x}")
    await finish_rotating(tb, host)


# Scene and model records of step_and_centre_commits for step_commit_turn
COMMIT_RUN = {}


async def read_after_frame(tb, host, number):
    """ROT_ANGLE and ROT_RATE after each record, against the model and the record itself."""
    seen = await compare_rotation_registers(tb, f"after frame {number}: ")
    if host.records:
        check_register_follows_record(tb, seen, host.records[-1][2], f"after frame {number}")
    for name in ("ACT_ROT_STEP", "ACT_ROT_CENTER_X", "ACT_ROT_CENTER_Y"):
        addr = getattr(R, name)
        value = await tb.read_ok(addr)
        want, _ = tb.model.read(addr)
        tb.checker.expect(value == want, tb.cycle, f"{name} {value} after frame {number}, model {want}")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def step_and_centre_commits(dut):
    """ROT_STEP committed from 0.5 to 0.3 rad and the centre moved between frames: no clear, every frame accepted"""
    values, stop = [], []
    started = []

    async def after_frame(tb, host, number):
        if not started:
            started.append(cocotb.start_soon(watch_angle(tb, values, stop)))
        await read_after_frame(tb, host, number)

    tb, host, scene = await run_scene(dut, "commit", drain_each=True, after_frame=after_frame)
    COMMIT_RUN.update(scene=scene, records=model_records(tb))
    stop.append(True)
    await tb.wait_cycles(20)
    check_angle_sequence(tb, values, host.records)
    await finish_rotating(tb, host, events="exact")


@cocotb.test()
async def step_commit_turn(dut):
    """The model's frame 6 of step_and_centre_commits: omega and the turn within 0.01 rad of 0.3"""
    assert COMMIT_RUN, "step_and_centre_commits left no records, so the turn of its step commit cannot be checked"
    missed = []

    def check(condition, message):
        if not condition:
            dut._log.error("plan: %s", message)
            missed.append(message)

    step_turn_plan(check, COMMIT_RUN["scene"], COMMIT_RUN["records"])
    assert not missed, f"plan: {'; '.join(missed)}"
    dut._log.info("the step commit of step_and_centre_commits turns its frame as planned")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def window_moves(dut):
    """The window origin moved twice under a crystal turning at 0.5 rad: tracks kept, apertures on the ions"""
    tb, host, _ = await run_scene(dut, "window")
    await finish_rotating(tb, host)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def mode_changes(dut):
    """Linear, rotating, 2D, rotating and linear again: clears, zero rotation words and ROT_ANGLE kept between"""
    last_rotating = []

    async def after_frame(tb, host, number):
        if MODE_PLAN[number] == MODE_ROTATE and host.records:
            last_rotating.append(host.records[-1][2])
        if number + 1 < len(MODE_PLAN) and MODE_PLAN[number + 1] != MODE_PLAN[number]:
            seen = await compare_rotation_registers(tb, f"before frame {number + 1}: ")
            if last_rotating:
                check_register_follows_record(tb, seen, last_rotating[-1], f"before frame {number + 1}")

    tb, host, _ = await run_scene(dut, "mode", drain_each=True, after_frame=after_frame)
    await finish_rotating(tb, host, events="exact")
