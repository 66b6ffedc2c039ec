"""pxt_result: state report series taken whole or dropped whole."""

import cocotb

from result_bench import (EV_ERROR, EV_FRAME_DONE, EV_ION_LOST, EV_STATE_REPORT, QUEUE_DEPTH,
                          make_record, make_series)
from test_result_same_cycle import SourcesBench

EV_REORDER = 2
EV_ORDER_REPORT = 5
ERR_SOF_MID_LINE = 3
ERR_CAL = 6


def events_of(bench):
    return [tuple(e[:4]) for e in bench.got_events]


def series_events(series):
    return [(EV_STATE_REPORT, 0, p, series["frame"]) for p in series["payloads"]]


def state_counts(bench):
    return bench.events.state_taken, bench.state_drops_seen


async def fill_queue(bench, entries, first_frame):
    """Hold the stream and queue one calibration error a cycle."""
    bench.res_hold = True
    start = bench.cycle_no + 1
    for n in range(entries):
        bench.err_events.append((start + n, ERR_CAL, first_frame + n))
    await bench.cycles(entries + 2)
    assert len(bench.events.queue) == entries, f"{len(bench.events.queue)} events queued"


@cocotb.test()
async def test_series_fits(dut):
    """Series of one to seven events into an empty queue leave whole, in report order."""
    bench = SourcesBench(dut, 81)
    bench.p_res = 0.6
    await bench.start()
    want = []
    for n, tracks in enumerate((0, 1, 10, 11, 33, 60, 64)):
        series = make_series(bench.rng, 200 + n, tracks)
        bench.state_reports.append((bench.cycle_no + 1, series))
        want += series_events(series)
        await bench.run_until_idle()
        dut._log.info("%d tracks: %d events delivered", tracks, len(series["payloads"]))
    assert events_of(bench) == want, f"events {events_of(bench)}"
    assert state_counts(bench) == (7, 0), f"taken and dropped {state_counts(bench)}"


@cocotb.test()
async def test_series_does_not_fit(dut):
    """Behind six queued events a series of three is dropped whole and counted, one of
    two then fills the queue exactly."""
    bench = SourcesBench(dut, 82)
    await bench.start()
    await fill_queue(bench, QUEUE_DEPTH - 2, 300)

    over = make_series(bench.rng, 310, 25)
    exact = make_series(bench.rng, 311, 20)
    bench.state_reports.append((bench.cycle_no + 1, over))
    await bench.cycles(3)
    assert state_counts(bench) == (0, 1), f"taken and dropped {state_counts(bench)}"
    assert bench.events.state_drop_causes == ["room"]
    dut._log.info("series of %d dropped behind %d events", len(over["payloads"]),
                  QUEUE_DEPTH - 2)
    bench.state_reports.append((bench.cycle_no + 1, exact))
    await bench.cycles(3)
    assert len(bench.events.queue) == QUEUE_DEPTH, "queue not full after the exact fit"
    bench.res_hold = False
    await bench.run_until_idle()

    want = [(EV_ERROR, 0, ERR_CAL, 300 + n) for n in range(QUEUE_DEPTH - 2)]
    want += series_events(exact)
    assert events_of(bench) == want, f"events {events_of(bench)}"
    assert state_counts(bench) == (1, 1), f"taken and dropped {state_counts(bench)}"


@cocotb.test()
async def test_series_pending_occupied(dut):
    """While pending registers drain into a queue with a free entry, a one-event series
    that would fit is dropped because a pending register is occupied."""
    bench = SourcesBench(dut, 83)
    await bench.start()
    await fill_queue(bench, QUEUE_DEPTH, 400)

    cyc = bench.cycle_no + 1
    bench.track_events.append((cyc, EV_ION_LOST, 4, 410))
    bench.perm_events.append((cyc, EV_REORDER, 0, 0x000208, 411))
    bench.err_events.append((cyc + 1, ERR_SOF_MID_LINE, 412))
    await bench.cycles(4)
    assert len(bench.events.order) == 3, f"pending {bench.events.order}"

    # Release the stream: from the next cycle one entry leaves and one pending
    # register drains each cycle, so the queue keeps one free entry
    bench.res_hold = False
    bench.p_res = 1.0
    await bench.step()
    assert bench.events.order, "pending registers drained too early"
    series = make_series(bench.rng, 420, 4)
    bench.state_reports.append((bench.cycle_no + 1, series))
    await bench.run_until_idle()
    assert state_counts(bench) == (0, 1), f"taken and dropped {state_counts(bench)}"
    assert bench.events.state_drop_causes == ["pending"], \
        f"drop causes {bench.events.state_drop_causes}"
    got = events_of(bench)
    assert not [e for e in got if e[0] == EV_STATE_REPORT], f"series delivered: {got}"
    assert [e[0] for e in got[QUEUE_DEPTH:]] == [EV_ION_LOST, EV_REORDER, EV_ERROR], \
        f"events after the queued ones {got[QUEUE_DEPTH:]}"

    dut._log.info("pending registers empty: the same series is taken")
    bench.state_reports.append((bench.cycle_no + 1, series))
    await bench.run_until_idle()
    assert events_of(bench)[-len(series["payloads"]):] == series_events(series)
    assert state_counts(bench) == (1, 1)


