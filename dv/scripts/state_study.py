#!/usr/bin/env python3
"""State discrimination study on synthetic readout sequences"""

import argparse
import itertools
import json
import os
import sys
import time
from dataclasses import dataclass

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import frames  # noqa: E402
import pxt_model as pm  # noqa: E402
import state_model as sm  # noqa: E402

SEED = 3150
WIDTH, HEIGHT = 128, 24
IONS = 8
MARGIN = 12.0
JITTER = 0.05
SIGMA_RANGE = (1.2, 2.0)
BRIGHT_RANGE = (20.0, 200.0)
DARK_FRACTION = 0.02
BACKGROUND_RANGE = (0.2, 5.0)
TRACKING_PHOTONS = (500.0, 5000.0)
LEVEL_ERROR = 0.5
BAND_ERROR = 0.1
TEMPLATE_SIZE = 9

# Frames of a sequence: tracking frames, then readout frames with the
# background doubled from STEP on. Rates are taken over two windows.
TRACKING_FRAMES = 6
READOUT_FRAMES = 80
STEP = 40
WINDOWS = {"settled": (20, 40), "after step": (60, 80)}

# Targets
RATIO = 1.2
ALLOWANCE = 0.001
AGREEMENT = 0.999

# Register values the study programs. The band is set from the separation of
# the bright and dark means that you expect for the species: LO and HI are
# these fractions of it. They were chosen with --tune on 30 sequences of
# seed 2150, which the target run at SEED does not use.
DEFAULTS = {"weight": 0x80, "rate": 2, "band_low": 0.25, "band_high": 0.9}
GRID = {
    "weight": (0x60, 0x70, 0x80),
    "rate": (2, 3, 4),
    "band_low": (0.25, 0.5),
    "band_high": (0.8, 0.9, 1.0),
}
GATE = 48
RESET_VALUES = {
    "weight": sm.STATE_REGISTERS[sm.STATE_WEIGHT][0] & 0xFF,
    "rate": sm.STATE_REGISTERS[sm.STATE_RATE][0] & 0xF,
    "band": (sm.STATE_REGISTERS[sm.STATE_BAND[0]][0] & 0xFFFF, sm.STATE_REGISTERS[sm.STATE_BAND[0]][0] >> 16),
}


@dataclass
class Sequence:
    index: int
    sigma: float
    bright: float
    dark: float
    background: float
    aperture: int
    x: np.ndarray
    y: np.ndarray
    states: np.ndarray
    level_error: tuple
    band_error: float


def aperture_side(sigma):
    return 5 if sigma < 1.6 else 7


def draw_sequence(index, seed):
    rng = np.random.default_rng(seed + index)
    sigma = float(rng.uniform(*SIGMA_RANGE))
    bright = float(rng.uniform(*BRIGHT_RANGE))
    dark = bright * float(rng.uniform(0.0, DARK_FRACTION))
    background = float(rng.uniform(*BACKGROUND_RANGE))
    spacing = (WIDTH - 2 * MARGIN) / (IONS - 1)
    x = MARGIN + spacing * np.arange(IONS) + rng.uniform(0.0, 1.0)
    y = np.full(IONS, HEIGHT / 2 + rng.uniform(-0.5, 0.5))
    states = rng.random((READOUT_FRAMES, IONS)) < 0.5
    level_error = tuple(rng.uniform(-LEVEL_ERROR, LEVEL_ERROR, 2))
    band_error = float(rng.uniform(-BAND_ERROR, BAND_ERROR))
    return Sequence(index, sigma, bright, dark, background, aperture_side(sigma), x, y, states,
                    level_error, band_error), rng


def render_frames(seq, rng):
    """Tracking frames, then readout frames; each with the truths that made it."""
    images, truths = [], []
    tracking = rng.uniform(*TRACKING_PHOTONS, IONS)
    for number in range(TRACKING_FRAMES + READOUT_FRAMES):
        readout = number - TRACKING_FRAMES
        if readout < 0:
            photons = tracking
            background = seq.background
        else:
            photons = np.where(seq.states[readout], seq.bright, seq.dark)
            background = seq.background * (2.0 if readout >= STEP else 1.0)
        truth = frames.Truth(x=seq.x + rng.normal(0.0, JITTER, IONS), y=seq.y + rng.normal(0.0, JITTER, IONS),
                             photons=photons, sigma=seq.sigma, background=background)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
        truths.append(truth)
    return images, truths


