"""Ingest unit tests: framing, aborts, conversion, commit capture, stalls
and reset, against the model in ingest_model.py."""

import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import cal_model
from ingest_axi import ReadMemory
from ingest_env import IngestEnv
from ingest_model import (ERR_LINE_COUNT, ERR_LONG_LINE, ERR_MISSING_START, ERR_SHORT_LINE,
                          ERR_SOF_MID_LINE, MALFORMED_KINDS, SAT_HIGH, SAT_LOW,
                          convert, frame_beats, malformed_beats, pack_cfg, random_cfg,
                          random_raw, unpack_cfg)

SEED = 20250101

# The error that each malformed frame raises when it stands alone
CAUSE_OF = {
    "short_line": ERR_SHORT_LINE,
    "long_line": ERR_LONG_LINE,
    "missing_start": ERR_MISSING_START,
    "sof_mid_line": ERR_SOF_MID_LINE,
    "line_count": ERR_LINE_COUNT,
    "extra_lines": ERR_MISSING_START,
    "sof_tlast": ERR_SHORT_LINE,
}


async def make_env(dut, salt, width=16, height=8, **kwargs):
    rng = random.Random(SEED + salt)
    env = IngestEnv(dut, SEED + salt, random_cfg(rng, width, height), **kwargs)
    env.cfg_rng = rng
    await env.start()
    return env


@cocotb.test()
async def test_conversion_reference(dut):
    """Hand-worked conversion values, so that the model itself is checked."""
    cases = [
        (1000, 100, 0x1000, 900 * 16),
        (100, 1000, 0x1000, (-900 * 16) & 0xFFFF),
        (0xFFFF, 0, 0, 0x7FFF),
        (0xFFFE, 0, 0x1000, 0x7FFF),
        (0, 0xFFFF, 0xFFFF, 0x8000),
        (2049, 0, 0x1000, 0x7FFF),
        (2048, 1, 0x1000, 32752),
        (3, 0, 0x0800, 24),
        (0, 0, 0x1000, 0),
        (5, 0, 0x0001, 0),
        (200, 0, 0x0001, 1),
    ]
    for raw, offset, gain, want in cases:
        got = int(convert(raw, offset, gain))
        assert got == want, f"convert({raw:#x}, {offset:#x}, {gain:#x}) = {got:#x}, want {want:#x}"
    dut._log.info("conversion reference: %d cases pass", len(cases))


@cocotb.test()
async def test_back_to_back(dut):
    """Well-formed frames with no gap and free banks: tready never drops."""
    env = await make_env(dut, 1)
    for _ in range(6):
        env.send(frame_beats(env.rng, 16, 8))
    await env.run()
    assert env.ready_low == 0, f"tready low for {env.ready_low} cycles"
    env.check("16x8")
    assert env.counts["accepted"] == 6

    # Full width and full height, one commit each while idle
    env.commit(random_cfg(env.cfg_rng, 512, 8))
    await env.run()
    env.send(frame_beats(env.rng, 512, 8))
    env.send(frame_beats(env.rng, 512, 8))
    env.ready_low = 0
    await env.run()
    assert env.ready_low == 0, f"tready low for {env.ready_low} cycles at 512 wide"
    env.commit(random_cfg(env.cfg_rng, 16, 128))
    await env.run()
    env.send(frame_beats(env.rng, 16, 128))
    await env.run()
    env.check("full range")
    assert env.counts["accepted"] == 9


@cocotb.test()
async def test_malformed_each(dut):
    """Every malformed case alone, between good frames, without and with gaps."""
    env = await make_env(dut, 2)
    for gap in (0.0, 0.3):
        env.gap = gap
        for kind in MALFORMED_KINDS:
            before = len(env.model.errors)
            env.send(frame_beats(env.rng, 16, 8))
            env.send(malformed_beats(env.rng, kind, 16, 8))
            env.send(frame_beats(env.rng, 16, 8))
            env.send(frame_beats(env.rng, 16, 8))
            await env.run()
            env.check(f"{kind} gap {gap}")
            assert env.errors[before:] == [(CAUSE_OF[kind], env.errors[before][1])], \
                f"{kind} raised {env.errors[before:]}"
            dut._log.info("malformed %s with gap %.1f: errors %s", kind, gap,
                          env.errors[before:])
    # Every cause was seen
    for cause, count in enumerate(env.counts["causes"]):
        assert count > 0, f"cause {cause} never counted"


