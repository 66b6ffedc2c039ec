# Rotating mode checks: arithmetic, hand-worked frames, float64 comparison

import copy
import math
import os
import random
import sys

import numpy as np

import pxt_model as pm
import rot_arith
import rot_float
import state_model

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "units", "track"))

import track_model as tm  # noqa: E402

TURN = 1 << 24
TRIG_LSB = 2.0 ** -18
CENTRE = (64 * 256, 32 * 256)
CONFIRMED_BITS = 1 << 47 | 3 << 56


def binary(radians):
    return int(round(radians / (2 * math.pi) * TURN)) & (TURN - 1)


def disc(count, pitch):
    """Triangular-lattice disc of count sites around the origin, nearest rings first."""
    points = []
    ring = 0
    while len(points) < count:
        if ring == 0:
            points.append((0.0, 0.0))
        for side in range(6):
            a0, a1 = side * math.pi / 3, (side + 1) * math.pi / 3
            for step in range(ring):
                x = ring * pitch * math.cos(a0) + step * pitch * (math.cos(a1) - math.cos(a0))
                y = ring * pitch * math.sin(a0) + step * pitch * (math.sin(a1) - math.sin(a0))
                points.append((x, y))
        ring += 1
    points.sort(key=lambda p: (round(math.hypot(*p), 6), math.atan2(p[1], p[0])))
    return points[:count]


def lab_ions(points, angle, centre=CENTRE, noise=0.0, rng=None, species=None, dark=()):
    """Ions of a disc turned by angle radians about centre (Q.8), in Q10.8 window coordinates."""
    ions = []
    cos, sin = math.cos(angle), math.sin(angle)
    for k, (x, y) in enumerate(points):
        if k in dark:
            continue
        dx = rng.gauss(0, noise) if noise else 0.0
        dy = rng.gauss(0, noise) if noise else 0.0
        lx = centre[0] / 256 + cos * x - sin * y + dx
        ly = centre[1] / 256 + sin * x + cos * y + dy
        ions.append(pm.Ion(x=int(round(lx * 256)), y=int(round(ly * 256)),
                           species=species[k] if species else 0, score=0x6000, margin=0x3000,
                           unfitted=False, converged=True))
    return ions


def rotating(step, ion_count=8, centre=CENTRE, width=128, height=64, x0=0, y0=0):
    return pm.TrackConfig(mode=pm.MODE_ROTATING, ion_count=ion_count, width=width, height=height,
                          x0=x0, y0=y0, rot_center_x=centre[0], rot_center_y=centre[1],
                          rot_step=binary(step))


def rotation_fields(result):
    return pm.decode_rotation_words(*result.words[-2:])


def track_state(tracker):
    return [(t.x, t.y, t.vx, t.vy, t.coast, t.species) for t in tracker.tracks]


# Arithmetic against math

def test_sincos_within_one_lsb():
    rng = random.Random(11)
    angles = [0, 1, -1, 1 << 21, 1 << 22, (1 << 22) - 1, (1 << 22) + 1, 1 << 23, (1 << 23) - 1,
              (1 << 23) + 1, 3 << 22, TURN - 1, 12345, 0x7FFFFF]
    angles += [rng.randrange(TURN) for _ in range(4000)]
    worst = 0.0
    for angle in angles:
        sin, cos = rot_arith.sincos(angle)
        radians = angle * 2 * math.pi / TURN
        error = max(abs(sin * TRIG_LSB - math.sin(radians)), abs(cos * TRIG_LSB - math.cos(radians)))
        worst = max(worst, error / TRIG_LSB)
        assert error <= TRIG_LSB, f"angle {angle:#x}: sin {sin} cos {cos}"
    assert rot_arith.sincos(0) == (0, 1 << 18)
    assert rot_arith.sincos(1 << 23) == (0, -(1 << 18))
    print(f"sincos: worst {worst:.3f} LSB over {len(angles)} angles")


def test_turn_by_zero_changes_nothing():
    sin, cos = rot_arith.sincos(0)
    for x, y in ((0, 0), (1, -1), (524287, -524288), (-1234, 98765)):
        tx, ty = rot_arith.turn(sin, cos, x, y)
        assert (rot_arith.round8(tx), rot_arith.round8(ty)) == (x, y)
        assert (rot_arith.round16(tx), rot_arith.round16(ty)) == (x << 8, y << 8)


