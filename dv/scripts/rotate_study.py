#!/usr/bin/env python3
"""Rotating-mode study at the track table's input"""

import argparse
import json
import math
import os
import random
import sys
import time
from dataclasses import asdict, dataclass, field
from multiprocessing import Pool

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))

import perm_model  # noqa: E402
import pxt_model as pm  # noqa: E402
import reorder_target  # noqa: E402
import rot_arith  # noqa: E402
import rot_float  # noqa: E402

SEED = 9300
TURN = 1 << 24
RAD = TURN / (2.0 * math.pi)

# Frames and crystals
WIDTH = 512
HEIGHT = 128
EDGE = 2.0
IONS = (7, 64)
SPACING = (6.0, 8.0)
SPECIES = (2, 4)
NOISE = (0.02, 0.1)
STEPS = (0.0, 0.05, 0.5, 2.0)
STEP_ERROR = (0.01, 0.002)
JITTER = 0.005
CENTRE_ERROR = 0.5
FRAMES = 100
FIRST_FRAME = 0x100

# Events planted in a sequence: swaps in every other sequence of the main
# set, dark ions in every third, a jump or an aborted frame in its own set
EVENT_FRAMES = (10, 85)
DARK_EVERY = 3
DARK_RUN = (1, 20)
JUMP = 0.3
ABORT_STEP = 2.0

# Track table settings of the study: coast limit 255, so a dark ion keeps
# its track, the fixed predictor gains and the reorder target's search
TRACK_COAST = 255
SEARCH = reorder_target.SETTINGS

# Live ROT_* registers as reset (ROT_GAIN, ROT_MIN, ROT_LIMIT, ROT_RESIDUAL, ROT_COAST)
RESET = {"gain": 0x08, "min_tracks": 3, "limit": 0x040000, "residual": 0x0100, "coast": 3}

# Targets
IDENTITY = 0.999
IDENTITY_FROM = 3
NOT_LOST = 0.995
FALSE_REORDER = 0.005
DECLARED = 0.97
WITHIN = 3
THETA_RATIO = 1.05
RATE_SHARE = 0.001
RATE_FLOOR = 0.0005
DISTURBED = 0.99
MISSES_KEPT = 40

# Rotation word status bits (word 5 + 3N)
ACCEPTED = 1 << 48
COASTED = 1 << 49
REJECTED = 1 << 50
LOST = 1 << 51
ACQUIRED = 1 << 52
LOCKED = 1 << 53


@dataclass
class Plan:
    """One sequence as drawn, before any frame is made."""
    index: int
    kind: str
    seed: int
    ions: int
    spacing: float
    species_count: int
    noise: float
    step: float
    step_error: float
    centre_error: tuple
    swap_frame: int = None
    dark: list = field(default_factory=list)
    jump_frame: int = None
    jump: float = 0.0
    abort_frame: int = None
    frames: int = FRAMES

    @property
    def swap(self):
        return self.swap_frame is not None


def lattice(rng, count, spacing):
    """Sites of a triangular-lattice disc about its own centroid, px."""
    reach = int(math.ceil(math.sqrt(count))) + 3
    i, j = np.meshgrid(np.arange(-reach, reach + 1), np.arange(-reach, reach + 1))
    points = np.column_stack([(i + 0.5 * j).ravel(), (j * math.sqrt(3) / 2).ravel()]) * spacing
    points = points + rng.uniform(-0.5, 0.5, 2) * spacing
    keep = points[np.argsort(np.hypot(points[:, 0], points[:, 1]), kind="stable")[:count]]
    keep = keep - keep.mean(axis=0)
    angle = rng.uniform(0.0, 2.0 * math.pi)
    turn = np.array([[math.cos(angle), -math.sin(angle)], [math.sin(angle), math.cos(angle)]])
    return keep @ turn.T


def neighbours(sites, spacing):
    """Pairs of lattice neighbours."""
    gap = np.hypot(*(sites[:, None, :] - sites[None, :, :]).transpose(2, 0, 1))
    return [(a, b) for a in range(len(sites)) for b in range(a + 1, len(sites))
            if gap[a, b] < 1.2 * spacing]