@cocotb.test()
async def test_frame_numbers(dut):
    """Aborted frames leave gaps in the numbers of accepted frames; a missing
    start reports the number the next frame takes."""
    env = await make_env(dut, 3)
    env.send(frame_beats(env.rng, 16, 8))
    env.send(malformed_beats(env.rng, "sof_mid_line", 16, 8))
    env.send(frame_beats(env.rng, 16, 8))
    env.send(malformed_beats(env.rng, "missing_start", 16, 8))
    env.send(malformed_beats(env.rng, "line_count", 16, 8))
    env.send(frame_beats(env.rng, 16, 8))
    await env.run()
    env.check("numbers")
    assert [c[0] for c in env.ctx] == [0, 1, 2, 3, 4], env.ctx
    assert [c[1] for c in env.ctx] == [0, 1, 0, 1, 0], "banks do not alternate"
    assert env.errors == [(ERR_SOF_MID_LINE, 1), (ERR_MISSING_START, 3), (ERR_LINE_COUNT, 3)], \
        env.errors
    assert env.counts["accepted"] == 3


@cocotb.test()
async def test_random_stream(dut):
    """Random good and malformed frames with random gaps; window commits
    written at random points of the frame before the first one of the new
    size, and calibration changes in random cycles."""
    env = await make_env(dut, 4)
    kinds = ["good"] * 6 + MALFORMED_KINDS

    def live_changes(env):
        if env.rng.random() < 0.02:
            env.set_live(offset=env.rng.getrandbits(16), gain=env.rng.getrandbits(16))

    env.hooks.append(live_changes)
    width, height = 16, 8
    for round_ in range(4):
        env.gap = [0.0, 0.2, 0.0, 0.5][round_]
        for _ in range(15):
            beats = malformed_beats(env.rng, env.rng.choice(kinds), width, height)
            if env.rng.random() < 0.3:
                width = env.rng.randrange(16, 41)
                height = env.rng.randrange(8, 13)
                cfg = random_cfg(env.cfg_rng, width, height)
                where = env.rng.randrange(len(beats) + 1)
                beats.insert(where, lambda env, cfg=cfg: env.commit(cfg))
            env.send(beats)
        await env.run()
        env.check(f"round {round_} gap {env.gap}")
    assert len(env.captures) >= 8, "too few commits captured to mean anything"
    assert env.counts["accepted"] >= 20


@cocotb.test()
async def test_conversion(dut):
    """Conversion and saturation codes bit-exact over random raw, offset and
    gain; calibration writes after a start of frame do not reach that frame."""
    env = await make_env(dut, 5)
    state = {"taken": 0}

    def late_writes(env):
        if len(env.taken) > state["taken"] and env.rng.random() < 0.2:
            env.set_live(offset=env.rng.getrandbits(16), gain=env.rng.getrandbits(16))

    env.hooks.append(late_writes)
    corners = [(0, 0xFFFF), (0xFFFF, 0xFFFF), (0, 0), (0x8000, 0x1000), (0xFFFF, 0x0001)]
    for n in range(40):
        if n < len(corners):
            offset, gain = corners[n]
        else:
            offset, gain = env.rng.getrandbits(16), env.rng.randrange(0x100, 0x1800)
        # Most pixels near the offset so that the codes are in range
        raw = [min(0xFFFF, max(0, offset + int(env.rng.gauss(0, 500)))) for _ in range(128)]
        for i, special in enumerate(random_raw(env.rng, 128)):
            if env.rng.random() < 0.15:
                raw[i] = special
        env.set_live(offset=offset, gain=gain)
        state["taken"] = len(env.taken)
        env.send(frame_beats(env.rng, 16, 8, raw=raw))
        await env.run(tail=6)
    env.check("conversion")
    codes = [w[6] for w in env.writes if w[0] == "W"]
    normal = [c for c in codes if c not in (0x7FFF, 0x8000)]
    assert 0x7FFF in codes and 0x8000 in codes, "no saturation code seen"
    assert len(normal) > len(codes) // 2, "too few codes in range"
    assert env.counts["flagged"] == len(codes) - len(normal)
    dut._log.info("conversion: %d pixels, %d flagged", len(codes), env.counts["flagged"])


