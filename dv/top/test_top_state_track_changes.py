"""State discrimination across window moves, mode changes and aborted frames"""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from env.camera import frame_beats
from env.flow import bring_up, drain, finish, wait_camera
from env.regs import REGS
from env.tb import find_signal, mode_word
from pxt_model import convert
from state_track_util import (KIND_STATE_REPORT, bright_bits, coast_word, commit_between_frames, entry, events_of,
                              levels_for, replay, run_seed, scripted, state_writes)

STATUS_TRACKS_CLEARED = 1 << 4
REPORT_LAST = 1 << 23
CAMERA_OFFSET = 100
UNIT_GAIN = 0x1000


class StateReadProbe:
    """Cycles of the discriminator's segment reads and frame context takes, by bank."""

    def __init__(self, tb):
        self.tb = tb
        dut = tb.dut
        self.signals = {name: find_signal(dut, name) for name in (
            "state_store_req_valid", "state_store_req_ready", "state_store_req",
            "ingest_state_ctx_take", "ingest_state_ctx", "track_state_job_valid", "track_state_job_ready")}
        self.missing = [name for name, signal in self.signals.items() if signal is None]
        self.reads = []
        self.contexts = []
        self.jobs = []
        self.hold_at_jobs = set()

    async def run(self):
        s = self.signals
        while True:
            await RisingEdge(self.tb.dut.clk)
            if int(s["state_store_req_valid"].value) and int(s["state_store_req_ready"].value):
                request = s["state_store_req"].value
                self.reads.append((self.tb.cycle, int(request) >> (len(request) - 1) & 1))
            if int(s["track_state_job_valid"].value) and int(s["track_state_job_ready"].value):
                self.jobs.append(self.tb.cycle)
                # Hold the record writes in the cycle of the job, before its record reaches the bus
                if len(self.jobs) in self.hold_at_jobs:
                    self.tb.memory.awready_probability = 0.0
                    self.tb.log.info("cycle %d: record writes held from job %d on", self.tb.cycle, len(self.jobs))
            if int(s["ingest_state_ctx_take"].value):
                context = s["ingest_state_ctx"].value
                value, width = int(context), len(context)
                self.contexts.append((self.tb.cycle, value >> (width - 32), value >> (width - 33) & 1))

    def reads_before(self, frame_num, end_cycle):
        """Reads of frame_num's bank from its context take up to end_cycle."""
        taken = [(cycle, bank) for cycle, number, bank in self.contexts if number == frame_num]
        if not taken:
            return None
        start, bank = taken[-1]
        return sum(1 for cycle, read_bank in self.reads if start <= cycle <= end_cycle and read_bank == bank)


