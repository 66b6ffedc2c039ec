# State discriminator model

from dataclasses import dataclass, field

import numpy as np

MAX_SPECIES = 4
COUNT_BITS = 20
RECORD_COUNT_BITS = 14
CODE_MAX = 32767
CODE_MIN = -32768
TRACKS_PER_REPORT = 10
EV_STATE_REPORT = 6
MODE_ROTATING = 2
FRAME_MASK = 0xFFFFFFFF

# Register addresses and reset values
STATE_ENABLE = 0x180
STATE_APERTURE = 0x184
STATE_WEIGHT = 0x188
STATE_RATE = 0x18C
STATE_DARK_BASE = 0x190
STATE_BRIGHT_BASE = 0x1A0
STATE_BAND_BASE = 0x1B0

STATE_DARK = tuple(STATE_DARK_BASE + 4 * n for n in range(MAX_SPECIES))
STATE_BRIGHT = tuple(STATE_BRIGHT_BASE + 4 * n for n in range(MAX_SPECIES))
STATE_BAND = tuple(STATE_BAND_BASE + 4 * n for n in range(MAX_SPECIES))

# Record entry word 0
RECORD_COUNT_SHIFT = 18
RECORD_BRIGHT = 1 << 50
RECORD_DISCRIMINATED = 1 << 51
RECORD_CLIPPED = 1 << 52
RECORD_SATURATED = 1 << 53
RECORD_STATE_MASK = ((1 << RECORD_COUNT_BITS) - 1) << RECORD_COUNT_SHIFT | 0xF << 50


def entry_words(words):
    """Word 0 of each entry of a record: words 4 + 2n for the N = ION_COUNT entries."""
    return words[4:4 + 2 * (words[0] >> 32 & 0xFF):2]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return min(max(value, low), high)


def _aperture_ok(value):
    return all((value >> (4 * n) & 0xF) in (1, 3, 5, 7, 9) for n in range(MAX_SPECIES))


def _band_ok(value):
    return (value & 0xFFFF) <= (value >> 16 & 0xFFFF)


# address: (reset, mask, check)
STATE_REGISTERS = {
    STATE_ENABLE: (0, 0xF, None),
    STATE_APERTURE: (0x00005555, 0xFFFF, _aperture_ok),
    STATE_WEIGHT: (0x80808080, 0xFFFFFFFF, None),
    STATE_RATE: (0x00002222, 0xFFFF, None),
}
for _n in range(MAX_SPECIES):
    STATE_REGISTERS[STATE_DARK[_n]] = (0, 0xFFFFF, None)
    STATE_REGISTERS[STATE_BRIGHT[_n]] = (0x00000640, 0xFFFFF, None)
    STATE_REGISTERS[STATE_BAND[_n]] = (0x3E800100, 0xFFFFFFFF, _band_ok)


@dataclass
class StateParams:
    """The STATE_* registers as one frame samples them."""
    enable: int = 0
    aperture: tuple = (5,) * MAX_SPECIES
    weight: tuple = (0x80,) * MAX_SPECIES
    rate: tuple = (2,) * MAX_SPECIES
    dark: tuple = (0,) * MAX_SPECIES
    bright: tuple = (0x640,) * MAX_SPECIES
    band_low: tuple = (0x100,) * MAX_SPECIES
    band_high: tuple = (0x3E80,) * MAX_SPECIES

    def enabled(self, species):
        return bool(self.enable >> species & 1)

    @classmethod
    def from_registers(cls, registers):
        """Fields of a dict of STATE_* register values by address."""
        aperture = registers[STATE_APERTURE]
        weight = registers[STATE_WEIGHT]
        rate = registers[STATE_RATE]
        return cls(
            enable=registers[STATE_ENABLE] & 0xF,
            aperture=tuple(aperture >> (4 * n) & 0xF for n in range(MAX_SPECIES)),
            weight=tuple(weight >> (8 * n) & 0xFF for n in range(MAX_SPECIES)),
            rate=tuple(rate >> (4 * n) & 0xF for n in range(MAX_SPECIES)),
            dark=tuple(signed(registers[STATE_DARK[n]], COUNT_BITS) for n in range(MAX_SPECIES)),
            bright=tuple(signed(registers[STATE_BRIGHT[n]], COUNT_BITS) for n in range(MAX_SPECIES)),
            band_low=tuple(registers[STATE_BAND[n]] & 0xFFFF for n in range(MAX_SPECIES)),
            band_high=tuple(registers[STATE_BAND[n]] >> 16 & 0xFFFF for n in range(MAX_SPECIES)),
        )

    def registers(self):
        """Register values by address that program these fields."""
        values = {
            STATE_ENABLE: self.enable & 0xF,
            STATE_APERTURE: sum((a & 0xF) << (4 * n) for n, a in enumerate(self.aperture)),
            STATE_WEIGHT: sum((w & 0xFF) << (8 * n) for n, w in enumerate(self.weight)),
            STATE_RATE: sum((k & 0xF) << (4 * n) for n, k in enumerate(self.rate)),
        }
        for n in range(MAX_SPECIES):
            values[STATE_DARK[n]] = self.dark[n] & 0xFFFFF
            values[STATE_BRIGHT[n]] = self.bright[n] & 0xFFFFF
            values[STATE_BAND[n]] = (self.band_low[n] & 0xFFFF) | (self.band_high[n] & 0xFFFF) << 16
        return values


