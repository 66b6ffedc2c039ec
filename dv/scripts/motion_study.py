#!/usr/bin/env python3
"""Micromotion study of the fitter's width rounds, in float64"""

import argparse
import json
import os
import sys
import time
from dataclasses import dataclass, replace
from multiprocessing import Pool

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "units", "fit"))

import fit_frames as ff  # noqa: E402
import fit_model as fm  # noqa: E402

SEED = 7100
SIZE = 9
HEIGHT = 24
IONS = 8
POSITION_ROUNDS = 4

# Accuracy scenes
WIDTHS = (1.2, 1.4, 1.6, 1.8, 2.0)
KINDS = ("isolated", "chain 3 w", "chain 4 w")
ISOLATED_PITCH = 14.0
MOTION_MAX = 1.5
PHOTON_RANGE = (2000.0, 5000.0)
BACKGROUND_RANGE = (2.0, 20.0)
CALIBRATION_FRAMES = 8
RMS_LIMIT = 1.05

# The reference is the least-squares width fit of every window less its
# neighbours: the fixed point of the width rounds with no clip and an open
# band. Full steps oscillate on chains at 3 widths, so it takes half steps
# from round 2 on, and the steps left after 60 rounds are counted.
REFERENCE_ROUNDS = 60
OPEN_SCHEME = fm.WidthScheme(step_limit=np.inf, band_low_scale=1e-3, band_high_offset=np.inf,
                             damping=0.5)
REFERENCE_STEP = 1e-4

# The band must hold this much above sigma^2 at width 1.2, plus three
# standard deviations of the estimate there
BAND_NEED = 1.5
BAND_NOISE_WIDTH = 1.2

# Candidate step rules
STEP_LIMITS = (1.0, 2.0, 4.0)
BAND_OFFSETS = (2.0, 2.5, 3.5)
BAND_LOW_SCALES = (0.5,)
DAMPINGS = {"none": (1.0, False), "half coupled": (0.5, True), "half all": (0.5, False)}

# Detection: the track table's averaging rate k and alarm limit (Q6.9 code)
# for each width, 5,000 photons and background up to 5
DETECT_WIDTHS = (1.2, 1.35, 1.5, 1.6, 1.8, 2.0)
DETECT_PHOTONS = 5000.0
DETECT_BACKGROUND = (2.0, 5.0)
DETECT_MOTION = 1.0
DETECT_KINDS = ("isolated", "chain 4 w", "chain 3 w")
DETECT_FRAMES = 32
DETECT_FROM = 16
DETECT_IONS = 6
DETECT_JITTER = 0.05
DETECT_CALIBRATION_FRAMES = 32
DETECT_HIT = 0.99
DETECT_FALSE = 0.01


# Reset values of MOTION_RATE and MOTION_LIMIT, measured beside the target's setting
RESET_RULE = (3, 64)

# Comparison variants of the alarm: the rule before the warm-up, and the reset values
VARIANTS = ("fixed_shift", "reset")


def detect_rule(sigma):
    """(k, L code) of the alarm: k = 3 and 0.125 px^2 up to width 1.5, k = 4 and 0.25 px^2 above."""
    return (3, 64) if sigma <= 1.5 else (4, 128)


@dataclass(frozen=True)
class Candidate:
    rounds: int
    step_limit: float
    band_offset: float
    band_low: float
    damping: str

    @property
    def scheme(self):
        factor, coupled = DAMPINGS[self.damping]
        return fm.WidthScheme(step_limit=self.step_limit, band_low_scale=self.band_low,
                              band_high_offset=self.band_offset, damping=factor,
                              damp_coupled_only=coupled)

    @property
    def name(self):
        return (f"W={self.rounds} C={self.step_limit:g} band=[{self.band_low:g} s2, "
                f"s2+{self.band_offset:g}] damping {self.damping}")

    @property
    def is_spec(self):
        return (self.step_limit == fm.WIDTH_STEP_LIMIT and self.band_offset == fm.BAND_HIGH_OFFSET
                and self.band_low == fm.BAND_LOW_SCALE and self.damping == "none")


def candidates():
    out = []
    for rounds in (1, 2):
        for limit in STEP_LIMITS:
            for offset in BAND_OFFSETS:
                for low in BAND_LOW_SCALES:
                    for damping in (DAMPINGS if rounds == 2 else ("none",)):
                        out.append(Candidate(rounds, limit, offset, low, damping))
    return out


