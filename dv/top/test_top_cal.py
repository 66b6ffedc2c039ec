"""Calibration maps, bad pixels and read errors at the top level"""

import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

import cal_model
from cal_setup import (BAD_BASE, GAIN_BASE, OFFSET_BASE, SATURATED, STRIDE, CalLayout, attach, check_read_order,
                       edge_case_list, effective_bad, enable_maps, log_reads, mark_hot)
from env.apb import ApbTransfer
from env.axi_mem import DECERR, SLVERR
from env.camera import frame_beats, malformed_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import SCENE_REGISTERS, SCENE_SETUP, chain_frames
from env.scoreboard import ERROR_WRITE, KIND_ERROR
from env.tb import RESET_QUIET_CYCLES, PxtTb, seed_from_env

ERROR_SHORT, ERROR_SOF_MID_LINE, ERROR_LINE_COUNT, ERROR_CAL = 0, 3, 4, 6


def origin_word(x0, y0):
    return x0 << REGS.WIN_X0_SHIFT | y0 << REGS.WIN_Y0_SHIFT


async def cal_bring_up(dut, seed, width, height, ions, origin, sensor, **options):
    """Bring-up with the window at origin, maps stored, MAP_ENABLE set."""
    x0, y0 = origin
    extra = ((REGS.SH_WIN_ORIGIN, origin_word(x0, y0)),) + tuple(options.pop("extra", ()))
    tb, host = await bring_up(dut, seed, width, height, ions, extra=extra, **options)
    monitor = attach(tb)
    layout = CalLayout(np.random.default_rng(seed), *sensor)
    return tb, host, monitor, layout


async def send_and_finish(tb, host, monitor, images, events="sourced"):
    for image in images:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host, events=events)


def map_setup(origin, width, height, count):
    return cal_model.CalSetup(OFFSET_BASE, GAIN_BASE, STRIDE, BAD_BASE, count, *origin, width, height, 0, 0)


