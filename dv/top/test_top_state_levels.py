"""Level window reads after every frame and while frames run, at both band ends and across track changes"""

import copy

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import frames, species_psf_word
from env.state import NEVER_LOST, chain_positions, expected_levels, gate_registers, state_registers
from env.tb import mode_word
from state_model import site_key
from state_track_util import (KIND_ION_LOST, KIND_REORDER, check_window, clamp_counts, coast_word,
                              commit_between_frames, events_of, levels_for, run_seed, state_writes, track_words,
                              window_words)

WIDTH, HEIGHT = 96, 24
SIGMA = 1.2
PHOTONS = 2500.0
APERTURE = 5
LOW_END = 16 * 20
MET_PER_FRAME = 0.5
SETTLE_CYCLES = 600
KEY_WORD = 3


def readout(x, y, count, seed, backgrounds, bright_probability, always_bright=(), tracking=3, jitter=0.05,
            pattern=None):
    """Frames with a background per frame; ions in always_bright are bright throughout.

    pattern, when given, takes the drawn states (frames x ions) and returns
    the states to render, so that a scene can remove ions or cap dark runs."""
    rng = np.random.default_rng(seed)
    states = rng.random((count, x.size)) < bright_probability
    states[:tracking] = True
    states[:, list(always_bright)] = True
    if pattern is not None:
        states = pattern(states)
    images = []
    for number in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, jitter, x.size), y=y + rng.normal(0.0, jitter, y.size),
                             photons=np.where(states[number], PHOTONS, 0.0), sigma=SIGMA,
                             background=backgrounds[number])
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
    return images, states


