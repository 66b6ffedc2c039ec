# Pyroxenite-ICT reference model

from dataclasses import dataclass

import numpy as np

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
ACT_MODE = 0x060
ACT_TMPL = 0x064
ACT_PSF = 0x068
ACT_WIN_ORIGIN = 0x06C
ACT_WIN_SIZE = 0x070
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
RING_BASE = 0x0C0
RING_SLOTS = 0x0C4
RING_HEAD = 0x0C8
RING_TAIL = 0x0CC
GATE_BASE = 0x400
GATE_COUNT = 64
TMPL_BASE = 0x1000
TMPL_END = 0x1FFF

ID_VALUE = 0x50585431
VERSION_VALUE = 0x00010000
CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1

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

MAX_CANDIDATES = 128
MAX_IONS = 64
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


@dataclass
class TrackConfig:
    mode: int = 0
    ion_count: int = 1
    width: int = 128
    height: int = 64


@dataclass
class TrackParams:
    alpha: int = 0x80
    beta: int = 0x40
    coast_limit: int = 3
    skip_site: int = 0x100
    skip_ion: int = 0x100
    gates: tuple = (0xFFFF,) * GATE_COUNT


@dataclass
class TrackResult:
    words: list
    lost_sites: list
    match: list
    total_cost: int
    matched: int
    status: int
    ions: list
    costs: list


def ions_from_candidates(candidates):
    """Unfitted ions at the integer candidate positions."""
    return [Ion(x=x * 256, y=y * 256) for x, y, _, _ in candidates]


def cost_value(ion, pred_x, pred_y, gate):
    dx = ion.x - pred_x
    dy = ion.y - pred_y
    cost = min((dx * dx + dy * dy) >> 12, 0xFFFE)
    return COST_FORBIDDEN if cost > gate else cost