@cocotb.test()
async def test_series_same_cycle(dut):
    """A series raised with a frame done, an ion lost, an error and a reorder leaves
    behind all four. An order report offered in the cycle of the series goes ahead
    of it, one offered a cycle later behind it."""
    bench = SourcesBench(dut, 84)
    bench.axi.b_latency = (6, 6)
    await bench.start()
    bench.send(make_record(bench.rng, 500, 2))
    await bench.until_written()

    cyc = bench.cycle_no + 1
    series = make_series(bench.rng, 501, 32)
    bench.track_events.append((cyc, EV_ION_LOST, 7, 502))
    bench.err_events.append((cyc, ERR_SOF_MID_LINE, 503))
    bench.perm_events.append((cyc, EV_REORDER, 0, 0x123456, 504))
    bench.state_reports.append((cyc, series))
    await bench.run_until_idle()
    want = [(EV_FRAME_DONE, 0, 0, 500), (EV_ION_LOST, 0, 7, 502),
            (EV_ERROR, 0, ERR_SOF_MID_LINE, 503), (EV_REORDER, 0, 0x123456, 504)]
    want += series_events(series)
    assert events_of(bench) == want, f"events {events_of(bench)}"

    dut._log.info("order reports in the cycle of the series and in the cycle after")
    first = len(bench.got_events)
    series = make_series(bench.rng, 510, 15)
    bench.state_reports.append((bench.cycle_no + 1, series))
    bench.report = (EV_ORDER_REPORT, 0, 0x40_0011, 511, 1)
    await bench.step()
    assert bench.report is None, "report not taken in the cycle of the series"
    bench.report = (EV_ORDER_REPORT, 0, 0x40_0022, 512, 1)
    await bench.step()
    assert bench.report is None, "report not taken in the cycle after the series"
    await bench.run_until_idle()
    want = [(EV_ORDER_REPORT, 0, 0x40_0011, 511)] + series_events(series) \
        + [(EV_ORDER_REPORT, 0, 0x40_0022, 512)]
    assert events_of(bench)[first:] == want, f"events {events_of(bench)[first:]}"
    assert state_counts(bench) == (2, 0)


@cocotb.test()
async def test_series_behind_events_no_room(dut):
    """Events of the series' cycle take the room first: behind two queued events and
    four raised ones a series of three is dropped while the four are queued, and a
    series of two fits."""
    bench = SourcesBench(dut, 85)
    bench.axi.b_latency = (4, 4)
    await bench.start()
    for size, taken in ((3, False), (2, True)):
        bench.res_hold = True
        cyc = bench.cycle_no + 1
        bench.err_events.append((cyc, ERR_CAL, 601))
        bench.track_events.append((cyc + 1, EV_ION_LOST, 1, 602))
        await bench.cycles(3)
        bench.send(make_record(bench.rng, 600 + 10 * size, 1))
        await bench.until_written()
        assert len(bench.events.queue) == 2, f"{len(bench.events.queue)} events queued"
        cyc = bench.cycle_no + 1
        bench.track_events.append((cyc, EV_ION_LOST, 2, 603))
        bench.err_events.append((cyc, ERR_SOF_MID_LINE, 604))
        bench.perm_events.append((cyc, EV_REORDER, 0, 0x000111, 605))
        series = make_series(bench.rng, 606, 10 * size)
        bench.state_reports.append((cyc, series))
        await bench.cycles(4)
        bench.res_hold = False
        before = len(bench.got_events)
        await bench.run_until_idle()
        kinds = [e[0] for e in bench.got_events[before:]]
        dut._log.info("series of %d: events %s", size, kinds)
        assert (EV_STATE_REPORT in kinds) == taken, f"series of {size}: {kinds}"
        assert kinds.count(EV_ION_LOST) == 2 and kinds.count(EV_REORDER) == 1
        assert kinds.count(EV_FRAME_DONE) == 1, f"frame done missing: {kinds}"
    assert state_counts(bench) == (1, 1), f"taken and dropped {state_counts(bench)}"
    assert bench.events.state_drop_causes == ["room"]


@cocotb.test()
async def test_series_random(dut):
    """Random series, events, order reports, records and stream stalls against the
    queue model, with the stream held now and then."""
    bench = SourcesBench(dut, 86)
    bench.slots = 64
    bench.host_follow = True
    await bench.start()
    rng = bench.rng
    frame = 700
    for phase, (p_res, cycles) in enumerate(((0.9, 600), (0.3, 900), (0.0, 150), (0.7, 600))):
        bench.p_res = p_res
        for _ in range(cycles):
            cyc = bench.cycle_no + 1
            if rng.random() < 0.06:
                bench.state_reports.append((cyc, make_series(rng, frame, rng.randint(0, 64))))
            if rng.random() < 0.05:
                bench.track_events.append((cyc, EV_ION_LOST, rng.randrange(64), frame))
            if rng.random() < 0.03:
                bench.err_events.append((cyc, rng.randrange(5), frame))
            if rng.random() < 0.02:
                bench.perm_events.append((cyc, EV_REORDER, 0, rng.getrandbits(24), frame))
            if bench.report is None and rng.random() < 0.02:
                bench.report = (EV_ORDER_REPORT, 0, rng.getrandbits(23), frame, 1)
            if rng.random() < 0.01:
                bench.send(make_record(rng, frame, rng.randint(1, 8)))
            frame += int(rng.random() < 0.1)
            await bench.step()
        dut._log.info("phase %d: %d series taken, %d dropped", phase, *state_counts(bench))
    bench.p_res = 1.0
    for _ in range(200):
        if bench.report is None:
            break
        await bench.step()
    await bench.run_until_idle()
    taken, dropped = state_counts(bench)
    assert taken > 20 and dropped > 5, f"taken {taken}, dropped {dropped}"
    delivered = len([e for e in bench.got_events if e[0] == EV_STATE_REPORT])
    dut._log.info("%d series taken (%d events), %d dropped and counted", taken, delivered,
                  dropped)
