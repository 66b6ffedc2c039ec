#!/usr/bin/env python3
"""Fitter round scheme study"""

import argparse
import json
import os
import sys
import time
from multiprocessing import Pool

# Keep every process on one thread, so the study stays on the cores it is given
for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(name, "1")

import numpy as np  # noqa: E402
from scipy.optimize import least_squares  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "units", "fit"))
import fit_frames as ff  # noqa: E402
import fit_model as fm  # noqa: E402

SCHEMES = ("jacobi", "damped", "half", "gauss_seidel", "quarter", "falling", "held")
HELD_ABOVE = 8
JOINT_FIT = True
SPACINGS = (1.5, 2.0, 2.5, 3.0, 4.0)
WIDTHS = (1.2, 2.0)
GEOMETRIES = ("chain", "crystal")
ROUNDS = 4
MARGIN = 12
JITTER = 0.2
CHAIN_IONS = 12
CRYSTAL_COLUMNS = 5
CRYSTAL_ROWS = 4
PHOTON_RANGE = (500.0, 5000.0)
BACKGROUND_RANGE = (2.0, 20.0)
SIGNIFICANCE = 2.0


# Scenes

def scene_positions(rng, geometry, pitch, shape=(CRYSTAL_COLUMNS, CRYSTAL_ROWS)):
    """True positions of one scene at a pitch in pixels, and the frame size around them."""
    if geometry == "chain":
        xs = pitch * np.arange(CHAIN_IONS)
        ys = np.zeros(CHAIN_IONS)
    else:
        # Triangular lattice, odd rows shifted by half a spacing
        columns, rows = shape
        row_pitch = pitch * np.sqrt(3.0) / 2.0
        xs = np.array([pitch * (c + 0.5 * (r % 2)) for r in range(rows) for c in range(columns)])
        ys = np.array([row_pitch * r for r in range(rows) for _ in range(columns)])
    width = int(np.ceil(xs.max() + 2 * MARGIN))
    height = int(np.ceil(ys.max() + 2 * MARGIN))
    xs = xs + MARGIN + rng.uniform(0.0, 1.0) + rng.uniform(-JITTER, JITTER, xs.size)
    ys = ys + MARGIN + rng.uniform(0.0, 1.0) + rng.uniform(-JITTER, JITTER, ys.size)
    return xs, ys, width, height


def draw_frame(rng, geometry, spacing, sigma, size, shape):
    xs, ys, width, height = scene_positions(rng, geometry, spacing * sigma, shape)
    photons = np.exp(rng.uniform(*np.log(PHOTON_RANGE), xs.size))
    background = rng.uniform(*BACKGROUND_RANGE)
    return ff.make_scene(rng, width, height, xs, ys, photons, np.zeros(xs.size, dtype=int),
                         (sigma,), background, sizes=(size,) * 4)


# Frame in arrays

