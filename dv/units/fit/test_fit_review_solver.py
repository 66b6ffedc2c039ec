"""pxt_fitter solver review cases"""

import cocotb
import numpy as np

import fit_beats as fb
import fit_frames as ff
from fit_bench import FitBench, FrameCheck, expected_frame

# Above the largest FIT_CONVERGE threshold (Q8.8 pixels)
LARGE_STEP_PIXELS = 256.0


def flagged_centre_scene(converge_code):
    """One bright ion whose centre pixel is flagged, so that it starts at A = 1.

    The true position lies 0.3 pixel right of the window centre. The first
    Gauss-Newton step in x is then hundreds of pixels, because the position
    columns carry the factor A of a model that is far too faint.
    """
    rng = np.random.default_rng(7301)
    return ff.make_scene(rng, 32, 16, [15.3], [8.0], [20000], [0], (1.2,), 4, fit_iters=1,
                         converge_code=converge_code, centres=[(15, 8)], saturate=[(15, 8)])


async def fit_frames(dut, seed, converge_code, scenes):
    """Fit each scene as one frame at the given FIT_CONVERGE code and check it."""
    bench = FitBench(dut, seed, converge_code)
    await bench.start()
    expected = []
    for n, scene in enumerate(scenes):
        ctx, eof_ctx, results = bench.frame(scene)
        bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx))
        expected.append((ctx, eof_ctx, results))
    await bench.wait_frames(len(scenes))
    frames = bench.take_frames()
    check = FrameCheck(dut._log)
    for n, (got, scene, (ctx, eof_ctx, results)) in enumerate(zip(frames, scenes, expected)):
        check.check(f"frame {n}", got, scene, ctx, results, eof_ctx)
        for beat, res in zip(got["ions"], results):
            dut._log.info("FIT_CONVERGE %#06x: model step (%.1f, %.3f) pixels, converged %d, "
                          "fitter converged %d, clipped %d", converge_code, res.step[0],
                          res.step[1], int(res.converged), beat["ion"]["flags"]["converged"],
                          beat["ion"]["flags"]["clipped"])
    return check


def large_step_scene(converge_code):
    """The flagged-centre scene, with the model's step checked to pass the solver's range."""
    scene = flagged_centre_scene(converge_code)
    result = expected_frame(scene, 0)[1][0]
    assert not result.singular
    assert abs(result.step[0]) > LARGE_STEP_PIXELS, "scene no longer gives a large step"
    assert not result.converged
    return scene


@cocotb.test()
async def test_converged_below_step_limit(dut):
    """A step of hundreds of pixels is not converged at a threshold just under 32 pixels."""
    code = 0x1FFF
    dut._log.info("threshold %.4f pixels, below the step range of the solver", code / 256.0)
    check = await fit_frames(dut, 31, code, [large_step_scene(code)])
    check.report()


@cocotb.test()
async def test_converged_large_step(dut):
    """A step of hundreds of pixels is not converged at thresholds of 32 and 256 pixels.

    FIT_CONVERGE is Q8.8 pixels, so thresholds up to 256 pixels are valid.
    """
    problems = []
    for code in (0x2000, 0xFFFF):
        dut._log.info("threshold %.4f pixels", code / 256.0)
        check = await fit_frames(dut, 32, code, [large_step_scene(code)])
        check.report(strict=False)
        problems += [f"FIT_CONVERGE {code:#06x}: {line}"
                     for line in check.failures + check.position_failures]
    assert not problems, f"{len(problems)} problems: {problems}"
