"""State discrimination across track changes: a long dark ion, a track made and lost, a reorder"""

import copy

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import frames, species_psf_word
from state_track_util import (FLAG_COASTING, FLAG_NEW, FLAG_PRESENT, KIND_ION_LOST, KIND_REORDER, bright_bits,
                              coast_word, entry, events_of, levels_for, nearest_site, replay, run_seed, scripted,
                              state_writes)

ACQUIRE = 0x00030400


async def run_frames(dut, seed, images, ion_count, extra, species=1, **options):
    """Send the frames back to back and wait for every record."""
    height, width = images[0].shape
    tb, host = await bring_up(dut, seed, width, height, ion_count, species=species, extra=extra, **options)
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        while tb.camera.pending() > 2 * width * height:
            await tb.wait_cycles(256)
        if number % 4 == 3:
            dut._log.info("cycle %d: %d frames queued", tb.cycle, number + 1)
    accepted, records, overflow = await drain(tb, host)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)
    tb.checker.expect(accepted == len(images), tb.cycle, f"{accepted} frames accepted of {len(images)}")
    tb.sync_model()
    return tb, host


def log_records(tb, records):
    for _, frame_num, words in records:
        held = (words[0] >> 40) & 0xFF
        items = [entry(words, site) for site in range(held)]
        tb.log.info("frame %d: %s", frame_num, " ".join(
            f"{item['x']:.1f}:{item['flags']:02x}:{item['coast']}:{'B' if item['state'][1] else 'D'}"
            f"{'' if item['state'][2] else '-'}" for item in items))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dark_ion_beside_lost_neighbour(dut):
    """A species-1 ion dark for twelve frames beside a species-0 neighbour that leaves for good"""
    seed = run_seed(3101)
    width, height, ions, count = 128, 32, 5, 22
    dark_ion, lost_ion, dark_from, dark_to = 2, 1, 5, 17
    species = (0, 0, 1, 0, 1)
    rng = np.random.default_rng(seed)
    xs = 14.0 + 25.0 * np.arange(ions) + rng.normal(0.0, 0.2, ions)
    ys = height / 2 + rng.normal(0.0, 0.2, ions)
    photons = np.tile(rng.uniform(3000.0, 5000.0, ions), (count, 1))
    photons[dark_from:dark_to, dark_ion] = 0.0
    photons[dark_from:, lost_ion] = 0.0
    sigmas = [frames.SPECIES_SIGMA[k] for k in species]
    images, truths = scripted(np.tile(xs, (count, 1)), np.tile(ys, (count, 1)), photons, sigmas, width, height,
                              seed, background=4.0)

    # Species 0 is lost after three dark frames, species 1 never
    dark0, bright0 = levels_for(4000.0, 4.0, sigmas[0], 5, (1.3, 0.8))
    dark1, bright1 = levels_for(4000.0, 4.0, sigmas[2], 7, (1.3, 0.8))
    extra = ((REGS.SH_PSF, species_psf_word(2)), (REGS.ACQUIRE, ACQUIRE), (REGS.REORDER, 0x00020000),
             (REGS.TRACK_COAST, coast_word((3, 255, 0, 0))))
    extra += state_writes(0x3, (5, 7), (dark0, dark1), (bright0, bright1), rate=2, band=(16 * 200, 0xFFFF))
    tb, host = await run_frames(dut, seed, images, ions, extra, species=2)
    records = tb.model.records()
    log_records(tb, records)

    # One loss, the neighbour's, three frames after it left; no reorder
    lost = [(event & 0xFFFFFFFF, (event >> 32) & 0x3F) for event in events_of(tb.model.events(), KIND_ION_LOST)]
    tb.checker.expect(lost == [(dark_from + 3, lost_ion)], tb.cycle, f"model ion-lost events {lost}")
    seen = [(event & 0xFFFFFFFF, (event >> 32) & 0x3F) for event in events_of(tb.sink.events, KIND_ION_LOST)]
    tb.checker.expect(seen == lost, tb.cycle, f"ion-lost events {seen}, model {lost}")
    reorders = events_of(tb.sink.events, KIND_REORDER) + events_of(tb.model.events(), KIND_REORDER)
    tb.checker.expect(not reorders, tb.cycle, f"reorder events {[hex(e) for e in reorders]}")
    count_lost = await tb.read_ok(REGS.CNT_IONS_LOST)
    count_reorders = await tb.read_ok(REGS.CNT_REORDERS)
    tb.checker.expect((count_lost, count_reorders) == (1, 0), tb.cycle,
                      f"CNT_IONS_LOST {count_lost}, CNT_REORDERS {count_reorders}")

    # The dark ion keeps one track, coasting, read dark, species 1, and takes its ion back
    for _, frame_num, words in records[1:]:
        site, distance = nearest_site(words, xs[dark_ion], ys[dark_ion])
        item = entry(words, site)
        _, bright, discriminated, _, _ = item["state"]
        dark = dark_from <= frame_num < dark_to
        want_flags = FLAG_COASTING if dark else FLAG_PRESENT
        tb.checker.expect(distance < 0.5 and item["flags"] & 7 == want_flags and item["species"] == 1,
                          tb.cycle, f"frame {frame_num}: dark ion's entry {item} at {distance:.2f} px")
        if dark:
            tb.checker.expect(item["coast"] == frame_num - dark_from + 1 and discriminated and not bright,
                              tb.cycle, f"frame {frame_num}: dark ion's entry {item}")

    # Its aperture stays on it: the model's centres of that track, frame by frame
    for state in tb.model.discriminator.history:
        if not dark_from <= state.frame_num < dark_to:
            continue
        centres = [track.centre for track in state.tracks if track.discriminated]
        nearest = min(centres, key=lambda c: np.hypot(c[0] - xs[dark_ion], c[1] - ys[dark_ion]))
        tb.checker.expect(abs(nearest[0] - xs[dark_ion]) <= 1 and abs(nearest[1] - ys[dark_ion]) <= 1, tb.cycle,
                          f"frame {state.frame_num}: nearest aperture at {nearest}, ion at "
                          f"({xs[dark_ion]:.1f}, {ys[dark_ion]:.1f})")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def track_made_and_lost(dut):
    """An ion joins the chain in frame 6, goes dark and comes back, and leaves for good in frame 12"""
    seed = run_seed(3102)
    width, height, count = 128, 32, 20
    newcomer, joins, leaves = 4, 6, 12
    rng = np.random.default_rng(seed)
    xs = np.array([14.0, 34.0, 70.0, 100.0, 52.0])
    ys = np.full(5, height / 2) + rng.normal(0.0, 0.2, 5)
    photons = np.tile(rng.uniform(2500.0, 4000.0, 5), (count, 1))
    photons[:joins, newcomer] = 0.0
    photons[9:11, newcomer] = 0.0
    photons[leaves:, newcomer] = 0.0
    for ion, frame_num in ((0, 4), (1, 8), (1, 9), (2, 13), (3, 15), (3, 16), (0, 17)):
        photons[frame_num, ion] = 0.0
    images, _ = scripted(np.tile(xs, (count, 1)), np.tile(ys, (count, 1)), photons, [1.5] * 5, width, height,
                         seed, background=3.0)
    dark, bright = levels_for(3200.0, 3.0, 1.5, 5, (1.2, 0.85))
    extra = ((REGS.TRACK_COAST, coast_word((2, 2, 2, 2))),)
    extra += state_writes(0x1, 5, dark, bright, rate=2, band=(16 * 300, 0xFFFF))
    tb, host = await run_frames(dut, seed, images, 5, extra, camera_gap=0.02, result_ready=0.8)
    records = tb.model.records()
    log_records(tb, records)

    # New track at site 2 in its first frame, with no state yet
    words = records[joins][2]
    site, distance = nearest_site(words, xs[newcomer], ys[newcomer])
    item = entry(words, site)
    tb.checker.expect(site == 2 and distance < 0.5 and item["flags"] & FLAG_NEW and item["state"] == (0, 0, 0, 0, 0),
                      tb.cycle, f"frame {joins}: newcomer at site {site}, entry {item}")

    # Its first reading uses the programmed levels
    weight = 0x80
    programmed = dark + ((weight * (bright - dark)) >> 8)
    state = tb.model.discriminator.history[joins + 1]
    first = [track for track in state.tracks if abs(track.centre[0] - xs[newcomer]) <= 1]
    tb.checker.expect(len(first) == 1 and first[0].discriminated and first[0].threshold == programmed, tb.cycle,
                      f"frame {joins + 1}: newcomer's readings {first}, programmed threshold {programmed}")

    # Lost once, from site 2, after two dark frames
    lost = [(event & 0xFFFFFFFF, (event >> 32) & 0x3F) for event in events_of(tb.model.events(), KIND_ION_LOST)]
    tb.checker.expect(lost == [(leaves + 2, 2)], tb.cycle, f"model ion-lost events {lost}")
    seen = [(event & 0xFFFFFFFF, (event >> 32) & 0x3F) for event in events_of(tb.sink.events, KIND_ION_LOST)]
    tb.checker.expect(seen == lost, tb.cycle, f"ion-lost events {seen}, model {lost}")

    # The tracks right of it keep their levels across both renumberings
    for frame_num in (joins, leaves + 2):
        before = tb.model.discriminator.history[frame_num]
        after = tb.model.discriminator.history[frame_num + 1]
        for track in before.tracks:
            if track.centre[0] < xs[newcomer] + 5:
                continue
            moved = [other for other in after.tracks if abs(other.centre[0] - track.centre[0]) <= 1]
            want = track.dark + ((weight * (track.bright_level - track.dark)) >> 8)
            tb.checker.expect(len(moved) == 1 and moved[0].threshold == want, tb.cycle,
                              f"frame {frame_num + 1}: track at x {track.centre[0]} has threshold "
                              f"{[m.threshold for m in moved]}, its levels give {want}")
    await finish(tb, host)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def reorder_resets_levels(dut):
    """Ions 1 and 2 trade places: the declared reorder restarts both sites from programmed levels"""
    seed = run_seed(3103)
    width, height, ions, count = 128, 32, 5, 20
    _, truths = frames.swap_chain(n_frames=count, seed=seed, swap_frame=4, transit=3)
    rng = np.random.default_rng(seed + 1)
    states = np.ones((count, ions), dtype=bool)
    states[12:] = rng.random((count - 12, ions)) < 0.5
    images = []
    for number, truth in enumerate(truths):
        truth = copy.copy(truth)
        truth.photons = np.where(states[number], truth.photons, 0.0)
        images.append(frames.render(truth, height, width, rng))
    background = truths[0].background

    # Programmed levels well above the bright counts, so that a restart reads bright ions dark for a while
    level0 = levels_for(4000.0, background, frames.SPECIES_SIGMA[0], 5)[1]
    level1 = levels_for(4000.0, background, frames.SPECIES_SIGMA[1], 7)[1]
    dark = (int(1.3 * level0), int(1.3 * level1))
    bright = (int(1.8 * level0), int(1.8 * level1))
    extra = ((REGS.SH_PSF, species_psf_word(2)), (REGS.ACQUIRE, ACQUIRE), (REGS.REORDER, 0x00020400),
             (REGS.TRACK_COAST, coast_word((255, 255, 0, 0))))
    extra += state_writes(0x3, (5, 7), dark, bright, rate=1, band=(16 * 500, 0xFFFF))
    tb, host = await run_frames(dut, seed, images, ions, extra, species=2, result_ready=0.7)
    log_records(tb, tb.model.records())

    # One swap of sites 1 and 2, in the DUT as in the model
    reorders = [(event & 0xFFFFFFFF, (event >> 32) & 0xFFFFFF) for event in events_of(tb.sink.events, KIND_REORDER)]
    model_reorders = [(event & 0xFFFFFFFF, (event >> 32) & 0xFFFFFF)
                      for event in events_of(tb.model.events(), KIND_REORDER)]
    tb.checker.expect(len(model_reorders) == 1 and reorders == model_reorders, tb.cycle,
                      f"reorders {reorders}, model {model_reorders}")
    declared = model_reorders[0][0] if model_reorders else count

    # Both sites restart from the programmed levels of their new species
    levels = {frame_num: state for frame_num, state in
              ((s.frame_num, s) for s in tb.model.discriminator.history)}
    after = levels.get(declared + 1)
    for site in (1, 2):
        track = after.tracks[site] if after is not None else None
        species = track.species if track is not None else None
        want = None
        if species is not None:
            want = dark[species] + ((0x80 * (bright[species] - dark[species])) >> 8)
        tb.checker.expect(track is not None and track.discriminated and track.threshold == want, tb.cycle,
                          f"frame {declared + 1}: site {site} threshold "
                          f"{None if track is None else track.threshold}, programmed {want}")

    # The restart shows in the state bits: without it the model reads other bits after the reorder
    bits = bright_bits(tb.model)
    tb.checker.expect(replay(tb.model, 0, ions, width, height) == bits, tb.cycle, "replay differs from the model")
    kept = replay(tb.model, 0, ions, width, height, key=lambda site: 0)
    differ = [mine[0] for mine, other in zip(bits, kept) if mine != other]
    dut._log.info("reorder in frame %d; bits without the restart differ in frames %s", declared, differ)
    tb.checker.expect(differ and min(differ) > declared, tb.cycle,
                      f"bits without the restart differ in frames {differ}, reorder in frame {declared}")
    await finish(tb, host)
