"""2D mode: Kuhn-Munkres assignment at the top level"""

import sys

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS, REPO_ROOT
from env.scene import scene
from env.tb import seed_from_env

sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
from test_model import scipy_least_total

FLAG_PRESENT, FLAG_NEW = 1, 4


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def crystal_8_ions_against_scipy(dut):
    """A drifting 2x4 crystal in 2D mode: every record's total cost is scipy's least total"""
    seed = seed_from_env(1401)
    images, _ = scene("crystal", rows=2, columns=4, n_frames=8, height=32, width=96, seed=seed)
    # Let the crystal wander so that the tracks really move between frames
    rng = np.random.default_rng(seed)
    shifted = [np.roll(image, int(rng.integers(-1, 2)), axis=1) for image in images]
    tb, host = await bring_up(dut, seed, 96, 32, 8, mode=1, fit_iters=2, camera_gap=0.03,
                              extra=((REGS.ASSIGN_SKIP, 0x03000300),))
    for image in shifted:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    tb.sync_model()
    records = host.records
    compared = 0
    for entry, (_, frame, words) in zip(tb.model.frame_log, records):
        result = entry["result"]
        if not result.costs:
            continue
        want = scipy_least_total(result.costs, 0x300, 0x300, len(result.ions))
        total = (words[1] >> 16) & 0xFFFFFF
        matched = (words[1] >> 8) & 0xFF
        present = sum(1 for site in range(8)
                      if (words[5 + 2 * site] >> 40) & FLAG_PRESENT and not (words[5 + 2 * site] >> 40) & FLAG_NEW)
        dut._log.info("frame %d: total cost %d, scipy %d, %d matched, %d present", frame, total, want,
                      matched, present)
        tb.checker.expect(total == want, tb.cycle, f"frame {frame}: total cost {total}, scipy's least {want}")
        tb.checker.expect(matched == present, tb.cycle, f"frame {frame}: {matched} matched, {present} present")
        compared += 1
    tb.checker.expect(compared >= 6, tb.cycle, f"only {compared} frames had an assignment to compare")
    modes = {(words[0] >> 56) & 3 for _, _, words in records}
    tb.checker.expect(modes == {1}, tb.cycle, f"record mode bits {modes}")
    await finish(tb, host)