def test_vector_within_one_lsb_and_magnitude():
    rng = random.Random(12)
    cases = [(1, 0), (0, 1), (-1, 0), (0, -1), (-5, 1), (-5, -1), (3, 4), (1 << 60, 1), (-(1 << 60), 3)]
    for _ in range(3000):
        scale = 1 << rng.randrange(1, 62)
        cases.append((rng.randrange(-scale, scale), rng.randrange(-scale, scale)))
    worst_angle = worst_mag = 0.0
    for x, y in cases:
        if x == 0 and y == 0:
            continue
        angle, mag = rot_arith.vector(x, y)
        want = math.atan2(y, x) / (2 * math.pi) * TURN
        error = abs((angle - want + TURN / 2) % TURN - TURN / 2)
        truth = math.hypot(x, y)
        relative = abs(mag - truth) / truth
        worst_angle = max(worst_angle, error)
        assert error <= 1.0, f"vector({x}, {y}): angle {angle}, want {want:.2f}"
        # Below 2^29 the spec shifts the magnitude right, so it is floored to an integer there
        if max(abs(x), abs(y)) >= 1 << 29:
            assert relative <= 1e-6, f"vector({x}, {y}): magnitude {mag}, {relative:.2e} off"
            worst_mag = max(worst_mag, relative)
        else:
            assert -1e-6 * truth <= truth - mag < 1 + 1e-6 * truth, f"vector({x}, {y}): magnitude {mag}"
    assert rot_arith.vector(0, 0) == (0, 0)
    print(f"vector: worst angle {worst_angle:.3f} LSB, worst magnitude {worst_mag:.2e} relative "
          "at 2^29 and above")


def test_residual_of_an_exact_rotation_is_zero():
    rng = random.Random(13)
    angle = binary(0.7)
    sin, cos = rot_arith.sincos(angle)
    sums = pm.RotationSums()
    for _ in range(20):
        x, y = rng.randrange(-8000, 8000), rng.randrange(-8000, 8000)
        tx, ty = rot_arith.turn(sin, cos, x, y)
        q = (rot_arith.round16(tx), rot_arith.round16(ty))
        m = (x, y)
        sums.add(q, m)
    delta, mag = rot_arith.vector(sums.sd, sums.sx)
    assert abs(rot_arith.signed24(delta + angle)) <= 2
    assert rot_arith.residual(sums.q2, sums.m2, mag) <= 1


# Hand-worked frames

def locked_disc(step=0.5, frames=2, **options):
    """A 7-ion disc acquired on frame 0 and tracked at step radians a frame."""
    tracker = pm.Tracker()
    points = disc(7, 7.0)
    params = pm.TrackParams(**options)
    config = rotating(step)
    results = [tracker.process(n, config, params, lab_ions(points, n * step)) for n in range(frames)]
    return tracker, points, params, config, results


def test_acquiring_frame_starts_tracks_at_the_ions():
    tracker, points, _, config, (first,) = locked_disc(frames=1)
    ions = sorted(lab_ions(points, 0.0), key=lambda ion: ion.x)
    assert first.status & pm.STATUS_TRACKS_CLEARED
    assert [(t.x, t.y) for t in tracker.tracks] == [(i.x - CENTRE[0], i.y - CENTRE[1]) for i in ions]
    fields = rotation_fields(first)
    assert fields == {"theta": 0, "omega": binary(0.5), "k": 0, "tracks_used": 0, "delta": 0,
                      "residual": 0, "status": pm.ROT_ACQUIRED}
    assert len(first.words) == 6 + 3 * 8 and first.words[0] >> 56 & 3 == 2
    assert first.events == [] and first.total_cost == 7 * 0x100


