"""Float64 model of the template matcher."""

from dataclasses import dataclass, field

import numpy as np

SEARCH = 3
OFFSETS = 2 * SEARCH + 1
MAX_IONS = 64
MAX_SPECIES = 4
SCORE_ONE = 32768
SCORE_ABSENT = -32768
FLAG_HIGH = 32767
FLAG_LOW = -32768


@dataclass
class MatchConfig:
    """The parts of a frame's configuration that the matcher reads."""

    species_count: int = 1
    tmpl_size: tuple = (9, 9, 9, 9)

    def species(self):
        """Species count as used: 0 counts as 1 and above 4 as 4."""
        return min(max(int(self.species_count), 1), MAX_SPECIES)

    def size(self, species):
        """Template size as used: 9 from 9 up, 7 for 7 and 8, else 5."""
        value = int(self.tmpl_size[species])
        return 9 if value >= 9 else 7 if value >= 7 else 5


@dataclass
class Placement:
    offset: tuple
    score: float
    valid: int


@dataclass
class SpeciesResult:
    best: Placement = None
    placements: list = field(default_factory=list)


@dataclass
class Candidate:
    x: int
    y: int
    peak: int
    background: int
    species: list = field(default_factory=list)
    best_species: int = None
    best_score: float = -1.0
    runner_up: float = -1.0
    accepted: bool = False
    ion: "Ion" = None


@dataclass
class Ion:
    species: int
    scores: list
    best_score: int
    margin: int
    x: int
    y: int
    amplitude: int
    background: int
    rows: list
    score_float: float
    candidate: int


def as_codes(codes):
    """Signed stored codes as int64, from int16 codes or their uint16 bit patterns."""
    values = np.asarray(codes)
    if values.dtype == np.uint16:
        values = values.view(np.int16)
    values = values.astype(np.int64)
    return ((values + 32768) & 0xFFFF) - 32768


def flagged(codes):
    return (codes == FLAG_HIGH) | (codes == FLAG_LOW)


def to_q15(score):
    """Nearest Q1.15 code of a score, saturated to the signed 16-bit range."""
    return int(min(max(round(score * SCORE_ONE), -32768), 32767))


def placement_sums(codes, cx, cy, template):
    """Masked sums of every placement of one template around a candidate.

    Returns a dict of 7 x 7 arrays indexed [dy + 3, dx + 3]: n (valid
    pixels), st, stt (template), si, sii (image), sti (cross term) and
    inside (the placement centre lies in the frame window)."""
    codes = as_codes(codes)
    height, width = codes.shape
    template = np.asarray(template, dtype=np.int64)
    size = template.shape[0]
    half = size // 2
    span = size + 2 * SEARCH

    # Window of the candidate with its validity mask
    rows = np.arange(cy - SEARCH - half, cy - SEARCH - half + span)
    cols = np.arange(cx - SEARCH - half, cx - SEARCH - half + span)
    inside_rows = (rows >= 0) & (rows < height)
    inside_cols = (cols >= 0) & (cols < width)
    image = np.zeros((span, span), dtype=np.int64)
    mask = np.zeros((span, span), dtype=np.int64)
    for r, y in enumerate(rows):
        if not inside_rows[r]:
            continue
        for c, x in enumerate(cols):
            if inside_cols[c] and not flagged(codes[y, x]):
                image[r, c] = codes[y, x]
                mask[r, c] = 1

    # Sums of every placement
    windows = np.lib.stride_tricks.sliding_window_view
    image_w = windows(image, (size, size))
    mask_w = windows(mask, (size, size))
    sums = {
        "n": mask_w.sum(axis=(2, 3)),
        "st": np.einsum("abij,ij->ab", mask_w, template),
        "stt": np.einsum("abij,ij->ab", mask_w, template * template),
        "si": (image_w * mask_w).sum(axis=(2, 3)),
        "sii": (image_w * image_w * mask_w).sum(axis=(2, 3)),
        "sti": np.einsum("abij,ij->ab", image_w * mask_w, template),
    }
    offsets = np.arange(-SEARCH, SEARCH + 1)
    centre_y = (cy + offsets)[:, None]
    centre_x = (cx + offsets)[None, :]
    sums["inside"] = (centre_y >= 0) & (centre_y < height) & (centre_x >= 0) & (centre_x < width)
    return sums


def ncc(sums):
    """Masked normalized cross-correlation from the placement sums, -1.0 to 1.0.

    The terms are exact integers, so a placement without variance in its
    template or image part scores exactly 0."""
    n = sums["n"]
    num = n * sums["sti"] - sums["st"] * sums["si"]
    var_t = n * sums["stt"] - sums["st"] * sums["st"]
    var_i = n * sums["sii"] - sums["si"] * sums["si"]
    scored = (var_t > 0) & (var_i > 0)
    with np.errstate(divide="ignore", invalid="ignore"):
        score = num / (np.sqrt(var_t.astype(np.float64)) * np.sqrt(var_i.astype(np.float64)))
    return np.clip(np.where(scored, score, 0.0), -1.0, 1.0)