class Frame:
    def __init__(self, scene):
        cfg = scene.cfg
        self.scene = scene
        self.count = len(scene.ions)
        self.size = cfg.tmpl_size[0]
        self.sigma = cfg.sigma(0)
        self.x_max = cfg.win_width - 1.0
        self.y_max = cfg.win_height - 1.0
        self.neighbours = fm.find_neighbours(scene.ions, cfg)
        half = self.size // 2
        offsets = np.arange(self.size) - half
        centre_x = np.array([ion.x for ion in scene.ions], dtype=np.float64)
        centre_y = np.array([ion.y for ion in scene.ions], dtype=np.float64)
        self.grid_x = np.broadcast_to(centre_x[:, None, None] + offsets[None, None, :],
                                      (self.count, self.size, self.size))
        self.grid_y = np.broadcast_to(centre_y[:, None, None] + offsets[None, :, None],
                                      (self.count, self.size, self.size))
        self.data = np.stack([w[0][:self.size, :self.size] for w in scene.windows]) / 16.0
        self.weight = np.stack([w[1][:self.size, :self.size] for w in scene.windows]).astype(float)

        # Pad the neighbour lists with a dummy index whose amplitude is zero
        widest = max([len(found) for found in self.neighbours] + [1])
        self.table = np.full((self.count, widest), self.count, dtype=np.int64)
        for i, found in enumerate(self.neighbours):
            self.table[i, :len(found)] = found
        self.counts = np.array([len(found) for found in self.neighbours])
        self.coupled = self.counts > 0
        self.start = np.array([fm.initial_params(ion) for ion in scene.ions])
        self.colours = colour_graph(self.neighbours)

    def steps(self, params, members):
        """Gauss-Newton steps of the member ions at params; None rows are singular."""
        padded = np.vstack([params, [[0.0, 0.0, 0.0, 0.0]]])
        table = self.table[members]
        grid_x = self.grid_x[members]
        grid_y = self.grid_y[members]
        two_var = 2.0 * self.sigma * self.sigma

        # Subtract the neighbour models without their backgrounds
        nx = padded[table, 0][:, :, None, None]
        ny = padded[table, 1][:, :, None, None]
        namp = padded[table, 2][:, :, None, None]
        others = namp * np.exp(-((grid_x[:, None] - nx) ** 2 + (grid_y[:, None] - ny) ** 2)
                               / two_var)
        own = params[members]
        x = own[:, 0, None, None]
        y = own[:, 1, None, None]
        amplitude = own[:, 2, None, None]
        background = own[:, 3, None, None]
        shape = np.exp(-((grid_x - x) ** 2 + (grid_y - y) ** 2) / two_var)
        residual = np.clip(self.data[members] - others.sum(axis=1)
                           - (amplitude * shape + background), *fm.RESIDUAL_RANGE)

        # Accumulate the normal equations
        jac = np.stack([
            amplitude * shape * (grid_x - x) / (self.sigma ** 2),
            amplitude * shape * (grid_y - y) / (self.sigma ** 2),
            shape,
            np.ones_like(shape),
        ], axis=1).reshape(len(members), 4, -1)
        weighted = jac * self.weight[members].reshape(len(members), 1, -1)
        normal = np.einsum("nak,nbk->nab", weighted, jac)
        rhs = np.einsum("nak,nk->na", weighted, residual.reshape(len(members), -1))
        return batched_ldl(normal, rhs)

    def update(self, params, members, step, singular, scale):
        """New parameters of the member ions after a step scaled per ion."""
        out = params[members].copy()
        step = step * scale[:, None]
        fine = ~singular
        out[fine, 0] = np.clip(out[fine, 0] + np.clip(step[fine, 0], -1.0, 1.0), 0.0, self.x_max)
        out[fine, 1] = np.clip(out[fine, 1] + np.clip(step[fine, 1], -1.0, 1.0), 0.0, self.y_max)
        out[fine, 2] = np.clip(out[fine, 2] + step[fine, 2], *fm.AMPLITUDE_RANGE)
        out[fine, 3] = np.clip(out[fine, 3] + step[fine, 3], *fm.BACKGROUND_RANGE)
        return out

    def run(self, scheme):
        """Parameters after every round of one scheme."""
        params = self.start.copy()
        everyone = np.arange(self.count)
        history = []
        for round_index in range(ROUNDS):
            if scheme == "gauss_seidel":
                for colour in self.colours:
                    step, singular = self.steps(params, colour)
                    params[colour] = self.update(params, colour, step, singular,
                                                 np.ones(len(colour)))
            else:
                step, singular = self.steps(params, everyone)
                if scheme == "jacobi":
                    scale = np.ones(self.count)
                elif scheme == "damped":
                    scale = np.where(self.coupled & (round_index > 0), 0.5, 1.0)
                elif scheme == "quarter":
                    scale = np.where(self.coupled & (round_index > 0), 0.25, 1.0)
                elif scheme == "falling":
                    scale = np.where(self.coupled, 0.5 ** round_index, 1.0)
                elif scheme == "held":
                    scale = np.where(self.counts > HELD_ABOVE, 0.0, 0.5)
                    scale = np.where(self.coupled & (round_index > 0), scale, 1.0)
                else:
                    scale = np.full(self.count, 0.5)
                params = self.update(params, everyone, step, singular, scale)
            history.append(params.copy())
        return history

    def joint_fit(self):
        """Least squares over all ions and one background, on the union of the windows."""
        scene = self.scene
        mask = np.zeros((scene.height, scene.width), dtype=bool)
        half = self.size // 2
        for ion in scene.ions:
            mask[max(ion.y - half, 0):ion.y + half + 1, max(ion.x - half, 0):ion.x + half + 1] = True
        mask &= ~np.vectorize(ff.is_flagged)(scene.codes)
        py, px = np.nonzero(mask)
        px = px.astype(float)
        py = py.astype(float)
        data = scene.codes[mask] / 16.0
        count = self.count
        two_var = 2.0 * self.sigma ** 2

        def shapes(p):
            x = p[0:count][:, None]
            y = p[count:2 * count][:, None]
            return np.exp(-((px[None] - x) ** 2 + (py[None] - y) ** 2) / two_var), x, y

        def residual(p):
            g, _, _ = shapes(p)
            return p[2 * count:3 * count] @ g + p[-1] - data

        def jacobian(p):
            g, x, y = shapes(p)
            amp = p[2 * count:3 * count][:, None]
            return np.hstack([
                (amp * g * (px[None] - x) / self.sigma ** 2).T,
                (amp * g * (py[None] - y) / self.sigma ** 2).T,
                g.T,
                np.ones((px.size, 1)),
            ])

        # Start at the truth so that the optimum found is the one nearest it
        peak = scene.photons / (2.0 * np.pi * self.sigma ** 2)
        start = np.concatenate([scene.truth_x, scene.truth_y, peak, [scene.background]])
        fit = least_squares(residual, start, jac=jacobian, method="lm", xtol=1e-8, ftol=1e-8,
                            max_nfev=400)
        return np.stack([fit.x[0:count], fit.x[count:2 * count]], axis=1)