def test_disc_turned_by_half_a_radian():
    tracker, points, _, config, results = locked_disc(frames=2)
    second = results[1]
    rotation = second.rotation
    step = binary(0.5)
    assert rotation.theta_p == step and rotation.k == 1 and rotation.sums.n == 7
    assert rotation.status == pm.ROT_ACCEPTED | pm.ROT_LOCKED
    assert abs(rotation.delta) < 400, rotation.delta
    assert rotation.theta == rot_arith.wrap24(step + rotation.delta)
    assert rotation.omega == step + ((pm.RotationParams().gain * rotation.delta + 128) >> 8)
    assert rotation.residual <= 1
    assert second.events == [(pm.EV_ROTATION, pm.ROT_EVENT_LOCKED)]
    fields = rotation_fields(second)
    assert (fields["theta"], fields["omega"], fields["k"], fields["tracks_used"], fields["delta"]) == (
        rotation.theta, rotation.omega, 1, 7, rotation.delta)

    # Every entry lies within two LSB of its ion in the window
    ions = lab_ions(points, 0.5)
    for site in range(7):
        word = second.words[4 + 2 * site]
        x, y = word & 0x3FFFF, word >> 32 & 0x3FFFF
        assert min(max(abs(x - i.x), abs(y - i.y)) for i in ions) <= 2, site
        assert second.words[5 + 2 * site] >> 40 & pm.FLAG_PRESENT

    # The state job predicts one more step
    ahead = lab_ions(points, 1.0)
    for site in second.job.sites:
        assert min(max(abs(site.pred_x - i.x), abs(site.pred_y - i.y)) for i in ahead) <= 3


def test_rate_error_is_taken_by_theta_and_the_gain():
    tracker, points, params, _, _ = locked_disc(frames=1)
    config = rotating(0.45)
    result = tracker.process(1, config, params, lab_ions(points, 0.5))
    rotation = result.rotation
    assert rotation.accepted and rotation.theta_p == binary(0.45)
    assert abs(rotation.delta - (binary(0.5) - binary(0.45))) < 400
    assert abs(rot_arith.signed24(rotation.theta - binary(0.5))) < 400
    assert rotation.omega == binary(0.45) + ((pm.RotationParams().gain * rotation.delta + 128) >> 8)


def test_rejected_frame_changes_no_track():
    tracker, points, params, config, results = locked_disc(frames=3)
    before = track_state(tracker)
    answered = results[-1].answer
    theta, omega = tracker.rotation.theta, tracker.rotation.omega
    result = tracker.process(3, config, params, lab_ions(points, 1.5 + 0.3))
    rotation = result.rotation
    assert rotation.status == pm.ROT_REJECTED
    assert abs(rotation.delta - binary(0.3)) < 2000 and rotation.delta > params.rotation.limit
    assert rotation.theta == rotation.theta_p == rot_arith.wrap24(theta + omega)
    assert rotation.omega == omega and tracker.rotation.rejects == 1
    assert track_state(tracker) == before
    assert result.events == [] and result.lost_sites == []
    assert 3 not in tracker.search.history
    assert result.words[1] >> 8 & 0xFFFFFFFF == 0
    assert result.words[2] == answered.word2 & ~(3 << 56) and result.words[3] == answered.word3
    for site in range(7):
        word = result.words[5 + 2 * site]
        flags = word >> 40 & 0xFF
        assert flags & (pm.FLAG_PRESENT | pm.FLAG_NEW | pm.FLAG_COASTING) == pm.FLAG_COASTING
        assert word & 0xFFFFFFFF == 0 and word >> 48 & 0xFF == before[site][4]
    assert [(s.origin, s.fresh) for s in result.job.sites] == [(n, False) for n in range(7)]
    fields = rotation_fields(result)
    assert fields["residual"] == min(rotation.residual, (1 << 24) - 1) and fields["delta"] == rotation.delta


def test_loss_after_rot_coast_rejects_and_reacquisition():
    tracker, points, params, config, _ = locked_disc(frames=3)
    statuses = []
    for n in range(3, 9):
        result = tracker.process(n, config, params, lab_ions(points, n * 0.5 + 0.3))
        statuses.append(result.rotation.status)
        if n == 5:
            assert result.events == [(pm.EV_ROTATION, pm.ROT_EVENT_LOST)]
            assert len(tracker.tracks) == 7
    assert statuses == [pm.ROT_REJECTED, pm.ROT_REJECTED, pm.ROT_REJECTED | pm.ROT_LOST,
                        pm.ROT_ACQUIRED, pm.ROT_ACCEPTED | pm.ROT_LOCKED, pm.ROT_ACCEPTED]
    assert tracker.rotation.rejects == 0 and tracker.rotation.locked


def test_lost_rotation_clears_the_confirmed_order():
    tracker, points, params, config, _ = locked_disc(frames=6)
    assert any(conf for conf, _ in tracker.search.entries)
    for n in range(6, 9):
        tracker.process(n, config, params, lab_ions(points, n * 0.5 + 0.3))
    result = tracker.process(9, config, params, lab_ions(points, 9 * 0.5 + 0.3))
    assert result.status & pm.STATUS_TRACKS_CLEARED and result.job.cleared
    assert result.rotation.acquired and not any(conf for conf, _ in tracker.search.entries)


