"""pxt_fitter design-review cases and the cycle formula"""

import cocotb
import numpy as np

import fit_beats as fb
import fit_frames as ff
from fit_bench import FitBench, FrameCheck, expected_frame, stimulus_seed
from fit_model import find_neighbours
from test_fit_neighbours import counted_scene


async def fit_once(dut, seed, scenes, p_valid, p_ready):
    """Fit the scenes from reset and return the output frames and the check."""
    bench = FitBench(dut, seed)
    await bench.start()
    bench.p_valid = p_valid
    bench.p_ready = p_ready
    expected = []
    for n, scene in enumerate(scenes):
        ctx, eof_ctx, results = bench.frame(scene)
        bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx))
        expected.append((ctx, eof_ctx, results))
    await bench.wait_frames(len(scenes))
    frames = bench.take_frames()
    check = FrameCheck(dut._log)
    for n, (got, scene, (ctx, eof_ctx, results)) in enumerate(zip(frames, scenes, expected)):
        check.check(f"frame {n} ({len(scene.ions)} ions)", got, scene, ctx, results, eof_ctx)
    return frames, check


def outputs(frames):
    return [[(b["ion"]["x"], b["ion"]["y"], tuple(b["ion"]["flags"].values()))
             for b in frame["ions"]] for frame in frames]


@cocotb.test()
async def test_chain_timing_independent(dut):
    """Chains of 1, 2 and 32 ions at 2-width spacing, with and without backpressure."""
    rng = np.random.default_rng(stimulus_seed(7101))
    scenes = [ff.chain(rng, n, 2.0, sigma, photons, background)
              for n, sigma, photons, background in ((1, 1.5, 2000, 8), (2, 1.3, 3000, 5),
                                                    (32, 1.6, 2500, 10), (32, 1.2, 1000, 15))]
    for scene in scenes[2:]:
        counts = [len(n) for n in find_neighbours(scene.ions, scene.cfg)]
        dut._log.info("32-ion chain at width %.2f: %d to %d neighbours an ion", scene.sigma_true[0],
                      min(counts[1:-1]), max(counts))
        assert min(counts[1:-1]) >= 2, "chain ions should be coupled both ways"
    smooth, check_smooth = await fit_once(dut, stimulus_seed(71), scenes, 1.0, 1.0)
    check_smooth.report()
    dut._log.info("no backpressure: done, now with backpressure")
    held, check_held = await fit_once(dut, stimulus_seed(72), scenes, 0.5, 0.3)
    check_held.report()
    assert outputs(smooth) == outputs(held), "results depend on backpressure"
    dut._log.info("results identical with and without backpressure")


@cocotb.test()
async def test_bright_narrow_and_edge(dut):
    """5,000 photons at width 1.2, and ions on the edges of a 512-pixel-wide window."""
    rng = np.random.default_rng(stimulus_seed(7102))
    width, height = 512, 12
    xs = [0.2, 255.0, 511.3, 510.6, 100.0]
    ys = [6.0, 6.0, 6.2, 0.3, 11.4]
    scene = ff.make_scene(rng, width, height, xs, ys, [5000] * 5, [0] * 5, (1.2,), 2)
    peak = expected_frame(scene, 0)[1][1].amplitude
    dut._log.info("fitted peak of the centred ion %.0f photoelectrons", peak)
    assert peak > 512
    _, check = await fit_once(dut, stimulus_seed(73), [scene], 0.8, 0.8)
    check.report()


