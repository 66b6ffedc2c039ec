"""Model of the track table, written from the Track table and assignment chapter."""

import os
import sys
from dataclasses import dataclass, field

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "assign"))

from assign_model import dp_reference

FORBIDDEN = 0xFFFF
MAX_IONS = 64
MAX_SPECIES = 4
EV_MOTION = 7

# Motion flags of an ion, as the fitter sends them
EST_SATURATED = 0x01
EST_SINGULAR = 0x02
EST_CLIPPED = 0x04
EST_CONVERGED = 0x08
EST_ESTIMATED = 0x10
EST_REFUSED = EST_CLIPPED | EST_SINGULAR | EST_SATURATED


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


@dataclass
class Ion:
    x: int
    y: int
    species: int = 0
    best: int = 0
    margin: int = 0
    flags: int = 0x8  # [3] unfitted, [2] converged, [1] clipped, [0] crowded
    vx: int = 0  # micromotion estimate, signed Q5.9
    vy: int = 0
    est: int = 0  # motion flags, EST_*


@dataclass
class Track:
    x: int
    y: int
    vx: int = 0
    vy: int = 0
    coast: int = 0
    species: int = 0
    kind: str = "new"
    ion: Ion = None
    origin: int = None
    mean_x: int = 0  # micromotion averages, signed Q5.16
    mean_y: int = 0
    count: int = 0
    alarm: bool = False


@dataclass
class Live:
    alpha: int = 0x80
    beta: int = 0x40
    coast_limit: object = 3  # one limit for every species, or one per species
    skip_site: int = 0x100
    skip_ion: int = 0x100
    gate: list = field(default_factory=lambda: [0xFFFF] * MAX_IONS)
    rounds: int = 0  # MOTION_CTRL.ROUNDS
    enable: int = 0  # MOTION_CTRL.ENABLE, one bit per species
    rate: object = 3  # MOTION_RATE, one k for every species or one per species
    limit: object = 0x40  # MOTION_LIMIT, one for every species or one per species

    def limits(self):
        if isinstance(self.coast_limit, int):
            return (self.coast_limit,) * MAX_SPECIES
        return tuple(self.coast_limit)

    def coast_word(self):
        return sum(limit << (8 * species) for species, limit in enumerate(self.limits()))

    def rates(self):
        return (self.rate,) * MAX_SPECIES if isinstance(self.rate, int) else tuple(self.rate)

    def alarm_limits(self):
        return (self.limit,) * MAX_SPECIES if isinstance(self.limit, int) else tuple(self.limit)

    def motion_on(self, species):
        return self.rounds != 0 and bool((self.enable >> species) & 1)


@dataclass
class Frame:
    frame_num: int
    ions: list
    mode: int = 0
    ion_count: int = 8
    width: int = 128
    height: int = 64
    status: int = 0  # [0] aborted, [1] cal error, [2] cand overflow, [3] ion overflow, [5] reserved
    x0: int = 0
    y0: int = 0


@dataclass
class Site:
    site: int
    origin: int
    fresh: bool
    species: int
    confirmed: bool
    conf_species: int
    pred_x: int
    pred_y: int


@dataclass
class Job:
    frame_num: int
    mode: int
    ion_count: int
    x0: int
    y0: int
    cleared: bool
    sites: list


def cost_of(track_pred, ion, gate):
    dx = ion.x - track_pred[0]
    dy = ion.y - track_pred[1]
    cost = min((dx * dx + dy * dy) >> 12, 0xFFFE)
    return FORBIDDEN if cost > gate else cost


def motion_step(track, live):
    """Micromotion averages and alarm of one held track; return +1 for a rise, -1 for a fall."""
    if not live.motion_on(track.species):
        track.mean_x = track.mean_y = track.count = 0
        track.alarm = False
        return 0
    k = live.rates()[track.species]
    limit = live.alarm_limits()[track.species]
    ion = track.ion if track.kind != "coast" else None
    if ion is not None and ion.est & EST_ESTIMATED and not ion.est & EST_REFUSED:
        shift = min(k, track.count.bit_length())
        track.mean_x += (ion.vx * 128 - track.mean_x) >> shift
        track.mean_y += (ion.vy * 128 - track.mean_y) >> shift
        track.count = min(track.count + 1, 255)
    total = (track.mean_x >> 7) + (track.mean_y >> 7)
    if not track.alarm and track.count >= (1 << k) and total >= limit:
        track.alarm = True
        return 1
    if track.alarm and 4 * total < 3 * limit:
        track.alarm = False
        return -1
    return 0