def moving_scene(rng, width, height, xs, ys, photons, sigma, background, motion, direction,
                 fit_iters=POSITION_ROUNDS, size=SIZE):
    """One frame of single-species ions with micromotion, as the fitter testbench draws it.

    notes["motion"] holds the true (vx, vy) of every ion as an array.
    """
    count = np.size(xs)
    scene = ff.make_scene(rng, width, height, xs, ys,
                          np.broadcast_to(np.asarray(photons, dtype=np.float64), (count,)),
                          np.zeros(count, dtype=np.int64), (sigma,), background,
                          fit_iters=fit_iters, sizes=(size,) * 4, motion=motion,
                          direction=direction)
    scene.notes["motion"] = np.array(scene.notes["motion"], dtype=np.float64).reshape(count, 2)
    return scene


def row_positions(rng, kind, sigma, count=IONS):
    """Ion positions of one frame: a row of isolated ions or a chain at 3 or 4 widths."""
    pitch = ISOLATED_PITCH if kind == "isolated" else float(kind.split()[1]) * sigma
    xs = 12.0 + rng.uniform(0.0, 1.0) + pitch * np.arange(count) + rng.uniform(-0.2, 0.2, count)
    ys = HEIGHT / 2.0 + rng.uniform(-0.5, 0.5) + rng.uniform(-0.2, 0.2, count)
    width = int(np.ceil(xs[-1] + 12.0))
    return xs, ys, width


def estimating(cfg, rounds):
    return replace(cfg, motion_rounds=rounds, motion_enable=0xF)


def fit_scene(scene, schemes):
    """Position rounds, the reference and every (rounds, scheme) in schemes; sx, sy per ion."""
    cfg = estimating(scene.cfg, 2)
    results = fm.fit_frame(scene.ions, scene.windows, cfg, width_rounds=0)
    reference = fm.refit_widths(scene.ions, scene.windows, cfg, results, REFERENCE_ROUNDS,
                                OPEN_SCHEME)
    last = np.array([max(abs(m.step[0]), abs(m.step[1])) if m.step is not None else np.inf
                     for m in reference])
    out = {"reference": np.array([[m.sx, m.sy] for m in reference]), "reference_step": last}
    for key, (rounds, scheme) in schemes.items():
        motion = fm.refit_widths(scene.ions, scene.windows, cfg, results, rounds, scheme)
        out[key] = np.array([[m.sx, m.sy] for m in motion])
        out[key + " clipped"] = np.array([m.clipped for m in motion])
    out["neighbours"] = np.array([len(r.neighbours) for r in results])
    return out


def accuracy_group(job, rules=None):
    """Fit the frames of one (kind, width) group and its still calibration ions."""
    kind, sigma, n_frames, seed = job
    rng = np.random.default_rng(seed)
    schemes = {c.name: (c.rounds, c.scheme) for c in rules or candidates()}
    parts = []
    truths = []
    for _ in range(n_frames):
        xs, ys, width = row_positions(rng, kind, sigma)
        photons = np.exp(rng.uniform(*np.log(PHOTON_RANGE), IONS))
        motion = rng.uniform(0.0, MOTION_MAX, IONS)
        direction = rng.uniform(0.0, np.pi, IONS)
        scene = moving_scene(rng, width, HEIGHT, xs, ys, photons, sigma,
                             rng.uniform(*BACKGROUND_RANGE), motion, direction)
        parts.append(fit_scene(scene, schemes))
        truths.append(np.column_stack([scene.notes["motion"], motion]))

    # Still isolated ions of the same width calibrate every estimator's baseline
    calibration = []
    for _ in range(CALIBRATION_FRAMES if kind == KINDS[0] else 0):
        xs, ys, width = row_positions(rng, "isolated", sigma)
        photons = np.exp(rng.uniform(*np.log(PHOTON_RANGE), IONS))
        scene = moving_scene(rng, width, HEIGHT, xs, ys, photons, sigma,
                             rng.uniform(*BACKGROUND_RANGE), 0.0, 0.0)
        calibration.append(fit_scene(scene, schemes))
    merged = {key: np.concatenate([p[key] for p in parts]) for key in parts[0]}
    still = ({key: np.concatenate([p[key] for p in calibration]) for key in calibration[0]}
             if calibration else None)
    return {"kind": kind, "sigma": sigma, "fits": merged, "truth": np.concatenate(truths),
            "calibration": still}


