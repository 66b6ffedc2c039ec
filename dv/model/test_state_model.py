# State discriminator model checks

import itertools
import random
from fractions import Fraction
from math import floor
from types import SimpleNamespace

import numpy as np
import pytest

import frames
import pxt_model as pm
import state_model as sm
from test_model import fresh_model

LEVEL_MIN = -(1 << 19)
LEVEL_MAX = (1 << 19) - 1


# Independent implementations

def reference_levels(count, dark, bright, weight, rate, low, high, hold):
    """Level step written with exact fractions and a clamp of the separation."""
    thr = dark + floor(Fraction(weight * (bright - dark), 256))
    is_bright = count >= thr
    if rate == 0 or hold:
        return is_bright, thr, dark, bright
    if is_bright:
        bright = bright + floor(Fraction(count - bright, 2 ** rate))
    else:
        dark = dark + floor(Fraction(count - dark, 2 ** rate))
    separation = min(max(bright - dark, low), high)
    if is_bright:
        dark = bright - separation
    else:
        bright = dark + separation
    clamp = lambda value: min(max(value, LEVEL_MIN), LEVEL_MAX)
    return is_bright, thr, clamp(dark), clamp(bright)


def reference_aperture(codes, cx, cy, side):
    """Pixel by pixel over the aperture."""
    codes = np.asarray(codes, dtype=np.int64)
    height, width = codes.shape
    half = side // 2
    total = 0
    clipped = saturated = False
    for y in range(cy - half, cy + half + 1):
        for x in range(cx - half, cx + half + 1):
            if not (0 <= x < width and 0 <= y < height):
                clipped = True
                continue
            value = int(codes[y, x])
            total += value
            saturated |= value in (32767, -32768)
    return min(max(total, LEVEL_MIN), LEVEL_MAX), clipped, saturated


def site(origin=None, species=0, confirmed=False, conf_species=0, pred=(0, 0)):
    return SimpleNamespace(origin=0 if origin is None else origin, fresh=origin is None,
                           species=species, confirmed=confirmed, conf_species=conf_species,
                           pred_x=pred[0], pred_y=pred[1])


def job(frame_num, sites, mode=0, ion_count=8, x0=0, y0=0):
    return SimpleNamespace(frame_num=frame_num, mode=mode, ion_count=ion_count, x0=x0, y0=y0,
                           cleared=False, sites=sites)


# Level arithmetic

def test_levels_brute_force_small_ranges():
    values = range(-6, 7)
    checked = 0
    for count, dark, bright in itertools.product(values, repeat=3):
        for weight, rate, (low, high), hold in itertools.product(
                (0, 1, 0x80, 0xC0, 0xFF), (0, 1, 2, 5), ((0, 0), (0, 3), (2, 2), (1, 20)), (False, True)):
            want = reference_levels(count, dark, bright, weight, rate, low, high, hold)
            got = sm.classify(count, dark, bright, weight, rate, low, high, hold)
            assert got == want, (count, dark, bright, weight, rate, low, high, hold)
            checked += 1
    print(f"{checked} level steps checked exhaustively")


def test_levels_random_wide_and_saturating():
    rng = random.Random(2101)
    edges = (LEVEL_MIN, LEVEL_MIN + 1, -1, 0, 1, LEVEL_MAX - 1, LEVEL_MAX)
    saturated = 0
    for _ in range(20000):
        pick = lambda: rng.choice(edges) if rng.random() < 0.3 else rng.randint(LEVEL_MIN, LEVEL_MAX)
        count, dark, bright = pick(), pick(), pick()
        weight = rng.randint(0, 255)
        rate = rng.randint(0, 15)
        low = rng.randint(0, 0xFFFF)
        high = rng.randint(low, 0xFFFF)
        hold = rng.random() < 0.1
        want = reference_levels(count, dark, bright, weight, rate, low, high, hold)
        assert sm.classify(count, dark, bright, weight, rate, low, high, hold) == want
        saturated += want[2] in (LEVEL_MIN, LEVEL_MAX) or want[3] in (LEVEL_MIN, LEVEL_MAX)
    assert saturated > 100, "the draw reached the level limits too rarely"


