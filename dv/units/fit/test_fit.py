"""pxt_fitter against the float64 fitter model"""

import re

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import fit_beats as fb
import fit_frames as ff
import fit_model as fm
from fit_bench import FitBench, FrameCheck, expected_frame, reset_with_beat_offered


async def run_scenes(dut, seed, scenes, p_valid=1.0, p_ready=1.0, converge_code=0x10,
                     strict=True, bench=None):
    """Send every scene as one frame, then check each output frame with the model."""
    if bench is None:
        bench = FitBench(dut, seed, converge_code)
        await bench.start()
    bench.p_valid = p_valid
    bench.p_ready = p_ready
    expected = []
    for n, scene in enumerate(scenes):
        ctx, eof_ctx, results = bench.frame(scene)
        bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx))
        expected.append((ctx, eof_ctx, results))
        dut._log.info("frame %d: %d ions, %dx%d, widths %s, %d rounds", n, len(scene.ions),
                      scene.width, scene.height, scene.cfg.psf_code[:scene.species_count],
                      scene.cfg.fit_iters)
    await bench.wait_frames(len(scenes))
    frames = bench.take_frames()
    check = FrameCheck(dut._log)
    for n, (got, scene, (ctx, eof_ctx, results)) in enumerate(zip(frames, scenes, expected)):
        check.check(f"frame {n}", got, scene, ctx, results, eof_ctx)
    check.report(strict)
    return bench, frames, check


def grid_point(rng):
    sigma = float(rng.uniform(1.2, 2.0))
    photons = float(rng.uniform(500, 5000))
    background = float(rng.uniform(2, 20))
    return sigma, photons, background


def random_scene(rng):
    """A frame of 1 to 12 ions of up to four species with random sizes and widths."""
    width = int(rng.integers(24, 160))
    height = int(rng.integers(12, 40))
    species_count = int(rng.integers(1, 5))
    sizes = tuple(int(s) for s in rng.choice([5, 7, 9], 4))
    sigmas = tuple(float(s) for s in rng.uniform(1.2, 2.0, 4))
    n_ions = int(rng.integers(1, 13))
    xs = rng.uniform(0, width - 1, n_ions)
    ys = rng.uniform(0, height - 1, n_ions)
    photons = rng.uniform(500, 5000, n_ions)
    species = rng.integers(0, species_count, n_ions)
    return ff.make_scene(rng, width, height, xs, ys, photons, species, sigmas,
                         float(rng.uniform(2, 20)), fit_iters=int(rng.integers(1, 5)),
                         sizes=sizes, species_count=species_count)


@cocotb.test()
async def test_random_frames(dut):
    """Random frames over the parameter grid, random valid gaps and ready."""
    rng = np.random.default_rng(5101)
    scenes = [random_scene(rng) for _ in range(12)]
    await run_scenes(dut, 1, scenes, p_valid=0.7, p_ready=0.6)


@cocotb.test()
async def test_close_pairs(dut):
    """Two ions within one PSF width: side by side, in a swap and in a zigzag transition."""
    rng = np.random.default_rng(5102)
    scenes = []
    for sigma in (1.2, 1.6, 2.0):
        gap = 0.9 * sigma
        # Side by side along the chain
        scenes.append(ff.make_scene(rng, 48, 20, [20.0, 20.0 + gap], [10.2, 9.9], [3000, 2500],
                                    [0, 0], (sigma,), 8))
        # Half-way through a swap: offset across the chain as well
        scenes.append(ff.make_scene(rng, 48, 20, [23.6, 24.4], [9.4, 10.6], [2000, 4000],
                                    [0, 1], (sigma, sigma + 0.1), 5, species_count=2))
        # Zigzag transition: the middle ion of three leaves the axis
        scenes.append(ff.make_scene(rng, 48, 20, [20.0, 20.0 + gap, 20.0 + 2 * gap],
                                    [10.0, 10.8, 10.0], [2500, 2500, 2500], [0, 0, 0],
                                    (sigma,), 12))
    await run_scenes(dut, 2, scenes, p_ready=0.8)


@cocotb.test()
async def test_edges(dut):
    """Ions on each edge and corner of the window, with clipped windows."""
    rng = np.random.default_rng(5103)
    width, height = 40, 16
    xs = [0.2, width - 1.3, 20.0, 12.0, 0.4, width - 0.7]
    ys = [8.0, 7.5, 0.3, height - 0.6, 0.2, height - 0.8]
    scenes = []
    for sigma, size in ((1.2, 5), (1.6, 7), (2.0, 9)):
        scenes.append(ff.make_scene(rng, width, height, xs, ys, [3000] * 6, [0] * 6, (sigma,), 6,
                                    sizes=(size,) * 4))
    for scene in scenes:
        assert not scene.windows[0][1][:scene.cfg.tmpl_size[0], :scene.cfg.tmpl_size[0]].all()
    await run_scenes(dut, 3, scenes, p_valid=0.8, p_ready=0.7)


