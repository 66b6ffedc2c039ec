"""pxt_perm merged count of a held reorder at its limit"""

import random

import cocotb

import perm_model
from perm_bench import PermBench
from perm_brute import EV_ORDER_REPORT, EV_REORDER
from perm_stimulus import Crystal
from test_perm import SEED, Frames, acquire, clean_read, expect, format_events

HELD = 18


@cocotb.test()
async def held_reorder_count_saturates(dut):
    """Eighteen reorders held behind an owed series: one event with a merged count of 15"""
    rng = random.Random(SEED * 7 + 17)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=2000, reorder_frames=1)
    crystal = Crystal(rng, [0, 1, 0, 0, 1, 1, 0, 1])
    await frames.send(crystal.beats(read=clean_read), clear=1)
    await acquire(frames, crystal, 2)
    output = perm_model.ReorderOutput()

    async def declare(site, merge=False):
        number = frames.number
        if merge:
            bench.merge_next.add(number)
        crystal.swap(site)
        outcome = await frames.send(crystal.beats(read=clean_read))
        expect(bench, outcome.declared, f"frame {number}: swap at {site} not declared")
        output.declare(number, outcome.events[0][1], outcome.entries)
        if merge and output.sent[-1][3] == number:
            output.merged()
        return number

    # Hold the reports, so that the series of a merged reorder stays owed
    bench.report_hold = True
    await declare(1, merge=True)
    await frames.send(crystal.beats(read=clean_read))
    for count in range(HELD):
        await declare(2 if count % 2 == 0 else 5)
    dut._log.info("%d reorders declared while the series was owed", HELD)
    await bench.drain(60)

    # Let the series and the held reorder out
    bench.report_hold = False
    await bench.drain(300)
    output.series_done()
    bench.report_hold = True
    await bench.drain(40)
    if output.owed is not None:
        bench.report_hold = False
        await bench.drain(300)
        output.series_done()

    bench.report_hold = False
    await bench.drain(200)
    seen = [(e["kind"], e["merged"], e["payload"], e["frame"]) for e in bench.events
            if e["kind"] in (EV_REORDER, EV_ORDER_REPORT)]
    for event in seen:
        dut._log.info("kind %d merged %d payload %06x frame %#x", *event)
    expect(bench, seen == output.sent, f"reorder and report events {format_events(seen)}, "
                                       f"model {format_events(output.sent)}")
    merged = [m for k, m, _, _ in seen if k == EV_REORDER]
    expect(bench, perm_model.MAX_COUNT in merged,
           f"merged counts {merged}, none at {perm_model.MAX_COUNT}")
    bench.finish()