def cluster_scene(rng, clusters, offsets, sigma, columns, pitch, rounds, size=9):
    """Tight clusters of ions (offsets from each cluster origin) on a grid."""
    xs = []
    ys = []
    for k in range(clusters):
        ox = 4 + pitch * (k % columns)
        oy = 4 + pitch * (k // columns)
        xs += [ox + dx for dx, _ in offsets]
        ys += [oy + dy for _, dy in offsets]
    width = int(max(xs)) + 6
    height = int(max(ys)) + 6
    n = len(xs)
    return ff.make_scene(rng, width, height, xs, ys, [2000] * n, [0] * n, (sigma,), 5,
                         fit_iters=rounds, sizes=(size,) * 4)


def loop_scene(rng, rounds):
    """32 ions on a closed loop at 6-pixel spacing with cut corners: two neighbours each at width 1.25.

    Width 1.25 reaches 3.75 pixels past the 9x9 box, so the next ion along a side
    (box distance 2) and across a cut corner (2, 2) qualify and the one after (8) does not.
    """
    pitch = 6
    columns, rows = 10, 6
    points = [(pitch * (i + 1), 0) for i in range(columns)]
    points += [(pitch * (columns + 1), pitch * (j + 1)) for j in range(rows)]
    points += [(pitch * (columns - i), pitch * (rows + 1)) for i in range(columns)]
    points += [(0, pitch * (rows - j)) for j in range(rows)]
    xs = [4 + x for x, _ in points]
    ys = [4 + y for _, y in points]
    return ff.make_scene(rng, max(xs) + 5, max(ys) + 5, xs, ys, [2000] * 32, [0] * 32, (1.25,), 5,
                         fit_iters=rounds)


def mixed_scene(rng, rounds):
    """Ions of three species with window sizes 5, 7 and 9 and uneven neighbour counts."""
    xs = [5.0, 8.0, 10.0, 20.0, 22.5, 24.0, 26.0, 40.0, 43.0, 45.0, 47.0, 55.0]
    ys = [6.0, 6.5, 8.0, 10.0, 9.0, 12.0, 10.0, 6.0, 7.0, 9.0, 6.5, 12.0]
    species = [0, 1, 2, 0, 1, 2, 0, 2, 2, 1, 0, 1]
    return ff.make_scene(rng, 64, 18, xs, ys, [2500] * 12, species, (1.3, 1.6, 2.0), 5,
                         fit_iters=rounds, sizes=(5, 7, 9, 9), species_count=3)


LANES = 8


def ion_round_cycles(sizes, counts):
    """Cycles of one round by the chapter's schedule of the column-factor unit and the pipeline."""
    count = len(sizes)
    start_cf = [0] * count
    last_read = [0] * count
    slots = [0] * count
    start = [0] * count
    free = [0] * count
    launch = None
    for i, (size, neighbours) in enumerate(zip(sizes, counts)):
        slots[i] = size * (-(-neighbours // LANES) + 1)

        # Take the ion once the unit and a set are free
        if i == 0:
            start_cf[i] = 6
        else:
            start_cf[i] = max([start_cf[i - 1] + sizes[i - 1], last_read[i - 1] + 1]
                              + ([free[i - 4] + 1] if i >= 4 else []))

        # Read the neighbours in groups of eight and launch each group
        read = start_cf[i] + 1
        left = neighbours
        while left:
            group = min(LANES, left)
            first = read if launch is None else max(read, launch)
            end = first + group - 1
            launch = end + 2 if launch is None else max(end + 2, launch + 9)
            read = end + 1
            left -= group
        last_read[i] = read - 1 if neighbours else start_cf[i]
        complete = start_cf[i] + size + 15
        if neighbours:
            complete = max(complete, launch + 23)

        # Stream the ion once its set is complete
        start[i] = complete + 1 if i == 0 else max(start[i - 1] + slots[i - 1], complete + 1)
        free[i] = start[i] + slots[i] + 23
    end = start[-1] + slots[-1]
    return 5 * -(-(end + 23) // 5) + 95


def frame_formula(scene):
    """Chapter cycles of a frame from the EOF beat taken to the EOF beat sent, and the lists."""
    ions = scene.ions[:64]
    lists = find_neighbours(ions, scene.cfg)
    sizes = [scene.cfg.tmpl_size[ion.species] for ion in ions]
    per_round = ion_round_cycles(sizes, [len(n) for n in lists])
    return scene.cfg.rounds * per_round + len(ions) + 6, lists


def block_scene(rng, rounds):
    """64 ions of width 2.0 on an 8x8 block of one-pixel pitch: 63 neighbours each."""
    xs = [10.0 + (k % 8) for k in range(64)]
    ys = [10.0 + (k // 8) for k in range(64)]
    return ff.make_scene(rng, 32, 32, xs, ys, [2000] * 64, [0] * 64, (2.0,), 5, fit_iters=rounds)


async def frame_cycles(dut, scene, seed, motion=None):
    """Cycles from the EOF beat taken to the EOF beat sent, ready held high, idle before.

    Only the beat count is checked here: the tight clusters of these frames
    make the fit diverge, which the other tests cover with compared values."""
    bench = FitBench(dut, seed, motion=motion)
    await bench.start()
    ctx, eof_ctx = bench.contexts(scene.cfg)
    bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg, eof_ctx))
    await bench.wait_frames(1)
    got = bench.take_frames()[0]
    assert len(got["ions"]) == len(scene.ions), f"{len(got['ions'])} ion beats"
    return got["eof"]["cycle"] - bench.last_in_cycle


@cocotb.test()
async def test_cycle_formula(dut):
    """The chapter's frame cycles for 64 ions with 63 neighbours, in clusters, 32 with two, a mix and counts 0 to 63."""
    rng = np.random.default_rng(stimulus_seed(7103))
    ring8 = [(0, 0), (2, 0), (4, 0), (0, 2), (4, 2), (0, 4), (2, 4), (4, 4)]
    builders = {
        "64 ions, 63 neighbours": (lambda r: block_scene(rng, r), {63}, (1, 4)),
        "64 ions in clusters, 7 to 20 neighbours": (lambda r: cluster_scene(rng, 8, ring8, 2.0, 4, 11, r),
                                                    None, (1, 4)),
        "32 ions, 2 neighbours": (lambda r: loop_scene(rng, r), {2}, (1, 2, 3, 4)),
        "12 ions, sizes 5 to 9": (lambda r: mixed_scene(rng, r), None, (1, 2, 3, 4)),
        "64 ions, 0 to 63 neighbours": (lambda r: counted_scene(rng, 63, rounds=r), None, (2,)),
    }
    chapter = {("64 ions, 63 neighbours", 4): 21690, ("32 ions, 2 neighbours", 4): 2958}
    wrong = []
    for name, (build, counts, round_list) in builders.items():
        for rounds in round_list:
            scene = build(rounds)
            formula, lists = frame_formula(scene)
            if counts is not None:
                assert {len(n) for n in lists} == counts, (name, {len(n) for n in lists})
            cycles = await frame_cycles(dut, scene, stimulus_seed(74 + rounds))
            dut._log.info("%s, %d rounds: %d cycles, formula %d", name, rounds, cycles, formula)
            if cycles != formula:
                wrong.append(f"{name}, {rounds} rounds: {cycles} cycles, formula {formula}")
            if (name, rounds) in chapter and cycles != chapter[(name, rounds)]:
                wrong.append(f"{name}, {rounds} rounds: {cycles} cycles, chapter table "
                             f"{chapter[(name, rounds)]}")
    assert not wrong, "; ".join(wrong)