@cocotb.test()
async def test_fuzz(dut):
    """Random tuser and tlast on every pixel, banks held by a slow reader and
    a context queue that stalls."""
    env = await make_env(dut, 6)
    env.release_delay = 40
    env.ctx_ready_p = 0.7
    for round_ in range(3):
        env.gap = [0.0, 0.3, 0.0][round_]
        p_user = [0.01, 0.03, 0.2][round_]
        beats = []
        for _ in range(1500):
            x = env.rng.random()
            tuser = int(x < p_user)
            tlast = int(env.rng.random() < 0.06)
            beats.append((env.rng.getrandbits(16), tuser, tlast))
        # Some well-formed frames so that frames complete too
        for _ in range(3):
            beats += frame_beats(env.rng, 16, 8)
        env.send(beats)
        await env.run(tail=80)
        env.check(f"fuzz round {round_}")
    assert sum(env.counts["causes"]) > 20


@cocotb.test()
async def test_no_bank(dut):
    """While no bank is free the start of frame is held with tready low, and
    the frame starts once a bank frees."""
    env = await make_env(dut, 7)
    env.send(frame_beats(env.rng, 16, 8))
    await env.run()
    env.set_block(True)
    env.send(frame_beats(env.rng, 16, 8))
    taken = len(env.taken)
    for _ in range(30):
        await env.step()
    assert len(env.taken) == taken + 1, "the start of frame pixel was not taken and held"
    assert env.tready == 0, "tready high while no bank is free"
    low_before = env.ready_low
    for _ in range(20):
        await env.step()
    assert env.ready_low - low_before == 20
    assert len(env.ctx) == 1 and len(env.model.ctx) == 2
    env.set_block(False)
    await env.run()
    env.check("no bank")

    # A context queue that is full holds the start in the same way
    env.ctx_ready_p = 0.0
    env.send(frame_beats(env.rng, 16, 8))
    env.send(frame_beats(env.rng, 16, 8))
    for _ in range(200):
        await env.step()
    assert len(env.ctx) == 2 and env.ctx_valid and env.tready == 0
    env.ctx_ready_p = 1.0
    await env.run()
    env.check("context stall")


@cocotb.test()
async def test_commit_capture(dut):
    """Commit capture while idle, at the last line, at an abort by tuser and
    while disabled."""
    env = await make_env(dut, 8)

    # Idle: captured in the next cycle, one cycle of tready low
    new = random_cfg(env.cfg_rng, 20, 9)
    env.commit(new)
    commit_cycle = env.cycle
    for _ in range(4):
        await env.step()
    assert env.captures == [commit_cycle + 1], \
        f"idle capture at {env.captures}, commit in {commit_cycle}"
    assert env.ready_low == 1
    env.send(frame_beats(env.rng, 20, 9))
    await env.run()
    assert env.ctx[-1][2] == new

    # Last line: captured in the cycle after the last pixel, the next frame
    # back to back takes the new set
    newer = random_cfg(env.cfg_rng, 24, 8)
    env.send(frame_beats(env.rng, 20, 9))
    env.send(frame_beats(env.rng, 24, 8))
    for _ in range(60):
        await env.step()
    env.commit(newer)
    low = env.ready_low
    await env.run()
    last_pixel = env.taken[20 * 9 * 2 - 1]
    assert env.captures[-1] == last_pixel + 1, \
        f"capture at {env.captures[-1]}, last pixel taken at {last_pixel}"
    assert env.ready_low - low == 1
    assert env.ctx[-2][2] == new and env.ctx[-1][2] == newer
    env.check("last line")

    # Abort by tuser: the aborting start of frame takes the new set
    third = random_cfg(env.cfg_rng, 16, 8)
    first = len(env.taken)
    env.send(frame_beats(env.rng, 24, 8)[:24 * 3 + 5])
    env.send(frame_beats(env.rng, 16, 8))
    for _ in range(40):
        await env.step()
    env.commit(third)
    low = env.ready_low
    await env.run()
    cut = env.taken[first + 24 * 3 + 5]
    assert env.captures[-1] == cut + 1, f"capture at {env.captures[-1]}, tuser taken at {cut}"
    assert env.ready_low - low == 1, f"tready low {env.ready_low - low} cycles"
    assert env.ctx[-1][2] == third
    assert env.errors[-1][0] == ERR_SOF_MID_LINE
    env.check("abort by tuser")

    # Disabled: still captured, and the pixels are dropped uncounted
    env.set_enable(0)
    env.send(frame_beats(env.rng, 16, 8))
    await env.run()
    env.commit(random_cfg(env.cfg_rng, 32, 8))
    await env.run()
    assert len(env.captures) == 4
    env.check("disabled")


