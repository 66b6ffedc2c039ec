# Rotating mode in float64, fed the bit-exact track table's own state

import math
from dataclasses import dataclass, field

import rot_arith

ANGLE_UNIT = 2.0 * math.pi / rot_arith.TURN
TOLERANCE_PX = 1.0 / 256
DELTA_FRACTION = 0.999
POSITION_LIMIT = (1 << 19) - 1


def radians(angle):
    """A binary angle (2^24 a turn) in radians, signed."""
    return rot_arith.signed24(angle) * ANGLE_UNIT


def wrap_pi(angle):
    """An angle in radians folded into [-pi, pi)."""
    return (angle + math.pi) % (2.0 * math.pi) - math.pi


def turned(angle, x, y):
    """(x, y) turned by angle radians."""
    cos, sin = math.cos(angle), math.sin(angle)
    return cos * x - sin * y, sin * x + cos * y


@dataclass
class FloatFrame:
    """One rotating-mode frame redone in float64 from the design's own inputs, in pixels and radians.

    lab holds the turned predictions in window pixels per site, fine the
    same relative to the centre, turned the turned-back ions per ion (empty
    where the design turned none back). delta and rms_radius are None when
    the design formed no angle estimate."""
    lab: list = field(default_factory=list)
    fine: list = field(default_factory=list)
    turned: list = field(default_factory=list)
    delta: float = None
    rms_radius: float = None


def float_frame(rotation):
    """Float64 values of a frame from a RotationFrame of the bit-exact model.

    The inputs are the design's: the predictions sat20(pos + vel) of the
    tracks it held, theta_p, the assignment, the ions relative to the
    centre and the final theta."""
    result = FloatFrame()
    ox, oy = rotation.offset[0] / 256.0, rotation.offset[1] / 256.0
    theta_p = rotation.theta_p * ANGLE_UNIT
    for px, py in rotation.predictions:
        tx, ty = turned(theta_p, px / 256.0, py / 256.0)
        result.fine.append((tx, ty))
        result.lab.append((tx + ox, ty + oy))

    # Fit the least-squares angle over the matched sites
    if rotation.accepted or rotation.rejected:
        cross = dot = square = 0.0
        count = 0
        for i, j in enumerate(rotation.match):
            if j is None:
                continue
            qx, qy = result.fine[i]
            mx, my = rotation.relative[j][0] / 256.0, rotation.relative[j][1] / 256.0
            cross += qx * my - qy * mx
            dot += qx * mx + qy * my
            square += qx * qx + qy * qy
            count += 1
        result.delta = math.atan2(cross, dot)
        result.rms_radius = math.sqrt(square / count)

    # Turn the ions back by the final angle
    if rotation.turned:
        theta = rotation.theta * ANGLE_UNIT
        result.turned = [turned(-theta, mx / 256.0, my / 256.0) for mx, my in rotation.relative]
    return result


@dataclass
class FrameCheck:
    """Differences between the design and float64 on one frame, in pixels.

    delta_px is |delta - delta_float| times the RMS radius (None when no
    angle was formed). prediction_px and ion_px are the largest per-axis
    differences of the turned predictions and the turned-back ions.
    saturated counts the values the design clamped at the track format's
    range, which are left out."""
    frame_num: int
    delta_px: float = None
    prediction_px: float = 0.0
    ion_px: float = 0.0
    saturated: int = 0


def _axis_error(design, reference, offset=(0.0, 0.0)):
    """Largest per-axis difference, and whether the design value sits at the format's limit."""
    worst = 0.0
    for value, want, base in zip(design, reference, offset):
        if abs(value) >= POSITION_LIMIT:
            return None
        worst = max(worst, abs(value / 256.0 - want - base))
    return worst


def check_frame(frame_num, rotation):
    """Compare one RotationFrame of the bit-exact model with float64."""
    reference = float_frame(rotation)
    check = FrameCheck(frame_num=frame_num)
    if reference.delta is not None:
        error = wrap_pi(radians(rotation.delta) - reference.delta)
        check.delta_px = abs(error) * reference.rms_radius
    for design, want in zip(rotation.lab, reference.lab):
        error = _axis_error(design, want)
        if error is None:
            check.saturated += 1
            continue
        check.prediction_px = max(check.prediction_px, error)
    for design, want in zip(rotation.turned, reference.turned):
        error = _axis_error(design, want)
        if error is None:
            check.saturated += 1
            continue
        check.ion_px = max(check.ion_px, error)
    return check


