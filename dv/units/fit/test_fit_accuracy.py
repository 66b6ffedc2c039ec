"""Position accuracy of pxt_fitter over the parameter grid"""

import json
import os

import cocotb
import numpy as np

import fit_beats as fb
import fit_frames as ff
from fit_bench import FitBench, FrameCheck, expected_frame

SIGMAS = (1.2, 1.4, 1.6, 1.8, 2.0)
PHOTONS = (500, 1000, 2000, 5000)
BACKGROUNDS = (2, 5, 10, 20)
WIDTH, HEIGHT = 128, 32
WITHIN_FRACTION = 0.999
RMS_RATIO = 0.05
DEFAULT_IONS = 900


def grid_cells(ions_wanted, seed):
    """Cells of the grid in a fixed shuffled order, repeated until enough ions are planned."""
    rng = np.random.default_rng(seed)
    cells = [(s, p, b) for s in SIGMAS for p in PHOTONS for b in BACKGROUNDS]
    order = rng.permutation(len(cells))
    planned = 0
    index = 0
    while planned < ions_wanted:
        yield cells[order[index % len(cells)]]
        planned += 50
        index += 1


def figures(errors, pixel=256.0):
    """Agreement with the model and RMS errors against truth, per coordinate."""
    dx = np.array([e[0] for e in errors]) / pixel
    dy = np.array([e[1] for e in errors]) / pixel
    out_x = np.array([e[2] for e in errors]) / pixel
    out_y = np.array([e[3] for e in errors]) / pixel
    model_x = np.array([e[4].x for e in errors])
    model_y = np.array([e[4].y for e in errors])
    truth_x = np.array([e[5] for e in errors])
    truth_y = np.array([e[6] for e in errors])
    within = (np.abs(dx) <= 1 / 64) & (np.abs(dy) <= 1 / 64)
    return {
        "ions": int(dx.size),
        "within_fraction": float(within.mean()),
        "outside": int((~within).sum()),
        "max_dx": float(np.abs(dx).max()),
        "max_dy": float(np.abs(dy).max()),
        "rms_fitter_x": float(np.sqrt(np.mean((out_x - truth_x) ** 2))),
        "rms_fitter_y": float(np.sqrt(np.mean((out_y - truth_y) ** 2))),
        "rms_model_x": float(np.sqrt(np.mean((model_x - truth_x) ** 2))),
        "rms_model_y": float(np.sqrt(np.mean((model_y - truth_y) ** 2))),
    }


@cocotb.test()
async def test_accuracy(dut):
    """At least 99.9% of ions within 1/64 pixel of the model, RMS against truth within 5%."""
    ions_wanted = int(os.environ.get("PXT_FIT_ACCURACY_IONS", DEFAULT_IONS))
    rng = np.random.default_rng(6100)
    bench = FitBench(dut, 61)
    await bench.start()
    bench.p_ready = 0.9
    check = FrameCheck(dut._log)
    frame_num = 0
    queued = []
    for sigma, photons, background in grid_cells(ions_wanted, 6101):
        pitch = float(rng.uniform(6.5, 9.0))
        scene = ff.grid_scene(rng, WIDTH, HEIGHT, pitch, sigma, photons, background)
        scene.ions = scene.ions[:64]
        scene.windows = scene.windows[:64]
        scene.truth_x = scene.truth_x[:64]
        scene.truth_y = scene.truth_y[:64]
        ctx, results = expected_frame(scene, frame_num)
        bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg))
        queued.append((scene, ctx, results, (sigma, photons, background)))
        frame_num += 1

        # Keep two frames in flight so the model and the simulator overlap
        if len(queued) >= 2:
            await bench.wait_frames(1)
            got = bench.take_frames()[0]
            scene, ctx, results, cell = queued.pop(0)
            check.check(f"frame {frame_num - 2} {cell}", got, scene, ctx, results)
            dut._log.info("frame %d (width %.1f, %d photons, background %d): %d ions checked, "
                          "%d so far", frame_num - 2, *cell, len(results), check.ions)
    while queued:
        await bench.wait_frames(1)
        got = bench.take_frames()[0]
        scene, ctx, results, cell = queued.pop(0)
        check.check(f"frame {frame_num - len(queued) - 1} {cell}", got, scene, ctx, results)

    result = figures(check.errors)
    rms_fitter = np.hypot(result["rms_fitter_x"], result["rms_fitter_y"])
    rms_model = np.hypot(result["rms_model_x"], result["rms_model_y"])
    result["rms_ratio_x"] = result["rms_fitter_x"] / result["rms_model_x"]
    result["rms_ratio_y"] = result["rms_fitter_y"] / result["rms_model_y"]
    dut._log.info("ions %d, within 1/64 pixel of the model: %.4f%% (%d outside), "
                  "largest difference x %.5f y %.5f pixel", result["ions"],
                  100 * result["within_fraction"], result["outside"], result["max_dx"],
                  result["max_dy"])
    dut._log.info("RMS error against truth: fitter x %.4f y %.4f, model x %.4f y %.4f pixel "
                  "(ratio x %.4f, y %.4f, both %.4f)", result["rms_fitter_x"],
                  result["rms_fitter_y"], result["rms_model_x"], result["rms_model_y"],
                  result["rms_ratio_x"], result["rms_ratio_y"], rms_fitter / rms_model)
    result["ions_not_compared"] = check.ions_skipped
    build = os.environ.get("PXT_BUILD_DIR")
    if build:
        with open(os.path.join(build, "accuracy.json"), "w", encoding="utf-8") as fh:
            json.dump(result, fh, indent=1)
    check.report(strict=False)
    assert not check.failures, f"{len(check.failures)} problems, first: {check.failures[0]}"
    assert result["ions"] >= ions_wanted * 0.9, f"only {result['ions']} ions compared"
    assert result["within_fraction"] >= WITHIN_FRACTION, \
        f"{100 * result['within_fraction']:.3f}% of ions within 1/64 pixel"
    for axis in ("x", "y"):
        assert abs(result[f"rms_ratio_{axis}"] - 1) <= RMS_RATIO, \
            f"RMS error in {axis} is {result[f'rms_ratio_{axis}']:.4f} times the model's"
