"""Host ring: full ring, freed slots, write errors"""

import cocotb
import numpy as np

from cal_setup import CalLayout, attach, enable_maps
from env.axi_mem import DECERR, SLVERR
from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import chain_frames
from env.tb import seed_from_env

WIDTH, HEIGHT, IONS = 64, 16, 3


async def send_frames(tb, host, images):
    for image in images:
        tb.camera.send(frame_beats(image))
    return await drain(tb, host)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def ring_full_then_freed(dut):
    """Four slots, a host that frees late: overflows counted, nothing overwritten, order kept"""
    seed = seed_from_env(601)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, ring_slots=4, auto_free=False,
                              awready=0.7, wready=0.7, b_latency=(0, 8))
    images = iter(chain_frames(IONS, 14, WIDTH, HEIGHT, seed))

    # Fill the ring: three records, then overflows
    accepted, records, overflow = await send_frames(tb, host, [next(images) for _ in range(6)])
    dut._log.info("cycle %d: phase 1: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)
    tb.checker.expect((records, overflow) == (3, 3), tb.cycle, f"{records} records, {overflow} overflows, expected 3 and 3")
    status = await tb.read_ok(REGS.IRQ_STATUS)
    tb.checker.expect(bool(status & REGS.IRQ_OVERFLOW), tb.cycle, f"IRQ_STATUS {status:#x} without OVERFLOW")
    kept = [tb.memory.read_words(tb.ring_base + slot * REGS.RING_SLOT_BYTES, 6 + 3 * IONS) for slot in range(3)]

    # Free one slot: one more record
    await host.free(1)
    accepted, records, overflow = await send_frames(tb, host, [next(images) for _ in range(3)])
    dut._log.info("cycle %d: phase 2: %d records, %d overflows", tb.cycle, records, overflow)
    tb.checker.expect((records, overflow) == (4, 5), tb.cycle, f"{records} records, {overflow} overflows, expected 4 and 5")
    for slot in (1, 2):
        now = tb.memory.read_words(tb.ring_base + slot * REGS.RING_SLOT_BYTES, 6 + 3 * IONS)
        tb.checker.expect(now == kept[slot], tb.cycle, f"slot {slot} changed while the host held it")

    # Free everything: records resume
    await host.free(host.head)
    accepted, records, overflow = await send_frames(tb, host, [next(images) for _ in range(3)])
    dut._log.info("cycle %d: phase 3: %d records, %d overflows", tb.cycle, records, overflow)
    tb.checker.expect((records, overflow) == (7, 5), tb.cycle, f"{records} records, {overflow} overflows, expected 7 and 5")
    await finish(tb, host)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def write_error_slot_reused(dut):
    """SLVERR and DECERR on a record: counted, not published, the slot reused"""
    seed = seed_from_env(602)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, ring_slots=8, awready=0.8, b_latency=(1, 10))
    images = iter(chain_frames(IONS, 6, WIDTH, HEIGHT, seed))
    await send_frames(tb, host, [next(images)])
    for response in (SLVERR, DECERR):
        tb.sync_model()
        tb.model.fail_record_writes(1)
        tb.memory.fail_next.append(response)
        head = await tb.read_ok(REGS.RING_HEAD)
        await send_frames(tb, host, [next(images)])
        after = await tb.read_ok(REGS.RING_HEAD)
        dut._log.info("cycle %d: record with response %d: RING_HEAD %d -> %d", tb.cycle, response, head, after)
        tb.checker.expect(after == head, tb.cycle, f"RING_HEAD moved {head} -> {after} on a failed record")
        await send_frames(tb, host, [next(images)])
    errors = await tb.read_ok(REGS.CNT_WRITE_ERRORS)
    tb.checker.expect(errors == 2, tb.cycle, f"CNT_WRITE_ERRORS {errors}, 2 injected")
    status = await tb.read_ok(REGS.IRQ_STATUS)
    tb.checker.expect(status & (REGS.IRQ_WRITE_ERROR | REGS.IRQ_OVERFLOW) == REGS.IRQ_WRITE_ERROR | REGS.IRQ_OVERFLOW,
                      tb.cycle, f"IRQ_STATUS {status:#x} after write errors")
    slots = [slot for slot, _, _ in host.records]
    tb.checker.expect(slots == list(range(len(slots))), tb.cycle, f"published slots {slots}")
    await finish(tb, host)


