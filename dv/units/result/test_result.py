"""pxt_result: ring writes, ring full, write errors, backpressure, events, reset."""

import cocotb

from result_bench import (EV_ERROR, EV_FRAME_DONE, EV_ION_LOST, RESP_DECERR, RESP_SLVERR,
                          ResultBench, bursts_of, make_record, record_words)


class Frames:
    def __init__(self, rng):
        self.rng = rng
        self.next = 100

    def take(self):
        frame = self.next
        self.next += 1 + (self.rng.random() < 0.2)
        return frame


def records(bench, frames, counts):
    out = [make_record(bench.rng, frames.take(), n) for n in counts]
    for rec in out:
        bench.send(rec)
    return out


@cocotb.test()
async def test_records_wrap(dut):
    """Random ion counts, random AXI timing, a ring of five slots wrapped several times."""
    bench = ResultBench(dut, 11)
    bench.slots = 5
    bench.host_follow = True
    bench.axi.p_aw, bench.axi.p_w, bench.axi.b_latency = 0.7, 0.8, (0, 20)
    bench.p_rec, bench.p_res = 0.8, 0.7
    await bench.start()
    frames = Frames(bench.rng)
    counts = [1, 64, 6, 14, 2, 7] + [bench.rng.randint(1, 64) for _ in range(18)]
    records(bench, frames, counts)
    await bench.run_until_idle()
    assert len(bench.published) == len(counts), f"{len(bench.published)} records published"
    slots = [slot for _, slot in bench.published]
    assert slots == [k % 5 for k in range(len(counts))], f"slots {slots}"
    assert bench.totals["overflow"] == 0
    done = [e for e in bench.got_events if e[0] == EV_FRAME_DONE]
    assert [(e[2], e[3]) for e in done] == [(s, f) for f, s in bench.published]
    dut._log.info("%d records published over %d cycles", len(counts), bench.cycle_no)


@cocotb.test()
async def test_ring_full(dut):
    """A ring that fills: later records dropped and counted, slots left alone, order kept."""
    bench = ResultBench(dut, 12)
    bench.slots = 4
    bench.axi.b_latency = (2, 12)
    await bench.start()
    frames = Frames(bench.rng)
    first = records(bench, frames, [bench.rng.randint(1, 64) for _ in range(6)])
    await bench.run_until_idle()
    assert [f for f, _ in bench.published] == [r["frame"] for r in first[:3]]
    assert bench.totals["overflow"] == 3, f"overflow {bench.totals['overflow']}"
    assert int(dut.ring_head.value) == 3

    dut._log.info("host reads three slots")
    bench.tail = 3
    bench.drive_ring()
    later = records(bench, frames, [bench.rng.randint(1, 64) for _ in range(2)])
    await bench.run_until_idle()
    assert bench.published[3:] == [(later[0]["frame"], 3), (later[1]["frame"], 0)]
    for rec in first[1:3]:
        bench.check_slot(rec)
    assert bench.totals["overflow"] == 3
    assert int(dut.ring_head.value) == 1


@cocotb.test()
async def test_write_error(dut):
    """SLVERR on one burst and DECERR on a one-burst record: counted, not published,
    the slot reused by the next record."""
    bench = ResultBench(dut, 13)
    bench.slots = 8
    bench.axi.p_aw, bench.axi.p_w, bench.axi.b_latency = 0.6, 0.6, (0, 15)
    await bench.start()
    frames = Frames(bench.rng)
    counts = [40, 50, 30, 3, 20]
    # Bursts: 40 ions is 126 words (8 bursts); the second record's third burst fails
    serial = len(bursts_of(record_words(40))) + 2
    bench.axi.fail[serial] = RESP_SLVERR
    # The fourth record (3 ions, one burst) fails too
    serial = sum(len(bursts_of(record_words(n))) for n in counts[:3])
    bench.axi.fail[serial] = RESP_DECERR
    recs = records(bench, frames, counts)
    await bench.run_until_idle()
    assert bench.published == [(recs[0]["frame"], 0), (recs[2]["frame"], 1),
                               (recs[4]["frame"], 2)], f"{bench.published}"
    assert bench.totals["write_error"] == 2 and bench.totals["overflow"] == 2
    errors = [e for e in bench.got_events if e[0] == EV_ERROR]
    assert [(e[2], e[3]) for e in errors] == [(5, recs[1]["frame"]), (5, recs[3]["frame"])]
    assert int(dut.ring_head.value) == 3


@cocotb.test()
async def test_backpressure(dut):
    """Slow address and data acceptance and long response latency."""
    bench = ResultBench(dut, 14)
    bench.slots = 16
    bench.host_follow = True
    bench.axi.p_aw, bench.axi.p_w, bench.axi.b_latency = 0.2, 0.3, (0, 60)
    await bench.start()
    frames = Frames(bench.rng)
    counts = [bench.rng.randint(1, 64) for _ in range(10)]
    records(bench, frames, counts)
    await bench.run_until_idle(40000)
    assert len(bench.published) == len(counts)
    dut._log.info("track table stalled %d cycles in %d", bench.rec_stalls, bench.cycle_no)


