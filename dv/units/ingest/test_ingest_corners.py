"""Ingest corner cases"""

import random

import cocotb
import numpy as np

import cal_model
from ingest_axi import ReadMemory
from ingest_env import IngestEnv
from ingest_model import (ERR_LINE_COUNT, ERR_SHORT_LINE, ERR_SOF_MID_LINE, SAT_HIGH, SAT_LOW,
                          frame_beats, pack_cfg, random_cfg, unpack_cfg)

SEED = 20260417

ERR_CAL = 6
STATUS_CAL_ERROR = 0b10
SLVERR = 2

# Host memory layout, one region of both maps a window
MAP_BASE = 0x4000_0000
MAP_REGION = 0x10_0000
GAIN_OFFSET = 0x8_0000
LIST_BASE = 0x5000_0000
STRIDE = 2048


class _ZeroStatus:
    value = 0


class _StatusHidden:
    """The testbench with a context status of 0 in place of the real one."""

    def __init__(self, dut):
        self._dut = dut

    def __getattr__(self, name):
        if name == "ingest_det_ctx_status":
            return _ZeroStatus
        return getattr(self._dut, name)


class CornerEnv(IngestEnv):
    """IngestEnv that also records the context status, the calibration error
    count and mark, and the cycle of every error event."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.status = {}
        self.error_cycles = []
        self.cal_counts = []
        self.cal_marks = []

    def _sample(self):
        dut = self.dut

        # Record the status by frame number
        if int(dut.ingest_det_ctx_valid.value):
            self.status[int(dut.ingest_det_ctx_frame_num.value)] = \
                int(dut.ingest_det_ctx_status.value)
        if int(dut.u_ingest.ingest_count_cal_error.value):
            self.cal_counts.append(self.cycle)
        mark = int(dut.u_ingest.ingest_store_cal_error.value)

        # IngestEnv requires status 0 from every context, which a frame whose
        # row 0 failed does not give, so it is shown 0 and the status is
        # checked here instead.
        errors = len(self.errors)
        self.dut = _StatusHidden(dut)
        try:
            super()._sample()
        finally:
            self.dut = dut
        self.error_cycles += [self.cycle] * (len(self.errors) - errors)
        if mark:
            assert self.writes and self.writes[-1][0] == "W", "calibration mark without a pixel"
            self.cal_marks.append(self.writes[-1][4:6])


class FailingReads:
    """A ReadMemory hook that answers the words of memory.failing with SLVERR."""

    def __init__(self, reader):
        self.reader = reader

    def __call__(self, env):
        # The beat driven at this edge is always from the burst at the head
        bursts = self.reader.bursts
        addr = bursts[0]["addr"] if bursts else None
        self.reader(env)
        if addr is not None and self.reader.memory.read_fails(addr):
            env.dut.m_axi_rresp.value = SLVERR


async def start_env(dut, salt):
    env = CornerEnv(dut, SEED + salt, random_cfg(random.Random(SEED + salt), 16, 8))
    await env.start()
    env.memory = cal_model.SparseMemory()
    env.reader = ReadMemory(dut, SEED + salt + 1000, env.memory)
    env.hooks.append(FailingReads(env.reader))
    env.maps_of = {}
    return env


async def use_window(env, width, height, x0, y0):
    """Turn the maps off, then commit the window while idle."""
    fields = unpack_cfg(random_cfg(env.rng, width, height))
    fields["win_x0"] = x0
    fields["win_y0"] = y0
    env.set_maps(0, *env.map_regs)
    env.commit(pack_cfg(fields))
    await env.run()
    return fields


def place_maps(env, region, fields, entries):
    """Write both maps over the window and a margin, and the list; returns
    the map registers."""
    x0, y0 = fields["win_x0"], fields["win_y0"]
    rows, columns = fields["win_height"] + 2, fields["win_width"] + 8
    offset_base = MAP_BASE + region * MAP_REGION
    gain_base = offset_base + GAIN_OFFSET
    bad_base = LIST_BASE + region * 0x1000
    offsets = [[env.rng.randrange(200, 700) for _ in range(columns)] for _ in range(rows)]
    gains = [[env.rng.randrange(0x0A00, 0x1600) for _ in range(columns)] for _ in range(rows)]
    cal_model.write_map(env.memory, offset_base, STRIDE, offsets, x0 - 4, y0 - 1)
    cal_model.write_map(env.memory, gain_base, STRIDE, gains, x0 - 4, y0 - 1)
    entries = sorted(entries, key=lambda entry: entry[1])
    count = cal_model.write_list(env.memory, bad_base, entries)
    return (offset_base, gain_base, STRIDE, bad_base, count)


def map_frame(env, frame, regs, fields, raw):
    """Expect the frame numbered frame to take its calibration from the maps."""
    setup = cal_model.CalSetup(*regs, fields["win_x0"], fields["win_y0"], fields["win_width"],
                               fields["win_height"], env.offset, env.gain)
    cal = cal_model.CalFrame(setup, env.memory)
    raw = np.asarray(raw, dtype=np.int64).reshape(fields["win_height"], fields["win_width"])
    env.maps_of[frame] = (cal, raw)
    return cal


def raw_frame(env, width, height, low=0, high=2500):
    return [env.rng.randrange(low, high) for _ in range(width * height)]


def expected_writes(env):
    """The model's store stream, with the codes of the frames started with
    maps taken from the calibration model."""
    written = {}
    frame = -1
    for write in env.model.writes:
        if write[0] == "W":
            frame += write[1]
            written[frame] = written.get(frame, 0) + 1

    codes = {}
    for frame, (cal, raw) in env.maps_of.items():
        codes[frame] = iter(cal.codes(raw, written=written.get(frame, 0)) if frame in written
                            else [])
    out = []
    frame = -1
    for write in env.model.writes:
        if write[0] == "W":
            frame += write[1]
            if frame in codes:
                write = write[:6] + (int(next(codes[frame])) & 0xFFFF,)
        out.append(write)
    return out


def check_corner(env, errors, label):
    """Compare every store beat, context, event and count with the models."""
    want = expected_writes(env)
    first = next((n for n, (got, model) in enumerate(zip(env.writes, want)) if got != model),
                 None)
    assert len(env.writes) == len(want) and first is None, (
        f"{label}: {len(env.writes)} store beats, model {len(want)}" +
        ("" if first is None else
         f", first difference at beat {first}: got {env.writes[first]}, model {want[first]}"))
    assert env.ctx == env.model.ctx, f"{label}: contexts {env.ctx}, model {env.model.ctx}"
    sizes = [(unpack_cfg(c[2])["win_width"], unpack_cfg(c[2])["win_height"])
             for c in env.model.ctx]
    assert env.frame_sizes == sizes, f"{label}: frame sizes {env.frame_sizes}, model {sizes}"
    assert env.errors == errors, f"{label}: errors {env.errors}, expected {errors}"
    counts = dict(env.model.counts)
    counts["flagged"] = sum(1 for w in want if w[0] == "W" and w[6] in (SAT_HIGH, SAT_LOW))
    assert env.counts == counts, f"{label}: counts {env.counts}, model {counts}"
    assert len(env.captures) == env.model.captures, \
        f"{label}: {len(env.captures)} captures, model {env.model.captures}"
    assert env.reader.idle(), f"{label}: read bursts left unanswered"
    env.log.info("%s: %d store beats, %d frames and %d events match the models", label,
                 len(env.writes), len(env.ctx), len(env.errors))


@cocotb.test()
async def test_full_width_misaligned(dut):
    """Full-width windows at every origin phase: a row then needs 129 map
    words, and its last pixels take their calibration from the word past the
    row buffer."""
    env = await start_env(dut, 1)

    # Width and origin modulo 4 of each window, the last one aligned
    windows = [(512, 1), (512, 2), (512, 3), (510, 3), (512, 0)]
    tail_pixels = 0
    for region, (width, phase) in enumerate(windows):
        height = 8
        x0 = 4 * env.rng.randrange(2, 60) + phase
        y0 = env.rng.randrange(1, 100)
        fields = await use_window(env, width, height, x0, y0)

        # List entries on the last columns, in the tail word when it exists
        entries = [(x0 + width - 1, y0 + 1), (x0 + width - 3, y0 + 1), (x0 + width - 2, y0 + 5),
                   (x0 + env.rng.randrange(width), y0 + 6)]
        regs = place_maps(env, region, fields, entries)
        env.set_maps(1, *regs)

        # Send two frames with maps
        for number in range(2):
            raw = raw_frame(env, width, height)
            for index in env.rng.sample(range(width * height), 6):
                raw[index] = 0xFFFF
            map_frame(env, len(env.model.ctx) + number, regs, fields, raw)
            env.send(frame_beats(env.rng, width, height, raw=raw))
        await env.run(tail=200)

        words = (phase + width + 3) // 4
        tail = sum(1 for x in range(width) if (phase + x) // 4 >= 128)
        tail_pixels += 2 * height * tail
        dut._log.info("window %d at (%d, %d): %d words a map row, %d pixels a row past the "
                      "row buffer", width, x0, y0, words, tail)

    env.set_maps(0, *env.map_regs)
    await env.run(tail=100)
    check_corner(env, [], "full width")
    assert env.counts["accepted"] == 2 * len(windows)
    assert tail_pixels > 0
    dut._log.info("full width: %d pixels calibrated from the word past the row buffer",
                  tail_pixels)


@cocotb.test()
async def test_row0_error_at_abort(dut):
    """A start pixel that aborts the frame before it and starts a frame with
    maps whose row 0 failed: the framing event goes first and the calibration
    event follows one cycle later."""
    env = await start_env(dut, 2)
    width, height = 32, 8
    fields = await use_window(env, width, height, 4 * env.rng.randrange(2, 40) + 1,
                              env.rng.randrange(1, 100))
    regs = place_maps(env, 0, fields, [])
    setup = cal_model.CalSetup(*regs, fields["win_x0"], fields["win_y0"], width, height,
                               env.offset, env.gain)

    # Fail one offset word of row 0
    env.memory.failing.add(cal_model.row_map_words(regs[0], setup, 0)[3])

    # Start a frame without maps and turn the maps on while it runs
    async def cut_frame(keep, start_beats, raw):
        before = len(env.model.ctx)
        beats = frame_beats(env.rng, width, height)[:keep]
        beats.insert(12, lambda env: env.set_maps(1, *regs))
        cut = len(env.taken) + keep
        env.send(beats)
        map_frame(env, before + 1, regs, fields, raw)
        env.send(start_beats)
        await env.run(tail=60)
        env.set_maps(0, *regs)
        await env.run(tail=60)
        return before, env.taken[cut]

    # Abort in mid-line by a whole frame
    raw = raw_frame(env, width, height)
    first, taken = await cut_frame(5 * width + 11, frame_beats(env.rng, width, height, raw=raw),
                                   raw)
    aborted, started = first, first + 1
    errors = [(ERR_SOF_MID_LINE, aborted), (ERR_CAL, started)]
    assert env.error_cycles == [taken + 1, taken + 2], \
        f"events in cycles {env.error_cycles}, start pixel taken in cycle {taken}"
    assert env.cal_counts == [taken + 1], \
        f"calibration error counted in cycles {env.cal_counts}, pixel taken in {taken}"
    dut._log.info("abort in mid-line: start pixel taken in cycle %d, events %s in cycles %s",
                  taken, errors, env.error_cycles)

    # Abort at a line count by a start pixel that also ends its line
    raw = raw_frame(env, width, height)
    beats = frame_beats(env.rng, width, height, raw=raw)
    beats[0] = (beats[0][0], 1, 1)
    events = len(env.errors)
    first, taken = await cut_frame(4 * width, beats[:1], raw)
    errors += [(ERR_LINE_COUNT, first), (ERR_CAL, first + 1), (ERR_SHORT_LINE, first + 1)]
    assert env.error_cycles[events:] == [taken + 1, taken + 2, taken + 3], \
        f"events in cycles {env.error_cycles[events:]}, start pixel taken in cycle {taken}"
    assert env.cal_counts[1:] == [taken + 1], \
        f"calibration error counted in cycles {env.cal_counts[1:]}, pixel taken in {taken}"
    dut._log.info("abort at a line count: start pixel with tlast taken in cycle %d, events %s "
                  "in cycles %s", taken, errors[2:], env.error_cycles[events:])

    # Follow with a whole frame with maps, whose row 0 fails alone
    env.set_maps(1, *regs)
    raw = raw_frame(env, width, height)
    last = len(env.model.ctx)
    map_frame(env, last, regs, fields, raw)
    env.send(frame_beats(env.rng, width, height, raw=raw))
    await env.run(tail=60)
    env.set_maps(0, *regs)
    await env.run(tail=60)
    errors.append((ERR_CAL, last))

    check_corner(env, errors, "row 0 error at an abort")
    marked = [started, first + 1, last]
    want_status = {n: STATUS_CAL_ERROR if n in marked else 0 for n in range(last + 1)}
    assert env.status == want_status, f"context status {env.status}, expected {want_status}"
    assert len(env.cal_counts) == 3, f"{len(env.cal_counts)} calibration errors counted"
    assert env.cal_marks == [(0, 0)] * 3, f"calibration marks at {env.cal_marks}"
    dut._log.info("row 0 errors: status %s, %d counted, marks at %s", env.status,
                  len(env.cal_counts), env.cal_marks)


@cocotb.test()
async def test_abort_into_unmapped_frame(dut):
    """A frame with a bad-pixel list cut by a start pixel that starts a frame
    without maps at once: the abort leaves the replacement stage ahead of the
    pixel that carried it, and that pixel is written as the next frame's
    first."""
    env = await start_env(dut, 3)
    width, height = 40, 8
    x0, y0 = 4 * env.rng.randrange(2, 40) + 2, env.rng.randrange(1, 100)
    fields = await use_window(env, width, height, x0, y0)

    # Listed pixels before the cut in row 3, and at the end of row 4
    entries = [(x0 + 5, y0 + 1), (x0 + 30, y0 + 1), (x0 + 13, y0 + 3), (x0 + 16, y0 + 3),
               (x0 + 17, y0 + 3), (x0 + 19, y0 + 3), (x0 + 36, y0 + 4), (x0 + 39, y0 + 4)]
    regs = place_maps(env, 0, fields, entries)

    for keep, cause in ((3 * width + 20, ERR_SOF_MID_LINE), (5 * width, ERR_LINE_COUNT)):
        # Start with maps, then turn them off while the frame runs
        env.set_maps(1, *regs)
        for _ in range(2):
            await env.step()
        raw = raw_frame(env, width, height)
        aborted = len(env.model.ctx)
        map_frame(env, aborted, regs, fields, raw)
        beats = frame_beats(env.rng, width, height, raw=raw)[:keep]
        beats.insert(60, lambda env: env.set_maps(0, *regs))
        start = len(env.taken) + keep
        env.send(beats)
        env.send(frame_beats(env.rng, width, height))
        env.send(frame_beats(env.rng, width, height))
        await env.run(tail=60)
        assert env.errors[-1] == (cause, aborted), f"events {env.errors}"

        # Find the abort and the first pixel of the next frame
        abort = max(n for n, write in enumerate(env.writes) if write == ("A",))
        nxt = env.writes[abort + 1]
        assert nxt[:6] == ("W", 1, 0, 0, 0, 0), f"after the abort: {nxt}"

        # Check that the start pixel was not held
        taken = env.taken[start:start + 2]
        assert taken[1] == taken[0] + 1, f"start pixel and the next taken in cycles {taken}"
        dut._log.info("%s abort: frame %d cut after %d pixels, next frame started at once in "
                      "cycle %d, its first pixel written after the abort",
                      "mid-line" if keep % width else "line count", aborted, keep, taken[0])

    check_corner(env, [(ERR_SOF_MID_LINE, 0), (ERR_LINE_COUNT, 3)], "abort into an unmapped frame")


@cocotb.test()
async def test_listed_start_pixel(dut):
    """A frame whose first pixel is listed, after a frame with a list that
    was aborted in mid-row: the first pixels take no neighbour from the row
    that was cut."""
    env = await start_env(dut, 4)
    width, height = 24, 8
    x0, y0 = 4 * env.rng.randrange(2, 40) + 3, env.rng.randrange(1, 100)
    fields = await use_window(env, width, height, x0, y0)
    entries = [(x0, y0), (x0 + 1, y0), (x0 + 5, y0 + 1), (x0 + 10, y0 + 3), (x0 + 23, y0 + 6)]
    regs = place_maps(env, 0, fields, entries)
    env.set_maps(1, *regs)

    # Cut the first frame with a short line in row 2 after a bright pixel
    cut = 2 * width + 7
    raw = raw_frame(env, width, height)
    raw[cut - 1] = 2600
    map_frame(env, 0, regs, fields, raw)
    beats = frame_beats(env.rng, width, height, raw=raw)[:cut]
    env.send(beats + [(raw[cut], 0, 1)])

    # Follow with dark frames
    frames = []
    for number in (1, 2):
        raw = raw_frame(env, width, height, 0, 600)
        frames.append(map_frame(env, number, regs, fields, raw))
        env.send(frame_beats(env.rng, width, height, raw=raw))
    await env.run(tail=60)
    env.set_maps(0, *regs)
    await env.run(tail=60)

    # Both listed start pixels take the pixel at x = 2
    codes = frames[0].codes(env.maps_of[1][1])
    assert codes[0, 0] == codes[0, 1] == codes[0, 2], f"model row 0 starts {codes[0, :4]}"
    check_corner(env, [(ERR_SHORT_LINE, 0)], "listed start pixel")
    start = [n for n, write in enumerate(env.writes) if write[0] == "W" and write[1]][1]
    dut._log.info("listed start pixel: next frame starts %s after %d before the cut",
                  [write[6] for write in env.writes[start:start + 3]], env.writes[cut - 1][6])


@cocotb.test()
async def test_failed_list_words(dut):
    """A bad-pixel list of 24 words across a 128-byte boundary with three
    failed words: each is charged to the row in which gathering reaches it,
    if that row is in the window."""
    env = await start_env(dut, 5)
    width, height = 48, 8
    x0, y0 = 4 * env.rng.randrange(2, 40), env.rng.randrange(3, 100)
    fields = await use_window(env, width, height, x0, y0)

    # Four entries a row from two rows above the window to two below
    entries = [(x0 + env.rng.randrange(-2, width + 2), y0 + row)
               for row in range(-2, height + 2) for _ in range(4)]
    regs = place_maps(env, 0, fields, entries)

    # Fail words reached in row 0, in row 2 and below the window
    for word in (2, 9, 22):
        env.memory.failing.add(regs[3] + 8 * word)
    env.set_maps(1, *regs)
    for _ in range(2):
        await env.step()

    # Send two frames with maps
    errors = []
    for number in range(2):
        raw = raw_frame(env, width, height)
        cal = map_frame(env, number, regs, fields, raw)
        errors += [(ERR_CAL, number)] * len(cal.error_rows)
        env.send(frame_beats(env.rng, width, height, raw=raw))
    await env.run(tail=60)
    env.set_maps(0, *regs)
    await env.run(tail=60)

    rows = sorted(cal.error_rows)
    assert rows == [0, 2], f"model charges the failed words to rows {rows}"
    check_corner(env, errors, "failed list words")
    assert env.cal_marks == [(0, row) for row in rows] * 2, f"marks at {env.cal_marks}"
    assert len(env.cal_counts) == 2 * len(rows), f"{len(env.cal_counts)} counted"
    assert env.status == {0: STATUS_CAL_ERROR, 1: STATUS_CAL_ERROR}, f"status {env.status}"
    dut._log.info("failed list words: rows %s of each frame marked, events %s", rows,
                  env.errors)
