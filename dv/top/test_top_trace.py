"""Shadow-field extremes, a full commit in flight and resets"""

import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

import cal_model
from cal_setup import (BAD_BASE, GAIN_BASE, OFFSET_BASE, CalLayout, attach, check_read_order, enable_maps, log_reads,
                       mark_hot)
from env.apb import ApbTransfer
from env.camera import COUNTER, MALFORMED_KINDS, frame_beats, malformed_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import chain_frames, frames, scene, species_psf_word
from env.tb import RESET_QUIET_CYCLES, mode_word, seed_from_env, template_address, tmpl_word
from test_top_reset import HEIGHT as RESET_HEIGHT
from test_top_reset import IONS as RESET_IONS
from test_top_reset import WIDTH as RESET_WIDTH
from test_top_reset import finish_after_reset, reset_then_access

# One coast limit for every species
EVERY_SPECIES = 0x01010101

MAP_STRIDE = 2048


def window_word(width, height):
    return (width << REGS.WIN_WIDTH_SHIFT) | (height << REGS.WIN_HEIGHT_SHIFT)


def origin_word(x0, y0):
    return x0 << REGS.WIN_X0_SHIFT | y0 << REGS.WIN_Y0_SHIFT


def record_fields(host):
    """(ION_COUNT, mode, tracks cleared, word count) of every record collected."""
    return [((words[0] >> 32) & 0xFF, (words[0] >> 56) & 3, (words[1] >> 4) & 1, len(words))
            for _, _, words in host.records]


def row_frames(count, width, height, ions, row, seed):
    """Frames of a chain spread over the whole width on one row near the bottom."""
    rng = np.random.default_rng(seed)
    x = np.linspace(10.0, width - 10.0, ions) + rng.normal(0.0, 0.2, ions)
    y = np.full(ions, float(row)) + rng.normal(0.0, 0.2, ions)
    photons = rng.uniform(1500.0, 5000.0, ions)
    background = float(rng.uniform(2.0, 20.0))
    sigma = float(rng.uniform(1.2, 2.0))
    images = []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.05, ions), y=y + rng.normal(0.0, 0.05, ions),
                             photons=photons, sigma=sigma, background=background)
        images.append(frames.render(truth, height, width, rng))
    return images


async def send_and_drain(tb, host, images):
    for image in images:
        tb.camera.send(frame_beats(image))
    await drain(tb, host, limit=200_000)


async def wait_beats(tb, count):
    while len(tb.camera.taken) < count:
        await tb.wait_cycles(1)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def smallest_window_one_ion(dut):
    """WIDTH 16, HEIGHT 8 and ION_COUNT 1: every 9x9 template window is clipped"""
    seed = seed_from_env(1901)
    width, height = 16, 8
    tb, host = await bring_up(dut, seed, width, height, 1, camera_gap=0.05, result_ready=0.6)
    active = await tb.read_ok(REGS.ACT_WIN_SIZE)
    tb.checker.expect(active == window_word(width, height), tb.cycle, f"ACT_WIN_SIZE {active:#x}")

    # Check the smallest window is the floor of the field
    await tb.write(REGS.SH_WIN_SIZE, window_word(width - 1, height), expect_error=True)
    await tb.write(REGS.SH_WIN_SIZE, window_word(width, height - 1), expect_error=True)

    images = chain_frames(1, 8, width, height, seed)
    await send_and_drain(tb, host, images)
    counts = record_fields(host)
    dut._log.info("records (ION_COUNT, mode, cleared, words): %s", counts)
    tb.checker.expect(len(host.records) == len(images), tb.cycle,
                      f"{len(host.records)} records for {len(images)} frames")
    tb.checker.expect(all(fields[0] == 1 and fields[3] == 6 + 3 for fields in counts), tb.cycle,
                      f"records of a one-ion window: {counts}")
    await finish(tb, host)


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def largest_window_ions_on_last_rows(dut):
    """WIDTH 512, HEIGHT 128: a chain on row 123 across the whole width, one frame in each bank"""
    seed = seed_from_env(1902)
    width, height, ions = 512, 128, 8
    tb, host = await bring_up(dut, seed, width, height, ions, poll_cycles=1000, watchdog_cycles=600_000)

    # Check the largest window is the ceiling of the field
    await tb.write(REGS.SH_WIN_SIZE, window_word(width + 1, height), expect_error=True)
    await tb.write(REGS.SH_WIN_SIZE, window_word(width, height + 1), expect_error=True)

    images = row_frames(2, width, height, ions, height - 5, seed)
    tb.camera.measure = True
    await send_and_drain(tb, host, images)
    tb.camera.measure = False
    dut._log.info("2 frames of 512x128: tready low for %d cycles", tb.camera.ready_low_cycles)
    held = [(words[0] >> 40) & 0xFF for _, _, words in host.records]
    dut._log.info("tracks held per record: %s", held)
    tb.checker.expect(len(host.records) == len(images), tb.cycle,
                      f"{len(host.records)} records for {len(images)} frames")
    await finish(tb, host)


