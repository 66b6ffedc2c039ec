# Rotating-mode arithmetic, bit exact

import math

ITERATIONS = 28
TURN = 1 << 24
HALF_TURN = 1 << 23
QUARTER_TURN = 1 << 22
TRIG_ONE = 1 << 18


def _round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def _gain():
    k = 1.0
    for i in range(ITERATIONS):
        k /= math.sqrt(1 + 2.0 ** (-2 * i))
    return k


ATAN = [_round_away(math.atan(2.0 ** -i) * 2 ** 30 / (2 * math.pi)) for i in range(ITERATIONS)]
GAIN_Q28 = _round_away(_gain() * 2 ** 28)
GAIN_Q32 = _round_away(_gain() * 2 ** 32)


def wrap24(value):
    return value & (TURN - 1)


def signed24(value):
    value = wrap24(value)
    return value - TURN if value >= HALF_TURN else value


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def sat20(value):
    return sat(value, 20)


def round8(turned):
    return (turned + (1 << 17)) >> 18


def round16(turned):
    return (turned + (1 << 9)) >> 10


def sincos(angle):
    """Sine and cosine of a binary angle, signed Q1.18."""
    angle = signed24(angle)
    fold = angle >= QUARTER_TURN or angle < -QUARTER_TURN
    rest = signed24(angle - HALF_TURN) if fold else angle
    if rest == 0:
        sin, cos = 0, TRIG_ONE
    else:
        x, y, z = GAIN_Q28, 0, rest << 6
        for i in range(ITERATIONS):
            if z >= 0:
                x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
            else:
                x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        cos = (x + (1 << 9)) >> 10
        sin = (y + (1 << 9)) >> 10
    if fold:
        sin, cos = -sin, -cos
    return sin, cos


def vector(x_in, y_in):
    """Angle (signed binary) and magnitude of the vector (x_in, y_in)."""
    if x_in == 0 and y_in == 0:
        return 0, 0
    shift = max(abs(x_in), abs(y_in)).bit_length() - 30
    if shift >= 0:
        x, y = x_in >> shift, y_in >> shift
    else:
        x, y = x_in << -shift, y_in << -shift
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 29
    for i in range(ITERATIONS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    angle = signed24((z + (1 << 5)) >> 6)
    scaled = (x * GAIN_Q32 + (1 << 31)) >> 32
    magnitude = scaled << shift if shift >= 0 else scaled >> -shift
    return angle, magnitude


def turn(sin, cos, x, y, back=False):
    """Exact turn of a Q.8 vector, Q.26 per axis."""
    if back:
        return cos * x + sin * y, -sin * x + cos * y
    return cos * x - sin * y, sin * x + cos * y


def residual(q2, m2, magnitude):
    """Squared misfit after the least-squares rotation, Q.8 px^2."""
    return max(0, q2 + (m2 << 16) - (magnitude << 9)) >> 24