def true_means(truth, centre, side, ion):
    """Mean counts in photoelectrons of one aperture with the ion bright and dark, the others as they are."""
    half = side // 2
    cx, cy = centre
    xa, xb = max(cx - half, 0), min(cx + half, WIDTH - 1)
    ya, yb = max(cy - half, 0), min(cy + half, HEIGHT - 1)
    if xa > xb or ya > yb:
        return 0.0, 0.0
    image = frames.expected_photons(truth, HEIGHT, WIDTH)
    fraction = frames.pixel_fractions(truth.x[ion], truth.y[ion], truth.sigma, HEIGHT, WIDTH)
    inside = (slice(ya, yb + 1), slice(xa, xb + 1))
    total = image[inside].sum()
    own = fraction[inside].sum()
    others = total - truth.photons[ion] * own
    return others + seq_bright(truth) * own, others + seq_dark(truth) * own


def seq_bright(truth):
    return truth.notes["bright"]


def seq_dark(truth):
    return truth.notes["dark"]


def reference_threshold(bright_mean, dark_mean):
    """Threshold of equal Poisson likelihood for the true means, in photoelectrons."""
    if bright_mean <= dark_mean:
        return bright_mean
    if dark_mean <= 0:
        return 0.5
    return (bright_mean - dark_mean) / np.log(bright_mean / dark_mean)


def expected_separation(seq, truth):
    """Mean separation of bright and dark counts over the ions, from the truth."""
    separations = []
    darks, brights = [], []
    for ion in range(IONS):
        centre = (int(round(truth.x[ion])), int(round(truth.y[ion])))
        bright, dark = true_means(truth, centre, seq.aperture, ion)
        separations.append(bright - dark)
        darks.append(dark)
        brights.append(bright)
    return float(np.mean(separations)), float(np.mean(darks)), float(np.mean(brights))


def state_params(seq, truth, choice):
    """STATE_* fields for species 0: programmed levels off, band from the expected separation."""
    separation, dark, bright = expected_separation(seq, truth)
    estimate = separation * (1.0 + seq.band_error)
    low = int(round(16 * choice["band_low"] * estimate))
    high = max(int(round(16 * choice["band_high"] * estimate)), low)
    if choice.get("band") is not None:
        low, high = choice["band"]
    side = seq.aperture
    return sm.StateParams(
        enable=1,
        aperture=(side,) * 4,
        weight=(choice["weight"],) * 4,
        rate=(choice["rate"],) * 4,
        dark=(int(round(16 * dark * (1.0 + seq.level_error[0]))),) * 4,
        bright=(int(round(16 * bright * (1.0 + seq.level_error[1]))),) * 4,
        band_low=(min(low, 0xFFFF),) * 4,
        band_high=(min(high, 0xFFFF),) * 4,
    )


def program(model, seq, params):
    writes = [
        (pm.SH_WIN_SIZE, HEIGHT << 16 | WIDTH),
        (pm.SH_MODE, 0x01010000 | IONS << 8),
        (pm.SH_PSF, frames.psf_code(seq.sigma) * 0x01010101),
        (pm.CAL_OFFSET, frames.CAMERA_OFFSET),
        (pm.DET_THRESHOLD, frames.SCENE_SETUP["det_threshold"]),
        (pm.TRACK_COAST, 0xFFFFFFFF),
        (pm.RING_SLOTS, 256),
    ]
    writes += [(pm.GATE_BASE + 4 * n, GATE) for n in range(pm.GATE_COUNT)]
    writes += sorted((addr, value) for addr, value in params.registers().items() if addr != sm.STATE_ENABLE)
    for addr, value in writes:
        assert not model.write(addr, value), f"write {value:#x} to {addr:#x} refused"
    coefficients = frames.template_coefficients(TEMPLATE_SIZE, seq.sigma)
    for commit in (True, False):
        for row in range(TEMPLATE_SIZE):
            for col in range(TEMPLATE_SIZE):
                addr = pm.TMPL_BASE + row * pm.TMPL_ROW_STRIDE + 4 * col
                assert not model.write(addr, int(coefficients[row, col]) & 0xFFFF)
        if commit:
            assert not model.write(pm.CTRL, pm.CTRL_COMMIT | pm.CTRL_ENABLE)


@dataclass
class Replay:
    """What the bit-exact model saw on one sequence: codes, frame fields and jobs."""
    seq: Sequence
    truths: list
    frames: list
    history: list
    means: dict = None

    def true_means(self, frame_num, centre, ion):
        key = (frame_num, centre, ion)
        if self.means is None:
            self.means = {}
        if key not in self.means:
            self.means[key] = true_means(self.truths[frame_num], centre, self.seq.aperture, ion)
        return self.means[key]