@cocotb.test(timeout_time=90, timeout_unit="ms")
async def every_shadow_field_committed_in_flight(dut):
    """2D, 4 ions, 2 species of 9x9, 4 rounds, 96x32 to linear, 64 ions, 4 species of 5 to 9, 1 round, 112x24,
    all in one commit half way through a frame"""
    seed = seed_from_env(1903)
    species = (0, 1, 0, 1)
    old_width, old_height = 96, 32
    new_width, new_height = 112, 24
    old_images, _ = scene("species", species=species, n_frames=4, height=old_height, width=old_width, seed=seed)
    new_images, _ = scene("species", species=species, n_frames=4, height=new_height, width=new_width,
                          seed=seed + 1)
    tb, host = await bring_up(dut, seed, old_width, old_height, 4, mode=1, species=2, fit_iters=4,
                              extra=((REGS.SH_PSF, species_psf_word(2)),), camera_gap=0.02)
    await send_and_drain(tb, host, old_images[:3])

    # Load the new templates into the free set
    sizes = (5, 7, 9, 5)
    templates = {k: frames.template_coefficients(size, frames.SPECIES_SIGMA[k]) for k, size in enumerate(sizes)}
    await tb.load_templates(templates)

    # Commit every field while the last old frame is half in
    tb.camera.send(frame_beats(old_images[3]))
    for image in new_images:
        tb.camera.send(frame_beats(image))
    frame_pixels = old_width * old_height
    await wait_beats(tb, 3 * frame_pixels + frame_pixels // 2)
    await tb.write(REGS.SH_MODE, mode_word(64, 0, 4, 1), expect_error=False)
    await tb.write(REGS.SH_TMPL, tmpl_word(sizes), expect_error=False)
    await tb.write(REGS.SH_PSF, species_psf_word(4), expect_error=False)
    await tb.write(REGS.SH_WIN_SIZE, window_word(new_width, new_height), expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    status = await tb.read_ok(REGS.STATUS)
    in_flight = len(tb.camera.taken) < 4 * frame_pixels
    tb.checker.expect(in_flight and status & REGS.STATUS_COMMIT_PENDING and status & REGS.STATUS_FRAME_ACTIVE,
                      tb.cycle, f"STATUS {status:#x}: the commit was not held by the frame in flight")
    await drain(tb, host, limit=200_000)

    # Check the frame in flight kept the old set and the next took the new one
    active = [await tb.read_ok(addr) for addr in (REGS.ACT_MODE, REGS.ACT_TMPL, REGS.ACT_WIN_SIZE)]
    want = [mode_word(64, 0, 4, 1), tmpl_word(sizes), window_word(new_width, new_height)]
    tb.checker.expect(active == want, tb.cycle, f"active set {[hex(v) for v in active]}, expected "
                                                f"{[hex(v) for v in want]}")
    fields = record_fields(host)
    dut._log.info("records (ION_COUNT, mode, cleared, words): %s", fields)
    expected = [(4, 1, 6 + 4 * 3)] * 4 + [(64, 0, 6 + 64 * 3)] * 4
    seen = [(count, mode, words) for count, mode, _, words in fields]
    tb.checker.expect(seen == expected, tb.cycle, f"records {seen}, expected {expected}")
    cleared = [fields_row[2] for fields_row in fields]
    tb.checker.expect(len(cleared) == 8 and cleared[4] == 1 and not any(cleared[1:4]) and not any(cleared[5:]),
                      tb.cycle, f"tracks cleared flags {cleared}")
    configs = {number: frame.ctx["cfg"] for number, frame in tb.ions.frames.items()}
    for number in sorted(configs):
        cfg = configs[number]
        dut._log.info("frame %d: %d species, sizes %s, set %d", number, cfg["species_count"], cfg["tmpl_size"],
                      cfg["tmpl_set"])
    await finish(tb, host)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def full_width_window_misaligned_maps(dut):
    """WIDTH 512 at X0 = 3 with maps on: 129 map words a row, codes against the calibration model"""
    seed = seed_from_env(1904)
    width, height, ions, origin = 512, 16, 4, (3, 5)
    rows, columns = origin[1] + height + 2, origin[0] + width + 5
    tb, host = await bring_up(dut, seed, width, height, ions, extra=((REGS.SH_WIN_ORIGIN, origin_word(*origin)),),
                              poll_cycles=500, watchdog_cycles=400_000)
    monitor = attach(tb)
    tb.memory.read_latency = (1, 30)

    # Store maps and a list with entries on both window edges
    rng = np.random.default_rng(seed)
    offsets = rng.integers(85, 116, (rows, columns))
    gains = rng.integers(0x0E00, 0x1201, (rows, columns))
    cal_model.write_map(tb.memory, OFFSET_BASE, MAP_STRIDE, offsets)
    cal_model.write_map(tb.memory, GAIN_BASE, MAP_STRIDE, gains)
    x0, y0 = origin
    entries = [(x0, y0 + 1), (x0 + width - 1, y0 + 1), (x0 + width, y0 + 2), (x0 - 1, y0 + 3),
               (x0 + 255, y0 + 6), (x0 + width - 2, y0 + height - 1)]
    count = cal_model.write_list(tb.memory, BAD_BASE, entries)
    for addr, value in ((REGS.CAL_OFFSET_BASE, OFFSET_BASE), (REGS.CAL_GAIN_BASE, GAIN_BASE),
                        (REGS.CAL_STRIDE, MAP_STRIDE), (REGS.CAL_BAD_BASE, BAD_BASE), (REGS.CAL_BAD_COUNT, count)):
        await tb.write(addr, value, expect_error=False)
    tb.memory.reads_expected = True
    await tb.write(REGS.CAL_CTRL, REGS.CAL_CTRL_MAP_ENABLE, expect_error=False)
    setup = cal_model.CalSetup(OFFSET_BASE, GAIN_BASE, MAP_STRIDE, BAD_BASE, count, x0, y0, width, height, 0, 0)
    words = len(cal_model.row_map_words(OFFSET_BASE, setup, 0))
    dut._log.info("maps on at origin (%d, %d): %d words a map row, %d list entries", x0, y0, words, count)
    tb.checker.expect(words == 129, tb.cycle, f"{words} words a map row, the case needs 129")

    images = chain_frames(ions, 3, width, height, seed)
    await send_and_drain(tb, host, images)
    check_read_order(tb, setup, len(images))
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_with_events_queued(dut):
    """Reset while the result stream is held with events queued and a frame half in, then a pixel and an
    APB read in the first cycle: no stale event leaves after the reset"""
    seed = seed_from_env(1905)
    tb, host = await bring_up(dut, seed, RESET_WIDTH, RESET_HEIGHT, RESET_IONS, extra=((REGS.TRACK_COAST, EVERY_SPECIES),))
    images = chain_frames(RESET_IONS, 8, RESET_WIDTH, RESET_HEIGHT, seed)
    tb.sink.hold()
    await send_and_drain(tb, host, images[:3])
    valid = int(dut.m_axis_res_tvalid.value)
    tb.checker.expect(valid == 1, tb.cycle, "no event waiting on the held stream before the reset")

    # Cut the next frame half way
    tb.camera.send(frame_beats(images[3]))
    await wait_beats(tb, 3 * RESET_WIDTH * RESET_HEIGHT + RESET_WIDTH * RESET_HEIGHT // 2)
    tb.log.info("cycle %d: %d records published, stream held, resetting", tb.cycle, len(host.records))
    await reset_then_access(tb, host, images[4])
    tb.sink.release()
    await tb.wait_cycles(50)
    tb.checker.expect(not tb.sink.events, tb.cycle,
                      f"{len(tb.sink.events)} events left after the reset with no frame since")
    await finish_after_reset(tb, host, images[5:])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_with_commit_pending(dut):
    """Reset while a commit waits on a frame in flight, then a pixel and an APB read in the first cycle:
    the active set is back at reset and no capture follows"""
    seed = seed_from_env(1906)
    tb, host = await bring_up(dut, seed, RESET_WIDTH, RESET_HEIGHT, RESET_IONS)
    images = chain_frames(RESET_IONS, 6, RESET_WIDTH, RESET_HEIGHT, seed)
    await send_and_drain(tb, host, images[:1])
    tb.camera.send(frame_beats(images[1]))
    await wait_beats(tb, RESET_WIDTH * RESET_HEIGHT + RESET_WIDTH * RESET_HEIGHT // 2)
    await tb.write(REGS.SH_MODE, mode_word(RESET_IONS + 1, 1, 1, 2), expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    status = await tb.read_ok(REGS.STATUS)
    tb.checker.expect(status & REGS.STATUS_COMMIT_PENDING and status & REGS.STATUS_FRAME_ACTIVE, tb.cycle,
                      f"STATUS {status:#x}: no commit pending on a frame in flight")
    await reset_then_access(tb, host, images[2])
    for name in ("STATUS", "ACT_MODE", "SH_MODE", "CTRL"):
        value = await tb.read_ok(getattr(REGS, name))
        want, _ = tb.model.read(getattr(REGS, name))
        tb.checker.expect(value == want, tb.cycle, f"{name} {value:#x} after the reset, reset value {want:#x}")
    await finish_after_reset(tb, host, images[3:])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def tail_write_during_record(dut):
    """Three slots, one held by the host: RING_TAIL freed while the next record is being written, so the
    record after it finds room"""
    seed = seed_from_env(1907)
    tb, host = await bring_up(dut, seed, RESET_WIDTH, RESET_HEIGHT, 64, ring_slots=3, auto_free=False,
                              wready=0.5, b_latency=(30, 50))
    images = chain_frames(RESET_IONS, 3, RESET_WIDTH, RESET_HEIGHT, seed)
    await send_and_drain(tb, host, images[:1])
    bursts = len(tb.memory.bursts)

    # Free slot 0 once the second record has its first burst out
    tb.camera.send(frame_beats(images[1]))
    while len(tb.memory.bursts) == bursts:
        await tb.wait_cycles(1)
    await host.free(1)
    head = await tb.read_ok(REGS.RING_HEAD)
    tb.log.info("cycle %d: RING_TAIL 1 written with RING_HEAD at %d", tb.cycle, head)
    tb.checker.expect(head == 1, tb.cycle, f"RING_HEAD {head} at the tail write, the record was not in progress")

    await send_and_drain(tb, host, images[2:])
    records = await tb.read_ok(REGS.CNT_RECORDS)
    overflow = await tb.read_ok(REGS.CNT_RECORD_OVERFLOW)
    head = await tb.read_ok(REGS.RING_HEAD)
    slots = [slot for slot, _, _ in host.records]
    dut._log.info("records %d, overflows %d, RING_HEAD %d, slots %s", records, overflow, head, slots)
    tb.checker.expect((records, overflow, head) == (3, 0, 0) and slots == [0, 1, 2], tb.cycle,
                      f"records {records}, overflows {overflow}, RING_HEAD {head}, slots {slots}")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def malformed_while_pixel_port_held(dut):
    """Every malformed kind sent back to back with maps on and a slow memory, so the block holds tready low
    inside or right before each faulty frame"""
    seed = seed_from_env(1908)
    width, height, ions = 64, 16, 4
    rng = random.Random(seed)
    tb, host = await bring_up(dut, seed, width, height, ions, result_ready=0.5, awready=0.6, wready=0.6,
                              b_latency=(2, 20), watchdog_cycles=400_000)
    monitor = attach(tb)
    layout = CalLayout(np.random.default_rng(seed), height + 2, width + 8)
    tb.memory.read_latency = (150, 300)
    await enable_maps(tb, layout, [(5, 3), (40, 9)])
    images = iter(chain_frames(ions, 2 * len(MALFORMED_KINDS) + 2, width, height, seed))

    # Queue a clean frame, then each fault followed by a clean frame
    segments = []
    queued = 0

    def queue(beats, label):
        nonlocal queued
        tb.camera.send(beats)
        segments.append((label, queued, queued + len(beats)))
        queued += len(beats)

    queue(frame_beats(next(images)), "clean")
    for kind in MALFORMED_KINDS:
        beats, where = malformed_beats(next(images), kind, rng)
        dut._log.info("queue %s at line %d pixel %d, then a clean frame", kind, *where)
        queue(beats, kind)
        queue(frame_beats(next(images)), "clean")
    accepted, records, overflow = await drain(tb, host, limit=200_000)

    # Find the cycles in which a queued beat waited on tready
    taken = tb.camera.taken_cycles
    held = []
    for label, first, last in segments:
        if label == "clean":
            continue
        stalls = sum(taken[index + 1] - taken[index] - 1 for index in range(max(first - 1, 0), last - 1))
        dut._log.info("%s: beats %d to %d, %d cycles with tready low", label, first, last - 1, stalls)
        if stalls:
            held.append(label)
    tb.checker.expect(len(held) >= 3, tb.cycle, f"tready held in only {held}, the test missed its point")

    monitor.compare(tb, tb.model)
    log_reads(tb)

    # Count the faults apart from the model
    kinds = list(MALFORMED_KINDS)
    want_accepted = 1 + len(kinds) + kinds.count("extra_line")
    tb.checker.expect(accepted == want_accepted, tb.cycle, f"{accepted} frames accepted, {want_accepted} expected")
    for counter in sorted(set(COUNTER.values())):
        want = sum(1 for kind in kinds if COUNTER[kind] == counter)
        value = await tb.read_ok(getattr(REGS, counter))
        tb.checker.expect(value == want, tb.cycle, f"{counter} = {value}, {want} injected")
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_in_template_write(dut):
    """Reset while a template write waits on the matcher, then a template write offered in the first cycle
    after it and read back"""
    seed = seed_from_env(1909)
    tb, host = await bring_up(dut, seed, RESET_WIDTH, RESET_HEIGHT, RESET_IONS)
    images = chain_frames(RESET_IONS, 4, RESET_WIDTH, RESET_HEIGHT, seed)
    await send_and_drain(tb, host, images[:1])
    host.stop()
    await tb.wait_cycles(200)

    # Cut a template write in its first access cycle
    cut = tb.apb.submit(ApbTransfer(template_address(0, 4, 4), True, 0x0123))
    while tb.apb.phase != "setup":
        await tb.wait_cycles(1)
    await RisingEdge(tb.dut.clk)
    tb.checker.expect(tb.apb.phase == "access", tb.cycle, f"APB in phase {tb.apb.phase}, expected access")
    await tb.assert_reset()
    tb.camera.flush()
    await tb.wait_cycles(3)
    tb.renew_model()
    host.after_reset()
    host.records.clear()
    tb.sink.events.clear()

    # Offer a template write in cycle 1 after rst_n rises
    value = 0xBEEF
    address = template_address(1, 8, 8)
    write = tb.apb.submit(ApbTransfer(address, True, value))
    await RisingEdge(tb.dut.clk)
    await Timer(0.5, unit="ns")
    tb.rst_n.set(1)
    rise = tb.cycle
    await write.done.wait()
    end = None if write.end_cycle is None else write.end_cycle - rise
    tb.log.info("cycle %d: template write offered in cycle 1 ended in cycle %s with %d wait states", tb.cycle, end,
                write.wait_states)
    tb.checker.expect(cut.aborted, tb.cycle, "the template write cut by reset completed")
    tb.checker.expect(not write.aborted and write.slverr == 0 and end is not None and end >= RESET_QUIET_CYCLES + 2,
                      tb.cycle, f"template write after reset: slverr {write.slverr}, ended in cycle {end}")
    readback = await tb.read_table(address)
    tb.checker.expect(readback == 0xFFFF0000 | value, tb.cycle,
                      f"template read after reset {readback}, expected {0xFFFF0000 | value:#x}")
    host.start()
    await finish_after_reset(tb, host, images[1:])


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def linear_chain_64_ions(dut):
    """64 ions in one line on 512x16 frames in linear mode: 64 sites in the dynamic program and the record"""
    seed = seed_from_env(1910)
    width, height, ions = 512, 16, 64
    tb, host = await bring_up(dut, seed, width, height, ions, poll_cycles=1000, watchdog_cycles=600_000)
    images = chain_frames(ions, 3, width, height, seed)
    await send_and_drain(tb, host, images)
    received = [(words[0] >> 48) & 0xFF for _, _, words in host.records]
    held = [(words[0] >> 40) & 0xFF for _, _, words in host.records]
    matched = [(words[1] >> 8) & 0xFF for _, _, words in host.records]
    dut._log.info("ions received %s, tracks held %s, matched %s", received, held, matched)
    tb.checker.expect(len(received) == len(images) and min(received) >= 56, tb.cycle,
                      f"ions received {received}: the chain is not near 64 ions, the test missed its point")
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def gate_closed_on_one_site(dut):
    """GATE of site 1 set to 0 between frames: its ion may no longer join it, so the site coasts"""
    seed = seed_from_env(1911)
    width, height, ions = 96, 24, 4
    tb, host = await bring_up(dut, seed, width, height, ions)
    images = chain_frames(ions, 7, width, height, seed, drift=1.0)
    await send_and_drain(tb, host, images[:2])
    await tb.write(REGS.GATE(1), 0, expect_error=False)
    await send_and_drain(tb, host, images[2:])
    coasting = [((words[5 + 2 * 1] >> 40) >> 1) & 1 for _, _, words in host.records]
    dut._log.info("site 1 coasting by record: %s", coasting)
    tb.checker.expect(not any(coasting[:2]) and any(coasting[2:]), tb.cycle,
                      f"site 1 coasting flags {coasting}, expected coasting only after the gate closed")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def window_at_sensor_coordinate_limit(dut):
    """Origin (65495, 65526) and the largest stride, so that sensor rows and columns pass 65535 and map
    addresses wrap at 2^32; list entries that alias into the window in 16 bits must be ignored"""
    seed = seed_from_env(1912)
    width, height, ions = 64, 16, 3
    x0, y0 = 65495, 65526
    stride = 0xFFF8
    offset_base, gain_base = 0x4000_0000, 0x6000_0000
    tb, host = await bring_up(dut, seed, width, height, ions, extra=((REGS.SH_WIN_ORIGIN, origin_word(x0, y0)),))
    monitor = attach(tb)
    tb.memory.read_latency = (1, 30)

    # Store maps around the window and a list with aliasing entries first
    rng = np.random.default_rng(seed)
    rows, columns = height + 1, width + 8
    cal_model.write_map(tb.memory, offset_base, stride, rng.integers(85, 116, (rows, columns)), x0 - 4, y0)
    cal_model.write_map(tb.memory, gain_base, stride, rng.integers(0x0E00, 0x1201, (rows, columns)), x0 - 4, y0)
    entries = [(x0 + 5, 3), (x0 + 40, 4), (x0 + 5, y0 + 1), (x0 + 6, y0 + 1), (65535, y0 + 3), (4, y0 + 8),
               (x0 + 30, y0 + 8), (x0 + 50 - 65536, 65535), (x0 + 20, 65535)]
    count = cal_model.write_list(tb.memory, BAD_BASE, entries)
    for addr, value in ((REGS.CAL_OFFSET_BASE, offset_base), (REGS.CAL_GAIN_BASE, gain_base),
                        (REGS.CAL_STRIDE, stride), (REGS.CAL_BAD_BASE, BAD_BASE), (REGS.CAL_BAD_COUNT, count)):
        await tb.write(addr, value, expect_error=False)
    tb.memory.reads_expected = True
    await tb.write(REGS.CAL_CTRL, REGS.CAL_CTRL_MAP_ENABLE, expect_error=False)
    setup = cal_model.CalSetup(offset_base, gain_base, stride, BAD_BASE, count, x0, y0, width, height, 0, 0)
    bad, _ = cal_model.gather_list(tb.memory, setup)
    dut._log.info("origin (%d, %d), stride %#x: window pixels replaced %s", x0, y0, stride, bad)
    replaced = {row: sorted(columns) for row, columns in bad.items() if columns}
    want = {1: [5, 6], 3: [40], 8: [30], 9: [20]}
    tb.checker.expect(replaced == want, tb.cycle, f"the model replaces {replaced}, the list gives {want}")

    images = mark_hot(chain_frames(ions, 3, width, height, seed), bad)
    await send_and_drain(tb, host, images)
    monitor.compare(tb, tb.model)
    log_reads(tb)
    await finish(tb, host)
