"""pxt_result: record outcome in the cycle after the last response, errors on the first
and last burst, a ring of two slots."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from result_bench import (EV_ERROR, RESP_DECERR, RESP_SLVERR, ResultBench, bursts_of, make_record,
                          record_words)


async def watch_finish(dut, seen):
    """Every record-written or write-error pulse must follow a response handshake."""
    handshake_before = False
    cycle = 0
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        if not int(dut.rst_n.value):
            handshake_before = False
            continue
        finished = int(dut.count_record_written.value) or int(dut.count_write_error.value)
        if finished:
            assert handshake_before, f"cycle {cycle}: record finished, no response the cycle before"
            seen.append(cycle)
        handshake_before = bool(int(dut.bvalid.value) and int(dut.bready.value))


@cocotb.test()
async def test_finish_timing_two_slots(dut):
    """Late responses, SLVERR on the first burst of a full record, DECERR on the last,
    then a ring of two slots that fills and is freed by a tail write."""
    bench = ResultBench(dut, 51)
    bench.slots = 2
    bench.axi.p_aw, bench.axi.p_w, bench.axi.b_latency = 0.7, 0.7, (10, 40)
    await bench.start()
    finished = []
    cocotb.start_soon(watch_finish(dut, finished))

    full = len(bursts_of(record_words(64)))
    bench.axi.fail[0] = RESP_SLVERR
    bench.axi.fail[2 * full - 1] = RESP_DECERR
    recs = [make_record(bench.rng, 300 + k, n) for k, n in enumerate([64, 64, 5, 7])]
    for rec in recs:
        bench.send(rec)
    await bench.run_until_idle()
    dut._log.info("outcomes %s", [rec["outcome"] for rec in recs])
    assert [rec["outcome"] for rec in recs] == ["error", "error", "written", "full"]
    assert bench.published == [(302, 0)], f"{bench.published}"
    assert int(dut.ring_head.value) == 1
    errors = [(e[2], e[3]) for e in bench.got_events if e[0] == EV_ERROR]
    assert errors == [(5, 300), (5, 301)], f"error events {errors}"

    dut._log.info("host reads slot 0, two more records")
    bench.tail = 1
    bench.drive_ring()
    later = [make_record(bench.rng, 310, 64), make_record(bench.rng, 311, 2)]
    for rec in later:
        bench.send(rec)
    await bench.run_until_idle()
    assert bench.published[1:] == [(310, 1)], f"{bench.published}"
    assert later[1]["outcome"] == "full"
    assert bench.totals == {"written": 2, "overflow": 4, "write_error": 2, "dropped": 0}, \
        f"{bench.totals}"
    assert len(finished) == 4, f"{len(finished)} records finished after a response"