@cocotb.test()
async def test_saturated(dut):
    """Saturated pixels are invalid in the window; a saturated centre gives amplitude 0."""
    rng = np.random.default_rng(5104)
    scenes = [
        ff.make_scene(rng, 48, 20, [14.2, 32.7], [9.6, 10.3], [3000, 2500], [0, 0], (1.5,), 6,
                      saturate=[(15, 10), (13, 9), (33, 11)]),
        ff.make_scene(rng, 48, 20, [14.0, 32.0], [10.0, 10.0], [40000, 3000], [0, 0], (1.2,), 6),
    ]
    assert scenes[1].ions[0].amplitude == 0
    await run_scenes(dut, 4, scenes)


@cocotb.test()
async def test_eight_neighbours(dut):
    """One ion with eight neighbours within three widths, every one subtracted."""
    rng = np.random.default_rng(5105)
    cx, cy = 24.0, 12.0
    offsets = [(0, 0), (3, 0), (-3, 0), (0, 3), (0, -3), (2, 2), (-2, -2), (2, -2), (-2, 2)]
    xs = [cx + dx for dx, _ in offsets]
    ys = [cy + dy for _, dy in offsets]
    scene = ff.make_scene(rng, 48, 24, xs, ys, [2000] * 9, [0] * 9, (2.0,), 5)
    results = expected_frame(scene, 0)[1]
    assert results[0].neighbours == list(range(1, 9))
    await run_scenes(dut, 5, [scene], p_ready=0.5)


@cocotb.test()
async def test_iterations(dut):
    """One to four rounds on the same frame, and FIT_ITERS codes 0, 5 and 7."""
    rng = np.random.default_rng(5106)
    base = ff.chain(rng, 6, 2.5, 1.5, 2500, 8)
    scenes = []
    for rounds in (1, 2, 3, 4, 0, 5, 7):
        scene = ff.make_scene(np.random.default_rng(7), base.width, base.height, base.truth_x,
                              base.truth_y, base.photons, base.species, base.sigma_true[:1],
                              base.background, fit_iters=rounds)
        scenes.append(scene)
    await run_scenes(dut, 6, scenes)


@cocotb.test()
async def test_singular(dut):
    """A window with one valid pixel, and an empty window, beside a normal ion."""
    rng = np.random.default_rng(5107)
    scene = ff.make_scene(rng, 48, 20, [12.3, 30.0, 40.0], [10.0, 9.6, 8.0], [3000, 3000, 3000],
                          [0, 0, 0], (1.5,), 6)
    pix, valid = scene.windows[0]
    keep = np.zeros_like(valid)
    keep[4, 4] = True
    scene.windows[0] = (pix * keep, keep)
    pix, valid = scene.windows[2]
    scene.windows[2] = (pix * 0, valid & False)
    results = expected_frame(scene, 0)[1]
    assert results[0].singular and results[2].singular
    await run_scenes(dut, 7, [scene])


@cocotb.test()
async def test_aborted(dut):
    """An aborted frame gives only SOF and an aborted EOF, and the next frame is whole."""
    rng = np.random.default_rng(5108)
    bench = FitBench(dut, 8)
    await bench.start()
    bench.p_ready = 0.7
    first = ff.chain(rng, 5, 3.0, 1.5, 2000, 8)
    contexts = [bench.contexts(first.cfg, eof_status={"aborted": 1}) for _ in range(2)]
    ctx, aborted = contexts[0]
    bench.send(fb.frame_beats(ctx, first.ions[:3], first.windows[:3], first.cfg, eof_ctx=aborted))
    ctx, aborted = contexts[1]
    bench.send(fb.frame_beats(ctx, [], [], first.cfg, eof_ctx=aborted))
    await bench.wait_frames(2)
    frames = bench.take_frames()
    for frame, (ctx, aborted) in zip(frames, contexts):
        assert frame["sof"]["ctx"] == ctx, (
            f"SOF context differs in {fb.ctx_diff(frame['sof']['ctx'], ctx)}")
        assert not frame["ions"], f"{len(frame['ions'])} ions out of an aborted frame"
        assert frame["eof"]["ctx"] == aborted, (
            f"EOF context differs in {fb.ctx_diff(frame['eof']['ctx'], aborted)}")
    dut._log.info("aborted frames: SOF and EOF only")
    await run_scenes(dut, 8, [first], bench=bench, p_ready=0.7)


