# Pyroxenite-ICT reference model

from collections import Counter
from dataclasses import dataclass, field

import numpy as np

import cal_model
import rot_arith
import state_model

MASK32 = 0xFFFFFFFF

# Register addresses
ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
SH_MODE = 0x040
SH_TMPL = 0x044
SH_PSF = 0x048
SH_WIN_ORIGIN = 0x04C
SH_WIN_SIZE = 0x050
SH_ROT_CENTER_X = 0x054
SH_ROT_CENTER_Y = 0x058
SH_ROT_STEP = 0x05C
ACT_MODE = 0x060
ACT_TMPL = 0x064
ACT_PSF = 0x068
ACT_WIN_ORIGIN = 0x06C
ACT_WIN_SIZE = 0x070
ACT_ROT_CENTER_X = 0x074
ACT_ROT_CENTER_Y = 0x078
ACT_ROT_STEP = 0x07C
CAL_CTRL = 0x080
CAL_OFFSET = 0x084
CAL_GAIN = 0x088
DET_BOX = 0x08C
DET_TAPS = 0x090
DET_THRESHOLD = 0x094
MATCH_THRESHOLD = 0x098
TRACK_GAIN = 0x09C
TRACK_COAST = 0x0A0
ASSIGN_SKIP = 0x0A4
ACQUIRE = 0x0A8
REORDER = 0x0AC
FIT_CONVERGE = 0x0B0
CAL_OFFSET_BASE = 0x0E0
CAL_GAIN_BASE = 0x0E4
CAL_STRIDE = 0x0E8
CAL_BAD_BASE = 0x0EC
CAL_BAD_COUNT = 0x0F0
RING_BASE = 0x0C0
RING_SLOTS = 0x0C4
RING_HEAD = 0x0C8
RING_TAIL = 0x0CC
STATE_ENABLE = state_model.STATE_ENABLE
STATE_APERTURE = state_model.STATE_APERTURE
STATE_WEIGHT = state_model.STATE_WEIGHT
STATE_RATE = state_model.STATE_RATE
STATE_DARK_BASE = state_model.STATE_DARK_BASE
STATE_BRIGHT_BASE = state_model.STATE_BRIGHT_BASE
STATE_BAND_BASE = state_model.STATE_BAND_BASE
MOTION_BASE_BASE = 0x1C0
MOTION_CTRL = 0x1D0
MOTION_RATE = 0x1D4
MOTION_CONVERGE = 0x1D8
MOTION_LIMIT_BASE = 0x1E0
ROT_GAIN = 0x1F0
ROT_MIN = 0x1F4
ROT_LIMIT = 0x1F8
ROT_RESIDUAL = 0x1FC
ROT_COAST = 0x200
ROT_ANGLE = 0x204
ROT_RATE = 0x208
GATE_BASE = 0x400
GATE_COUNT = 64
TMPL_BASE = 0x1000
TMPL_END = 0x1FFF
TMPL_SPECIES_STRIDE = 0x400
TMPL_ROW_STRIDE = 0x40
TMPL_MAX_SIZE = 9
MAX_SPECIES = 4

ID_VALUE = 0x50585431
VERSION_MAJOR = 1
VERSION_MINOR = 3
VERSION_VALUE = VERSION_MAJOR << 16 | VERSION_MINOR
CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1
STATUS_COMMIT_PENDING = 1 << 0
STATUS_FRAME_ACTIVE = 1 << 1
STATUS_TMPL_SET = 1 << 2
STATUS_RING_BUSY = 1 << 3

COUNTER_NAMES = [
    "CNT_FRAMES_SEEN",
    "CNT_FRAMES_ACCEPTED",
    "CNT_ABORT_SHORT_LINE",
    "CNT_ABORT_LONG_LINE",
    "CNT_ABORT_MISSING_START",
    "CNT_ABORT_SOF_MID_LINE",
    "CNT_ABORT_LINE_COUNT",
    "CNT_FLAGGED_PIXELS",
    "CNT_CAL_ERRORS",
    "CNT_CAND_OVERFLOW",
    "CNT_ION_OVERFLOW",
    "CNT_RECORDS",
    "CNT_RECORD_OVERFLOW",
    "CNT_WRITE_ERRORS",
    "CNT_EVENTS_DROPPED",
    "CNT_IONS_LOST",
    "CNT_REORDERS",
    "CNT_TMPL_REFUSED",
    "CNT_STATE_DROPPED",
    "CNT_ROT_COASTED",
    "CNT_ROT_REJECTED",
    "CNT_ROT_LOST",
]
COUNTER_BASE = 0x100
COUNTER_ADDRESSES = {COUNTER_BASE + 4 * k: name for k, name in enumerate(COUNTER_NAMES)}

# Interrupt bits
IRQ_FRAME_DONE = 1 << 0
IRQ_MALFORMED = 1 << 1
IRQ_OVERFLOW = 1 << 2
IRQ_WRITE_ERROR = 1 << 3
IRQ_ION_LOST = 1 << 4
IRQ_REORDER = 1 << 5
IRQ_ORDER_ACQUIRED = 1 << 6
IRQ_CAL_ERROR = 1 << 7
IRQ_CAND_OVERFLOW = 1 << 8
IRQ_TMPL_REFUSED = 1 << 9
IRQ_EVENT_DROPPED = 1 << 10
IRQ_ALL = 0x7FF

# Event kinds and error causes
EV_FRAME_DONE = 0
EV_ORDER_ACQUIRED = 1
EV_REORDER = 2
EV_ION_LOST = 3
EV_ERROR = 4
EV_ORDER_REPORT = 5
EV_STATE_REPORT = 6
EV_MOTION = 7
EV_ROTATION = 8

# Rotation event payload
ROT_EVENT_LOCKED = 1 << 0
ROT_EVENT_LOST = 1 << 1

ERR_SHORT_LINE = 0
ERR_LONG_LINE = 1
ERR_MISSING_START = 2
ERR_SOF_MID_LINE = 3
ERR_LINE_COUNT = 4
ERR_WRITE = 5
ERR_CAL = 6

ABORT_COUNTERS = {
    ERR_SHORT_LINE: "CNT_ABORT_SHORT_LINE",
    ERR_LONG_LINE: "CNT_ABORT_LONG_LINE",
    ERR_MISSING_START: "CNT_ABORT_MISSING_START",
    ERR_SOF_MID_LINE: "CNT_ABORT_SOF_MID_LINE",
    ERR_LINE_COUNT: "CNT_ABORT_LINE_COUNT",
}

# Frame status bits
STATUS_ABORTED = 1 << 0
STATUS_CAL_ERROR = 1 << 1
STATUS_CAND_OVERFLOW = 1 << 2
STATUS_ION_OVERFLOW = 1 << 3
STATUS_TRACKS_CLEARED = 1 << 4
STATUS_CROWDED = 1 << 5

# Record entry flags
FLAG_PRESENT = 1 << 0
FLAG_COASTING = 1 << 1
FLAG_NEW = 1 << 2
FLAG_UNFITTED = 1 << 3
FLAG_CONVERGED = 1 << 4
FLAG_CLIPPED = 1 << 5
FLAG_EMPTY = 1 << 6
FLAG_SPECIES_CONFIRMED = 1 << 7

# Motion flags, as in the record's motion word from bit 56
MOTION_SATURATED = 1 << 0
MOTION_SINGULAR = 1 << 1
MOTION_CLIPPED = 1 << 2
MOTION_CONVERGED = 1 << 3
MOTION_ESTIMATED = 1 << 4
MOTION_SPOILED = MOTION_SATURATED | MOTION_SINGULAR | MOTION_CLIPPED
MOTION_COUNT_LIMIT = 255
ALARM_RISE = 1 << 6

MAX_CANDIDATES = 128
MAX_IONS = 64
MODE_LINEAR = 0
MODE_2D = 1
MODE_ROTATING = 2
COST_FORBIDDEN = 0xFFFF
EVENT_QUEUE_DEPTH = 8

BOX_RECIPROCAL = {3: 7282, 5: 2621, 7: 1337, 9: 809, 11: 542, 13: 388, 15: 291}


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def _saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return min(max(value, low), high)


def _sat16(array):
    return np.clip(array, -32768, 32767)


def unpack_taps(taps):
    """Taps (g0, g1, g2, g3) from a DET_TAPS word or any sequence of four."""
    if isinstance(taps, (int, np.integer)):
        return tuple((int(taps) >> (8 * k)) & 0xFF for k in range(4))
    return tuple(int(g) for g in taps)


# Ingest conversion

def convert(raw, offset, gain):
    """Stored codes (int16) of raw unsigned pixels."""
    raw = np.asarray(raw, dtype=np.int64) & 0xFFFF
    product = (raw - (int(offset) & 0xFFFF)) * (int(gain) & 0xFFFF)
    q = (product + 128) >> 8
    code = np.where(q < -32767, -32768, q)
    code = np.where((raw == 0xFFFF) | (q > 32766), 32767, code)
    return code.astype(np.int16)


def flagged_count(codes):
    codes = np.asarray(codes, dtype=np.int64)
    return int(np.count_nonzero((codes == 32767) | (codes == -32768)))


# Detector

def _as_codes(codes):
    values = np.asarray(codes)
    if values.dtype == np.uint16:
        values = values.view(np.int16)
    values = values.astype(np.int64)
    return ((values + 32768) & 0xFFFF) - 32768


def detector_planes(codes, box_width, taps):
    """Intermediate planes (bg, d, h, f) of the detector, int64 arrays."""
    p = _as_codes(codes)
    height, width = p.shape
    box_width = int(box_width)
    reciprocal = BOX_RECIPROCAL[box_width]
    radius = (box_width - 1) // 2
    g = unpack_taps(taps)
    weights = [g[abs(k)] for k in range(-3, 4)]

    # Box sums over the edge-replicated frame
    padded = np.pad(p, radius, mode="edge")
    table = np.zeros((height + 2 * radius + 1, width + 2 * radius + 1), dtype=np.int64)
    table[1:, 1:] = padded.cumsum(axis=0).cumsum(axis=1)
    b = box_width
    box_sum = table[b:, b:] - table[:-b, b:] - table[b:, :-b] + table[:-b, :-b]
    background = _sat16((box_sum * reciprocal + 32768) >> 16)
    difference = _sat16(p - background)

    # Horizontal then vertical pass of the matched filter
    padded = np.pad(difference, ((0, 0), (3, 3)), mode="edge")
    h = sum(w * padded[:, k:k + width] for k, w in enumerate(weights))
    h = (h + 128) >> 8
    padded = np.pad(h, ((3, 3), (0, 0)), mode="edge")
    f = sum(w * padded[k:k + height, :] for k, w in enumerate(weights))
    f = (f + 128) >> 8
    return background, difference, h, f


def detect(codes, box_width, taps, threshold):
    """Candidates (x, y, peak, background) in raster order and the overflow flag."""
    background, _, _, f = detector_planes(codes, box_width, taps)
    height, width = f.shape
    outside = np.iinfo(np.int64).min
    padded = np.pad(f, 1, mode="constant", constant_values=outside)

    # Strictly above earlier neighbours, at least equal to later ones
    keep = f > int(threshold)
    for dy, dx in ((-1, -1), (-1, 0), (-1, 1), (0, -1)):
        keep &= f > padded[1 + dy:1 + dy + height, 1 + dx:1 + dx + width]
    for dy, dx in ((0, 1), (1, -1), (1, 0), (1, 1)):
        keep &= f >= padded[1 + dy:1 + dy + height, 1 + dx:1 + dx + width]

    ys, xs = np.nonzero(keep)
    overflow = ys.size > MAX_CANDIDATES
    candidates = [
        (int(x), int(y), int(f[y, x]), int(background[y, x]))
        for y, x in zip(ys[:MAX_CANDIDATES], xs[:MAX_CANDIDATES])
    ]
    return candidates, overflow