def window_frames(sensor_x, sensor_y, photons, origins, width, height, seed, background=3.0):
    """Frames of ions fixed on the sensor, seen through a window at each frame's origin."""
    xs = [np.asarray(sensor_x) - x0 for x0, _ in origins]
    ys = [np.asarray(sensor_y) - y0 for _, y0 in origins]
    return scripted(xs, ys, photons, [1.5] * len(sensor_x), width, height, seed, background=background)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def origin_and_mode_changes(dut):
    """Window moved twice, then MODE and ION_COUNT changed between frames, discrimination on"""
    seed = run_seed(3201)
    width, height, count = 128, 32, 19
    sensor_x = 40.0 + np.array([0.0, 24.0, 49.0, 75.0])
    sensor_y = 26.0 + np.array([0.1, -0.2, 0.2, 0.0])
    origins = [(20, 10)] * 5 + [(23, 8)] * 4 + [(11, 14)] * 3 + [(11, 14)] * 4 + [(15, 12)] * 3
    rng = np.random.default_rng(seed)
    photons = np.tile(rng.uniform(2500.0, 4000.0, 4), (count, 1))
    for frame_num, ion in ((6, 1), (7, 1), (10, 3), (14, 0), (17, 2)):
        photons[frame_num, ion] = 0.0
    images, _ = window_frames(sensor_x, sensor_y, photons, origins, width, height, seed)
    dark, bright = levels_for(3200.0, 3.0, 1.5, 5, (1.2, 0.85))
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)), (REGS.SH_WIN_ORIGIN, 20 | 10 << 16))
    extra += state_writes(0x1, 5, dark, bright, rate=2, band=(16 * 300, 0xFFFF))
    tb, host = await bring_up(dut, seed, width, height, 4, extra=extra, camera_gap=0.02)

    # Commit each change while no frame is in progress
    changes = {
        5: ((REGS.SH_WIN_ORIGIN, 23 | 8 << 16),),
        9: ((REGS.SH_WIN_ORIGIN, 11 | 14 << 16),),
        12: ((REGS.SH_MODE, mode_word(4, mode=1)),),
        16: ((REGS.SH_MODE, mode_word(5, mode=1)), (REGS.SH_WIN_ORIGIN, 15 | 12 << 16)),
    }
    for number, image in enumerate(images):
        if number in changes:
            await commit_between_frames(tb, changes[number])
            dut._log.info("cycle %d: committed %s before frame %d", tb.cycle,
                          [(hex(a), hex(v)) for a, v in changes[number]], number)
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    tb.sync_model()
    records = tb.model.records()

    # Tracks cleared only by the mode and ion-count changes, never by a move
    cleared = [frame_num for _, frame_num, words in records if words[1] & STATUS_TRACKS_CLEARED]
    tb.checker.expect(cleared == [0, 12, 16], tb.cycle, f"tracks cleared in frames {cleared}")
    fresh = [frame_num for _, frame_num, words in records
             if frame_num not in (0, 12, 16)
             and any(entry(words, site)["flags"] & 4 for site in range((words[0] >> 40) & 0xFF))]
    tb.checker.expect(not fresh, tb.cycle, f"new tracks in frames {fresh}")

    # After each move the apertures sit on the ions in the new window
    history = {state.frame_num: state for state in tb.model.discriminator.history}
    for frame_num in (5, 9):
        x0, y0 = origins[frame_num]
        state = history[frame_num]
        centres = [track.centre for track in state.tracks]
        want = [(int(round(x - x0)), int(round(y - y0))) for x, y in zip(sensor_x, sensor_y)]
        close = len(centres) == 4 and all(abs(c[0] - w[0]) <= 1 and abs(c[1] - w[1]) <= 1
                                          for c, w in zip(centres, want))
        tb.checker.expect(close, tb.cycle, f"frame {frame_num}: apertures at {centres}, ions at {want}")
        lit = [bool(track.bright) for track in state.tracks]
        tb.checker.expect(lit == [bool(p) for p in photons[frame_num]], tb.cycle,
                          f"frame {frame_num}: bright {lit}, ions lit {photons[frame_num] > 0}")

    # A frame that clears the tracks has no track to discriminate: one empty report
    for frame_num in (12, 16):
        state = history[frame_num]
        tb.checker.expect(state.tracks == [] and state.report == [REPORT_LAST], tb.cycle,
                          f"frame {frame_num}: {len(state.tracks)} tracks, report {state.report}")
        seen = [event for event in events_of(tb.sink.events, KIND_STATE_REPORT) if event & 0xFFFFFFFF == frame_num]
        tb.checker.expect(seen == [KIND_STATE_REPORT << 60 | REPORT_LAST << 32 | frame_num], tb.cycle,
                          f"frame {frame_num}: state report {[hex(e) for e in seen]}")
    await finish(tb, host)


