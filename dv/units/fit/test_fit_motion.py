"""pxt_fitter width rounds against the float64 fitter model"""

import dataclasses

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import fit_beats as fb
import fit_frames as ff
import fit_model as fm
from fit_bench import (FitBench, FrameCheck, MotionLive, expected_frame, reset_with_beat_offered,
                       stimulus_seed)
from test_fit_neighbours import counted_scene
from test_fit_review import block_scene, frame_cycles, ion_round_cycles, mixed_scene

ALL_SPECIES = 0xF
DIAGONAL = np.pi / 4
DIRECTIONS = {"x": 0.0, "y": np.pi / 2, "diagonal": DIAGONAL}
AMPLITUDES = (0.0, 0.5, 1.0, 1.5)

# Frame period of the 2D throughput target
FRAME_BUDGET = 32768

# Width-table address: the parity above the ion index
ION_INDEX_BITS = 6

POSITION_FIELDS = ("x", "y", "species", "best_score", "margin", "scores", "flags")


def with_motion(scene, rounds, enable=ALL_SPECIES, base=(0, 0, 0, 0), converge=0x40):
    """The scene with MOTION_CTRL, MOTION_BASE and MOTION_CONVERGE in its configuration."""
    cfg = dataclasses.replace(scene.cfg, motion_rounds=rounds, motion_enable=enable,
                              motion_base=tuple(base), motion_converge=converge)
    return dataclasses.replace(scene, cfg=cfg)


