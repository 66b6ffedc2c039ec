"""Scripted scenes, state register values and the level window for the top-level state tests"""

import os

import numpy as np
from cocotb.triggers import RisingEdge, Timer

from env.apb import ApbTransfer
from env.camera import frame_beats
from env.flow import drain, wait_camera
from env.regs import REGS
from env.scene import frames
from env.scoreboard import compare_records, describe_event, event_source
from env.tb import RESET_QUIET_CYCLES

SPECIES = 4
KIND_ION_LOST = 3
KIND_REORDER = 2
KIND_STATE_REPORT = 6
FLAG_PRESENT, FLAG_COASTING, FLAG_NEW = 1, 2, 4


def run_seed(default):
    """The testcase's own seed at PXT_SEED 1 and another one at every other PXT_SEED.

    PXT_TB_SEED still replaces the seed outright."""
    if "PXT_TB_SEED" in os.environ:
        return int(os.environ["PXT_TB_SEED"])
    run = int(os.environ.get("PXT_SEED", "1"))
    return default if run == 1 else default + 1000 * (run - 1)


def coast_word(limits):
    """TRACK_COAST with one limit per species."""
    return sum(limit << REGS.TRACK_COAST_SHIFT(n) for n, limit in enumerate(limits))


def state_writes(enable, aperture, dark, bright, weight=0x80, rate=2, band=(0x100, 0x3E80)):
    """STATE_* register writes; aperture, dark, bright, weight and rate are per species."""
    def four(value):
        return tuple(value) + (value[-1],) * (SPECIES - len(value)) if isinstance(value, (tuple, list)) \
            else (value,) * SPECIES

    aperture, dark, bright, weight, rate = map(four, (aperture, dark, bright, weight, rate))
    assert 0 <= band[0] <= band[1] <= 0xFFFF, f"band {band} outside 16 bits or reversed"
    writes = [
        (REGS.STATE_APERTURE, sum(a << REGS.STATE_APERTURE_SHIFT(n) for n, a in enumerate(aperture))),
        (REGS.STATE_WEIGHT, sum(w << REGS.STATE_WEIGHT_SHIFT(n) for n, w in enumerate(weight))),
        (REGS.STATE_RATE, sum(k << REGS.STATE_RATE_SHIFT(n) for n, k in enumerate(rate))),
    ]
    for n in range(SPECIES):
        writes.append((REGS.STATE_DARK(n), dark[n] & REGS.STATE_LEVEL_MASK))
        writes.append((REGS.STATE_BRIGHT(n), bright[n] & REGS.STATE_LEVEL_MASK))
        writes.append((REGS.STATE_BAND(n), band[0] << REGS.STATE_BAND_LO_SHIFT | band[1] << REGS.STATE_BAND_HI_SHIFT))
    writes.append((REGS.STATE_ENABLE, enable))
    return tuple(writes)