def baselines(groups):
    """Baseline of every estimator and width: the mean squared width of the still ions."""
    out = {}
    for group in groups:
        if group["calibration"] is not None:
            out[group["sigma"]] = {key: float(np.mean(value))
                                   for key, value in group["calibration"].items()
                                   if not key.endswith((" clipped", "_step")) and key != "neighbours"}
    return out


def rms(values):
    return float(np.sqrt(np.mean(np.square(values))))


def judge_accuracy(groups, keys):
    """RMS of vx, vy against the truth per group, for the reference and every key."""
    base = baselines(groups)
    table = []
    for group in groups:
        fits = group["fits"]
        truth = group["truth"][:, :2]
        ref_error = fits["reference"] - base[group["sigma"]]["reference"] - truth
        row = {"kind": group["kind"], "sigma": group["sigma"], "ions": int(truth.shape[0]),
               "reference": [rms(ref_error[:, 0]), rms(ref_error[:, 1])],
               "reference_open": int((fits["reference_step"] > REFERENCE_STEP).sum()),
               "reference_step": float(fits["reference_step"].max()),
               "candidates": {}}
        for key in keys:
            error = fits[key] - base[group["sigma"]][key] - truth
            figures = [rms(error[:, 0]), rms(error[:, 1])]
            ratios = [figures[0] / row["reference"][0], figures[1] / row["reference"][1]]
            row["candidates"][key] = {"rms": figures, "ratio": ratios,
                                      "clipped": int(fits[key + " clipped"].sum()),
                                      "meets": max(ratios) <= RMS_LIMIT}
        table.append(row)
    return table


def band_noise(groups):
    """Three standard deviations of the reference estimate at width 1.2, isolated ions."""
    base = baselines(groups)
    for group in groups:
        if group["kind"] == "isolated" and group["sigma"] == BAND_NOISE_WIDTH:
            error = (group["fits"]["reference"] - base[BAND_NOISE_WIDTH]["reference"]
                     - group["truth"][:, :2])
            return 3.0 * float(np.std(error))
    raise ValueError("no isolated group at width 1.2")


def choose(table, eligible):
    """For each W: the specification's rule when it meets everywhere, else the best candidate."""
    chosen = {}
    for rounds in (1, 2):
        names = [c for c in candidates() if c.rounds == rounds and c.name in eligible]

        def score(c):
            met = sum(row["candidates"][c.name]["meets"] for row in table)
            worst = max(max(row["candidates"][c.name]["ratio"]) for row in table)
            return (-met, not c.is_spec, worst)

        chosen[rounds] = min(names, key=score)
    return chosen


def track_averages(codes, k, limit, fixed_shift=False):
    """(avg_x, avg_y, alarm) after every frame of one track; codes is (frames, 2) or None.

    This is the track table's rule: the shift grows with the count before
    the estimate (0, 1, 2, 2, 3, ... up to k). With fixed_shift, the first
    estimate sets the average and every later one moves it by 2^-k, the
    rule before the warm-up, kept for comparison.
    """
    average = [0, 0]
    count = 0
    alarm = False
    out = []
    for frame in codes:
        if frame is not None:
            shift = k if fixed_shift else min(k, count.bit_length())
            for axis in range(2):
                scaled = int(frame[axis]) * 128
                if fixed_shift and count == 0:
                    average[axis] = scaled
                else:
                    average[axis] += (scaled - average[axis]) >> shift
            count = min(count + 1, 255)
        reported = (average[0] >> 7, average[1] >> 7)
        total = reported[0] + reported[1]
        if not alarm and count >= (1 << k) and total >= limit:
            alarm = True
        elif alarm and 4 * total < 3 * limit:
            alarm = False
        out.append((*reported, alarm))
    return out


def track_alarm(codes, k, limit, fixed_shift=False):
    """Alarm after every frame of one track."""
    return [alarm for _, _, alarm in track_averages(codes, k, limit, fixed_shift)]