def test_rot_coast_of_one_right_after_a_clear():
    options = {"rotation": pm.RotationParams(coast=1)}
    tracker, points, params, config, (first,) = locked_disc(frames=1, **options)
    assert first.rotation.acquired and first.events == []
    result = tracker.process(1, config, params, lab_ions(points, 0.5 + 0.3))
    assert result.rotation.status == pm.ROT_REJECTED | pm.ROT_LOST
    assert tracker.process(2, config, params, lab_ions(points, 1.0)).rotation.acquired


def test_too_few_tracks_coast_and_keep_the_reject_count():
    tracker, points, params, config, _ = locked_disc(frames=3)
    statuses = []
    plan = [("jump", ()), ("few", (1, 2, 3, 4, 5)), ("jump", ()), ("half", (4, 5, 6, 0)), ("jump", ())]
    for n, (kind, dark) in enumerate(plan, start=3):
        angle = n * 0.5 + (0.3 if kind == "jump" else 0.0)
        before = tracker.rotation.theta, tracker.rotation.omega
        result = tracker.process(n, config, params, lab_ions(points, angle, dark=dark))
        rotation = result.rotation
        statuses.append(rotation.status)
        if rotation.coasted:
            assert rotation.theta == rot_arith.wrap24(before[0] + before[1]) and rotation.omega == before[1]
            fields = rotation_fields(result)
            assert (fields["delta"], fields["residual"]) == (0, 0)
            assert fields["tracks_used"] == 7 - len(dark)
    assert statuses == [pm.ROT_REJECTED, pm.ROT_COASTED, pm.ROT_REJECTED, pm.ROT_COASTED,
                        pm.ROT_REJECTED | pm.ROT_LOST]


def test_enough_tracks_at_half_the_table():
    tracker, points, params, config, _ = locked_disc(frames=3)
    result = tracker.process(3, config, params, lab_ions(points, 1.5, dark=(4, 5, 6)))
    assert result.rotation.accepted and result.rotation.sums.n == 4
    assert [t.coast for t in tracker.tracks].count(1) == 3


def test_step_of_two_after_an_aborted_frame():
    tracker, points, params, config, results = locked_disc(step=2.0, frames=2)
    theta, omega = tracker.rotation.theta, tracker.rotation.omega
    result = tracker.process(3, config, params, lab_ions(points, 3 * 2.0))
    rotation = result.rotation
    assert rotation.k == 2 and rotation.theta_p == rot_arith.wrap24(theta + 2 * omega)
    assert rotation.accepted and rotation_fields(result)["k"] == 2
    far = tracker.process(300, config, params, lab_ions(points, 300 * 2.0))
    assert far.rotation.k == 297 and rotation_fields(far)["k"] == 255


def test_committed_step_sets_omega_and_keeps_theta():
    tracker, points, params, config, _ = locked_disc(frames=3)
    theta = tracker.rotation.theta
    faster = rotating(0.52)
    result = tracker.process(3, faster, params, lab_ions(points, 1.0 + 0.52))
    assert result.rotation.theta_p == rot_arith.wrap24(theta + binary(0.52))
    assert result.rotation.accepted and len(tracker.tracks) == 7


def test_window_move_moves_no_track():
    tracker, points, params, config, _ = locked_disc(frames=3)
    before = track_state(tracker)
    moved = rotating(0.5, x0=4, y0=2, centre=(CENTRE[0] + 4 * 256, CENTRE[1] + 2 * 256))
    result = tracker.process(3, moved, params, lab_ions(points, 1.5))
    assert result.rotation.accepted
    assert all(abs(a[0] - b[0]) <= 3 and abs(a[1] - b[1]) <= 3 for a, b in zip(track_state(tracker), before))


def test_angle_wraps_through_a_full_turn():
    tracker = pm.Tracker()
    points = disc(7, 7.0)
    params = pm.TrackParams()
    config = rotating(2.0)
    for n in range(12):
        result = tracker.process(n, config, params, lab_ions(points, n * 2.0))
        assert n == 0 or result.rotation.accepted, n
    assert abs(rot_arith.signed24(tracker.rotation.theta - binary(22.0))) < 400


# The model at its ports