# Assignment

def dp_assign(cost, skip_site, skip_ion, ions=None):
    """Order-preserving matching of least cost.

    cost is S x N (a list of rows or an array). Give ions when S is 0.
    Returns the ion matched to each site (None for a skipped site) and the
    total cost D(S, N).
    """
    if ions is None:
        shape = np.shape(cost)
        ions = shape[1] if len(shape) == 2 else 0
    cost = [[int(c) for c in row] for row in cost]
    sites = len(cost)
    skip_site = int(skip_site)
    skip_ion = int(skip_ion)
    total = [[0] * (ions + 1) for _ in range(sites + 1)]
    step = [["B"] * (ions + 1) for _ in range(sites + 1)]
    for j in range(ions + 1):
        total[0][j] = j * skip_ion
    for i in range(1, sites + 1):
        total[i][0] = i * skip_site
        step[i][0] = "A"
        for j in range(1, ions + 1):
            best = total[i - 1][j] + skip_site
            choice = "A"
            c = cost[i - 1][j - 1]
            if c != COST_FORBIDDEN and total[i - 1][j - 1] + c <= best:
                best = total[i - 1][j - 1] + c
                choice = "M"
            if total[i][j - 1] + skip_ion < best:
                best = total[i][j - 1] + skip_ion
                choice = "B"
            total[i][j] = best
            step[i][j] = choice

    # Trace back from (S, N)
    match = [None] * sites
    i, j = sites, ions
    while i > 0 or j > 0:
        choice = step[i][j]
        if choice == "M":
            match[i - 1] = j - 1
            i -= 1
            j -= 1
        elif choice == "A":
            i -= 1
        else:
            j -= 1
    return match, total[sites][ions]


def km_entries(cost, skip_site, skip_ion, ions):
    """Square problem of the 2D solve: n x n entries and the threshold T."""
    sites = len(cost)
    n = max(sites, ions)
    threshold = int(skip_site) + int(skip_ion)
    entries = [[0] * n for _ in range(n)]
    for i in range(n):
        for j in range(n):
            if i < sites and j < ions:
                c = int(cost[i][j])
                entries[i][j] = threshold if c == COST_FORBIDDEN or c >= threshold else c
            elif i < sites:
                entries[i][j] = int(skip_site)
            else:
                entries[i][j] = int(skip_ion)
    return entries, threshold


def km_assign(cost, skip_site, skip_ion, ions):
    """2D assignment by row insertion with shortest augmenting paths.

    Follows the procedure of the assignment chapter step by step, tie rule
    included, so the matching is the one the engine gives. Returns the ion
    of each site (None when unmatched) and the total cost."""
    cost = [[int(c) for c in row] for row in cost]
    sites = len(cost)
    if sites == 0:
        return [], ions * int(skip_ion)
    entries, threshold = km_entries(cost, skip_site, skip_ion, ions)
    n = len(entries)
    u = [0] * n
    v = [0] * n
    holder = [None] * n
    for r in range(n):
        used = [False] * n
        dist = [0] * n
        via = [0] * n

        def scan(row, distance, first):
            for j in range(n):
                if used[j]:
                    continue
                t = distance + entries[row][j] - u[row] - v[j]
                if first or t < dist[j]:
                    dist[j] = t
                    via[j] = row

        scan(r, 0, True)
        while True:
            j1 = min((j for j in range(n) if not used[j]),
                     key=lambda j: (dist[j], holder[j] is not None, j))
            if holder[j1] is None:
                break
            used[j1] = True
            scan(holder[j1], dist[j1], False)

        # Potentials, then the augmenting path back to row r
        best = dist[j1]
        for j in range(n):
            if used[j]:
                v[j] -= best - dist[j]
                u[holder[j]] += best - dist[j]
        u[r] += best
        j = j1
        while True:
            row = via[j]
            previous = next((k for k in range(n) if used[k] and holder[k] == row), None)
            holder[j] = row
            if row == r or previous is None:
                break
            j = previous

    match = [None] * sites
    for j, row in enumerate(holder):
        if row < sites and j < ions and entries[row][j] < threshold:
            match[row] = j
    matched = [(i, j) for i, j in enumerate(match) if j is not None]
    total = (sum(cost[i][j] for i, j in matched) + int(skip_site) * (sites - len(matched))
             + int(skip_ion) * (ions - len(matched)))
    return match, total


# Track table

@dataclass
class Ion:
    x: int
    y: int
    species: int = 0
    score: int = 0
    margin: int = 0
    unfitted: bool = True
    converged: bool = False
    clipped: bool = False
    crowded: bool = False
    scores: tuple = (0x8000,) * 4
    motion_vx: int = 0
    motion_vy: int = 0
    motion_flags: int = 0

    @property
    def motion_usable(self):
        return bool(self.motion_flags & MOTION_ESTIMATED) and not self.motion_flags & MOTION_SPOILED


@dataclass
class Track:
    x: int
    y: int
    vx: int = 0
    vy: int = 0
    coast: int = 0
    species: int = 0
    new: bool = False
    ion: Ion = None
    origin: int = None
    average_x: int = 0
    average_y: int = 0
    estimates: int = 0
    alarm: bool = False

    def reported_average(self):
        """Averages vx and vy in Q5.9, M >>> 7 per axis."""
        return self.average_x >> 7, self.average_y >> 7


@dataclass
class TrackConfig:
    """The frame's active set as the track table uses it.

    rot_center_x and rot_center_y are unsigned Q16.8 sensor coordinates and
    rot_step a binary angle per frame (2^24 a turn), given as the register
    value or as a signed integer."""
    mode: int = 0
    ion_count: int = 1
    width: int = 128
    height: int = 64
    x0: int = 0
    y0: int = 0
    rot_center_x: int = 0
    rot_center_y: int = 0
    rot_step: int = 0

    def rot_offset(self):
        """Lab offset (OX, OY) of the frame, Q.8 window coordinates of the centre."""
        return self.rot_center_x - 256 * self.x0, self.rot_center_y - 256 * self.y0


def coast_limits(value):
    """Per-species coast limits of a TRACK_COAST word."""
    return tuple(value >> (8 * species) & 0xFF for species in range(MAX_SPECIES))


@dataclass
class MotionParams:
    """MOTION_CTRL, MOTION_RATE and MOTION_LIMIT as the track table samples them."""
    rounds: int = 0
    enable: int = 0
    rate: tuple = (3,) * MAX_SPECIES
    limit: tuple = (0x40,) * MAX_SPECIES

    @classmethod
    def from_registers(cls, live):
        ctrl = live[MOTION_CTRL]
        return cls(rounds=ctrl & 0x3, enable=ctrl >> 8 & 0xF,
                   rate=tuple(live[MOTION_RATE] >> (4 * s) & 0xF for s in range(MAX_SPECIES)),
                   limit=tuple(live[MOTION_LIMIT_BASE + 4 * s] & 0x7FFF for s in range(MAX_SPECIES)))

    def on(self, species):
        return self.rounds != 0 and bool(self.enable >> species & 1)


@dataclass
class RotationParams:
    """ROT_GAIN, ROT_MIN, ROT_LIMIT, ROT_RESIDUAL and ROT_COAST as the track table samples them."""
    gain: int = 0x20
    min_tracks: int = 3
    limit: int = 0x040000
    residual: int = 0x0100
    coast: int = 3

    @classmethod
    def from_registers(cls, live):
        return cls(gain=live[ROT_GAIN] & 0xFF, min_tracks=live[ROT_MIN] & 0x7F,
                   limit=live[ROT_LIMIT] & 0x7FFFFF, residual=live[ROT_RESIDUAL] & 0xFFFF,
                   coast=live[ROT_COAST] & 0xF)


@dataclass
class TrackParams:
    alpha: int = 0x80
    beta: int = 0x40
    coast_limit: object = 3
    skip_site: int = 0x100
    skip_ion: int = 0x100
    gates: tuple = (0xFFFF,) * GATE_COUNT
    motion: MotionParams = field(default_factory=MotionParams)
    rotation: RotationParams = field(default_factory=RotationParams)

    def limit_of(self, species):
        """Coast limit of a species; an int coast_limit holds for every species."""
        if isinstance(self.coast_limit, int):
            return self.coast_limit
        return self.coast_limit[species]


@dataclass
class StateSite:
    site: int
    origin: int
    fresh: bool
    species: int
    confirmed: bool
    conf_species: int
    pred_x: int
    pred_y: int



@dataclass
class StateJob:
    frame_num: int
    mode: int
    ion_count: int
    x0: int
    y0: int
    cleared: bool
    sites: list
    clear_next: bool = False

    @property
    def sites_held(self):
        return len(self.sites)


# Rotation word 1 status bits, from bit 48
ROT_ACCEPTED = 1 << 0
ROT_COASTED = 1 << 1
ROT_REJECTED = 1 << 2
ROT_LOST = 1 << 3
ROT_ACQUIRED = 1 << 4
ROT_LOCKED = 1 << 5
ROT_REJECTS_MAX = 15
ROT_RESIDUAL_MAX = (1 << 24) - 1


@dataclass
class RotationState:
    """Rotating-frame state of the track table between frames."""
    theta: int = 0
    omega: int = 0
    last_frame: int = None
    rejects: int = 0
    locked: bool = False
    lost: bool = False


@dataclass
class RotationSums:
    """Exact sums of step 5 over the matched sites."""
    n: int = 0
    sx: int = 0
    sd: int = 0
    q2: int = 0
    m2: int = 0

    def add(self, q, m):
        self.n += 1
        self.sx += q[0] * m[1] - q[1] * m[0]
        self.sd += q[0] * m[0] + q[1] * m[1]
        self.q2 += q[0] * q[0] + q[1] * q[1]
        self.m2 += m[0] * m[0] + m[1] * m[1]


@dataclass
class RotationFrame:
    """What one rotating-mode frame did to the rotation, with the values behind it.

    Lists per site are in the site order after step 1 (the tracks the
    frame starts from), lists per ion in sorted order. turned is empty on a
    rejected frame, whose ions are not turned back."""
    status: int
    theta: int
    omega: int
    theta_p: int
    k: int
    sums: RotationSums
    delta: int = 0
    magnitude: int = 0
    residual: int = 0
    offset: tuple = (0, 0)
    tracks_before: list = field(default_factory=list)
    predictions: list = field(default_factory=list)
    lab: list = field(default_factory=list)
    fine: list = field(default_factory=list)
    relative: list = field(default_factory=list)
    turned: list = field(default_factory=list)
    match: list = field(default_factory=list)
    events: list = field(default_factory=list)

    @property
    def accepted(self):
        return bool(self.status & ROT_ACCEPTED)

    @property
    def coasted(self):
        return bool(self.status & ROT_COASTED)

    @property
    def rejected(self):
        return bool(self.status & ROT_REJECTED)

    @property
    def lost(self):
        return bool(self.status & ROT_LOST)

    @property
    def acquired(self):
        return bool(self.status & ROT_ACQUIRED)

    @property
    def locked(self):
        return bool(self.status & ROT_LOCKED)

    def words(self):
        """The record's two rotation words."""
        word0 = (self.theta & 0xFFFFFF | (self.omega & 0xFFFFFF) << 24
                 | min(self.k, 255) << 48 | (self.sums.n & 0x7F) << 56)
        word1 = (self.delta & 0xFFFFFF | min(self.residual, ROT_RESIDUAL_MAX) << 24
                 | (self.status & 0x3F) << 48)
        return [word0, word1]


def decode_rotation_words(word0, word1):
    """Fields of the two rotation words of a record, as a dict."""
    return {
        "theta": word0 & 0xFFFFFF,
        "omega": rot_arith.signed24(word0 >> 24),
        "k": word0 >> 48 & 0xFF,
        "tracks_used": word0 >> 56 & 0x7F,
        "delta": rot_arith.signed24(word1),
        "residual": word1 >> 24 & 0xFFFFFF,
        "status": word1 >> 48 & 0x3F,
    }


