"""Position and motion accuracy of pxt_fitter over the parameter grid"""

import dataclasses
import json
import os

import cocotb
import numpy as np

import fit_beats as fb
import fit_frames as ff
from fit_bench import MOTION_TOLERANCE, FitBench, FrameCheck, MotionLive

SIGMAS = (1.2, 1.4, 1.6, 1.8, 2.0)
PHOTONS = (500, 1000, 2000, 5000)
BACKGROUNDS = (2, 5, 10, 20)
WIDTH, HEIGHT = 128, 32
WITHIN_FRACTION = 0.999
RMS_RATIO = 0.05
DEFAULT_IONS = 900


KINDS = ("grid", "crystal 2 w", "crystal 3 w")
CRYSTAL_SHAPE = (8, 8)

# Width rounds on every species: two rounds for the first half of the ions,
# one for the rest. One baseline serves every width, so vx and vy take both
# signs.
MOTION_MAX = 1.5
MOTION_BASE = 0x2A00
MOTION_CONVERGE = 0x40
ALL_SPECIES = 0xF


def frame_plan(seed):
    """Frame kinds in turn, each with the next cell of the grid in a fixed shuffled order."""
    rng = np.random.default_rng(seed)
    cells = [(s, p, b) for s in SIGMAS for p in PHOTONS for b in BACKGROUNDS]
    order = rng.permutation(len(cells))
    index = 0
    while True:
        yield KINDS[index % len(KINDS)], cells[order[index % len(cells)]]
        index += 1


def draw_scene(rng, kind, sigma, photons, background, rounds=0):
    """A grid frame of isolated ions, or a triangular crystal at two or three widths.

    Every ion of a frame moves with one amplitude, up to MOTION_MAX pixel,
    along one direction, and the width rounds run when rounds is 1 or 2.
    """
    options = {"motion": float(rng.uniform(0.0, MOTION_MAX)),
               "direction": float(rng.uniform(0.0, np.pi))}
    if kind == "grid":
        pitch = float(rng.uniform(6.5, 9.0))
        scene = ff.grid_scene(rng, WIDTH, HEIGHT, pitch, sigma, photons, background, **options)
        scene.ions = scene.ions[:64]
        scene.windows = scene.windows[:64]
        scene.truth_x = scene.truth_x[:64]
        scene.truth_y = scene.truth_y[:64]
    else:
        spacing = 2.0 if kind == "crystal 2 w" else 3.0
        scene = ff.crystal(rng, *CRYSTAL_SHAPE, spacing, sigma, photons, background, **options)
    scene.cfg = dataclasses.replace(scene.cfg, motion_rounds=rounds, motion_enable=ALL_SPECIES,
                                    motion_base=(MOTION_BASE,) * 4,
                                    motion_converge=MOTION_CONVERGE)
    return scene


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


def motion_figures(estimates, flag_problems):
    """Agreement of vx and vy with the model, in px^2."""
    dx = np.array([e[0] for e in estimates]) / 512.0
    dy = np.array([e[1] for e in estimates]) / 512.0
    within = (np.abs(dx) <= MOTION_TOLERANCE / 512.0) & (np.abs(dy) <= MOTION_TOLERANCE / 512.0)
    return {
        "estimates": int(dx.size),
        "within_fraction": float(within.mean()) if dx.size else 0.0,
        "outside": int((~within).sum()),
        "max_dvx": float(np.abs(dx).max()) if dx.size else 0.0,
        "max_dvy": float(np.abs(dy).max()) if dx.size else 0.0,
        "rms_dvx": float(np.sqrt(np.mean(dx ** 2))) if dx.size else 0.0,
        "rms_dvy": float(np.sqrt(np.mean(dy ** 2))) if dx.size else 0.0,
        "flag_problems": flag_problems,
    }


