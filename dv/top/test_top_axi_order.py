"""AXI4 write order: a subordinate that waits for write data before it takes the address"""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from env.axi_mem import OKAY
from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import chain_frames
from env.scoreboard import KIND_FRAME_DONE, describe_event
from env.tb import seed_from_env

# Cycles a record may take once its frame is in, before the run counts as hung
HANG_CYCLES = 30_000


class WriteWatch:
    """Counts the cycles in which awvalid and wvalid are high, and how long awvalid has waited."""

    def __init__(self, tb):
        self.tb = tb
        self.running = True
        self.awvalid_cycles = 0
        self.wvalid_cycles = 0
        self.aw_wait = 0
        cocotb.start_soon(self.run())

    async def run(self):
        port = self.tb.memory.port
        while self.running:
            await RisingEdge(self.tb.dut.clk)
            awvalid = port["awvalid"].get() == 1
            awready = port["awready"].get() == 1
            self.awvalid_cycles += awvalid
            self.wvalid_cycles += port["wvalid"].get() == 1
            self.aw_wait = self.aw_wait + 1 if awvalid and not awready else 0

    def stop(self):
        self.running = False


async def wait_records(tb, count, watch, limit):
    """Wait until the camera is empty and count records are published, or fail the run with the state of the writes."""
    start = tb.cycle
    while tb.cycle - start < limit:
        if not tb.camera.pending():
            head = await tb.read_ok(REGS.RING_HEAD)
            if head is not None and head >= count:
                return head
        await tb.wait_cycles(64)
    head = await tb.read_ok(REGS.RING_HEAD)
    status = await tb.read_ok(REGS.STATUS)
    port = tb.memory.port
    message = (f"hang: {tb.cycle - start} cycles after the first pixel, {len(tb.camera.taken)} pixels taken, "
               f"RING_HEAD {head}, "
               f"STATUS.RING_BUSY {int(bool(status & REGS.STATUS_RING_BUSY))}, "
               f"awvalid {port['awvalid'].get()} (waiting {watch.aw_wait} cycles), wvalid {port['wvalid'].get()}, "
               f"{watch.wvalid_cycles} cycles with wvalid high, {len(tb.memory.bursts)} addresses taken")
    tb.checker.error(tb.cycle, message)
    tb.report_errors()


def data_ahead(memory):
    """Bursts whose first beat was taken before their address."""
    first = {}
    for cycle, _, index in memory.writes:
        first.setdefault(index, cycle)
    return sum(1 for burst in memory.bursts if burst.index in first and first[burst.index] < burst.cycle)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def awready_after_wvalid(dut):
    """One flat frame, awready held low until wvalid was seen: the record is published"""
    seed = seed_from_env(1101)
    width, height, ions = 24, 8, 3
    tb, host = await bring_up(dut, seed, width, height, ions, ring_slots=8, ring_base=0x0050_0000,
                              awready=1.0, wready=1.0, b_latency=(0, 0))
    memory = tb.memory
    memory.awready_waits_for_w = 1.0
    watch = WriteWatch(tb)

    # Send one frame of flat background
    tb.extend_watchdog(HANG_CYCLES + 20_000, "with the flat frame's record owed")
    tb.camera.send(frame_beats(np.full((height, width), 20, dtype=np.uint16)))
    dut._log.info("cycle %d: frame sent, waiting up to %d cycles for its record", tb.cycle, HANG_CYCLES)
    head = await wait_records(tb, 1, watch, HANG_CYCLES)
    records = await tb.read_ok(REGS.CNT_RECORDS)
    dut._log.info("cycle %d: RING_HEAD %d, CNT_RECORDS %d, %d bursts, %d with data ahead of the address",
                  tb.cycle, head, records, len(memory.bursts), data_ahead(memory))

    # Compare with the model: one record, its frame-done event, the counters
    await drain(tb, host)
    watch.stop()
    tb.sync_model()
    tb.checker.expect(len(tb.model.records()) == 1, tb.cycle, f"model has {len(tb.model.records())} records, 1 wanted")
    done = [event for event in tb.sink.events if event >> 60 == KIND_FRAME_DONE]
    dut._log.info("cycle %d: events %s", tb.cycle, [describe_event(event) for event in tb.sink.events])
    tb.checker.expect(len(done) == 1, tb.cycle, f"{len(done)} frame-done events, 1 wanted")
    tb.checker.expect(all(burst.resp == OKAY for burst in memory.bursts), tb.cycle, "a burst answered other than OKAY")
    await finish(tb, host, events="exact")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def awready_waits_on_some_bursts(dut):
    """Eight frames of ten ions, awready waiting for wvalid on about half the bursts, random ready and latency"""
    seed = seed_from_env(1102)
    width, height, ions, count = 96, 16, 10, 8
    tb, host = await bring_up(dut, seed, width, height, ions, ring_slots=16, awready=0.7, wready=0.6,
                              b_latency=(0, 12), result_ready=0.8)
    memory = tb.memory
    memory.awready_waits_for_w = 0.5
    watch = WriteWatch(tb)
    images = chain_frames(ions, count, width, height, seed)

    # Send the frames back to back
    limit = count * width * height + HANG_CYCLES
    tb.extend_watchdog(limit + 20_000, f"with {count} frames sent")
    for image in images:
        tb.camera.send(frame_beats(image))
    dut._log.info("cycle %d: %d frames sent, waiting up to %d cycles for their records", tb.cycle, count, limit)
    await wait_records(tb, count, watch, limit)
    await drain(tb, host)
    watch.stop()

    # The mix must hold bursts of both kinds
    waited = sum(memory.waiting_bursts[: len(memory.bursts)])
    dut._log.info("cycle %d: %d bursts, %d whose address waited for wvalid, %d with data ahead of the address",
                  tb.cycle, len(memory.bursts), waited, data_ahead(memory))
    tb.checker.expect(0 < waited < len(memory.bursts), tb.cycle,
                      f"{waited} of {len(memory.bursts)} bursts waited for wvalid, a mix wanted")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def wready_after_awready(dut):
    """Eight frames of ten ions, wready raised only behind an accepted address: the other legal order"""
    seed = seed_from_env(1103)
    width, height, ions, count = 96, 16, 10, 8
    tb, host = await bring_up(dut, seed, width, height, ions, ring_slots=16, awready=0.5, wready=0.7,
                              b_latency=(0, 12), result_ready=0.8)
    memory = tb.memory
    memory.wready_waits_for_aw = True
    watch = WriteWatch(tb)
    images = chain_frames(ions, count, width, height, seed)

    # Send the frames back to back
    limit = count * width * height + HANG_CYCLES
    tb.extend_watchdog(limit + 20_000, f"with {count} frames sent")
    for image in images:
        tb.camera.send(frame_beats(image))
    dut._log.info("cycle %d: %d frames sent, waiting up to %d cycles for their records", tb.cycle, count, limit)
    await wait_records(tb, count, watch, limit)
    await drain(tb, host)
    watch.stop()

    # No beat may have been taken ahead of its address
    ahead = data_ahead(memory)
    dut._log.info("cycle %d: %d bursts, %d with data ahead of the address", tb.cycle, len(memory.bursts), ahead)
    tb.checker.expect(ahead == 0, tb.cycle, f"{ahead} bursts took data ahead of their address")
    await finish(tb, host)
