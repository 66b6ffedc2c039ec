"""Detector tests of the right window edge with negative filter outputs."""

import cocotb
import numpy as np

from det_env import Frame
from test_detector import run_frames


def negative_noise(rng, width, height):
    """Noise whose filtered maxima are mostly below zero, with no bright spot."""
    return rng.integers(-3000, -1000, size=(height, width)).astype(np.int64)


@cocotb.test()
async def test_right_edge_negative(dut):
    """Local maxima on the last column below zero, found with a negative threshold."""
    rng = np.random.default_rng(909)
    frames = []
    for n, (width, height) in enumerate([(16, 8), (24, 8), (18, 10), (32, 12), (17, 9)]):
        pix = negative_noise(rng, width, height)
        frame = Frame(pix, box_width=3, threshold=-(1 << 23), label=f"negative{n}")
        right = [c for c in frame.expected if c[0] == width - 1]
        dut._log.info("frame %s: %d candidates, %d on the last column", frame.label,
                      len(frame.expected), len(right))
        frames.append(frame)
    assert sum(1 for f in frames for c in f.expected if c[0] == f.width - 1) >= 5
    assert not any(f.overflow for f in frames)
    await run_frames(dut, 9, frames, ready_prob=0.8)