def cut_beats(image, cause):
    """Beats of a frame broken on its last line: a short line, or a line count cut by the next start."""
    height, width = image.shape
    beats = frame_beats(image)
    start = (height - 1) * width
    if cause == "short_line":
        cut = beats[start:start + width // 2]
        cut[-1] = (cut[-1][0], cut[-1][1], 1)
        return beats[:start] + cut
    return beats[:start]


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def aborted_frame_under_tracker_delays(dut):
    """A frame aborted on its last line, after its aperture rows, with the frame before it tracked early or late

    The cases are timed from what the stream shows, so that every seed has both. A case with idle
    cycles before it sends its last line only once the discriminator has read its aperture rows. A
    held case stops the record writes in the cycle of the job of the third tracked frame before the
    frame ahead of it, so the track table holds that frame's job, and releases them once the abort
    was taken and its cycles have passed."""
    seed = run_seed(3202)
    width, height, ions = 64, 16, 4
    # (idle cycles before the aborted frame, cycles from its cut until the record writes are released)
    delays = ((0, 0), (0, 8000), (600, 0), (0, 16000), (1500, 0))
    xs = np.array([10.0, 24.0, 38.0, 53.0])
    ys = np.full(ions, 8.0) + np.random.default_rng(seed).normal(0.0, 0.2, ions)
    rng = np.random.default_rng(seed + 1)
    plan = ["clean"] * 4
    for number in range(len(delays)):
        plan += ["clean", "short_line" if number % 2 == 0 else "line_count", "clean", "clean"]
    count = len(plan)
    level = rng.uniform(2500.0, 4000.0, ions)
    photons = np.tile(level, (count, 1))
    for number, kind in enumerate(plan):
        if kind == "clean" and number >= 4:
            photons[number] = np.where(rng.random(ions) < 0.6, level, 0.0)
        elif kind != "clean":
            photons[number] = 2.5 * level
    # Ions dark for at most a few frames; tracks are never lost
    images, _ = scripted(np.tile(xs, (count, 1)), np.tile(ys, (count, 1)), photons, [1.5] * ions, width, height,
                         seed)
    dark, bright = levels_for(3200.0, 3.0, 1.5, 5)
    extra = ((REGS.TRACK_COAST, coast_word((255,) * 4)),)
    extra += state_writes(0x1, 5, dark, bright, rate=1, band=(16 * 300, 0xFFFF))
    tb, host = await bring_up(dut, seed, width, height, ions, extra=extra)
    probe = StateReadProbe(tb)
    tb.checker.expect(not probe.missing, tb.cycle, f"signals {probe.missing} not found in the design")
    if not probe.missing:
        cocotb.start_soon(probe.run())

    # Hold the record writes of a held case from the job of the third tracked frame before the one
    # ahead of the abort. Those records then fill both staging buffers and stall the record of the
    # frame two before the abort, and the track table keeps the job that the abort's frame waits for.
    tracked = [number for number, kind in enumerate(plan) if kind == "clean"]
    cuts = [number for number, kind in enumerate(plan) if kind != "clean"]
    for number, (_, hold) in zip(cuts, delays):
        if hold:
            trigger = [frame for frame in tracked if frame < number - 1][-3]
            probe.hold_at_jobs.add(tracked.index(trigger) + 1)

    async def release_writes(cycles, abort_beats, limit=40_000):
        await tb.wait_cycles(cycles)
        waited = 0
        while len(tb.camera.taken) < abort_beats and waited < limit:
            await tb.wait_cycles(32)
            waited += 32
        if len(tb.camera.taken) < abort_beats:
            tb.log.warning("cycle %d: record writes released before the abort was taken", tb.cycle)
        tb.memory.awready_probability = 1.0

    async def wait_reads(number, limit=20_000):
        waited = 0
        while not probe.missing and not probe.reads_before(number, tb.cycle) and waited < limit:
            await tb.wait_cycles(32)
            waited += 32
        if not probe.missing and not probe.reads_before(number, tb.cycle):
            tb.log.warning("cycle %d: frame %d cut with no aperture read after %d cycles", tb.cycle, number, waited)

    # Send the plan. A case with idle cycles keeps its last line until the discriminator has read
    # the frame's apertures, and a held case is cut while the record writes are still held.
    aborted = []
    delay_of = {}
    for number, (kind, image) in enumerate(zip(plan, images)):
        if kind == "clean":
            tb.camera.send(frame_beats(image))
            continue
        await wait_camera(tb)
        delay, hold = delays[len(aborted)]
        await tb.wait_cycles(delay)
        beats = cut_beats(image, kind)
        abort_beats = len(tb.camera.taken) + len(beats) + (kind == "line_count")
        if delay:
            tb.camera.send(beats[:(height - 1) * width])
            await wait_camera(tb)
            await wait_reads(number)
            beats = beats[(height - 1) * width:]
        tb.camera.send(beats)
        if hold:
            cocotb.start_soon(release_writes(hold, abort_beats))
        aborted.append((number, kind))
        delay_of[number] = (delay, hold)
    await drain(tb, host)
    tb.sync_model()

    # Frame numbers count every start, so they follow the plan; find the cycle each aborted frame ended
    taken = tb.camera.taken
    starts = [index for index, beat in enumerate(taken) if beat[1]]
    errors = events_of(tb.sink.events, 4)
    reports = {event & 0xFFFFFFFF for event in events_of(tb.sink.events, KIND_STATE_REPORT)}
    early = late = 0
    for number, kind in aborted:
        last_beat = (starts[number + 1] if kind == "line_count" else starts[number] + (height - 1) * width
                     + width // 2 - 1)
        end_cycle = tb.camera.taken_cycles[last_beat]
        reads = probe.reads_before(number, end_cycle) if not probe.missing else None
        early += bool(reads)
        late += reads == 0
        delay, hold = delay_of[number]
        held = f"record writes released {hold} cycles after the cut at the earliest" if hold else "writes not held"
        dut._log.info("frame %d (%s after %d idle cycles, %s): %s aperture reads before its abort in cycle %d",
                      number, kind, delay, held, reads, end_cycle)
        tb.checker.expect(number not in reports, tb.cycle, f"state report for aborted frame {number}")
        tb.checker.expect(any(event & 0xFFFFFFFF == number for event in errors), tb.cycle,
                          f"no error event for aborted frame {number}")
    tb.checker.expect(early >= 1 and late >= 1, tb.cycle,
                      f"{early} aborted frames read before their abort, {late} after it: the delays do not "
                      "cover both")

    # The scene shows a level update on abort: replayed with the aborted frames' sums, other bits follow
    codes = {number - 1: (number, convert(images[number], CAMERA_OFFSET, UNIT_GAIN)) for number, _ in aborted}
    bits = bright_bits(tb.model)
    tb.checker.expect(replay(tb.model, 0, ions, width, height) == bits, tb.cycle, "replay differs from the model")
    updated = replay(tb.model, 0, ions, width, height, aborted=codes)
    differ = [mine[0] for mine, other in zip(bits, updated) if mine != other]
    dut._log.info("bits with the aborted frames' updates differ in frames %s", differ)
    tb.checker.expect(len(differ) >= 2, tb.cycle, f"aborted-frame updates would change frames {differ} only")
    await finish(tb, host)