class Checker:
    """Collects the frame checks of a run and judges them.

    The angle must lie within TOLERANCE_PX (times the RMS radius) on at
    least DELTA_FRACTION of the frames that form one, and every turned
    prediction and turned-back ion within TOLERANCE_PX on every axis."""

    def __init__(self):
        self.checks = []

    def add(self, frame_num, rotation):
        if rotation is None:
            return None
        check = check_frame(frame_num, rotation)
        self.checks.append(check)
        return check

    def summary(self):
        angles = [c.delta_px for c in self.checks if c.delta_px is not None]
        within = sum(1 for value in angles if value <= TOLERANCE_PX)
        return {
            "frames": len(self.checks),
            "angle_frames": len(angles),
            "angle_within": within,
            "angle_fraction": within / len(angles) if angles else None,
            "angle_worst_px": max(angles, default=0.0),
            "prediction_worst_px": max((c.prediction_px for c in self.checks), default=0.0),
            "ion_worst_px": max((c.ion_px for c in self.checks), default=0.0),
            "saturated": sum(c.saturated for c in self.checks),
        }

    def failures(self):
        """Messages for every rule broken, empty when the run passes."""
        summary = self.summary()
        messages = []
        if not summary["angle_frames"]:
            messages.append("no frame formed an angle estimate")
        elif summary["angle_fraction"] < DELTA_FRACTION:
            messages.append(f"angle within {TOLERANCE_PX:.6f} px on {summary['angle_within']} of "
                            f"{summary['angle_frames']} frames")
        for check in self.checks:
            if check.prediction_px > TOLERANCE_PX:
                messages.append(f"frame {check.frame_num}: turned prediction off by "
                                f"{check.prediction_px:.6f} px")
            if check.ion_px > TOLERANCE_PX:
                messages.append(f"frame {check.frame_num}: turned-back ion off by {check.ion_px:.6f} px")
        return messages


# The whole rotating mode in float64, free running

@dataclass
class FloatTrack:
    x: float
    y: float
    vx: float = 0.0
    vy: float = 0.0
    coast: int = 0
    species: int = 0


@dataclass
class FloatResult:
    """One frame of FloatTracker: status bits as pxt_model's ROT_*, angles in radians."""
    status: int
    theta: float
    omega: float
    theta_p: float = 0.0
    k: int = 0
    n: int = 0
    delta: float = 0.0
    residual: float = 0.0
    match: list = field(default_factory=list)