def test_rotation_events_counters_and_registers():
    model = pm.PxtModel()
    assert not model.write(pm.SH_WIN_SIZE, 64 << 16 | 128)
    assert not model.write(pm.SH_MODE, 0x01010000 | 8 << 8 | pm.MODE_ROTATING)
    assert not model.write(pm.SH_ROT_CENTER_X, CENTRE[0])
    assert not model.write(pm.SH_ROT_CENTER_Y, CENTRE[1])
    assert not model.write(pm.SH_ROT_STEP, binary(0.5))
    assert not model.write(pm.RING_SLOTS, 32)
    assert not model.write(pm.CTRL, pm.CTRL_ENABLE | pm.CTRL_COMMIT)
    points = disc(7, 7.0)
    seen = {}

    class Seen:
        def __init__(self, ions):
            self.status = {}
            self.ions = [{"x": i.x, "y": i.y, "species": 0, "best_score": 0x6000, "margin": 0x3000,
                          "scores": [0x6000, 0x8000, 0x8000, 0x8000],
                          "flags": {"unfitted": 0, "converged": 1, "clipped": 0, "crowded": 0}}
                         for i in ions]

    model.ion_source = seen.get
    angles = [0.0, 0.5, 1.0, 1.8, 2.3, 2.8, 3.0, 3.5]
    for n, angle in enumerate(angles):
        seen[n] = Seen(lab_ions(points, angle))
        model.push_frame(np.full((64, 128), 100, dtype=np.uint16))
    kinds = [pm.decode_event(e) for e in model.events() if e >> 60 == pm.EV_ROTATION]
    assert [(payload, frame) for _, _, payload, frame in kinds] == [
        (pm.ROT_EVENT_LOCKED, 1), (pm.ROT_EVENT_LOST, 5), (pm.ROT_EVENT_LOCKED, 7)]
    counts = model.counters()
    assert (counts["CNT_ROT_COASTED"], counts["CNT_ROT_REJECTED"], counts["CNT_ROT_LOST"]) == (0, 3, 1)
    records = model.records()
    assert all(len(words) == 6 + 3 * 8 for _, _, words in records)
    last = pm.decode_rotation_words(*records[-1][2][-2:])
    assert model.read(pm.ROT_ANGLE) == (last["theta"], False)
    assert model.read(pm.ROT_RATE) == (last["omega"] & 0xFFFFFFFF, False)
    assert last["omega"] > 0


def test_stale_job_is_not_discriminated():
    params = state_model.StateParams(enable=1)
    codes = np.full((16, 32), 200, dtype=np.int16)
    site = pm.StateSite(site=0, origin=0, fresh=True, species=0, confirmed=False, conf_species=0,
                        pred_x=8 * 256, pred_y=8 * 256)
    for mode, frame_num, discriminated in ((2, 6, True), (2, 7, False), (1, 7, True)):
        disc_model = state_model.StateDiscriminator()
        job = pm.StateJob(frame_num=5, mode=mode, ion_count=1, x0=0, y0=0, cleared=True, sites=[site])
        disc_model.take_job(job, params)
        state = disc_model.frame(frame_num, mode, 1, 32, 16, 0, 0, codes, params)
        assert state.tracks[0].discriminated == discriminated, (mode, frame_num)
        assert state.report == [int(discriminated) << 1 | int(discriminated) | 1 << 23]
        assert disc_model.levels[0].dark == 0 if not discriminated else True


# Two models and float64