def motion_word(track, live):
    """The record's motion word of a held track."""
    if not live.motion_on(track.species):
        return 0
    word = ((track.mean_x >> 7) & 0x3FFF) | (((track.mean_y >> 7) & 0x3FFF) << 14)
    if track.kind != "coast":
        ion = track.ion
        word |= ((ion.vx & 0x3FFF) << 28) | ((ion.vy & 0x3FFF) << 42) | ((ion.est & 0x1F) << 56)
    return word | (int(track.alarm) << 61)


class TrackModel:
    def __init__(self):
        self.tracks = []
        self.first = True
        self.prev = None
        self.prev_origin = None
        self.job = None

    def frame(self, frame, live):
        """Process one frame; return (record words, lost sites, motion events) or None if discarded.

        A motion event is (site, rising).

        The job sent to the state discriminator is left in self.job."""
        if frame.status & 1:
            return None
        kept = frame.ions[:MAX_IONS]
        overflow = len(frame.ions) > MAX_IONS or bool(frame.status & 0x8)

        cleared = self.first or self.prev != (frame.mode, frame.ion_count)
        self.first = False
        self.prev = (frame.mode, frame.ion_count)
        if cleared:
            self.tracks = []

        # Shift tracks by a move of the window origin
        if self.prev_origin is not None and (frame.x0, frame.y0) != self.prev_origin:
            dx = (frame.x0 - self.prev_origin[0]) << 8
            dy = (frame.y0 - self.prev_origin[1]) << 8
            for t in self.tracks:
                t.x = sat(t.x - dx, 20)
                t.y = sat(t.y - dy, 20)
        self.prev_origin = (frame.x0, frame.y0)

        preds = [(sat(t.x + t.vx, 20), sat(t.y + t.vy, 20)) for t in self.tracks]
        ions = sorted(kept, key=lambda ion: ion.x)  # stable
        sites, count = len(self.tracks), len(ions)
        cost = [[cost_of(preds[i], ions[j], live.gate[i]) for j in range(count)] for i in range(sites)]
        total, match = dp_reference(cost, sites, count, live.skip_site, live.skip_ion)

        survivors = []
        lost = []
        used = set()
        matched = 0
        limits = live.limits()
        for i, t in enumerate(self.tracks):
            t.origin = i
            px, py = preds[i]
            j = match[i] if sites else None
            if j is not None:
                ion = ions[j]
                used.add(j)
                matched += 1
                rx, ry = ion.x - px, ion.y - py
                t.x = sat(px + ((live.alpha * rx + 128) >> 8), 20)
                t.y = sat(py + ((live.alpha * ry + 128) >> 8), 20)
                t.vx = sat(t.vx + ((live.beta * rx + 128) >> 8), 16)
                t.vy = sat(t.vy + ((live.beta * ry + 128) >> 8), 16)
                t.coast = 0
                t.kind = "match"
                t.species = ion.species
                t.ion = ion
                survivors.append(t)
            else:
                t.x, t.y = px, py
                t.vx, t.vy = 0, 0
                t.coast = min(t.coast + 1, 255)
                t.kind = "coast"
                t.ion = None
                if t.coast > limits[t.species]:
                    lost.append(i)
                else:
                    survivors.append(t)

        fresh = []
        for j, ion in enumerate(ions):
            if j not in used and len(survivors) + len(fresh) < frame.ion_count:
                fresh.append(Track(x=ion.x, y=ion.y, species=ion.species, kind="new", ion=ion))

        merged = []
        a, b = 0, 0
        while a < len(survivors) or b < len(fresh):
            if a == len(survivors) or (b < len(fresh) and fresh[b].x < survivors[a].x):
                merged.append(fresh[b])
                b += 1
            else:
                merged.append(survivors[a])
                a += 1
        self.tracks = merged
        changes = [motion_step(t, live) for t in merged]
        motion_events = [(n, change > 0) for n, change in enumerate(changes) if change]
        self.job = Job(
            frame_num=frame.frame_num, mode=frame.mode, ion_count=frame.ion_count, x0=frame.x0,
            y0=frame.y0, cleared=cleared,
            sites=[Site(site=n, origin=t.origin or 0, fresh=t.origin is None, species=t.species,
                        confirmed=False, conf_species=0, pred_x=sat(t.x + t.vx, 20),
                        pred_y=sat(t.y + t.vy, 20))
                   for n, t in enumerate(merged)])

        status = (frame.status & 0x6) | (0x8 if overflow else 0) | (0x10 if cleared else 0)
        words = [
            frame.frame_num
            | (frame.ion_count << 32)
            | (len(merged) << 40)
            | (len(kept) << 48)
            | (frame.mode << 56),
            status | (matched << 8) | (total << 16),
            0,
            0,
        ]
        max_x = frame.width * 256 - 1
        max_y = frame.height * 256 - 1
        for n in range(frame.ion_count):
            if n >= len(merged):
                words += [0, (n << 32) | (1 << 46)]
                continue
            t = merged[n]
            x = max(0, min(max_x, t.x))
            y = max(0, min(max_y, t.y))
            seen = t.kind != "coast"
            flags = (1 if seen else 2) | (4 if t.kind == "new" else 0)
            best = margin = 0
            if seen:
                flags |= ((t.ion.flags >> 3) & 1) << 3  # unfitted
                flags |= ((t.ion.flags >> 2) & 1) << 4  # converged
                flags |= ((t.ion.flags >> 1) & 1) << 5  # clipped
                best, margin = t.ion.best & 0xFFFF, t.ion.margin & 0xFFFF
            words += [
                x | (y << 32),
                best | (margin << 16) | (n << 32) | (t.species << 38) | (flags << 40) | (t.coast << 48),
            ]
        for n in range(frame.ion_count):
            words.append(motion_word(merged[n], live) if n < len(merged) else 0)
        # Rotation words, 0 outside rotating mode
        words += [0, 0]
        return words, lost, motion_events


