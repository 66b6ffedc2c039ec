"""pxt_fitter neighbour lanes against the float64 fitter model"""

import cocotb
import numpy as np

import fit_frames as ff
import fit_model as fm
from fit_bench import stimulus_seed
from test_fit import run_scenes

# Neighbour lanes of the row pipeline
LANES = 8
MAX_NEIGHBOURS = fm.MAX_IONS - 1
WIDTH, HEIGHT = 64, 40
PROBE = (32, 20)

# A dropped neighbour must move the probe by twice the position tolerance
SENSITIVITY = 2.0 / 64


def reach_offsets(half, code):
    """Integer offsets from a probe with window half size half that qualify a neighbour of width code."""
    reach = max(code, 8)
    offsets = []
    for dy in range(-half - 8, half + 9):
        for dx in range(-half - 8, half + 9):
            box_x = max(abs(dx) - half, 0)
            box_y = max(abs(dy) - half, 0)
            if (dx, dy) != (0, 0) and 256 * (box_x ** 2 + box_y ** 2) <= 9 * reach * reach:
                offsets.append((dx, dy))
    return offsets


def spread(rng, candidates, count, taken, gap):
    """Up to count of the candidates, each at least gap from the others and from taken."""
    chosen = []
    if count <= 0:
        return chosen
    for index in rng.permutation(len(candidates)):
        point = candidates[index]
        if all(np.hypot(point[0] - q[0], point[1] - q[1]) >= gap for q in taken + chosen):
            chosen.append(point)
            if len(chosen) == count:
                break
    return chosen


def lane_slots(count):
    """Positions in the neighbour list at the first two lane edges, and the first and last."""
    slots = {0, count - 1, LANES - 1, LANES, 2 * LANES - 1, 2 * LANES}
    return sorted(s for s in slots if 0 <= s < count)


def probe_round_one(scene, probe, neighbours):
    """Round-1 position of the probe with the given neighbours subtracted."""
    cfg = scene.cfg
    ion = scene.ions[probe]
    size = cfg.tmpl_size[ion.species]
    sigma = cfg.sigma(ion.species)
    grid_x, grid_y = fm.window_grid(ion.x, ion.y, size)
    pix, valid = scene.windows[probe]
    data = np.asarray(pix, dtype=np.float64)[:size, :size] / fm.CODE_SCALE
    for j in neighbours:
        nx, ny, namp, _ = fm.initial_params(scene.ions[j])
        data = data - namp * fm.gaussian(grid_x, grid_y, nx, ny, cfg.sigma(scene.ions[j].species))
    start = fm.initial_params(ion)
    normal, rhs = fm.normal_equations(data, np.asarray(valid)[:size, :size], grid_x, grid_y,
                                      start, sigma)
    step, _ = fm.ldl_solve(normal, rhs)
    if step is None:
        return None
    return (start[0] + float(np.clip(step[0], -1.0, 1.0)),
            start[1] + float(np.clip(step[1], -1.0, 1.0)))


def insensitive_slots(scene, probe, neighbours, slots):
    """Slots whose neighbour, left out, moves the probe's round-1 position too little to see."""
    full = probe_round_one(scene, probe, neighbours)
    weak = []
    for slot in slots:
        less = probe_round_one(scene, probe, neighbours[:slot] + neighbours[slot + 1:])
        if full is None or less is None or max(abs(full[0] - less[0]),
                                                abs(full[1] - less[1])) < SENSITIVITY:
            weak.append(slot)
    return weak


def counted_scene(rng, count, probe_size=9, probe_sigma=1.5, neighbour_sigma=1.0,
                  neighbour_size=7, rounds=None, probe_index=0, outsiders=0, attempts=30):
    """A probe ion with exactly count neighbours, the ions at the lane edges close and bright.

    The neighbours are species 1. The ions at the lane edges of the list sit
    inside the probe's window, and a draw is kept only when leaving any of
    them out moves the probe's round-1 position by more than twice the
    tolerance. Outsiders are ions just past the reach.
    """
    for _ in range(attempts):
        scene, weak = draw_counted(rng, count, probe_size, probe_sigma, neighbour_sigma,
                                   neighbour_size, rounds, probe_index, outsiders)
        if not weak:
            return scene
    raise AssertionError(f"{count} neighbours: slots {weak} move the probe too little")