def simulate(seq, rng, choice):
    """Run the sequence through the bit-exact block model with the chosen registers."""
    images, truths = render_frames(seq, rng)
    for number, truth in enumerate(truths):
        readout = number - TRACKING_FRAMES
        truth.notes["bright"] = seq.bright if readout >= 0 else 0.0
        truth.notes["dark"] = seq.dark if readout >= 0 else 0.0
    params = state_params(seq, truths[TRACKING_FRAMES], choice)
    model = pm.PxtModel()
    program(model, seq, params)

    # Enable discrimination once the tracks have formed, so that the bright
    # tracking frames move no level
    for number, image in enumerate(images):
        if number == TRACKING_FRAMES:
            assert not model.write(sm.STATE_ENABLE, params.enable)
        model.push_frame(image)
    model.records()
    replay_frames = []
    for entry in model.frame_log:
        replay_frames.append((entry["frame_num"], entry["codes"], entry["result"].job))
    return Replay(seq, truths, replay_frames, model.discriminator.history), params


def rerun(replay, params, exact):
    """The discriminator alone on the frames and jobs of a replay."""
    disc = sm.StateDiscriminator(exact=exact)
    tracking = sm.StateParams(**{**params.__dict__, "enable": 0})
    history = []
    for frame_num, codes, job in replay.frames:
        sample = params if frame_num >= TRACKING_FRAMES else tracking
        state = disc.frame(frame_num, 0, IONS, WIDTH, HEIGHT, 0, 0, codes, sample)
        disc.take_job(job, sample, state)
        history.append(state)
    return history


@dataclass
class Outcome:
    errors: dict
    reference: dict
    trials: dict
    agree: int = 0
    compared: int = 0
    misses: list = None
    off_track: int = 0


def evaluate(replay, history, float_history=None):
    seq = replay.seq
    errors = {name: 0 for name in WINDOWS}
    reference = {name: 0 for name in WINDOWS}
    trials = {name: 0 for name in WINDOWS}
    misses = []
    off_track = 0
    agree = compared = 0
    for position, state in enumerate(history):
        readout = state.frame_num - TRACKING_FRAMES
        if float_history is not None and readout >= 0:
            for exact, flt in zip(state.tracks, float_history[position].tracks):
                if exact.discriminated:
                    compared += 1
                    agree += int(exact.bright == flt.bright)
        window = next((name for name, (a, b) in WINDOWS.items() if a <= readout < b), None)
        if window is None:
            continue
        truth = replay.truths[state.frame_num]
        for t, track in enumerate(state.tracks):
            if not track.discriminated:
                continue
            distances = np.hypot(truth.x - track.centre[0], truth.y - track.centre[1])
            ion = int(np.argmin(distances))
            if distances[ion] > 1.5:
                off_track += 1
            bright_mean, dark_mean = replay.true_means(state.frame_num, track.centre, ion)
            count = track.count / 16.0
            truly = bool(seq.states[readout, ion])
            wrong = bool(track.bright) != truly
            reference_wrong = bool(count >= reference_threshold(bright_mean, dark_mean)) != truly
            trials[window] += 1
            errors[window] += int(wrong)
            reference[window] += int(reference_wrong)
            if wrong:
                misses.append((seq.index, state.frame_num, t, ion, int(truly), round(count, 1),
                               round(track.threshold / 16.0, 2),
                               round(reference_threshold(bright_mean, dark_mean), 2), int(reference_wrong)))
    return Outcome(errors, reference, trials, agree, compared, misses, off_track)


def summarize(outcomes):
    totals = {}
    for name in WINDOWS:
        trials = sum(o.trials[name] for o in outcomes)
        errors = sum(o.errors[name] for o in outcomes)
        reference = sum(o.reference[name] for o in outcomes)
        rate = errors / trials if trials else float("nan")
        reference_rate = reference / trials if trials else float("nan")
        limit = RATIO * reference_rate + ALLOWANCE
        totals[name] = {"trials": trials, "errors": errors, "reference_errors": reference, "rate": rate,
                        "reference_rate": reference_rate, "limit": limit, "met": trials > 0 and rate <= limit}
    return totals


def describe(seq):
    return (f"sequence {seq.index}: width {seq.sigma:.2f}, bright {seq.bright:.0f} photons, dark {seq.dark:.2f}, "
            f"background {seq.background:.2f}, aperture {seq.aperture}, levels off by "
            f"{seq.level_error[0]:+.2f} and {seq.level_error[1]:+.2f}")