def levels_for(photons, background, sigma, side, scale=(1.0, 1.0)):
    """Dark and bright levels in Q15.4 of an ion centred in an aperture, each scaled."""
    fraction = frames.pixel_fractions(side // 2, side // 2, sigma, side, side).sum()
    dark = background * side * side
    bright = dark + photons * fraction
    return int(round(16 * dark * scale[0])), int(round(16 * bright * scale[1]))


def scripted(xs, ys, photons, sigmas, width, height, seed, background=4.0, jitter=0.02):
    """Frames of ions at given sensor positions and photon counts, one row per frame.

    xs and ys are in window coordinates of a window at (0, 0); origins, a list
    of (x0, y0) per frame, is applied by the caller with shift()."""
    rng = np.random.default_rng(seed)
    images, truths = [], []
    for x, y, emitted in zip(np.asarray(xs, float), np.asarray(ys, float), np.asarray(photons, float)):
        truth = frames.Truth(x=x + rng.normal(0.0, jitter, x.size), y=y + rng.normal(0.0, jitter, y.size),
                             photons=emitted, sigma=np.asarray(sigmas, dtype=float), background=background)
        images.append(frames.render(truth, height, width, rng))
        truths.append(truth)
    return images, truths


def entry_state(word):
    """(count, bright, discriminated, clipped, saturated) of record entry word 0."""
    count = (word >> 18) & 0x3FFF
    count -= (count & 0x2000) << 1
    return count, (word >> 50) & 1, (word >> 51) & 1, (word >> 52) & 1, (word >> 53) & 1


def entry(words, site):
    """Position in pixels, flags, species and coast count of one record entry."""
    first, second = words[4 + 2 * site], words[5 + 2 * site]
    return {
        "x": (first & 0x3FFFF) / 256,
        "y": ((first >> 32) & 0x3FFFF) / 256,
        "flags": (second >> 40) & 0xFF,
        "species": (second >> 38) & 3,
        "coast": (second >> 48) & 0xFF,
        "state": entry_state(first),
    }


def nearest_site(words, x, y):
    """Site of the held entry nearest to (x, y) and its distance in pixels."""
    held = (words[0] >> 40) & 0xFF
    best = None
    for site in range(held):
        item = entry(words, site)
        distance = float(np.hypot(item["x"] - x, item["y"] - y))
        if best is None or distance < best[1]:
            best = (site, distance)
    return best


def events_of(events, kind):
    return [event for event in events if event >> 60 == kind]


def bright_bits(model):
    """Bright and discriminated bits of every track of every frame that the model discriminated."""
    return [(state.frame_num, tuple((t.bright, t.discriminated) for t in state.tracks))
            for state in model.discriminator.history]


def replay(model, mode, ion_count, width, height, origins=None, key=None, aborted=None):
    """Bright and discriminated bits of the model's frames, replayed with a change.

    The state model is run again on the codes and jobs of model.frame_log.
    key replaces its level key (the confirmed bit and species), and aborted
    maps a frame number to (frame number, codes) of an aborted frame that
    followed it, whose sums then move the levels as those of a frame that
    completed. A test uses it to show that its scene depends on the rule it
    checks. origins maps a frame number to its window origin."""
    import state_model

    params = state_model.StateParams.from_registers(model.live)
    saved = state_model.site_key
    if key is not None:
        state_model.site_key = key
    try:
        discriminator = state_model.StateDiscriminator()
        bits = []
        for item in model.frame_log:
            frame_num = item["frame_num"]
            x0, y0 = (origins or {}).get(frame_num, (0, 0))
            state = discriminator.frame(frame_num, mode, ion_count, width, height, x0, y0, item["codes"], params)
            discriminator.take_job(item["result"].job, params, state)
            bits.append((state.frame_num, tuple((t.bright, t.discriminated) for t in state.tracks)))
            if aborted and frame_num in aborted:
                number, codes = aborted[frame_num]
                discriminator.frame(number, mode, ion_count, width, height, x0, y0, codes, params)
    finally:
        state_model.site_key = saved
    return bits


def track_words(weights, confirmed, species, dark, bright):
    """Words 0 to 3 of one held track of the level window."""
    weight = weights >> REGS.STATE_WEIGHT_SHIFT(species) & 0xFF
    threshold = dark + ((weight * (bright - dark)) >> 8)
    track = 1 | int(confirmed) << 1 | species << 2
    return tuple(value & 0xFFFFFFFF for value in (dark, bright, threshold, track))


def window_words(model, tracks):
    """Words 0 to 3 of tracks 0 to tracks - 1 of the level window, from the model's levels of its last job."""
    weights = model.live[REGS.STATE_WEIGHT]
    table = model.discriminator.level_table()
    words = []
    for n in range(tracks):
        if n >= len(table):
            words.append((0, 0, 0, 0))
            continue
        (confirmed, species), dark, bright = table[n]
        words.append(track_words(weights, confirmed, species, dark, bright))
    return words


async def commit_between_frames(tb, writes):
    """Write shadow registers and commit them once the camera is idle, between frames."""
    await wait_camera(tb)
    for addr, value in writes:
        await tb.write(addr, value, expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0)
    tb.log.info("cycle %d: committed %s", tb.cycle, [(hex(addr), hex(value)) for addr, value in writes])


async def read_window(tb, tracks):
    """Words 0 to 3 of tracks 0 to tracks - 1 of the level window, read over APB."""
    words = []
    for n in range(tracks):
        row = []
        for word in range(REGS.TRACK_LEVEL_WORDS):
            row.append(await tb.read_table(REGS.TRACK_LEVEL(n, word)))
        words.append(tuple(row))
    return words


async def check_window(tb, label, spare=1):
    """Read the held tracks and spare tracks past them and compare with the model; returns the tracks held."""
    tb.sync_model()
    tb.model.records()
    held = len(tb.model.discriminator.level_table())
    tracks = min(64, held + spare)
    want = window_words(tb.model, tracks)
    got = await read_window(tb, tracks)
    wrong = [n for n in range(tracks) if got[n] != want[n]]
    for n in wrong[:4]:
        tb.checker.error(tb.cycle, f"{label}: level window of track {n} reads "
                         f"{tuple(hex(v) for v in got[n])}, model {tuple(hex(v) for v in want[n])}")
    tb.log.info("%s: %d tracks held, level window %s", label, held,
                "matches the model" if not wrong else f"differs on {len(wrong)} tracks")
    return held


def clamp_counts(model, band_low, band_high, since=0):
    """Level updates of the model that ended on the lower and on the upper band end, by class.

    Returns {("low" or "high", bright bit): count} over the frames from
    position since of the discriminator's history."""
    counts = {}
    for state in model.discriminator.history[since:]:
        for track in state.tracks:
            if not track.discriminated or track.clipped or track.saturated:
                continue
            separation = track.bright_level - track.dark
            for end, value in (("low", band_low), ("high", band_high)):
                if separation == value:
                    key = (end, int(track.bright))
                    counts[key] = counts.get(key, 0) + 1
    return counts


async def send_held(tb, host, images, free):
    """Send the first free images on a free result stream, then the rest one at a time with it held.

    Returns the count of model events and of events taken before the hold."""
    for image in images[:free]:
        tb.camera.send(frame_beats(image))
        await drain(tb, host, settle_cycles=100)
    tb.sync_model()
    before = len(tb.model.events())
    tb.checker.expect(len(tb.sink.events) == before, tb.cycle,
                      f"{len(tb.sink.events)} events taken on a free stream, model raised {before}")
    seen_before = len(tb.sink.events)

    # Hold the stream while each frame raises its events
    tb.sink.hold()
    for image in images[free:]:
        tb.camera.send(frame_beats(image))
        await drain(tb, host, settle_cycles=100)
    tb.log.info("cycle %d: %d frames done while held, %d beats offered", tb.cycle, len(images) - free,
                tb.sink.valid_cycles)
    tb.sink.release()
    await tb.wait_cycles(200)
    return before, seen_before


def check_before_reset(tb, host, old_model):
    """Records and events that left before the reset are the old model's first ones, unit by unit."""
    seen = list(host.records)
    compare_records(tb, seen, old_model.records()[: len(seen)], label="records before reset")
    host.records.clear()
    events = list(tb.sink.events)
    model_events = old_model.events()
    for source in ("ingest", "track", "writer", "state"):
        mine = [event for event in events if event_source(event) == source]
        model = [event for event in model_events if event_source(event) == source][: len(mine)]
        tb.checker.expect(mine == model, tb.cycle,
                          f"{source} events before reset {[describe_event(e) for e in mine]}, "
                          f"model {[describe_event(e) for e in model]}")
    tb.log.info("before reset: %d records and %d events, of which %d state reports", len(seen), len(events),
                len([e for e in events if event_source(e) == "state"]))
    tb.sink.events.clear()


async def reset_then_read(tb, host, addr, name, image):
    """Reset, then offer an APB read of addr and the first pixel of image in cycle 1 after rst_n rises.

    Both must be taken in the first cycle out of the quiet cycles. Returns
    the read once it has ended."""
    host.stop()
    await tb.assert_reset()
    tb.camera.flush()
    await tb.wait_cycles(3)
    old_model = tb.renew_model()
    host.after_reset()
    check_before_reset(tb, host, old_model)

    # Offer the read and the pixel before rst_n rises
    first_beat = len(tb.camera.taken)
    read = tb.apb.submit(ApbTransfer(addr, False))
    tb.camera.send(frame_beats(image))
    await RisingEdge(tb.dut.clk)
    await Timer(0.5, unit="ns")
    tb.rst_n.set(1)
    rise_cycle = tb.cycle
    tb.log.info("cycle %d: rst_n released, %s read and a pixel offered from cycle 1", rise_cycle, name)
    await read.done.wait()
    while len(tb.camera.taken) <= first_beat:
        await tb.wait_cycles(1)
    taken_at = tb.camera.taken_cycles[first_beat] - rise_cycle
    tb.checker.expect(taken_at == RESET_QUIET_CYCLES + 2, tb.cycle,
                      f"first pixel after reset taken in cycle {taken_at}, expected {RESET_QUIET_CYCLES + 2}")
    read_end = None if read.end_cycle is None else read.end_cycle - rise_cycle
    tb.checker.expect(read_end == RESET_QUIET_CYCLES + 2 and not read.aborted, tb.cycle,
                      f"APB read offered in cycle 1 ended in cycle {read_end}, expected {RESET_QUIET_CYCLES + 2}")
    return read