def batched_ldl(matrix, rhs):
    """H d = b by L D L^T for a stack of 4x4 systems, with the chapter's singular tests."""
    n = matrix.shape[0]
    lower = np.tile(np.eye(4), (n, 1, 1))
    diag = np.zeros((n, 4))
    singular = matrix[:, 2, 2] < fm.MIN_SHAPE_ENERGY
    for j in range(4):
        diag[:, j] = matrix[:, j, j] - np.sum(lower[:, j, :j] ** 2 * diag[:, :j], axis=1)
        singular |= ~(diag[:, j] > fm.PIVOT_RATIO * matrix[:, j, j])
        safe = np.where(singular, 1.0, diag[:, j])
        for i in range(j + 1, 4):
            lower[:, i, j] = (matrix[:, i, j]
                              - np.sum(lower[:, i, :j] * lower[:, j, :j] * diag[:, :j], axis=1)) / safe
    diag = np.where(singular[:, None], 1.0, diag)
    forward = np.zeros((n, 4))
    for i in range(4):
        forward[:, i] = rhs[:, i] - np.sum(lower[:, i, :i] * forward[:, :i], axis=1)
    scaled = forward / diag
    solution = np.zeros((n, 4))
    for i in reversed(range(4)):
        solution[:, i] = scaled[:, i] - np.sum(lower[:, i + 1:, i] * solution[:, i + 1:], axis=1)
    solution[singular] = 0.0
    return solution, singular


def colour_graph(neighbours):
    """Greedy colouring of the neighbour graph made symmetric, as index arrays."""
    count = len(neighbours)
    linked = [set(found) for found in neighbours]
    for i, found in enumerate(neighbours):
        for j in found:
            linked[j].add(i)
    colour = [-1] * count
    for i in range(count):
        taken = {colour[j] for j in linked[i]}
        colour[i] = next(c for c in range(count + 1) if c not in taken)
    return [np.array([i for i in range(count) if colour[i] == c])
            for c in range(max(colour) + 1)]


# Statistics

def summarise(squares, counts):
    """RMS over all frames and its standard error, from per-frame sums of squares."""
    squares = np.asarray(squares)
    counts = np.asarray(counts, dtype=float)
    mean_square = squares.sum() / counts.sum()
    rms = np.sqrt(mean_square)
    per_frame = squares / counts
    error = per_frame.std(ddof=1) / np.sqrt(per_frame.size) / (2.0 * rms)
    return rms, error