def error_events(tb):
    return [event for event in tb.sink.events if event >> 60 == KIND_ERROR and (event >> 32) & 0xF == ERROR_CAL]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def maps_and_bad_pixels(dut):
    """Random maps and a list with adjacent, row-end and long runs, window origin (37, 5)"""
    seed = seed_from_env(601)
    width, height, ions, origin = 128, 32, 4, (37, 5)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (40, 176),
                                                   camera_gap=0.05, result_ready=0.7)
    tb.memory.read_latency = (4, 40)
    entries = edge_case_list(np.random.default_rng(seed), *origin, width, height)
    count = await enable_maps(tb, layout, entries)
    bad = effective_bad(tb.memory, *origin, width, height, count)
    dut._log.info("%d entries, %d window pixels replaced in rows %s", count,
                  sum(len(columns) for columns in bad.values()), sorted(bad))
    images = mark_hot(chain_frames(ions, 6, width, height, seed), bad)
    check_read_order(tb, map_setup(origin, width, height, count), 0)
    for image in images:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    check_read_order(tb, map_setup(origin, width, height, count), len(images))
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def maps_random_origins(dut):
    """Three origins with x0 at every phase of a map word, random lists, back-to-back frames"""
    seed = seed_from_env(602)
    rng = random.Random(seed)
    width, height, ions = 64, 16, 3
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, (0, 0), (48, 272))
    tb.memory.read_latency = (1, 20)
    for x0, y0 in ((1, 0), (6, 9), (203, 31)):
        await tb.write(REGS.CAL_CTRL, 0, expect_error=False)
        await tb.write(REGS.SH_WIN_ORIGIN, origin_word(x0, y0), expect_error=False)
        await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
        await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0)
        entries = sorted({(max(0, x0 + rng.randrange(-2, width + 2)), max(0, y0 + rng.randrange(-1, height + 1)))
                          for _ in range(rng.randrange(1, 40))}, key=lambda entry: entry[1])
        count = await enable_maps(tb, layout, entries)
        bad = effective_bad(tb.memory, x0, y0, width, height, count)
        images = mark_hot(chain_frames(ions, 3, width, height, rng.randrange(1 << 16)), bad)
        dut._log.info("origin (%d, %d): %d entries", x0, y0, count)
        for image in images:
            tb.camera.send(frame_beats(image))
        await drain(tb, host)
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def read_errors_under_traffic(dut):
    """SLVERR and DECERR on map and list words while frames stream"""
    seed = seed_from_env(603)
    width, height, ions, origin = 64, 16, 3, (9, 2)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (20, 80),
                                                   camera_gap=0.1, awready=0.6, result_ready=0.6)
    tb.memory.read_latency = (2, 30)
    x0, y0 = origin
    entries = [(x0 + 5, y0 + 1), (x0 + 6, y0 + 3), (x0 + 7, y0 + 3), (x0 + 8, y0 + 6), (x0 + 9, y0 + 6),
               (x0 + 10, y0 + 9), (x0 + 11, y0 + 12), (x0 + 12, y0 + 14)]
    count = await enable_maps(tb, layout, entries)
    memory = tb.memory

    # Row 0 offset, row 4 gain, row 7 offset's last word, and the list word reached in row 6
    setup = cal_model.CalSetup(OFFSET_BASE, GAIN_BASE, STRIDE, BAD_BASE, count, x0, y0, width, height, 0, 0)
    memory.read_errors[cal_model.row_map_words(OFFSET_BASE, setup, 0)[1]] = SLVERR
    memory.read_errors[cal_model.row_map_words(GAIN_BASE, setup, 4)[0]] = DECERR
    memory.read_errors[cal_model.row_map_words(OFFSET_BASE, setup, 7)[-1]] = SLVERR
    memory.read_errors[BAD_BASE + 16] = SLVERR
    frame = cal_model.CalFrame(setup, memory)
    dut._log.info("rows with a read error: %s", sorted(frame.error_rows))
    bad = effective_bad(memory, x0, y0, width, height, count)
    images = mark_hot(chain_frames(ions, 6, width, height, seed), bad)
    for image in images:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)

    # Count straight from the injected faults as well as through the model
    accepted = await tb.read_ok(REGS.CNT_FRAMES_ACCEPTED)
    errors = await tb.read_ok(REGS.CNT_CAL_ERRORS)
    want = accepted * len(frame.error_rows)
    tb.checker.expect(errors == want, tb.cycle, f"CNT_CAL_ERRORS {errors}, {want} expected")
    status = await tb.read_ok(REGS.IRQ_STATUS)
    tb.checker.expect(status & REGS.IRQ_CAL_ERROR, tb.cycle, f"IRQ_STATUS {status:#x} without CAL_ERROR")
    tb.checker.expect(len(error_events(tb)) == want, tb.cycle,
                      f"{len(error_events(tb))} calibration error events, {want} expected")
    for frame_num, seen in sorted(tb.ions.frames.items()):
        tb.checker.expect(seen.ctx["status"]["cal_error"] == 1, tb.cycle,
                          f"frame {frame_num}: context without cal_error although row 0 failed")
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


