#!/usr/bin/env python3
"""Reorder-detection target at the permutation search"""

import argparse
import json
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import frames  # noqa: E402
import match_model  # noqa: E402

PHOTONS = 1000
TEMPLATE_SIZE = 9
WINDOW = 21
SPECIES = 2
SCORE_ABSENT = -32768

# Search settings of the measurement
SETTINGS = {
    "acquire_margin": 500,
    "acquire_frames": 2,
    "reorder_margin": 2000,
    "reorder_frames": 2,
}

# Frames of one sequence: acquisition, settled frames, then the three frames
# in which a planted swap must be declared
ACQUIRE_FRAMES = 2
SETTLED_FRAMES = 2
WITHIN = 3
POOL = 1000


def templates():
    return [frames.template_coefficients(TEMPLATE_SIZE, frames.SPECIES_SIGMA[s])
            for s in range(SPECIES)]


def window_scores(rng, species, table):
    """Q1.15 scores of one synthetic ion window against both templates."""
    centre = WINDOW // 2
    x = centre + rng.uniform(-0.5, 0.5)
    y = centre + rng.uniform(-0.5, 0.5)
    background = rng.uniform(2.0, 20.0)
    truth = frames.Truth(x=np.array([x]), y=np.array([y]), photons=np.array([float(PHOTONS)]),
                         sigma=frames.SPECIES_SIGMA[species], background=background)
    adu = frames.render(truth, WINDOW, WINDOW, rng)
    codes = (adu.astype(np.int64) - frames.CAMERA_OFFSET) * 16
    codes = np.clip(codes, -32767, 32766).astype(np.int16)
    cfg = match_model.MatchConfig(species_count=SPECIES, tmpl_size=(TEMPLATE_SIZE,) * 4)
    candidate = match_model.match_candidate(codes, [(centre, centre, 0, 0)], 0, table, cfg)
    return [match_model.to_q15(sp.best.score) for sp in candidate.species]


def score_pool(seed, count):
    """Score vectors of count windows per species, the noise model of the measurement."""
    rng = np.random.default_rng(seed)
    table = templates()
    return [[window_scores(rng, s, table) for _ in range(count)] for s in range(SPECIES)]


def beat_fields(pool, species, rng):
    """Scores, best species and margin of one site, drawn from the pool."""
    own = pool[species][rng.randrange(len(pool[species]))]
    scores = list(own) + [SCORE_ABSENT] * (4 - SPECIES)
    best = 0 if own[0] >= own[1] else 1
    margin = min(own[best] - own[1 - best], 0x7FFF)
    return tuple(scores), best, margin


def sequences(seed, count):
    """Half with a planted adjacent swap, half without, in alternation."""
    import random
    rng = random.Random(seed)
    out = []
    for n in range(count):
        sites = rng.randint(4, 8)
        species = [rng.randrange(SPECIES) for _ in range(sites)]
        pairs = [a for a in range(sites - 1) if species[a] != species[a + 1]]
        if not pairs:
            a = rng.randrange(sites - 1)
            species[a + 1] = 1 - species[a]
            pairs = [a]
        swap = rng.choice(pairs) if n % 2 == 0 else None
        out.append({"index": n, "species": species, "swap": swap})
    return out


def summary_lines(result):
    lines = [
        f"sequences {result['sequences']} ({result['planted']} planted swaps, "
        f"{result['clean']} swap-free)",
        f"declared within {WITHIN} frames: {result['declared']} of {result['planted']} "
        f"({100.0 * result['declared'] / max(result['planted'], 1):.2f} %, target >= 97 %)",
        "declared in frame (0 = first swapped frame): " + ", ".join(
            f"{k}: {v}" for k, v in sorted(result.get("offsets", {}).items())),
        f"swap-free with an event: {result['false']} of {result['clean']} "
        f"({100.0 * result['false'] / max(result['clean'], 1):.2f} %, target <= 0.5 %)",
    ]
    for miss in result["misses"]:
        lines.append("miss: " + miss)
    return lines


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sequences", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    sys.path.insert(0, os.path.join(ROOT, "tools"))
    import run_test
    os.environ["PXT_REORDER_SEQUENCES"] = str(args.sequences)
    os.environ["PXT_SEED"] = str(args.seed)
    row = {"id": "perm.reorder_full", "dir": "dv/units/perm", "top": "pxt_perm",
           "flist": "dv/units/perm/perm_sim.f", "module": "test_perm_reorder",
           "extra": ["timeout=3600"], "where": sys.argv[0]}
    print(f"reorder target: {args.sequences} sequences, seed {args.seed}", flush=True)
    run_test.run(row)
    path = os.path.join(ROOT, "build", "tests", row["id"], "reorder.json")
    if not os.path.isfile(path):
        print(f"reorder target: no result in {os.path.relpath(path, ROOT)}", flush=True)
        return 1
    with open(path, encoding="utf-8") as fh:
        result = json.load(fh)
    for line in summary_lines(result):
        print(line)
    passed = result["passed"] and result["mismatches"] == 0
    print("reorder target: " + ("PASS" if passed else "FAIL"), flush=True)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
