"""Reference model of the detector arithmetic, written from the user guide."""

import numpy as np

RECIPROCAL = {3: 7282, 5: 2621, 7: 1337, 9: 809, 11: 542, 13: 388, 15: 291}
MAX_CANDS = 128


def effective_box_width(value):
    """Box width used for a register value."""
    if value > 15:
        return 15
    if value < 3:
        return 3
    return value if value % 2 else value - 1


def sat16(values):
    return np.clip(values, -32768, 32767)


def background(pix, box_width):
    """Box background bg(x, y) with replicated edges."""
    height, width = pix.shape
    size = effective_box_width(box_width)
    radius = (size - 1) // 2
    padded = np.pad(pix, radius, mode="edge")
    total = np.zeros((height, width), dtype=np.int64)
    for dy in range(size):
        for dx in range(size):
            total += padded[dy:dy + height, dx:dx + width]
    return sat16((total * RECIPROCAL[size] + 32768) >> 16)


def filtered(diff, taps):
    """Separable 7-tap Gaussian: horizontal pass h, then vertical pass f."""
    height, width = diff.shape
    weights = [int(taps[abs(k)]) for k in range(-3, 4)]
    wide = np.pad(diff, ((0, 0), (3, 3)), mode="edge")
    horiz = np.zeros((height, width), dtype=np.int64)
    for k in range(7):
        horiz += weights[k] * wide[:, k:k + width]
    horiz = (horiz + 128) >> 8
    tall = np.pad(horiz, ((3, 3), (0, 0)), mode="edge")
    peak = np.zeros((height, width), dtype=np.int64)
    for k in range(7):
        peak += weights[k] * tall[k:k + height, :]
    return (peak + 128) >> 8


def detect(pix, box_width, taps, threshold):
    """Candidates (x, y, peak, background) in raster order and the overflow flag."""
    pix = np.asarray(pix, dtype=np.int64)
    height, width = pix.shape
    bg = background(pix, box_width)
    diff = sat16(pix - bg)
    peak = filtered(diff, taps)
    cands = []
    ys, xs = np.nonzero(peak > threshold)
    for y, x in zip(ys.tolist(), xs.tolist()):
        value = peak[y, x]
        keep = True
        for ny in (y - 1, y, y + 1):
            for nx in (x - 1, x, x + 1):
                if (ny, nx) == (y, x) or not (0 <= ny < height and 0 <= nx < width):
                    continue
                before = ny < y or (ny == y and nx < x)
                if before and not value > peak[ny, nx]:
                    keep = False
                if not before and not value >= peak[ny, nx]:
                    keep = False
        if keep:
            cands.append((x, y, int(value), int(bg[y, x])))
    return cands[:MAX_CANDS], len(cands) > MAX_CANDS


def spot_frame(rng, width, height, spots, sky=50.0, scale=16):
    """Poisson sky plus Gaussian spots (x, y, sigma, amplitude), as signed 16-bit pixels."""
    ys, xs = np.mgrid[0:height, 0:width]
    image = rng.poisson(sky, size=(height, width)).astype(np.float64) * scale
    for x, y, sigma, amplitude in spots:
        image += amplitude * np.exp(-((xs - x) ** 2 + (ys - y) ** 2) / (2.0 * sigma ** 2))
    return np.clip(np.rint(image), -32768, 32767).astype(np.int64)


def random_spots(rng, width, height, count, margin=0.0, amplitude=(4000, 20000)):
    spots = []
    for _ in range(count):
        spots.append((rng.uniform(margin, width - 1 - margin), rng.uniform(margin, height - 1 - margin),
                      rng.uniform(1.2, 2.0), rng.uniform(*amplitude)))
    return spots
