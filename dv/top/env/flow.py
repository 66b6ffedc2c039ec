"""Steps shared by the top-level tests"""

from .regs import REGS
from .scene import SCENE_REGISTERS, SCENE_SETUP
from .scoreboard import (
    RingHost,
    check_events_held,
    check_irq_pin,
    check_state_series,
    check_record_order,
    compare_events_exact,
    compare_events_sourced,
    compare_records,
    compare_registers,
)
from .tb import PxtTb


async def bring_up(dut, seed, width, height, ions, ring_slots=64, poll_cycles=64, auto_free=True,
                   watchdog_cycles=200_000, extra=(), mode=0, species=1, sizes=None, templates=None,
                   fit_iters=1, ring_base=0x1000_0000, **options):
    """Clock, reset, ID check, configuration with templates and a running host."""
    tb = PxtTb(dut, seed, watchdog_cycles=watchdog_cycles, **options)
    dut._log.info("seed %d", seed)
    await tb.start()
    ident = await tb.read_ok(REGS.ID)
    tb.checker.expect(ident == REGS.ID_VALUE, tb.cycle, f"ID {ident}, expected {REGS.ID_VALUE:#x}")
    await tb.configure(width, height, ions, mode=mode, ring_base=ring_base, ring_slots=ring_slots,
                       cal_offset=SCENE_SETUP["cal_offset"],
                       extra=SCENE_REGISTERS + tuple(extra), species=species, sizes=sizes, templates=templates,
                       fit_iters=fit_iters)
    host = RingHost(tb, poll_cycles=poll_cycles, auto_free=auto_free)
    host.start()
    return tb, host


def log_ion_summary(tb):
    """Print how far the ions seen lie from the float64 fit, over the whole run."""
    model = tb.model
    accepted = sum(len(entry["fitted"]) for entry in model.frame_log)
    seen = sum(len(entry["ions"]) for entry in model.frame_log)
    deviations = model.position_deviations
    worst = max((max(abs(dx), abs(dy)) for dx, dy in deviations), default=0.0)
    tb.log.info("%d frames, %d ions seen, %d accepted by the float64 model, %d positions compared, "
                "largest offset %.5f px (limit %.5f)", len(model.frame_log), seen, accepted,
                len(deviations), worst, 1 / 64)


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


async def watch_head(tb, changes, stop):
    """Read RING_HEAD back to back and log the cycle of each change."""
    last = 0
    while not stop:
        head = await tb.read_ok(REGS.RING_HEAD)
        if head is not None and head != last:
            changes.append((tb.cycle, head))
            last = head


async def finish(tb, host, events="sourced"):
    """Compare records, events, counters and irq with the model, then fail on any error.

    events is "exact" where frames were sent one at a time, "sourced" where
    they overlapped, and "held" where the result stream was held for long."""
    host.stop()
    await host.collect()
    counters = {}
    for name in ("CNT_FRAMES_ACCEPTED", "CNT_RECORD_OVERFLOW", "CNT_EVENTS_DROPPED", "CNT_STATE_DROPPED"):
        counters[name] = await tb.read_ok(getattr(REGS, name))
    check_record_order(tb, host.records, counters["CNT_FRAMES_ACCEPTED"], counters["CNT_RECORD_OVERFLOW"])
    tb.log.info("%d records, %d events seen", len(host.records), len(tb.sink.events))
    tb.require_model()
    tb.sync_model()
    compare_records(tb, host.records, tb.model.records())
    tb.ion_checks()
    log_ion_summary(tb)
    names = masks = None
    if events == "exact":
        compare_events_exact(tb, tb.sink.events, tb.model.events())
        check_state_series(tb, tb.sink.events, tb.model.events())
    elif events == "sourced":
        compare_events_sourced(tb, tb.sink.events, tb.model.events())
        check_state_series(tb, tb.sink.events, tb.model.events())
    elif events == "held":
        # The model never holds the stream, so drops are checked against the rules instead
        dropped = check_events_held(tb, tb.sink.events, tb.model.events(), counters["CNT_EVENTS_DROPPED"],
                                    history=tb.model.tracker.search.history)
        check_state_series(tb, tb.sink.events, tb.model.events(), counters["CNT_STATE_DROPPED"])
        names = [name for name, _ in REGS.counters() if name not in ("CNT_EVENTS_DROPPED", "CNT_STATE_DROPPED")]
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
