"""pxt_result: a tail write in the cycle of the fullness test, events raised together."""

import cocotb

from result_bench import (EV_ERROR, EV_FRAME_DONE, EV_ION_LOST, QUEUE_DEPTH, EventModel,
                          ResultBench, make_record, pack_event)

EV_REORDER = 2
EV_ORDER_REPORT = 5
ERR_SOF_MID_LINE = 3
ERR_CAL = 6


class SourceEventModel(EventModel):
    """The queue rules with the search's order report, which the queue takes only
    straight behind every event raised before its cycle."""

    def __init__(self):
        super().__init__()
        self.offer = None
        self.ready = False

    def cycle(self, raised, pop, series=None):
        count_after_pop = len(self.queue) - int(pop)
        pend_before = bool(self.order)
        popped = super().cycle(raised, pop, series)
        pushed = len(self.queue) - count_after_pop
        self.ready = not pend_before and not self.order and count_after_pop + int(pop) \
            + pushed < QUEUE_DEPTH
        if self.offer is not None and self.ready:
            self.queue.append(self.offer)
            self.offer = None
        return popped


class SourcesBench(ResultBench):
    """ResultBench with the search's event and report inputs, and records whose
    fullness test the test places itself."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.events = SourceEventModel()
        self.perm_events = []  # (cycle, kind, merged, payload, frame)
        self.report = None  # (kind, merged, payload, frame, carried) offered until taken
        self.defer = set()  # frames whose outcome plan_now decides

    async def start(self):
        await super().start()
        self.events = SourceEventModel()

    def plan_record(self, rec):
        if rec["frame"] not in self.defer:
            super().plan_record(rec)

    def plan_now(self, rec):
        """Decide the outcome of a deferred record against the ring as it is now."""
        head, tail = self.head, self.tail
        super().plan_record(rec)
        self.log.info("frame %d tested against head %d tail %d: %s", rec["frame"], head, tail,
                      rec["outcome"])

    async def step(self):
        dut = self.dut
        cyc = self.cycle_no + 1
        ready = int(dut.perm_report_ready.value)

        # Search event of this cycle, raised after the other three sources
        perm = None
        if self.perm_events and self.perm_events[0][0] <= cyc:
            _, kind, merged, payload, frame = self.perm_events.pop(0)
            dut.perm_event_valid.value = 1
            dut.perm_event.value = pack_event(kind, merged, payload, frame)
            perm = (kind, payload, frame)
        else:
            dut.perm_event_valid.value = 0

        # Order report, held until the queue takes it
        self.events.offer = self.report
        if self.report is not None:
            dut.perm_report_valid.value = 1
            dut.perm_report.value = pack_event(*self.report[:4])
        else:
            dut.perm_report_valid.value = 0

        await super().step()

        assert ready == int(self.events.ready), \
            f"cycle {cyc}: report ready {ready}, model {int(self.events.ready)}"
        if self.report is not None and ready:
            self.log.info("cycle %d: order report taken", cyc)
            self.report = None
        if perm is not None:
            self.raised_before.append(perm)

    async def until_written(self, limit=500):
        """Step until the record-written pulse shows for the coming cycle."""
        for _ in range(limit):
            await self.step()
            if int(self.dut.count_record_written.value):
                return
        raise AssertionError(f"no record written in {limit} cycles")


def kinds_of(bench):
    return [(e[0], e[1], e[2], e[3]) for e in bench.got_events]


async def tail_in_test_cycle(dut, seed, same_cycle):
    """Two-slot ring: frame 10 fills it and frame 11 waits. The host frees slot 0
    with a tail write whose access phase is either the cycle of frame 11's test
    (seen from the next cycle) or the cycle before (seen by the test)."""
    bench = SourcesBench(dut, seed)
    bench.slots = 2
    bench.axi.b_latency = (12, 12)
    await bench.start()

    first = make_record(bench.rng, 10, 1)
    waiting = make_record(bench.rng, 11, 1)
    later = make_record(bench.rng, 12, 1)
    bench.defer = {11}
    bench.send(first)
    bench.send(waiting)
    await bench.until_written()
    assert waiting in bench.in_flight and "outcome" not in waiting, "frame 11 not staged in time"
    dut._log.info("cycle %d: frame 10 published, frame 11 tested in this cycle",
                  bench.cycle_no + 1)

    # Access phase in the test cycle: the writer sees the tail from the next cycle
    if same_cycle:
        bench.plan_now(waiting)
        await bench.step()
        bench.tail = 1
        bench.drive_ring()
    else:
        bench.tail = 1
        bench.drive_ring()
        bench.plan_now(waiting)
    await bench.run_until_idle()

    bench.send(later)
    await bench.run_until_idle()
    return bench, [waiting["outcome"], later["outcome"]]


@cocotb.test()
async def test_tail_write_in_test_cycle(dut):
    """The test uses the tail before the write: frame 11 dropped, frame 12 written."""
    bench, outcomes = await tail_in_test_cycle(dut, 61, same_cycle=True)
    dut._log.info("outcomes of frames 11 and 12: %s", outcomes)
    assert outcomes == ["full", "written"], f"outcomes {outcomes}"
    assert bench.published == [(10, 0), (12, 1)], f"published {bench.published}"
    assert bench.totals["overflow"] == 1 and bench.totals["written"] == 2


@cocotb.test()
async def test_tail_write_before_test_cycle(dut):
    """A write one cycle earlier is used: frame 11 written, frame 12 finds the ring full."""
    bench, outcomes = await tail_in_test_cycle(dut, 62, same_cycle=False)
    dut._log.info("outcomes of frames 11 and 12: %s", outcomes)
    assert outcomes == ["written", "full"], f"outcomes {outcomes}"
    assert bench.published == [(10, 0), (11, 1)], f"published {bench.published}"
    assert bench.totals["overflow"] == 1 and bench.totals["written"] == 2


@cocotb.test()
async def test_events_same_cycle(dut):
    """Frame done, ion lost, a pixel stream error and a reorder raised in one cycle
    leave in that order."""
    bench = SourcesBench(dut, 63)
    bench.axi.b_latency = (6, 6)
    await bench.start()
    bench.send(make_record(bench.rng, 40, 2))
    await bench.until_written()

    cyc = bench.cycle_no + 1
    dut._log.info("cycle %d: every source raises an event", cyc)
    bench.track_events.append((cyc, EV_ION_LOST, 7, 41))
    bench.err_events.append((cyc, ERR_SOF_MID_LINE, 42))
    bench.perm_events.append((cyc, EV_REORDER, 0, 0x123456, 43))
    await bench.run_until_idle()

    got = kinds_of(bench)
    want = [(EV_FRAME_DONE, 0, 0, 40), (EV_ION_LOST, 0, 7, 41), (EV_ERROR, 0, ERR_SOF_MID_LINE, 42),
            (EV_REORDER, 0, 0x123456, 43)]
    dut._log.info("events %s", got)
    assert got == want, f"events {got}, expected {want}"


@cocotb.test()
async def test_events_same_cycle_one_free(dut):
    """With one free entry, the frame done raised together with an ion lost takes it
    and the ion lost goes to its pending register."""
    bench = SourcesBench(dut, 64)
    bench.axi.b_latency = (20, 20)
    await bench.start()
    bench.res_hold = True
    bench.send(make_record(bench.rng, 50, 1))
    first = bench.cycle_no + 1
    for n in range(QUEUE_DEPTH - 1):
        bench.err_events.append((first + n, ERR_CAL, 30 + n))
    await bench.until_written()
    assert len(bench.events.queue) == QUEUE_DEPTH - 1, \
        f"{len(bench.events.queue)} events queued before the frame done"

    cyc = bench.cycle_no + 1
    dut._log.info("cycle %d: frame done and ion lost with one free entry", cyc)
    bench.track_events.append((cyc, EV_ION_LOST, 9, 51))
    await bench.cycles(4)
    bench.res_hold = False
    await bench.run_until_idle()

    got = kinds_of(bench)
    want = [(EV_ERROR, 0, ERR_CAL, 30 + n) for n in range(QUEUE_DEPTH - 1)]
    want += [(EV_FRAME_DONE, 0, 0, 50), (EV_ION_LOST, 1, 9, 51)]
    dut._log.info("events %s", got)
    assert got == want, f"events {got}, expected {want}"
    assert bench.events.dropped == 0


@cocotb.test()
async def test_report_between_cycles(dut):
    """An order report taken in a cycle goes behind the ion lost raised in the cycle
    before and ahead of the error raised in its own cycle."""
    bench = SourcesBench(dut, 65)
    await bench.start()
    await bench.cycles(3)

    cyc = bench.cycle_no + 1
    bench.track_events.append((cyc, EV_ION_LOST, 3, 70))
    await bench.step()
    dut._log.info("cycle %d: report offered with an error raised in the same cycle", cyc + 1)
    bench.report = (EV_ORDER_REPORT, 0, 0x40_0000 | 0x25, 71, 1)
    bench.err_events.append((cyc + 1, ERR_SOF_MID_LINE, 72))
    await bench.step()
    assert bench.report is None, "report not taken in the cycle it was offered"
    await bench.run_until_idle()

    got = kinds_of(bench)
    want = [(EV_ION_LOST, 0, 3, 70), (EV_ORDER_REPORT, 0, 0x40_0025, 71),
            (EV_ERROR, 0, ERR_SOF_MID_LINE, 72)]
    dut._log.info("events %s", got)
    assert got == want, f"events {got}, expected {want}"