@dataclass
class TrackResult:
    """One frame of the track table.

    matched and total_cost are the record's header fields, which are 0 on a
    rejected rotating-mode frame, while match keeps the assignment's answer.
    events lists (kind, payload) in the order the track table raises them:
    the rotation event, then ion-lost and motion events. rotation is None
    outside rotating mode."""
    words: list
    lost_sites: list
    match: list
    total_cost: int
    matched: int
    status: int
    ions: list
    costs: list
    answer: object = None
    job: StateJob = None
    motion_events: list = field(default_factory=list)
    rotation: RotationFrame = None
    events: list = field(default_factory=list)


def ions_from_candidates(candidates):
    """Unfitted ions at the integer candidate positions."""
    return [Ion(x=x * 256, y=y * 256) for x, y, _, _ in candidates]


def cost_value(ion, pred_x, pred_y, gate):
    dx = ion.x - pred_x
    dy = ion.y - pred_y
    cost = min((dx * dx + dy * dy) >> 12, 0xFFFE)
    return COST_FORBIDDEN if cost > gate else cost


@dataclass
class SearchParams:
    acquire_margin: int = 0x0800
    acquire_frames: int = 3
    reorder_margin: int = 0x0800
    reorder_frames: int = 2


def rot_turn8(sin, cos, x, y, back=False):
    """A Q.8 vector turned and rounded to Q.8 per axis."""
    tx, ty = rot_arith.turn(sin, cos, x, y, back)
    return rot_arith.round8(tx), rot_arith.round8(ty)


def rot_relative(ion, offset):
    """Position m of an ion relative to the centre."""
    return rot_arith.sat20(ion.x - offset[0]), rot_arith.sat20(ion.y - offset[1])


def rot_lab(sin, cos, x, y, offset):
    """Rotating-frame position turned into the window, sat20(round8(turn) + O) per axis."""
    tx, ty = rot_turn8(sin, cos, x, y)
    return rot_arith.sat20(tx + offset[0]), rot_arith.sat20(ty + offset[1])


class Tracker:
    """Track table with its assignment and permutation search, one call of process() per frame.

    process(frame_num, config, params, ions, status=0, search=None) runs one
    frame that was not aborted and returns a TrackResult.

    * frame_num is the frame's number. Aborted frames are never passed in,
      but their numbers count, so in rotating mode k is the distance from
      the last frame passed in.
    * config is a TrackConfig: MODE (0 linear, 1 2D, 2 rotating),
      ION_COUNT, the window size and origin, and in rotating mode the
      centre (ROT_CENTER_X, ROT_CENTER_Y) and ROT_STEP.
    * params is a TrackParams with the live parameters, the five ROT_*
      registers in params.rotation (RotationParams).
    * ions is a list of Ion in arrival order: x and y in unsigned Q10.8
      window coordinates, species, score, margin, scores and the fitter's
      flags and motion estimate.
    * status is the end beat's frame status, search a SearchParams.

    The result holds the record words (6 + 3 * ION_COUNT, the two rotation
    words last), the events in the order raised, the lost sites, the
    matching and costs, the search's answer and the state job. In rotating
    mode result.rotation is a RotationFrame: status bits (ROT_ACCEPTED and
    so on), theta and omega after the frame, theta_p, k, the sums, delta,
    magnitude and residual, and per site and per ion the predictions, lab
    predictions, fine predictions, relative and turned-back ion positions.
    Between frames, tracks holds the tracks (rotating-frame position and
    velocity in rotating mode) and rotation the RotationState (theta,
    omega, last frame number, rejects, locked and the pending clear).
    """

    def __init__(self):
        self.reset()

    def reset(self):
        import perm_model

        self.tracks = []
        self.previous_key = None
        self.previous_origin = None
        self.previous_step = None
        self.job = None
        self.search = perm_model.PermSearch()
        self.rotation = RotationState()
        self.last_answer = None

    def search_frame(self, frame_num, config, search, cleared):
        """Job and site beats of step 9, and the search's answer."""
        import perm_model

        job = perm_model.PermJob(frame_num=frame_num, mode=config.mode, clear=cleared,
                                 sites=len(self.tracks), acquire_margin=search.acquire_margin,
                                 acquire_frames=search.acquire_frames,
                                 reorder_margin=search.reorder_margin,
                                 reorder_frames=search.reorder_frames)
        beats = []
        for site, track in enumerate(self.tracks):
            ion = track.ion
            beat = perm_model.SiteBeat(site=site, origin=track.origin)
            if ion is not None:
                beat.present = True
                beat.species = ion.species
                beat.margin = ion.margin & 0xFFFF
                beat.scores = tuple(score & 0xFFFF for score in ion.scores)
            beats.append(beat)
        return self.search.frame(job, beats)

    def held_answer(self):
        """Answer shown by a rejected frame: the last one, with the declared and acquired bits cleared."""
        import dataclasses

        last = self.last_answer
        return dataclasses.replace(last, word2=last.word2 & ~(3 << 56), events=[], acquired=[],
                                   declared=False)

    def process(self, frame_num, config, params, ions, status=0, search=None):
        rotating = config.mode == MODE_ROTATING
        rot = self.rotation
        status &= ~STATUS_TRACKS_CLEARED
        if len(ions) > MAX_IONS:
            status |= STATUS_ION_OVERFLOW
        ions = list(ions[:MAX_IONS])
        if any(ion.crowded for ion in ions):
            status |= STATUS_CROWDED

        # Clear on a new mode or ion count, and after a lost rotation
        key = (config.mode, config.ion_count)
        if key != self.previous_key or (rotating and rot.lost):
            self.tracks = []
            status |= STATUS_TRACKS_CLEARED
            if rotating:
                rot.lost = False
        self.previous_key = key
        cleared = bool(status & STATUS_TRACKS_CLEARED)
        step = rot_arith.wrap24(config.rot_step)
        step_changed = step != self.previous_step
        self.previous_step = step

        # Shift every track by a move of the window origin, not in rotating mode
        origin = (config.x0, config.y0)
        if not rotating and self.previous_origin is not None and origin != self.previous_origin:
            shift_x = (config.x0 - self.previous_origin[0]) * 256
            shift_y = (config.y0 - self.previous_origin[1]) * 256
            for track in self.tracks:
                track.x = _saturate(track.x - shift_x, 20)
                track.y = _saturate(track.y - shift_y, 20)
        self.previous_origin = origin

        # Predict
        predictions = [
            (_saturate(t.x + t.vx, 20), _saturate(t.y + t.vy, 20)) for t in self.tracks
        ]

        # Sort ions by x, stable
        ions = sorted(ions, key=lambda ion: ion.x)

        # Step and turn the predictions onto the centre
        frame = None
        cost_predictions = predictions
        if rotating:
            frame = self._rotation_predict(frame_num, config, ions, predictions, cleared,
                                           step_changed)
            cost_predictions = frame.lab

        # Cost and assignment
        costs = [
            [cost_value(ion, px, py, params.gates[i]) for ion in ions]
            for i, (px, py) in enumerate(cost_predictions)
        ]
        if config.mode != MODE_LINEAR:
            match, total_cost = km_assign(costs, params.skip_site, params.skip_ion, len(ions))
        else:
            match, total_cost = dp_assign(costs, params.skip_site, params.skip_ion, len(ions))
        for i, track in enumerate(self.tracks):
            track.origin = i
        matched = sum(1 for j in match if j is not None)

        # Sums and lock rule
        measured = [(ion.x, ion.y) for ion in ions]
        events = []
        if rotating:
            frame.match = list(match)
            if not frame.acquired:
                self._rotation_lock(frame, params.rotation, len(self.tracks))
            events += [(EV_ROTATION, payload) for payload in frame.events]
            if frame.rejected:
                return self._rejected(frame_num, config, params, ions, status, match, costs,
                                      frame, events)
            sin, cos = rot_arith.sincos(frame.theta)
            frame.turned = [tuple(rot_arith.sat20(v) for v in rot_turn8(sin, cos, mx, my, back=True))
                            for mx, my in frame.relative]
            measured = frame.turned

        # Update matched sites, coast the others
        survivors = []
        lost_sites = []
        used = set()
        for i, (track, (px, py)) in enumerate(zip(self.tracks, predictions)):
            j = match[i]
            track.new = False
            if j is not None:
                ion = ions[j]
                mx, my = measured[j]
                used.add(j)
                rx = mx - px
                ry = my - py
                track.x = _saturate(px + ((params.alpha * rx + 128) >> 8), 20)
                track.y = _saturate(py + ((params.alpha * ry + 128) >> 8), 20)
                track.vx = _saturate(track.vx + ((params.beta * rx + 128) >> 8), 16)
                track.vy = _saturate(track.vy + ((params.beta * ry + 128) >> 8), 16)
                track.coast = 0
                track.species = ion.species
                track.ion = ion
                survivors.append(track)
                continue
            track.x = px
            track.y = py
            track.vx = 0
            track.vy = 0
            track.coast = min(track.coast + 1, 255)
            track.ion = None
            if track.coast > params.limit_of(track.species):
                lost_sites.append(i)
            else:
                survivors.append(track)
        events += [(EV_ION_LOST, site) for site in lost_sites]

        # Start new tracks from unmatched ions
        fresh = []
        for j, ion in enumerate(ions):
            if j in used:
                continue
            if len(survivors) + len(fresh) >= config.ion_count:
                break
            mx, my = measured[j]
            fresh.append(Track(x=mx, y=my, species=ion.species, new=True, ion=ion))

        # Merge survivors and new tracks by x, survivors first on a tie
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

        # Average motion estimates and test alarms, in the new site order
        motion_events = []
        for site, track in enumerate(self.tracks):
            change = motion_update(track, params.motion)
            if change is not None:
                motion_events.append(site | (ALARM_RISE if change else 0))
        events += [(EV_MOTION, payload) for payload in motion_events]

        answer = self.search_frame(frame_num, config, search or SearchParams(), cleared)
        self.last_answer = answer
        positions = rotation_words = None
        if rotating:
            positions = self._rotation_positions(config, frame.theta)
            rotation_words = frame.words()
        words = self.record_words(frame_num, config, status, len(ions), matched, total_cost, answer,
                                  params.motion, positions, rotation_words)
        self.job = self.state_job(frame_num, config, cleared, answer,
                                  self._rotation_job_predictions(config, frame) if rotating else None)
        return TrackResult(words=words, lost_sites=lost_sites, match=match,
                           total_cost=total_cost, matched=matched, status=status,
                           ions=ions, costs=costs, answer=answer, job=self.job,
                           motion_events=motion_events, rotation=frame, events=events)

    # Rotating mode

    def _rotation_predict(self, frame_num, config, ions, predictions, cleared, step_changed):
        """Steps 1 to 3 of rotating mode: acquire, or step theta and turn the predictions."""
        rot = self.rotation
        offset = config.rot_offset()
        relative = [rot_relative(ion, offset) for ion in ions]
        tracks_before = [(t.x, t.y, t.vx, t.vy) for t in self.tracks]
        if cleared:
            rot.theta = 0
            rot.omega = rot_arith.signed24(config.rot_step)
            rot.rejects = 0
            rot.locked = False
            rot.last_frame = frame_num
            return RotationFrame(status=ROT_ACQUIRED, theta=0, omega=rot.omega, theta_p=0, k=0,
                                 sums=RotationSums(), offset=offset, relative=relative)
        if step_changed:
            rot.omega = rot_arith.signed24(config.rot_step)
        k = (frame_num - rot.last_frame) & MASK32
        theta_p = rot_arith.wrap24(rot.theta + (k % rot_arith.TURN) * rot.omega)
        rot.last_frame = frame_num
        sin, cos = rot_arith.sincos(theta_p)
        lab = []
        fine = []
        for px, py in predictions:
            tx, ty = rot_arith.turn(sin, cos, px, py)
            lab.append((rot_arith.sat20(rot_arith.round8(tx) + offset[0]),
                        rot_arith.sat20(rot_arith.round8(ty) + offset[1])))
            fine.append((rot_arith.round16(tx), rot_arith.round16(ty)))
        return RotationFrame(status=0, theta=theta_p, omega=rot.omega, theta_p=theta_p, k=k,
                             sums=RotationSums(), offset=offset, tracks_before=tracks_before,
                             predictions=list(predictions), lab=lab, fine=fine, relative=relative)

    def _rotation_lock(self, frame, params, held):
        """Steps 5 and 6: the sums over the matched sites and the lock rule."""
        rot = self.rotation
        sums = frame.sums
        for i, j in enumerate(frame.match):
            if j is not None:
                sums.add(frame.fine[i], frame.relative[j])
        n = sums.n
        if n < params.min_tracks or 2 * n < held:
            frame.status = ROT_COASTED
            rot.theta = frame.theta_p
            frame.theta, frame.omega = rot.theta, rot.omega
            return
        delta, magnitude = rot_arith.vector(sums.sd, sums.sx)
        residual = rot_arith.residual(sums.q2, sums.m2, magnitude)
        frame.delta, frame.magnitude, frame.residual = delta, magnitude, residual
        if abs(delta) <= params.limit and residual <= params.residual * n:
            rot.theta = rot_arith.wrap24(frame.theta_p + delta)
            rot.omega = rot_arith.signed24(rot.omega + ((params.gain * delta + 128) >> 8))
            rot.rejects = 0
            frame.status = ROT_ACCEPTED
            if not rot.locked:
                rot.locked = True
                frame.status |= ROT_LOCKED
                frame.events.append(ROT_EVENT_LOCKED)
        else:
            rot.theta = frame.theta_p
            rot.rejects = min(rot.rejects + 1, ROT_REJECTS_MAX)
            frame.status = ROT_REJECTED
            # Declare the loss once the count reaches the limit, also a limit lowered below it
            if rot.rejects >= params.coast:
                rot.rejects = 0
                rot.lost = True
                frame.status |= ROT_LOST
                frame.events.append(ROT_EVENT_LOST)
        frame.theta, frame.omega = rot.theta, rot.omega

    def _rotation_positions(self, config, theta):
        """Record positions of the held tracks, turned by theta into the window."""
        sin, cos = rot_arith.sincos(theta)
        offset = config.rot_offset()
        positions = []
        for track in self.tracks:
            tx, ty = rot_turn8(sin, cos, track.x, track.y)
            positions.append((tx + offset[0], ty + offset[1]))
        return positions

    def _rotation_job_predictions(self, config, frame):
        """Predictions of the state job, one step ahead at theta + omega."""
        sin, cos = rot_arith.sincos(rot_arith.wrap24(frame.theta + frame.omega))
        offset = config.rot_offset()
        return [rot_lab(sin, cos, _saturate(t.x + t.vx, 20), _saturate(t.y + t.vy, 20), offset)
                for t in self.tracks]

    def _rejected(self, frame_num, config, params, ions, status, match, costs, frame, events):
        """A rejected frame: no track changes, the search is skipped, the record shows the tracks held."""
        for site, track in enumerate(self.tracks):
            track.new = False
            track.ion = None
            track.origin = site
        answer = self.held_answer()
        positions = self._rotation_positions(config, frame.theta)
        words = self.record_words(frame_num, config, status, len(ions), 0, 0, answer, params.motion,
                                  positions, frame.words())
        self.job = self.state_job(frame_num, config, False, answer,
                                  self._rotation_job_predictions(config, frame),
                                  clear_next=self.rotation.lost)
        return TrackResult(words=words, lost_sites=[], match=list(match), total_cost=0, matched=0,
                           status=status, ions=ions, costs=costs, answer=answer, job=self.job,
                           motion_events=[], rotation=frame, events=events)

    def state_job(self, frame_num, config, cleared, answer=None, predictions=None, clear_next=False):
        """Job and site beats that the track table sends the state discriminator.

        predictions replaces sat20(pos + vel) of every site (rotating mode)."""
        sites = []
        for site, track in enumerate(self.tracks):
            confirmed, conf_species = answer.site_flags(site) if answer else (0, 0)
            if predictions is not None:
                pred_x, pred_y = predictions[site]
            else:
                pred_x = _saturate(track.x + track.vx, 20)
                pred_y = _saturate(track.y + track.vy, 20)
            sites.append(StateSite(
                site=site,
                origin=0 if track.origin is None else track.origin,
                fresh=track.origin is None,
                species=track.species,
                confirmed=bool(confirmed),
                conf_species=conf_species if confirmed else 0,
                pred_x=pred_x,
                pred_y=pred_y,
            ))
        return StateJob(frame_num=frame_num, mode=config.mode, ion_count=config.ion_count,
                        x0=config.x0, y0=config.y0, cleared=cleared, sites=sites, clear_next=clear_next)

    def record_words(self, frame_num, config, status, ion_total, matched, total_cost, answer=None,
                     motion=None, positions=None, rotation_words=None):
        """Record words; answer is the permutation search's answer for the frame.

        positions replaces the track positions before the clamp (rotating
        mode), and rotation_words the two zero words that end the record."""
        motion = motion or MotionParams()
        held = len(self.tracks)
        header = [
            (frame_num & MASK32)
            | (config.ion_count & 0xFF) << 32
            | (held & 0xFF) << 40
            | (ion_total & 0xFF) << 48
            | (config.mode & 3) << 56,
            (status & 0xFF) | (matched & 0xFF) << 8 | (total_cost & 0xFFFFFF) << 16,
            answer.word2 if answer else 0,
            answer.word3 if answer else 0,
        ]
        x_limit = config.width * 256 - 1
        y_limit = config.height * 256 - 1
        entries = []
        for site in range(config.ion_count):
            if site >= held:
                entries += [0, (site & 0x3F) << 32 | FLAG_EMPTY << 40]
                continue
            track = self.tracks[site]
            x, y = positions[site] if positions is not None else (track.x, track.y)
            x = min(max(x, 0), x_limit)
            y = min(max(y, 0), y_limit)
            flags = 0
            score = margin = 0
            if track.ion is not None:
                ion = track.ion
                flags |= FLAG_PRESENT
                flags |= FLAG_UNFITTED if ion.unfitted else 0
                flags |= FLAG_CONVERGED if ion.converged else 0
                flags |= FLAG_CLIPPED if ion.clipped else 0
                score = ion.score & 0xFFFF
                margin = ion.margin & 0xFFFF
            else:
                flags |= FLAG_COASTING
            flags |= FLAG_NEW if track.new else 0
            confirmed, confirmed_species = answer.site_flags(site) if answer else (0, 0)
            flags |= FLAG_SPECIES_CONFIRMED if confirmed else 0
            entries += [
                x | y << 32,
                score
                | margin << 16
                | (site & 0x3F) << 32
                | (track.species & 0x3) << 38
                | flags << 40
                | (track.coast & 0xFF) << 48
                | (confirmed_species & 0x3) << 56,
            ]
        motion_words = [motion_word(self.tracks[site], motion) if site < held else 0
                        for site in range(config.ion_count)]
        return header + entries + motion_words + list(rotation_words or [0, 0])


