"""Levels read through the level window after every frame and while frames run, at both ends of the band"""

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import frames
from env.state import NEVER_LOST, chain_positions, expected_levels, gate_registers, state_registers
from state_track_util import check_window, clamp_counts, run_seed, window_words

WIDTH, HEIGHT = 96, 24
SIGMA = 1.2
PHOTONS = 2500.0
APERTURE = 5
LOW_END = 16 * 20
MET_PER_FRAME = 0.5
SETTLE_CYCLES = 600
KEY_WORD = 3


def readout(x, y, count, seed, backgrounds, bright_probability, always_bright=(), tracking=3, jitter=0.05):
    """Frames with a background per frame; ions in always_bright are bright throughout."""
    rng = np.random.default_rng(seed)
    states = rng.random((count, x.size)) < bright_probability
    states[:tracking] = True
    states[:, list(always_bright)] = True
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


def track_words(weights, confirmed, species, dark, bright):
    """Words 0 to 3 of one held track of the level window."""
    weight = weights >> REGS.STATE_WEIGHT_SHIFT(species) & 0xFF
    threshold = dark + ((weight * (bright - dark)) >> 8)
    track = 1 | int(confirmed) << 1 | species << 2
    return tuple(value & 0xFFFFFFFF for value in (dark, bright, threshold, track))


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


def judge_frame(tb, number, frame, reads):
    """Check the reads from one frame's start to the next against the versions of the table.

    Returns the reads, the reads requested inside the update, the reads that
    returned new levels under the old numbering, the words that changed,
    those read old from the frame's first pixel on and new later, and those
    of them that classification changed read old after the last pixel."""
    tables = [frame[stage] for stage in STAGES]
    reached = {}
    first_old = set()
    met_frame, met_update = set(), set()
    inside = 0
    between = 0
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
    changed = sum(tables[0][n][word] != tables[2][n][word]
                  for n in range(len(tables[0])) for word in range(REGS.TRACK_LEVEL_WORDS))
    met_update &= met_frame
    return len(reads), inside, between, changed, len(met_frame), len(met_update)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def reads_meet_updates(dut):
    """Level window read back to back while frames run, each read the table before or after the frame's update"""
    seed = run_seed(2603)
    ions, count = 6, 24
    tracks = ions + 1
    backgrounds = [3.0] * count
    x, y = chain_positions(ions, WIDTH, HEIGHT)
    images, _ = readout(x, y, count, seed, backgrounds, 0.5)
    dark, bright = expected_levels(PHOTONS, backgrounds[0], SIGMA, APERTURE)
    registers = state_registers(aperture=APERTURE, rate=2, dark=dark, bright=bright, band=(LOW_END, 0xFFFF))
    dut._log.info("levels %d and %d, %d tracks read in a loop", dark, bright, tracks)
    extra = ((REGS.TRACK_COAST, NEVER_LOST),) + gate_registers(ions) + tuple(registers)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, ions, extra=extra)

    # Start the reads, then send the frames one at a time
    rng = np.random.default_rng(seed + 1)
    reads, control = [], {"stop": False, "restart": None}
    reader = cocotb.start_soon(sweep_window(tb, tracks, reads, control))
    tb.sync_model()
    tb.model.records()
    history = tb.model.discriminator.history
    previous = window_words(tb.model, tracks)
    plan = []
    for number, image in enumerate(images):
        opened = tb.cycle
        first_beat = len(tb.camera.taken)
        classified_before = len(history)
        tb.camera.send(frame_beats(image))
        cocotb.start_soon(restart_at_end(tb, int(rng.integers(0, ions)), control))
        await drain(tb, host, settle_cycles=SETTLE_CYCLES)

        # Keep the tables before and after the frame, and the one between its two steps
        tb.sync_model()
        tb.model.records()
        tb.checker.expect(len(history) == classified_before + 1, tb.cycle,
                          f"frame {number}: the model classified {len(history) - classified_before} frames, not one")
        after = window_words(tb.model, tracks)
        last_beat = tb.camera.taken_cycles[-1]
        written = [cycle for cycle, _, _ in tb.memory.writes if cycle > last_beat]
        tb.checker.expect(bool(written), tb.cycle, f"frame {number}: no record word written")
        plan.append({"opened": opened, "first_beat": tb.camera.taken_cycles[first_beat], "last_beat": last_beat,
                     "record": written[0] if written else last_beat, "before": previous,
                     "classified": classified_words(tb.model, previous, history[-1]), "after": after})
        previous = after
    control["stop"] = True
    await reader
    tb.checker.expect(len(plan) == count, tb.cycle, f"{len(plan)} frames judged, {count} sent")

    # Judge the reads of each frame, from its send to the next one
    totals = [0] * 6
    for number, frame in enumerate(plan):
        closed = plan[number + 1]["opened"] if number + 1 < len(plan) else tb.cycle + 1
        mine = [read for read in reads if frame["opened"] <= read[0] < closed]
        result = judge_frame(tb, number, frame, mine)
        totals = [total + part for total, part in zip(totals, result)]
        dut._log.info("frame %d: pixels from cycle %d to %d, first record word %d, %d reads, %d inside the "
                      "update, %d between its steps, %d words changed, %d read old in the frame and new later, "
                      "%d of them old after the last pixel", number, frame["first_beat"], frame["last_beat"],
                      frame["record"], *result)

    # Require reads that met the updates, not only reads between frames
    judged, inside, between, changed, met_frame, met_update = totals
    dut._log.info("%d reads, %d inside updates, %d between their steps, %d words changed, %d read old in their "
                  "frame and new later, %d of them old after the last pixel", judged, inside, between, changed,
                  met_frame, met_update)
    tb.checker.expect(judged == len(reads), tb.cycle, f"{len(reads) - judged} reads outside every frame")
    tb.checker.expect(met_frame == changed, tb.cycle,
                      f"{changed - met_frame} of {changed} changed words not read old in their frame and new later")
    tb.checker.expect(between > 0, tb.cycle, "no read returned new levels under the old numbering")
    tb.checker.expect(met_update >= count * MET_PER_FRAME, tb.cycle,
                      f"{met_update} changed words read old after the last pixel and new later, "
                      f"{count * MET_PER_FRAME:.0f} needed")
    await finish(tb, host, events="exact")
