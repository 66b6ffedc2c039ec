"""Reciprocal square root of the width rounds"""

from dataclasses import dataclass
from math import isqrt

SQUARE_BITS = 23
RESULT_MAX = (1 << 18) - 1

# Mantissa bounds of the shift lift, Q2.16
LIFT_TWO = 68985
LIFT_THREE = 137970


@dataclass(frozen=True)
class Rsqrt:
    inv: int
    ratio: int
    shift: int


def normalize(square):
    """Exponent e and the Q2.16 mantissa m of a Q9.14 squared width code."""
    top = square.bit_length() - 1 if square else 0
    exponent = top // 2
    mantissa = ((square << 16) >> (2 * exponent)) % (1 << 18)
    return exponent, mantissa


def seed(index):
    """Seed pair (a_j, b_j) of mantissa index j."""
    q = 2 * max(index, 64) + 1
    y = isqrt((1 << 43) // q)
    return (3 * y + 1) // 2, (y ** 3 + (1 << 36)) >> 37


def rsqrt(square):
    exponent, mantissa = normalize(square)
    a, b = seed(mantissa >> 10)
    y = (a - ((mantissa * b) >> 16)) % (1 << 19)

    # Inverse width, saturated for low inputs
    if square == 0 or exponent < 5:
        inv = RESULT_MAX
    else:
        v = y if exponent == 5 else (y + (1 << (exponent - 6))) >> (exponent - 5)
        inv = min(v, RESULT_MAX)

    # Ratio and shift
    lift = 1 if mantissa < LIFT_TWO else 2 if mantissa < LIFT_THREE else 3
    ratio = ((y * y + (1 << (19 - lift))) >> (20 - lift)) % (1 << 18)
    return Rsqrt(inv, ratio, 2 * exponent - 14 + lift)


def square_of(exponent, mantissa):
    """Input code whose normalization gives (e, m); m must be in [2^16, 2^18)."""
    square = (mantissa << (2 * exponent)) >> 16
    assert normalize(square) == (exponent, mantissa), (exponent, mantissa)
    return square