def motion_update(track, motion):
    """Take the ion's estimate into the track's average and test the alarm.

    Returns True when the alarm rose, False when it fell, None otherwise."""
    if not motion.on(track.species):
        track.average_x = track.average_y = track.estimates = 0
        track.alarm = False
        return None
    rate = motion.rate[track.species]
    ion = track.ion
    if ion is not None and ion.motion_usable:
        target_x = _signed(ion.motion_vx, 14) * 128
        target_y = _signed(ion.motion_vy, 14) * 128
        shift = min(rate, track.estimates.bit_length())
        track.average_x += (target_x - track.average_x) >> shift
        track.average_y += (target_y - track.average_y) >> shift
        track.estimates = min(track.estimates + 1, MOTION_COUNT_LIMIT)

    # Rise and fall with hysteresis on the exact sum of both axes
    average_x, average_y = track.reported_average()
    total = average_x + average_y
    limit = motion.limit[track.species]
    if not track.alarm and track.estimates >= 1 << rate and total >= limit:
        track.alarm = True
        return True
    if track.alarm and 4 * total < 3 * limit:
        track.alarm = False
        return False
    return None


def motion_word(track, motion):
    """Motion section word of a held track."""
    if not motion.on(track.species):
        return 0
    average_x, average_y = track.reported_average()
    word = (average_x & 0x3FFF) | (average_y & 0x3FFF) << 14 | int(track.alarm) << 61
    ion = track.ion
    if ion is not None:
        word |= ((ion.motion_vx & 0x3FFF) << 28 | (ion.motion_vy & 0x3FFF) << 42
                 | (ion.motion_flags & 0x1F) << 56)
    return word


# Matcher and fitter, float64 models and the tolerances of their chapters

POSITION_TOLERANCE = 1.0 / 64
MOTION_TOLERANCE = 1.0 / 64
SCORE_TOLERANCE = 2
CHOICE_TOLERANCE = 4
FLAG_MARGIN = 2.0 ** -10
SCORE_ABSENT = 0x8000


@dataclass
class FittedIon:
    """One accepted candidate after the float64 matcher and fitter."""
    candidate: int
    match: object
    fit: object

    def quantized(self):
        m, f = self.match, self.fit
        return Ion(x=f.x_q8, y=f.y_q8, species=m.species, score=m.best_score & 0xFFFF,
                   margin=m.margin & 0xFFFF, unfitted=False, converged=f.converged,
                   clipped=f.clipped, crowded=f.crowded,
                   scores=tuple(score & 0xFFFF for score in m.scores),
                   motion_vx=f.motion.vx_code, motion_vy=f.motion.vy_code,
                   motion_flags=f.motion.flags_code)


def _species_used(context):
    return min(max(context.species_count, 1), MAX_SPECIES)


def _size_used(size):
    return 9 if size >= 9 else 7 if size >= 7 else 5


def _match_config(context):
    import match_model

    return match_model.MatchConfig(species_count=_species_used(context),
                                   tmpl_size=tuple(_size_used(k) for k in context.tmpl_sizes))


def _fit_config(context):
    import fit_model

    return fit_model.FitConfig(psf_code=tuple(context.psf_widths),
                               tmpl_size=tuple(_size_used(k) for k in context.tmpl_sizes),
                               fit_iters=context.fit_iters,
                               converge_code=context.converge_threshold,
                               win_width=context.width, win_height=context.height,
                               motion_rounds=context.motion_ctrl & 0x3,
                               motion_enable=context.motion_ctrl >> 8 & 0xF,
                               motion_base=tuple(context.motion_base),
                               motion_converge=context.motion_converge)


def _window(ion):
    size = len(ion.rows)
    pix = np.zeros((size, size), dtype=np.int64)
    valid = np.zeros((size, size), dtype=bool)
    for r, (bits, values) in enumerate(ion.rows):
        pix[r] = values[:size]
        valid[r] = np.asarray(bits[:size], dtype=bool)
    return pix, valid


def _fit(context, matched):
    import fit_model

    fit_ions = [fit_model.FitIon(species=m.species, x=m.x, y=m.y, amplitude=m.amplitude,
                                 background=m.background, scores=tuple(m.scores),
                                 best_score=m.best_score, margin=m.margin) for m in matched]
    return fit_model.fit_frame(fit_ions, [_window(m) for m in matched], _fit_config(context))