# Aperture

def aperture_centre(pred_x, pred_y, dx0=0, dy0=0):
    """Rounded prediction, corrected for a move of the window origin."""
    return ((pred_x + 128) >> 8) - dx0, ((pred_y + 128) >> 8) - dy0


def aperture_sum(codes, cx, cy, side):
    """Count C (Q15.4, saturated to 20 bits), clipped and saturated flags of one aperture."""
    codes = np.asarray(codes)
    if codes.dtype == np.uint16:
        codes = codes.view(np.int16)
    height, width = codes.shape
    half = (side - 1) // 2
    x_low, x_high = cx - half, cx + half
    y_low, y_high = cy - half, cy + half
    clipped = x_low < 0 or y_low < 0 or x_high >= width or y_high >= height
    xa, xb = max(x_low, 0), min(x_high, width - 1)
    ya, yb = max(y_low, 0), min(y_high, height - 1)
    if xa > xb or ya > yb:
        return 0, clipped, False
    inside = codes[ya:yb + 1, xa:xb + 1].astype(np.int64)
    total = int(inside.sum())
    saturated = bool(np.any((inside == CODE_MAX) | (inside == CODE_MIN)))
    return saturate(total, COUNT_BITS), clipped, saturated


# Threshold and levels, bit exact

def threshold(dark, bright, weight):
    return dark + ((weight * (bright - dark)) >> 8)


def classify(count, dark, bright, weight, rate, band_low, band_high, hold):
    """(bright bit, threshold, new dark, new bright) of one discriminated track."""
    thr = threshold(dark, bright, weight)
    is_bright = count >= thr
    if rate == 0 or hold:
        return is_bright, thr, dark, bright
    dark1, bright1 = dark, bright
    if is_bright:
        bright1 = bright + ((count - bright) >> rate)
    else:
        dark1 = dark + ((count - dark) >> rate)
    if bright1 - dark1 > band_high:
        if is_bright:
            dark1 = bright1 - band_high
        else:
            bright1 = dark1 + band_high
    elif bright1 - dark1 < band_low:
        if is_bright:
            dark1 = bright1 - band_low
        else:
            bright1 = dark1 + band_low
    return is_bright, thr, saturate(dark1, COUNT_BITS), saturate(bright1, COUNT_BITS)


# The same algorithm with levels and threshold in float64

def classify_float(count, dark, bright, weight, rate, band_low, band_high, hold):
    limit = float(1 << (COUNT_BITS - 1))
    thr = dark + weight / 256.0 * (bright - dark)
    is_bright = count >= thr
    if rate == 0 or hold:
        return is_bright, thr, dark, bright
    dark1, bright1 = dark, bright
    if is_bright:
        bright1 = bright + (count - bright) / 2.0 ** rate
    else:
        dark1 = dark + (count - dark) / 2.0 ** rate
    if bright1 - dark1 > band_high:
        if is_bright:
            dark1 = bright1 - band_high
        else:
            bright1 = dark1 + band_high
    elif bright1 - dark1 < band_low:
        if is_bright:
            dark1 = bright1 - band_low
        else:
            bright1 = dark1 + band_low
    dark1 = min(max(dark1, -limit), limit - 1)
    bright1 = min(max(bright1, -limit), limit - 1)
    return is_bright, thr, dark1, bright1


# Report and record fields

@dataclass
class TrackState:
    """Result of one track of a frame."""
    discriminated: bool = False
    bright: bool = False
    count: int = 0
    clipped: bool = False
    saturated: bool = False
    threshold: float = 0
    dark: float = 0
    bright_level: float = 0
    species: int = 0
    centre: tuple = (0, 0)

    def record_bits(self):
        """State fields of record entry word 0, 0 for a track not discriminated."""
        if not self.discriminated:
            return 0
        count = saturate(int(self.count) >> 4, RECORD_COUNT_BITS) & ((1 << RECORD_COUNT_BITS) - 1)
        return (count << RECORD_COUNT_SHIFT
                | (RECORD_BRIGHT if self.bright else 0)
                | RECORD_DISCRIMINATED
                | (RECORD_CLIPPED if self.clipped else 0)
                | (RECORD_SATURATED if self.saturated else 0))


