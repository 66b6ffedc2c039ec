"""pxt_matcher against the float64 model."""

import random

import cocotb
import numpy as np

import match_model as mm
from match_env import MatchEnv, MatchFrame, decode_ion
from match_scenes import candidates_of, gaussian_set, random_ions, spot_codes
from match_types import CTX, STATUS

SIZES = (5, 7, 9)


async def bench(dut, seed, **options):
    env = MatchEnv(dut, seed, **options)
    await env.start()
    return env


async def finish(env, what):
    await env.run()
    bad = env.check()
    assert bad == 0, f"{what}: {bad} frames or protocol errors, first: {env.problems[0]}"


@cocotb.test()
async def test_template_port(dut):
    """Writes and reads of both sets, every species, row and column, and unmapped cells."""
    env = await bench(dut, 31)
    rng = random.Random(31)
    cells = [(t, s, r, c) for t in range(2) for s in range(4) for r in range(9) for c in range(9)]
    for cell in cells:
        env.write_template(*cell, rng.choice([-32768, 32767, 0, -1, rng.randint(-32768, 32767)]))
    for row, col in ((9, 0), (0, 9), (15, 15), (12, 3)):
        env.write_template(rng.randint(0, 1), rng.randint(0, 3), row, col, 0x5A5A)
    rng.shuffle(cells)
    for cell in cells:
        env.read_template(*cell)
    for row, col in ((9, 0), (0, 9), (15, 15), (12, 3)):
        env.read_template(rng.randint(0, 1), rng.randint(0, 3), row, col)

    # Read each coefficient right after writing it
    for _ in range(100):
        cell = rng.choice(cells)
        env.write_template(*cell, rng.randint(-32768, 32767))
        env.read_template(*cell)
    await env.run()
    dut._log.info("template port: %d reads answered", len(env.tmpl_reads))
    assert len(env.tmpl_reads) == len(cells) + 104
    assert not env.errors, env.errors[:3]


def random_frame(rng, np_rng, label, tmpl_set, species_count=None, sizes=None,
                 max_candidates=128):
    width = int(rng.choice([24, 40, 64, 100, 128]))
    height = int(rng.choice([16, 24, 32, 40]))
    if species_count is None:
        species_count = rng.randint(1, 4)
    if sizes is None:
        sizes = tuple(rng.choice(SIZES) for _ in range(4))
    ions = random_ions(np_rng, height, width, rng.randint(1, 10), min(max(species_count, 1), 4))
    if rng.random() < 0.2:
        # Bright ions clip at 32766, the largest code that is not flagged
        ions = [(x, y, sigma, photons * 12) for x, y, sigma, photons in ions]
    saturate = rng.choice([None, None, 150.0])
    codes = spot_codes(height, width, ions, np_rng, sky=rng.choice([2, 10, 20]),
                       saturate=saturate)
    if rng.random() < 0.3:
        codes[np_rng.random(codes.shape) < 0.02] = mm.FLAG_LOW
    candidates = candidates_of(codes)[:max_candidates]
    threshold = rng.choice([0, 8192, 16384, 24000, -32768, rng.randint(-32768, 32767)])
    return MatchFrame(codes, candidates, species_count=species_count, tmpl_size=sizes,
                      tmpl_set=tmpl_set, threshold=threshold,
                      row_cycles=rng.choice([0, 0, width]), cand_gap=rng.choice([(0, 0),
                                                                                  (0, 40)]),
                      label=label)


async def load_sets(env, set0, set1):
    env.load_templates(0, set0)
    env.load_templates(1, set1)
    await env.run()


