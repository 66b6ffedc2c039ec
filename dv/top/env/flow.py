"""Steps shared by the top-level tests"""

from .regs import REGS
from .scene import SCENE_REGISTERS, SCENE_SETUP
from .scoreboard import (
    RingHost,
    check_events_held,
    check_irq_pin,
    check_record_order,
    compare_events_exact,
    compare_events_sourced,
    compare_records,
    compare_registers,
)
from .tb import PxtTb


async def bring_up(dut, seed, width, height, ions, ring_slots=64, poll_cycles=64, auto_free=True,
                   watchdog_cycles=200_000, extra=(), **options):
    """Clock, reset, ID check, configuration and a running host."""
    tb = PxtTb(dut, seed, watchdog_cycles=watchdog_cycles, **options)
    dut._log.info("seed %d", seed)
    await tb.start()
    ident = await tb.read_ok(REGS.ID)
    tb.checker.expect(ident == REGS.ID_VALUE, tb.cycle, f"ID {ident}, expected {REGS.ID_VALUE:#x}")
    await tb.configure(width, height, ions, ring_slots=ring_slots, cal_offset=SCENE_SETUP["cal_offset"], extra=SCENE_REGISTERS + tuple(extra))
    host = RingHost(tb, poll_cycles=poll_cycles, auto_free=auto_free)
    host.start()
    return tb, host


async def wait_camera(tb):
    while tb.camera.pending():
        await tb.wait_cycles(32)


async def drain(tb, host, settle_cycles=400, limit=20_000):
    """Wait until the camera is empty and every accepted frame has a record or an overflow."""
    await wait_camera(tb)
    waited = 0
    while True:
        accepted = await tb.read_ok(REGS.CNT_FRAMES_ACCEPTED)
        records = await tb.read_ok(REGS.CNT_RECORDS)
        overflow = await tb.read_ok(REGS.CNT_RECORD_OVERFLOW)
        if None not in (accepted, records, overflow) and records + overflow >= accepted:
            break
        await tb.wait_cycles(64)
        waited += 64
        assert waited < limit, f"records stuck: {accepted} accepted, {records} records, {overflow} overflows"
    await tb.wait_cycles(settle_cycles)
    await host.collect()
    return accepted, records, overflow


async def finish(tb, host, events="sourced"):
    """Compare records, events, counters and irq with the model, then fail on any error.

    events is "exact" where frames were sent one at a time, "sourced" where
    they overlapped, and "held" where the result stream was held for long."""
    host.stop()
    await host.collect()
    counters = {}
    for name in ("CNT_FRAMES_ACCEPTED", "CNT_RECORD_OVERFLOW", "CNT_EVENTS_DROPPED"):
        counters[name] = await tb.read_ok(getattr(REGS, name))
    check_record_order(tb, host.records, counters["CNT_FRAMES_ACCEPTED"], counters["CNT_RECORD_OVERFLOW"])
    tb.log.info("%d records, %d events seen", len(host.records), len(tb.sink.events))
    tb.require_model()
    tb.sync_model()
    compare_records(tb, host.records, tb.model.records())
    names = masks = None
    if events == "exact":
        compare_events_exact(tb, tb.sink.events, tb.model.events())
    elif events == "sourced":
        compare_events_sourced(tb, tb.sink.events, tb.model.events())
    elif events == "held":
        # The model never holds the stream, so drops are checked against the rules instead
        dropped = check_events_held(tb, tb.sink.events, tb.model.events(), counters["CNT_EVENTS_DROPPED"])
        names = [name for name, _ in REGS.counters() if name != "CNT_EVENTS_DROPPED"]
        names += ["IRQ_STATUS", "RING_HEAD", "RING_TAIL", "STATUS"]
        masks = {"IRQ_STATUS": REGS.IRQ_ALL & ~REGS.IRQ_EVENT_DROPPED}
        status = await tb.read_ok(REGS.IRQ_STATUS)
        tb.checker.expect(bool(status & REGS.IRQ_EVENT_DROPPED) == bool(dropped), tb.cycle,
                          f"IRQ_STATUS {status:#x} with {dropped} frame-done events dropped")
    await compare_registers(tb, names, masks)
    await check_irq_pin(tb)
    tb.checker.expect(not tb.memory.unexpected_reads, tb.cycle,
                      f"{len(tb.memory.unexpected_reads)} unexpected read cycles")
    tb.report_errors()