def random_sequence(rng, frames):
    """A random rotating disc: ions, step, centre and window as the study draws them, smaller."""
    count = rng.choice([7, 12, 19, 30, 37, 64])
    pitch = rng.uniform(6.0, 8.0)
    points = disc(count, pitch)
    step = rng.choice([0.0, 0.05, 0.5, 2.0]) * rng.choice([1, -1])
    programmed = step * (1 + rng.uniform(-0.01, 0.01)) + rng.uniform(-0.002, 0.002)
    truth = (256.0 + rng.uniform(-0.5, 0.5), 64.0 + rng.uniform(-0.5, 0.5))
    centre = (int(round(truth[0] * 256 + rng.uniform(-128, 128))), int(round(truth[1] * 256 + rng.uniform(-128, 128))))
    species = [rng.randrange(3) for _ in points]
    noise = rng.uniform(0.02, 0.1)
    dark_ions = set(rng.sample(range(count), rng.randrange(0, max(1, count // 8))))
    config = rotating(programmed, ion_count=count, centre=centre, width=512, height=128)
    angle = rng.uniform(0, 2 * math.pi)
    frame_num = 0
    for _ in range(frames):
        dark = dark_ions if rng.random() < 0.5 else ()
        truth_q8 = (int(round(truth[0] * 256)), int(round(truth[1] * 256)))
        ions = lab_ions(points, angle, truth_q8, noise, rng, species, dark)
        yield frame_num, config, ions
        gap = 2 if rng.random() < 0.05 else 1
        frame_num += gap
        angle += gap * step + rng.gauss(0, 0.005)


def test_float64_turns_and_angle_on_random_discs():
    rng = random.Random(2024)
    checker = rot_float.Checker()
    frames = 0
    for sequence in range(24):
        tracker = pm.Tracker()
        params = pm.TrackParams()
        for frame_num, config, ions in random_sequence(rng, 25):
            result = tracker.process(frame_num, config, params, ions)
            checker.add((sequence, frame_num), result.rotation)
            frames += 1
    summary = checker.summary()
    print(f"float64 over {frames} frames: {summary}")
    assert summary["angle_frames"] > frames // 2
    assert checker.failures() == []


def test_track_unit_model_agrees_with_the_tracker():
    rng = random.Random(77)
    compared = 0
    for sequence in range(10):
        tracker = pm.Tracker()
        unit = tm.TrackModel()
        params = pm.TrackParams()
        live = tm.Live()
        for frame_num, config, ions in random_sequence(rng, 20):
            result = tracker.process(frame_num, config, params, ions)
            frame = tm.Frame(frame_num, [tm.Ion(x=i.x, y=i.y, species=i.species, best=i.score,
                                                margin=i.margin, flags=0x4) for i in ions],
                             mode=config.mode, ion_count=config.ion_count, width=config.width,
                             height=config.height, rot_center_x=config.rot_center_x,
                             rot_center_y=config.rot_center_y, rot_step=config.rot_step)
            words, lost, _ = unit.frame(frame, live)
            want = list(result.words)
            for k in range(config.ion_count):
                want[5 + 2 * k] &= ~CONFIRMED_BITS
            assert words[:2] + words[4:] == want[:2] + want[4:], (sequence, frame_num)
            assert lost == result.lost_sites and unit.events == result.events
            assert unit.searched == (not result.rotation.rejected)
            assert [(s.origin, s.fresh, s.pred_x, s.pred_y) for s in unit.job.sites] == [
                (s.origin, s.fresh, s.pred_x, s.pred_y) for s in result.job.sites]
            compared += 1
    print(f"{compared} frames agree")


def test_linear_and_2d_records_unchanged_but_for_the_rotation_words():
    tracker = pm.Tracker()
    config = pm.TrackConfig(mode=1, ion_count=3, width=64, height=32)
    result = tracker.process(0, config, pm.TrackParams(), [pm.Ion(x=2560, y=2048), pm.Ion(x=5120, y=4096)])
    assert result.words[-2:] == [0, 0] and result.rotation is None
    assert result.words[0] >> 56 & 3 == 1


def test_rejected_frame_deep_copy_of_tracks():
    tracker, points, params, config, _ = locked_disc(frames=3)
    saved = copy.deepcopy(tracker.tracks)
    tracker.process(3, config, params, lab_ions(points, 1.8))
    assert [(t.x, t.y, t.vx, t.vy, t.average_x, t.estimates, t.alarm) for t in tracker.tracks] == [
        (t.x, t.y, t.vx, t.vy, t.average_x, t.estimates, t.alarm) for t in saved]


def test_float_tracker_follows_the_exact_model():
    rng = random.Random(31)
    worst = 0.0
    for sequence in range(8):
        exact = pm.Tracker()
        free = rot_float.FloatTracker()
        params = pm.TrackParams()
        for frame_num, config, ions in random_sequence(rng, 20):
            result = exact.process(frame_num, config, params, ions)
            other = free.process(frame_num, config, params, ions)
            assert other.status == result.rotation.status, (sequence, frame_num)
            if result.rotation.acquired:
                continue
            error = abs(rot_float.wrap_pi(rot_float.radians(result.rotation.theta) - other.theta))
            worst = max(worst, error)
            assert error < 1e-2, (sequence, frame_num, error)
    print(f"float64 tracker within {worst:.2e} rad of the exact model")
