"""pxt_track with pxt_assign: directed tests for faults that test_track.py let through."""

import cocotb

from test_track import Bench
from track_model import Frame, Ion, Live

# Largest ion position and window
POS_MAX = (1 << 18) - 1
WIDTH_MAX = (1 << 10) - 1
HEIGHT_MAX = (1 << 8) - 1
POS20_MAX = (1 << 19) - 1
POS20_MIN = -(1 << 19)
VEL_MAX = (1 << 15) - 1
VEL_MIN = -(1 << 15)


@cocotb.test()
async def test_position_saturation(dut):
    """One track driven to the ends of the 20-bit position range, in x and y."""
    bench = Bench(dut, 31)
    await bench.start()
    live = Live(alpha=0xFF, beta=0xFF, coast_limit=40, skip_site=0xFFFF, skip_ion=0xFFFF)
    frame_num = 0
    origin = [30000, 30000]

    async def frame(ions, label):
        nonlocal frame_num
        await bench.frame(Frame(frame_num, ions, ion_count=1, width=WIDTH_MAX, height=HEIGHT_MAX,
                                x0=origin[0], y0=origin[1]), live, label)
        frame_num += 1

    # Start at the origin, then jump to the far corner so the velocity saturates
    await frame([Ion(x=0, y=0)], "origin")
    await frame([Ion(x=POS_MAX, y=POS_MAX)], "far corner")
    track = bench.model.tracks[0]
    assert (track.vx, track.vy) == (VEL_MAX, VEL_MAX), f"no velocity saturation: {track}"

    # Move the window back by 1000 pixels: the shifted position plus the velocity saturates high
    origin[0] -= 1000
    origin[1] -= 1000
    await frame([], "window back, coast")
    top = bench.model.tracks[0]
    assert (top.x, top.y) == (POS20_MAX, POS20_MAX), f"no high saturation: {top}"
    for n in range(3):
        await frame([], f"coast high {n}")

    # Turn back to the origin so the velocity saturates low, then move the window forward
    await frame([Ion(x=0, y=0)], "back to origin")
    track = bench.model.tracks[0]
    assert (track.vx, track.vy) == (VEL_MIN, VEL_MIN), f"no low velocity saturation: {track}"
    origin[0] += 2040
    origin[1] += 2040
    await frame([], "window forward, coast")
    low = bench.model.tracks[0]
    assert (low.x, low.y) == (POS20_MIN, POS20_MIN), f"no low saturation: {low}"

    # Shifts alone past both ends
    origin[0] -= 8000
    await frame([], "shift high in x")
    track = bench.model.tracks[0]
    assert (track.x, track.y) == (POS20_MAX, POS20_MIN), f"shift saturation: {track}"
    origin[1] -= 8000
    origin[0] += 16000
    await frame([], "shift high in y, low in x")
    track = bench.model.tracks[0]
    assert (track.x, track.y) == (POS20_MIN, POS20_MAX), f"shift saturation: {track}"

    # Match again from the saturated prediction
    await frame([Ion(x=256, y=256)], "recapture")
    await frame([Ion(x=512, y=256)], "settle")