def tune(replays, log):
    """Rank the register choices of GRID by their worse margin to the target."""
    ranked = []
    for values in itertools.product(*GRID.values()):
        choice = dict(zip(GRID.keys(), values))
        if choice["band_low"] > choice["band_high"]:
            continue
        outcomes = []
        for replay in replays:
            params = state_params(replay.seq, replay.truths[TRACKING_FRAMES], choice)
            outcomes.append(evaluate(replay, rerun(replay, params, True)))
        totals = summarize(outcomes)
        margin = min(t["limit"] - t["rate"] for t in totals.values())
        ranked.append((margin, choice, totals))
        log(f"  w {choice['weight']:#04x} k {choice['rate']} band {choice['band_low']:.2f}-{choice['band_high']:.2f}: "
            + ", ".join(f"{name} {t['rate']:.4f} (limit {t['limit']:.4f})" for name, t in totals.items()))
    ranked.sort(key=lambda item: -item[0])
    return ranked


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sequences", type=int, default=60)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "state_study"))
    parser.add_argument("--tune", action="store_true", help="rank the register choices of the grid first")
    parser.add_argument("--reset-values", action="store_true",
                        help="program the reset values of STATE_WEIGHT, STATE_RATE and STATE_BAND instead")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    started = time.time()

    def log(message):
        print(message, flush=True)

    log(f"state study on the reference model alone (no RTL): {args.sequences} sequences of {IONS} ions, "
        f"seed {args.seed}, {TRACKING_FRAMES} tracking and {READOUT_FRAMES} readout frames, background doubled "
        f"from readout frame {STEP}")
    choice = dict(DEFAULTS)
    if args.reset_values:
        choice.update(RESET_VALUES)
    replays, outcomes = [], []
    for index in range(args.sequences):
        seq, rng = draw_sequence(index, args.seed)
        replay, params = simulate(seq, rng, choice)
        replays.append(replay)
        float_history = rerun(replay, params, False)
        outcome = evaluate(replay, replay.history, float_history)
        outcomes.append(outcome)
        log(describe(seq) + ": " + ", ".join(
            f"{name} {outcome.errors[name]}/{outcome.trials[name]} (reference {outcome.reference[name]})"
            for name in WINDOWS) + f", float64 agreement {outcome.agree}/{outcome.compared}"
            + (f", {outcome.off_track} apertures off their ion" if outcome.off_track else ""))

    totals = summarize(outcomes)
    agree = sum(o.agree for o in outcomes)
    compared = sum(o.compared for o in outcomes)
    agreement = agree / compared if compared else float("nan")
    off_track = sum(o.off_track for o in outcomes)
    misses = [miss for o in outcomes for miss in o.misses]
    with open(os.path.join(args.out, "misses.txt"), "w") as handle:
        handle.write("sequence frame track ion truth count_pe threshold_pe reference_threshold_pe reference_wrong\n")
        for miss in misses:
            handle.write(" ".join(str(v) for v in miss) + "\n")

    if choice.get("band") is not None:
        band = f"band {choice['band'][0]:#06x} to {choice['band'][1]:#06x} (reset values)"
    else:
        band = f"band {choice['band_low']} to {choice['band_high']} of the expected separation"
    log(f"registers: w {choice['weight']:#04x}, k {choice['rate']}, {band}, aperture 5 below width 1.6 and 7 from it")
    passed = True
    for name, t in totals.items():
        verdict = "met" if t["met"] else "MISSED"
        passed &= t["met"]
        log(f"{name} (readout frames {WINDOWS[name][0]} to {WINDOWS[name][1] - 1}): {t['errors']} of {t['trials']} "
            f"ion-frames misread, rate {100 * t['rate']:.3f}%, true-mean threshold {100 * t['reference_rate']:.3f}%, "
            f"limit {100 * t['limit']:.3f}%: {verdict}")
    float_met = compared > 0 and agreement >= AGREEMENT
    passed &= float_met
    log(f"bit-exact and float64 state bits agree on {agree} of {compared} ion-frames ({100 * agreement:.3f}%, "
        f"target {100 * AGREEMENT:.1f}%): {'met' if float_met else 'MISSED'}")
    if off_track:
        log(f"{off_track} discriminated ion-frames had their aperture more than 1.5 pixels from every ion")
    log(f"{len(misses)} misread ion-frames listed in {os.path.join(args.out, 'misses.txt')}")
    for miss in misses[:20]:
        log("  miss: sequence %d frame %d track %d ion %d truth %d count %.1f threshold %.2f reference %.2f "
            "reference wrong %d" % miss)

    if args.tune:
        log("register choices of the grid on the same sequences, best first:")
        ranked = tune(replays, log)
        for margin, best, _ in ranked[:5]:
            log(f"  margin {100 * margin:+.3f} points: {best}")

    summary = {"sequences": args.sequences, "seed": args.seed, "registers": choice, "windows": totals,
               "float_agreement": agreement, "float_compared": compared, "off_track": off_track,
               "misses": len(misses), "seconds": round(time.time() - started, 1), "passed": bool(passed)}
    with open(os.path.join(args.out, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=2)
    log(f"{'PASS' if passed else 'FAIL'} in {time.time() - started:.0f} s, summary in {args.out}/summary.json")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