def test_band_moves_the_other_level():
    # Bright count far above: the bright level moves, the dark one follows at HI
    assert sm.classify(3200, 0, 1600, 0x80, 1, 0x100, 0x800, False) == (True, 800, 2400 - 0x800, 2400)
    # Dark count far below: the dark level moves, the bright one follows at HI
    assert sm.classify(-3000, 0, 1000, 0x80, 0, 0x100, 0x800, False) == (False, 500, 0, 1000)
    assert sm.classify(-3000, 0, 1000, 0x80, 1, 0x100, 0x800, False) == (False, 500, -1500, -1500 + 0x800)
    # Separation below LO: the other level is pushed out
    assert sm.classify(100, 0, 120, 0x80, 0, 50, 500, False) == (True, 60, 0, 120)
    assert sm.classify(100, 0, 120, 0x80, 2, 50, 500, False) == (True, 60, 0, 115)
    assert sm.classify(100, 0, 120, 0x80, 2, 200, 500, False) == (True, 60, 115 - 200, 115)


def test_float_version_follows_the_exact_one():
    rng = np.random.default_rng(2102)
    agree = total = 0
    for _ in range(200):
        dark_e = dark_f = int(rng.integers(0, 2000))
        bright_e = bright_f = dark_e + int(rng.integers(100, 3000))
        true_dark, true_bright = rng.uniform(0, 3000), rng.uniform(3000, 6000)
        weight, rate = int(rng.integers(0x40, 0xC0)), int(rng.integers(1, 5))
        for _ in range(50):
            count = int(rng.poisson(true_bright if rng.random() < 0.5 else true_dark))
            exact = sm.classify(count, dark_e, bright_e, weight, rate, 0x40, 0x3E80, False)
            flt = sm.classify_float(count, dark_f, bright_f, weight, rate, 0x40, 0x3E80, False)
            dark_e, bright_e, dark_f, bright_f = exact[2], exact[3], flt[2], flt[3]
            agree += exact[0] == flt[0]
            total += 1
            assert abs(dark_e - dark_f) < 2 ** rate + 2 and abs(bright_e - bright_f) < 2 ** rate + 2
    assert agree / total > 0.99


# Apertures

def test_aperture_sums_against_pixel_loop():
    rng = np.random.default_rng(2103)
    for trial in range(400):
        height, width = int(rng.integers(8, 20)), int(rng.integers(16, 40))
        codes = rng.integers(-300, 3000, (height, width))
        if trial % 3 == 0:
            ys, xs = rng.integers(0, height, 3), rng.integers(0, width, 3)
            codes[ys, xs] = rng.choice([32767, -32768], 3)
        if trial % 7 == 0:
            codes[:] = 32767
        side = int(rng.choice([1, 3, 5, 7, 9]))
        cx, cy = int(rng.integers(-6, width + 6)), int(rng.integers(-6, height + 6))
        codes16 = codes.astype(np.int16)
        assert sm.aperture_sum(codes16, cx, cy, side) == reference_aperture(codes, cx, cy, side)
        assert sm.aperture_sum(codes16.view(np.uint16), cx, cy, side) == reference_aperture(codes, cx, cy, side)


def test_aperture_sum_saturates_at_20_bits():
    codes = np.full((16, 16), 32767, dtype=np.int16)
    assert sm.aperture_sum(codes, 8, 8, 9) == (LEVEL_MAX, False, True)
    codes[:] = -32768
    assert sm.aperture_sum(codes, 8, 8, 9) == (LEVEL_MIN, False, True)
    codes[:] = 32766
    assert sm.aperture_sum(codes, 8, 8, 5) == (LEVEL_MAX, False, False)


def test_aperture_centre_rounds_and_shifts():
    assert sm.aperture_centre(10 * 256 + 127, 5 * 256 + 128) == (10, 6)
    assert sm.aperture_centre(-129, -128) == (-1, 0)
    assert sm.aperture_centre(20 * 256, 3 * 256, dx0=4, dy0=-2) == (16, 5)


# Report, record and levels across jobs