class Tracker:
    """Linear-chain track table, one call of process() per accepted frame."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.tracks = []
        self.previous_key = None

    def process(self, frame_num, config, params, ions, status=0):
        status &= ~(STATUS_ION_OVERFLOW | STATUS_TRACKS_CLEARED)
        if len(ions) > MAX_IONS:
            status |= STATUS_ION_OVERFLOW
        ions = list(ions[:MAX_IONS])
        if any(ion.crowded for ion in ions):
            status |= STATUS_CROWDED

        # Clear on a new mode or ion count
        key = (config.mode, config.ion_count)
        if key != self.previous_key:
            self.tracks = []
            status |= STATUS_TRACKS_CLEARED
        self.previous_key = key

        # Predict
        predictions = [
            (_saturate(t.x + t.vx, 20), _saturate(t.y + t.vy, 20)) for t in self.tracks
        ]

        # Sort ions by x, stable
        ions = sorted(ions, key=lambda ion: ion.x)

        # Cost and assignment
        costs = [
            [cost_value(ion, px, py, params.gates[i]) for ion in ions]
            for i, (px, py) in enumerate(predictions)
        ]
        match, total_cost = dp_assign(costs, params.skip_site, params.skip_ion, len(ions))

        # Update matched sites, coast the others
        survivors = []
        lost_sites = []
        used = set()
        for i, (track, (px, py)) in enumerate(zip(self.tracks, predictions)):
            j = match[i]
            track.new = False
            if j is not None:
                ion = ions[j]
                used.add(j)
                rx = ion.x - px
                ry = ion.y - py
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
            track.coast = min(track.coast + 1, 255)
            track.ion = None
            if track.coast > params.coast_limit:
                lost_sites.append(i)
            else:
                survivors.append(track)

        # Start new tracks from unmatched ions
        fresh = []
        for j, ion in enumerate(ions):
            if j in used:
                continue
            if len(survivors) + len(fresh) >= config.ion_count:
                break
            fresh.append(Track(x=ion.x, y=ion.y, species=ion.species, new=True, ion=ion))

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

        matched = sum(1 for j in match if j is not None)
        words = self.record_words(frame_num, config, status, len(ions), matched, total_cost)
        return TrackResult(words=words, lost_sites=lost_sites, match=match,
                           total_cost=total_cost, matched=matched, status=status,
                           ions=ions, costs=costs)

    def record_words(self, frame_num, config, status, ion_total, matched, total_cost):
        held = len(self.tracks)
        header = [
            (frame_num & MASK32)
            | (config.ion_count & 0xFF) << 32
            | (held & 0xFF) << 40
            | (ion_total & 0xFF) << 48
            | (config.mode & 1) << 56,
            (status & 0xFF) | (matched & 0xFF) << 8 | (total_cost & 0xFFFFFF) << 16,
            0,
            0,
        ]
        x_limit = config.width * 256 - 1
        y_limit = config.height * 256 - 1
        entries = []
        for site in range(config.ion_count):
            if site >= held:
                entries += [0, (site & 0x3F) << 32 | FLAG_EMPTY << 40]
                continue
            track = self.tracks[site]
            x = min(max(track.x, 0), x_limit)
            y = min(max(track.y, 0), y_limit)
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
            entries += [
                x | y << 32,
                score
                | margin << 16
                | (site & 0x3F) << 32
                | (track.species & 0x3) << 38
                | flags << 40
                | (track.coast & 0xFF) << 48,
            ]
        return header + entries


# Events

def make_event(kind, payload, frame_num, merged=0):
    return ((kind & 0xF) << 60 | (merged & 0xF) << 56
            | (payload & 0xFFFFFF) << 32 | (frame_num & MASK32))


def decode_event(event):
    """(kind, merged, payload, frame_num) of a 64-bit event."""
    return (event >> 60 & 0xF, event >> 56 & 0xF, event >> 32 & 0xFFFFFF, event & MASK32)


class EventQueue:
    """Event queue with pending registers, for a result stream that is held.

    Call raise_event() for each event in the order the block raises it and
    pop() for each beat the sequencer takes. The queue is tested for room
    after pending registers have moved in, before the new event.
    """

    def __init__(self, depth=EVENT_QUEUE_DEPTH):
        self.depth = depth
        self.queue = []
        self.pending = []
        self.dropped = 0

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
        for k, (pending_kind, count, _) in enumerate(self.pending):
            if pending_kind == kind:
                self.pending[k] = (kind, count + 1, event)
                return True
        self.pending.append((kind, 1, event))
        return True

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


def scheduled_events(raised, taken_before, depth=EVENT_QUEUE_DEPTH):
    """Beats seen for a given drain schedule.

    taken_before[k] is the number of beats the sequencer takes just before
    raised[k] is raised. Whatever is left drains at the end. Returns the
    beats in order and the number of frame-done events dropped.
    """
    queue = EventQueue(depth)
    beats = []
    for event, taken in zip(raised, taken_before):
        for _ in range(taken):
            beat = queue.pop()
            if beat is not None:
                beats.append(beat)
        queue.raise_event(event)
    return beats + queue.drain(), queue.dropped


def held_stream_events(raised, depth=EVENT_QUEUE_DEPTH):
    """Beats seen when every event in raised is raised while the stream is held.

    Returns the beats in order and the number of frame-done events dropped.
    """
    queue = EventQueue(depth)
    for event in raised:
        queue.raise_event(event)
    return queue.drain(), queue.dropped


# Registers

def _mode_ok(value):
    ion_count = value >> 8 & 0x7F
    species = value >> 16 & 0x7
    fit_iters = value >> 24 & 0x7
    return 1 <= ion_count <= 64 and 1 <= species <= 4 and 1 <= fit_iters <= 4


def _tmpl_ok(value):
    return all((value >> (4 * n) & 0xF) in (5, 7, 9) for n in range(4))


def _win_size_ok(value):
    return 16 <= (value & 0x3FF) <= 512 and 8 <= (value >> 16 & 0xFF) <= 128


def _box_ok(value):
    box = value & 0xF
    return box % 2 == 1 and 3 <= box <= 15


# address: (reset, mask, check)
SHADOW_REGISTERS = {
    SH_MODE: (0x01010100, 0x07077F01, _mode_ok),
    SH_TMPL: (0x00009999, 0x0000FFFF, _tmpl_ok),
    SH_PSF: (0x18181818, MASK32, None),
    SH_WIN_ORIGIN: (0x00000000, MASK32, None),
    SH_WIN_SIZE: (0x00400080, 0x00FF03FF, _win_size_ok),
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
    TRACK_COAST: (3, 0xFF, None),
    ASSIGN_SKIP: (0x01000100, MASK32, None),
    ACQUIRE: (0x00030800, 0xFFFFF, None),
    REORDER: (0x00020800, 0xFFFFF, None),
    FIT_CONVERGE: (0x0010, 0xFFFF, None),
}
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
        self.frame_log = []
        self._records = []
        self._events = []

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

    def _event(self, kind, payload, frame_num):
        self._events.append(make_event(kind, payload, frame_num))

    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def counters(self):
        values = dict(self.count)
        values["CNT_FLAGGED_PIXELS"] = (values["CNT_FLAGGED_PIXELS"] + self._partial_flagged()) & MASK32
        return values

    def records(self):
        """Published records as (slot, frame_num, words)."""
        return list(self._records)

    def events(self):
        """Events in the order they are raised, for a stream never held."""
        return list(self._events)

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
            self.irq_status &= ~data & IRQ_ALL
            return False
        if addr == IRQ_ENABLE:
            self.irq_enable = data & IRQ_ALL
            return False
        if addr == RING_BASE:
            if self.enable or data & 0x7FF:
                return True
            self.ring_base = data
            return False
        if addr == RING_SLOTS:
            slots = data & 0xFFFF
            if self.enable or slots < 2:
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

    def read(self, addr):
        """APB read, returns (data, pslverr)."""
        if addr & 3:
            return 0, True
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
            STATUS: int(self.commit_pending) | int(self._in_frame()) << 1 | self.tmpl_set << 2,
            IRQ_STATUS: self.irq_status,
            IRQ_ENABLE: self.irq_enable,
            RING_BASE: self.ring_base,
            RING_SLOTS: self.ring_slots,
            RING_HEAD: self.ring_head,
            RING_TAIL: self.ring_tail,
        }
        if addr in simple:
            return simple[addr], False
        return 0, True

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
            coast_limit=live[TRACK_COAST] & 0xFF,
            skip_site=skip & 0xFFFF,
            skip_ion=skip >> 16 & 0xFFFF,
            gates=tuple(self.gates),
        )
        self.context = FrameContext(
            frame_num=self.next_frame_num,
            mode=mode & 1,
            ion_count=mode >> 8 & 0x7F,
            width=width,
            height=height,
            offset=live[CAL_OFFSET],
            gain=live[CAL_GAIN],
            box_width=live[DET_BOX],
            taps=live[DET_TAPS],
            threshold=threshold,
            params=params,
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
            self._abort(ERR_SHORT_LINE)
            return
        if last_column and not tlast:
            self._abort(ERR_LONG_LINE)
            return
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
        return flagged_count(convert(written, context.offset, context.gain))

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
        self._process(context, self.pixels)

    # Frame processing

    def _process(self, context, raw):
        codes = convert(raw, context.offset, context.gain)
        candidates, cand_overflow = detect(codes, context.box_width, context.taps,
                                           context.threshold)
        status = 0
        if cand_overflow:
            status |= STATUS_CAND_OVERFLOW
            self._bump("CNT_CAND_OVERFLOW")
            self._raise_irq(IRQ_CAND_OVERFLOW)
        ions = ions_from_candidates(candidates)
        if len(ions) > MAX_IONS:
            self._bump("CNT_ION_OVERFLOW")
        config = TrackConfig(mode=context.mode, ion_count=context.ion_count,
                             width=context.width, height=context.height)
        result = self.tracker.process(context.frame_num, config, context.params, ions, status)
        for site in result.lost_sites:
            self._bump("CNT_IONS_LOST")
            self._raise_irq(IRQ_ION_LOST)
            self._event(EV_ION_LOST, site, context.frame_num)
        self.frame_log.append({
            "frame_num": context.frame_num,
            "codes": codes,
            "candidates": candidates,
            "cand_overflow": cand_overflow,
            "result": result,
        })
        self._publish(context.frame_num, result.words)

    def _publish(self, frame_num, words):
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
            self._event(EV_ERROR, ERR_WRITE, frame_num)
            return
        slot = self.ring_head
        self._records.append((slot, frame_num, list(words)))
        self.ring_head = (self.ring_head + 1) % self.ring_slots
        self._bump("CNT_RECORDS")
        self._raise_irq(IRQ_FRAME_DONE)
        self._event(EV_FRAME_DONE, slot, frame_num)

    def slot_address(self, slot):
        return self.ring_base + 2048 * slot