def fit_candidates(context, codes, candidates):
    """Float64 matcher and fitter on one frame.

    Returns the accepted ions as FittedIon, the ion overflow flag and the
    matcher's result for every candidate."""
    import match_model

    templates = [np.asarray(t) for t in context.templates]
    threshold = _signed(context.match_threshold, 16)
    results, matched, overflow = match_model.match_frame(codes, candidates, templates,
                                                         _match_config(context), threshold)
    fits = _fit(context, matched)
    fitted = [FittedIon(candidate=m.candidate, match=m, fit=f) for m, f in zip(matched, fits)]
    return fitted, bool(overflow), results


def motion_flags_of(fields):
    """Motion flag bits of a decoded pxt_motion_est_t."""
    return ((MOTION_SATURATED if fields["saturated"] else 0)
            | (MOTION_SINGULAR if fields["singular"] else 0)
            | (MOTION_CLIPPED if fields["clipped"] else 0)
            | (MOTION_CONVERGED if fields["converged"] else 0)
            | (MOTION_ESTIMATED if fields["estimated"] else 0))


def ions_from_stream(frame):
    """Ions and end-of-frame status seen on the ion stream for one frame."""
    ions = []
    for beat in frame.ions:
        flags = beat["flags"]
        motion = beat.get("motion") or {"vx": 0, "vy": 0, "saturated": 0, "singular": 0,
                                        "clipped": 0, "converged": 0, "estimated": 0}
        ions.append(Ion(x=beat["x"], y=beat["y"], species=beat["species"],
                        score=beat["best_score"], margin=beat["margin"],
                        unfitted=bool(flags["unfitted"]), converged=bool(flags["converged"]),
                        clipped=bool(flags["clipped"]), crowded=bool(flags["crowded"]),
                        scores=tuple(beat["scores"]),
                        motion_vx=_signed(motion["vx"], 14), motion_vy=_signed(motion["vy"], 14),
                        motion_flags=motion_flags_of(motion)))
    return ions, frame.status or {}


def _q15(score):
    return int(min(max(round(score * 32768), -32768), 32767))


def _choices(context, codes, candidates, results, index):
    """(species, dx, dy) placements within CHOICE_TOLERANCE of the float64 best."""
    import match_model

    height, width = np.shape(codes)
    cand = results[index]
    allowed = match_model.allowed_placements(candidates, index, height, width)
    choices = []
    limit = cand.best_score - CHOICE_TOLERANCE / 32768
    for s, species in enumerate(cand.species):
        scores = np.asarray(species.placements)
        for dy in range(-3, 4):
            for dx in range(-3, 4):
                x, y = cand.x + dx, cand.y + dy
                if not allowed[dy + 3, dx + 3] or not (0 <= x < width and 0 <= y < height):
                    continue
                if scores[dy + 3, dx + 3] >= limit:
                    choices.append((s, dx, dy))
    return choices


def _chosen_ion(context, codes, cand, index, choice):
    """The matcher's ion for a given species and offset of a candidate."""
    import match_model

    species, dx, dy = choice
    x, y = cand.x + dx, cand.y + dy
    centre = int(match_model.as_codes(codes)[y, x])
    amplitude = 0 if centre in (32767, -32768) else max(min(centre - cand.background, 32767), -32768)
    size = _size_used(context.tmpl_sizes[species])
    return match_model.Ion(species=species, scores=[], best_score=0, margin=0, x=x, y=y,
                           amplitude=amplitude, background=cand.background,
                           rows=match_model.fit_rows(codes, x, y, size), score_float=0.0,
                           candidate=index)


def check_score_fields(context, seen):
    """Rules that hold between the score fields of every ion seen."""
    messages = []
    species_count = _species_used(context)
    for number, ion in enumerate(seen):
        scores = [_signed(score, 16) for score in ion.scores]
        if ion.unfitted:
            messages.append(f"ion {number}: unfitted flag set")
        if ion.species >= species_count:
            messages.append(f"ion {number}: species {ion.species} with {species_count} loaded")
            continue
        for s in range(species_count, MAX_SPECIES):
            if ion.scores[s] & 0xFFFF != SCORE_ABSENT:
                messages.append(f"ion {number}: score of unloaded species {s} is {ion.scores[s]:#06x}")
        best = scores[ion.species]
        others = [scores[s] for s in range(species_count) if s != ion.species]
        runner = max(others) if others else -32768
        if _signed(ion.score, 16) != best:
            messages.append(f"ion {number}: best score {ion.score:#06x}, "
                            f"scores[{ion.species}] {best & 0xFFFF:#06x}")
        if any(other > best for other in others):
            messages.append(f"ion {number}: species {ion.species} is not the best of {scores[:species_count]}")
        if ion.margin & 0xFFFF != min(best - runner, 0x7FFF):
            messages.append(f"ion {number}: margin {ion.margin:#06x}, "
                            f"scores give {min(best - runner, 0x7FFF):#06x}")
    return messages


def _band_edges(context, species):
    sigma = max(context.psf_widths[species], 8) / 16.0
    return sigma * sigma / 2.0, sigma * sigma + 2.5


def _clip_undecided(context, species, motion):
    """True when no width round clears a clip limit by more than MOTION_TOLERANCE and one lies within it.

    Singular rounds take no part, and a clear clip in any round decides the
    sticky flag whatever the other rounds come near."""
    import fit_model

    low, high = _band_edges(context, species)
    margins = []
    for step, moved in zip(motion.steps, motion.moves):
        if step is None:
            continue
        margins += [abs(step[k]) - fit_model.WIDTH_STEP_LIMIT for k in (0, 1)]
        margins += [max(low - value, value - high) for value in moved]
    return (max(margins, default=-1.0) <= MOTION_TOLERANCE
            and any(abs(margin) <= MOTION_TOLERANCE for margin in margins))


def compare_motion(context, number, ion, motion, deviations=None, cases=None):
    """Differences between an ion's motion estimate and the float64 width rounds.

    Values must lie within MOTION_TOLERANCE px^2 and flags must agree,
    except where the model's pivot ratio, a step or a width before the band
    in a round that was not singular lies within that tolerance of the limit
    that decides them. deviations receives the (vx, vy) offset in px^2 of
    every estimate compared, and cases, a Counter, counts the estimates whose
    last width round is singular and those of them with a clip before."""
    messages = []
    label = f"ion {number}"
    estimated = bool(ion.motion_flags & MOTION_ESTIMATED)
    if estimated != motion.estimated:
        return [f"{label}: motion estimated {int(estimated)}, model {int(motion.estimated)}"]
    if not estimated:
        if ion.motion_vx or ion.motion_vy or ion.motion_flags:
            messages.append(f"{label}: motion vx {ion.motion_vx} vy {ion.motion_vy} flags "
                            f"{ion.motion_flags:#04x} without an estimate")
        return messages
    if any(0.5 * 2.0 ** -12 <= ratio <= 2.0 * 2.0 ** -12 for _, ratio in motion.history):
        return messages
    singular = bool(ion.motion_flags & MOTION_SINGULAR)
    if singular != motion.singular:
        messages.append(f"{label}: motion singular {int(singular)}, model {int(motion.singular)}")
    saturated = bool(ion.motion_flags & MOTION_SATURATED)
    if saturated != motion.saturated:
        messages.append(f"{label}: motion saturated {int(saturated)}, model {int(motion.saturated)}")

    # Values, within the tolerance of the clamped float64 estimate
    offsets = []
    for axis, got, want in (("vx", ion.motion_vx, motion.vx), ("vy", ion.motion_vy, motion.vy)):
        want = min(max(want, -16.0), 16.0 - 1.0 / 512)
        offsets.append(_signed(got, 14) / 512 - want)
        if abs(offsets[-1]) > MOTION_TOLERANCE:
            messages.append(f"{label}: {axis} {_signed(got, 14) / 512:.4f} px^2, model {want:.4f}, "
                            f"off by {abs(offsets[-1]):.4f}")
    if deviations is not None:
        deviations.append(tuple(offsets))

    # Count the singular last rounds
    step = motion.step
    if step is None and cases is not None:
        cases["singular last round"] += 1
        cases["clip before a singular last round"] += int(motion.clipped)

    # Compare converged, cleared by a singular last round and forgiven only at its threshold
    threshold = context.motion_converge / 4096
    converged = bool(ion.motion_flags & MOTION_CONVERGED)
    near = step is not None and any(abs(abs(step[k]) - threshold) <= MOTION_TOLERANCE for k in (0, 1))
    if converged != motion.converged and not near:
        where = "last round singular" if step is None else f"step {step[0]:.4f}, {step[1]:.4f}"
        messages.append(f"{label}: motion converged {int(converged)}, model {int(motion.converged)} "
                        f"({where})")

    # Compare clipped over the rounds that were not singular, forgiven only at a limit no round clears
    clipped = bool(ion.motion_flags & MOTION_CLIPPED)
    if clipped != motion.clipped and not _clip_undecided(context, ion.species, motion):
        messages.append(f"{label}: motion clipped {int(clipped)}, model {int(motion.clipped)}")
    return messages