@cocotb.test()
async def test_back_to_back(dut):
    """Frames queued back to back, an empty frame and an ion overflow status among them."""
    rng = np.random.default_rng(5109)
    bench = FitBench(dut, 9)
    await bench.start()
    scenes = [ff.chain(rng, int(n), 3.0, *grid_point(rng)) for n in (4, 1, 7, 3)]
    expected = []
    for n, scene in enumerate(scenes):
        status = {"ion_overflow": 1} if n == 2 else None
        ctx, eof_ctx, results = bench.frame(scene, status, status)
        bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx))
        expected.append((ctx, eof_ctx, results))
        if n == 1:
            empty, empty_eof = bench.contexts(scene.cfg)
            bench.send(fb.frame_beats(empty, [], [], scene.cfg, empty_eof))
    await bench.wait_frames(len(scenes) + 1)
    frames = bench.take_frames()
    empty_frame = frames.pop(2)
    assert not empty_frame["ions"]
    assert empty_frame["sof"]["ctx"] == empty and empty_frame["eof"]["ctx"] == empty_eof, (
        f"empty frame contexts differ in {fb.ctx_diff(empty_frame['sof']['ctx'], empty)} and "
        f"{fb.ctx_diff(empty_frame['eof']['ctx'], empty_eof)}")
    check = FrameCheck(dut._log)
    for n, (got, scene, (ctx, eof_ctx, results)) in enumerate(zip(frames, scenes, expected)):
        check.check(f"frame {n}", got, scene, ctx, results, eof_ctx)
    check.report()


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset while a frame is half sent, no beat taken in reset or the cycle after, then a whole frame."""
    rng = np.random.default_rng(5110)
    bench = FitBench(dut, 10)
    await bench.start()
    scene = ff.chain(rng, 8, 3.0, 1.6, 3000, 10)
    ctx, eof_ctx = bench.contexts(scene.cfg)
    beats = fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx)
    bench.send(beats)
    while bench.in_taken < len(beats) // 2:
        await ClockCycles(dut.clk, 1)
    await bench.stop()
    dut._log.info("reset after %d of %d beats", bench.in_taken, len(beats))

    # Offer a beat throughout reset and the first cycle after it
    await reset_with_beat_offered(dut, beats[0])
    bench.restart()
    await run_scenes(dut, 10, [ff.chain(rng, 5, 3.0, 1.4, 2000, 6)], bench=bench)


@cocotb.test()
async def test_ion_limit(dut):
    """Rows of a 65th and 66th ion are taken and ignored; the ion overflow status passes."""
    rng = np.random.default_rng(5111)
    scene = ff.grid_scene(rng, 96, 48, 6.0, 1.3, 1500, 5)
    assert len(scene.ions) >= 66
    scene.ions = scene.ions[:66]
    scene.windows = scene.windows[:66]
    bench = FitBench(dut, 11)
    await bench.start()
    bench.p_ready = 0.8
    ctx, eof_ctx, results = bench.frame(scene, eof_status={"ion_overflow": 1})
    bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx=eof_ctx))
    await bench.wait_frames(1)
    got = bench.take_frames()[0]
    check = FrameCheck(dut._log)
    check.check("66 ions", got, scene, ctx, results, eof_ctx=eof_ctx)
    check.report()
    assert len(got["ions"]) == 64


@cocotb.test()
async def test_long_hold(dut):
    """Output held for a long time: two frames are taken, the third waits, nothing is lost."""
    rng = np.random.default_rng(5112)
    bench = FitBench(dut, 12)
    await bench.start()
    bench.p_ready = 0.0
    scenes = [ff.chain(rng, n, 3.0, 1.5, 2500, 8) for n in (5, 3, 4)]
    sizes = []
    expected = []
    for n, scene in enumerate(scenes):
        ctx, eof_ctx, results = bench.frame(scene)
        beats = fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx)
        bench.send(beats)
        sizes.append(len(beats))
        expected.append((ctx, eof_ctx, results))
    for _ in range(5000):
        await RisingEdge(dut.clk)
    dut._log.info("after 5,000 held cycles: %d of %d beats taken, %d beats out", bench.in_taken,
                  sum(sizes), len(bench.beats_out))
    assert bench.in_taken == sizes[0] + sizes[1], (
        f"{bench.in_taken} beats taken while the output was held, expected the first two "
        f"frames ({sizes[0] + sizes[1]})")
    assert not bench.beats_out
    bench.p_ready = 0.5
    await bench.wait_frames(3)
    check = FrameCheck(dut._log)
    for n, (got, scene, (ctx, eof_ctx, results)) in enumerate(zip(bench.take_frames(), scenes,
                                                                   expected)):
        check.check(f"frame {n}", got, scene, ctx, results, eof_ctx)
    check.report()


@cocotb.test()
async def test_converge_threshold(dut):
    """FIT_CONVERGE of 0 (never converged), 16 and 256 (one pixel), one frame each."""
    rng = np.random.default_rng(5113)
    base = ff.chain(rng, 6, 3.0, 1.6, 2500, 8)
    bench = FitBench(dut, 13)
    await bench.start()
    for code in (0, 0x10, 0x100):
        scene = ff.make_scene(np.random.default_rng(9), base.width, base.height, base.truth_x,
                              base.truth_y, base.photons, base.species, base.sigma_true[:1],
                              base.background, fit_iters=2, converge_code=code)
        bench.set_live(code)
        _, frames, _ = await run_scenes(dut, 13, [scene], bench=bench, converge_code=code)
        flags = [b["ion"]["flags"]["converged"] for b in frames[0]["ions"]]
        dut._log.info("FIT_CONVERGE %#x: converged flags %s", code, flags)
        if code == 0:
            assert not any(flags)


@cocotb.test()
async def test_negative_amplitude(dut):
    """Amplitude fields below zero start the fit at A = 1, like a flagged centre."""
    rng = np.random.default_rng(5114)
    scenes = []
    for codes in ((-1, -200, -0x8000), (-0x4000, 0, -16)):
        scene = ff.make_scene(rng, 48, 20, [10.3, 24.0, 37.6], [9.8, 10.4, 10.0],
                              [2500, 1500, 4000], [0, 0, 0], (1.5,), 8)
        for ion, code in zip(scene.ions, codes):
            ion.amplitude = code
        scenes.append(scene)
    await run_scenes(dut, 14, scenes, p_ready=0.8)


def with_and_without(dut, scene, limit):
    """The model's first ion with the range fm.<limit> and without it."""
    limited = expected_frame(scene, 0)[1][0]
    saved = getattr(fm, limit)
    try:
        setattr(fm, limit, (-np.inf, np.inf))
        open_range = expected_frame(scene, 0)[1][0]
    finally:
        setattr(fm, limit, saved)
    dut._log.info("%s: (%.4f, %.4f, %.2f, %.2f), without it (%.4f, %.4f, %.2f, %.2f)", limit,
                  limited.x, limited.y, limited.amplitude, limited.background, open_range.x,
                  open_range.y, open_range.amplitude, open_range.background)
    return limited, open_range