def isolated_scene(rng, sigma, rounds, photons=5000, background=5, pitch=None):
    """Twelve still or moving ions, far enough apart to have no neighbours.

    Each amplitude of AMPLITUDES is drawn along x, y and the diagonal.
    """
    if pitch is None:
        pitch = int(np.ceil(4 + 3 * sigma + 4))
    cases = [(a, angle) for a in AMPLITUDES for angle in DIRECTIONS.values()]
    columns = 6
    xs = [pitch * (1 + k % columns) + rng.uniform(-0.4, 0.4) for k in range(len(cases))]
    ys = [pitch * (1 + k // columns) + rng.uniform(-0.4, 0.4) for k in range(len(cases))]
    width = pitch * (columns + 1)
    height = pitch * (len(cases) // columns + 1)
    scene = ff.make_scene(rng, width, height, xs, ys, [photons] * len(cases), [0] * len(cases),
                          (sigma,), background, fit_iters=rounds,
                          motion=[a for a, _ in cases], direction=[d for _, d in cases])
    assert not any(fm.find_neighbours(scene.ions, scene.cfg)), "isolated ions with neighbours"
    return scene


def position_fields(frame):
    return [{name: beat["ion"][name] for name in POSITION_FIELDS} for beat in frame["ions"]]


def motion_groups(scenes):
    """Runs of consecutive scenes that share their MOTION_* settings."""
    groups = []
    for scene in scenes:
        live = MotionLive.of(scene.cfg)
        if groups and groups[-1][0] == live:
            groups[-1][1].append(scene)
        else:
            groups.append((live, [scene]))
    return groups


async def run_motion(dut, seed, scenes, p_valid=1.0, p_ready=1.0, bench=None, strict=True):
    """Fit the scenes and check every frame with the model.

    Scenes that share their MOTION_* settings go back to back. The settings
    change only once the frames before them have left the fitter.
    """
    if bench is None:
        bench = FitBench(dut, seed)
        await bench.start()
    bench.p_valid = p_valid
    bench.p_ready = p_ready
    check = FrameCheck(dut._log)
    frames = []
    number = 0
    for live, group in motion_groups(scenes):
        bench.set_live(bench.converge_code, live)
        expected = []
        for scene in group:
            ctx, eof_ctx, results = bench.frame(scene)
            bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx))
            expected.append((ctx, eof_ctx, results))
            dut._log.info("frame %d: %d ions, widths %s, %d position and %d width rounds, "
                          "ENABLE %#x", number, len(scene.ions),
                          scene.cfg.psf_code[:scene.species_count], scene.cfg.rounds,
                          live.rounds, live.enable)
            number += 1
        await bench.wait_frames(len(group))
        got = bench.take_frames()
        for got_frame, scene, (ctx, eof_ctx, results) in zip(got, group, expected):
            check.check(f"frame {len(frames)}", got_frame, scene, ctx, results, eof_ctx)
            frames.append(got_frame)
    check.report(strict)
    return bench, frames, check


async def same_positions(dut, seed, scenes, frames, p_valid=1.0, p_ready=1.0):
    """Fit the scenes again with ROUNDS = 0 and require equal positions, flags and scores."""
    still = [with_motion(scene, 0, enable=scene.cfg.motion_enable, base=scene.cfg.motion_base)
             for scene in scenes]
    _, plain, _ = await run_motion(dut, seed, still, p_valid, p_ready)
    for n, (got, reference) in enumerate(zip(frames, plain)):
        assert position_fields(got) == position_fields(reference), (
            f"frame {n}: positions, flags or scores differ from the frame without width rounds")
    dut._log.info("%d frames: positions, flags and scores equal to ROUNDS = 0", len(frames))


def log_truth(dut, scene, results, label):
    """Fitted growth of the squared widths beside the true a^2 / 2, for the log."""
    sigma_sq = scene.cfg.sigma(0) ** 2
    for (true_x, true_y), res in zip(scene.notes["motion"], results):
        motion = res.motion
        dut._log.info("%s: true (%.3f, %.3f), model (%.3f, %.3f) px^2 above sigma^2", label,
                      true_x, true_y, motion.sx - sigma_sq, motion.sy - sigma_sq)


@cocotb.test()
async def test_estimate_amplitudes(dut):
    """Motion of 0, 0.5, 1.0 and 1.5 pixel along x, y and the diagonal at widths 1.2 and 2.0, W = 1 and 2."""
    rng = np.random.default_rng(stimulus_seed(8101))
    scenes = []
    for sigma in (1.2, 2.0):
        for width_rounds, rounds in ((1, 4), (2, 2)):
            scene = with_motion(isolated_scene(rng, sigma, rounds), width_rounds)
            log_truth(dut, scene, expected_frame(scene, 0)[1],
                      f"width {sigma}, W = {width_rounds}")
            scenes.append(scene)
    _, frames, _ = await run_motion(dut, stimulus_seed(81), scenes, p_valid=0.9, p_ready=0.8)
    await same_positions(dut, stimulus_seed(82), scenes, frames)


@cocotb.test()
async def test_estimate_lane_counts(dut):
    """Neighbour counts around the lane passes up to 63, every ion estimated."""
    rng = np.random.default_rng(stimulus_seed(8102))
    scenes = []
    for k, count in enumerate((0, 1, 7, 8, 9, 15, 16, 17, 24, 62, 63)):
        scene = counted_scene(rng, count, rounds=1 + k % 2, probe_index=(0, count // 2)[k % 2],
                              outsiders=min(3, 63 - count))
        scene = with_motion(scene, 2 - k % 2, converge=(0x40, 0x200)[k % 2])
        counts = [len(n) for n in fm.find_neighbours(scene.ions, scene.cfg)]
        dut._log.info("probe with %d neighbours, ions with up to %d", count, max(counts))
        scenes.append(scene)
    await run_motion(dut, stimulus_seed(83), scenes, p_valid=0.9, p_ready=0.8)


@cocotb.test()
async def test_estimate_clips(dut):
    """The step clip and both ends of the band: motion far above the band and an ion narrower than programmed."""
    rng = np.random.default_rng(stimulus_seed(8103))
    scenes = []
    for width_rounds in (1, 2):
        # Large motion along x, y and the diagonal reach the top of the band
        wide = ff.make_scene(rng, 96, 32, [12.2, 36.0, 60.3, 84.0], [12.0, 16.3, 12.4, 18.0],
                             [5000] * 4, [0, 0, 1, 1], (1.2, 2.0), 5, fit_iters=2,
                             motion=[3.0, 2.5, 3.5, 0.0], direction=[0.0, np.pi / 2, DIAGONAL, 0.0],
                             species_count=2)
        scenes.append(with_motion(wide, width_rounds))

        # Ions drawn at width 1.0 and fitted as 2.0 fall below the band
        narrow = ff.make_scene(rng, 96, 32, [12.0, 40.3, 70.6], [12.0, 16.4, 14.0], [5000] * 3,
                               [0, 0, 0], (1.0,), 5, fit_iters=2, psf_codes=(32, 32, 32, 32))
        scenes.append(with_motion(narrow, width_rounds))
    high = low = step = 0
    for scene in scenes:
        for ion, res in zip(scene.ions, expected_frame(scene, 0)[1]):
            motion = res.motion
            if motion.step is None:
                continue
            variance = scene.cfg.sigma(ion.species) ** 2
            high += max(motion.moved) > variance + 2.5
            low += min(motion.moved) < variance / 2
            step += max(abs(motion.step[0]), abs(motion.step[1])) > 2.0
    dut._log.info("model, last width round: %d widths above the band, %d below it, %d steps "
                  "clipped", high, low, step)
    assert high and low and step, "the frames do not reach every clip"
    await run_motion(dut, stimulus_seed(84), scenes, p_ready=0.7)


def symmetric_window(sigma, amplitude, background, size=9):
    """Noiseless window of an ion on the centre pixel, exactly symmetric in x and y."""
    offsets = np.arange(size) - size // 2
    shape = np.exp(-(offsets[None, :] ** 2 + offsets[:, None] ** 2) / (2 * sigma * sigma))
    pix = np.zeros((ff.MAX_SIZE, ff.MAX_SIZE), dtype=np.int64)
    pix[:size, :size] = np.floor(16 * (amplitude * shape + background) + 0.5).astype(np.int64)
    return pix


@cocotb.test()
async def test_estimate_singular(dut):
    """Windows whose width system is singular: two columns or two rows beside the ion, one pixel, none."""
    rng = np.random.default_rng(stimulus_seed(8104))
    scene = ff.make_scene(rng, 80, 20, [10.0, 25.3, 40.0, 54.0, 68.0], [10.0, 9.6, 8.0, 10.2, 10.0],
                          [3000] * 5, [0] * 5, (1.5,), 6, fit_iters=2)
    code = scene.cfg.psf_code[0]

    # Only the columns (rows) beside the centre: dx^2 (dy^2) is 1 on every valid pixel, so
    # the width column is a multiple of the amplitude column
    pix = symmetric_window(code / 16.0, 600.0, 6.0)
    columns = np.zeros((ff.MAX_SIZE, ff.MAX_SIZE), dtype=bool)
    columns[:9, 3] = True
    columns[:9, 5] = True
    for index, mask in ((0, columns), (4, columns.T)):
        scene.ions[index] = dataclasses.replace(scene.ions[index], amplitude=int(pix[4, 4]) - 96,
                                                background=96)
        scene.windows[index] = (pix * mask, mask)
    one = np.zeros_like(columns)
    one[4, 4] = True
    scene.windows[2] = (scene.windows[2][0] * one, one)
    scene.windows[3] = (scene.windows[3][0] * 0, one & False)
    scenes = [with_motion(scene, rounds) for rounds in (1, 2)]
    for item in scenes:
        results = expected_frame(item, 0)[1]
        for k in (0, 4):
            assert not results[k].singular and results[k].motion.singular, (
                f"ion {k} is not width-singular")
        assert results[2].motion.singular and results[3].motion.singular
        assert all(results[k].motion.saturated for k in (0, 2, 3, 4))
    _, frames, check = await run_motion(dut, stimulus_seed(85), scenes, strict=False)
    for n, frame in enumerate(frames):
        for k, label in ((0, "two columns"), (4, "two rows")):
            ion = frame["ions"][k]["ion"]
            dut._log.info("frame %d, %s valid: position (%d, %d) in Q10.8, motion %s", n, label,
                          ion["x"], ion["y"], ion["motion"])
    await same_positions(dut, stimulus_seed(86), scenes, frames)
    check.report()


@cocotb.test()
async def test_estimate_saturated_and_edge(dut):
    """Flagged pixels in estimated windows, and windows cut by every side of the frame window."""
    rng = np.random.default_rng(stimulus_seed(8105))
    width, height = 48, 24
    scenes = []
    for width_rounds, sigma, size in ((1, 1.2, 9), (2, 2.0, 9), (2, 1.5, 7)):
        xs = [0.3, width - 1.2, 24.0, 10.0, 36.2, 0.2]
        ys = [12.0, 11.6, 0.2, height - 0.7, 12.1, 0.4]
        scene = ff.make_scene(rng, width, height, xs, ys, [4000] * 6, [0] * 6, (sigma,), 6,
                              fit_iters=2, sizes=(size,) * 4, motion=[1.0, 0.5, 1.5, 0.0, 1.0, 1.0],
                              direction=[0.0, DIAGONAL, np.pi / 2, 0.0, DIAGONAL, 0.0],
                              saturate=[(37, 12), (35, 13), (1, 2)])
        scenes.append(with_motion(scene, width_rounds))
    results = expected_frame(scenes[0], 0)[1]
    flags = [res.motion.saturated for res in results]
    dut._log.info("saturated flags of the model: %s", flags)
    assert flags[:4] == [False] * 4 and flags[4] and flags[5], "edge windows or flagged pixels"
    _, frames, _ = await run_motion(dut, stimulus_seed(87), scenes, p_valid=0.8, p_ready=0.8)
    await same_positions(dut, stimulus_seed(88), scenes, frames)


def mixed_motion_scene(rng, rounds, width_rounds, enable):
    """Three species with windows 5, 7 and 9, coupled across species, some ions moving."""
    scene = mixed_scene(rng, rounds)
    moving = ff.make_scene(rng, scene.width, scene.height, scene.truth_x, scene.truth_y,
                           scene.photons, scene.species, scene.sigma_true[:3], 5,
                           fit_iters=rounds, sizes=(5, 7, 9, 9), species_count=3,
                           motion=rng.choice([0.0, 0.5, 1.0], len(scene.ions)),
                           direction=rng.uniform(0.0, np.pi, len(scene.ions)))
    return with_motion(moving, width_rounds, enable=enable)


@cocotb.test()
async def test_estimate_mixed_species(dut):
    """Enabled and disabled species in one frame, neighbours across them."""
    rng = np.random.default_rng(stimulus_seed(8106))
    scenes = [mixed_motion_scene(rng, rounds, width_rounds, enable)
              for rounds, width_rounds, enable in ((2, 2, 0b101), (3, 1, 0b010), (1, 2, 0b011),
                                                   (2, 2, 0b1000))]
    for scene in scenes:
        lists = fm.find_neighbours(scene.ions, scene.cfg)
        on = [scene.cfg.estimating(ion.species) for ion in scene.ions]
        across = sum(1 for i, found in enumerate(lists) for j in found if on[i] != on[j])
        dut._log.info("ENABLE %#x: %d estimated ions, %d neighbour pairs across the enable",
                      scene.cfg.motion_enable, sum(on), across)
        assert across or not any(on), "no neighbour across the enable"
    _, frames, _ = await run_motion(dut, stimulus_seed(89), scenes, p_valid=0.8, p_ready=0.9)
    await same_positions(dut, stimulus_seed(90), scenes, frames)


@cocotb.test()
async def test_estimate_baseline(dut):
    """MOTION_BASE per species, a reading held at the top of Q5.9, and MOTION_CONVERGE of 0 and 1 px^2."""
    rng = np.random.default_rng(stimulus_seed(8107))
    # Species 3 is 6 pixels wide, so its squared width never falls below 18 px^2
    sigmas = (1.2, 1.6, 2.0, 6.0)
    xs = [8.0, 22.3, 36.6, 120.0, 66.4, 80.0]
    ys = [10.0, 12.4, 9.7, 11.0, 10.5, 12.0]
    species = [0, 1, 2, 3, 0, 2]
    scenes = []
    for width_rounds, converge in ((1, 0), (2, 0x1000), (2, 0x40)):
        scene = ff.make_scene(rng, 140, 22, xs, ys, [5000] * 6, species, sigmas, 5, fit_iters=2,
                              species_count=4, motion=[0.8, 0.0, 1.2, 0.0, 0.0, 0.6],
                              direction=[0.0, 0.0, DIAGONAL, 0.0, 0.0, np.pi / 2])
        base = [int(round(scene.cfg.sigma(s) ** 2 * 4096)) for s in range(3)] + [0]
        base[1] = 0xFFFF
        scenes.append(with_motion(scene, width_rounds, base=base, converge=converge))
    results = expected_frame(scenes[0], 0)[1]
    assert results[3].motion.vx_code == 8191, "the wide species does not reach the top of Q5.9"
    assert results[1].motion.vx < -8.0
    assert not any(res.motion.converged for res in results)
    await run_motion(dut, stimulus_seed(91), scenes, p_ready=0.8)


@cocotb.test()
async def test_estimate_first_ion_only(dut):
    """Frames of 1, 2 and 3 ions where only ion 0's species is estimated, W = 1 and 2, apart and as neighbours."""
    rng = np.random.default_rng(stimulus_seed(8108))
    scenes = []
    for width_rounds in (1, 2):
        for pitch in (14.0, 3.5):
            for count in (1, 2, 3):
                xs = [8.0 + pitch * k + rng.uniform(-0.3, 0.3) for k in range(count)]
                ys = [10.0 + rng.uniform(-0.3, 0.3) for _ in range(count)]
                scene = ff.make_scene(rng, 48, 20, xs, ys, [4000] * count, [0] + [1] * (count - 1),
                                      (1.3, 1.8), 5, fit_iters=2, species_count=2,
                                      motion=[1.0] + [0.5] * (count - 1), direction=0.0)
                scenes.append(with_motion(scene, width_rounds, enable=0b01))

    # Check the frames reach the case: ion 0 estimated, every later ion not
    for scene in scenes:
        on = [scene.cfg.estimating(ion.species) for ion in scene.ions]
        assert on == [True] + [False] * (len(on) - 1), f"estimated ions {on}"
        pairs = sum(len(found) for found in fm.find_neighbours(scene.ions, scene.cfg))
        dut._log.info("%d-ion frame, W = %d: %d neighbour pairs", len(scene.ions),
                      scene.cfg.width_rounds, pairs)
    _, frames, _ = await run_motion(dut, stimulus_seed(99), scenes, p_valid=0.8, p_ready=0.7)
    await same_positions(dut, stimulus_seed(100), scenes, frames)


async def count_reads_at_table_write(dut, counts):
    """Count output reads of an ion in the cycle its width-table entry is written."""
    motion = dut.u_motion
    while True:
        await FallingEdge(dut.clk)
        if not (motion.out_rd_en.value.is_resolvable and motion.table_wr_en.value.is_resolvable):
            continue
        if int(motion.out_rd_en.value) and int(motion.table_wr_en.value):
            read = (int(motion.last_parity.value) << ION_INDEX_BITS) | int(motion.out_rd_ion.value)
            if int(motion.table_wr_addr.value) == read:
                counts.append(read)


@cocotb.test()
async def test_estimate_read_at_table_write(dut):
    """Frames whose last estimated ion is ion 1, read by the output in the cycle of its table write."""
    rng = np.random.default_rng(stimulus_seed(8109))
    scenes = []
    for width_rounds in (1, 2):
        for pitch in (14.0, 3.5):
            for species in ([0, 0], [1, 0], [0, 0, 1]):
                count = len(species)
                xs = [8.0 + pitch * k + rng.uniform(-0.3, 0.3) for k in range(count)]
                ys = [10.0 + rng.uniform(-0.3, 0.3) for _ in range(count)]
                scene = ff.make_scene(rng, 48, 20, xs, ys, [4000] * count, species, (1.3, 1.8), 5,
                                      fit_iters=2, species_count=2,
                                      motion=[1.0, 0.5, 0.0][:count], direction=0.0)
                scenes.append(with_motion(scene, width_rounds, enable=0b01))

    # Check the frames reach the case: ion 1 is the last estimated ion
    for scene in scenes:
        on = [scene.cfg.estimating(ion.species) for ion in scene.ions]
        assert on[1] and not any(on[2:]), f"estimated ions {on}"

    # The estimate mask and its count hold 0 from reset to the first frame
    bench = FitBench(dut, stimulus_seed(101))
    await bench.start()
    for name in ("estimated_q", "estimated_count_q"):
        value = getattr(dut, name).value
        assert value.is_resolvable and int(value) == 0, f"{name} is {value} after reset"
    dut._log.info("estimate mask and count are 0 after reset")

    counts = []
    monitor = cocotb.start_soon(count_reads_at_table_write(dut, counts))
    await run_motion(dut, stimulus_seed(102), scenes, p_valid=0.8, p_ready=0.7, bench=bench)
    monitor.cancel()
    dut._log.info("%d of %d frames read ion 1 in the cycle of its width-table write", len(counts),
                  len(scenes))
    assert len(counts) == len(scenes), "a frame missed the read at the table write"


async def wait_for(dut, condition, limit=200000):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(dut.clk)
    raise AssertionError("condition not reached")


@cocotb.test()
async def test_control_rounds_change(dut):
    """MOTION_CTRL changed while the frame before is fitted: each frame uses the value at its own start.

    ROUNDS of 3, which the register refuses, must be used as 2."""
    rng = np.random.default_rng(stimulus_seed(8201))
    settings = [(2, ALL_SPECIES), (0, ALL_SPECIES), (1, 0b01), (3, 0b10), (1, ALL_SPECIES)]
    base = ff.make_scene(rng, 64, 20, [10.0, 14.2, 30.1, 33.0, 50.0], [10.0, 10.6, 9.0, 10.4, 10.0],
                         [3000] * 5, [0, 1, 0, 1, 0], (1.3, 1.8), 6, fit_iters=2, species_count=2,
                         motion=[1.0, 0.0, 0.5, 1.2, 0.0], direction=[0.0, 0.0, DIAGONAL, 0.0, 0.0])
    scenes = [with_motion(base, min(rounds, 2), enable=enable) for rounds, enable in settings]
    lives = [dataclasses.replace(MotionLive.of(scene.cfg), rounds=rounds)
             for scene, (rounds, _) in zip(scenes, settings)]
    bench = FitBench(dut, stimulus_seed(92), motion=lives[0])
    await bench.start()
    expected = []
    sent = []
    for n, scene in enumerate(scenes):
        ctx, eof_ctx, results = bench.frame(scene)
        beats = fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx)
        bench.send(beats)
        sent.append(len(beats))
        expected.append((ctx, eof_ctx, results))

    # Change the settings once the frame before has started its fit
    for n in range(1, len(scenes)):
        taken = sum(sent[:n])
        await wait_for(dut, lambda: bench.in_taken >= taken and bench.eofs >= n - 1)
        await ClockCycles(dut.clk, 40)
        assert bench.eofs == n - 1, "the frame before left before the settings changed"
        bench.set_live(bench.converge_code, lives[n])
        dut._log.info("ROUNDS %d, ENABLE %#x set for frame %d while frame %d is fitted",
                      lives[n].rounds, lives[n].enable, n, n - 1)
    await bench.wait_frames(len(scenes))
    check = FrameCheck(dut._log)
    for n, (got, scene, (ctx, eof_ctx, results)) in enumerate(zip(bench.take_frames(), scenes,
                                                                   expected)):
        check.check(f"frame {n}", got, scene, ctx, results, eof_ctx)
    check.report()


@cocotb.test()
async def test_control_abort_backpressure(dut):
    """Width rounds on: an aborted frame between two frames, with and without backpressure."""
    rng = np.random.default_rng(stimulus_seed(8202))
    first = with_motion(ff.chain(rng, 6, 2.5, 1.5, 3000, 8, fit_iters=2, motion=0.8), 2)
    last = with_motion(ff.chain(rng, 4, 3.0, 1.3, 2500, 6, fit_iters=3, motion=1.0,
                                direction=DIAGONAL), 2)
    results = []
    for seed, p_valid, p_ready in ((93, 1.0, 1.0), (94, 0.5, 0.3)):
        bench = FitBench(dut, stimulus_seed(seed), motion=MotionLive.of(first.cfg))
        await bench.start()
        bench.p_valid = p_valid
        bench.p_ready = p_ready
        ctx_first, eof_first, model_first = bench.frame(first)
        ctx_abort, aborted = bench.contexts(first.cfg, eof_status={"aborted": 1})
        ctx_last, eof_last, model_last = bench.frame(last)
        bench.send(fb.frame_beats(ctx_first, first.ions, first.windows, first.cfg, eof_first))
        bench.send(fb.frame_beats(ctx_abort, first.ions[:4], first.windows[:4], first.cfg,
                                  eof_ctx=aborted))
        bench.send(fb.frame_beats(ctx_last, last.ions, last.windows, last.cfg, eof_last))
        await bench.wait_frames(3)
        frames = bench.take_frames()
        assert not frames[1]["ions"], "ions out of the aborted frame"
        assert frames[1]["sof"]["ctx"] == ctx_abort and frames[1]["eof"]["ctx"] == aborted, (
            f"aborted frame contexts differ in {fb.ctx_diff(frames[1]['sof']['ctx'], ctx_abort)}"
            f" and {fb.ctx_diff(frames[1]['eof']['ctx'], aborted)}")
        check = FrameCheck(dut._log)
        check.check("first frame", frames[0], first, ctx_first, model_first, eof_first)
        check.check("frame after the abort", frames[2], last, ctx_last, model_last, eof_last)
        check.report()
        results.append([[beat["ion"] for beat in frame["ions"]] for frame in frames])
        dut._log.info("p_valid %.1f, p_ready %.1f: aborted frame gave SOF and EOF only", p_valid,
                      p_ready)
    assert results[0] == results[1], "backpressure changed a result"


@cocotb.test()
async def test_control_reset(dut):
    """Reset while the width rounds run, no beat in reset or the cycle after, then a whole frame."""
    rng = np.random.default_rng(stimulus_seed(8203))
    scene = with_motion(ff.chain(rng, 12, 2.0, 1.5, 3000, 8, fit_iters=2, motion=1.0), 2)
    lists = fm.find_neighbours(scene.ions, scene.cfg)
    sizes = [scene.cfg.tmpl_size[ion.species] for ion in scene.ions]
    round_cycles = ion_round_cycles(sizes, [len(n) for n in lists])
    bench = FitBench(dut, stimulus_seed(95), motion=MotionLive.of(scene.cfg))
    await bench.start()
    ctx, eof_ctx = bench.contexts(scene.cfg)
    beats = fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx)
    bench.send(beats)
    await wait_for(dut, lambda: bench.in_taken >= len(beats))

    # Wait for the position rounds and half of the first width round
    await ClockCycles(dut.clk, 2 * round_cycles + round_cycles // 2)
    assert not bench.beats_out, "beats out before the width rounds ended"
    await bench.stop()
    dut._log.info("reset %d cycles after the EOF beat, in width round 1 of %d cycles",
                  bench.cycle - bench.last_in_cycle, round_cycles)
    await reset_with_beat_offered(dut, beats[0])
    bench.restart()
    after = with_motion(ff.chain(rng, 5, 3.0, 1.4, 2000, 6, fit_iters=2, motion=0.7,
                                 direction=np.pi / 2), 1)
    await run_motion(dut, 0, [after], bench=bench)


def motion_formula(scene):
    """Chapter cycles of a frame: R rounds over every ion, W over the estimated ones."""
    ions = scene.ions[:64]
    lists = fm.find_neighbours(ions, scene.cfg)
    sizes = [scene.cfg.tmpl_size[ion.species] for ion in ions]
    counts = [len(n) for n in lists]
    total = scene.cfg.rounds * ion_round_cycles(sizes, counts) + len(ions) + 6
    estimated = [i for i, ion in enumerate(ions) if scene.cfg.estimating(ion.species)]
    if estimated and scene.cfg.width_rounds:
        total += scene.cfg.width_rounds * ion_round_cycles([sizes[i] for i in estimated],
                                                           [counts[i] for i in estimated])
    return total, len(estimated)


@cocotb.test()
async def test_cycles_mixed_species(dut):
    """Frame cycles with enabled and disabled species, against the chapter's schedule."""
    rng = np.random.default_rng(stimulus_seed(8204))
    wrong = []
    cases = [(rounds, width_rounds, enable) for rounds in (1, 2, 4) for width_rounds, enable in
             ((1, 0b101), (2, 0b010), (2, 0b111), (0, 0b111))]
    for rounds, width_rounds, enable in cases:
        scene = mixed_motion_scene(rng, rounds, width_rounds, enable)
        formula, estimated = motion_formula(scene)
        cycles = await frame_cycles(dut, scene, stimulus_seed(96), motion=MotionLive.of(scene.cfg))
        dut._log.info("%d rounds, W = %d, ENABLE %#x, %d of %d ions estimated: %d cycles, "
                      "formula %d", rounds, width_rounds, enable, estimated, len(scene.ions),
                      cycles, formula)
        if cycles != formula:
            wrong.append(f"{rounds} rounds, W = {width_rounds}, ENABLE {enable:#x}: {cycles} "
                         f"cycles, formula {formula}")

    # Width rounds that no ion of the frame takes cost nothing
    scene = mixed_motion_scene(rng, 2, 2, 0b1000)
    cycles = await frame_cycles(dut, scene, stimulus_seed(97), motion=MotionLive.of(scene.cfg))
    formula = motion_formula(with_motion(scene, 0))[0]
    dut._log.info("W = 2 with no ion estimated: %d cycles, %d without width rounds", cycles,
                  formula)
    if cycles != formula:
        wrong.append(f"W = 2, no ion estimated: {cycles} cycles, {formula} without width rounds")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_cycles_budget(dut):
    """64 ions with 63 neighbours each, four position and two width rounds, within the frame period."""
    rng = np.random.default_rng(stimulus_seed(8205))
    scene = with_motion(block_scene(rng, 4), 2)
    formula, estimated = motion_formula(scene)
    assert estimated == 64
    cycles = await frame_cycles(dut, scene, stimulus_seed(98), motion=MotionLive.of(scene.cfg))
    dut._log.info("64 ions, 63 neighbours, R = 4, W = 2: %d cycles, formula %d, budget %d",
                  cycles, formula, FRAME_BUDGET)
    assert cycles == formula, f"{cycles} cycles, formula {formula}"
    assert cycles <= FRAME_BUDGET, f"{cycles} cycles, above the {FRAME_BUDGET}-cycle frame period"
