"""pxt_perm merged count of a held reorder at its limit"""

import cocotb

import perm_model
from perm_bench import PermBench
from perm_brute import EV_REORDER
from test_perm import SEED, HeldReorders, clean_read, expect

HELD = 18


@cocotb.test()
async def held_reorder_count_saturates(dut):
    """Eighteen reorders held behind an owed series: one event with a merged count of 15"""
    bench = PermBench(dut, dut._log)
    await bench.start()
    held_reorders = HeldReorders(bench, SEED * 7 + 17)
    await held_reorders.acquire()
    frames, crystal, output = held_reorders.frames, held_reorders.crystal, held_reorders.output
    declare = held_reorders.declare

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

    seen = await held_reorders.compare()
    merged = [m for k, m, _, _ in seen if k == EV_REORDER]
    expect(bench, perm_model.MAX_COUNT in merged,
           f"merged counts {merged}, none at {perm_model.MAX_COUNT}")
    bench.finish()