@cocotb.test()
async def test_random_frames(dut):
    """Random windows, sizes, species counts, edges, saturation, Gaussian and random templates."""
    rng = random.Random(32)
    np_rng = np.random.default_rng(32)
    env = await bench(dut, 32, fit_ready=0.7, store_stall=0.2)

    # Set 1 holds full-scale random coefficients, whose scores lie near 0
    await load_sets(env, gaussian_set((9, 9, 9, 9)), np_rng.integers(-32768, 32768, (4, 9, 9)))
    for n in range(12):
        frame = random_frame(rng, np_rng, f"random {n}", tmpl_set=n % 2)
        env.send(frame)
        dut._log.info("frame random %d: %dx%d, %d candidates, S=%d, sizes %s, threshold %d",
                      n, frame.width, frame.height, len(frame.candidates), frame.cfg.species(),
                      frame.cfg.tmpl_size, frame.threshold)
    await finish(env, "random frames")


@cocotb.test()
async def test_sizes_and_counts(dut):
    """Every template size with every species count, sizes out of range included."""
    rng = random.Random(33)
    np_rng = np.random.default_rng(33)
    env = await bench(dut, 33)
    await load_sets(env, gaussian_set((9, 9, 9, 9)), gaussian_set((9, 9, 9, 9), -20000, -8000))
    cases = [((size,) * 4, count) for size in SIZES for count in (1, 2, 3, 4)]
    cases += [((0, 6, 8, 15), 4), ((15, 15, 15, 15), 1), ((9, 7, 5, 9), 0), ((5, 9, 7, 5), 7)]
    for n, (sizes, species_count) in enumerate(cases):
        label = f"sizes {'/'.join(map(str, sizes))} S={species_count}"
        env.send(random_frame(rng, np_rng, label, tmpl_set=n % 2, species_count=species_count,
                              sizes=sizes, max_candidates=10))
    await finish(env, "sizes and counts")


@cocotb.test()
async def test_template_writes_in_flight(dut):
    """The inactive set is written and read while frames use the other one."""
    rng = random.Random(34)
    np_rng = np.random.default_rng(34)
    env = await bench(dut, 34, fit_ready=0.8)
    await load_sets(env, gaussian_set((9, 7, 5, 9)), gaussian_set((9, 9, 9, 9)))
    for n in range(3):
        env.send(random_frame(rng, np_rng, f"set 0 while writing set 1, {n}", tmpl_set=0,
                              sizes=(9, 7, 5, 9)))
    for _ in range(200):
        cell = (1, rng.randint(0, 3), rng.randint(0, 8), rng.randint(0, 8))
        env.write_template(*cell, rng.randint(-32768, 32767))
        env.read_template(*cell)
    await finish(env, "writes in flight")
    dut._log.info("template port: %d reads answered, the port waited %d cycles",
                  len(env.tmpl_reads), env.tmpl_busy_cycles)


@cocotb.test()
async def test_close_candidates(dut):
    """Two equal ions of width 1.2 at (20, 20) and (23, 23), each at its own position."""
    env = await bench(dut, 35)
    await load_sets(env, gaussian_set((9, 9, 9, 9)), gaussian_set((7, 7, 7, 7)))
    np_rng = np.random.default_rng(35)
    for tmpl_set, hold in ((0, 0), (0, 400), (1, 0), (1, 400)):
        codes = spot_codes(48, 48, [(20, 20, 1.2, 3000), (23, 23, 1.2, 3000)], np_rng, sky=5)
        background = 5 * 16
        candidates = [(20, 20, 1000, background), (23, 23, 1000, background)]
        # Hold the second candidate back, so that the first must wait for it
        frame = MatchFrame(codes, candidates, species_count=1, tmpl_set=tmpl_set,
                           tmpl_size=(9, 9, 9, 9) if tmpl_set == 0 else (7, 7, 7, 7),
                           threshold=0, hold={1: hold}, label=f"close pair set {tmpl_set} "
                           f"hold {hold}")
        env.send(frame)
    await finish(env, "close candidates")
    for frame in env.frames:
        positions = [(ion["x"], ion["y"])
                     for ion in (decode_ion(got["ion"]) for got in frame.ions)]
        dut._log.info("frame %s: ions at %s", frame.label, positions)
        assert positions == [(20, 20), (23, 23)], f"{frame.label}: ions at {positions}"


