"""Host ring: full ring, freed slots, write errors"""

import cocotb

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
    kept = [tb.memory.read_words(tb.ring_base + slot * REGS.RING_SLOT_BYTES, 4 + 2 * IONS) for slot in range(3)]

    # Free one slot: one more record
    await host.free(1)
    accepted, records, overflow = await send_frames(tb, host, [next(images) for _ in range(3)])
    dut._log.info("cycle %d: phase 2: %d records, %d overflows", tb.cycle, records, overflow)
    tb.checker.expect((records, overflow) == (4, 5), tb.cycle, f"{records} records, {overflow} overflows, expected 4 and 5")
    for slot in (1, 2):
        now = tb.memory.read_words(tb.ring_base + slot * REGS.RING_SLOT_BYTES, 4 + 2 * IONS)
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