def draw_counted(rng, count, probe_size, probe_sigma, neighbour_sigma, neighbour_size, rounds,
                 probe_index, outsiders):
    code = ff.psf_code(neighbour_sigma)
    half = probe_size // 2
    candidates = reach_offsets(half, code)
    near = [p for p in candidates if max(abs(p[0]), abs(p[1])) <= half]
    slots = lane_slots(count)
    points = spread(rng, near, len(slots), [(0, 0)], 2.0)
    gap = 2.2
    while len(points) < count and gap > 0.9:
        points += spread(rng, candidates, count - len(points), [(0, 0)] + points, gap)
        gap -= 0.1
    assert len(points) == count, f"only {len(points)} of {count} neighbours placed"

    # Put the close ions at the lane edges of the list, the rest in random order
    rest = points[len(slots):]
    order = [None] * count
    for slot, point in zip(slots, points[:len(slots)]):
        order[slot] = point
    others = iter(rest[k] for k in rng.permutation(len(rest)))
    order = [p if p is not None else next(others) for p in order]

    # Add ions just past the reach
    beyond = [p for p in reach_offsets(half, code + 8) if p not in candidates]
    order_out = spread(rng, beyond, outsiders, list(order) + [(0, 0)], 2.0)

    placements = list(order)
    placements.insert(probe_index, (0, 0))
    species = [1] * count
    species.insert(probe_index, 0)
    placements += order_out
    species += [1] * len(order_out)
    centres = [(PROBE[0] + dx, PROBE[1] + dy) for dx, dy in placements]
    xs = [x + rng.uniform(-0.3, 0.3) for x, _ in centres]
    ys = [y + rng.uniform(-0.3, 0.3) for _, y in centres]
    photons = rng.uniform(500, 2000, len(centres))
    photons[probe_index] = 3000
    for slot in slots:
        photons[slot + (slot >= probe_index)] = rng.uniform(3000, 5000)
    if rounds is None:
        rounds = int(rng.integers(1, 5)) if count < 24 else int(rng.integers(1, 3))
    scene = ff.make_scene(rng, WIDTH, HEIGHT, xs, ys, photons, species,
                          (probe_sigma, neighbour_sigma), float(rng.uniform(2, 20)),
                          fit_iters=rounds, sizes=(probe_size, neighbour_size, 9, 9),
                          species_count=2, centres=centres)

    # Check the count and that every lane edge is seen
    neighbours = fm.find_neighbours(scene.ions, scene.cfg)[probe_index]
    assert len(neighbours) == count, (count, len(neighbours))
    scene.notes["probe"] = probe_index
    return scene, insensitive_slots(scene, probe_index, neighbours, slots)


def describe(dut, scene, label):
    lists = fm.find_neighbours(scene.ions, scene.cfg)
    probe = scene.notes.get("probe", 0)
    counts = [len(n) for n in lists]
    dut._log.info("%s: %d ions, probe %d with %d neighbours, ions with 0 to %d neighbours, "
                  "%d rounds", label, len(scene.ions), probe, counts[probe], max(counts),
                  scene.cfg.fit_iters)


