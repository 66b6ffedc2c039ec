"""pxt_track with pxt_assign: directed tests for faults that test_track.py let through."""

import cocotb

from test_track import Bench
from track_model import Frame, Ion, Live

# Largest ion position and window
POS_MAX = (1 << 18) - 1
WIDTH_MAX = (1 << 10) - 1
HEIGHT_MAX = (1 << 8) - 1


@cocotb.test()
async def test_position_saturation(dut):
    """One track driven to the ends of the 20-bit position range, in x and y."""
    bench = Bench(dut, 31)
    await bench.start()
    live = Live(alpha=0xFF, beta=0xFF, coast_limit=40, skip_site=0xFFFF, skip_ion=0xFFFF)
    frame_num = 0

    async def frame(ions, label):
        nonlocal frame_num
        await bench.frame(Frame(frame_num, ions, ion_count=1, width=WIDTH_MAX, height=HEIGHT_MAX),
                          live, label)
        frame_num += 1

    # Start at the origin, then jump to the far corner so the velocity saturates
    await frame([Ion(x=0, y=0)], "origin")
    await frame([Ion(x=POS_MAX, y=POS_MAX)], "far corner")

    # Coast until the prediction saturates high
    for n in range(12):
        await frame([], f"coast up {n}")
    top = bench.model.tracks[0]
    assert (top.x, top.y) == ((1 << 19) - 1, (1 << 19) - 1), f"no high saturation: {top}"

    # Turn back, then coast until the prediction saturates low
    await frame([Ion(x=0, y=0)], "back to origin")
    for n in range(20):
        await frame([], f"coast down {n}")
    low = bench.model.tracks[0]
    assert (low.x, low.y) == (-(1 << 19), -(1 << 19)), f"no low saturation: {low}"

    # Match again from the saturated prediction
    await frame([Ion(x=256, y=256)], "recapture")
    await frame([Ion(x=512, y=256)], "settle")