def compare_ions(context, codes, candidates, results, seen, seen_status, deviations=None,
                 motion_deviations=None, motion_cases=None, notes=None):
    """Differences between the ions seen and the float64 models, as messages.

    A candidate whose score code lies within SCORE_TOLERANCE of the
    threshold may be accepted or not, and any placement within
    CHOICE_TOLERANCE of the float64 best may be chosen. The frame is fitted
    again with the ions the block accepted. The window centre of an ion is
    not seen, so an ion that misses with the model's own placement is fitted
    with each tied placement in turn, and the closest result counts. An ion
    whose motion estimate then misses takes the first tied placement that
    matches it in both position and motion, if there is one. deviations, a list, receives the (x, y) offset
    in pixels of every ion compared, and motion_deviations and motion_cases go to compare_motion.
    notes, a list, receives a line for every ion judged on a tied placement for its motion."""
    messages = check_score_fields(context, seen)
    species_count = _species_used(context)
    threshold = _signed(context.match_threshold, 16)

    # Align the ions seen with the candidates, in candidate order
    chosen = []
    position = 0
    for index, cand in enumerate(results):
        code = _q15(cand.best_score)
        sure = code - SCORE_TOLERANCE >= threshold
        maybe = not sure and code + SCORE_TOLERANCE >= threshold
        if not (sure or maybe) or len(chosen) >= MAX_IONS:
            continue
        if position >= len(seen):
            if sure:
                messages.append(f"candidate {index} at ({cand.x}, {cand.y}) with score {code:#06x} "
                                "is accepted by the model, but no ion was seen for it")
            continue
        ion = seen[position]
        choices = [c for c in _choices(context, codes, candidates, results, index) if c[0] == ion.species]
        distance = {c: max(abs(cand.x + c[1] - ion.x / 256), abs(cand.y + c[2] - ion.y / 256))
                    for c in choices}
        if maybe and not any(d <= 1.5 for d in distance.values()):
            continue
        position += 1
        if not choices:
            messages.append(f"ion {len(chosen)} (candidate {index} at ({cand.x}, {cand.y})): species "
                            f"{ion.species}, the model's best is {cand.best_species} with no tie")
            continue
        for s in range(species_count):
            want = _q15(cand.species[s].best.score)
            got = _signed(ion.scores[s], 16)
            if abs(got - want) > SCORE_TOLERANCE:
                messages.append(f"ion {len(chosen)} (candidate {index}): score of species {s} "
                                f"{got & 0xFFFF:#06x}, model {want & 0xFFFF:#06x}")
        own = (cand.best_species, *cand.species[cand.best_species].best.offset)
        if own not in choices:
            species_best = cand.species[ion.species].best.offset
            own = (ion.species, *species_best)
        if own not in choices:
            own = min(choices, key=lambda c: (distance[c], c))
        chosen.append((index, own, ion, choices))
    if position < len(seen):
        messages.append(f"{len(seen) - position} ions seen beyond those the model can accept")
    sure_count = sum(1 for cand in results if _q15(cand.best_score) - SCORE_TOLERANCE >= threshold)
    any_count = sum(1 for cand in results if _q15(cand.best_score) + SCORE_TOLERANCE >= threshold)
    flag = bool(seen_status.get("ion_overflow", 0))
    if (sure_count > MAX_IONS and not flag) or (any_count <= MAX_IONS and flag):
        messages.append(f"ion overflow {int(flag)} with {sure_count} to {any_count} accepted candidates")
    if not chosen:
        return messages

    # Fit again with the model's own choices, and try the tied placements of
    # any ion that then misses, keeping the one that the block's result fits best
    def refit(picks):
        return _fit(context, [_chosen_ion(context, codes, results[index], index, pick)
                              for (index, _, _, _), pick in zip(chosen, picks)])

    def miss(fit, ion):
        return max(abs(ion.x / 256 - fit.x), abs(ion.y / 256 - fit.y))

    picks = [own for _, own, _, _ in chosen]
    fits = refit(picks)
    for number, (_, own, ion, choices) in enumerate(chosen):
        if miss(fits[number], ion) <= POSITION_TOLERANCE or len(choices) < 2:
            continue
        trials = []
        for choice in choices:
            trial = list(picks)
            trial[number] = choice
            trial_fits = refit(trial)
            trials.append((miss(trial_fits[number], ion), choice, trial_fits))
        _, picks[number], fits = min(trials, key=lambda item: item[0])

    # Try the tied placements of any ion whose motion estimate misses, since
    # the window centre moves the width rounds far more than the position
    for number, (index, _, ion, choices) in enumerate(chosen):
        if len(choices) < 2 or not compare_motion(context, number, ion, fits[number].motion):
            continue
        for choice in choices:
            if choice == picks[number]:
                continue
            trial = list(picks)
            trial[number] = choice
            trial_fits = refit(trial)
            if (miss(trial_fits[number], ion) > POSITION_TOLERANCE
                    or compare_motion(context, number, ion, trial_fits[number].motion)):
                continue
            if notes is not None:
                notes.append(f"ion {number} (candidate {index}): motion judged on the tied placement "
                             f"at offset {choice[1:]}, the model's own is at {picks[number][1:]}")
            picks[number], fits = choice, trial_fits
            break
    converge = context.converge_threshold / 256
    x_limit, y_limit = context.width - 1, context.height - 1
    for number, ((index, _, ion, _), fit) in enumerate(zip(chosen, fits)):
        if deviations is not None:
            deviations.append((ion.x / 256 - fit.x, ion.y / 256 - fit.y))
        for axis, got, want in (("x", ion.x, fit.x), ("y", ion.y, fit.y)):
            if abs(got / 256 - want) > POSITION_TOLERANCE:
                messages.append(f"ion {number} (candidate {index}): {axis} {got / 256:.4f}, "
                                f"model {want:.4f}, off by {abs(got / 256 - want):.4f} px")
        if ion.crowded != fit.crowded:
            messages.append(f"ion {number}: crowded {int(ion.crowded)}, model {int(fit.crowded)}")
        messages += compare_motion(context, number, ion, fit.motion, motion_deviations, motion_cases)

        # Flags may differ only where the model's quantity lies at its limit
        ratio = fit.pivot_ratio
        if 0.5 * 2.0 ** -12 <= ratio <= 2.0 * 2.0 ** -12:
            continue
        step = fit.step
        if step is None:
            if ion.converged or ion.clipped:
                messages.append(f"ion {number}: singular last round in the model, flags "
                                f"converged {int(ion.converged)} clipped {int(ion.clipped)}")
            continue
        near = any(abs(abs(step[k]) - converge) <= FLAG_MARGIN for k in (0, 1))
        if ion.converged != fit.converged and not near:
            messages.append(f"ion {number}: converged {int(ion.converged)}, model {int(fit.converged)} "
                            f"(step {step[0]:.4f}, {step[1]:.4f})")
        near = (any(abs(abs(step[k]) - 1.0) <= FLAG_MARGIN for k in (0, 1))
                or any(abs(fit.moved[0] - edge) <= FLAG_MARGIN for edge in (0, x_limit))
                or any(abs(fit.moved[1] - edge) <= FLAG_MARGIN for edge in (0, y_limit)))
        if ion.clipped != fit.clipped and not near:
            messages.append(f"ion {number}: clipped {int(ion.clipped)}, model {int(fit.clipped)}")
    return messages


# Events

def make_event(kind, payload, frame_num, merged=0):
    return ((kind & 0xF) << 60 | (merged & 0xF) << 56
            | (payload & 0xFFFFFF) << 32 | (frame_num & MASK32))


def decode_event(event):
    """(kind, merged, payload, frame_num) of a 64-bit event."""
    return (event >> 60 & 0xF, event >> 56 & 0xF, event >> 32 & 0xFFFFFF, event & MASK32)


class EventQueue:
    """Event queue with pending registers, for a result stream that is held.

    Call raise_event() for each event in the order the block raises it,
    raise_series() for a state report series and pop() for each beat the
    sequencer takes. The queue is tested for room after pending registers
    have moved in, before the new event.
    """

    def __init__(self, depth=EVENT_QUEUE_DEPTH):
        self.depth = depth
        self.queue = []
        self.pending = []
        self.dropped = 0
        self.state_dropped = 0

    def _refill(self):
        while self.pending and len(self.queue) < self.depth:
            kind, count, event = self.pending.pop(0)
            self.queue.append(event | min(count, 15) << 56)

    def raise_event(self, event):
        self._refill()
        kind = event >> 60 & 0xF
        room = len(self.queue) < self.depth
        if kind == EV_FRAME_DONE:
            if room and not self.pending:
                self.queue.append(event)
                return True
            self.dropped += 1
            return False
        if room and not self.pending:
            self.queue.append(event)
            return True
        for k, (pending_kind, count, held) in enumerate(self.pending):
            if pending_kind == kind:
                if kind == EV_ROTATION:
                    # A merged rotation event keeps every outcome it collected
                    event |= held & (0xFFFFFF << 32)
                self.pending[k] = (kind, count + 1, event)
                return True
        self.pending.append((kind, 1, event))
        return True

    def raise_series(self, events):
        """Take a state report series whole behind the queue, or drop and count it."""
        self._refill()
        if not self.pending and len(self.queue) + len(events) <= self.depth:
            self.queue.extend(events)
            return True
        self.state_dropped += 1
        return False

    def pop(self):
        self._refill()
        if not self.queue:
            return None
        event = self.queue.pop(0)
        self._refill()
        return event

    def drain(self):
        out = []
        while True:
            event = self.pop()
            if event is None:
                return out
            out.append(event)


def offers(raised):
    """Raised events grouped as the queue is offered them: (first index, [events]).

    A state report series is one offer, every other event one of its own."""
    groups = []
    open_series = False
    for index, event in enumerate(raised):
        series = event >> 60 & 0xF == EV_STATE_REPORT
        if series and open_series:
            groups[-1][1].append(event)
        else:
            groups.append((index, [event]))
        open_series = series and not event >> 55 & 1
    return groups


def _offer(queue, events):
    if events[0] >> 60 & 0xF == EV_STATE_REPORT:
        queue.raise_series(events)
    else:
        queue.raise_event(events[0])


def scheduled_outcome(raised, taken_before, depth=EVENT_QUEUE_DEPTH):
    """Beats seen for a given drain schedule, frame-done and state series drops.

    taken_before[k] is the number of beats the sequencer takes just before
    raised[k] is raised. A series is offered in one cycle, so the beats taken
    before any of its events are taken before the whole series. Whatever is
    left drains at the end. Returns the beats in order, the number of
    frame-done events dropped and the number of state series dropped.
    """
    queue = EventQueue(depth)
    beats = []
    for first, events in offers(raised):
        for _ in range(sum(taken_before[first:first + len(events)])):
            beat = queue.pop()
            if beat is not None:
                beats.append(beat)
        _offer(queue, events)
    return beats + queue.drain(), queue.dropped, queue.state_dropped


def scheduled_events(raised, taken_before, depth=EVENT_QUEUE_DEPTH):
    """Beats seen for a given drain schedule and the number of frame-done events dropped."""
    beats, dropped, _ = scheduled_outcome(raised, taken_before, depth)
    return beats, dropped


def held_stream_outcome(raised, depth=EVENT_QUEUE_DEPTH):
    """Beats seen when every event in raised is raised while the stream is held.

    Returns the beats in order, the number of frame-done events dropped and
    the number of state report series dropped.
    """
    queue = EventQueue(depth)
    for _, events in offers(raised):
        _offer(queue, events)
    return queue.drain(), queue.dropped, queue.state_dropped


def held_stream_events(raised, depth=EVENT_QUEUE_DEPTH):
    """Beats seen on a stream held throughout and the number of frame-done events dropped."""
    beats, dropped, _ = held_stream_outcome(raised, depth)
    return beats, dropped


# Registers

def _mode_ok(value):
    mode = value & 0x3
    ion_count = value >> 8 & 0x7F
    species = value >> 16 & 0x7
    fit_iters = value >> 24 & 0x7
    return mode <= MODE_ROTATING and 1 <= ion_count <= 64 and 1 <= species <= 4 and 1 <= fit_iters <= 4


def _tmpl_ok(value):
    return all((value >> (4 * n) & 0xF) in (5, 7, 9) for n in range(4))


def _win_size_ok(value):
    return 16 <= (value & 0x3FF) <= 512 and 8 <= (value >> 16 & 0xFF) <= 128


def _aligned8(value):
    return value & 0x7 == 0


def _box_ok(value):
    box = value & 0xF
    return box % 2 == 1 and 3 <= box <= 15


def _motion_ctrl_ok(value):
    return value & 0x3 != 3


def _motion_rate_ok(value):
    return all((value >> (4 * n) & 0xF) <= 7 for n in range(MAX_SPECIES))


def _rot_min_ok(value):
    return 1 <= (value & 0x7F) <= MAX_IONS


def _rot_coast_ok(value):
    return value & 0xF != 0


# address: (reset, mask, check)
SHADOW_REGISTERS = {
    SH_MODE: (0x01010100, 0x07077F03, _mode_ok),
    SH_TMPL: (0x00009999, 0x0000FFFF, _tmpl_ok),
    SH_PSF: (0x18181818, MASK32, None),
    SH_WIN_ORIGIN: (0x00000000, MASK32, None),
    SH_WIN_SIZE: (0x00400080, 0x00FF03FF, _win_size_ok),
    SH_ROT_CENTER_X: (0, 0xFFFFFF, None),
    SH_ROT_CENTER_Y: (0, 0xFFFFFF, None),
    SH_ROT_STEP: (0, 0xFFFFFF, None),
}
LIVE_REGISTERS = {
    CAL_CTRL: (0, 0x1, None),
    CAL_OFFSET: (0, 0xFFFF, None),
    CAL_GAIN: (0x1000, 0xFFFF, None),
    DET_BOX: (15, 0xF, _box_ok),
    DET_TAPS: (0x060F1B22, MASK32, None),
    DET_THRESHOLD: (0x000400, 0xFFFFFF, None),
    MATCH_THRESHOLD: (0x4000, 0xFFFF, None),
    TRACK_GAIN: (0x4080, 0xFFFF, None),
    TRACK_COAST: (0x03030303, MASK32, None),
    ASSIGN_SKIP: (0x01000100, MASK32, None),
    ACQUIRE: (0x00030800, 0xFFFFF, None),
    REORDER: (0x00020800, 0xFFFFF, None),
    FIT_CONVERGE: (0x0010, 0xFFFF, None),
    CAL_OFFSET_BASE: (0, MASK32, _aligned8),
    CAL_GAIN_BASE: (0, MASK32, _aligned8),
    CAL_STRIDE: (0, 0xFFFF, _aligned8),
    CAL_BAD_BASE: (0, MASK32, _aligned8),
    CAL_BAD_COUNT: (0, 0xFFFF, None),
}
LIVE_REGISTERS.update(state_model.STATE_REGISTERS)
LIVE_REGISTERS.update({
    MOTION_CTRL: (0, 0xF03, _motion_ctrl_ok),
    MOTION_RATE: (0x3333, 0xFFFF, _motion_rate_ok),
    MOTION_CONVERGE: (0x0040, 0xFFFF, None),
    ROT_GAIN: (0x20, 0xFF, None),
    ROT_MIN: (3, 0x7F, _rot_min_ok),
    ROT_LIMIT: (0x040000, 0x7FFFFF, None),
    ROT_RESIDUAL: (0x0100, 0xFFFF, None),
    ROT_COAST: (3, 0xF, _rot_coast_ok),
})
for _species in range(MAX_SPECIES):
    LIVE_REGISTERS[MOTION_BASE_BASE + 4 * _species] = (0, 0xFFFF, None)
    LIVE_REGISTERS[MOTION_LIMIT_BASE + 4 * _species] = (0x0040, 0x7FFF, None)