@cocotb.test()
async def test_lane_boundaries(dut):
    """Every neighbour count around the lane passes: 0, 1, K-1, K, K+1, 2K-1, 2K, 2K+1, 3K, 62, 63."""
    rng = np.random.default_rng(stimulus_seed(5301))
    counts = [0, 1, LANES - 1, LANES, LANES + 1, 2 * LANES - 1, 2 * LANES, 2 * LANES + 1,
              3 * LANES, MAX_NEIGHBOURS - 1, MAX_NEIGHBOURS]
    scenes = []
    for k, count in enumerate(counts):
        probe_index = 0 if k % 3 == 0 else (count if k % 3 == 1 else count // 2)
        outsiders = min(4, MAX_NEIGHBOURS - count)
        scene = counted_scene(rng, count, probe_index=probe_index, outsiders=outsiders)
        describe(dut, scene, f"{count} neighbours")
        scenes.append(scene)
    await run_scenes(dut, stimulus_seed(21), scenes, p_valid=0.9, p_ready=0.8)


@cocotb.test()
async def test_random_counts(dut):
    """Neighbour counts drawn from 0 to 63, with random widths, window sizes and rounds."""
    rng = np.random.default_rng(stimulus_seed(5302))
    scenes = []
    for k in range(14):
        count = int(rng.integers(0, MAX_NEIGHBOURS + 1))
        dense = count > 40
        probe_size = 9 if dense else int(rng.choice([5, 7, 9]))
        neighbour_sigma = float(rng.choice([1.0, 1.2])) if dense else float(
            rng.choice([1.0, 1.2, 1.5, 2.0]))
        scene = counted_scene(rng, count, probe_size=probe_size,
                              probe_sigma=float(rng.uniform(1.2, 2.0)),
                              neighbour_sigma=neighbour_sigma,
                              neighbour_size=int(rng.choice([5, 7, 9])),
                              probe_index=int(rng.integers(0, count + 1)),
                              outsiders=int(rng.integers(0, min(6, MAX_NEIGHBOURS - count) + 1)))
        describe(dut, scene, f"random frame {k}")
        scenes.append(scene)
    await run_scenes(dut, stimulus_seed(22), scenes, p_valid=0.8, p_ready=0.7)


@cocotb.test()
async def test_compact_crystal(dut):
    """64 ions of a triangular crystal at two widths, width 1.2, inner ions with over 4K neighbours."""
    rng = np.random.default_rng(stimulus_seed(5303))
    scenes = []
    for rounds in (1, 2, 4):
        scene = ff.crystal(rng, 8, 8, 2.0, 1.2, np.exp(rng.uniform(np.log(500), np.log(5000), 64)),
                           float(rng.uniform(2, 20)), fit_iters=rounds)
        counts = [len(n) for n in fm.find_neighbours(scene.ions, scene.cfg)]
        assert max(counts) > 4 * LANES, max(counts)
        describe(dut, scene, f"crystal, {rounds} rounds")
        scenes.append(scene)
    await run_scenes(dut, stimulus_seed(23), scenes, p_ready=0.9)


@cocotb.test()
async def test_reach_edge(dut):
    """Neighbours exactly at the reach of the window box and one pixel beyond, on every side."""
    rng = np.random.default_rng(stimulus_seed(5304))
    scenes = []
    for probe_size, code in ((9, 16), (7, 19), (5, 32), (9, 24)):
        half = probe_size // 2
        inside = set(reach_offsets(half, code))
        edge = [p for p in inside
                if any((p[0] + sx, p[1] + sy) not in inside
                       for sx, sy in ((1, 0), (-1, 0), (0, 1), (0, -1)))
                and max(abs(p[0]), abs(p[1])) > half]
        outside = [(dx, dy) for dx in range(-half - 9, half + 10) for dy in range(-half - 9, half + 10)
                   if (dx, dy) not in inside and (dx, dy) != (0, 0)
                   and any((dx + sx, dy + sy) in inside
                           for sx, sy in ((1, 0), (-1, 0), (0, 1), (0, -1)))]
        ring = spread(rng, edge, LANES + 1, [(0, 0)], 3.0)
        past = spread(rng, outside, 6, [(0, 0)] + ring, 3.0)
        placements = [(0, 0)] + ring + past
        centres = [(PROBE[0] + dx, PROBE[1] + dy) for dx, dy in placements]
        species = [0] + [1] * (len(placements) - 1)
        scene = ff.make_scene(rng, WIDTH, HEIGHT, [x for x, _ in centres], [y for _, y in centres],
                              rng.uniform(1500, 5000, len(centres)), species,
                              (1.4, code / 16.0), float(rng.uniform(2, 20)),
                              fit_iters=int(rng.integers(1, 5)),
                              sizes=(probe_size, 7, 9, 9), species_count=2, centres=centres)
        neighbours = fm.find_neighbours(scene.ions, scene.cfg)[0]
        assert neighbours == list(range(1, len(ring) + 1)), (probe_size, code, neighbours)
        describe(dut, scene, f"reach edge, {probe_size}x{probe_size} window, width code {code}")
        scenes.append(scene)
    await run_scenes(dut, stimulus_seed(24), scenes, p_ready=0.8)


@cocotb.test()
async def test_frame_edge(dut):
    """A probe on a corner of the frame window with K+1 neighbours along both edges, clipped windows."""
    rng = np.random.default_rng(stimulus_seed(5305))
    scenes = []
    for corner in ((0, 0), (WIDTH - 1, HEIGHT - 1), (0, HEIGHT - 1)):
        sx = 1 if corner[0] == 0 else -1
        sy = 1 if corner[1] == 0 else -1
        offsets = [(2, 0), (4, 0), (6, 0), (0, 2), (0, 4), (0, 6), (2, 2), (4, 3), (3, 5)]
        placements = [(0, 0)] + offsets
        centres = [(corner[0] + sx * dx, corner[1] + sy * dy) for dx, dy in placements]
        xs = [min(max(x + rng.uniform(-0.3, 0.3), 0.0), WIDTH - 1.0) for x, _ in centres]
        ys = [min(max(y + rng.uniform(-0.3, 0.3), 0.0), HEIGHT - 1.0) for _, y in centres]
        scene = ff.make_scene(rng, WIDTH, HEIGHT, xs, ys, rng.uniform(1500, 5000, len(xs)),
                              [0] * len(xs), (1.2,), float(rng.uniform(2, 20)),
                              fit_iters=int(rng.integers(1, 5)), centres=centres)
        assert fm.find_neighbours(scene.ions, scene.cfg)[0] == list(range(1, LANES + 2))
        assert not scene.windows[0][1].all()
        describe(dut, scene, f"corner {corner}")
        scenes.append(scene)
    await run_scenes(dut, stimulus_seed(25), scenes, p_ready=0.8)


@cocotb.test()
async def test_saturated_neighbour_light(dut):
    """Saturated pixels in the probe's window where a bright neighbour's light falls."""
    rng = np.random.default_rng(stimulus_seed(5306))
    scenes = []
    # A neighbour three pixels away saturates at its peak, inside the probe's window
    scenes.append(ff.make_scene(rng, WIDTH, HEIGHT, [32.2, 35.0, 28.1, 32.0], [20.1, 20.0, 22.3, 15.8],
                                [2500, 60000, 2000, 1500], [0] * 4, (1.2,), 8))
    # Flagged pixels on a neighbour's flank, shared by both windows, with K+1 neighbours
    offsets = [(3, 0), (-3, 0), (0, 3), (0, -3), (2, 2), (-2, -2), (2, -2), (-2, 2), (5, 1)]
    centres = [PROBE] + [(PROBE[0] + dx, PROBE[1] + dy) for dx, dy in offsets]
    xs = [x + rng.uniform(-0.3, 0.3) for x, _ in centres]
    ys = [y + rng.uniform(-0.3, 0.3) for _, y in centres]
    for rounds in (1, 4):
        scenes.append(ff.make_scene(rng, WIDTH, HEIGHT, xs, ys, rng.uniform(1500, 4000, len(xs)),
                                    [0] * len(xs), (1.5,), 6, fit_iters=rounds, centres=centres,
                                    saturate=[(PROBE[0] + 2, PROBE[1]), (PROBE[0] + 3, PROBE[1] + 1),
                                              (PROBE[0] - 2, PROBE[1] - 3)]))
    for scene in scenes:
        pix, valid = scene.windows[0]
        neighbours = fm.find_neighbours(scene.ions, scene.cfg)[0]
        assert not valid.all() and neighbours, "no flagged pixel or no neighbour"
        assert scene.ions[1].amplitude == 0 or not scene.windows[1][1].all()
        describe(dut, scene, "saturated neighbour light")
    await run_scenes(dut, stimulus_seed(26), scenes, p_ready=0.8)