@cocotb.test()
async def test_accuracy(dut):
    """Positions within 1/64 pixel and vx, vy within 1/64 px^2 of the model for 99.9% of ions.

    The RMS position error against the truth must also lie within 5% of the
    model's, with the width rounds on.
    """
    ions_wanted = int(os.environ.get("PXT_FIT_ACCURACY_IONS", DEFAULT_IONS))
    rng = np.random.default_rng(6100)
    bench = FitBench(dut, 61)
    await bench.start()
    bench.p_ready = 0.9
    check = FrameCheck(dut._log)
    frame_num = 0
    planned = 0
    queued = []
    kinds = []
    motion_kinds = []

    def judge(got, entry, number):
        scene, ctx, eof_ctx, results, kind, cell = entry
        before = len(check.errors)
        estimates_before = len(check.estimates)
        check.check(f"frame {number} {kind} {cell}", got, scene, ctx, results, eof_ctx)
        kinds.extend([kind] * (len(check.errors) - before))
        motion_kinds.extend([f"{kind}, W={scene.cfg.motion_rounds}"]
                            * (len(check.estimates) - estimates_before))
        dut._log.info("frame %d (%s, width %.1f, %d photons, background %d, %d width rounds): "
                      "%d ions checked, %d so far, %d motion estimates", number, kind, *cell,
                      scene.cfg.motion_rounds, len(results), check.ions, len(check.estimates))

    async def drain():
        while queued:
            await bench.wait_frames(1)
            judge(bench.take_frames()[0], queued.pop(0), frame_num - len(queued) - 1)

    plan = frame_plan(6101)
    for rounds, share in ((2, 0.5), (1, 1.0)):
        # Change MOTION_CTRL only once every frame before has left the fitter
        await drain()
        live = None
        while planned < ions_wanted * share:
            kind, (sigma, photons, background) = next(plan)
            scene = draw_scene(rng, kind, sigma, photons, background, rounds)
            if live is None:
                live = MotionLive.of(scene.cfg)
                bench.set_live(bench.converge_code, live)
                dut._log.info("width rounds %d, ENABLE %#x, MOTION_BASE %#x", live.rounds,
                              live.enable, live.base[0])
            ctx, eof_ctx, results = bench.frame(scene)
            bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx))
            queued.append((scene, ctx, eof_ctx, results, kind, (sigma, photons, background)))
            planned += len(scene.ions)
            frame_num += 1

            # Keep two frames in flight so the model and the simulator overlap
            if len(queued) >= 2:
                await bench.wait_frames(1)
                judge(bench.take_frames()[0], queued.pop(0), frame_num - 2)
    await drain()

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
    worst = max(check.errors, key=lambda e: max(abs(e[0]), abs(e[1])))
    dut._log.info("largest difference at %s: fitter (%.4f, %.4f), model (%.4f, %.4f), %d neighbours",
                  worst[7], worst[2] / 256, worst[3] / 256, worst[4].x, worst[4].y,
                  len(worst[4].neighbours))

    # Give the figures of each kind of frame as well
    result["kinds"] = {}
    for kind in KINDS:
        part = figures([e for e, k in zip(check.errors, kinds) if k == kind])
        part["rms_ratio_x"] = part["rms_fitter_x"] / part["rms_model_x"]
        part["rms_ratio_y"] = part["rms_fitter_y"] / part["rms_model_y"]
        result["kinds"][kind] = part
        dut._log.info("%s: %d ions, %.4f%% within 1/64 pixel (%d outside), largest difference %.5f "
                      "pixel, RMS fitter %.4f %.4f, model %.4f %.4f pixel", kind, part["ions"],
                      100 * part["within_fraction"], part["outside"],
                      max(part["max_dx"], part["max_dy"]), part["rms_fitter_x"],
                      part["rms_fitter_y"], part["rms_model_x"], part["rms_model_y"])
    # Motion estimates against the model, by kind of frame and number of width rounds
    outside_motion = sum(1 for dx, dy, _ in check.estimates
                         if abs(dx) > MOTION_TOLERANCE or abs(dy) > MOTION_TOLERANCE)
    flag_problems = len(check.motion_failures) - outside_motion
    motion = motion_figures(check.estimates, flag_problems)
    motion["not_compared"] = check.estimates_skipped
    motion["flags_not_compared"] = check.motion_flags_skipped
    dut._log.info("motion estimates %d, within 1/64 px^2 of the model: %.4f%% (%d outside), "
                  "largest difference vx %.5f vy %.5f px^2, RMS %.5f %.5f px^2, %d flag problems, "
                  "%d estimates not compared", motion["estimates"], 100 * motion["within_fraction"],
                  motion["outside"], motion["max_dvx"], motion["max_dvy"], motion["rms_dvx"],
                  motion["rms_dvy"], flag_problems, check.estimates_skipped)
    motion["kinds"] = {}
    for name in sorted(set(motion_kinds)):
        part = motion_figures([e for e, k in zip(check.estimates, motion_kinds) if k == name], 0)
        del part["flag_problems"]
        motion["kinds"][name] = part
        dut._log.info("%s: %d estimates, %.4f%% within 1/64 px^2 (%d outside), largest difference "
                      "%.5f px^2", name, part["estimates"], 100 * part["within_fraction"],
                      part["outside"], max(part["max_dvx"], part["max_dvy"]))
    result["motion"] = motion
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
    assert flag_problems == 0, f"{flag_problems} motion flag problems, see the log"
    assert motion["estimates"] >= result["ions"] * 0.9, \
        f"only {motion['estimates']} motion estimates compared"
    assert motion["within_fraction"] >= WITHIN_FRACTION, \
        f"{100 * motion['within_fraction']:.3f}% of estimates within 1/64 px^2"