ACTIVE_OFFSET = ACT_MODE - SH_MODE

# Framing states
IDLE = 0
IN_FRAME = 1
DROPPING = 2


@dataclass
class FrameContext:
    frame_num: int
    mode: int
    ion_count: int
    width: int
    height: int
    offset: int
    gain: int
    box_width: int
    taps: int
    threshold: int
    params: TrackParams
    species_count: int = 1
    tmpl_sizes: tuple = (9, 9, 9, 9)
    psf_widths: tuple = (0x18,) * 4
    fit_iters: int = 1
    tmpl_set: int = 0
    templates: tuple = ()
    match_threshold: int = 0x4000
    converge_threshold: int = 0x0010
    acquire_margin: int = 0x0800
    acquire_frames: int = 3
    reorder_margin: int = 0x0800
    reorder_frames: int = 2
    accept_key: tuple = (0, 0, 0)
    cal: object = None
    x0: int = 0
    y0: int = 0
    state: object = None
    motion_ctrl: int = 0
    motion_base: tuple = (0,) * MAX_SPECIES
    motion_converge: int = 0x40
    rot_center_x: int = 0
    rot_center_y: int = 0
    rot_step: int = 0


def template_location(addr):
    """(species, row, col) of a template table address, None when unmapped."""
    offset = addr - TMPL_BASE
    species = offset // TMPL_SPECIES_STRIDE
    row = offset % TMPL_SPECIES_STRIDE // TMPL_ROW_STRIDE
    col = offset % TMPL_ROW_STRIDE // 4
    if row >= TMPL_MAX_SIZE or col >= TMPL_MAX_SIZE:
        return None
    return species, row, col