def draw_plan(index, kind, seed, centre_error=CENTRE_ERROR):
    """Parameters of one sequence of the given kind (main, jump or abort)."""
    rng = random.Random(seed)
    ions = rng.randint(*IONS)
    step = ABORT_STEP if kind == "abort" else STEPS[index % len(STEPS)]
    step *= rng.choice((-1.0, 1.0))
    bound = STEP_ERROR[0] * abs(step) + STEP_ERROR[1]
    radius = centre_error * math.sqrt(rng.random())
    phase = rng.uniform(0.0, 2.0 * math.pi)
    plan = Plan(index=index, kind=kind, seed=seed, ions=ions, spacing=rng.uniform(*SPACING),
                species_count=rng.randint(*SPECIES), noise=rng.uniform(*NOISE), step=step,
                step_error=rng.uniform(-bound, bound),
                centre_error=(radius * math.cos(phase), radius * math.sin(phase)))
    if kind == "main" and index // len(STEPS) % 2 == 0:
        plan.swap_frame = rng.randint(*EVENT_FRAMES)
    if kind == "main" and index % DARK_EVERY == 1:
        for _ in range(rng.randint(1, max(1, ions // 4))):
            length = rng.randint(*DARK_RUN)
            start = rng.randint(0, FRAMES - length)
            plan.dark.append((rng.randrange(ions), start, start + length))
    if kind == "jump":
        plan.jump_frame = rng.randint(*EVENT_FRAMES)
        plan.jump = JUMP * rng.choice((-1.0, 1.0))
    if kind == "abort":
        plan.abort_frame = rng.randint(*EVENT_FRAMES)
    return plan


def plans(seed, main, jumps, aborts, centre_error=CENTRE_ERROR):
    """Every sequence of the study, in the order they are run."""
    out = [draw_plan(n, "main", seed + n, centre_error) for n in range(main)]
    out += [draw_plan(n, "jump", seed + 100000 + n, centre_error) for n in range(jumps)]
    out += [draw_plan(n, "abort", seed + 200000 + n, centre_error) for n in range(aborts)]
    return out


@dataclass
class Truth:
    """Sequence truth: frame f has angle[f], positions[f] (site, xy) and so on."""
    centre: np.ndarray
    sites: np.ndarray
    angle: np.ndarray
    positions: np.ndarray
    measured: np.ndarray
    bright: np.ndarray
    species: np.ndarray
    swap_pair: tuple = None


def make_truth(plan):
    """Lab positions, measured positions, bright sites and species of every frame."""
    rng = np.random.default_rng(plan.seed)
    sites = lattice(rng, plan.ions, plan.spacing)
    reach = float(np.hypot(sites[:, 0], sites[:, 1]).max()) + EDGE + 5 * plan.noise
    centre = np.array([rng.uniform(reach, WIDTH - reach), rng.uniform(reach, HEIGHT - reach)])

    # Species: every species of the sequence held by at least one ion
    count = plan.species_count
    species = np.concatenate([np.arange(count), rng.integers(0, count, plan.ions - count)])
    species = rng.permutation(species)

    # Angle: steps, jitter and a jump
    frames = np.arange(plan.frames)
    angle = rng.uniform(0.0, 2.0 * math.pi) + plan.step * frames
    angle = angle + rng.normal(0.0, JITTER, plan.frames)
    if plan.jump_frame is not None:
        angle[plan.jump_frame:] += plan.jump
    cos, sin = np.cos(angle), np.sin(angle)
    x = centre[0] + cos[:, None] * sites[None, :, 0] - sin[:, None] * sites[None, :, 1]
    y = centre[1] + sin[:, None] * sites[None, :, 0] + cos[:, None] * sites[None, :, 1]
    positions = np.stack([x, y], axis=-1)
    measured = positions + rng.normal(0.0, plan.noise, positions.shape)

    # Dark runs and a planted swap of two neighbours of different species
    bright = np.ones((plan.frames, plan.ions), dtype=bool)
    for site, start, stop in plan.dark:
        bright[start:stop, site] = False
    per_frame = np.repeat(species[None, :], plan.frames, axis=0)
    pair = None
    if plan.swap:
        pairs = [(a, b) for a, b in neighbours(sites, plan.spacing) if species[a] != species[b]]
        pair = pairs[int(rng.integers(len(pairs)))]
        per_frame[plan.swap_frame:, pair[0]] = species[pair[1]]
        per_frame[plan.swap_frame:, pair[1]] = species[pair[0]]
        lit = slice(max(plan.swap_frame - WITHIN, 0), plan.swap_frame + WITHIN)
        bright[lit, pair[0]] = bright[lit, pair[1]] = True
    return Truth(centre=centre, sites=sites, angle=angle, positions=positions, measured=measured,
                 bright=bright, species=per_frame, swap_pair=pair)


def score_pools(seed, count):
    """Score windows per species for 2, 3 and 4 species, drawn as the reorder target draws them."""
    pools = {}
    saved = reorder_target.SPECIES
    try:
        for species in range(SPECIES[0], SPECIES[1] + 1):
            reorder_target.SPECIES = species
            pools[species] = reorder_target.score_pool(seed + species, count)
    finally:
        reorder_target.SPECIES = saved
    return pools


def site_scores(pools, count, species, rng):
    """Scores, best species and margin of one bright ion."""
    if count == 2:
        return reorder_target.beat_fields(pools[2], species, rng)
    pool = pools[count][species]
    own = pool[rng.randrange(len(pool))]
    best = max(range(count), key=lambda s: (own[s], -s))
    runner = max(own[s] for s in range(count) if s != best)
    scores = tuple(own) + (reorder_target.SCORE_ABSENT,) * (4 - count)
    return scores, best, min(own[best] - runner, 0x7FFF)


def pool_figures(pools):
    """Share of each species' windows that name it, and that name it with the acquire margin."""
    out = {}
    for count, pool in pools.items():
        rows = []
        for species, windows in enumerate(pool):
            right = margin = 0
            for own in windows:
                best = max(range(count), key=lambda s: (own[s], -s))
                runner = max(own[s] for s in range(count) if s != best)
                right += best == species
                margin += best == species and own[best] - runner >= SEARCH["acquire_margin"]
            rows.append((right / len(windows), margin / len(windows)))
        out[str(count)] = rows
    return out


def frame_ions(truth, plan, frame, pools, rng):
    """Ions of one frame in a shuffled arrival order, and the true site of each."""
    ions = []
    owners = []
    for site in np.flatnonzero(truth.bright[frame]):
        x, y = truth.measured[frame, site]
        scores, best, margin = site_scores(pools, plan.species_count,
                                           int(truth.species[frame, site]), rng)
        ions.append(pm.Ion(x=int(round(x * 256)), y=int(round(y * 256)), species=best,
                           score=scores[best] & 0xFFFF, margin=margin, unfitted=False,
                           converged=True, scores=tuple(s & 0xFFFF for s in scores)))
        owners.append(int(site))
    order = list(range(len(ions)))
    rng.shuffle(order)
    return [ions[k] for k in order], [owners[k] for k in order]


def register_step(plan):
    return rot_arith.signed24(int(round((plan.step + plan.step_error) * RAD)))


def register_centre(truth, plan):
    return tuple(int(round((truth.centre[a] + plan.centre_error[a]) * 256)) for a in range(2))


def angle_rad(code):
    """Signed binary angle in rad."""
    return rot_arith.signed24(code) / RAD


def wrap_rad(value):
    return (value + math.pi) % (2.0 * math.pi) - math.pi


@dataclass
class FrameLog:
    """What the harness keeps of one processed frame."""
    frame: int
    status: int
    theta: int
    omega: int
    delta: int
    residual: int
    used: int
    k: int
    reorders: list
    idents: list
    ion_sites: list
    lab: list
    theta_float: float = None


def entry_fields(words, site):
    """Lab x and y in px and the flags of record entry site."""
    first = words[4 + 2 * site]
    second = words[5 + 2 * site]
    return (first & 0xFFFFFFFF) / 256.0, (first >> 32 & 0xFFFFFFFF) / 256.0, second >> 40 & 0xFF


def rotation_fields(words, ion_count):
    """theta, omega, k, tracks used, delta, residual and status bits of the rotation words."""
    if len(words) < 6 + 3 * ion_count:
        raise ValueError(f"record of {len(words)} words has no rotation words")
    first = words[4 + 3 * ion_count]
    second = words[5 + 3 * ion_count]
    return {"theta": first & 0xFFFFFF, "omega": first >> 24 & 0xFFFFFF, "k": first >> 48 & 0xFF,
            "used": first >> 56 & 0x7F, "delta": second & 0xFFFFFF,
            "residual": second >> 24 & 0xFFFFFF, "status": second & (0x3F << 48)}


def follow_identities(previous, job, match, owners, status):
    """True site of each held track after the frame, and the site of the ion it took.

    A fresh track starts from an unmatched ion, and the fresh tracks take the
    unmatched ions in sorted order, so the k-th fresh site holds the k-th
    unmatched ion. owners gives the true site of each ion in sorted order.
    """
    used = {j for j in match if j is not None}
    unmatched = iter([owners[j] for j in range(len(owners)) if j not in used])
    idents = []
    taken = []
    updated = not status & REJECTED
    for beat in job.sites:
        if beat.fresh:
            site = next(unmatched)
            idents.append(site)
            taken.append(site)
            continue
        idents.append(previous[beat.origin])
        j = match[beat.origin] if updated and beat.origin < len(match) else None
        taken.append(None if j is None else owners[j])
    return idents, taken


def nearest_site(truth, frame, x, y):
    gap = np.hypot(truth.positions[frame, :, 0] - x, truth.positions[frame, :, 1] - y)
    return int(np.argmin(gap))


def kept_tracks(truth, frame, idents, taken, lab):
    """Per held track: it took its own ion, or, without an ion, it lies nearest its own site."""
    out = []
    for ident, site, (x, y) in zip(idents, taken, lab):
        if site is None:
            site = nearest_site(truth, frame, x, y)
        out.append(site == ident)
    return out


def make_config(plan, truth):
    centre_x, centre_y = register_centre(truth, plan)
    return pm.TrackConfig(mode=pm.MODE_ROTATING, ion_count=plan.ions, width=WIDTH, height=HEIGHT,
                          rot_center_x=centre_x, rot_center_y=centre_y,
                          rot_step=register_step(plan) & 0xFFFFFF)


def make_params(registers):
    return pm.TrackParams(coast_limit=TRACK_COAST, rotation=pm.RotationParams(**registers))


def run_sequence(plan, pools, registers=None, keep_frames=False):
    """Run one sequence through the model's track table; the sequence's figures."""
    registers = dict(RESET if registers is None else registers)
    truth = make_truth(plan)
    rng = random.Random(plan.seed + 7)
    config = make_config(plan, truth)
    params = make_params(registers)
    search = pm.SearchParams(**SEARCH)
    tracker = pm.Tracker()
    free = rot_float.FloatTracker()
    free_acquired = None
    free_theta = []
    checks = {"angle_frames": 0, "angle_within": 0, "angle_worst_px": 0.0,
              "prediction_worst_px": 0.0, "ion_worst_px": 0.0}
    idents = []
    logs = []
    for frame in range(plan.frames):
        ions, owners = frame_ions(truth, plan, frame, pools, rng)
        if frame == plan.abort_frame:
            continue

        # Track the frame, and the float64 angle from the same state and match
        result = tracker.process(FIRST_FRAME + frame, config, params, ions, 0, search)
        rotation = rotation_fields(result.words, plan.ions)
        owner_of = {id(ion): site for ion, site in zip(ions, owners)}
        sorted_owners = [owner_of[id(ion)] for ion in result.ions]
        idents, taken = follow_identities(idents, result.job, result.match, sorted_owners,
                                          rotation["status"])
        lab = [entry_fields(result.words, site)[:2] for site in range(len(idents))]
        theta_float = None
        if rotation["status"] & ACCEPTED:
            fed = rot_float.float_frame(result.rotation)
            theta_float = angle_rad(result.rotation.theta_p) + fed.delta
        check = rot_float.check_frame(FIRST_FRAME + frame, result.rotation)
        if check.delta_px is not None:
            checks["angle_frames"] += 1
            checks["angle_within"] += check.delta_px <= rot_float.TOLERANCE_PX
            checks["angle_worst_px"] = max(checks["angle_worst_px"], check.delta_px)
        checks["prediction_worst_px"] = max(checks["prediction_worst_px"], check.prediction_px)
        checks["ion_worst_px"] = max(checks["ion_worst_px"], check.ion_px)

        # Run the free-running float64 tracker on the same ions
        floating = free.process(FIRST_FRAME + frame, config, params, ions)
        if floating.status & pm.ROT_ACQUIRED:
            free_acquired = frame
        elif floating.status & pm.ROT_ACCEPTED and free_acquired is not None:
            true = truth.angle[frame] - truth.angle[free_acquired]
            free_theta.append(wrap_rad(floating.theta - true))

        answer = result.answer
        reorders = []
        if answer is not None and answer.declared:
            reorders.append(answer.best.code)
        logs.append(FrameLog(frame=frame, status=rotation["status"], theta=rotation["theta"],
                             omega=rotation["omega"], delta=rotation["delta"],
                             residual=rotation["residual"], used=rotation["used"],
                             k=rotation["k"], reorders=reorders, idents=list(idents),
                             ion_sites=taken, lab=lab, theta_float=theta_float))
    outcome = judge_sequence(plan, truth, logs, registers["coast"])
    outcome["theta_free"] = free_theta
    outcome["checks"] = checks
    if keep_frames:
        outcome["logs"] = logs
        outcome["truth"] = truth
    return outcome


def judge_sequence(plan, truth, logs, rot_coast):
    """Figures of one sequence from its frame logs and its truth."""
    out = {"plan": asdict(plan), "track_frames": 0, "kept": 0, "misses": [], "lost": [],
           "acquired": [], "relabels": [], "reorders": [], "theta": [], "theta_float": [],
           "rate": None, "swap_declared": None, "disturbed_ok": None}
    acquired = None
    lost_frames = [log.frame for log in logs if log.status & LOST]
    for log in logs:
        frame = log.frame
        if log.status & ACQUIRED:
            acquired = frame
            out["acquired"].append(frame)
        if log.status & LOST:
            out["lost"].append(frame)
        if acquired is None:
            continue

        # Identity of every held track from the third frame after acquisition
        kept = kept_tracks(truth, frame, log.idents, log.ion_sites, log.lab)
        if frame >= acquired + IDENTITY_FROM:
            out["track_frames"] += len(kept)
            out["kept"] += sum(kept)
            for ident, ok, site in zip(log.idents, kept, log.ion_sites):
                if not ok:
                    out["misses"].append((frame, ident, site))

        # Relabelling: a track that took another site's ion after acquisition
        for ident, site in zip(log.idents, log.ion_sites):
            if site is not None and site != ident and frame != acquired:
                declared = any(frame <= f <= frame + rot_coast + 1 for f in lost_frames)
                out["relabels"].append((frame, ident, site, declared))

        # Angle against the truth since acquisition, accepted frames
        if log.status & ACCEPTED:
            true = truth.angle[frame] - truth.angle[acquired]
            out["theta"].append(wrap_rad(angle_rad(log.theta) - true))
            if log.theta_float is not None:
                out["theta_float"].append(wrap_rad(log.theta_float - true))

        # Reorders, and the site pair of a declared exchange
        for code in log.reorders:
            kind, a, b, _, _ = perm_model.decode(code)
            pair = sorted(log.idents[s] for s in (a, b) if s < len(log.idents))
            out["reorders"].append((frame, kind, pair))

    # Lock margins: the largest accepted delta and residual per track, the
    # rejected frames, and what the first frame of a jump showed
    accepted = [log for log in logs if log.status & ACCEPTED]
    out["accepted_delta"] = max((abs(angle_rad(log.delta)) for log in accepted), default=0.0)
    out["accepted_residual"] = max((log.residual / 256.0 / log.used for log in accepted),
                                   default=0.0)
    out["rejected"] = sum(bool(log.status & REJECTED) for log in logs)
    out["jump_frame"] = None
    for log in logs:
        if log.frame == plan.jump_frame:
            out["jump_frame"] = {"delta": abs(angle_rad(log.delta)),
                                 "residual": log.residual / 256.0 / max(log.used, 1),
                                 "rejected": bool(log.status & REJECTED)}

    # Rate at the end of the sequence
    last = logs[-1]
    if acquired is not None and not last.status & (LOST | ACQUIRED):
        error = angle_rad(last.omega) - plan.step
        out["rate"] = {"error": error,
                       "ok": abs(error) <= RATE_SHARE * abs(plan.step) + RATE_FLOOR}

    # Planted swap: one exchange of the pair within three frames, nothing before
    if plan.swap:
        pair = sorted(truth.swap_pair)
        good = [f for f, kind, sites in out["reorders"]
                if plan.swap_frame <= f < plan.swap_frame + WITHIN
                and kind == perm_model.KIND_EXCHANGE and sites == pair]
        early = [f for f, _, _ in out["reorders"] if f < plan.swap_frame]
        out["swap_declared"] = bool(good) and not early
        out["swap_offset"] = good[0] - plan.swap_frame if good else None

    # Jump or aborted frame: the loss declared in time, or identity kept
    start = plan.jump_frame if plan.kind == "jump" else plan.abort_frame
    if start is not None:
        if plan.kind == "abort":
            start += 1
        after = [f for f in lost_frames if f >= start]
        stop = after[0] if after else plan.frames
        in_time = bool(after) and stop <= start + rot_coast
        relabelled = any(start <= r[0] <= stop for r in out["relabels"])
        wrong = any(start <= m[0] <= stop for m in out["misses"])
        out["disturbed_ok"] = not relabelled and (in_time or not wrong)
        out["disturbed_loss"] = stop - start if after else None
    out["misses"] = out["misses"][:MISSES_KEPT]
    return out


def rms(values):
    return float(np.sqrt(np.mean(np.square(values)))) if len(values) else float("nan")


def share(count, total):
    return count / total if total else float("nan")


def summarize(outcomes, rot_coast):
    """Figures of the study against its targets, and every miss."""
    main = [o for o in outcomes if o["plan"]["kind"] == "main"]
    swaps = [o for o in main if o["plan"]["swap_frame"] is not None]
    clean = [o for o in main if o["plan"]["swap_frame"] is None]
    rates = [o for o in main if o["rate"] is not None]
    theta = [v for o in main for v in o["theta"]]
    theta_float = [v for o in main for v in o["theta_float"]]
    theta_free = [v for o in main for v in o.get("theta_free", [])]
    checks = [o["checks"] for o in outcomes if "checks" in o]
    figures = {
        "main": len(main),
        "track_frames": sum(o["track_frames"] for o in main),
        "kept": sum(o["kept"] for o in main),
        "not_lost": sum(not o["lost"] for o in main),
        "clean": len(clean),
        "false_reorders": sum(bool(o["reorders"]) for o in clean),
        "swaps": len(swaps),
        "declared": sum(bool(o["swap_declared"]) for o in swaps),
        "theta_rms": rms(theta),
        "theta_float_rms": rms(theta_float),
        "theta_free_rms": rms(theta_free),
        "angle_frames": sum(c["angle_frames"] for c in checks),
        "angle_within": sum(c["angle_within"] for c in checks),
        "angle_worst_px": max((c["angle_worst_px"] for c in checks), default=0.0),
        "prediction_worst_px": max((c["prediction_worst_px"] for c in checks), default=0.0),
        "ion_worst_px": max((c["ion_worst_px"] for c in checks), default=0.0),
        "rates": len(rates),
        "rate_ok": sum(o["rate"]["ok"] for o in rates),
        "rate_worst": max((abs(o["rate"]["error"]) for o in rates), default=float("nan")),
        "by_step": {},
        "sets": {},
        "relabels": 0,
        "silent": 0,
    }
    figures["identity"] = share(figures["kept"], figures["track_frames"])
    figures["not_lost_share"] = share(figures["not_lost"], len(main))
    figures["false_share"] = share(figures["false_reorders"], len(clean))
    figures["declared_share"] = share(figures["declared"], len(swaps))
    figures["theta_ratio"] = figures["theta_rms"] / figures["theta_float_rms"]
    figures["theta_free_ratio"] = figures["theta_rms"] / figures["theta_free_rms"]
    figures["angle_share"] = share(figures["angle_within"], figures["angle_frames"])
    figures["rate_share"] = share(figures["rate_ok"], len(rates))

    # Figures per true step
    for step in STEPS:
        group = [o for o in main if abs(abs(o["plan"]["step"]) - step) < 1e-9]
        frames_kept = sum(o["kept"] for o in group)
        frames_all = sum(o["track_frames"] for o in group)
        with_rate = [o for o in group if o["rate"] is not None]
        figures["by_step"][str(step)] = {
            "sequences": len(group), "identity": share(frames_kept, frames_all),
            "not_lost": sum(not o["lost"] for o in group),
            "theta_rms": rms([v for o in group for v in o["theta"]]),
            "theta_float_rms": rms([v for o in group for v in o["theta_float"]]),
            "theta_free_rms": rms([v for o in group for v in o.get("theta_free", [])]),
            "rate_ok": sum(o["rate"]["ok"] for o in with_rate), "rates": len(with_rate),
            "rate_rms": rms([o["rate"]["error"] for o in with_rate])}

    # Lock margins
    jumps = [o["jump_frame"] for o in outcomes if o.get("jump_frame")]
    figures["lock"] = {
        "accepted_delta": max((o["accepted_delta"] for o in main), default=0.0),
        "accepted_residual": max((o["accepted_residual"] for o in main), default=0.0),
        "rejected_frames": sum(o["rejected"] for o in main),
        "jumps": len(jumps), "jumps_rejected": sum(j["rejected"] for j in jumps),
        "jump_delta_only": 0, "jump_residual_only": 0, "jump_both": 0}
    limit = RESET["limit"] * 2 * math.pi / TURN
    residual = RESET["residual"] / 256.0
    for jump in jumps:
        over = (jump["delta"] > limit, jump["residual"] > residual)
        key = {(True, False): "jump_delta_only", (False, True): "jump_residual_only",
               (True, True): "jump_both"}.get(over)
        if key:
            figures["lock"][key] += 1

    # Reorder figures per species count
    figures["by_species"] = {}
    for count in range(SPECIES[0], SPECIES[1] + 1):
        planted = [o for o in swaps if o["plan"]["species_count"] == count]
        free = [o for o in clean if o["plan"]["species_count"] == count]
        figures["by_species"][str(count)] = {
            "swaps": len(planted), "declared": sum(bool(o["swap_declared"]) for o in planted),
            "clean": len(free), "false_reorders": sum(bool(o["reorders"]) for o in free)}

    # Jump and abort sets
    for kind in ("jump", "abort"):
        group = [o for o in outcomes if o["plan"]["kind"] == kind]
        figures["sets"][kind] = {
            "sequences": len(group), "ok": sum(bool(o["disturbed_ok"]) for o in group),
            "declared": sum(o["disturbed_loss"] is not None for o in group),
            "share": share(sum(bool(o["disturbed_ok"]) for o in group), len(group))}

    # Every miss, named by set, sequence and frame
    misses = []
    for o in outcomes:
        plan = o["plan"]
        name = (f"{plan['kind']} {plan['index']} ({plan['ions']} ions, step {plan['step']:+.2f}, "
                f"{plan['species_count']} species)")
        for frame, ident, site, declared in o["relabels"]:
            figures["relabels"] += 1
            figures["silent"] += not declared
            misses.append(f"{name}: frame {frame}, track of site {ident} took the ion of site "
                          f"{site}" + ("" if declared else ", silent"))
        if plan["kind"] == "main":
            if o["lost"]:
                misses.append(f"{name}: rotation lost in frames {o['lost']}")
            if o["track_frames"] > o["kept"]:
                misses.append(f"{name}: identity missed on {o['track_frames'] - o['kept']} of "
                              f"{o['track_frames']} track-frames, first {o['misses'][:3]}")
            if plan["swap_frame"] is None and o["reorders"]:
                misses.append(f"{name}: swap-free, reorder in frames "
                              f"{[f for f, _, _ in o['reorders']]}")
            if plan["swap_frame"] is not None and not o["swap_declared"]:
                misses.append(f"{name}: swap at frame {plan['swap_frame']} not declared, "
                              f"reorders {o['reorders']}")
            if o["rate"] is not None and not o["rate"]["ok"]:
                misses.append(f"{name}: ROT_RATE off by {o['rate']['error']:+.5f} rad")
        elif not o["disturbed_ok"]:
            misses.append(f"{name}: {plan['kind']} at frame "
                          f"{plan['jump_frame'] if plan['kind'] == 'jump' else plan['abort_frame']}"
                          f", loss declared after {o['disturbed_loss']} frames, identity not kept")

    # Verdict against the targets
    failures = []
    checks = [
        ("identity", figures["identity"] >= IDENTITY, "identity kept on >= 99.9% of track-frames"),
        ("not_lost", figures["not_lost_share"] >= NOT_LOST, "no rotation lost on >= 99.5%"),
        ("false", figures["false_share"] <= FALSE_REORDER, "<= 0.5% swap-free sequences reorder"),
        ("declared", figures["declared_share"] >= DECLARED, ">= 97% planted swaps declared"),
        ("theta", figures["theta_ratio"] <= THETA_RATIO, "theta RMS within 5% of float64 fed"),
        ("theta_free", figures["theta_free_ratio"] <= THETA_RATIO,
         "theta RMS within 5% of free-running float64"),
    ]
    for step, row in figures["by_step"].items():
        if row["theta_free_rms"] > 0:
            met = row["theta_rms"] <= THETA_RATIO * row["theta_free_rms"]
            checks.append((f"theta_free {step}", met,
                           f"theta RMS within 5% of free-running float64 at step {step} rad"))
    checks += [
        ("rate", figures["rate_ok"] == figures["rates"], "ROT_RATE within 0.1% + 0.0005 rad"),
    ]
    for kind in ("jump", "abort"):
        part = figures["sets"][kind]
        if part["sequences"]:
            checks.append((kind, part["share"] >= DISTURBED,
                           f"{kind} set: identity kept or loss declared in >= 99%"))
    checks.append(("silent", figures["silent"] == 0, "no silent relabelling"))
    if figures["angle_frames"]:
        checks.append(("angle", figures["angle_share"] >= rot_float.DELTA_FRACTION,
                       "delta times the RMS radius within 1/256 px on >= 99.9% of frames"))
        checks.append(("turns", max(figures["prediction_worst_px"], figures["ion_worst_px"])
                       <= rot_float.TOLERANCE_PX, "turned values within 1/256 px"))
    for key, met, text in checks:
        if not met:
            failures.append(text)
    return figures, misses, failures


def print_summary(figures, failures):
    f = figures
    print(f"identity kept on {f['kept']} of {f['track_frames']} track-frames "
          f"({100 * f['identity']:.3f} %, target >= 99.9 %)")
    print(f"no rotation lost on {f['not_lost']} of {f['main']} sequences "
          f"({100 * f['not_lost_share']:.2f} %, target >= 99.5 %)")
    print(f"swap-free sequences with a reorder: {f['false_reorders']} of {f['clean']} "
          f"({100 * f['false_share']:.2f} %, target <= 0.5 %)")
    print(f"planted swaps declared within {WITHIN} frames: {f['declared']} of {f['swaps']} "
          f"({100 * f['declared_share']:.2f} %, target >= 97 %)")
    print(f"theta RMS {1e3 * f['theta_rms']:.4f} mrad, float64 fed the model's state "
          f"{1e3 * f['theta_float_rms']:.4f} mrad (ratio {f['theta_ratio']:.4f}), float64 "
          f"free running {1e3 * f['theta_free_rms']:.4f} mrad (ratio {f['theta_free_ratio']:.4f}), "
          f"target <= {THETA_RATIO}")
    if f["angle_frames"]:
        print(f"delta times the RMS radius within 1/256 px on {f['angle_within']} of "
              f"{f['angle_frames']} frames ({100 * f['angle_share']:.3f} %, worst "
              f"{f['angle_worst_px']:.6f} px), turned predictions within "
              f"{f['prediction_worst_px']:.6f} px, turned-back ions within "
              f"{f['ion_worst_px']:.6f} px")
    print(f"ROT_RATE within 0.1% + 0.0005 rad on {f['rate_ok']} of {f['rates']} sequences, "
          f"worst {1e3 * f['rate_worst']:.3f} mrad")
    for step, row in f["by_step"].items():
        print(f"  step {step:>4} rad: {row['sequences']:>4} sequences, identity "
              f"{100 * row['identity']:.3f} %, not lost {row['not_lost']}, theta RMS "
              f"{1e3 * row['theta_rms']:.3f} / {1e3 * row['theta_float_rms']:.3f} / "
              f"{1e3 * row['theta_free_rms']:.3f} mrad, rate "
              f"{row['rate_ok']} of {row['rates']} (RMS {1e3 * row['rate_rms']:.3f} mrad)")
    lock = f["lock"]
    print(f"main set: largest accepted |delta| {1e3 * lock['accepted_delta']:.2f} mrad, largest "
          f"accepted residual per track {lock['accepted_residual']:.3f} px^2, "
          f"{lock['rejected_frames']} rejected frames")
    if lock["jumps"]:
        print(f"jump frames: {lock['jumps_rejected']} of {lock['jumps']} rejected; beyond the "
              f"reset ROT_LIMIT alone {lock['jump_delta_only']}, the reset ROT_RESIDUAL alone "
              f"{lock['jump_residual_only']}, both {lock['jump_both']}")
    for count, row in f["by_species"].items():
        print(f"  {count} species: swaps declared {row['declared']} of {row['swaps']}, "
              f"swap-free with a reorder {row['false_reorders']} of {row['clean']}")
    for kind, part in f["sets"].items():
        if part["sequences"]:
            print(f"{kind} set: {part['ok']} of {part['sequences']} kept identity or declared "
                  f"the loss in time ({100 * part['share']:.2f} %, target >= 99 %), "
                  f"{part['declared']} declared lost")
    print(f"relabellings {f['relabels']}, silent {f['silent']}")
    for failure in failures:
        print(f"MISS: {failure}")


POOLS = None


def start_worker(pools):
    global POOLS
    POOLS = pools


def run_job(job):
    plan, registers = job
    started = time.time()
    outcome = run_sequence(plan, POOLS, registers)
    outcome["seconds"] = time.time() - started
    return outcome


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sequences", type=int, default=1000, help="main sequences (default 1000)")
    parser.add_argument("--jumps", type=int, default=200, help="jump sequences (default 200)")
    parser.add_argument("--aborts", type=int, default=200,
                        help="sequences with an aborted frame (default 200)")
    parser.add_argument("--pool", type=int, default=reorder_target.POOL,
                        help="score windows per species (default as the reorder target)")
    parser.add_argument("--jobs", type=int, default=2, help="parallel processes (default 2)")
    parser.add_argument("--seed", type=int, default=SEED, help=f"first seed (default {SEED})")
    for name, value in RESET.items():
        parser.add_argument(f"--{name.replace('_', '-')}", type=lambda v: int(v, 0), default=value,
                            help=f"ROT_{name.upper()} (default 0x{value:x})")
    parser.add_argument("--centre-error", type=float, default=CENTRE_ERROR,
                        help=f"greatest ROT_CENTER error in px (default {CENTRE_ERROR})")
    parser.add_argument("--out", default=None, help="folder of the results")
    args = parser.parse_args(argv)
    out = args.out or os.path.join(os.environ.get("PXT_BUILD", os.path.join(ROOT, "build")),
                                   "rotate_study")
    os.makedirs(out, exist_ok=True)
    registers = {name: getattr(args, name) for name in RESET}
    started = time.time()

    # Draw the score pools and the sequences
    print(f"rotate study: drawing {args.pool} score windows per species for 2 to 4 species",
          flush=True)
    pools = score_pools(args.seed, args.pool)
    scores = pool_figures(pools)
    for count, rows in scores.items():
        print(f"rotate study: {count} species, share of windows naming their species (and with "
              f"the acquire margin): " + ", ".join(f"{100 * a:.1f} % ({100 * b:.1f} %)"
                                                    for a, b in rows), flush=True)
    jobs = [(plan, registers) for plan in plans(args.seed, args.sequences, args.jumps, args.aborts,
                                                     args.centre_error)]
    print(f"rotate study: {len(jobs)} sequences ({args.sequences} main, {args.jumps} jump, "
          f"{args.aborts} abort) of {FRAMES} frames, registers "
          + ", ".join(f"{k} 0x{v:x}" for k, v in registers.items())
          + f", ROT_CENTER off by up to {args.centre_error} px"
          + f", {args.jobs} processes, {time.time() - started:.0f} s", flush=True)

    # Run them
    outcomes = []
    with Pool(args.jobs, initializer=start_worker, initargs=(pools,)) as pool:
        for count, outcome in enumerate(pool.imap(run_job, jobs, chunksize=4), 1):
            outcomes.append(outcome)
            if count % 50 == 0 or count == len(jobs):
                print(f"rotate study: {count} of {len(jobs)} sequences, "
                      f"{time.time() - started:.0f} s", flush=True)

    # Judge and write the figures
    figures, misses, failures = summarize(outcomes, registers["coast"])
    figures["seconds"] = time.time() - started
    figures["scores"] = scores
    figures["sequence_seconds"] = float(np.mean([o["seconds"] for o in outcomes]))
    print()
    print_summary(figures, failures)
    for miss in misses:
        print(f"rotate study: miss: {miss}")
    path = os.path.join(out, "rotate_study.json")
    with open(path, "w", encoding="utf-8") as fh:
        json.dump({"registers": registers, "figures": figures, "misses": misses,
                   "failures": failures, "sequences": outcomes}, fh, indent=1, default=str)
    print(f"rotate study: figures in {os.path.relpath(path, ROOT)}, "
          f"{figures['sequence_seconds']:.2f} s a sequence, {figures['seconds']:.0f} s in all")
    print("rotate study: " + ("every target met" if not failures
                              else f"{len(failures)} targets missed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
