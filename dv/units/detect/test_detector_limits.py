"""Detector differences beyond 16 bits, which saturate before the filter."""

import cocotb
import numpy as np

from det_env import Frame
from det_model import background
from test_detector import run_frames

BRIGHT = 32766
DARK = -32767
BLOCK = 2


def sky(rng, width, height, level, marks, mark_level):
    """A noisy sky near one end of the code range with 2 x 2 marks at the other end."""
    low, high = (level, level + 200) if level < 0 else (level - 200, level + 1)
    pix = rng.integers(low, high, size=(height, width)).astype(np.int64)
    for x, y in marks:
        pix[y:y + BLOCK, x:x + BLOCK] = mark_level
    return pix


@cocotb.test()
async def test_difference_saturation(dut):
    """Pixel minus background above +32767 and below -32768 for every box width."""
    rng = np.random.default_rng(707)
    frames = []
    for box_width in (3, 5, 7):
        bright = sky(rng, 32, 8, DARK, [(4, 3), (12, 4), (20, 2), (27, 5)], BRIGHT)
        dark = sky(rng, 32, 8, BRIGHT, [(5, 2), (13, 5), (22, 3)], DARK)
        frames.append(Frame(bright, box_width=box_width, threshold=1000,
                            label=f"bright on dark, box {box_width}"))
        frames.append(Frame(dark, box_width=box_width, threshold=-(1 << 23),
                            label=f"dark on bright, box {box_width}"))

    # Check that every frame saturates and finds candidates in the model
    for frame in frames:
        diff = frame.pix - background(frame.pix, frame.box_width)
        dut._log.info("frame %s: difference %d to %d, %d expected candidates%s", frame.label,
                      diff.min(), diff.max(), len(frame.expected),
                      ", overflow" if frame.overflow else "")
        assert diff.max() > 32767 or diff.min() < -32768, f"{frame.label} does not saturate"
        assert frame.expected, f"{frame.label} has no candidate"
    await run_frames(dut, 7, frames, ready_prob=0.8)
