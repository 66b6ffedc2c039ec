"""Reset in mid-frame, mid-record and mid-APB transfer"""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from env.apb import ApbTransfer
from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import SCENE_REGISTERS, SCENE_SETUP, chain_frames
from env.scoreboard import compare_records, describe_event, event_source
from env.tb import RESET_QUIET_CYCLES, seed_from_env

WIDTH, HEIGHT, IONS = 64, 16, 3


async def reset_then_access(tb, host, image, offer_cycle=1):
    """Pulse rst_n, then offer a pixel and an APB read of ID in cycle 1 or 3 after it rises.

    Cycle n is the one that ends at the n-th rising edge after rst_n rises.
    The block keeps every ready low in cycles 1 and 2. The registers leave
    reset in cycle 3 and the pixel port in cycle 4, so the pixel must be taken
    in cycle 4, and the read must end in cycle 4 whether it was offered in
    cycle 1 (its setup is taken late, one wait state) or in cycle 3 (no wait
    state)."""
    host.stop()
    await tb.assert_reset()
    tb.camera.flush()
    await tb.wait_cycles(3)
    old_model = tb.renew_model()
    host.after_reset()
    check_records_before_reset(tb, host, old_model)

    first_beat = len(tb.camera.taken)
    if offer_cycle == 1:
        read = tb.apb.submit(ApbTransfer(REGS.ID, False))
        tb.camera.send(frame_beats(image))
    await RisingEdge(tb.dut.clk)
    await Timer(0.5, unit="ns")
    tb.rst_n.set(1)
    rise_cycle = tb.cycle
    if offer_cycle == 3:
        await tb.wait_cycles(1)
        read = tb.apb.submit(ApbTransfer(REGS.ID, False))
        tb.camera.send(frame_beats(image))
    tb.log.info("cycle %d: rst_n released, pixel and APB read offered from cycle %d", rise_cycle, offer_cycle)
    await read.done.wait()
    while len(tb.camera.taken) <= first_beat:
        await tb.wait_cycles(1)
    taken_at = tb.camera.taken_cycles[first_beat] - rise_cycle
    first_open = RESET_QUIET_CYCLES + 2
    tb.checker.expect(taken_at == first_open, tb.cycle,
                      f"first pixel after reset taken in cycle {taken_at}, expected {first_open}")
    read_end = None if read.end_cycle is None else read.end_cycle - rise_cycle
    want_end = RESET_QUIET_CYCLES + 2
    tb.checker.expect(read_end == want_end and not read.aborted, tb.cycle,
                      f"APB read offered in cycle {offer_cycle} ended in cycle {read_end}, expected {want_end}")
    tb.checker.expect(read.rdata == REGS.ID_VALUE and read.slverr == 0, tb.cycle,
                      f"ID read after reset: {read.rdata} slverr {read.slverr}")

    # Let the discarded frame pass before the block is enabled again
    while tb.camera.pending():
        await tb.wait_cycles(16)
    host.start()


async def reconfigure(tb):
    await tb.configure(WIDTH, HEIGHT, IONS, ring_slots=tb.ring_slots, cal_offset=SCENE_SETUP["cal_offset"],
                       extra=SCENE_REGISTERS)


async def check_after_reset_registers(tb):
    """Every register back at its reset value, as the model has it."""
    for name in ("CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "SH_MODE", "SH_WIN_SIZE", "ACT_MODE",
                 "ACT_WIN_SIZE", "RING_BASE", "RING_SLOTS", "RING_HEAD", "RING_TAIL", "CNT_FRAMES_SEEN",
                 "CNT_RECORDS", "DET_THRESHOLD", "CAL_OFFSET"):
        addr = getattr(REGS, name)
        value = await tb.read_ok(addr)
        want, _ = tb.model.read(addr)
        tb.checker.expect(value == want, tb.cycle, f"{name} = {value} after reset, reset value {want}")


def check_records_before_reset(tb, host, old_model):
    """Records and events that left before the reset are the model's first ones.

    A reset drops queued events, so each unit's events need only be a prefix
    of the model's."""
    seen = list(host.records)
    expected = old_model.records()[: len(seen)]
    compare_records(tb, seen, expected, label="records before reset")
    host.records.clear()
    events = list(tb.sink.events)
    model_events = old_model.events()
    for source in ("ingest", "track", "writer"):
        mine = [event for event in events if event_source(event) == source]
        model = [event for event in model_events if event_source(event) == source][: len(mine)]
        tb.checker.expect(mine == model, tb.cycle,
                          f"{source} events before reset {[describe_event(e) for e in mine]}, "
                          f"model {[describe_event(e) for e in model]}")
    tb.sink.events.clear()