async def run_frames(dut, seed, ions, images, registers):
    """Send the frames one at a time and compare the level window with the model after each."""
    extra = ((REGS.TRACK_COAST, NEVER_LOST),) + gate_registers(ions) + tuple(registers)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, ions, extra=extra)
    await check_window(tb, "after reset")
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        await drain(tb, host, settle_cycles=100)
        await check_window(tb, f"frame {number}")
    return tb, host


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def upper_band_end(dut):
    """Four ions bright throughout at a slow rate sit on the upper band end, and a background step drags the dark level"""
    seed = run_seed(2601)
    ions, count, step = 6, 20, 12
    backgrounds = [3.0] * step + [8.0] * (count - step)
    x, y = chain_positions(ions, WIDTH, HEIGHT)
    images, states = readout(x, y, count, seed, backgrounds, 0.5, always_bright=range(4))
    dark, bright = expected_levels(PHOTONS, backgrounds[0], SIGMA, APERTURE)
    high = (bright - dark) // 2
    registers = state_registers(aperture=APERTURE, rate=5, dark=dark, bright=bright, band=(LOW_END, high))
    dut._log.info("levels %d and %d, band %d to %d (Q15.4), background %.1f then %.1f from frame %d",
                  dark, bright, LOW_END, high, backgrounds[0], backgrounds[-1], step)
    tb, host = await run_frames(dut, seed, ions, images, registers)

    # The scene must hold both kinds of upper-end move, and some after the step
    counts = clamp_counts(tb.model, LOW_END, high)
    after_step = clamp_counts(tb.model, LOW_END, high, since=step)
    dut._log.info("updates ending on a band end (end, bright): %s, from the step on %s", counts, after_step)
    tb.checker.expect(counts.get(("high", 1), 0) >= 20 and counts.get(("high", 0), 0) > 0, tb.cycle,
                      f"too few updates on the upper band end: {counts}")
    tb.checker.expect(after_step.get(("high", 1), 0) > 0, tb.cycle,
                      "no bright update dragged the dark level after the background step")
    await finish(tb, host, events="exact")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def lower_band_end(dut):
    """A band whose lower end lies above the separation, so that every update pushes the other level out to it"""
    seed = run_seed(2602)
    ions, count = 4, 16
    backgrounds = [3.0] * count
    x, y = chain_positions(ions, WIDTH, HEIGHT)
    images, states = readout(x, y, count, seed, backgrounds, 0.5)
    dark, bright = expected_levels(PHOTONS, backgrounds[0], SIGMA, APERTURE)
    low = min(0xFFFF, 3 * (bright - dark) // 2)
    registers = state_registers(aperture=APERTURE, rate=2, dark=dark, bright=bright, band=(low, 0xFFFF))
    dut._log.info("levels %d and %d, band %d to %d (Q15.4)", dark, bright, low, 0xFFFF)
    tb, host = await run_frames(dut, seed, ions, images, registers)

    counts = clamp_counts(tb.model, low, 0xFFFF)
    dut._log.info("updates ending on a band end (end, bright): %s", counts)
    tb.checker.expect(counts.get(("low", 1), 0) > 0 and counts.get(("low", 0), 0) > 0, tb.cycle,
                      f"no bright or no dark update on the lower band end: {counts}")
    await finish(tb, host, events="exact")


STAGES = ("before", "classified", "after")


def classified_words(model, before, state):
    """The window between classification and the job: new levels under the old numbering."""
    weights = model.live[REGS.STATE_WEIGHT]
    words = list(before)
    for n, track in enumerate(state.tracks):
        if n >= len(words) or not track.discriminated:
            continue
        key = words[n][KEY_WORD]
        words[n] = track_words(weights, key >> 1 & 1, key >> 2 & 3, track.dark, track.bright_level)
    return words


async def sweep_window(tb, tracks, reads, control):
    """Read every word of tracks 0 to tracks - 1 in a loop, back to back, until stopped.

    Each track is read threshold first, then bright level, dark level and
    word 3, because every level update changes the threshold. Setting
    control["restart"] to a track moves the loop on to that track."""
    words = (REGS.TRACK_LEVEL_THRESHOLD, REGS.TRACK_LEVEL_BRIGHT, REGS.TRACK_LEVEL_DARK, KEY_WORD)
    order = [(n, word) for n in range(tracks) for word in words]
    position = 0
    while not control["stop"]:
        if control["restart"] is not None:
            position = control["restart"] * len(words)
            control["restart"] = None
        n, word = order[position]
        position = (position + 1) % len(order)
        transfer = await tb.apb.transfer(REGS.TRACK_LEVEL(n, word), False)
        tb.checker.expect(not transfer.aborted and transfer.slverr == 0, tb.cycle,
                          f"level window read of track {n} word {word} aborted or refused")
        reads.append((transfer.start_cycle, transfer.end_cycle, n, word, transfer.rdata))


async def restart_at_end(tb, track, control):
    """Move the loop to track once the frame's last pixel is taken.

    Classification writes the levels about 20 cycles later, so the first
    reads of that track can still return its words from before it."""
    while tb.camera.pending() > 64:
        await tb.wait_cycles(32)
    while tb.camera.pending():
        await tb.wait_cycles(1)
    control["restart"] = track


def moved_rows(before, job):
    """Rows of the window that a job renumbers: sites made or taken from another row, and rows no longer held."""
    held = sum(row[KEY_WORD] & 1 for row in before)
    rows = range(max(held, len(job.sites)))
    return {n for n in rows if n >= len(job.sites) or job.sites[n].fresh or job.sites[n].origin != n}


def restarted_rows(before, job):
    """Rows that keep their site but restart from the programmed levels, because the level key changed."""
    rows = set()
    for n, site in enumerate(job.sites):
        if site.fresh or site.origin >= len(before) or not before[site.origin][KEY_WORD] & 1:
            continue
        confirmed, species = site_key(site)
        if before[site.origin][KEY_WORD] != 1 | int(confirmed) << 1 | species << 2:
            rows.add(n)
    return rows


def judge_frame(tb, number, frame, reads):
    """Check the reads from one frame's start to the next against the versions of the table.

    Returns counts of the reads, the reads requested inside the update, the
    reads that returned new levels under the old numbering, the words that
    changed, those read old from the frame's first pixel on and new later,
    and those of them that classification changed read old after the last
    pixel. For the words that the frame's job changed (rows renumbered,
    restarted or no longer held) it also counts those read under the old
    numbering after the last pixel and new later, and the reads of new
    levels under the old numbering. Last, it counts the reads under the old
    numbering that came after a read under the new one in the same frame,
    which the per-word rules allow."""
    tables = [frame[stage] for stage in STAGES]
    reached = {}
    first_old, job_old = set(), set()
    met_frame, met_update, met_job = set(), set(), set()
    inside = 0
    between = job_between = 0
    first_new = None
    old_after_new = []
    errors = 0
    for start, end, n, word, value in reads:
        matched = [s for s, table in enumerate(tables) if table[n][word] == value]
        stage = reached.get((n, word), 0)
        later = [s for s in matched if s >= stage]
        problem = None
        if end < frame["last_beat"] and 0 not in matched:
            problem = "differs from the table before the update, answered before the frame's last pixel"
        elif start > frame["record"] and 2 not in matched:
            problem = "differs from the table after the update, requested after the first record word"
        elif not matched:
            problem = "equals no version of the table around the update"
        elif not later:
            problem = f"returns the {STAGES[max(matched)]} value after a read returned the {STAGES[stage]} value"
        if problem:
            errors += 1
            if errors <= 6:
                versions = ", ".join(f"{s} {table[n][word]:#x}" for s, table in zip(STAGES, tables))
                tb.checker.error(end, f"frame {number}: track {n} word {word} read {value:#x} "
                                      f"(cycles {start} to {end}), {problem}; model {versions}")
            continue
        reached[(n, word)] = min(later)
        if frame["last_beat"] < start < frame["record"]:
            inside += 1
        if matched == [1]:
            between += 1

        # Count words that the job changed read under the old numbering, then the new
        if tables[1][n][word] != tables[2][n][word]:
            job_between += matched == [1]
            if 2 not in matched and start > frame["last_beat"]:
                job_old.add((n, word))
            if 2 in matched and (n, word) in job_old:
                met_job.add((n, word))

        # Note reads under the old numbering after one under the new
        if matched == [2] and tables[1][n][word] != tables[2][n][word] and first_new is None:
            first_new = (n, word, start)
        elif 2 not in matched and first_new is not None:
            old_after_new.append((n, word, start))

        # Count changed words read old, then new
        if tables[0][n][word] == tables[2][n][word]:
            continue
        if 2 not in matched and start >= frame["first_beat"]:
            first_old.add((n, word))
            if matched == [0] and start > frame["last_beat"]:
                met_update.add((n, word))
        if 2 in matched and (n, word) in first_old:
            met_frame.add((n, word))
    if errors > 6:
        tb.checker.error(tb.cycle, f"frame {number}: {errors} level window reads wrong in all")
    words = [(n, word) for n in range(len(tables[0])) for word in range(REGS.TRACK_LEVEL_WORDS)]
    changed = sum(tables[0][n][word] != tables[2][n][word] for n, word in words)
    job_changed = sum(tables[1][n][word] != tables[2][n][word] for n, word in words)
    met_update &= met_frame
    if old_after_new:
        n, word, start = first_new
        later = ", ".join(f"track {m} word {w} at {cycle}" for m, w, cycle in old_after_new[:4])
        tb.log.info("frame %d: track %d word %d read under the new numbering at cycle %d, then %d reads under the "
                    "old one (%s)", number, n, word, start, len(old_after_new), later)
    return {"reads": len(reads), "inside": inside, "between": between, "changed": changed,
            "met_frame": len(met_frame), "met_update": len(met_update), "job_changed": job_changed,
            "met_job": len(met_job), "job_between": job_between, "old_after_new": len(old_after_new)}


def require_job_met(tb, plan, totals, numbers, label):
    """Require every word that the jobs of the frames in numbers changed to be read under both numberings.

    Each must be read under the old numbering after the frame's last pixel
    and under the new one later, and some read of such a word must give new
    levels under the old numbering."""
    for number in sorted(numbers):
        result = plan[number]["result"]
        tb.checker.expect(0 < result["met_job"] == result["job_changed"], tb.cycle,
                          f"frame {number}: {result['met_job']} of {result['job_changed']} words that the {label} "
                          f"job changed read under the old numbering after the last pixel and new later")
    tb.log.info("all jobs: %d words changed, %d read under the old numbering after the last pixel and new later, "
                "%d reads of new levels under the old numbering", totals["job_changed"], totals["met_job"],
                totals["job_between"])
    tb.checker.expect(totals["job_between"] > 0, tb.cycle,
                      "no read of a word that a job changed returned new levels under the old numbering")


async def read_while_running(dut, seed, ions, images, registers, restarts, coast=NEVER_LOST, gates=True,
                             species=1, commits=None):
    """Read the level window back to back while the frames are sent one at a time, and judge every read.

    The window is read up to one track past ions. restarts gives the track
    at which the reads go on after each frame's last pixel, and commits the
    shadow writes to commit before some frames, by frame. Returns the
    bench, the host, the frames as judged and the totals over all frames."""
    tracks = ions + 1
    height, width = images[0].shape
    dut._log.info("%d tracks read in a loop", tracks)
    extra = ((REGS.TRACK_COAST, coast),) + (gate_registers(ions) if gates else ()) + tuple(registers)
    tb, host = await bring_up(dut, seed, width, height, ions, species=species, extra=extra)

    # Start the reads, then send the frames one at a time
    reads, control = [], {"stop": False, "restart": None}
    reader = cocotb.start_soon(sweep_window(tb, tracks, reads, control))
    tb.sync_model()
    tb.model.records()
    history = tb.model.discriminator.history
    previous = window_words(tb.model, tracks)
    plan = []
    for number, image in enumerate(images):
        if commits and number in commits:
            await commit_between_frames(tb, commits[number])
        opened = tb.cycle
        first_beat = len(tb.camera.taken)
        classified_before = len(history)
        tb.camera.send(frame_beats(image))
        cocotb.start_soon(restart_at_end(tb, restarts[number], control))
        await drain(tb, host, settle_cycles=SETTLE_CYCLES)

        # Keep the tables before and after the frame, and the one between its two steps
        tb.sync_model()
        tb.model.records()
        tb.checker.expect(len(history) == classified_before + 1, tb.cycle,
                          f"frame {number}: the model classified {len(history) - classified_before} frames, not one")
        after = window_words(tb.model, tracks)
        job = tb.model.frame_log[-1]["result"].job
        last_beat = tb.camera.taken_cycles[-1]
        written = [cycle for cycle, _, _ in tb.memory.writes if cycle > last_beat]
        tb.checker.expect(bool(written), tb.cycle, f"frame {number}: no record word written")
        plan.append({"opened": opened, "first_beat": tb.camera.taken_cycles[first_beat], "last_beat": last_beat,
                     "record": written[0] if written else last_beat, "before": previous,
                     "classified": classified_words(tb.model, previous, history[-1]), "after": after,
                     "moved": moved_rows(previous, job), "restarted": restarted_rows(previous, job),
                     "job": job})
        previous = after
    control["stop"] = True
    await reader
    tb.checker.expect(len(plan) == len(images), tb.cycle, f"{len(plan)} frames judged, {len(images)} sent")

    # Judge the reads of each frame, from its send to the next one
    totals = {}
    for number, frame in enumerate(plan):
        closed = plan[number + 1]["opened"] if number + 1 < len(plan) else tb.cycle + 1
        mine = [read for read in reads if frame["opened"] <= read[0] < closed]
        frame["result"] = result = judge_frame(tb, number, frame, mine)
        totals = {name: totals.get(name, 0) + value for name, value in result.items()}
        dut._log.info("frame %d: pixels from cycle %d to %d, first record word %d, %d reads, %d inside the "
                      "update, %d between its steps, %d words changed, %d read old in the frame and new later, "
                      "%d of them old after the last pixel", number, frame["first_beat"], frame["last_beat"],
                      frame["record"], result["reads"], result["inside"], result["between"], result["changed"],
                      result["met_frame"], result["met_update"])
        if result["job_changed"]:
            dut._log.info("frame %d: rows %s renumbered, %s restarted%s, %d words changed by the job, %d read under "
                          "the old numbering after the last pixel and new later, %d reads of new levels under the "
                          "old numbering", number, sorted(frame["moved"]), sorted(frame["restarted"]),
                          ", tracks cleared" if frame["job"].cleared else "", result["job_changed"], result["met_job"],
                          result["job_between"])

    # Require reads that met the updates, not only reads between frames
    dut._log.info("%d reads, %d inside updates, %d between their steps, %d words changed, %d read old in their "
                  "frame and new later, %d of them old after the last pixel", totals["reads"], totals["inside"],
                  totals["between"], totals["changed"], totals["met_frame"], totals["met_update"])
    dut._log.info("%d reads under the old numbering after one under the new in the same frame, in %d frames",
                  totals["old_after_new"], sum(bool(frame["result"]["old_after_new"]) for frame in plan))
    tb.checker.expect(totals["reads"] == len(reads), tb.cycle,
                      f"{len(reads) - totals['reads']} reads outside every frame")
    tb.checker.expect(totals["met_frame"] == totals["changed"], tb.cycle,
                      f"{totals['changed'] - totals['met_frame']} of {totals['changed']} changed words not read old "
                      f"in their frame and new later")
    tb.checker.expect(totals["between"] > 0, tb.cycle, "no read returned new levels under the old numbering")
    needed = len(images) * MET_PER_FRAME
    tb.checker.expect(totals["met_update"] >= needed, tb.cycle,
                      f"{totals['met_update']} changed words read old after the last pixel and new later, "
                      f"{needed:.0f} needed")
    return tb, host, plan, totals


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def reads_meet_updates(dut):
    """Level window read back to back while frames run, each read the table before or after the frame's update"""
    seed = run_seed(2603)
    ions, count = 6, 24
    backgrounds = [3.0] * count
    x, y = chain_positions(ions, WIDTH, HEIGHT)
    images, _ = readout(x, y, count, seed, backgrounds, 0.5)
    dark, bright = expected_levels(PHOTONS, backgrounds[0], SIGMA, APERTURE)
    registers = state_registers(aperture=APERTURE, rate=2, dark=dark, bright=bright, band=(LOW_END, 0xFFFF))
    dut._log.info("levels %d and %d", dark, bright)
    rng = np.random.default_rng(seed + 1)
    restarts = [int(rng.integers(0, ions)) for _ in range(count)]
    tb, host, _, _ = await read_while_running(dut, seed, ions, images, registers, restarts)
    await finish(tb, host, events="exact")


# Seven places for six ions: place, first frame away and first frame back
SLOTS = 7
ABSENT = ((4, 0, 12), (1, 6, 22), (5, 16, 28))
COAST_LIMIT = 2

# Frame and first renumbered row of every job that renumbers, and the losses
RENUMBERED = {0: 0, 8: 1, 12: 3, 18: 4, 22: 1}
LOSSES = [(8, 1), (18, 4)]


def come_and_go(states):
    """Cap every dark run at the coast limit, then take the ions of ABSENT away.

    An ion is bright in the frames just before it leaves and in the frame
    it comes back, so that it is lost and found in the planned frames."""
    run = np.zeros(states.shape[1], dtype=int)
    for number in range(len(states)):
        states[number] |= run >= COAST_LIMIT
        run = np.where(states[number], 0, run + 1)
    for slot, first, last in ABSENT:
        states[max(first - COAST_LIMIT, 0):first, slot] = True
        states[last:last + 1, slot] = True
        states[first:last, slot] = False
    return states


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def reads_meet_renumbering(dut):
    """Level window read back to back while ions are lost and new ones sorted in on other sites"""
    seed = run_seed(2604)
    ions, count = SLOTS - 1, 28
    backgrounds = [3.0] * count
    x, y = chain_positions(SLOTS, WIDTH, HEIGHT)
    images, _ = readout(x, y, count, seed, backgrounds, 0.5, pattern=come_and_go)
    dark, bright = expected_levels(PHOTONS, backgrounds[0], SIGMA, APERTURE)
    registers = state_registers(aperture=APERTURE, rate=2, dark=dark, bright=bright, band=(LOW_END, 0xFFFF))
    dut._log.info("levels %d and %d, slots away %s, coast limit %d", dark, bright, ABSENT, COAST_LIMIT)

    # Go on at the first renumbered row after the last pixel of a renumbering frame
    rng = np.random.default_rng(seed + 1)
    restarts = [RENUMBERED.get(number, int(rng.integers(0, ions))) for number in range(count)]
    tb, host, plan, totals = await read_while_running(dut, seed, ions, images, registers, restarts,
                                                      coast=coast_word((COAST_LIMIT,) * 4))

    # The scene must lose and make tracks in the planned frames
    lost = [(event & 0xFFFFFFFF, (event >> 32) & 0x3F) for event in events_of(tb.model.events(), KIND_ION_LOST)]
    tb.checker.expect(lost == LOSSES, tb.cycle, f"model ion-lost events {lost}, planned {LOSSES}")
    renumbered = {number: min(frame["moved"]) for number, frame in enumerate(plan) if frame["moved"]}
    tb.checker.expect(renumbered == RENUMBERED, tb.cycle,
                      f"jobs renumbered from row {renumbered}, planned {RENUMBERED}")

    # Every word that a renumbering changes must be read under the old numbering after the last pixel, then new
    require_job_met(tb, plan, totals, renumbered, "renumbered")
    await finish(tb, host, events="exact")


# Six ions of two species, of which those at positions 1 and 2 trade places
SWAP_SPECIES = (0, 1, 0, 1, 0, 1)
SWAP_PAIR, SWAP_FRAME, TRANSIT = 1, 4, 3
SWAP_BRIGHT = 14
DECLARED = range(SWAP_FRAME + TRANSIT, SWAP_FRAME + TRANSIT + 6)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def reads_meet_reorder(dut):
    """Level window read back to back while two ions of different species trade places and the reorder is declared"""
    seed = run_seed(2605)
    ions, count = len(SWAP_SPECIES), 24
    height, width = 32, 128
    _, truths = frames.swap_chain(species=SWAP_SPECIES, pair=SWAP_PAIR, swap_frame=SWAP_FRAME, transit=TRANSIT,
                                  n_frames=count, height=height, width=width, seed=seed)

    # Keep every ion bright through the swap and its declaration, then draw the states
    rng = np.random.default_rng(seed + 1)
    states = np.ones((count, ions), dtype=bool)
    states[SWAP_BRIGHT:] = rng.random((count - SWAP_BRIGHT, ions)) < 0.5
    images = []
    for number, truth in enumerate(truths):
        truth = copy.copy(truth)
        truth.photons = np.where(states[number], truth.photons, 0.0)
        images.append(frames.render(truth, height, width, rng))

    # Program levels off the ions' counts, so that a restart changes every word of its row
    background = truths[0].background
    levels = [levels_for(4000.0, background, frames.SPECIES_SIGMA[k], side, (1.2, 0.85))
              for k, side in ((0, 5), (1, 7))]
    dark, bright = tuple(level[0] for level in levels), tuple(level[1] for level in levels)
    registers = ((REGS.SH_PSF, species_psf_word(2)), (REGS.ACQUIRE, 0x00030400), (REGS.REORDER, 0x00020400))
    registers += state_writes(0x3, (5, 7), dark, bright, rate=2, band=(LOW_END, 0xFFFF))
    dut._log.info("levels %s and %s, ions %d and %d trade places from frame %d", dark, bright, SWAP_PAIR,
                  SWAP_PAIR + 1, SWAP_FRAME)

    # Go on at the first swapped row after the last pixel of every frame that may declare the reorder
    restarts = [SWAP_PAIR if number in DECLARED else int(rng.integers(0, ions)) for number in range(count)]
    tb, host, plan, totals = await read_while_running(dut, seed, ions, images, registers, restarts,
                                                      coast=coast_word((255, 255, 0, 0)), gates=False, species=2)

    # Require one reorder, in a planned frame, that restarts the swapped rows and renumbers none
    declared = [event & 0xFFFFFFFF for event in events_of(tb.model.events(), KIND_REORDER)]
    tb.checker.expect(len(declared) == 1 and declared[0] in DECLARED, tb.cycle,
                      f"model reorders in frames {declared}, planned one in frames {DECLARED[0]} to {DECLARED[-1]}")
    restarted = {number: sorted(frame["restarted"]) for number, frame in enumerate(plan) if frame["restarted"]}
    moved = {number: sorted(frame["moved"]) for number, frame in enumerate(plan) if number and frame["moved"]}
    dut._log.info("restarted rows by frame %s, renumbered rows by frame %s", restarted, moved)
    for number in declared:
        tb.checker.expect(restarted.get(number) == [SWAP_PAIR, SWAP_PAIR + 1] and number not in moved, tb.cycle,
                          f"frame {number}: reorder restarts rows {restarted.get(number)} and renumbers "
                          f"{moved.get(number)}, expected rows {SWAP_PAIR} and {SWAP_PAIR + 1} and none")
    require_job_met(tb, plan, totals, declared, "reorder")
    await finish(tb, host, events="exact")


# Mode words committed before some frames, each change clearing the tracks
CLEARS = {10: mode_word(6, mode=1), 18: mode_word(6, mode=0)}


def bright_at_clears(states):
    """Light every ion in the frames that clear the tracks, so that each gets a new track there."""
    states[list(CLEARS)] = True
    return states


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def reads_meet_clearing(dut):
    """Level window read back to back while MODE changes twice, each change clearing the tracks"""
    seed = run_seed(2606)
    ions, count = 6, 24
    backgrounds = [3.0] * count
    x, y = chain_positions(ions, WIDTH, HEIGHT)
    images, _ = readout(x, y, count, seed, backgrounds, 0.5, pattern=bright_at_clears)
    dark, bright = expected_levels(PHOTONS, backgrounds[0], SIGMA, APERTURE, error=(0.2, -0.15))
    registers = state_registers(aperture=APERTURE, rate=2, dark=dark, bright=bright, band=(LOW_END, 0xFFFF))
    dut._log.info("levels %d and %d, MODE %s", dark, bright, {n: hex(word) for n, word in CLEARS.items()})

    # Go on at track 0 after the last pixel of every frame that clears the tracks
    rng = np.random.default_rng(seed + 1)
    restarts = [0 if number in CLEARS else int(rng.integers(0, ions)) for number in range(count)]
    commits = {number: ((REGS.SH_MODE, word),) for number, word in CLEARS.items()}
    tb, host, plan, totals = await read_while_running(dut, seed, ions, images, registers, restarts, commits=commits)

    # Require clears from the mode changes only, each job then holding a fresh site per ion
    cleared = [number for number, frame in enumerate(plan) if frame["job"].cleared]
    tb.checker.expect(cleared == [0] + list(CLEARS), tb.cycle,
                      f"tracks cleared in frames {cleared}, planned 0 and {list(CLEARS)}")
    for number in CLEARS:
        fresh = [site.fresh for site in plan[number]["job"].sites]
        tb.checker.expect(len(fresh) == ions and all(fresh), tb.cycle,
                          f"frame {number}: the clearing job has {len(fresh)} sites, fresh {fresh}")
    require_job_met(tb, plan, totals, CLEARS, "clearing")
    await finish(tb, host, events="exact")