@dataclass
class Answer:
    word2: int = 0
    word3: int = 0
    conf: list = field(default_factory=list)  # per site after the merge
    species: list = field(default_factory=list)


class SearchStub:
    """The permutation search as the bench stands in for it.

    Entries follow the sites by their origin, every unconfirmed present site
    acquires its ion's species in the frame, and a reorder is declared only when
    a test asks for one with declare(). Word 2 and 3 fields that only the search
    computes (gains, runner-up) are whatever the test gives."""

    def __init__(self):
        self.entries = []  # (confirmed, species) per site
        self.pending = None

    def declare(self, code, order, gain=1, streak=1):
        """Declare a reorder in the next frame: site i takes the entry of site order[i]."""
        self.pending = (code, list(order), gain, streak)

    def frame(self, job, tracks):
        """Answer of one tracked frame, from the model's job and its tracks after the merge."""
        if job.cleared:
            self.entries = []
        previous = self.entries
        self.entries = [(False, 0) if site.fresh else previous[site.origin] for site in job.sites]
        word2 = 0
        if self.pending is not None:
            code, order, gain, streak = self.pending
            self.pending = None
            assert sorted(order) == list(range(len(self.entries))), f"order {order}"
            self.entries = [self.entries[k] for k in order]
            word2 = code | (1 << 27) | (streak << 28) | ((gain & 0xFFFFFF) << 32) | (1 << 56)
        acquired = False
        for n, track in enumerate(tracks):
            if not self.entries[n][0] and track.kind != "coast":
                self.entries[n] = (True, track.species)
                acquired = True
        if acquired:
            word2 |= 1 << 57
        confirmed = sum(conf for conf, _ in self.entries)
        return Answer(word2=word2, word3=confirmed << 56,
                      conf=[conf for conf, _ in self.entries],
                      species=[species if conf else 0 for conf, species in self.entries])


def swap_code(kind, a, b=0):
    """Hypothesis code of a swap (kind 1, b unused) or a 2D exchange (kind 6)."""
    return (kind << 24) | (a << 18) | (b << 12)