async def finish_after_reset(tb, host, images):
    await check_after_reset_registers(tb)
    await reconfigure(tb)
    for image in images:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    await finish(tb, host)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_frame(dut):
    """Reset halfway through receiving a frame"""
    seed = seed_from_env(301)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, camera_gap=0.05)
    images = chain_frames(IONS, 6, WIDTH, HEIGHT, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)
    tb.camera.send(frame_beats(images[1]))
    while len(tb.camera.taken) < WIDTH * HEIGHT + WIDTH * HEIGHT // 2:
        await tb.wait_cycles(1)
    status = await tb.read_ok(REGS.STATUS)
    tb.checker.expect(status & REGS.STATUS_FRAME_ACTIVE, tb.cycle, f"STATUS {status:#x} without FRAME_ACTIVE mid-frame")
    await reset_then_access(tb, host, images[2])
    await finish_after_reset(tb, host, images[3:])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_record(dut):
    """Reset while a record's bursts are outstanding"""
    seed = seed_from_env(302)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, b_latency=(40, 60), wready=0.5)
    images = chain_frames(IONS, 6, WIDTH, HEIGHT, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)
    bursts = len(tb.memory.bursts)
    tb.camera.send(frame_beats(images[1]))
    while len(tb.memory.bursts) == bursts:
        await tb.wait_cycles(1)
    await tb.wait_cycles(3)
    tb.log.info("cycle %d: burst %d in flight, %d responses due", tb.cycle, len(tb.memory.bursts),
                len(tb.memory.responses))
    tb.checker.expect(tb.memory.data_outstanding() or tb.memory.responses, tb.cycle,
                      "no burst in flight at the reset, the test missed its point")
    await reset_then_access(tb, host, images[2])
    await finish_after_reset(tb, host, images[3:])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_with_data_ahead_of_address(dut):
    """Reset while write data was taken ahead of its address, which the memory drops with the block"""
    seed = seed_from_env(305)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, wready=0.5)
    tb.memory.awready_waits_for_w = 1.0
    images = chain_frames(IONS, 6, WIDTH, HEIGHT, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)

    # Reset once the memory holds beats of a burst whose address it has not taken
    tb.camera.send(frame_beats(images[1]))
    start = tb.cycle
    while not tb.memory.early and tb.cycle - start < 20 * WIDTH * HEIGHT:
        await tb.wait_cycles(1)
    tb.log.info("cycle %d: %d bursts with data ahead of their address", tb.cycle, len(tb.memory.early))
    tb.checker.expect(bool(tb.memory.early), tb.cycle, "no write data ahead of its address, the test missed its point")
    await reset_then_access(tb, host, images[2])
    tb.memory.awready_waits_for_w = 0.5
    await finish_after_reset(tb, host, images[3:])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_idle_third_cycle_access(dut):
    """Reset while idle, then a pixel and an APB read offered in the third cycle"""
    seed = seed_from_env(304)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS)
    images = chain_frames(IONS, 4, WIDTH, HEIGHT, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)
    await reset_then_access(tb, host, images[1], offer_cycle=3)
    await finish_after_reset(tb, host, images[2:])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_mid_apb(dut):
    """Reset during the access phase of an APB write"""
    seed = seed_from_env(303)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS)
    images = chain_frames(IONS, 4, WIDTH, HEIGHT, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)
    host.stop()
    await tb.wait_cycles(200)

    # Start a write and cut it in its access phase
    write = tb.apb.submit(ApbTransfer(REGS.SH_WIN_SIZE, True, (32 << REGS.WIN_HEIGHT_SHIFT) | 96))
    while tb.apb.phase != "setup":
        await tb.wait_cycles(1)
    await RisingEdge(tb.dut.clk)
    tb.checker.expect(tb.apb.phase == "access", tb.cycle, f"APB in phase {tb.apb.phase}, expected access")
    await reset_then_access(tb, host, images[1])
    tb.checker.expect(write.aborted, tb.cycle, "the write cut by reset completed")
    await finish_after_reset(tb, host, images[2:])