def detection_sequence(job):
    """One sequence of a chain or row with every other ion moving; alarms of each ion.

    One set of position rounds serves every rule in rules (rounds: scheme).
    """
    sigma, rules, bases, index, seed = job
    rng = np.random.default_rng(seed)
    kind = DETECT_KINDS[index % len(DETECT_KINDS)]
    xs, ys, width = row_positions(rng, kind, sigma, DETECT_IONS)
    moving = np.arange(DETECT_IONS) % 2 == index % 2
    motion = np.where(moving, DETECT_MOTION, 0.0)
    direction = rng.uniform(0.0, np.pi, DETECT_IONS)
    background = rng.uniform(*DETECT_BACKGROUND)
    codes = {rounds: [[] for _ in range(DETECT_IONS)] for rounds in rules}
    for _ in range(DETECT_FRAMES):
        scene = moving_scene(rng, width, HEIGHT, xs + rng.normal(0, DETECT_JITTER, DETECT_IONS),
                             ys + rng.normal(0, DETECT_JITTER, DETECT_IONS), DETECT_PHOTONS,
                             sigma, background, motion, direction)
        results = fm.fit_frame(scene.ions, scene.windows, scene.cfg)
        for rounds, scheme in rules.items():
            cfg = replace(estimating(scene.cfg, rounds), motion_base=(bases[rounds][kind],) * 4)
            for i, m in enumerate(fm.refit_widths(scene.ions, scene.windows, cfg, results,
                                                  scheme=scheme)):
                taken = m.estimated and not (m.clipped or m.singular or m.saturated)
                codes[rounds][i].append((m.vx_code, m.vy_code) if taken else None)
    k, limit = detect_rule(sigma)
    out = {}
    for rounds, tracks in codes.items():
        out[rounds] = {
            "sigma": sigma, "index": index, "kind": kind, "moving": moving.tolist(),
            "alarms": [track_alarm(c, k, limit) for c in tracks],
            "fixed_shift": [track_alarm(c, k, limit, fixed_shift=True) for c in tracks],
            "reset": [track_alarm(c, *RESET_RULE) for c in tracks],
            "sums": [[(c[0] + c[1]) / 512.0 for c in track if c is not None] for track in tracks],
            "skipped": [sum(c is None for c in track) for track in tracks]}
    return out


def detection_baseline(job):
    """MOTION_BASE code of every rule from still ions of one geometry at the detection conditions."""
    sigma, kind, rules, seed, frames_count = job
    rng = np.random.default_rng(seed)
    values = {rounds: [] for rounds in rules}
    for _ in range(frames_count):
        xs, ys, width = row_positions(rng, kind, sigma)
        scene = moving_scene(rng, width, HEIGHT, xs, ys, DETECT_PHOTONS, sigma,
                             rng.uniform(*DETECT_BACKGROUND), 0.0, 0.0)
        results = fm.fit_frame(scene.ions, scene.windows, scene.cfg)
        for rounds, scheme in rules.items():
            motion = fm.refit_widths(scene.ions, scene.windows, estimating(scene.cfg, rounds),
                                     results, scheme=scheme)
            values[rounds].extend(v for m in motion for v in (m.sx, m.sy))
    return {rounds: int(np.floor(4096 * np.mean(v) + 0.5)) for rounds, v in values.items()}


def judge_detection(sequences):
    """Alarm rates from frame 16 on, per width and geometry, and every miss of the rule."""
    rows = {}
    misses = []
    for seq in sequences:
        row = rows.setdefault((seq["sigma"], seq["kind"]),
                              {"moving": 0, "moving_up": 0, "still": 0, "still_up": 0,
                               "skipped": 0, "moving_sums": [], "still_sums": [],
                               **{f"{v}_{n}_up": 0 for v in VARIANTS for n in ("moving", "still")}})
        for ion, (moving, alarms) in enumerate(zip(seq["moving"], seq["alarms"])):
            judged = alarms[DETECT_FROM:]
            up = sum(judged)
            name = "moving" if moving else "still"
            row["skipped"] += seq["skipped"][ion]
            row[f"{name}_sums"].extend(seq["sums"][ion])
            row[name] += len(judged)
            row[f"{name}_up"] += up
            for variant in VARIANTS:
                row[f"{variant}_{name}_up"] += sum(seq[variant][ion][DETECT_FROM:])
            if moving and up < len(judged):
                misses.append(f"width {seq['sigma']}, sequence {seq['index']} ({seq['kind']}), "
                              f"moving ion {ion}: alarm down in {len(judged) - up} of "
                              f"{len(judged)} frames")
            if not moving and up:
                misses.append(f"width {seq['sigma']}, sequence {seq['index']} ({seq['kind']}), "
                              f"still ion {ion}: alarm up in {up} of {len(judged)} frames")
    for row in rows.values():
        for prefix in ("",) + tuple(f"{v}_" for v in VARIANTS):
            row[f"{prefix}hit"] = row[f"{prefix}moving_up"] / row["moving"]
            row[f"{prefix}false"] = row[f"{prefix}still_up"] / row["still"]
            row[f"{prefix}meets"] = (row[f"{prefix}hit"] >= DETECT_HIT
                                     and row[f"{prefix}false"] <= DETECT_FALSE)
        for name in ("moving", "still"):
            sums = np.array(row.pop(f"{name}_sums"))
            row[f"{name}_mean"] = float(sums.mean())
            row[f"{name}_std"] = float(sums.std())
    return rows, misses


