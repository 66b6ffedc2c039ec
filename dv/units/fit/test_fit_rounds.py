"""pxt_fitter round by round on chains and a 2D crystal"""

import cocotb
import numpy as np

import fit_beats as fb
import fit_frames as ff
from fit_bench import FitBench, FrameCheck

ROUNDS = (1, 2, 3, 4)
FRAMES = 3
CHAIN_IONS = 8
CRYSTAL_SHAPE = (5, 4)
SIGNIFICANCE = 2.0


def scene_set(seed, kind, spacing, sigma):
    """The same frame fitted with 1 to 4 rounds, drawn once from the seed."""
    draw = np.random.default_rng(seed)
    photons = np.exp(draw.uniform(np.log(500.0), np.log(5000.0),
                                  CHAIN_IONS if kind == "chain" else int(np.prod(CRYSTAL_SHAPE))))
    background = float(draw.uniform(2.0, 20.0))
    scenes = []
    for rounds in ROUNDS:
        rng = np.random.default_rng(seed + 1)
        if kind == "chain":
            scene = ff.chain(rng, CHAIN_IONS, spacing, sigma, photons, background, jitter=0.2,
                             fit_iters=rounds)
        else:
            scene = ff.crystal(rng, *CRYSTAL_SHAPE, spacing, sigma, photons, background,
                               fit_iters=rounds)
        scenes.append(scene)
    return scenes


def paired_excess(later, first):
    """RMS(later) - RMS(first) over ions and its standard error, paired by ion."""
    later = np.asarray(later)
    first = np.asarray(first)
    rms_later = np.sqrt(later.mean())
    rms_first = np.sqrt(first.mean())
    diff = later - first
    error = diff.std(ddof=1) / np.sqrt(diff.size) / (rms_later + rms_first)
    return rms_later - rms_first, error


@cocotb.test()
async def test_rounds_against_truth(dut):
    """Chains at 2, 2.5 and 3 widths and 2D crystals at 2 and 3, widths 1.2 and 2.0, rounds 1 to 4"""
    cases = [(kind, spacing, sigma) for sigma in (1.2, 2.0)
             for kind, spacing in (("chain", 2.0), ("chain", 2.5), ("chain", 3.0), ("crystal", 2.0),
                                   ("crystal", 3.0))]
    bench = FitBench(dut, 31)
    await bench.start()
    bench.p_valid = 0.9
    bench.p_ready = 0.9
    check = FrameCheck(dut._log)
    missed = []
    for n, (kind, spacing, sigma) in enumerate(cases):
        # Square errors against the truth, per round, of the fitter and of the model
        fitter = {r: [] for r in ROUNDS}
        model = {r: [] for r in ROUNDS}
        for frame in range(FRAMES):
            scenes = scene_set(9100 + 100 * n + 10 * frame, kind, spacing, sigma)
            expected = []
            for rounds, scene in zip(ROUNDS, scenes):
                ctx, eof_ctx, results = bench.frame(scene)
                bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx))
                expected.append((ctx, eof_ctx, results))
            await bench.wait_frames(len(scenes))
            for rounds, got, scene, (ctx, eof_ctx, results) in zip(ROUNDS, bench.take_frames(),
                                                                   scenes, expected):
                check.check(f"{kind} {spacing} w, sigma {sigma}, frame {frame}, {rounds} rounds",
                            got, scene, ctx, results, eof_ctx)
                for beat, res, tx, ty in zip(got["ions"], results, scene.truth_x, scene.truth_y):
                    fitter[rounds] += [(beat["ion"]["x"] / 256 - tx) ** 2,
                                       (beat["ion"]["y"] / 256 - ty) ** 2]
                    model[rounds] += [(res.x - tx) ** 2, (res.y - ty) ** 2]

        # Judge the requirement on the fitter's own positions
        label = f"{kind} {spacing} w, sigma {sigma}"
        rms = [np.sqrt(np.mean(fitter[r])) for r in ROUNDS]
        rms_model = [np.sqrt(np.mean(model[r])) for r in ROUNDS]
        dut._log.info("%s: RMS by round %s pixel (model %s), %d ions", label,
                      " ".join(f"{v:.4f}" for v in rms), " ".join(f"{v:.4f}" for v in rms_model),
                      len(fitter[1]) // 2)
        for r in ROUNDS[1:]:
            excess, error = paired_excess(fitter[r], fitter[1])
            dut._log.info("%s: round %d against round 1 %+.4f pixel, standard error %.4f", label,
                          r, excess, error)
            if excess > SIGNIFICANCE * error:
                missed.append(f"{label}: RMS after round {r} {rms[r - 1]:.4f} exceeds round 1 "
                              f"{rms[0]:.4f} by {excess:.4f}, standard error {error:.4f}")
    check.report(strict=False)
    for line in missed:
        dut._log.error(line)
    problems = check.failures + check.position_failures + missed
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