async def read_at(tb, addr):
    """A register read and the cycle in which it completed."""
    transfer = await tb.apb.transfer(addr, False)
    tb.checker.expect(transfer.slverr == 0 and transfer.wait_states == 0, tb.cycle, f"read of {addr:#x} failed")
    return transfer.rdata, transfer.end_cycle


async def record_counts(tb):
    accepted = await tb.read_ok(REGS.CNT_FRAMES_ACCEPTED)
    records = await tb.read_ok(REGS.CNT_RECORDS)
    overflow = await tb.read_ok(REGS.CNT_RECORD_OVERFLOW)
    head = await tb.read_ok(REGS.RING_HEAD)
    return accepted, records, overflow, head


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ring_moved_with_frames_in_flight(dut):
    """ENABLE cleared with frames in the pipeline, ring writes refused while busy, the ring moved once it clears"""
    seed = seed_from_env(603)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, ring_slots=6, auto_free=False,
                              awready=0.5, wready=0.5, b_latency=(1200, 1800))
    images = iter(chain_frames(IONS, 12, WIDTH, HEIGHT, seed))
    busy = REGS.STATUS_RING_BUSY

    # Send six frames and clear ENABLE right after the last pixel
    for _ in range(6):
        tb.camera.send(frame_beats(next(images)))
    while tb.camera.pending():
        await tb.wait_cycles(1)
    await tb.write(REGS.CTRL, 0, expect_error=False)
    status, cleared_at = await read_at(tb, REGS.STATUS)
    accepted, records, overflow, _ = await record_counts(tb)
    dut._log.info("cycle %d: ENABLE cleared, STATUS %#x, %d accepted, %d records, %d overflows",
                  cleared_at, status, accepted, records, overflow)
    tb.checker.expect(accepted == 6, tb.cycle, f"{accepted} frames accepted, 6 sent")
    tb.checker.expect(status & busy, tb.cycle, f"STATUS {status:#x} without the busy bit while "
                      f"{accepted - records - overflow} frames have no record yet")
    tb.checker.expect(accepted - records - overflow >= 2, tb.cycle,
                      f"{accepted - records - overflow} frames owed when ENABLE was cleared, 2 or more wanted")

    # Try to move the ring while records are owed: refused, the old ring kept
    old_base, old_slots = tb.ring_base, tb.ring_slots
    first_owed = len(tb.memory.bursts)
    await tb.write(REGS.RING_BASE, 0x3000_0000, mirror=False, expect_error=True)
    await tb.write(REGS.RING_SLOTS, 16, mirror=False, expect_error=True)
    status = await tb.read_ok(REGS.STATUS)
    base = await tb.read_ok(REGS.RING_BASE)
    slots = await tb.read_ok(REGS.RING_SLOTS)
    dut._log.info("cycle %d: ring writes with STATUS %#x: RING_BASE %#x, RING_SLOTS %d", tb.cycle, status, base,
                  slots)
    tb.checker.expect(status & busy, tb.cycle, f"STATUS {status:#x}: busy bit fell before the refused writes ended")
    tb.checker.expect((base, slots) == (old_base, old_slots), tb.cycle,
                      f"RING_BASE {base:#x}, RING_SLOTS {slots} after writes refused while busy")

    # Poll the bit: while it is set the records may still move, once clear nothing may
    polls = 0
    while True:
        status, seen_at = await read_at(tb, REGS.STATUS)
        polls += 1
        if not status & busy:
            break
        assert polls < 2000, "the busy bit never cleared"
        await tb.wait_cycles(8)
    bursts = len(tb.memory.bursts)
    accepted, records, overflow, head = await record_counts(tb)
    dut._log.info("cycle %d: busy clear after %d polls, %d records, %d overflows, RING_HEAD %d",
                  seen_at, polls, records, overflow, head)
    tb.checker.expect(records + overflow == accepted, tb.cycle,
                      f"busy clear with {accepted} accepted, {records} records and {overflow} overflows")
    stray = [burst.addr for burst in tb.memory.bursts[first_owed:]
             if not old_base <= burst.addr < old_base + old_slots * REGS.RING_SLOT_BYTES]
    tb.checker.expect(not stray, tb.cycle, f"records owed written outside the old ring at {[hex(a) for a in stray[:4]]}")
    dut._log.info("cycle %d: %d write bursts after the refused ring writes", tb.cycle, len(tb.memory.bursts) - first_owed)
    tb.checker.expect(len(tb.memory.bursts) > first_owed, tb.cycle, "no record written after the refused ring writes")
    late = [burst for burst in tb.memory.bursts if burst.cycle >= seen_at]
    tb.checker.expect(not late, tb.cycle, f"{len(late)} write bursts issued after the busy bit read clear")
    tb.checker.expect(not tb.memory.responses and not tb.memory.data_outstanding(), tb.cycle,
                      "write responses or data outstanding after the busy bit read clear")
    await tb.wait_cycles(3000)
    after = await record_counts(tb)
    tb.checker.expect(after == (accepted, records, overflow, head) and len(tb.memory.bursts) == bursts, tb.cycle,
                      f"counts moved after the busy bit cleared: {(accepted, records, overflow, head)} -> {after}")
    await host.collect()
    old_records = len(host.records)

    # Move the ring: new base and size with ENABLE clear, then enable again
    new_base, new_slots = 0x2000_0000, 8
    await tb.write(REGS.RING_BASE, new_base, expect_error=False)
    await tb.write(REGS.RING_SLOTS, new_slots, expect_error=False)
    tb.ring_base, tb.ring_slots = new_base, new_slots
    host.after_reset()
    head = await tb.read_ok(REGS.RING_HEAD)
    tail = await tb.read_ok(REGS.RING_TAIL)
    tb.checker.expect((head, tail) == (0, 0), tb.cycle, f"RING_HEAD {head}, RING_TAIL {tail} after the move")
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE, expect_error=False)
    host.auto_free = True
    first = len(tb.memory.bursts)

    # Send six more frames into the new ring
    accepted, records, overflow = await send_frames(tb, host, [next(images) for _ in range(6)])
    dut._log.info("cycle %d: after the move %d accepted, %d records, %d overflows", tb.cycle, accepted, records,
                  overflow)
    await host.collect()
    moved = host.records[old_records:]
    slots = [slot for slot, _, _ in moved]
    frames = [frame for _, frame, _ in moved]
    tb.checker.expect(slots == list(range(6)), tb.cycle, f"slots in the new ring {slots}")
    tb.checker.expect(frames == sorted(frames) and len(frames) == 6, tb.cycle, f"frames in the new ring {frames}")
    outside = [burst.addr for burst in tb.memory.bursts[first:]
               if not new_base <= burst.addr < new_base + new_slots * REGS.RING_SLOT_BYTES]
    tb.checker.expect(not outside, tb.cycle, f"bursts outside the new ring at {[hex(a) for a in outside[:4]]}")
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ring_busy_with_start_held(dut):
    """ENABLE cleared while a start pixel waits for calibration row 0: busy until that frame's record"""
    seed = seed_from_env(604)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS)
    layout = CalLayout(np.random.default_rng(seed), HEIGHT + 4, WIDTH + 4)
    attach(tb)
    busy = REGS.STATUS_RING_BUSY

    # Slow the first row reads so that the start pixel is held, then clear ENABLE behind it
    tb.memory.read_latency = (2500, 2500)
    await enable_maps(tb, layout)
    camera = tb.camera
    camera.send(frame_beats(chain_frames(IONS, 1, WIDTH, HEIGHT, seed)[0]))
    while not camera.taken:
        await tb.wait_cycles(1)
    await tb.write(REGS.CTRL, 0, expect_error=False)
    held_reads = 0
    seen = set()
    while len(camera.taken) == 1:
        status, _ = await read_at(tb, REGS.STATUS)
        if len(camera.taken) > 1:
            break
        held_reads += 1
        seen.add(status)
        tb.checker.expect(status & busy, tb.cycle, f"STATUS {status:#x} without the busy bit while the start is held")
        await tb.wait_cycles(16)
    dut._log.info("cycle %d: start pixel held for %d status reads, STATUS %s", tb.cycle, held_reads,
                  sorted(hex(value) for value in seen))
    tb.checker.expect(held_reads >= 10, tb.cycle, f"only {held_reads} status reads while the start was held")
    tb.memory.read_latency = (2, 20)

    # The frame started while enabled is received and published before the bit clears
    while True:
        status, seen_at = await read_at(tb, REGS.STATUS)
        if not status & busy:
            break
        await tb.wait_cycles(8)
    counts = await record_counts(tb)
    dut._log.info("cycle %d: busy clear, (accepted, records, overflows, head) %s", seen_at, counts)
    tb.checker.expect(counts[:3] == (1, 1, 0), tb.cycle, f"(accepted, records, overflows) {counts[:3]} when busy cleared")
    await tb.wait_cycles(2000)
    tb.checker.expect(await record_counts(tb) == counts, tb.cycle, "counts moved after the busy bit cleared")
    await drain(tb, host)
    await finish(tb, host)