def paired_excess(later, first, counts):
    """RMS(later) - RMS(first) and its standard error, paired by frame."""
    later = np.asarray(later) / np.asarray(counts, dtype=float)
    first = np.asarray(first) / np.asarray(counts, dtype=float)
    rms_later = np.sqrt(later.mean())
    rms_first = np.sqrt(first.mean())
    diff = later - first
    error = diff.std(ddof=1) / np.sqrt(diff.size) / (rms_later + rms_first)
    return rms_later - rms_first, error


def study_scene(job):
    geometry, spacing, sigma, frames, size, seed, shape = job
    rng = np.random.default_rng(seed)
    squares = {scheme: [[] for _ in range(ROUNDS)] for scheme in SCHEMES}
    floor = []
    counts = []
    links = 0
    most = 0
    ions = 0
    for _ in range(frames):
        frame = Frame(draw_frame(rng, geometry, spacing, sigma, size, shape))
        truth = np.stack([frame.scene.truth_x, frame.scene.truth_y], axis=1)

        # Count both coordinates of every ion as one sample each
        counts.append(2 * frame.count)
        ions += frame.count
        links += sum(len(found) for found in frame.neighbours)
        most = max([most] + [len(found) for found in frame.neighbours])
        for scheme in SCHEMES:
            for round_index, params in enumerate(frame.run(scheme)):
                squares[scheme][round_index].append(float(np.sum((params[:, :2] - truth) ** 2)))
        if JOINT_FIT:
            floor.append(float(np.sum((frame.joint_fit() - truth) ** 2)))
        else:
            floor.append(np.nan)

    result = {"geometry": geometry, "spacing": spacing, "sigma": sigma, "size": size,
              "frames": frames, "ions": ions, "neighbours": links / max(ions, 1),
              "most_neighbours": most, "schemes": {}}
    result["floor"] = summarise(floor, counts)
    for scheme in SCHEMES:
        rounds = [summarise(squares[scheme][r], counts) for r in range(ROUNDS)]
        excess = [paired_excess(squares[scheme][r], squares[scheme][0], counts)
                  for r in range(1, ROUNDS)]
        passed = all(diff <= SIGNIFICANCE * error for diff, error in excess)
        result["schemes"][scheme] = {"rounds": rounds, "excess": excess, "passed": passed}
    return result


# Report

def label(result):
    shape = "chain" if result["geometry"] == "chain" else "2D"
    return f"{shape} {result['spacing']:g} w, sigma {result['sigma']:g}"


def print_table(results):
    print(f"{'scene':<24} {'scheme':<13} {'round 1':>16} {'round 2':>16} {'round 3':>16} "
          f"{'round 4':>16}  {'floor':>16}  requirement")
    for result in results:
        floor = result["floor"]
        for scheme in SCHEMES:
            entry = result["schemes"][scheme]
            cells = " ".join(f"{rms:8.4f}+-{err:6.4f}" for rms, err in entry["rounds"])
            judged = result["spacing"] >= 2.0
            verdict = ("pass" if entry["passed"] else "FAIL") if judged else (
                "(pass)" if entry["passed"] else "(miss)")
            print(f"{label(result):<24} {scheme:<13} {cells}  {floor[0]:8.4f}+-{floor[1]:6.4f}  "
                  f"{verdict}")


NAMES = {"jacobi": "Full-step Jacobi", "damped": "Damped", "half": "Half step",
         "gauss_seidel": "Gauss-Seidel", "quarter": "Quarter step", "falling": "Falling step",
         "held": "Dense held"}