async def errors_and_aborts(dut, seed, sequence, per_frame=None, ingest_events=None):
    width, height, ions, origin = 64, 16, 3, (3, 4)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (24, 72),
                                                   camera_gap=0.05)
    tb.memory.read_latency = (2, 20)
    count = await enable_maps(tb, layout, [(origin[0] + 10, origin[1] + 2), (origin[0] + 11, origin[1] + 9)])
    setup = map_setup(origin, width, height, count)
    tb.memory.read_errors[cal_model.row_map_words(OFFSET_BASE, setup, 0)[0]] = SLVERR
    tb.memory.read_errors[cal_model.row_map_words(GAIN_BASE, setup, 9)[2]] = SLVERR
    images = iter(chain_frames(ions, len(sequence), width, height, seed))
    for kind, line, column in sequence:
        beats = frame_beats(next(images))
        if kind == "line_count":
            beats = beats[: line * width]
        elif kind == "sof_mid_line":
            beats = beats[: line * width + column]
        elif kind == "short_line":
            cut = beats[line * width : line * width + column + 1]
            cut[-1] = (cut[-1][0], cut[-1][1], 1)
            beats = beats[: line * width] + cut + beats[(line + 1) * width :]
        elif kind == "sof_and_last":
            beats = [(beats[0][0], 1, 1)] + beats[1:width]
        dut._log.info("queue %s at line %s pixel %s", kind, line, column)
        tb.camera.send(beats)
    await drain(tb, host)
    tb.sync_model()
    want = tb.model.count["CNT_CAL_ERRORS"]
    seen = await tb.read_ok(REGS.CNT_CAL_ERRORS)
    dut._log.info("CNT_CAL_ERRORS %d, model %d", seen, want)
    if per_frame is not None:
        by_frame = [sum(1 for event in error_events(tb) if event & 0xFFFFFFFF == frame)
                    for frame in range(len(sequence))]
        tb.checker.expect(seen == sum(per_frame) and by_frame == per_frame, tb.cycle,
                          f"CNT_CAL_ERRORS {seen}, calibration events by frame {by_frame}, {per_frame} expected")
    if ingest_events is not None:
        causes = [((event >> 32) & 0xF, event & 0xFFFFFFFF) for event in tb.sink.events
                  if event >> 60 == KIND_ERROR and (event >> 32) & 0xF != ERROR_WRITE]
        tb.checker.expect(causes == ingest_events, tb.cycle,
                          f"ingest events (cause, frame) {causes}, {ingest_events} expected")
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def read_errors_and_aborts(dut):
    """Failed rows count only when taken; an abort and the next frame's row-0 error in one cycle"""
    await errors_and_aborts(dut, seed_from_env(612), [
        ("clean", None, None),
        ("line_count", 5, 0),
        ("clean", None, None),
        ("sof_mid_line", 10, 5),
        ("clean", None, None),
        ("short_line", 9, 3),
        ("clean", None, None),
        ("short_line", 4, 7),
        ("clean", None, None),
    ])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sof_with_last_on_failed_row(dut):
    """A tuser pixel with tlast in a frame whose row 0 failed: calibration event, then the short-line event"""
    await errors_and_aborts(dut, seed_from_env(614), [
        ("clean", None, None),
        ("sof_and_last", 0, 0),
        ("clean", None, None),
    ], per_frame=[2, 1, 2], ingest_events=[(ERROR_CAL, 0), (ERROR_CAL, 0), (ERROR_CAL, 1), (ERROR_SHORT, 1),
                                           (ERROR_CAL, 2), (ERROR_CAL, 2)])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sof_with_last_aborting_a_frame(dut):
    """The tuser pixel with tlast cuts a frame short by a line count and by a start in mid-line"""
    await errors_and_aborts(dut, seed_from_env(619), [
        ("clean", None, None),
        ("line_count", 5, 0),
        ("sof_and_last", 0, 0),
        ("sof_mid_line", 3, 5),
        ("sof_and_last", 0, 0),
        ("clean", None, None),
    ], per_frame=[2, 1, 1, 1, 1, 2], ingest_events=[
        (ERROR_CAL, 0), (ERROR_CAL, 0),
        (ERROR_CAL, 1), (ERROR_LINE_COUNT, 1), (ERROR_CAL, 2), (ERROR_SHORT, 2),
        (ERROR_CAL, 3), (ERROR_SOF_MID_LINE, 3), (ERROR_CAL, 4), (ERROR_SHORT, 4),
        (ERROR_CAL, 5), (ERROR_CAL, 5)])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def short_line_on_failed_row(dut):
    """A short line revealed by the first pixel of a failed row, which is not written"""
    await errors_and_aborts(dut, seed_from_env(613), [
        ("clean", None, None),
        ("short_line", 9, 0),
        ("clean", None, None),
    ])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def short_line_first_pixel_counts_nothing(dut):
    """Short lines on the first and second pixel of failed row 9: the first counts no calibration error"""
    await errors_and_aborts(dut, seed_from_env(618), [
        ("clean", None, None),
        ("short_line", 9, 0),
        ("clean", None, None),
        ("short_line", 9, 1),
        ("clean", None, None),
    ], per_frame=[2, 1, 2, 2, 2], ingest_events=[
        (ERROR_CAL, 0), (ERROR_CAL, 0), (ERROR_CAL, 1), (ERROR_SHORT, 1), (ERROR_CAL, 2), (ERROR_CAL, 2),
        (ERROR_CAL, 3), (ERROR_CAL, 3), (ERROR_SHORT, 3), (ERROR_CAL, 4), (ERROR_CAL, 4)])


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def slow_memory_within_bound(dut):
    """512-pixel rows, first beat up to 150 cycles late: tready never low after row 0"""
    seed = seed_from_env(604)
    width, height, ions, origin = 512, 16, 2, (0, 3)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, sensor=(24, 512),
                                                   watchdog_cycles=400_000)
    tb.memory.read_latency = (119, 149)
    entries = [(100, 5), (101, 5), (511, 8), (0, 10), (300, 12)]
    count = await enable_maps(tb, layout, entries)
    bad = effective_bad(tb.memory, *origin, width, height, count)
    images = mark_hot(chain_frames(ions, 3, width, height, seed), bad)
    camera = tb.camera
    for image in images:
        camera.send(frame_beats(image))

    # Start counting once row 0 of the first frame is in
    while len(camera.taken) < width:
        await tb.wait_cycles(8)
    camera.measure = True
    while camera.pending():
        await tb.wait_cycles(32)
    camera.measure = False
    tb.checker.expect(camera.ready_low_cycles == 0, tb.cycle,
                      f"tready low for {camera.ready_low_cycles} cycles after row 0, first in cycle "
                      f"{camera.ready_low_first}")
    dut._log.info("tready low for %d cycles after row 0 of the first frame", camera.ready_low_cycles)
    await drain(tb, host)
    check_read_order(tb, map_setup(origin, width, height, count), len(images))
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def slow_memory_held_ready(dut):
    """arready held for up to 300 cycles, gaps between beats, long latency: slower, never wrong"""
    seed = seed_from_env(605)
    width, height, ions, origin = 64, 16, 3, (14, 7)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (24, 80),
                                                   watchdog_cycles=600_000)
    memory = tb.memory
    memory.read_latency = (50, 300)
    memory.read_gap_probability = 0.4
    memory.arready_probability = 0.7
    memory.arready_hold = (50, 300)
    entries = edge_case_list(np.random.default_rng(seed), *origin, width, height, scattered=4)
    count = await enable_maps(tb, layout, entries)
    bad = effective_bad(memory, *origin, width, height, count)
    images = mark_hot(chain_frames(ions, 4, width, height, seed), bad)
    tb.camera.measure = True
    await send_and_finish(tb, host, monitor, images)
    dut._log.info("tready low for %d cycles in all", tb.camera.ready_low_cycles)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def malformed_with_maps(dut):
    """Every malformed kind with maps and a list on, under camera gaps and backpressure"""
    seed = seed_from_env(606)
    rng = random.Random(seed)
    width, height, ions, origin = 64, 16, 3, (5, 1)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (20, 72),
                                                   camera_gap=0.1, awready=0.5, wready=0.6,
                                                   b_latency=(2, 20), result_ready=0.5)
    tb.memory.read_latency = (10, 60)
    tb.memory.arready_probability = 0.5
    entries = edge_case_list(np.random.default_rng(seed), *origin, width, height, scattered=6)
    count = await enable_maps(tb, layout, entries)
    bad = effective_bad(tb.memory, *origin, width, height, count)
    images = mark_hot(chain_frames(ions, 14, width, height, seed), bad)
    tb.camera.send(frame_beats(images[0]))
    kinds = ["short_line", "long_line", "missing_start", "sof_mid_line", "line_count", "extra_line"]
    rng.shuffle(kinds)
    for index, kind in enumerate(kinds):
        beats, where = malformed_beats(images[1 + 2 * index], kind, rng)
        dut._log.info("queue %s at line %d pixel %d, then a clean frame", kind, *where)
        tb.camera.send(beats)
        tb.camera.send(frame_beats(images[2 + 2 * index]))
    await drain(tb, host)
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


