"""Rotating mode at the top level: lock, swaps, aborted frames, dark readout, loss, commits and mode changes"""

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import drain
from env.regs import REGS
from rotate_util import (ACQUIRE, FLAG_COASTING, FLAG_NEW, FLAG_PRESENT, KIND_REORDER, MODE_2D, MODE_LINEAR,
                         MODE_ROTATE, PAYLOAD_LOCKED, PAYLOAD_LOST, R, REORDER, angle_of, bring_up,
                         centre_words, check_register_follows_record, cleared_frames, commit_between_frames,
                         compare_rotation_registers, constant, cut_last_line, discriminated, entry_flags, events_of,
                         finish_rotating, frames_with, held, hex_disc, log_events, log_rotation, mode_of, mode_word,
                         plan, radians_of, rotating_frames, rotation, rotation_events, rot_live, signed24,
                         species_sigmas, step_word)
from state_track_util import coast_word, levels_for, run_seed, state_writes

KIND_EXCHANGE = 6
EVERY_SPECIES = 0x01010101


def pitch_plan(count, rate, first=0.3):
    """Crystal angle of each frame for a constant rate."""
    return [first + rate * number for number in range(count)]


def model_records(tb):
    tb.sync_model()
    return tb.model.records()


async def send_paced(tb, images, height, width):
    """Queue frames, keeping at most two frames waiting at the camera."""
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        tb.log.info("cycle %d: frame %d queued", tb.cycle, number)
        while tb.camera.pending() > 2 * width * height:
            await tb.wait_cycles(256)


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


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def swap_at_half_radian(dut):
    """Seven ions of two species at 0.5 rad a frame: acquisition, lock, and a planted exchange declared within three frames"""
    seed = run_seed(4101)
    rng = np.random.default_rng(seed)
    width, height, count, swap_frame = 64, 32, 16, 8
    species = [0, 1, 0, 1, 1, 0, 1]
    points = hex_disc(len(species), 7.0, rng)
    a, b = neighbour_pair(points, species)
    origin = (100, 40)
    centre = (100 + 32.4, 40 + 16.3)
    rate = 0.5
    angles = pitch_plan(count, rate)

    # Exchange two neighbours of different species from swap_frame on
    images, truths = [], []
    for number in range(count):
        placed = points.copy()
        if number >= swap_frame:
            placed[[a, b]] = placed[[b, a]]
        image, truth = rotating_frames(placed, [angles[number]], [centre], [origin],
                                       [rng.uniform(3000.0, 4000.0, len(species))], species_sigmas(species),
                                       width, height, seed + number)
        images += image
        truths += truth
    step = rate * 1.004 + 0.002
    extra = ((REGS.ACQUIRE, ACQUIRE), (REGS.REORDER, REORDER), (REGS.TRACK_COAST, 3 * EVERY_SPECIES),
             (REGS.ASSIGN_SKIP, 0x02000200))
    tb, host = await bring_up(dut, seed, width, height, len(species), species=2, centre=centre, step=step,
                              origin=origin, extra=extra, camera_gap=0.02, result_ready=0.7)
    await send_paced(tb, images, height, width)
    await drain(tb, host)

    # The model must show acquisition, lock on frame 1, every later frame accepted and one exchange
    records = model_records(tb)
    log_rotation(tb, records)
    log_events(tb, tb.model.events(), "model event")
    plan(tb, frames_with(records, "acquired") == [0], f"acquiring frames {frames_with(records, 'acquired')}")
    plan(tb, frames_with(records, "locked") == [1], f"locked frames {frames_with(records, 'locked')}")
    plan(tb, frames_with(records, "accepted") == list(range(1, count)),
         f"accepted frames {frames_with(records, 'accepted')}")
    reorders = [(event & 0xFFFFFFFF, (event >> 53) & 7) for event in events_of(tb.model.events(), KIND_REORDER)]
    plan(tb, len(reorders) == 1 and reorders[0][1] == KIND_EXCHANGE
         and swap_frame <= reorders[0][0] <= swap_frame + 2, f"reorders {reorders}, exchange planted in frame "
         f"{swap_frame}, to be declared within three frames")
    plan(tb, rotation_events(tb.model.events()) == [(1, PAYLOAD_LOCKED)],
         f"rotation events {rotation_events(tb.model.events())}")
    omega = radians_of(rotation(records[-1][2])["omega"])
    plan(tb, abs(omega - rate) < abs(step - rate), f"ROT_RATE {omega:.5f} rad never moved from {step:.5f} "
         f"towards the true {rate}")

    # The block's last record confirms the species of the ion under each track
    seen = host.records
    if seen:
        words = seen[-1][2]
        for site in range(held(words)):
            nearest, distance = nearest_truth(truths[-1], words, site)
            confirmed = (words[5 + 2 * site] >> 47) & 1
            conf_species = (words[5 + 2 * site] >> 56) & 3
            tb.checker.expect(confirmed and conf_species == species[nearest] and distance < 1.0, tb.cycle,
                              f"last record site {site}: confirmed {confirmed} species {conf_species}, ion "
                              f"{nearest} of species {species[nearest]} at {distance:.2f} px")
    await finish_rotating(tb, host)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def aborted_frame_two_radians(dut):
    """Six ions at 2.0 rad a frame with discrimination on: a frame aborted, k = 2 and the next frame not discriminated"""
    seed = run_seed(4102)
    rng = np.random.default_rng(seed)
    width, height, ions, count, aborted = 64, 32, 6, 13, 6
    points = hex_disc(ions, 8.0, rng)
    centre = (31.6, 15.8)
    rate = 2.0
    # The aborted frame takes a frame number, so the crystal turns through it
    angles = pitch_plan(count, rate)
    level = rng.uniform(2500.0, 4000.0, ions)
    photons = np.tile(level, (count, 1))
    for number in range(4, count):
        photons[number] = np.where(rng.random(ions) < 0.8, level, 0.0)
    photons[aborted:aborted + 2] = level
    images, truths = rotating_frames(points, angles, constant(centre, count), constant((0, 0), count), photons,
                                     constant(1.5, ions), width, height, seed)
    dark, bright = levels_for(3200.0, 4.0, 1.5, 5)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)),)
    extra += state_writes(0x1, 5, dark, bright, rate=2, band=(16 * 300, 0xFFFF))
    tb, host = await bring_up(dut, seed, width, height, ions, centre=centre, step=rate, extra=extra)
    for number, image in enumerate(images):
        if number == aborted:
            tb.camera.send(cut_last_line(image))
            tb.log.info("cycle %d: frame %d queued with a short last line", tb.cycle, number)
        else:
            tb.camera.send(frame_beats(image))
        while tb.camera.pending() > 2 * width * height:
            await tb.wait_cycles(256)
    await drain(tb, host)

    # The model: k = 2 after the abort, that frame accepted and not discriminated, its neighbours discriminated
    records = model_records(tb)
    log_rotation(tb, records)
    by_frame = {frame: words for _, frame, words in records}
    plan(tb, aborted not in by_frame and aborted + 1 in by_frame, f"records of frames {sorted(by_frame)}")
    after = by_frame.get(aborted + 1)
    if after is not None:
        fields = rotation(after)
        plan(tb, fields["k"] == 2 and "accepted" in fields["names"],
             f"frame {aborted + 1}: k {fields['k']}, {fields['names']}")
        plan(tb, not any(discriminated(after, site) for site in range(held(after))),
             f"frame {aborted + 1} has discriminated tracks behind an aborted frame")
    for frame in (aborted - 1, aborted + 2):
        words = by_frame.get(frame)
        lit = [] if words is None else [site for site in range(held(words)) if discriminated(words, site)]
        plan(tb, len(lit) == ions, f"frame {frame}: tracks {lit} discriminated, every one expected")
    others = [frame for frame in by_frame if frame not in (0, aborted + 1)]
    plan(tb, all(rotation(by_frame[frame])["k"] == 1 for frame in others), "k is not 1 on a frame without a gap")

    # Each discriminated track's bright bit is the state of the ion under it
    agree = total = 0
    for frame, words in by_frame.items():
        truth = truths[frame]
        for site in range(held(words)):
            if not discriminated(words, site):
                continue
            nearest, _ = nearest_truth(truth, words, site)
            total += 1
            agree += int((words[4 + 2 * site] >> 50) & 1 == int(photons[frame][nearest] > 0))
    tb.log.info("model: %d of %d discriminated tracks read their ion's state", agree, total)
    plan(tb, total >= 40 and agree == total, f"{agree} of {total} discriminated tracks read their ion's state")
    await finish_rotating(tb, host)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def dark_readout_step_zero(dut):
    """Six still ions read out with most of them dark: too few tracks coast the angle, nothing is lost"""
    seed = run_seed(4103)
    rng = np.random.default_rng(seed)
    width, height, ions, count = 64, 32, 6, 18
    points = hex_disc(ions, 8.0, rng)
    centre = (32.2, 16.1)
    level = rng.uniform(2500.0, 4000.0, ions)
    photons = np.tile(level, (count, 1))
    for number in range(4, count - 2):
        photons[number] = np.where(rng.random(ions) < 0.3, level, 0.0)
    images, truths = rotating_frames(points, constant(0.7, count), constant(centre, count),
                                     constant((0, 0), count), photons, constant(1.5, ions), width, height, seed)
    dark, bright = levels_for(3200.0, 4.0, 1.5, 5)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.ASSIGN_SKIP, 0x01000100))
    extra += state_writes(0x1, 5, dark, bright, rate=2, band=(16 * 300, 0xFFFF)) + rot_live(minimum=3, coast=3)
    tb, host = await bring_up(dut, seed, width, height, ions, centre=centre, step=0.0, extra=extra,
                              camera_gap=0.02)
    await send_paced(tb, images, height, width)
    await drain(tb, host)

    records = model_records(tb)
    log_rotation(tb, records)
    coasted = frames_with(records, "coasted")
    lit = {number: int(np.count_nonzero(photons[number])) for number in range(count)}
    tb.log.info("bright ions per frame %s, coasted frames %s", lit, coasted)
    plan(tb, len(coasted) >= 4, f"only frames {coasted} coasted, the scene should starve the angle estimate")
    plan(tb, not frames_with(records, "rejected") and not frames_with(records, "lost"),
         f"rejected {frames_with(records, 'rejected')}, lost {frames_with(records, 'lost')}")
    plan(tb, all(held(words) == ions for _, frame, words in records),
         f"tracks held {[held(words) for _, _, words in records]}")
    plan(tb, cleared_frames(records) == [0], f"tracks cleared in frames {cleared_frames(records)}")
    theta = {rotation(words)["theta"] for _, frame, words in records if frame > 0}
    plan(tb, all(abs(signed24(value)) < angle_of(0.02) for value in theta),
         f"theta strayed to {[hex(value) for value in sorted(theta)]} on a still crystal")
    await finish_rotating(tb, host)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def jump_lost_and_reacquired(dut):
    """A crystal at 0.05 rad a frame jumps by 0.35 rad: three frames rejected, the rotation lost, then acquired and locked"""
    seed = run_seed(4104)
    rng = np.random.default_rng(seed)
    width, height, ions, count, jump = 64, 32, 7, 15, 6
    points = hex_disc(ions, 7.0, rng)
    centre = (32.3, 16.4)
    rate = 0.05
    angles = [0.2 + rate * number + (0.35 if number >= jump else 0.0) for number in range(count)]
    photons = np.tile(rng.uniform(2500.0, 4000.0, ions), (count, 1))
    images, _ = rotating_frames(points, angles, constant(centre, count), constant((0, 0), count), photons,
                                constant(1.5, ions), width, height, seed)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.ASSIGN_SKIP, 0x04000400))
    extra += rot_live(limit=0x040000, coast=3)
    tb, host = await bring_up(dut, seed, width, height, ions, centre=centre, step=rate, extra=extra,
                              result_ready=0.8)
    await send_paced(tb, images, height, width)
    await drain(tb, host)

    records = model_records(tb)
    log_rotation(tb, records)
    plan(tb, frames_with(records, "rejected") == [jump, jump + 1, jump + 2],
         f"rejected frames {frames_with(records, 'rejected')}")
    plan(tb, frames_with(records, "lost") == [jump + 2], f"lost in frames {frames_with(records, 'lost')}")
    plan(tb, frames_with(records, "acquired") == [0, jump + 3], f"acquired {frames_with(records, 'acquired')}")
    plan(tb, cleared_frames(records) == [0, jump + 3], f"cleared {cleared_frames(records)}")
    plan(tb, frames_with(records, "locked") == [1, jump + 4], f"locked {frames_with(records, 'locked')}")
    want = [(1, PAYLOAD_LOCKED), (jump + 2, PAYLOAD_LOST), (jump + 4, PAYLOAD_LOCKED)]
    plan(tb, rotation_events(tb.model.events()) == want, f"rotation events {rotation_events(tb.model.events())}")

    # A rejected frame shows every held track coasting, as it was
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


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def step_and_centre_commits(dut):
    """ROT_STEP committed from 0.5 to 0.3 rad and the centre moved between frames: no clear, every frame accepted"""
    seed = run_seed(4105)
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
    images, _ = rotating_frames(points, angles, centres, constant((0, 0), count), photons, constant(1.5, ions),
                                width, height, seed)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.ASSIGN_SKIP, 0x02000200))
    tb, host = await bring_up(dut, seed, width, height, ions, centre=first_centre, step=0.5, extra=extra)

    # One frame at a time, so that ROT_ANGLE and ROT_RATE can be read after each record
    changes = {step_change: ((R.SH_ROT_STEP, step_word(0.3)),), centre_change: centre_words(*moved_centre)}
    for number, image in enumerate(images):
        if number in changes:
            await commit_between_frames(tb, changes[number])
            for name in ("ACT_ROT_STEP", "ACT_ROT_CENTER_X", "ACT_ROT_CENTER_Y"):
                addr = getattr(R, name)
                value = await tb.read_ok(addr)
                tb.sync_model()
                want, _ = tb.model.read(addr)
                tb.checker.expect(value == want, tb.cycle, f"{name} {value} after the commit, model {want}")
        tb.camera.send(frame_beats(image))
        await drain(tb, host, settle_cycles=100)
        seen = await compare_rotation_registers(tb, f"after frame {number}: ")
        if host.records:
            check_register_follows_record(tb, seen, host.records[-1][2], f"after frame {number}")

    records = model_records(tb)
    log_rotation(tb, records)
    by_frame = {frame: words for _, frame, words in records}
    plan(tb, cleared_frames(records) == [0], f"cleared {cleared_frames(records)}")
    plan(tb, frames_with(records, "accepted") == list(range(1, count)),
         f"accepted {frames_with(records, 'accepted')}")
    if step_change in by_frame and step_change - 1 in by_frame:
        fields = rotation(by_frame[step_change])
        before = rotation(by_frame[step_change - 1])
        turned = radians_of(fields["theta"] - before["theta"])
        plan(tb, abs(radians_of(fields["omega"]) - 0.3) < 0.01 and abs(turned - 0.3) < 0.01,
             f"frame {step_change}: omega {radians_of(fields['omega']):.4f} rad, turned {turned:.4f} rad")
    residuals = [rotation(by_frame[frame])["residual"] for frame in range(centre_change, count) if frame in by_frame]
    plan(tb, residuals and max(residuals) < 0x40, f"residuals {residuals} after the centre moved with the crystal")
    await finish_rotating(tb, host, events="exact")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def window_moves(dut):
    """The window origin moved twice under a crystal turning at 0.5 rad: tracks kept, apertures on the ions"""
    seed = run_seed(4106)
    rng = np.random.default_rng(seed)
    width, height, ions, count = 96, 32, 7, 14
    points = hex_disc(ions, 7.0, rng)
    centre = (68.4, 46.2)
    origins = [(20, 30)] * 5 + [(26, 28)] * 4 + [(14, 33)] * 5
    angles = pitch_plan(count, 0.5)
    level = rng.uniform(2500.0, 4000.0, ions)
    photons = np.tile(level, (count, 1))
    for number in range(3, count):
        photons[number] = np.where(rng.random(ions) < 0.85, level, 0.0)
    images, truths = rotating_frames(points, angles, constant(centre, count), origins, photons,
                                     constant(1.5, ions), width, height, seed)
    dark, bright = levels_for(3200.0, 4.0, 1.5, 5)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.ASSIGN_SKIP, 0x02000200))
    extra += state_writes(0x1, 5, dark, bright, rate=2, band=(16 * 300, 0xFFFF))
    tb, host = await bring_up(dut, seed, width, height, ions, centre=centre, step=0.5, origin=origins[0],
                              extra=extra)
    for number, image in enumerate(images):
        if number and origins[number] != origins[number - 1]:
            x0, y0 = origins[number]
            await commit_between_frames(tb, ((REGS.SH_WIN_ORIGIN, x0 | y0 << 16),))
        tb.camera.send(frame_beats(image))
    await drain(tb, host)

    records = model_records(tb)
    log_rotation(tb, records)
    plan(tb, cleared_frames(records) == [0], f"cleared {cleared_frames(records)}")
    plan(tb, not frames_with(records, "rejected"), f"rejected {frames_with(records, 'rejected')}")

    # Every ion lies under a track placed in the frame's own window, and lit ions read bright
    for _, frame, words in records:
        truth = truths[frame]
        distances = [nearest_truth(truth, words, site)[1] for site in range(held(words))]
        plan(tb, held(words) == ions and max(distances) < 1.0,
             f"frame {frame}: {held(words)} tracks, furthest {max(distances, default=0):.2f} px from an ion")
        if frame in (5, 9, 10):
            for site in range(held(words)):
                nearest, _ = nearest_truth(truth, words, site)
                bright = (words[4 + 2 * site] >> 50) & 1
                plan(tb, discriminated(words, site) and bright == int(photons[frame][nearest] > 0),
                     f"frame {frame} site {site}: discriminated {discriminated(words, site)} bright {bright}")
    await finish_rotating(tb, host)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def mode_changes(dut):
    """Linear, rotating, 2D, rotating and linear again: clears, zero rotation words and ROT_ANGLE kept between"""
    seed = run_seed(4107)
    rng = np.random.default_rng(seed)
    width, height, ions = 64, 32, 6
    modes = [MODE_LINEAR] * 3 + [MODE_ROTATE] * 6 + [MODE_2D] * 3 + [MODE_ROTATE] * 5 + [MODE_LINEAR] * 2
    count = len(modes)
    points = hex_disc(ions, 8.0, rng)
    centre = (32.1, 15.9)
    angles = [0.4]
    for number in range(1, count):
        angles.append(angles[-1] + (0.5 if modes[number] == MODE_ROTATE else 0.0))
    photons = np.tile(rng.uniform(2500.0, 4000.0, ions), (count, 1))
    images, _ = rotating_frames(points, angles, constant(centre, count), constant((0, 0), count), photons,
                                constant(1.5, ions), width, height, seed)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.ASSIGN_SKIP, 0x02000200))
    tb, host = await bring_up(dut, seed, width, height, ions, mode=MODE_LINEAR, centre=centre, step=0.5,
                              extra=extra)
    last_rotating = None
    for number, image in enumerate(images):
        if number and modes[number] != modes[number - 1]:
            await drain(tb, host, settle_cycles=100)
            seen = await compare_rotation_registers(tb, f"before frame {number}: ")
            if last_rotating is not None:
                check_register_follows_record(tb, seen, last_rotating, f"before frame {number}")
            await commit_between_frames(tb, ((REGS.SH_MODE, mode_word(ions, modes[number], 1, 2)),))
        tb.camera.send(frame_beats(image))
        await drain(tb, host, settle_cycles=100)
        if modes[number] == MODE_ROTATE and host.records:
            last_rotating = host.records[-1][2]

    records = model_records(tb)
    log_rotation(tb, records)
    changes = [number for number in range(count) if number == 0 or modes[number] != modes[number - 1]]
    plan(tb, cleared_frames(records) == changes, f"cleared {cleared_frames(records)}, mode changes at {changes}")
    plan(tb, [mode_of(words) for _, _, words in records] == modes,
         f"record modes {[mode_of(words) for _, _, words in records]}")
    rotating_starts = [number for number in changes if modes[number] == MODE_ROTATE]
    plan(tb, frames_with(records, "acquired") == rotating_starts, f"acquired {frames_with(records, 'acquired')}")
    plan(tb, frames_with(records, "locked") == [number + 1 for number in rotating_starts],
         f"locked {frames_with(records, 'locked')}")
    by_frame = {frame: words for _, frame, words in records}
    for number in rotating_starts:
        fields = rotation(by_frame[number])
        plan(tb, fields["theta"] == 0 and fields["omega"] == signed24(step_word(0.5)) and fields["k"] == 0,
             f"acquiring frame {number}: theta {fields['theta']:#x} omega {fields['omega']:#x} k {fields['k']}")
    await finish_rotating(tb, host, events="exact")