class FloatTracker:
    """The track table of rotating mode in float64, with no rounding anywhere.

    process(frame_num, config, params, ions) takes the same TrackConfig,
    TrackParams and ions as pxt_model.Tracker and returns a FloatResult.
    Costs are formed from the float64 distances in the design's cost units,
    so that gates and skip costs mean the same, and the 2D solve is the
    design's. The search, the micromotion averages and the record are not
    modelled."""

    def __init__(self):
        self.tracks = []
        self.theta = 0.0
        self.omega = 0.0
        self.last_frame = 0
        self.rejects = 0
        self.locked = False
        self.lost = False
        self.previous_key = None
        self.previous_step = None

    def process(self, frame_num, config, params, ions):
        import pxt_model

        rotation = params.rotation
        ions = sorted(ions[:pxt_model.MAX_IONS], key=lambda ion: ion.x)
        offset = (config.rot_center_x / 256.0 - config.x0, config.rot_center_y / 256.0 - config.y0)
        relative = [(ion.x / 256.0 - offset[0], ion.y / 256.0 - offset[1]) for ion in ions]
        step = radians(config.rot_step)
        key = (config.mode, config.ion_count)
        cleared = key != self.previous_key or self.lost
        step_changed = rot_arith.wrap24(config.rot_step) != self.previous_step
        self.previous_key = key
        self.previous_step = rot_arith.wrap24(config.rot_step)
        if cleared:
            self.tracks = []
            self.lost = False
            self.theta, self.omega = 0.0, step
            self.rejects, self.locked = 0, False
            self.last_frame = frame_num
            for (mx, my), ion in zip(relative, ions[:config.ion_count]):
                self.tracks.append(FloatTrack(x=mx, y=my, species=ion.species))
            return FloatResult(status=pxt_model.ROT_ACQUIRED, theta=0.0, omega=self.omega)

        # Step and predict
        if step_changed:
            self.omega = step
        k = (frame_num - self.last_frame) & 0xFFFFFFFF
        self.last_frame = frame_num
        theta_p = self.theta + k * self.omega
        predictions = [(t.x + t.vx, t.y + t.vy) for t in self.tracks]
        fine = [turned(theta_p, px, py) for px, py in predictions]
        costs = []
        for i, (qx, qy) in enumerate(fine):
            row = []
            for ion in ions:
                dx = ion.x / 256.0 - qx - offset[0]
                dy = ion.y / 256.0 - qy - offset[1]
                cost = min(int(math.floor((dx * dx + dy * dy) * 16)), 0xFFFE)
                row.append(pxt_model.COST_FORBIDDEN if cost > params.gates[i] else cost)
            costs.append(row)
        match, _ = pxt_model.km_assign(costs, params.skip_site, params.skip_ion, len(ions))

        # Form the sums and apply the lock rule
        n = 0
        cross = dot = square_q = square_m = 0.0
        for i, j in enumerate(match):
            if j is None:
                continue
            (qx, qy), (mx, my) = fine[i], relative[j]
            n += 1
            cross += qx * my - qy * mx
            dot += qx * mx + qy * my
            square_q += qx * qx + qy * qy
            square_m += mx * mx + my * my
        result = FloatResult(status=0, theta=theta_p, omega=self.omega, theta_p=theta_p, k=k, n=n,
                             match=list(match))
        self.theta = theta_p
        if n < rotation.min_tracks or 2 * n < len(self.tracks):
            result.status = pxt_model.ROT_COASTED
        else:
            result.delta = math.atan2(cross, dot)
            result.residual = max(0.0, square_q + square_m - 2.0 * math.hypot(cross, dot))
            limit = rotation.limit * ANGLE_UNIT
            if abs(result.delta) <= limit and result.residual <= rotation.residual / 256.0 * n:
                result.status = pxt_model.ROT_ACCEPTED
                self.theta = theta_p + result.delta
                self.omega += rotation.gain / 256.0 * result.delta
                self.rejects = 0
                if not self.locked:
                    self.locked = True
                    result.status |= pxt_model.ROT_LOCKED
            else:
                result.status = pxt_model.ROT_REJECTED
                self.rejects = min(self.rejects + 1, pxt_model.ROT_REJECTS_MAX)
                if self.rejects >= rotation.coast:
                    self.rejects = 0
                    self.lost = True
                    result.status |= pxt_model.ROT_LOST
                return self._finish(result)

        # Update in the rotating frame
        back = [turned(-self.theta, mx, my) for mx, my in relative]
        alpha, beta = params.alpha / 256.0, params.beta / 256.0
        survivors = []
        used = set()
        for track, (px, py), j in zip(self.tracks, predictions, match):
            if j is not None:
                used.add(j)
                rx, ry = back[j][0] - px, back[j][1] - py
                track.x, track.y = px + alpha * rx, py + alpha * ry
                track.vx, track.vy = track.vx + beta * rx, track.vy + beta * ry
                track.coast = 0
                track.species = ions[j].species
                survivors.append(track)
                continue
            track.x, track.y, track.vx, track.vy = px, py, 0.0, 0.0
            track.coast = min(track.coast + 1, 255)
            if track.coast <= params.limit_of(track.species):
                survivors.append(track)
        fresh = []
        for j, ion in enumerate(ions):
            if j not in used and len(survivors) + len(fresh) < config.ion_count:
                fresh.append(FloatTrack(x=back[j][0], y=back[j][1], species=ion.species))
        merged = []
        a = b = 0
        while a < len(survivors) or b < len(fresh):
            if b >= len(fresh) or (a < len(survivors) and survivors[a].x <= fresh[b].x):
                merged.append(survivors[a])
                a += 1
            else:
                merged.append(fresh[b])
                b += 1
        self.tracks = merged
        return self._finish(result)

    def _finish(self, result):
        result.theta, result.omega = self.theta, self.omega
        return result
