"""Directed top-level tests of ingest, frame store and detector corner cases"""

import cocotb
import numpy as np

from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import SCENE_SETUP
from env.tb import seed_from_env
from review_util import model_frame_beats, model_malformed_beats, read_registers

# A threshold far below any filter output makes every local maximum a candidate
THRESHOLD_ALL = (1 << 24) - 100_000
IDENTITY_TAPS = 0xFF


def noise_frames(rng, count, width, height):
    """Flat noise around the camera offset, with a local maximum every few pixels."""
    low = SCENE_SETUP["cal_offset"]
    return [rng.integers(low, low + 400, size=(height, width)).astype(np.uint16) for _ in range(count)]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def cand_overflow_then_abort(dut):
    """A frame that finds more than 128 candidates and is aborted on its last line counts no overflow"""
    seed = seed_from_env(2101)
    width, height, ions = 256, 16, 4
    extra = ((REGS.DET_BOX, 3), (REGS.DET_TAPS, IDENTITY_TAPS), (REGS.DET_THRESHOLD, THRESHOLD_ALL))
    tb, host = await bring_up(dut, seed, width, height, ions, extra=extra)
    images = noise_frames(np.random.default_rng(seed), 2, width, height)

    # Send a frame whose last line is long, then a clean one
    tb.camera.send(model_malformed_beats(images[0], "long_line", line=height - 1))
    tb.camera.send(model_frame_beats(images[1]))
    accepted, records, overflow = await drain(tb, host)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)

    # Check the counters, then everything against the model
    values = await read_registers(tb, ("CNT_ABORT_LONG_LINE", "CNT_FRAMES_ACCEPTED", "CNT_CAND_OVERFLOW"))
    dut._log.info("counters %s", values)
    wanted = {"CNT_ABORT_LONG_LINE": 1, "CNT_FRAMES_ACCEPTED": 1, "CNT_CAND_OVERFLOW": 1}
    for name, want in wanted.items():
        tb.checker.expect(values[name] == want, tb.cycle, f"{name} = {values[name]}, expected {want}")
    await finish(tb, host)
