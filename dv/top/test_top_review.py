"""Directed tests for the design-review cases"""

import itertools

import cocotb
from cocotb.triggers import RisingEdge, Timer

from env.apb import ApbTransfer
from env.axi_mem import OKAY, SLVERR
from env.camera import frame_beats
from env.flow import bring_up, drain, finish, wait_camera
from env.regs import REGS
from env.scene import SCENE_REGISTERS, SCENE_SETUP, chain_frames
from env.scoreboard import (
    KIND_ERROR,
    KIND_FRAME_DONE,
    KIND_ION_LOST,
    check_events_held,
    compare_events_exact,
)
from env.tb import RESET_QUIET_CYCLES, seed_from_env
from review_util import (
    check_before_reset,
    fail_one_burst,
    log_events,
    model_frame_beats,
    model_malformed_beats,
    pulse_reset_edges,
    pxt_model,
    read_registers,
    stall_cycles,
    start_cycles,
    trace_ports,
    vanishing_chain,
)

# One coast limit for every species
EVERY_SPECIES = 0x01010101

ABORT_COUNTERS = ("CNT_ABORT_SHORT_LINE", "CNT_ABORT_LONG_LINE", "CNT_ABORT_MISSING_START",
                  "CNT_ABORT_SOF_MID_LINE", "CNT_ABORT_LINE_COUNT")


def window_word(width, height):
    return width << REGS.WIN_WIDTH_SHIFT | height << REGS.WIN_HEIGHT_SHIFT


def error_events(events):
    return [((event >> 32) & 0xF, event & 0xFFFFFFFF) for event in events if event >> 60 == KIND_ERROR]


def record_frames(host):
    return [frame for _, frame, _ in host.records]


