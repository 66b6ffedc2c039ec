"""pxt_fitter design-review cases and the cycle formula"""

import cocotb
import numpy as np

import fit_beats as fb
import fit_frames as ff
from fit_bench import FitBench, FrameCheck, expected_frame
from fit_model import find_neighbours


async def fit_once(dut, seed, scenes, p_valid, p_ready):
    """Fit the scenes from reset and return the output frames and the check."""
    bench = FitBench(dut, seed)
    await bench.start()
    bench.p_valid = p_valid
    bench.p_ready = p_ready
    expected = []
    for n, scene in enumerate(scenes):
        ctx, results = expected_frame(scene, n)
        bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg))
        expected.append((ctx, results))
    await bench.wait_frames(len(scenes))
    frames = bench.take_frames()
    check = FrameCheck(dut._log)
    for n, (got, scene, (ctx, results)) in enumerate(zip(frames, scenes, expected)):
        check.check(f"frame {n} ({len(scene.ions)} ions)", got, scene, ctx, results)
    return frames, check


def outputs(frames):
    return [[(b["ion"]["x"], b["ion"]["y"], tuple(b["ion"]["flags"].values()))
             for b in frame["ions"]] for frame in frames]


@cocotb.test()
async def test_chain_timing_independent(dut):
    """Chains of 1, 2 and 32 ions at 2-width spacing, with and without backpressure."""
    rng = np.random.default_rng(7101)
    scenes = [ff.chain(rng, n, 2.0, sigma, photons, background)
              for n, sigma, photons, background in ((1, 1.5, 2000, 8), (2, 1.3, 3000, 5),
                                                    (32, 1.6, 2500, 10), (32, 1.2, 1000, 15))]
    for scene in scenes[2:]:
        counts = [len(n) for n in find_neighbours(scene.ions, scene.cfg)]
        dut._log.info("32-ion chain at width %.2f: %d to %d neighbours an ion", scene.sigma_true[0],
                      min(counts[1:-1]), max(counts))
        assert min(counts[1:-1]) >= 2, "chain ions should be coupled both ways"
    smooth, check_smooth = await fit_once(dut, 71, scenes, 1.0, 1.0)
    check_smooth.report()
    dut._log.info("no backpressure: done, now with backpressure")
    held, check_held = await fit_once(dut, 72, scenes, 0.5, 0.3)
    check_held.report()
    assert outputs(smooth) == outputs(held), "results depend on backpressure"
    dut._log.info("results identical with and without backpressure")


@cocotb.test()
async def test_bright_narrow_and_edge(dut):
    """5,000 photons at width 1.2, and ions on the edges of a 512-pixel-wide window."""
    rng = np.random.default_rng(7102)
    width, height = 512, 12
    xs = [0.2, 255.0, 511.3, 510.6, 100.0]
    ys = [6.0, 6.0, 6.2, 0.3, 11.4]
    scene = ff.make_scene(rng, width, height, xs, ys, [5000] * 5, [0] * 5, (1.2,), 2)
    peak = expected_frame(scene, 0)[1][1].amplitude
    dut._log.info("fitted peak of the centred ion %.0f photoelectrons", peak)
    assert peak > 512
    _, check = await fit_once(dut, 73, [scene], 0.8, 0.8)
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


def round_cycles(queue):
    """Cycles of one round whose streaming takes queue cycles."""
    return 5 * -(-(queue + 3) // 5) + 130


def frame_formula(scene):
    """Chapter cycles of a frame, and the most that ions shorter than 18 cycles may add."""
    ions = scene.ions[:64]
    lists = find_neighbours(ions, scene.cfg)
    cost = [(1 + len(n)) * scene.cfg.tmpl_size[ion.species] for ion, n in zip(ions, lists)]
    rounds = scene.cfg.rounds
    short = sum(max(0, 18 - p) for p in cost)
    streaming = cost[0] + sum(cost)
    queues = [streaming + 3 * len(lists[0])] + [streaming] * (rounds - 1)
    total = sum(round_cycles(q) for q in queues) + len(ions) + 11
    most = sum(round_cycles(q + short) for q in queues) + len(ions) + 11
    return total, most - total, lists


async def frame_cycles(dut, scene, seed):
    """Cycles from the EOF beat taken to the EOF beat sent, ready held high, idle before.

    Only the beat count is checked here: the tight clusters of these frames
    make the fit diverge, which the other tests cover with compared values."""
    bench = FitBench(dut, seed)
    await bench.start()
    ctx, _ = expected_frame(scene, 1)
    bench.send(fb.frame_beats(ctx, scene.ions, scene.windows, scene.cfg))
    await bench.wait_frames(1)
    got = bench.take_frames()[0]
    assert len(got["ions"]) == len(scene.ions), f"{len(got['ions'])} ion beats"
    return got["eof"]["cycle"] - bench.last_in_cycle


@cocotb.test()
async def test_cycle_formula(dut):
    """T_frame = T_1 + ... + T_R + N + 11 for 64 ions with six neighbours, 32 with two, and a mix."""
    rng = np.random.default_rng(7103)
    ring8 = [(0, 0), (2, 0), (4, 0), (0, 2), (4, 2), (0, 4), (2, 4), (4, 4)]
    builders = {
        "64 ions, 6 neighbours": lambda r: cluster_scene(rng, 8, ring8, 2.0, 4, 11, r),
        "32 ions, 2 neighbours": lambda r: loop_scene(rng, r),
        "12 ions, sizes 5 to 9": lambda r: mixed_scene(rng, r),
    }
    chapter = {("64 ions, 6 neighbours", 4): 17015, ("32 ions, 2 neighbours", 4): 4148}
    wrong = []
    for name, build in builders.items():
        for rounds in ((1, 4) if name.startswith("64") else (1, 2, 3, 4)):
            scene = build(rounds)
            formula, slack, lists = frame_formula(scene)
            if name.startswith("64"):
                assert {len(n) for n in lists} == {6}
            if name.startswith("32"):
                assert {len(n) for n in lists} == {2}
            cycles = await frame_cycles(dut, scene, 74 + rounds)
            dut._log.info("%s, %d rounds: %d cycles, formula %d (up to %d more allowed)", name,
                          rounds, cycles, formula, slack)
            if not formula <= cycles <= formula + slack:
                wrong.append(f"{name}, {rounds} rounds: {cycles} cycles, formula {formula}"
                             f"{f' to {formula + slack}' if slack else ''}")
            if (name, rounds) in chapter and cycles != chapter[(name, rounds)]:
                wrong.append(f"{name}, {rounds} rounds: {cycles} cycles, chapter table "
                             f"{chapter[(name, rounds)]}")
    assert not wrong, "; ".join(wrong)