class PxtModel:
    """Transaction-level model of the block seen at its ports."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.shadow = {addr: spec[0] for addr, spec in SHADOW_REGISTERS.items()}
        self.active = dict(self.shadow)
        self.live = {addr: spec[0] for addr, spec in LIVE_REGISTERS.items()}
        self.gates = [0xFFFF] * GATE_COUNT
        self.enable = 0
        self.commit_pending = False
        self.tmpl_set = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.ring_base = 0
        self.ring_slots = 2
        self.ring_head = 0
        self.ring_tail = 0
        self.count = {name: 0 for name in COUNTER_NAMES}
        self.write_errors_to_inject = 0
        self.tracker = Tracker()
        self.discriminator = state_model.StateDiscriminator()
        self.search = None
        self.frame_log = []
        self._records = []
        self._events = []
        self.beat_count = 0
        self.raise_count = 0

        # Templates: two sets of MAX_SPECIES 9x9 tables, undefined until written
        self.templates = np.zeros((2, MAX_SPECIES, TMPL_MAX_SIZE, TMPL_MAX_SIZE), dtype=np.int64)
        self.template_written = np.zeros(self.templates.shape, dtype=bool)
        self.sets_in_flight = set()

        # Frames accepted but not yet run past ingest, and where their ions come from
        self.pending = []
        self.ion_source = None

        # Host memory holding the calibration maps and the bad-pixel list
        self.cal_memory = None
        self.ion_mismatches = []
        self.ion_notes = []
        self.position_deviations = []
        self.motion_deviations = []
        self.motion_cases = Counter()

        # Framing
        self.state = IDLE
        self.next_frame_num = 0
        self.context = None
        self.column = 0
        self.line = 0
        self.pixels = None

    # Counters and interrupt

    def _bump(self, name, amount=1):
        self.count[name] = (self.count[name] + amount) & MASK32

    def _raise_irq(self, bits):
        self.irq_status |= bits

    def _next_key(self):
        self.raise_count += 1
        return (self.beat_count, self.raise_count, 0)

    def _event(self, kind, payload, frame_num, key=None):
        self._events.append((key or self._next_key(), make_event(kind, payload, frame_num)))

    def irq(self):
        self.flush()
        return int(bool(self.irq_status & self.irq_enable))

    def counters(self):
        self.flush()
        values = dict(self.count)
        values["CNT_FLAGGED_PIXELS"] = (values["CNT_FLAGGED_PIXELS"] + self._partial_flagged()) & MASK32
        return values

    def records(self):
        """Published records as (slot, frame_num, words)."""
        self.flush()
        return [(slot, frame_num, list(holder["words"])) for slot, frame_num, holder in self._records
                if holder["words"] is not None]

    def events(self):
        """Events in the order they are raised, for a stream never held."""
        self.flush()
        return [event for _, event in sorted(self._events, key=lambda item: item[0])]

    def fail_record_writes(self, count=1):
        """Make the next count records end with a non-OKAY write response."""
        self.write_errors_to_inject += count

    # APB

    def _in_frame(self):
        return self.state == IN_FRAME

    def _capture(self):
        self.active = dict(self.shadow)
        self.tmpl_set ^= 1
        self.commit_pending = False

    def write(self, addr, data, strb=0xF):
        """APB write, returns pslverr."""
        data &= MASK32
        if addr & 3 or strb != 0xF:
            return True
        if TMPL_BASE <= addr <= TMPL_END:
            return self._write_template(addr, data)
        if addr in SHADOW_REGISTERS:
            _, mask, check = SHADOW_REGISTERS[addr]
            if check and not check(data):
                return True
            self.shadow[addr] = data & mask
            return False
        if addr in LIVE_REGISTERS:
            _, mask, check = LIVE_REGISTERS[addr]
            if check and not check(data):
                return True
            self.live[addr] = data & mask
            return False
        if GATE_BASE <= addr < GATE_BASE + 4 * GATE_COUNT:
            self.gates[(addr - GATE_BASE) // 4] = data & 0xFFFF
            return False
        if addr == CTRL:
            self.enable = data & CTRL_ENABLE
            if data & CTRL_COMMIT:
                self.commit_pending = True
                if not self._in_frame():
                    self._capture()
            return False
        if addr == IRQ_STATUS:
            self.flush()
            self.irq_status &= ~data & IRQ_ALL
            return False
        if addr == IRQ_ENABLE:
            self.irq_enable = data & IRQ_ALL
            return False
        if addr == RING_BASE:
            if self.enable or self._in_frame() or data & 0x7FF:
                return True
            self.ring_base = data
            return False
        if addr == RING_SLOTS:
            slots = data & 0xFFFF
            if self.enable or self._in_frame() or slots < 2:
                return True
            self.ring_slots = slots
            self.ring_head = 0
            self.ring_tail = 0
            return False
        if addr == RING_TAIL:
            tail = data & 0xFFFF
            if tail >= self.ring_slots:
                return True
            self.ring_tail = tail
            return False
        return True

    def _write_template(self, addr, data):
        """A coefficient write into the inactive set, refused while a frame uses that set."""
        where = template_location(addr)
        if where is None:
            return True
        target = self.tmpl_set ^ 1
        busy = set(self.sets_in_flight)
        if self._in_frame():
            busy.add(self.context.tmpl_set)
        if target in busy:
            self.refuse_template_write()
            return True
        species, row, col = where
        self.templates[target, species, row, col] = _signed(data, 16)
        self.template_written[target, species, row, col] = True
        return False

    def refuse_template_write(self):
        self._bump("CNT_TMPL_REFUSED")
        self._raise_irq(IRQ_TMPL_REFUSED)

    def read(self, addr):
        """APB read, returns (data, pslverr)."""
        if addr & 3:
            return 0, True
        if TMPL_BASE <= addr <= TMPL_END:
            where = template_location(addr)
            if where is None:
                return 0, True
            species, row, col = where
            return int(self.templates[self.tmpl_set ^ 1, species, row, col]) & MASK32, False
        if addr in COUNTER_ADDRESSES or addr in (IRQ_STATUS, ROT_ANGLE, ROT_RATE):
            self.flush()
        if addr in SHADOW_REGISTERS:
            return self.shadow[addr], False
        if addr - ACTIVE_OFFSET in SHADOW_REGISTERS:
            return self.active[addr - ACTIVE_OFFSET], False
        if addr in LIVE_REGISTERS:
            return self.live[addr], False
        if GATE_BASE <= addr < GATE_BASE + 4 * GATE_COUNT:
            return self.gates[(addr - GATE_BASE) // 4], False
        if addr in COUNTER_ADDRESSES:
            return self.counters()[COUNTER_ADDRESSES[addr]], False
        simple = {
            ID: ID_VALUE,
            VERSION: VERSION_VALUE,
            CTRL: self.enable | int(self.commit_pending) << 1,
            STATUS: self._status(),
            IRQ_STATUS: self.irq_status,
            IRQ_ENABLE: self.irq_enable,
            RING_BASE: self.ring_base,
            RING_SLOTS: self.ring_slots,
            RING_HEAD: self.ring_head,
            RING_TAIL: self.ring_tail,
            ROT_ANGLE: self.tracker.rotation.theta,
            ROT_RATE: self.tracker.rotation.omega & MASK32,
        }
        if addr in simple:
            return simple[addr], False
        return 0, True

    def _status(self):
        # Records are decided at acceptance, so only a frame in ingest keeps the ring busy
        status = STATUS_COMMIT_PENDING if self.commit_pending else 0
        if self._in_frame():
            status |= STATUS_FRAME_ACTIVE | STATUS_RING_BUSY
        return status | self.tmpl_set << 2

    # Pixel stream

    def push_frame(self, frame):
        """Push one well-formed frame (H x W raw pixels)."""
        frame = np.asarray(frame, dtype=np.int64)
        height, width = frame.shape
        beats = np.zeros((height * width, 3), dtype=np.int64)
        beats[:, 0] = frame.ravel()
        beats[0, 1] = 1
        beats[width - 1::width, 2] = 1
        self.push_beats(beats)

    def push_beats(self, beats):
        """Take beats (tdata, tuser, tlast), as rows of an array or tuples."""
        if isinstance(beats, np.ndarray):
            beats = beats.tolist()
        for tdata, tuser, tlast in beats:
            self.beat_count += 1
            self._beat(int(tdata) & 0xFFFF, bool(tuser), bool(tlast))

    def _beat(self, tdata, tuser, tlast):
        if self.state == IN_FRAME:
            if tuser:
                cause = ERR_SOF_MID_LINE if self.column else ERR_LINE_COUNT
                self._abort(cause)
                if not self.enable:
                    self.state = DROPPING
                    return
                self._start_frame(tdata, tlast)
                return
            self._pixel(tdata, tlast)
            return
        # A pixel discarded while disabled leaves the framing dropping
        if not self.enable:
            self.state = DROPPING
            return
        if tuser:
            self._start_frame(tdata, tlast)
            return
        if self.state == IDLE:
            self._bump(ABORT_COUNTERS[ERR_MISSING_START])
            self._event(EV_ERROR, ERR_MISSING_START, self.next_frame_num)
            self._raise_irq(IRQ_MALFORMED)
            self.state = DROPPING

    def _start_frame(self, tdata, tlast):
        if not self.enable:
            return
        width = self.active[SH_WIN_SIZE] & 0x3FF
        height = self.active[SH_WIN_SIZE] >> 16 & 0xFF
        mode = self.active[SH_MODE]
        live = self.live
        threshold = _signed(live[DET_THRESHOLD], 24)
        skip = live[ASSIGN_SKIP]
        params = TrackParams(
            alpha=live[TRACK_GAIN] & 0xFF,
            beta=live[TRACK_GAIN] >> 8 & 0xFF,
            coast_limit=coast_limits(live[TRACK_COAST]),
            skip_site=skip & 0xFFFF,
            skip_ion=skip >> 16 & 0xFFFF,
            gates=tuple(self.gates),
            motion=MotionParams.from_registers(live),
            rotation=RotationParams.from_registers(live),
        )
        tmpl = self.active[SH_TMPL]
        psf = self.active[SH_PSF]
        self.context = FrameContext(
            frame_num=self.next_frame_num,
            mode=mode & 3,
            ion_count=mode >> 8 & 0x7F,
            width=width,
            height=height,
            offset=live[CAL_OFFSET],
            gain=live[CAL_GAIN],
            box_width=live[DET_BOX],
            taps=live[DET_TAPS],
            threshold=threshold,
            params=params,
            species_count=mode >> 16 & 0x7,
            tmpl_sizes=tuple(tmpl >> (4 * k) & 0xF for k in range(MAX_SPECIES)),
            psf_widths=tuple(psf >> (8 * k) & 0xFF for k in range(MAX_SPECIES)),
            fit_iters=mode >> 24 & 0x7,
            tmpl_set=self.tmpl_set,
            templates=tuple(self.templates[self.tmpl_set].copy()),
            match_threshold=live[MATCH_THRESHOLD],
            converge_threshold=live[FIT_CONVERGE],
            acquire_margin=live[ACQUIRE] & 0xFFFF,
            acquire_frames=live[ACQUIRE] >> 16 & 0xF,
            reorder_margin=live[REORDER] & 0xFFFF,
            reorder_frames=live[REORDER] >> 16 & 0xF,
            cal=cal_model.prepare(live, self.active, self.cal_memory),
            x0=self.active[SH_WIN_ORIGIN] & 0xFFFF,
            y0=self.active[SH_WIN_ORIGIN] >> 16 & 0xFFFF,
            state=state_model.StateParams.from_registers(live),
            motion_ctrl=live[MOTION_CTRL],
            motion_base=tuple(live[MOTION_BASE_BASE + 4 * s] for s in range(MAX_SPECIES)),
            motion_converge=live[MOTION_CONVERGE],
            rot_center_x=self.active[SH_ROT_CENTER_X],
            rot_center_y=self.active[SH_ROT_CENTER_Y],
            rot_step=self.active[SH_ROT_STEP],
        )
        self.next_frame_num = (self.next_frame_num + 1) & MASK32
        self._bump("CNT_FRAMES_SEEN")
        self.pixels = np.zeros((height, width), dtype=np.int64)
        self.column = 0
        self.line = 0
        self.state = IN_FRAME
        self._pixel(tdata, tlast)

    def _pixel(self, tdata, tlast):
        context = self.context
        last_column = self.column == context.width - 1
        if tlast and not last_column:
            # A start pixel with tlast is written before its abort, so its row 0 error comes first
            if self.line == 0 and self.column == 0:
                self._cal_row(context, 0)
            self._abort(ERR_SHORT_LINE)
            return
        if last_column and not tlast:
            self._abort(ERR_LONG_LINE)
            return
        if self.column == 0:
            self._cal_row(context, self.line)
        self.pixels[self.line, self.column] = tdata
        if not last_column:
            self.column += 1
            return
        self.column = 0
        self.line += 1
        if self.line == context.height:
            self._accept()

    def _written_pixels(self):
        if self.state != IN_FRAME:
            return None
        width = self.context.width
        return self.pixels.ravel()[:self.line * width + self.column]

    def _partial_flagged(self):
        written = self._written_pixels()
        if written is None or written.size == 0:
            return 0
        context = self.context
        if context.cal is not None:
            return flagged_count(context.cal.codes(self.pixels, written.size))
        return flagged_count(convert(written, context.offset, context.gain))

    def _cal_row(self, context, row):
        """Count a row that ingest calibrates with the global values after a read error."""
        if context.cal is None or row not in context.cal.error_rows:
            return
        self._bump("CNT_CAL_ERRORS")
        self._raise_irq(IRQ_CAL_ERROR)
        self._event(EV_ERROR, ERR_CAL, context.frame_num)

    def _end_frame(self):
        self._bump("CNT_FLAGGED_PIXELS", self._partial_flagged())
        self.state = IDLE
        if self.commit_pending:
            self._capture()

    def _abort(self, cause):
        self._bump(ABORT_COUNTERS[cause])
        self._event(EV_ERROR, cause, self.context.frame_num)
        self._raise_irq(IRQ_MALFORMED)
        self._end_frame()
        self.state = DROPPING

    def _accept(self):
        context = self.context
        # Count the whole frame as written before leaving the frame state
        self.line = context.height
        self.column = 0
        self._bump("CNT_FRAMES_ACCEPTED")
        self._end_frame()
        context.accept_key = self._next_key()
        raw = self.pixels
        if context.cal is not None:
            codes = context.cal.codes(raw).astype(np.int16)
        else:
            codes = convert(raw, context.offset, context.gain)
        candidates, cand_overflow = detect(codes, context.box_width, context.taps,
                                           context.threshold)
        if cand_overflow:
            self._bump("CNT_CAND_OVERFLOW")
            self._raise_irq(IRQ_CAND_OVERFLOW)
        holder = {"words": None}
        self._publish(context, holder)
        self.pending.append((context, codes, candidates, cand_overflow, holder))
        self.flush(partial=True)

    # Frame processing

    def flush(self, partial=False):
        """Run accepted frames through matcher, fitter, track table and search, in order.

        With an ion source, a frame waits until its ions were seen on the ion
        stream. partial stops at the first frame still waiting; otherwise a
        frame without seen ions is an error."""
        while self.pending:
            context, codes, candidates, cand_overflow, holder = self.pending[0]
            observed = None
            if self.ion_source is not None:
                observed = self.ion_source(context.frame_num)
                if observed is None:
                    if partial:
                        return
                    raise AssertionError(f"frame {context.frame_num}: accepted, but its ions never "
                                         "left the fitter")
            self.pending.pop(0)
            self._process(context, codes, candidates, cand_overflow, holder, observed)

    def close_generation(self):
        """A reset discards the frames in flight: keep what was seen, drop the rest.

        The records of dropped frames leave records() as well."""
        self.flush(partial=True)
        self.pending.clear()

    def _process(self, context, codes, candidates, cand_overflow, holder, observed):
        status = STATUS_CAND_OVERFLOW if cand_overflow else 0
        if context.cal is not None and context.cal.error_rows:
            status |= STATUS_CAL_ERROR
        fitted, ion_overflow, results = fit_candidates(context, codes, candidates)
        if observed is not None:
            ions, seen_status = ions_from_stream(observed)
            notes = []
            for message in compare_ions(context, codes, candidates, results, ions, seen_status,
                                        self.position_deviations, self.motion_deviations,
                                        self.motion_cases, notes):
                self.ion_mismatches.append((context.frame_num, message))
            self.ion_notes += [(context.frame_num, note) for note in notes]
            ion_overflow = bool(seen_status.get("ion_overflow", ion_overflow))
        else:
            ions = [fitted_ion.quantized() for fitted_ion in fitted]
        if ion_overflow:
            status |= STATUS_ION_OVERFLOW
        if ion_overflow or len(ions) > MAX_IONS:
            self._bump("CNT_ION_OVERFLOW")
        config = TrackConfig(mode=context.mode, ion_count=context.ion_count,
                             width=context.width, height=context.height,
                             x0=context.x0, y0=context.y0, rot_center_x=context.rot_center_x,
                             rot_center_y=context.rot_center_y, rot_step=context.rot_step)
        search = SearchParams(acquire_margin=context.acquire_margin,
                              acquire_frames=context.acquire_frames,
                              reorder_margin=context.reorder_margin,
                              reorder_frames=context.reorder_frames)

        # Discriminate on the tracks of the last job, before the track table takes the frame
        state_params = context.state or state_model.StateParams()
        state = self.discriminator.frame(context.frame_num, context.mode, context.ion_count,
                                         context.width, context.height, context.x0, context.y0,
                                         codes, state_params)
        result = self.tracker.process(context.frame_num, config, context.params, ions, status,
                                      search)
        fields = self.discriminator.take_job(result.job, state_params, state)
        base, sequence, _ = context.accept_key

        # The state report goes ahead of the frame's other events
        for number, payload in enumerate(state.report or []):
            self._event(EV_STATE_REPORT, payload, context.frame_num, key=(base, sequence, 0, number))
        rotation = result.rotation
        if rotation is not None:
            for name, bit in (("CNT_ROT_COASTED", ROT_COASTED), ("CNT_ROT_REJECTED", ROT_REJECTED),
                              ("CNT_ROT_LOST", ROT_LOST)):
                if rotation.status & bit:
                    self._bump(name)
            for number, payload in enumerate(rotation.events):
                self._event(EV_ROTATION, payload, context.frame_num, key=(base, sequence, 0, 100 + number))
        for number, site in enumerate(result.lost_sites):
            self._bump("CNT_IONS_LOST")
            self._raise_irq(IRQ_ION_LOST)
            self._event(EV_ION_LOST, site, context.frame_num, key=(base, sequence, 1 + number))
        for number, payload in enumerate(result.motion_events):
            self._event(EV_MOTION, payload, context.frame_num, key=(base, sequence, 1 + MAX_IONS, number))
        for number, (kind, payload) in enumerate(result.answer.events):
            if kind == EV_REORDER:
                self._bump("CNT_REORDERS")
                self._raise_irq(IRQ_REORDER)
            elif kind == EV_ORDER_ACQUIRED:
                self._raise_irq(IRQ_ORDER_ACQUIRED)
            self._event(kind, payload, context.frame_num, key=(base, sequence, 100 + number))
        words = list(result.words)
        for site, bits in enumerate(fields):
            words[4 + 2 * site] |= bits
        holder["words"] = words
        self.frame_log.append({
            "frame_num": context.frame_num,
            "codes": codes,
            "candidates": candidates,
            "cand_overflow": cand_overflow,
            "fitted": fitted,
            "ions": ions,
            "result": result,
            "state": state,
        })

    def _publish(self, context, holder):
        frame_num = context.frame_num
        base, sequence, _ = context.accept_key
        full = (self.ring_head + 1) % self.ring_slots == self.ring_tail
        if full:
            self._bump("CNT_RECORD_OVERFLOW")
            self._raise_irq(IRQ_OVERFLOW)
            return
        if self.write_errors_to_inject:
            self.write_errors_to_inject -= 1
            self._bump("CNT_WRITE_ERRORS")
            self._bump("CNT_RECORD_OVERFLOW")
            self._raise_irq(IRQ_WRITE_ERROR | IRQ_OVERFLOW)
            self._event(EV_ERROR, ERR_WRITE, frame_num, key=(base, sequence, 1000))
            return
        slot = self.ring_head
        self._records.append((slot, frame_num, holder))
        self.ring_head = (self.ring_head + 1) % self.ring_slots
        self._bump("CNT_RECORDS")
        self._raise_irq(IRQ_FRAME_DONE)
        self._event(EV_FRAME_DONE, slot, frame_num, key=(base, sequence, 1000))

    def slot_address(self, slot):
        return self.ring_base + 2048 * slot