def round3_spread(scene, ion=1):
    """Spread of the model's round-3 y of a neighbour when the round-2 y of every ion
    but ion 0 moves up or down by one unit in the last place of Q11.14."""
    results = fm.fit_frame(scene.ions, scene.windows, scene.cfg)
    state = [r.history[1][0] for r in results]
    neighbours = fm.find_neighbours(scene.ions, scene.cfg)
    size = scene.cfg.tmpl_size[scene.ions[ion].species]
    sigma = scene.cfg.sigma(scene.ions[ion].species)
    grid_x, grid_y = fm.window_grid(scene.ions[ion].x, scene.ions[ion].y, size)
    pix, valid = scene.windows[ion]
    ends = []
    for shift in (-2.0 ** -14, 2.0 ** -14):
        moved = [p.copy() for p in state]
        for j in range(1, len(moved)):
            moved[j][1] += shift
        data = np.asarray(pix, dtype=np.float64)[:size, :size] / fm.CODE_SCALE
        for j in neighbours[ion]:
            nx, ny, namp, _ = moved[j]
            data = data - namp * fm.gaussian(grid_x, grid_y, nx, ny, sigma)
        normal, rhs = fm.normal_equations(data, np.asarray(valid)[:size, :size], grid_x, grid_y,
                                          moved[ion], sigma)
        step, _ = fm.ldl_solve(normal, rhs)
        ends.append(moved[ion][1] + float(np.clip(step[1] / 2.0, -1.0, 1.0)))
    return abs(ends[1] - ends[0])