def print_rst(results):
    """The chapter's table: the damped scheme, the joint fit and the schemes that judge otherwise."""
    print(".. list-table::")
    print("   :header-rows: 1")
    print("   :widths: 16 11 11 11 11 11 9 20")
    print()
    for cell in ("Scene", "Round 1", "Round 2", "Round 3", "Round 4", "Joint fit", "Damped",
                 "Other schemes"):
        print(f"   {'*' if cell == 'Scene' else ' '} - {cell}")
    for result in results:
        entry = result["schemes"]["damped"]
        judged = result["spacing"] >= 2.0
        verdict = ("meets" if entry["passed"] else "misses") if judged else "not judged"
        others = [f"{NAMES[name].lower() if k else NAMES[name]} "
                  f"{'meets' if result['schemes'][name]['passed'] else 'misses'}"
                  for k, name in enumerate(n for n in SCHEMES
                                           if n != "damped" and judged
                                           and result["schemes"][n]["passed"] != entry["passed"])]
        cells = [label(result)] + [f"{rms:.3f} ± {err:.3f}" for rms, err in entry["rounds"]]
        cells += [f"{result['floor'][0]:.3f} ± {result['floor'][1]:.3f}", verdict,
                  ", ".join(others) or "same"]
        for k, cell in enumerate(cells):
            print(f"   {'*' if k == 0 else ' '} - {cell}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=100, help="frames a scene (default 100)")
    parser.add_argument("--size", type=int, default=9, choices=(5, 7, 9),
                        help="window size of every ion (default 9)")
    parser.add_argument("--jobs", type=int, default=2, help="parallel processes (default 2)")
    parser.add_argument("--seed", type=int, default=2024, help="first seed (default 2024)")
    parser.add_argument("--geometry", choices=GEOMETRIES, default=None,
                        help="study one geometry only (default both)")
    parser.add_argument("--crystal", default=f"{CRYSTAL_COLUMNS}x{CRYSTAL_ROWS}",
                        help="columns x rows of the crystals (default "
                        f"{CRYSTAL_COLUMNS}x{CRYSTAL_ROWS})")
    parser.add_argument("--no-joint-fit", action="store_true",
                        help="leave out the joint least-squares fit, the slowest part")
    parser.add_argument("--out", default=None, help="JSON of the results (default in the build folder)")
    args = parser.parse_args()
    shape = tuple(int(n) for n in args.crystal.split("x"))

    # The workers inherit the choice when they fork
    global JOINT_FIT
    JOINT_FIT = not args.no_joint_fit

    jobs = []
    for g, geometry in enumerate(GEOMETRIES):
        if args.geometry and geometry != args.geometry:
            continue
        for s, spacing in enumerate(SPACINGS):
            for w, sigma in enumerate(WIDTHS):
                seed = args.seed + 100 * g + 10 * s + w
                jobs.append((geometry, spacing, sigma, args.frames, args.size, seed, shape))

    # Run the scenes in parallel and report each as it finishes
    started = time.time()
    print(f"fit study: {len(jobs)} scenes, {args.frames} frames each, {args.size}x{args.size} "
          f"windows, crystals {args.crystal}, {args.jobs} processes", flush=True)
    results = []
    with Pool(args.jobs) as pool:
        for result in pool.imap(study_scene, jobs):
            damped = result["schemes"]["damped"]
            print(f"fit study: {label(result)}: {result['ions']} ions, "
                  f"{result['neighbours']:.1f} neighbours an ion (at most {result['most_neighbours']}), "
                  f"damped {'pass' if damped['passed'] else 'miss'}, "
                  f"{time.time() - started:.0f} s", flush=True)
            results.append(result)
    print()
    print_table(results)
    print()
    print_rst(results)

    # Judge the requirement from two widths of spacing up
    judged = [r for r in results if r["spacing"] >= 2.0]
    print()
    for scheme in SCHEMES:
        missed = [label(r) for r in judged if not r["schemes"][scheme]["passed"]]
        print(f"fit study: {scheme:<13} " + ("meets the requirement on every scene from 2 widths"
                                             if not missed else "misses on " + "; ".join(missed)))

    out = args.out or os.path.join(os.environ.get("PXT_BUILD", os.path.join(ROOT, "build")),
                                   "fit_study",
                                   f"study_{args.size}_{args.crystal}.json")
    os.makedirs(os.path.dirname(out), exist_ok=True)
    with open(out, "w", encoding="utf-8") as fh:
        json.dump(results, fh, indent=1)
    print(f"fit study: results in {out}, {time.time() - started:.0f} s")
    return 0 if not [r for r in judged if not r["schemes"]["damped"]["passed"]] else 1


if __name__ == "__main__":
    sys.exit(main())
