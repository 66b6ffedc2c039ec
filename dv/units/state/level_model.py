# Level arithmetic of the state discriminator

from dataclasses import dataclass

COUNT_W = 20
WEIGHT_W = 8
RATE_W = 4
BAND_W = 16
COUNT_MAX = (1 << (COUNT_W - 1)) - 1
COUNT_MIN = -(1 << (COUNT_W - 1))


def sat20(value):
    return max(COUNT_MIN, min(COUNT_MAX, value))


@dataclass
class LevelIn:
    count: int
    dark: int
    bright: int
    weight: int
    rate: int
    band_low: int
    band_high: int
    hold: int = 0


@dataclass
class LevelOut:
    bright_state: int
    dark: int
    bright: int


def threshold(dark, bright, weight):
    return dark + ((weight * (bright - dark)) >> 8)


def level_step(item):
    """Classify one count and move the levels, exactly as the Threshold and levels section reads."""
    dark, bright = item.dark, item.bright
    is_bright = item.count >= threshold(dark, bright, item.weight)
    if item.rate == 0 or item.hold:
        return LevelOut(int(is_bright), dark, bright)

    if is_bright:
        bright = bright + ((item.count - bright) >> item.rate)
    else:
        dark = dark + ((item.count - dark) >> item.rate)

    # Clamp the separation by moving the level that did not take the count
    separation = bright - dark
    target = None
    if separation > item.band_high:
        target = item.band_high
    elif separation < item.band_low:
        target = item.band_low
    if target is not None:
        if is_bright:
            dark = bright - target
        else:
            bright = dark + target
    return LevelOut(int(is_bright), sat20(dark), sat20(bright))


# Packed layouts, most significant field first
IN_FIELDS = (("count", COUNT_W, True), ("dark", COUNT_W, True), ("bright", COUNT_W, True),
             ("weight", WEIGHT_W, False), ("rate", RATE_W, False), ("band_low", BAND_W, False),
             ("band_high", BAND_W, False), ("hold", 1, False))
OUT_FIELDS = (("bright_state", 1, False), ("dark", COUNT_W, True), ("bright", COUNT_W, True))
IN_W = sum(width for _, width, _ in IN_FIELDS)
OUT_W = sum(width for _, width, _ in OUT_FIELDS)


def pack_in(item):
    value = 0
    for name, width, _ in IN_FIELDS:
        field = getattr(item, name)
        value = value << width | (field & ((1 << width) - 1))
    return value


def unpack_out(value):
    fields = {}
    for name, width, signed in reversed(OUT_FIELDS):
        field = value & ((1 << width) - 1)
        if signed and field >> (width - 1):
            field -= 1 << width
        fields[name] = field
        value >>= width
    return LevelOut(**fields)
