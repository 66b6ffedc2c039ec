"""pxt_track with pxt_assign: a dark track under the top coast limit."""

import cocotb

from test_track import Bench
from track_model import Frame, Ion, Live

COAST_MAX = 255


@cocotb.test()
async def test_coast_limit_255(dut):
    """With a limit of 255 a dark track coasts past 255 frames, saturates and is never lost."""
    bench = Bench(dut, 41)
    await bench.start()
    live = Live(coast_limit=COAST_MAX)
    await bench.frame(Frame(0, [Ion(x=20 * 256, y=10 * 256)], ion_count=1), live, "seed")
    for n in range(1, COAST_MAX + 4):
        await bench.frame(Frame(n, [], ion_count=1), live, f"dark {n}")
    coast = (bench.records[-1][5][0] >> 48) & 0xFF
    dut._log.info("coast count %d after %d dark frames, %d events", coast, COAST_MAX + 3,
                  len(bench.events))
    assert coast == COAST_MAX, f"coast count {coast}"
    assert not bench.events, f"events {bench.events}"