def allowed_placements(candidates, index, height, width):
    """Offsets a candidate may choose: centre in the window and nearer to it than to others.

    Distance is the Chebyshev distance in whole pixels. On equal distance
    the earlier candidate in raster order keeps the placement."""
    cx, cy = candidates[index][0], candidates[index][1]
    allowed = np.zeros((OFFSETS, OFFSETS), dtype=bool)
    reach = 2 * SEARCH + 1
    near = [other for other, cand in enumerate(candidates)
            if other != index and abs(cand[0] - cx) <= reach and abs(cand[1] - cy) <= reach]
    for dy in range(-SEARCH, SEARCH + 1):
        for dx in range(-SEARCH, SEARCH + 1):
            px, py = cx + dx, cy + dy
            if not (0 <= px < width and 0 <= py < height):
                continue
            own = max(abs(dx), abs(dy))
            ok = True
            for other in near:
                cand = candidates[other]
                d = max(abs(px - cand[0]), abs(py - cand[1]))
                if d < own or (d == own and other < index):
                    ok = False
                    break
            allowed[dy + SEARCH, dx + SEARCH] = ok
    return allowed


def best_placement(score, allowed):
    """Highest score among the allowed placements; ties go to the first in raster order."""
    best = None
    for dy in range(-SEARCH, SEARCH + 1):
        for dx in range(-SEARCH, SEARCH + 1):
            if not allowed[dy + SEARCH, dx + SEARCH]:
                continue
            value = float(score[dy + SEARCH, dx + SEARCH])
            if best is None or value > best[1]:
                best = ((dx, dy), value)
    return best


def fit_rows(codes, x, y, size):
    """Fit-window rows of an ion: (valid bits, pixels) per row, nine columns each."""
    codes = as_codes(codes)
    height, width = codes.shape
    half = size // 2
    rows = []
    for r in range(size):
        fy = y - half + r
        valid = [0] * 9
        pix = [0] * 9
        for c in range(size):
            fx = x - half + c
            if 0 <= fy < height and 0 <= fx < width and not flagged(codes[fy, fx]):
                valid[c] = 1
                pix[c] = int(codes[fy, fx])
        rows.append((valid, pix))
    return rows


def sat16(value):
    return int(min(max(value, -32768), 32767))


def match_candidate(codes, candidates, index, templates, cfg):
    """Scores of one candidate against every loaded species."""
    codes = as_codes(codes)
    height, width = codes.shape
    cx, cy, peak, background = candidates[index][:4]
    result = Candidate(cx, cy, peak, background)
    allowed = allowed_placements(candidates, index, height, width)
    for s in range(cfg.species()):
        size = cfg.size(s)
        template = np.asarray(templates[s], dtype=np.int64)[:size, :size]
        sums = placement_sums(codes, cx, cy, template)
        score = ncc(sums)
        species = SpeciesResult()
        offset, value = best_placement(score, allowed & sums["inside"])
        species.best = Placement(offset, value, int(sums["n"][offset[1] + SEARCH,
                                                                offset[0] + SEARCH]))
        species.placements = score
        result.species.append(species)

    # Best species, lowest index on a tie
    bests = [sp.best.score for sp in result.species]
    result.best_species = int(np.argmax(bests))
    result.best_score = bests[result.best_species]
    others = [b for s, b in enumerate(bests) if s != result.best_species]
    result.runner_up = max(others) if others else -1.0
    return result


def make_ion(codes, cand, index, cfg):
    codes = as_codes(codes)
    best = cand.species[cand.best_species].best
    x = cand.x + best.offset[0]
    y = cand.y + best.offset[1]
    scores = [to_q15(sp.best.score) for sp in cand.species]
    scores += [SCORE_ABSENT] * (MAX_SPECIES - len(scores))
    best_q = scores[cand.best_species]
    others = [q for s, q in enumerate(scores[:cfg.species()]) if s != cand.best_species]
    runner_q = max(others) if others else -SCORE_ONE
    margin = min(best_q - runner_q, 0x7FFF)
    centre = int(codes[y, x])
    amplitude = 0 if flagged(centre) else sat16(centre - cand.background)
    size = cfg.size(cand.best_species)
    return Ion(species=cand.best_species, scores=scores, best_score=best_q, margin=margin, x=x,
               y=y, amplitude=amplitude, background=cand.background,
               rows=fit_rows(codes, x, y, size), score_float=cand.best_score, candidate=index)


def match_frame(codes, candidates, templates, cfg, threshold):
    """Match every candidate of a frame.

    codes       frame window as stored codes (height x width)
    candidates  (x, y, peak, background) in raster order
    templates   per species a 9 x 9 (or larger) array of coefficients
    cfg         MatchConfig
    threshold   MATCH_THRESHOLD as a signed Q1.15 integer

    Returns (results, ions, overflow): a Candidate per candidate, the
    accepted ions (at most 64, each with its fit-window rows) and whether
    more than 64 were accepted."""
    results = []
    ions = []
    accepted = 0
    for index in range(len(candidates)):
        cand = match_candidate(codes, candidates, index, templates, cfg)
        cand.accepted = to_q15(cand.best_score) >= threshold
        if cand.accepted:
            accepted += 1
            if accepted <= MAX_IONS:
                cand.ion = make_ion(codes, cand, index, cfg)
                ions.append(cand.ion)
        results.append(cand)
    return results, ions, accepted > MAX_IONS


def gaussian_template(size, sigma, scale=8192):
    """Integer Gaussian spot template of a given width."""
    half = size // 2
    axis = np.arange(size) - half
    spot = np.exp(-(axis[:, None] ** 2 + axis[None, :] ** 2) / (2.0 * sigma * sigma))
    table = np.zeros((9, 9), dtype=np.int64)
    table[:size, :size] = np.rint(spot * scale).astype(np.int64)
    return table