@cocotb.test()
async def test_abort(dut):
    """An abort in mid-frame, then two normal frames."""
    np_rng = np.random.default_rng(36)
    env = await bench(dut, 36, fit_ready=0.6)
    await load_sets(env, gaussian_set((7, 7, 7, 7)), gaussian_set((5, 9, 7, 5)))
    for abort_row, label in ((20, "abort at row 20"), (3, "abort at row 3"), (None, "after 1"),
                             (None, "after 2"), (12, "abort at row 12"), (None, "after 3")):
        ions = random_ions(np_rng, 40, 128, 12, 2, edge_share=0.0)
        codes = spot_codes(40, 128, ions, np_rng)
        frame = MatchFrame(codes, candidates_of(codes), species_count=2, tmpl_set=0,
                           tmpl_size=(7, 7, 7, 7), threshold=8192, row_cycles=128,
                           abort_row=abort_row, cand_gap=(0, 20), label=label)
        env.send(frame)
        dut._log.info("frame %s: %d candidates", label, len(frame.candidates))
    await finish(env, "abort")


@cocotb.test()
async def test_ion_cap(dut):
    """More than 64 accepted candidates: 64 ions and ion_overflow on the EOF beat."""
    np_rng = np.random.default_rng(37)
    env = await bench(dut, 37, fit_ready=0.9)
    await load_sets(env, gaussian_set((5, 5, 5, 5)), gaussian_set((7, 7, 7, 7)))
    for count, threshold in ((80, -32768), (64, -32768), (70, 16384)):
        spots = [(4 + 8 * (k % 16), 4 + 8 * (k // 16), 1.2, 3000.0) for k in range(count)]
        codes = spot_codes(48, 128, spots, np_rng, sky=5)
        candidates = sorted(((int(x), int(y), 500, 80) for x, y, _, _ in spots),
                            key=lambda c: (c[1], c[0]))
        frame = MatchFrame(codes, candidates, species_count=1, tmpl_set=0,
                           tmpl_size=(5, 5, 5, 5), threshold=threshold,
                           label=f"{count} candidates")
        env.send(frame)
    await finish(env, "ion cap")
    for frame in env.frames:
        overflow = STATUS.unpack(CTX.get(frame.eof["ctx"], "status"))["ion_overflow"]
        dut._log.info("frame %s: %d ions, ion_overflow %d", frame.label, len(frame.ions),
                      overflow)
    counts = [len(f.ions) for f in env.frames]
    assert counts[0] == 64 and counts[1] == 64, f"ions per frame {counts}"


@cocotb.test()
async def test_backpressure(dut):
    """Fit stream held most of the time and in long holds."""
    rng = random.Random(38)
    np_rng = np.random.default_rng(38)
    env = await bench(dut, 38, fit_ready=0.1, store_stall=0.5)
    await load_sets(env, gaussian_set((9, 7, 9, 5)), gaussian_set((5, 5, 5, 5)))
    for n in range(4):
        env.send(random_frame(rng, np_rng, f"held {n}", tmpl_set=n % 2,
                              sizes=(9, 7, 9, 5) if n % 2 == 0 else (5, 5, 5, 5)))
    await finish(env, "backpressure")


@cocotb.test()
async def test_exact_scores(dut):
    """Scores that are exact: flat windows score 0 and a scaled copy of the template 1.0."""
    env = await bench(dut, 39)
    np_rng = np.random.default_rng(39)
    pattern = np_rng.integers(-3000, 3000, size=(9, 9))
    templates = gaussian_set((9, 9, 9, 9))
    templates[0] = pattern
    await load_sets(env, templates, templates)

    # A flat frame: every placement scores exactly 0, so the first allowed one wins
    flat = np.full((32, 32), 100, dtype=np.int16)
    for species_count, threshold in ((1, 0), (2, 0), (2, 1)):
        env.send(MatchFrame(flat, [(16, 16, 900, 100)], species_count=species_count,
                            threshold=threshold, label=f"flat S={species_count} "
                            f"threshold {threshold}"))

    # Twice the template plus 500 around (16, 16): a score of 1.0 passes a threshold of 32767
    copy = np_rng.integers(0, 400, size=(32, 32))
    copy[12:21, 12:21] = 2 * pattern + 500
    env.send(MatchFrame(copy.astype(np.int16), [(16, 16, 900, 500)], species_count=1,
                        threshold=32767, label="copy threshold 32767"))
    await finish(env, "exact scores")

    ions = [[decode_ion(got["ion"]) for got in frame.ions] for frame in env.frames]
    dut._log.info("flat frames: %s", [[(i["x"], i["y"], i["species"], i["scores"][:2],
                                        i["margin"]) for i in found] for found in ions[:3]])
    assert len(ions[0]) == 1 and len(ions[1]) == 1, "a flat score of 0 must pass a threshold of 0"
    for found, margin in zip(ions[:2], (0x7FFF, 0)):
        ion = found[0]
        assert (ion["x"], ion["y"], ion["species"]) == (13, 13, 0), f"flat window chose {ion}"
        assert ion["best_score"] == 0 and ion["margin"] == margin, f"flat window: {ion}"
    assert not ions[2], "a flat score of 0 passed a threshold of 1"
    assert len(ions[3]) == 1 and ions[3][0]["best_score"] == 32767, f"copy: {ions[3]}"
    assert (ions[3][0]["x"], ions[3][0]["y"]) == (16, 16), f"copy: {ions[3]}"


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-frame and after it a frame and a template read in the first cycle."""
    rng = random.Random(40)
    np_rng = np.random.default_rng(40)
    env = await bench(dut, 40, fit_ready=0.8)
    await load_sets(env, gaussian_set((9, 7, 9, 5)), gaussian_set((5, 5, 5, 5)))
    for n in range(2):
        env.send(random_frame(rng, np_rng, f"before reset {n}", tmpl_set=0, species_count=4,
                              sizes=(9, 7, 9, 5)))
    await env.run(cycles=700)

    # Queue the next frames and reads first, so that they are presented as reset ends
    env.cut_in_flight()
    for n in range(3):
        env.send(random_frame(rng, np_rng, f"after reset {n}", tmpl_set=n % 2))
    for _ in range(20):
        env.read_template(rng.randint(0, 1), rng.randint(0, 3), rng.randint(0, 8),
                          rng.randint(0, 8))
    await env.reset(4)
    await finish(env, "reset")
    cut = [frame.label for frame in env.frames if frame.cut]
    dut._log.info("frames cut by the reset: %s; reset problems: %s", cut, env.reset_errors)
    assert cut, "the reset cut no frame"
    assert not env.reset_errors, "; ".join(env.reset_errors)


@cocotb.test()
async def test_window_limits(dut):
    """A 512 x 128 window with ions in its far corners, and a frame without candidates."""
    np_rng = np.random.default_rng(41)
    env = await bench(dut, 41, fit_ready=0.8)
    await load_sets(env, gaussian_set((9, 7, 9, 9)), gaussian_set((5, 5, 5, 5)))
    corners = [(511, 127), (509, 125), (0, 127), (511, 0), (2, 1), (255, 64), (507, 126)]
    spots = [(x, y, 1.5, 4000.0) for x, y in corners]
    codes = spot_codes(128, 512, spots, np_rng, sky=5)
    candidates = sorted(((x, y, 900, 80) for x, y in corners), key=lambda c: (c[1], c[0]))
    for tmpl_set, sizes in ((0, (9, 7, 9, 9)), (1, (5, 5, 5, 5))):
        env.send(MatchFrame(codes, candidates, species_count=2, tmpl_size=sizes,
                            tmpl_set=tmpl_set, threshold=-32768, row_cycles=16,
                            label=f"512 x 128 corners, set {tmpl_set}"))
    env.send(MatchFrame(codes, [], species_count=2, tmpl_set=0, threshold=0,
                        label="no candidates"))
    await finish(env, "window limits")
    counts = [len(frame.ions) for frame in env.frames]
    dut._log.info("ions per frame: %s", counts)
    assert counts == [len(corners), len(corners), 0], f"ions per frame {counts}"