async def expect_counters(tb, wanted):
    values = await read_registers(tb, wanted)
    for name, want in wanted.items():
        tb.checker.expect(values[name] == want, tb.cycle, f"{name} = {values[name]}, expected {want}")
    return values


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def height_change_taken_at_abort(dut):
    """HEIGHT 32 to 16 committed in a frame that the next start aborts (review row 13)"""
    seed = seed_from_env(1401)
    width, ions = 64, 4
    tb, host = await bring_up(dut, seed, width, 32, ions)
    tall = chain_frames(ions, 2, width, 32, seed)
    short = chain_frames(ions, 6, width, 16, seed + 1)

    # Send two frames on the active height
    for image in tall:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    dut._log.info("cycle %d: two 32-line frames done", tb.cycle)

    # Switch the camera to 16 lines, so the block still waits for lines 16 to 31
    tb.camera.send(frame_beats(short[0]))
    await wait_camera(tb)
    status = await tb.read_ok(REGS.STATUS)
    tb.checker.expect(status & REGS.STATUS_FRAME_ACTIVE, tb.cycle, f"STATUS {status:#x}: no frame in progress")

    # Commit HEIGHT 16 while that frame is in progress
    await tb.write(REGS.SH_WIN_SIZE, window_word(width, 16), expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    status = await tb.read_ok(REGS.STATUS)
    active = await tb.read_ok(REGS.ACT_WIN_SIZE)
    dut._log.info("cycle %d: commit written, STATUS %#x, ACT_WIN_SIZE %#x", tb.cycle, status, active)
    pending = REGS.STATUS_COMMIT_PENDING | REGS.STATUS_FRAME_ACTIVE
    tb.checker.expect(status & pending == pending, tb.cycle, f"STATUS {status:#x}, commit and frame expected")
    tb.checker.expect(active == window_word(width, 32), tb.cycle, f"ACT_WIN_SIZE {active:#x} before the boundary")

    # Send five more 16-line frames; the first start aborts and starts its own frame
    first = len(tb.camera.taken)
    for image in short[1:]:
        tb.camera.send(frame_beats(image))
    await wait_camera(tb)
    cycles = tb.camera.taken_cycles
    capture_gap = cycles[first + 1] - cycles[first] - 1
    stalls = stall_cycles(tb, first)
    dut._log.info("cycle %d: aborting start taken at cycle %d, next pixel %d cycles later; %d stall cycles over "
                  "five frames", tb.cycle, cycles[first], capture_gap + 1, stalls)
    tb.checker.expect(capture_gap == 1, tb.cycle,
                      f"tready low for {capture_gap} cycles after the aborting start, the capture cycle only expected")

    accepted, records, overflow = await drain(tb, host)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)
    active = await tb.read_ok(REGS.ACT_WIN_SIZE)
    tb.checker.expect(active == window_word(width, 16), tb.cycle, f"ACT_WIN_SIZE {active:#x} after the abort")
    wanted = {name: 0 for name in ABORT_COUNTERS}
    wanted.update(CNT_ABORT_LINE_COUNT=1, CNT_FRAMES_SEEN=8, CNT_FRAMES_ACCEPTED=7, CNT_RECORDS=7)
    await expect_counters(tb, wanted)
    await host.collect()
    frames_seen = record_frames(host)
    tb.checker.expect(frames_seen == [0, 1, 3, 4, 5, 6, 7], tb.cycle, f"records of frames {frames_seen}")
    errors = error_events(tb.sink.events)
    tb.checker.expect(errors == [(pxt_model.ERR_LINE_COUNT, 2)], tb.cycle, f"error events (cause, frame) {errors}")
    await finish(tb, host)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def abort_mid_frame_then_two_frames(dut):
    """Short line at row 47 while the detector waits for it, then two frames back to back (review row 2)"""
    seed = seed_from_env(1402)
    width, height, ions = 128, 64, 6
    tb, host = await bring_up(dut, seed, width, height, ions, awready=0.7, wready=0.8, b_latency=(0, 10),
                              result_ready=0.8, watchdog_cycles=200_000)
    images = chain_frames(ions, 7, width, height, seed)

    # Send a clean frame, one cut at row 47 and two clean frames, with no gaps
    tb.camera.send(model_frame_beats(images[0]))
    tb.camera.send(model_malformed_beats(images[1], "short_line", line=47, column=60))
    tb.camera.send(model_frame_beats(images[2]))
    tb.camera.send(model_frame_beats(images[3]))
    await wait_camera(tb)
    stalls = stall_cycles(tb, 0)
    starts = start_cycles(tb)
    dut._log.info("cycle %d: starts taken at cycles %s, %d stall cycles", tb.cycle, starts, stalls)
    tb.checker.expect(stalls == 0, tb.cycle, f"tready low for {stalls} cycles with a bank free")
    accepted, records, overflow = await drain(tb, host, limit=40_000)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)
    await host.collect()
    tb.checker.expect(record_frames(host) == [0, 2, 3], tb.cycle, f"records of frames {record_frames(host)}")
    await expect_counters(tb, {"CNT_ABORT_SHORT_LINE": 1, "CNT_FRAMES_ACCEPTED": 3})

    # Repeat with the abort on the first pixel, which carries tuser and tlast
    first = len(tb.camera.taken)
    tb.camera.send(model_malformed_beats(images[4], "short_line", line=0, column=0))
    tb.camera.send(model_frame_beats(images[5]))
    tb.camera.send(model_frame_beats(images[6]))
    await wait_camera(tb)
    stalls = stall_cycles(tb, first)
    dut._log.info("cycle %d: abort on the first pixel, then two frames; %d stall cycles", tb.cycle, stalls)
    tb.checker.expect(stalls == 0, tb.cycle, f"tready low for {stalls} cycles with a bank free")
    await drain(tb, host, limit=40_000)
    await host.collect()
    tb.checker.expect(record_frames(host) == [0, 2, 3, 5, 6], tb.cycle, f"records of frames {record_frames(host)}")
    await expect_counters(tb, {"CNT_ABORT_SHORT_LINE": 2, "CNT_FRAMES_ACCEPTED": 5})
    errors = error_events(tb.sink.events)
    tb.checker.expect(errors == [(pxt_model.ERR_SHORT_LINE, 1), (pxt_model.ERR_SHORT_LINE, 4)], tb.cycle,
                      f"error events (cause, frame) {errors}")
    await finish(tb, host)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def write_error_on_one_burst(dut):
    """SLVERR on the second burst of a four-burst record (review row 4)"""
    seed = seed_from_env(1403)
    width, height, ions = 128, 32, 16
    tb, host = await bring_up(dut, seed, width, height, ions, ring_slots=8, awready=0.7, wready=0.7,
                              b_latency=(2, 16), result_ready=0.8)
    images = chain_frames(ions, 4, width, height, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)

    # Fail the second 128-byte burst of the next record only
    head = await tb.read_ok(REGS.RING_HEAD)
    slot_base = tb.ring_base + head * REGS.RING_SLOT_BYTES
    tb.sync_model()
    tb.model.fail_record_writes(1)
    failed = cocotb.start_soon(fail_one_burst(tb, slot_base + 128, slot_base + 256, SLVERR))
    dut._log.info("cycle %d: RING_HEAD %d, the burst at %#x will be answered SLVERR", tb.cycle, head, slot_base + 128)

    # Send three frames back to back; the last two must land in slots head and head + 1
    for image in images[1:]:
        tb.camera.send(frame_beats(image))
    accepted, records, overflow = await drain(tb, host)
    burst = await failed
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)

    slot_bursts = [(item.addr - slot_base, item.len + 1, item.resp) for item in tb.memory.bursts
                   if slot_base <= item.addr < slot_base + REGS.RING_SLOT_BYTES]
    dut._log.info("bursts into slot %d (offset, beats, response): %s", head, slot_bursts)
    # A record is 6 + 3N words (16 ions: 54), written in bursts of at most 16 beats
    words = 6 + 3 * ions
    bursts = [(offset, min(16, words - offset // 8)) for offset in range(0, 8 * words, 128)]
    want_bursts = [(offset, beats, SLVERR if offset == 128 else OKAY) for offset, beats in bursts]
    want_bursts += [(offset, beats, OKAY) for offset, beats in bursts]
    tb.checker.expect(slot_bursts == want_bursts, tb.cycle, f"bursts into slot {head}: {slot_bursts}")
    tb.checker.expect(burst.resp == SLVERR, tb.cycle, "the armed burst was not failed")
    await expect_counters(tb, {"CNT_WRITE_ERRORS": 1, "CNT_RECORD_OVERFLOW": 1, "CNT_RECORDS": 3,
                               "CNT_FRAMES_ACCEPTED": 4})
    status = await tb.read_ok(REGS.IRQ_STATUS)
    both = REGS.IRQ_WRITE_ERROR | REGS.IRQ_OVERFLOW
    tb.checker.expect(status & both == both, tb.cycle, f"IRQ_STATUS {status:#x} after a write error")
    published = [(slot, frame) for slot, frame, _ in host.records]
    tb.checker.expect(published == [(head - 1, 0), (head, 2), (head + 1, 3)], tb.cycle,
                      f"published (slot, frame) {published}")
    errors = error_events(tb.sink.events)
    tb.checker.expect(errors == [(pxt_model.ERR_WRITE, 1)], tb.cycle, f"error events (cause, frame) {errors}")
    log_events(tb, tb.sink.events)
    await finish(tb, host)


async def release_beats(tb, count):
    """Let the sequencer take at least count beats, then hold again; returns the number taken."""
    before = len(tb.sink.events)
    tb.sink.release()
    waited = 0
    while len(tb.sink.events) < before + count:
        await tb.wait_cycles(1)
        waited += 1
        assert waited < 2000, f"only {len(tb.sink.events) - before} of {count} events offered"
    tb.sink.hold()
    await tb.wait_cycles(4)
    return len(tb.sink.events) - before


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def result_stream_held_across_events(dut):
    """Ions lost and records done while the result stream is held (review rows 3 and 16)"""
    seed = seed_from_env(1404)
    width, height, ions = 128, 24, 6
    tb, host = await bring_up(dut, seed, width, height, ions, extra=((REGS.TRACK_COAST, EVERY_SPECIES),))
    images = vanishing_chain(ions, 18, width, height, seed, {1: 9, 3: 12, 4: 12})
    tb.sink.hold()

    # Run each unit to idle, so the model raises events in the block's order
    plan = [("clean", n) for n in range(8)]
    plan += [("short_line", 8), ("clean", 9), ("clean", 10), ("release", 3), ("clean", 11), ("long_line", 12),
             ("clean", 13), ("missing_start", 14), ("release", 1), ("clean", 15)]
    taken_before = {}
    for step, argument in plan:
        if step == "release":
            tb.sync_model()
            raised = len(tb.model.events())
            taken = await release_beats(tb, argument)
            taken_before[raised] = taken_before.get(raised, 0) + taken
            dut._log.info("cycle %d: sequencer took %d beats after %d raised events", tb.cycle, taken, raised)
            continue
        if step != "clean":
            tb.camera.send(model_malformed_beats(images[argument], step, line=3, column=7))
        tb.camera.send(model_frame_beats(images[argument]))
        await drain(tb, host)
        tb.sync_model()
        dut._log.info("cycle %d: %s frame from image %d done, %d events raised, %d taken", tb.cycle, step, argument,
                      len(tb.model.events()), len(tb.sink.events))

    # Predict the beats for this drain schedule
    raised = tb.model.events()
    schedule = [taken_before.get(index, 0) for index in range(len(raised))]
    expected, dropped = pxt_model.scheduled_events(raised, schedule)
    merged_lost = [event for event in expected if event >> 60 == KIND_ION_LOST and (event >> 56) & 0xF >= 2]
    tb.checker.expect(merged_lost and dropped > 0, tb.cycle,
                      f"the scene did not merge ion-lost events ({len(merged_lost)}) or drop frame-done "
                      f"events ({dropped}): the test missed its point")

    # Release the stream and collect every held event
    tb.sink.release()
    tb.sink.ready_probability = 1.0
    await tb.wait_cycles(300)
    held_count = len(tb.sink.events)
    log_events(tb, tb.sink.events)
    compare_events_exact(tb, tb.sink.events, expected)
    counters = await read_registers(tb, ["CNT_EVENTS_DROPPED", "CNT_IONS_LOST", "CNT_RECORDS", "IRQ_STATUS"] +
                                    list(ABORT_COUNTERS))
    tb.checker.expect(counters["CNT_EVENTS_DROPPED"] == dropped, tb.cycle,
                      f"CNT_EVENTS_DROPPED {counters['CNT_EVENTS_DROPPED']}, expected {dropped}")
    tb.checker.expect(counters["IRQ_STATUS"] & REGS.IRQ_EVENT_DROPPED, tb.cycle,
                      f"IRQ_STATUS {counters['IRQ_STATUS']:#x} without EVENT_DROPPED")

    # Check that merged counts add up, apart from the model
    def total(kind):
        return sum(max((event >> 56) & 0xF, 1) for event in tb.sink.events if event >> 60 == kind)

    aborts = sum(counters[name] for name in ABORT_COUNTERS)
    done = sum(1 for event in tb.sink.events if event >> 60 == KIND_FRAME_DONE)
    tb.checker.expect(total(KIND_ION_LOST) == counters["CNT_IONS_LOST"], tb.cycle,
                      f"ion-lost messages stand for {total(KIND_ION_LOST)}, CNT_IONS_LOST {counters['CNT_IONS_LOST']}")
    tb.checker.expect(total(KIND_ERROR) == aborts, tb.cycle,
                      f"error messages stand for {total(KIND_ERROR)}, {aborts} aborts counted")
    tb.checker.expect(done + counters["CNT_EVENTS_DROPPED"] == counters["CNT_RECORDS"], tb.cycle,
                      f"{done} frame-done events and {counters['CNT_EVENTS_DROPPED']} dropped for "
                      f"{counters['CNT_RECORDS']} records")
    check_events_held(tb, tb.sink.events, raised, counters["CNT_EVENTS_DROPPED"])

    # Send two more frames on a free stream
    for number in (16, 17):
        tb.camera.send(model_frame_beats(images[number]))
        await drain(tb, host)
    tb.sync_model()
    later = tb.model.events()[len(raised):]
    dut._log.info("cycle %d: %d events after the hold, model %d", tb.cycle, len(tb.sink.events) - held_count,
                  len(later))
    compare_events_exact(tb, tb.sink.events[held_count:], later)
    await finish(tb, host, events="held")


async def run_back_to_back(tb, images, width, height):
    """Send frames with no gaps; return the cycles between starts and the stall cycles."""
    first = len(tb.camera.taken)
    beats = []
    for image in images:
        beats += frame_beats(image)
    tb.camera.send(beats)
    await wait_camera(tb)
    starts = start_cycles(tb, first)
    periods = [later - earlier for earlier, later in itertools.pairwise(starts)]
    stalls = stall_cycles(tb, first)
    last = tb.camera.taken_cycles[-1] - starts[-1] + 1
    tb.log.info("cycle %d: %d frames of %dx%d, cycles per frame %s, last frame %d cycles, %d stall cycles",
                tb.cycle, len(images), width, height, periods, last, stalls)
    tb.checker.expect(stalls == 0, tb.cycle, f"{width}x{height}: tready low for {stalls} cycles after the first start")
    tb.checker.expect(all(period == width * height for period in periods), tb.cycle,
                      f"{width}x{height}: cycles per frame {periods}, {width * height} expected")
    return periods, stalls


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def back_to_back_no_blanking(dut):
    """128x32 and 512x64 frames without blanking: tready stays high (review row 1)"""
    seed = seed_from_env(1405)
    ions = 8
    tb, host = await bring_up(dut, seed, 128, 32, ions, awready=0.8, wready=0.8, b_latency=(0, 8),
                              result_ready=0.8, watchdog_cycles=400_000)
    await run_back_to_back(tb, chain_frames(ions, 8, 128, 32, seed), 128, 32)
    await drain(tb, host)

    # Commit the largest window while idle, then send three frames of it
    await tb.write(REGS.SH_WIN_SIZE, window_word(512, 64), expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0)
    await run_back_to_back(tb, chain_frames(ions, 3, 512, 64, seed + 1), 512, 64)
    accepted, records, overflow = await drain(tb, host, limit=100_000)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)
    tb.checker.expect((accepted, overflow) == (11, 0), tb.cycle, f"{accepted} accepted, {overflow} overflows")
    await finish(tb, host)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def reset_after_reset_then_id_read(dut):
    """Reset asserted in the first cycle after a reset, then an ID read and a pixel at once"""
    seed = seed_from_env(1406)
    width, height, ions = 64, 16, 3
    tb, host = await bring_up(dut, seed, width, height, ions, b_latency=(10, 30))
    images = chain_frames(ions, 6, width, height, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)

    # Reset in the middle of a frame
    tb.camera.send(frame_beats(images[1]))
    while len(tb.camera.taken) < width * height + width * height // 2:
        await tb.wait_cycles(1)
    host.stop()
    await tb.assert_reset()
    tb.camera.flush()
    await tb.wait_cycles(3)
    old_model = tb.renew_model()
    host.after_reset()
    check_before_reset(tb, host, old_model)

    # Release, and pull rst_n low again in the first cycle after
    first_rise = await pulse_reset_edges(tb, 3)
    await RisingEdge(dut.clk)
    await tb.assert_reset(offset_ns=0.5)
    tb.camera.flush()
    again = tb.cycle
    dut._log.info("cycle %d: rst_n released after cycle %d and pulled low again", again, first_rise)
    tb.checker.expect(again == first_rise + 1, tb.cycle, f"second reset at cycle {again}, first rise {first_rise}")

    # Offer an ID read and a pixel from the cycle in which rst_n rises again
    read = tb.apb.submit(ApbTransfer(REGS.ID, False))
    first_beat = len(tb.camera.taken)
    tb.camera.send(frame_beats(images[2]))
    traced = ("rst_n", "psel", "penable", "pready", "s_axis_pix_tvalid", "s_axis_pix_tready")
    cocotb.start_soon(trace_ports(tb, traced, 6))
    await RisingEdge(dut.clk)
    await Timer(0.5, unit="ns")
    tb.rst_n.set(1)
    rise = tb.cycle
    dut._log.info("cycle %d: rst_n released with an ID read and a pixel offered", rise)
    await read.done.wait()
    while len(tb.camera.taken) <= first_beat:
        await tb.wait_cycles(1)
    # The registers leave reset in cycle 3 and take the waiting read as a late
    # setup; the pixel port opens in cycle 4
    fourth = rise + RESET_QUIET_CYCLES + 2
    taken_at = tb.camera.taken_cycles[first_beat]
    dut._log.info("cycle %d: ID read done at cycle %s with %s, first pixel taken at cycle %d", tb.cycle,
                  read.end_cycle, read.rdata, taken_at)
    tb.checker.expect(not read.aborted and read.end_cycle == fourth, tb.cycle,
                      f"ID read ended at cycle {read.end_cycle}, expected {fourth}, the fourth edge after rst_n rose")
    tb.checker.expect(read.rdata == REGS.ID_VALUE and read.slverr == 0, tb.cycle,
                      f"ID read {read.rdata} pslverr {read.slverr}")
    tb.checker.expect(taken_at == fourth, tb.cycle,
                      f"first pixel taken at cycle {taken_at}, expected {fourth}, the fourth edge after rst_n rose")

    # Check reset values, then run frames once the disabled frame has passed
    await wait_camera(tb)
    for name in ("CTRL", "STATUS", "IRQ_STATUS", "ACT_WIN_SIZE", "RING_SLOTS", "RING_HEAD", "CNT_FRAMES_SEEN",
                 "CNT_RECORDS", "CNT_ABORT_MISSING_START"):
        value = await tb.read_ok(getattr(REGS, name))
        want, _ = tb.model.read(getattr(REGS, name))
        tb.checker.expect(value == want, tb.cycle, f"{name} = {value} after reset, model {want}")
    await tb.configure(width, height, ions, ring_slots=tb.ring_slots, cal_offset=SCENE_SETUP["cal_offset"],
                       extra=SCENE_REGISTERS)
    host.start()
    for image in images[3:]:
        tb.camera.send(frame_beats(image))
    accepted, records, _ = await drain(tb, host)
    dut._log.info("cycle %d: after the resets %d accepted, %d records", tb.cycle, accepted, records)
    tb.checker.expect(accepted == 3, tb.cycle, f"{accepted} frames accepted after the resets, 3 sent")
    await finish(tb, host)