def report_payloads(tracks):
    """Payloads of the report series for the track results of one frame."""
    held = len(tracks)
    count = max(1, -(-held // TRACKS_PER_REPORT))
    payloads = []
    for number in range(count):
        bits = 0
        for j in range(TRACKS_PER_REPORT):
            t = number * TRACKS_PER_REPORT + j
            if t < held and tracks[t].discriminated:
                bits |= (int(tracks[t].bright) | 2) << (2 * j)
        payloads.append(bits | number << 20 | int(number == count - 1) << 23)
    return payloads


def report_event(payload, frame_num):
    return EV_STATE_REPORT << 60 | (payload & 0xFFFFFF) << 32 | (frame_num & 0xFFFFFFFF)


def decode_report(payload):
    """(number, last, [(bright, discriminated)] * 10) of a report payload."""
    pairs = [(payload >> (2 * j) & 1, payload >> (2 * j + 1) & 1) for j in range(TRACKS_PER_REPORT)]
    return payload >> 20 & 0x7, payload >> 23 & 1, pairs


def stale_job(job, mode, frame_num):
    """True in rotating mode when the job is not that of the frame just before."""
    return mode == MODE_ROTATING and (job.frame_num + 1) & FRAME_MASK != frame_num & FRAME_MASK


# Levels across frames

@dataclass
class LevelPair:
    key: tuple
    dark: float
    bright: float


def site_species(site):
    """Species of a track for discrimination: confirmed species, else the track's."""
    return site.conf_species if site.confirmed else site.species


def site_key(site):
    return (bool(site.confirmed), site_species(site))


@dataclass
class FrameState:
    frame_num: int
    tracks: list
    report: list = None
    job_frame: int = None
    fields: list = field(default_factory=list)


class StateDiscriminator:
    """Levels per site of the last job and the frame steps, bit exact or in float64.

    For each frame, call frame() with the frame's codes before the track
    table processes it, then take_job() with the job that the track table
    sends for that frame."""

    def __init__(self, exact=True):
        self.exact = exact
        self.reset()

    def reset(self):
        self.job = None
        self.levels = []
        self.history = []

    def _classify(self, *arguments):
        return (classify if self.exact else classify_float)(*arguments)

    def frame(self, frame_num, mode, ion_count, width, height, x0, y0, codes, params):
        """Classify the tracks of the last job on one accepted frame and update their levels."""
        job = self.job
        held = 0
        # A job whose frame declared the rotation lost leaves no tracks, as a mode change does
        if job is not None and job.mode == mode and job.ion_count == ion_count \
                and not getattr(job, "clear_next", False):
            held = len(job.sites)
        dx0 = x0 - job.x0 if job is not None else 0
        dy0 = y0 - job.y0 if job is not None else 0
        codes = np.asarray(codes)
        tracks = []
        for t in range(held):
            site = job.sites[t]
            species = site_species(site)
            result = TrackState(species=species)
            tracks.append(result)
            if not params.enabled(species) or stale_job(job, mode, frame_num):
                continue
            cx, cy = aperture_centre(site.pred_x, site.pred_y, dx0, dy0)
            count, clipped, saturated = aperture_sum(codes[:height, :width], cx, cy, params.aperture[species])
            level = self.levels[t]
            is_bright, thr, dark, bright = self._classify(
                count, level.dark, level.bright, params.weight[species], params.rate[species],
                params.band_low[species], params.band_high[species], clipped or saturated)
            level.dark, level.bright = dark, bright
            result.discriminated = True
            result.bright = bool(is_bright)
            result.count = count
            result.clipped = clipped
            result.saturated = saturated
            result.threshold = thr
            result.dark = dark
            result.bright_level = bright
            result.centre = (cx, cy)
        report = report_payloads(tracks) if params.enable else None
        state = FrameState(frame_num=frame_num, tracks=tracks, report=report,
                           job_frame=job.frame_num if job is not None else None)
        self.history.append(state)
        return state

    def take_job(self, job, params, state=None):
        """Move the levels to the job's sites; returns the record bits of every site."""
        tracks = state.tracks if state is not None else []
        old = self.levels
        old_sites = self.job.sites if self.job is not None else []
        levels = []
        fields = []
        for site in job.sites:
            key = site_key(site)
            species = site_species(site)
            origin = None if site.fresh else site.origin
            if origin is not None and origin < len(old) and site_key(old_sites[origin]) == key:
                pair = old[origin]
                levels.append(LevelPair(key, pair.dark, pair.bright))
            else:
                levels.append(LevelPair(key, params.dark[species], params.bright[species]))
            if origin is not None and origin < len(tracks):
                fields.append(tracks[origin].record_bits())
            else:
                fields.append(0)
        self.job = job
        self.levels = levels
        if state is not None:
            state.fields = fields
        return fields

    def level_table(self):
        """(key, dark, bright) of every site of the last job."""
        return [(pair.key, pair.dark, pair.bright) for pair in self.levels]
