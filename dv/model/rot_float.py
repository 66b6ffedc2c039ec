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

    # Least-squares angle over the matched sites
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