@cocotb.test()
async def test_address_after_data(dut):
    """A subordinate that holds awready low until it sees wvalid: every record written."""
    bench = ResultBench(dut, 18)
    bench.slots = 8
    bench.host_follow = True
    bench.axi.aw_after_w = True
    bench.axi.p_aw, bench.axi.p_w, bench.axi.b_latency = 0.5, 0.6, (0, 10)
    await bench.start()
    frames = Frames(bench.rng)
    counts = [1, 64, 5, 14] + [bench.rng.randint(1, 64) for _ in range(4)]
    records(bench, frames, counts)
    await bench.run_until_idle()
    assert len(bench.published) == len(counts), f"{len(bench.published)} records published"
    dut._log.info("%d beats taken ahead of their address in %d cycles",
                  bench.axi.ahead, bench.cycle_no)
    assert bench.axi.ahead > 0, "no beat went ahead of its address"


@cocotb.test()
async def test_throughput(dut):
    """With a free bus, a full record streams in without a stall and records overlap."""
    bench = ResultBench(dut, 15)
    bench.slots = 16
    bench.host_follow = True
    bench.axi.b_latency = (8, 8)
    await bench.start()
    frames = Frames(bench.rng)
    records(bench, frames, [64] * 6)
    await bench.run_until_idle()
    assert len(bench.published) == 6
    # Two buffers take the first two records at once; later ones wait for a write
    # of 198 beats plus the response latency, less the time of their own words
    dut._log.info("6 records of %d words in %d cycles, %d stall cycles",
                  record_words(64), bench.cycle_no, bench.rec_stalls)
    assert bench.rec_stalls <= 4 * 40, f"{bench.rec_stalls} stall cycles"


@cocotb.test()
async def test_event_hold(dut):
    """The result stream held across many events: state changes merged, never lost,
    frame-done events dropped and counted, order kept."""
    bench = ResultBench(dut, 16)
    bench.slots = 64
    bench.host_follow = True
    bench.p_res = 0.9
    await bench.start()
    frames = Frames(bench.rng)
    rng = bench.rng

    async def burst_of_events(hold, cycles, rate=1.0):
        bench.res_hold = hold
        start = bench.cycle_no
        for c in range(cycles):
            cyc = start + c + 1
            if rng.random() < 0.15 * rate:
                bench.track_events.append((cyc, EV_ION_LOST, rng.randrange(64), frames.next))
            if rng.random() < 0.08 * rate:
                bench.err_events.append((cyc, rng.randrange(5), frames.next))
            if rng.random() < 0.02:
                records(bench, frames, [rng.randint(1, 4)])
            await bench.step()

    dut._log.info("stream held")
    await burst_of_events(True, 700)
    dut._log.info("stream released")
    await burst_of_events(False, 300)
    dut._log.info("stream slow, queue near full")
    bench.p_res = 0.3
    await burst_of_events(False, 600, rate=2.0)
    bench.p_res = 0.9
    dut._log.info("stream held again, short")
    await burst_of_events(True, 120)
    bench.res_hold = False
    await bench.run_until_idle()

    model = bench.events
    for kind in (EV_ION_LOST, EV_ERROR):
        assert model.delivered.get(kind, 0) == model.raised.get(kind, 0), \
            f"kind {kind}: raised {model.raised.get(kind, 0)}, delivered {model.delivered.get(kind, 0)}"
    merged = [e for e in bench.got_events if e[1] > 0]
    dropped = model.raised.get(EV_FRAME_DONE, 0) - \
        len([e for e in bench.got_events if e[0] == EV_FRAME_DONE])
    assert merged, "no event was merged"
    assert dropped == model.dropped == bench.seen["dropped"] > 0, \
        f"dropped {dropped}, model {model.dropped}, counted {bench.seen['dropped']}"
    assert any(e[1] == 15 for e in merged), "merge count never saturated"
    dut._log.info("%d messages, %d merged, %d frame-done events dropped",
                  len(bench.got_events), len(merged), dropped)


@cocotb.test()
async def test_reset_mid_burst(dut):
    """Reset while bursts are in flight, then a record offered in the first cycle after."""
    bench = ResultBench(dut, 17)
    bench.slots = 4
    bench.axi.p_w, bench.axi.b_latency = 0.5, (5, 10)
    await bench.start()
    frames = Frames(bench.rng)
    records(bench, frames, [64, 64])
    for _ in range(2000):
        await bench.step()
        if bench.axi.aw_serial >= 3 and bench.axi.aw:
            break
    assert bench.axi.aw, "no burst in flight"
    dut._log.info("reset at cycle %d with %d bursts awaiting data",
                  bench.cycle_no, len(bench.axi.aw))
    bench.rec_queue.clear()
    await bench.reset(5)
    assert int(dut.ring_head.value) == 0
    rec = make_record(bench.rng, frames.take(), 9)
    bench.send(rec)
    await bench.step()
    assert bench.rec_word is not None and bench.rec_word[1] == 1, \
        "first word not taken in the first cycle after reset"
    await bench.run_until_idle()
    assert bench.published[-1] == (rec["frame"], 0), f"{bench.published}"
    assert int(dut.ring_head.value) == 1