@cocotb.test()
async def test_residual_saturation(dut):
    """Neighbour models far above the pixels on one pixel: the residual saturates to Q15.8."""
    scenes = [ff.saturation_scene(np.random.default_rng(seed), neighbours=count, fit_iters=rounds)
              for rounds in (2, 3) for seed, count in ((5115, 5), (5116, 6))]
    for scene in scenes:
        limited, open_range = with_and_without(dut, scene, "RESIDUAL_RANGE")
        moved = max(abs(limited.x - open_range.x), abs(limited.y - open_range.y)) > 1 / 256
        assert moved or abs(limited.amplitude - open_range.amplitude) > 1 or abs(
            limited.background - open_range.background) > 1, "no residual saturated"

    # Compare the neighbours only up to round 2. In round 3 they start at A = 1, where one
    # unit in the last place of their round-2 positions moves their result by 0.2 pixel.
    for scene in scenes[2:]:
        assert round3_spread(scene) > 1 / 64, "round-3 neighbours are decided, judge them"
    _, _, check = await run_scenes(dut, 15, scenes, strict=False)
    dut._log.info("positions of the neighbours after round 3 are logged above but not judged")
    problems = [line for line in check.failures + check.position_failures
                if not (line.startswith(("frame 2 ion", "frame 3 ion"))
                        and not line.startswith(("frame 2 ion 0 ", "frame 3 ion 0 ")))]
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def test_residual_sum_saturation(dut):
    """Six neighbours at A_max over a whole window of width 4.0: the residual sums saturate."""
    scenes = [ff.saturation_scene(np.random.default_rng(seed), neighbours=6, sigma=4.0,
                                  fit_iters=rounds) for rounds in (2, 3) for seed in (7006, 7007)]
    for scene in scenes:
        limited, open_range = with_and_without(dut, scene, "RESIDUAL_SUM_RANGE")
        assert abs(limited.background - open_range.background) > 1, "no residual sum saturated"

    # Judge every ion of the two-round frames. In round 3 the neighbours start at A = 1
    # again, where one unit in the last place of their round-2 positions moves their
    # result by 0.2 pixel, so only ion 0 is judged there.
    for scene in scenes[2:]:
        assert round3_spread(scene) > 1 / 64, "round-3 neighbours are decided, judge them"
    _, _, check = await run_scenes(dut, 16, scenes, strict=False)
    unjudged = [line for line in check.failures + check.position_failures
                if re.match(r"frame [23] ion [1-9]", line)]
    problems = [line for line in check.failures + check.position_failures
                if line not in unjudged]
    dut._log.info("%d lines of round-3 neighbours not judged", len(unjudged))
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


def placed_scene(rng, placements, sigmas, photons=2000, width=64, height=32, sizes=(9, 9, 9, 9)):
    """Ions on exact integer centres: (x, y, species) each."""
    xs = [float(x) for x, _, _ in placements]
    ys = [float(y) for _, y, _ in placements]
    species = [s for _, _, s in placements]
    counts = photons if not np.isscalar(photons) else [photons] * len(xs)
    return ff.make_scene(rng, width, height, xs, ys, counts, species, sigmas, 6, sizes=sizes,
                         species_count=max(species) + 1,
                         centres=[(x, y) for x, y, _ in placements])


@cocotb.test()
async def test_neighbour_rule_edges(dut):
    """An ion exactly three widths from the window box or one pixel beyond, and eight tied ions."""
    rng = np.random.default_rng(5117)
    inner = [(30, 14, 0), (32, 14, 0), (28, 14, 0), (30, 16, 0), (30, 12, 0), (33, 17, 0),
             (27, 11, 0)]
    scenes = []
    # Width code 16 reaches 3 pixels past the box, code 32 reaches 6
    for outer, reaches in (((37, 14, 0), True), ((38, 14, 0), False),
                           ((40, 14, 1), True), ((41, 14, 1), False),
                           ((30, 21, 0), True), ((30, 22, 0), False)):
        scene = placed_scene(rng, inner + [outer], (1.0, 2.0))
        results = expected_frame(scene, 0)[1]
        assert (7 in results[0].neighbours) == reaches, (outer, results[0].neighbours)
        assert results[0].neighbours[:6] == [1, 2, 3, 4, 5, 6]
        scenes.append(scene)

    # Eight ions tie at distance 5, the last two bright: all of them are subtracted
    ring = [(35, 14), (25, 14), (30, 19), (30, 9), (33, 18), (27, 10), (33, 10), (27, 18)]
    tied = placed_scene(rng, [(30, 14, 0)] + [(x, y, 0) for x, y in ring], (1.0,),
                        photons=[800] + [600] * 6 + [9000, 9000])
    results = expected_frame(tied, 0)[1]
    assert results[0].neighbours == list(range(1, 9))
    scenes.append(tied)
    await run_scenes(dut, 16, scenes, p_ready=0.8)