async def commit_origin_at_abort(dut, seed, abort_kind):
    width, height, ions = 64, 16, 3
    first, second = (4, 2), (23, 40)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, first, sensor=(64, 128))
    rng = random.Random(seed)
    count = await enable_maps(tb, layout, [(first[0] + 10, first[1] + 0), (second[0] + 3, second[1] + 0),
                                           (second[0] + 4, second[1] + 0), (second[0] + 30, second[1] + 1)])
    images = chain_frames(ions, 4, width, height, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)

    # Commit the new origin while the last row of the next frame arrives
    if abort_kind == "line_count":
        beats = frame_beats(images[1])[: (height - 1) * width]
        cut_at = len(beats)
    elif abort_kind == "sof_mid_line":
        beats = frame_beats(images[1])[: (height - 1) * width + 20]
        cut_at = len(beats)
    else:
        beats = frame_beats(images[1])
        cut_at = None
    await tb.write(REGS.SH_WIN_ORIGIN, origin_word(*second), expect_error=False)
    start = len(tb.camera.taken)
    tb.camera.send(beats)
    tb.camera.send(frame_beats(images[2]))
    tb.camera.send(frame_beats(images[3]))
    last_row = height - 2 if cut_at is not None else height - 1
    target = last_row * width + rng.randrange(width // 2)
    while len(tb.camera.taken) - start < target:
        await tb.wait_cycles(1)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    dut._log.info("cycle %d: commit of origin %s, %s, frame cut at beat %s", tb.cycle, second, abort_kind, cut_at)
    await drain(tb, host)
    tb.sync_model()
    active = await tb.read_ok(REGS.ACT_WIN_ORIGIN)
    tb.checker.expect(active == origin_word(*second), tb.cycle, f"ACT_WIN_ORIGIN {active:#x}")
    for frame_num, seen in sorted(tb.ions.frames.items()):
        x0 = seen.ctx["cfg"]["win_x0"]
        dut._log.info("frame %d: context origin (%d, %d)", frame_num, x0, seen.ctx["cfg"]["win_y0"])
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def commit_origin_taken_at_abort(dut):
    """A new origin committed in the last row and taken at a line-count abort"""
    await commit_origin_at_abort(dut, seed_from_env(607), "line_count")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def commit_origin_taken_at_mid_line_start(dut):
    """A new origin committed in the last row and taken at a start in mid-line"""
    await commit_origin_at_abort(dut, seed_from_env(608), "sof_mid_line")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def commit_origin_in_last_row(dut):
    """A new origin committed in the last row of a frame that completes"""
    await commit_origin_at_abort(dut, seed_from_env(609), "none")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_with_reads_outstanding(dut):
    """Reset while read bursts are outstanding, a pixel and an APB read in the first cycle after it,
    and two read beats with no read behind them, which must be dropped"""
    seed = seed_from_env(610)
    width, height, ions, origin = 64, 16, 3, (2, 1)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (20, 72))
    memory = tb.memory
    memory.read_latency = (200, 400)
    entries = [(origin[0] + 8, origin[1] + 2), (origin[0] + 9, origin[1] + 2)]
    await enable_maps(tb, layout, entries)
    images = chain_frames(ions, 4, width, height, seed)
    tb.camera.send(frame_beats(images[0]))
    for _ in range(4000):
        if len(memory.reads) >= 2 and tb.camera.pending() < width * height // 2:
            break
        await tb.wait_cycles(1)
    outstanding = len(memory.reads)
    tb.checker.expect(outstanding >= 1, tb.cycle, "no read outstanding when the reset came")

    # Reset, then offer a pixel and a read of ID in the first cycle after rst_n rises
    host.stop()
    await tb.assert_reset()
    tb.camera.flush()
    memory.reads_expected = False
    await tb.wait_cycles(3)
    old_model = tb.renew_model()
    host.after_reset()
    monitor.compare(tb, old_model, label="codes before reset")
    monitor.restart()
    host.records.clear()
    tb.sink.events.clear()
    tb.model.cal_memory = memory
    read = tb.apb.submit(ApbTransfer(REGS.CAL_OFFSET_BASE, False))
    first_beat = len(tb.camera.taken)
    tb.camera.send(frame_beats(images[1]))
    await RisingEdge(tb.dut.clk)
    await Timer(0.5, unit="ns")
    tb.rst_n.set(1)
    rise = tb.cycle
    dut._log.info("cycle %d: reset with %d read bursts outstanding released", rise, outstanding)
    await read.done.wait()
    end = None if read.end_cycle is None else read.end_cycle - rise
    tb.checker.expect(end == RESET_QUIET_CYCLES + 2 and read.rdata == 0 and read.slverr == 0, tb.cycle,
                      f"CAL_OFFSET_BASE read after reset: {read.rdata} in cycle {end}")
    memory.stale_beats = 2
    while tb.camera.pending():
        await tb.wait_cycles(16)
    first = tb.camera.taken_cycles[first_beat] - rise
    tb.checker.expect(first == RESET_QUIET_CYCLES + 2, tb.cycle, f"first pixel after reset taken in cycle {first}")
    await tb.wait_cycles(500)
    tb.checker.expect(not memory.unexpected_reads, tb.cycle, "read channel active after reset with MAP_ENABLE 0")
    tb.checker.expect(memory.stale_beats == 0, tb.cycle, f"{memory.stale_beats} stale read beats never taken")

    # Configure again with maps on, then run clean frames
    await tb.configure(width, height, ions, ring_slots=tb.ring_slots, cal_offset=SCENE_SETUP["cal_offset"],
                       extra=SCENE_REGISTERS + ((REGS.SH_WIN_ORIGIN, origin_word(*origin)),))
    host.start()
    memory.read_latency = (1, 40)
    await enable_maps(tb, layout, entries)
    await send_and_finish(tb, host, monitor, images[2:])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def cal_registers_top(dut):
    """Calibration address registers over APB: reset values, read-back, refused values"""
    seed = seed_from_env(611)
    rng = random.Random(seed)
    tb = PxtTb(dut, seed)
    tb.require_model()
    await tb.start()
    names = ("CAL_CTRL", "CAL_OFFSET", "CAL_GAIN", "CAL_OFFSET_BASE", "CAL_GAIN_BASE", "CAL_STRIDE",
             "CAL_BAD_BASE", "CAL_BAD_COUNT")
    for name in names:
        value = await tb.read_ok(getattr(REGS, name))
        want, _ = tb.model.read(getattr(REGS, name))
        tb.checker.expect(value == want, tb.cycle, f"{name} = {value:#x} after reset, {want:#x} expected")
    for _ in range(80):
        name = rng.choice(names[3:])
        value = rng.getrandbits(32)
        if rng.random() < 0.5:
            value &= ~7
        strobe = 0xF if rng.random() < 0.85 else rng.randrange(15)
        await tb.write(getattr(REGS, name), value, strobe=strobe)
        got = await tb.read_ok(getattr(REGS, name))
        want, _ = tb.model.read(getattr(REGS, name))
        tb.checker.expect(got == want, tb.cycle, f"{name} = {got:#x} after writing {value:#x}, {want:#x} expected")
    tb.checker.expect(not tb.memory.unexpected_reads, tb.cycle, "reads with MAP_ENABLE 0")
    tb.report_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def map_enable_toggled_mid_frame(dut):
    """MAP_ENABLE cleared and set again while frames arrive: each frame keeps the choice made at its start"""
    seed = seed_from_env(615)
    width, height, ions, origin = 64, 16, 3, (6, 3)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (20, 72))
    tb.memory.read_latency = (2, 30)
    count = await enable_maps(tb, layout, [(origin[0] + 12, origin[1] + 5), (origin[0] + 13, origin[1] + 5)])
    bad = effective_bad(tb.memory, *origin, width, height, count)
    images = mark_hot(chain_frames(ions, 6, width, height, seed), bad)
    camera = tb.camera
    for index, image in enumerate(images):
        start = len(camera.taken)
        camera.send(frame_beats(image))
        while len(camera.taken) - start < width * height // 2:
            await tb.wait_cycles(4)
        value = 0 if index % 2 == 0 else REGS.CAL_CTRL_MAP_ENABLE
        await tb.write(REGS.CAL_CTRL, value, expect_error=False)
        dut._log.info("cycle %d: MAP_ENABLE %d in the middle of frame %d", tb.cycle, value, index)
    await drain(tb, host)
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def map_base_change_with_commit(dut):
    """New map bases while idle with maps on, followed by a commit: the next frame reads the new maps"""
    seed = seed_from_env(616)
    width, height, ions, origin = 64, 16, 3, (2, 2)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (20, 72))
    tb.memory.read_latency = (2, 30)
    await enable_maps(tb, layout)
    images = chain_frames(ions, 4, width, height, seed)
    for image in images[:2]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)

    # A second pair of maps, far from the first, takes over after the commit
    other = CalLayout(np.random.default_rng(seed + 1), 20, 72, offsets=(60, 140), gains=(0x0800, 0x1800))
    shift = 0x0100_0000
    cal_model.write_map(tb.memory, OFFSET_BASE + shift, STRIDE, other.offsets)
    cal_model.write_map(tb.memory, GAIN_BASE + shift, STRIDE, other.gains)
    await tb.write(REGS.CAL_OFFSET_BASE, OFFSET_BASE + shift, expect_error=False)
    await tb.write(REGS.CAL_GAIN_BASE, GAIN_BASE + shift, expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0)
    dut._log.info("cycle %d: map bases moved by %#x and committed", tb.cycle, shift)
    for image in images[2:]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