def print_accuracy(table, chosen):
    print(f"{'group':<22} {'ions':>5} {'ref RMS vx, vy':>16} " +
          " ".join(f"{'W=' + str(w) + ' RMS vx, vy':>17} {'ratio':>6}" for w in chosen))
    for row in table:
        line = (f"{row['kind'] + ', width ' + format(row['sigma'], '.1f'):<22} {row['ions']:>5} "
                f"{row['reference'][0]:7.4f} {row['reference'][1]:7.4f} ")
        for c in chosen.values():
            fig = row["candidates"][c.name]
            line += (f"  {fig['rms'][0]:7.4f} {fig['rms'][1]:7.4f} {max(fig['ratio']):6.3f}"
                     + ("" if fig["meets"] else " miss"))
        print(line)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=40,
                        help=f"frames of {IONS} ions for each kind and width (default 40)")
    parser.add_argument("--sequences", type=int, default=36,
                        help="detection sequences for each width, geometries in turn (default 36)")
    parser.add_argument("--jobs", type=int, default=2, help="parallel processes (default 2)")
    parser.add_argument("--seed", type=int, default=SEED, help=f"first seed (default {SEED})")
    parser.add_argument("--out", default=None, help="folder of the results (default in the build folder)")
    args = parser.parse_args()
    out = args.out or os.path.join(os.environ.get("PXT_BUILD", os.path.join(ROOT, "build")),
                                   "motion_study")
    os.makedirs(out, exist_ok=True)
    started = time.time()

    # Fit every accuracy group with every candidate
    jobs = [(kind, sigma, args.frames, args.seed + 10 * k + w)
            for k, kind in enumerate(KINDS) for w, sigma in enumerate(WIDTHS)]
    print(f"motion study: {len(jobs)} accuracy groups of {args.frames * IONS} ions, "
          f"{len(candidates())} candidate rules, {args.jobs} processes", flush=True)
    groups = []
    with Pool(args.jobs) as pool:
        for group in pool.imap(accuracy_group, jobs):
            print(f"motion study: {group['kind']}, width {group['sigma']}: "
                  f"{group['truth'].shape[0]} ions fitted, {time.time() - started:.0f} s", flush=True)
            groups.append(group)

    # Judge the candidates against the reference
    keys = [c.name for c in candidates()]
    table = judge_accuracy(groups, keys)
    noise = band_noise(groups)
    eligible = {c.name for c in candidates() if c.band_offset >= BAND_NEED + noise}
    print(f"motion study: the band must hold {BAND_NEED} + {noise:.3f} px^2 above sigma^2 at width 1.2")
    print()
    print(f"{'candidate':<58} {'groups met':>10} {'worst ratio':>11} {'clipped':>8}")
    summary = {}
    for c in candidates():
        met = sum(row["candidates"][c.name]["meets"] for row in table)
        worst = max(max(row["candidates"][c.name]["ratio"]) for row in table)
        clipped = sum(row["candidates"][c.name]["clipped"] for row in table)
        summary[c.name] = {"met": met, "worst": worst, "clipped": clipped,
                           "eligible": c.name in eligible}
        print(f"{c.name:<58} {met:>6} of {len(table):<2} {worst:>10.3f} {clipped:>8}"
              + ("" if c.name in eligible else "  band too narrow"))
    chosen = choose(table, eligible)
    print()
    for rounds, c in chosen.items():
        print(f"motion study: chosen for W={rounds}: {c.name}"
              + (" (the specification's)" if c.is_spec else " (differs from the specification)"))
    print()
    print_accuracy(table, chosen)
    for row in table:
        if row["reference_open"]:
            print(f"motion study: reference, {row['kind']} width {row['sigma']}: "
                  f"{row['reference_open']} of {row['ions']} fits still moved by more than "
                  f"{REFERENCE_STEP:g} px^2 in round {REFERENCE_ROUNDS}, at most "
                  f"{row['reference_step']:.4f} px^2")

    # Detection with the chosen rules and baselines from still ions
    print(flush=True)
    rules = {rounds: c.scheme for rounds, c in chosen.items()}
    calibrations = [(sigma, kind, rules, args.seed + 500 + 10 * w + k, DETECT_CALIBRATION_FRAMES)
                    for w, sigma in enumerate(DETECT_WIDTHS) for k, kind in enumerate(DETECT_KINDS)]
    with Pool(args.jobs) as pool:
        found = pool.map(detection_baseline, calibrations)
    bases = {}
    for (sigma, kind, *_), codes in zip(calibrations, found):
        for rounds, code in codes.items():
            bases.setdefault(sigma, {}).setdefault(rounds, {})[kind] = code
            print(f"motion study: W={rounds} width {sigma} {kind}: MOTION_BASE 0x{code:04x} "
                  f"({code / 4096:.4f} px^2)")
    print(f"motion study: baselines from {DETECT_CALIBRATION_FRAMES * IONS} still ions each, "
          f"{time.time() - started:.0f} s", flush=True)
    jobs = [(sigma, rules, bases[sigma], index, args.seed + 1000 + 100 * w + index)
            for w, sigma in enumerate(DETECT_WIDTHS) for index in range(args.sequences)]
    sequences = []
    with Pool(args.jobs) as pool:
        for count, seq in enumerate(pool.imap(detection_sequence, jobs), 1):
            sequences.append(seq)
            if count % args.sequences == 0:
                print(f"motion study: detection at width {seq[1]['sigma']}: {args.sequences} "
                      f"sequences, {time.time() - started:.0f} s", flush=True)
    detection = {}
    all_misses = {}
    for rounds in chosen:
        rows, misses = judge_detection([seq[rounds] for seq in sequences])
        detection[rounds] = rows
        all_misses[rounds] = misses
        print()
        print(f"motion study: detection with W={rounds}")
        print(f"{'width':>6} {'geometry':<10} {'k':>2} {'L px^2':>7} {'moving up':>17} "
              f"{'still up':>15} {'skipped':>8} {'vx+vy moving':>14} {'vx+vy still':>14} "
              f"{'fixed shift':>14} {'reset k=3, L=0.125':>20}")
        for (sigma, kind), row in sorted(rows.items()):
            k, limit = detect_rule(sigma)
            print(f"{sigma:>6} {kind:<10} {k:>2} {limit / 512:>7.3f} "
                  f"{row['moving_up']:>5} of {row['moving']:<4} "
                  f"{100 * row['hit']:5.1f}% {row['still_up']:>4} of {row['still']:<4} "
                  f"{100 * row['false']:4.1f}% {row['skipped']:>6} "
                  f"{row['moving_mean']:6.3f}+-{row['moving_std']:.3f} "
                  f"{row['still_mean']:6.3f}+-{row['still_std']:.3f} "
                  f"{100 * row['fixed_shift_hit']:6.1f}% {100 * row['fixed_shift_false']:5.1f}% "
                  f"{100 * row['reset_hit']:12.1f}% {100 * row['reset_false']:5.1f}%"
                  + ("" if row["meets"] else "  miss"))
        for miss in misses:
            print(f"motion study: miss: {miss}")
    print(flush=True)

    # Verdict
    failures = []
    for rounds, c in chosen.items():
        missed = [f"{row['kind']} width {row['sigma']}" for row in table
                  if not row["candidates"][c.name]["meets"]]
        if missed:
            failures.append(f"W={rounds} RMS above {RMS_LIMIT} times the reference on " + ", ".join(missed))
        missed = [f"{kind} width {s}" for (s, kind), row in sorted(detection[rounds].items())
                  if not row["meets"]]
        if missed:
            failures.append(f"W={rounds} detection misses at " + ", ".join(missed))
    with open(os.path.join(out, "motion_study.json"), "w", encoding="utf-8") as fh:
        json.dump({"chosen": {r: c.name for r, c in chosen.items()}, "band_noise": noise,
                   "candidates": summary, "accuracy": table,
                   "detection": {r: {f"{kind}, width {s}": row for (s, kind), row in rows.items()}
                                 for r, rows in detection.items()},
                   "misses": all_misses, "failures": failures}, fh, indent=1)
    print(f"motion study: figures in {os.path.relpath(os.path.join(out, 'motion_study.json'), ROOT)}, "
          f"{time.time() - started:.0f} s")
    for failure in failures:
        print(f"motion study: MISS: {failure}")
    print("motion study: " + ("every target met" if not failures else f"{len(failures)} targets missed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