@cocotb.test()
async def test_enable(dut):
    """Disabled: tready high, nothing counted. Enable mid-frame waits for the
    next start; disable mid-frame completes the frame."""
    env = await make_env(dut, 9)
    env.set_enable(0)
    env.send(frame_beats(env.rng, 16, 8))
    env.send(frame_beats(env.rng, 16, 8)[:40])
    await env.run()
    assert env.ready_low == 0
    assert env.counts["seen"] == 0 and not env.errors and not env.writes
    env.set_enable(1)
    env.send(frame_beats(env.rng, 16, 8)[40:])
    env.send(frame_beats(env.rng, 16, 8))
    await env.run()
    assert not env.errors, "enable in mid-frame raised an error"
    assert env.counts["accepted"] == 1

    # Disable in mid-frame: the frame completes, the next is dropped
    env.send(frame_beats(env.rng, 16, 8))
    env.send(frame_beats(env.rng, 16, 8))
    for _ in range(50):
        await env.step()
    env.set_enable(0)
    await env.run()
    assert env.counts["accepted"] == 2
    env.check("enable")


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in mid-frame; a pixel offered from the first cycle after reset
    is taken in the third cycle, and the next frame is numbered 0."""
    env = await make_env(dut, 10)
    env.send(frame_beats(env.rng, 16, 8))
    env.send(frame_beats(env.rng, 16, 8))
    for _ in range(150):
        await env.step()
    assert env.writes, "no pixel written before the reset"

    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.s_axis_pix_tready.value) == 0, "tready high in reset"
    assert int(dut.ingest_store_wr_valid.value) == 0
    await env.reset(cycles=3)
    # rst_n rose in this cycle; offer a start of frame from the next one
    env.send(frame_beats(env.rng, 16, 8))
    readies = []
    for _ in range(3):
        await env.step()
        readies.append(env.tready)
    assert readies == [0, 0, 1], f"tready after reset {readies}"
    assert len(env.taken) and env.taken[-1] == env.cycle, "first pixel not taken in cycle 3"
    await env.run()
    env.check("after reset")
    assert env.ctx[0][0] == 0 and env.ctx[0][1] == 0
    assert env.counts["accepted"] == 1


@cocotb.test()
async def test_start_storm(dut):
    """tuser on many pixels in a row: each aborts the frame it follows and
    starts a new one in the other bank."""
    env = await make_env(dut, 11)
    beats = [(env.rng.getrandbits(16), 1, 0) for _ in range(12)]
    beats += [(1, 1, 1), (2, 1, 1)]
    beats += frame_beats(env.rng, 16, 8)
    env.send(beats)
    await env.run()
    env.check("storm")
    assert env.counts["accepted"] == 1
    assert len(env.ctx) == 15


@cocotb.test()
async def test_commit_while_held(dut):
    """A commit that arrives while a start of frame waits for a bank is
    captured before that frame starts, so the frame takes the new set."""
    env = await make_env(dut, 12)
    env.send(frame_beats(env.rng, 16, 8))
    await env.run()
    env.set_block(True)
    env.send(frame_beats(env.rng, 16, 8))
    for _ in range(10):
        await env.step()
    assert env.tready == 0 and len(env.ctx) == 1
    # Same window, other fields changed: the pixels of the frame still fit
    new = random_cfg(env.cfg_rng, 16, 8)
    env.commit(new)
    env.model.captures_at_abort += 1
    env.set_block(False)
    await env.run()
    assert len(env.captures) == 1 and env.captures[0] < env.cycle
    assert env.ctx[-1][2] == new, "held frame did not take the committed set"
    # The model numbers the frame when its pixel is taken, before the
    # commit was written; the frame starts only after it
    num, bank, _ = env.model.ctx[-1]
    env.model.ctx[-1] = (num, bank, new)
    env.check("commit while held")


@cocotb.test()
async def test_stray_read_beats(dut):
    """Read beats that no accepted burst owes, sent while a burst waits for
    arready and between bursts, are dropped: frames calibrated from the maps
    and the bad-pixel list match the calibration model."""
    offset_base, gain_base, bad_base, stride = 0x2000_0000, 0x2008_0000, 0x2010_0000, 1024
    env = await make_env(dut, 13)
    memory = cal_model.SparseMemory()
    reader = ReadMemory(dut, SEED + 13, memory)
    reader.stray_waiting_p = 0.5
    reader.stray_idle_p = 0.2
    env.hooks.append(reader)

    # Windows from narrow to several bursts a row, at random origins
    windows = [(16, 8), (37, 9), (150, 8), (24, 10)]
    frames = []
    for number, (width, height) in enumerate(windows):
        fields = unpack_cfg(random_cfg(env.cfg_rng, width, height))
        fields["win_x0"] = env.rng.randrange(1, 200)
        fields["win_y0"] = env.rng.randrange(1, 100)
        x0, y0 = fields["win_x0"], fields["win_y0"]

        # Maps over the window and a margin, and a list sorted by row
        shape = (height + 2, width + 8)
        cal_model.write_map(memory, offset_base, stride,
                            [[env.rng.randrange(80, 120) for _ in range(shape[1])]
                             for _ in range(shape[0])], x0 - 4, y0 - 1)
        cal_model.write_map(memory, gain_base, stride,
                            [[env.rng.randrange(0x0E00, 0x1200) for _ in range(shape[1])]
                             for _ in range(shape[0])], x0 - 4, y0 - 1)
        entries = sorted(((x0 + env.rng.randrange(width), y0 + env.rng.randrange(height))
                          for _ in range(9)), key=lambda entry: entry[1])
        count = cal_model.write_list(memory, bad_base + 0x1000 * number, entries)

        # Commit the window while idle, then map the frames
        env.commit(pack_cfg(fields))
        await env.run()
        env.set_maps(1, offset_base, gain_base, stride, bad_base + 0x1000 * number, count)
        setup = cal_model.CalSetup(offset_base, gain_base, stride, bad_base + 0x1000 * number,
                                   count, x0, y0, width, height, env.offset, env.gain)
        for _ in range(2):
            raw = [env.rng.randrange(0, 2000) for _ in range(width * height)]
            for index in env.rng.sample(range(width * height), 4):
                raw[index] = 0xFFFF

            # Take the model's codes now, before the next window's maps are written
            frame = cal_model.CalFrame(setup, memory)
            frames.append(frame.codes(np.array(raw).reshape(height, width)) & 0xFFFF)
            env.send(frame_beats(env.rng, width, height, raw=raw))
        await env.run(limit=40000, tail=200)
        env.set_maps(0, offset_base, gain_base, stride, 0, 0)
        await env.run(tail=400)
        dut._log.info("window %dx%d at (%d, %d): %d bursts, %d stray beats waiting for arready, "
                      "%d between bursts", width, height, x0, y0, reader.bursts_accepted,
                      reader.stray_waiting, reader.stray_idle)

    # Every pixel of every frame, in order, as the model calibrates it
    want = []
    for codes in frames:
        height, width = codes.shape
        for y in range(height):
            for x in range(width):
                want.append(("W", int(x == 0 and y == 0), int(x == width - 1),
                             int(x == width - 1 and y == height - 1), x, y, int(codes[y, x])))
    got = [write for write in env.writes if write[0] == "W"]
    assert len(got) == len(want), f"{len(got)} pixels written, model {len(want)}"
    wrong = [n for n, (g, w) in enumerate(zip(got, want)) if g != w]
    assert not wrong, (f"{len(wrong)} of {len(want)} pixels differ from the model, first at "
                       f"{wrong[0]}: got {got[wrong[0]]}, model {want[wrong[0]]}")
    flagged = sum(1 for write in want if write[6] in (SAT_HIGH, SAT_LOW))
    assert env.counts["flagged"] == flagged, f"{env.counts['flagged']} flagged, model {flagged}"
    assert not env.errors, f"error events {env.errors}"
    assert env.counts["accepted"] == len(frames)
    assert env.ctx == env.model.ctx, "frame contexts differ from the model"
    assert reader.stray_waiting >= 20 and reader.stray_idle >= 20, \
        f"too few stray beats: {reader.stray_waiting} waiting, {reader.stray_idle} between"
    assert reader.idle(), "read bursts left unanswered"
    dut._log.info("stray beats: %d pixels of %d frames match the model after %d stray beats "
                  "waiting for arready and %d between bursts", len(want), len(frames),
                  reader.stray_waiting, reader.stray_idle)