def sensor_code(layout, origin, raw, x, y):
    """Map calibration of one window pixel, from the layout in host memory."""
    sensor_x, sensor_y = origin[0] + x, origin[1] + y
    offset, gain = layout.offsets[sensor_y, sensor_x], layout.gains[sensor_y, sensor_x]
    return int(cal_model.convert_pixels([raw], [offset], [gain])[0])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def abort_in_bad_pixel_replacement(dut):
    """A bad pixel right before a short line and before a start in mid-line takes its left neighbour alone"""
    seed = seed_from_env(617)
    width, height, ions, origin = 64, 16, 3, (3, 4)
    tb, host, monitor, layout = await cal_bring_up(dut, seed, width, height, ions, origin, (24, 72))
    tb.memory.read_latency = (2, 20)
    cases = ((5, 20), (7, 32))
    count = await enable_maps(tb, layout, [(origin[0] + x, origin[1] + y) for y, x in cases])

    # Saturate the left neighbour of each bad pixel and keep the bad pixel itself unflagged
    images = chain_frames(ions, 5, width, height, seed)
    for image in images:
        for y, x in cases:
            image[y, x - 1] = SATURATED
            image[y, x] = 300
            image[y, x + 1] = 250

    # Send a clean frame, a short line on the pixel after (20, 5), a clean frame, a start on the pixel
    # after (32, 7), and a clean frame
    short = frame_beats(images[1])
    cut = 5 * width + 21
    short = short[:cut] + [(short[cut][0], 0, 1)] + short[cut + 1:]
    mid = frame_beats(images[3])[: 7 * width + 33]
    for beats in (frame_beats(images[0]), short, frame_beats(images[2]), mid, frame_beats(images[4])):
        tb.camera.send(beats)
    await drain(tb, host)

    # Flagged codes counted from the stimulus: two saturated neighbours a whole frame,
    # and a bad pixel whose right neighbours were cut off copies its saturated left one
    flagged = await tb.read_ok(REGS.CNT_FLAGGED_PIXELS)
    want = 3 * 2 + 2 + 3
    dut._log.info("CNT_FLAGGED_PIXELS %d, %d expected", flagged, want)
    tb.checker.expect(flagged == want, tb.cycle, f"CNT_FLAGGED_PIXELS {flagged}, {want} expected")
    tb.checker.expect(len(monitor.aborted) == 2, tb.cycle, f"{len(monitor.aborted)} aborted frames written")
    left_only = 0x7FFF
    both = (0x7FFF + sensor_code(layout, origin, 250, 21, 5) + 1) >> 1
    expected = [{(5, 19): 0x7FFF, (5, 20): left_only}, {(5, 20): both, (7, 31): 0x7FFF, (7, 32): left_only}]
    for number, (pixels, want_codes) in enumerate(zip(monitor.aborted, expected)):
        last = max(pixels)
        tb.checker.expect(last == max(want_codes), tb.cycle, f"aborted frame {number}: last pixel written {last}")
        for (y, x), code in want_codes.items():
            seen = pixels.get((y, x))
            tb.checker.expect(seen == code, tb.cycle, f"aborted frame {number}: pixel ({x}, {y}) code "
                                                      f"{seen if seen is None else hex(seen)}, {code:#06x} expected")
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)