def test_report_payloads():
    for held in (0, 1, 9, 10, 11, 20, 63, 64):
        tracks = [sm.TrackState(discriminated=t % 3 != 2, bright=t % 2 == 0) for t in range(held)]
        payloads = sm.report_payloads(tracks)
        assert len(payloads) == max(1, -(-held // 10))
        for number, payload in enumerate(payloads):
            r, last, pairs = sm.decode_report(payload)
            assert r == number and last == (number == len(payloads) - 1)
            assert payload >> 24 == 0
            for j, (bright, disc) in enumerate(pairs):
                t = 10 * number + j
                want = (int(tracks[t].bright and tracks[t].discriminated), int(tracks[t].discriminated)) \
                    if t < held else (0, 0)
                assert (bright, disc) == want


def test_record_bits():
    state = sm.TrackState(discriminated=True, bright=True, count=-17, clipped=True, saturated=False)
    bits = state.record_bits()
    assert bits >> 18 & 0x3FFF == (-2) & 0x3FFF
    assert bits >> 50 & 0xF == 0b0111
    assert bits & ~sm.RECORD_STATE_MASK == 0
    assert sm.TrackState(discriminated=True, count=LEVEL_MAX).record_bits() >> 18 & 0x3FFF == 0x1FFF
    assert sm.TrackState(discriminated=True, count=LEVEL_MIN).record_bits() >> 18 & 0x3FFF == 0x2000
    assert sm.TrackState(discriminated=False, bright=True, count=500).record_bits() == 0


def test_levels_follow_sites():
    params = sm.StateParams(enable=0b0011, dark=(10, 20, 30, 40), bright=(1000, 2000, 3000, 4000), rate=(0,) * 4)
    disc = sm.StateDiscriminator()
    codes = np.zeros((16, 64), dtype=np.int16)
    state = disc.frame(0, 0, 8, 64, 16, 0, 0, codes, params)
    assert state.tracks == [] and state.report == [1 << 23]
    first = job(0, [site(None, 0, pred=(5 * 256, 8 * 256)), site(None, 1, pred=(20 * 256, 8 * 256)),
                    site(None, 0, pred=(40 * 256, 8 * 256))])
    assert disc.take_job(first, params, state) == [0, 0, 0]
    assert [(d, b) for _, d, b in disc.level_table()] == [(10, 1000), (20, 2000), (10, 1000)]

    # Move the levels: one kept, one acquired (key changes), one fresh, one renumbered
    for pair, value in zip(disc.levels, (111, 222, 333)):
        pair.dark = value
    params2 = sm.StateParams(enable=0b0011, dark=(1, 2, 3, 4), bright=(100, 200, 300, 400), rate=(0,) * 4)
    state = disc.frame(1, 0, 8, 64, 16, 0, 0, codes, params2)
    second = job(1, [site(None, 1), site(0, 0), site(1, 1, confirmed=True, conf_species=1),
                     site(2, 0, confirmed=True, conf_species=1)])
    disc.take_job(second, params2, state)
    assert [(d, b) for _, d, b in disc.level_table()] == [(2, 200), (111, 1000), (2, 200), (2, 200)]


def test_window_move_and_clear():
    params = sm.StateParams(enable=1, aperture=(3,) * 4, rate=(0,) * 4)
    disc = sm.StateDiscriminator()
    codes = np.zeros((16, 64), dtype=np.int16)
    codes[8, 30] = 160
    disc.take_job(job(0, [site(None, pred=(34 * 256, 8 * 256))], x0=100), params)
    state = disc.frame(1, 0, 8, 64, 16, 104, 0, codes, params)
    assert state.tracks[0].centre == (30, 8) and state.tracks[0].count == 160

    # A new ion count empties the tracks of the frame
    state = disc.frame(2, 0, 7, 64, 16, 104, 0, codes, params)
    assert state.tracks == [] and state.report == [1 << 23]


def test_species_left_out_reads_no_pixel():
    params = sm.StateParams(enable=0b0010)
    disc = sm.StateDiscriminator()
    codes = np.full((16, 64), 500, dtype=np.int16)
    disc.take_job(job(0, [site(None, 0, pred=(10 * 256, 8 * 256)), site(None, 1, pred=(30 * 256, 8 * 256))]), params)
    before = disc.level_table()
    state = disc.frame(1, 0, 8, 64, 16, 0, 0, codes, params)
    assert not state.tracks[0].discriminated and state.tracks[1].discriminated
    assert disc.level_table()[0] == before[0]
    assert state.report == [0b11 << 2 | 1 << 23]


# Registers and the block model

def test_state_registers_and_refusals():
    model = pm.PxtModel()
    resets = {0x180: 0, 0x184: 0x5555, 0x188: 0x80808080, 0x18C: 0x2222, 0x190: 0, 0x19C: 0,
              0x1A0: 0x640, 0x1AC: 0x640, 0x1B0: 0x3E800100, 0x1BC: 0x3E800100, 0x148: 0}
    for addr, value in resets.items():
        assert model.read(addr) == (value, False), hex(addr)
    for addr, value in ((0x184, 0x5554), (0x184, 0x5B55), (0x184, 0x0555), (0x184, 0xF555),
                        (0x1B4, 0x00FF0100), (0x148, 1), (0x004, 0)):
        before = model.read(addr)
        assert model.write(addr, value), hex(addr)
        assert model.read(addr) == before
    assert model.write(0x180, 0xF, strb=0x3)
    assert not model.write(0x180, 0xFFFFFFFF) and model.read(0x180)[0] == 0xF
    assert not model.write(0x184, 0xFFFF9137) and model.read(0x184)[0] == 0x9137
    assert not model.write(0x194, 0xFFFFFFFF) and model.read(0x194)[0] == 0xFFFFF
    assert not model.write(0x18C, 0x1234ABCD) and model.read(0x18C)[0] == 0xABCD
    assert not model.write(0x1B8, 0x01000100)


def chain_model(state_enable=1, frames_count=6, seed=2104, aperture=0x5555):
    images, _ = frames.linear_chain(n_ions=4, n_frames=frames_count, height=16, width=64, seed=seed)
    model = fresh_model(width=64, height=16, ion_count=4, slots=64)
    assert not model.write(pm.STATE_ENABLE, state_enable)
    assert not model.write(pm.STATE_APERTURE, aperture)
    return model, images


def test_block_model_reports_and_record_fields():
    model, images = chain_model()
    for image in images:
        model.push_frame(image)
    events = model.events()
    records = model.records()
    reports = [e for e in events if e >> 60 == 6]
    assert len(reports) == len(images)
    done = [e for e in events if e >> 60 == 0]
    for report in reports:
        frame = report & 0xFFFFFFFF
        assert events.index(report) < next(k for k, e in enumerate(events) if e >> 60 == 0 and e & 0xFFFFFFFF == frame)
    assert len(done) == len(images)

    # Every record's state fields from the previous record's job, summed again here
    jobs = {}
    for entry in model.frame_log:
        result = entry["result"]
        frame = entry["frame_num"]
        words = records[frame][2]
        previous = jobs.get(frame - 1)
        for n, s in enumerate(result.job.sites):
            word = words[4 + 2 * n]
            if s.fresh or previous is None:
                assert word & sm.RECORD_STATE_MASK == 0
                continue
            origin = previous.sites[s.origin]
            cx, cy = (origin.pred_x + 128) >> 8, (origin.pred_y + 128) >> 8
            count, clipped, saturated = reference_aperture(entry["codes"], cx, cy, 5)
            assert word >> 51 & 1
            assert word >> 18 & 0x3FFF == min(max(count >> 4, -8192), 8191) & 0x3FFF
            assert (word >> 52 & 1, word >> 53 & 1) == (clipped, saturated)
        jobs[frame] = result.job
    assert any(w >> 50 & 1 for _, _, ws in records for w in sm.entry_words(ws)), "no ion read bright"


def test_block_model_disabled_leaves_records_alone():
    model, images = chain_model(state_enable=0)
    for image in images:
        model.push_frame(image)
    assert not [e for e in model.events() if e >> 60 == 6]
    for _, _, words in model.records():
        assert all(w & sm.RECORD_STATE_MASK == 0 for w in sm.entry_words(words))


def test_block_model_aborted_frame_changes_nothing():
    model, images = chain_model(frames_count=5)
    reference, _ = chain_model(frames_count=5)
    for k, image in enumerate(images):
        if k == 3:
            model.push_beats(frames.malformed_beats(image, "short_line", line=8, column=5))
        model.push_frame(image)
        reference.push_frame(image)
    assert model.discriminator.level_table() == reference.discriminator.level_table()
    reported = [e & 0xFFFFFFFF for e in model.events() if e >> 60 == 6]
    assert reported == [0, 1, 2, 4, 5]
    after = next(s for s in model.discriminator.history if s.frame_num == 4)
    assert after.job_frame == 2


def test_event_queue_series():
    def ev(kind, frame, payload=0):
        return pm.make_event(kind, payload, frame)

    series = [ev(6, 9, 0), ev(6, 9, 1 << 20 | 1 << 23)]
    queue = pm.EventQueue()
    for k in range(6):
        queue.raise_event(ev(3, k))
    assert queue.raise_series(series)
    assert not queue.raise_series(series) and queue.state_dropped == 1
    queue.pop()
    queue.raise_event(ev(3, 20))
    queue.raise_event(ev(3, 21))
    assert queue.pending
    queue.pop()
    assert not queue.raise_series(series[:1]) and queue.state_dropped == 2

    raised = [ev(3, k) for k in range(5)] + series + [ev(0, 9)] + series + [ev(0, 10)]
    beats, dropped, state_dropped = pm.held_stream_outcome(raised)
    assert state_dropped == 1 and dropped == 1
    assert beats == raised[:7] + [ev(0, 9)]
    beats, dropped, state_dropped = pm.scheduled_outcome(raised, [0] * 5 + [3, 0, 0, 0, 0, 0])
    assert state_dropped == 0 and dropped == 0 and beats == raised
