"""Model of the track table, written from the Track table and assignment chapter."""

import os
import sys
from dataclasses import dataclass, field

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "assign"))

from assign_model import dp_reference

FORBIDDEN = 0xFFFF
MAX_IONS = 64
MAX_SPECIES = 4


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


@dataclass
class Live:
    alpha: int = 0x80
    beta: int = 0x40
    coast_limit: object = 3  # one limit for every species, or one per species
    skip_site: int = 0x100
    skip_ion: int = 0x100
    gate: list = field(default_factory=lambda: [0xFFFF] * MAX_IONS)

    def limits(self):
        if isinstance(self.coast_limit, int):
            return (self.coast_limit,) * MAX_SPECIES
        return tuple(self.coast_limit)

    def coast_word(self):
        return sum(limit << (8 * species) for species, limit in enumerate(self.limits()))


@dataclass
class Frame:
    frame_num: int
    ions: list
    mode: int = 0
    ion_count: int = 8
    width: int = 128
    height: int = 64
    status: int = 0  # [0] aborted, [1] cal error, [2] cand overflow, [3] ion overflow, [5] crowded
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


class TrackModel:
    def __init__(self):
        self.tracks = []
        self.first = True
        self.prev = None
        self.prev_origin = None
        self.job = None

    def frame(self, frame, live):
        """Process one frame; return (record words, lost sites) or None if discarded.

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
        self.job = Job(
            frame_num=frame.frame_num, mode=frame.mode, ion_count=frame.ion_count, x0=frame.x0,
            y0=frame.y0, cleared=cleared,
            sites=[Site(site=n, origin=t.origin or 0, fresh=t.origin is None, species=t.species,
                        confirmed=False, conf_species=0, pred_x=sat(t.x + t.vx, 20),
                        pred_y=sat(t.y + t.vy, 20))
                   for n, t in enumerate(merged)])

        status = (frame.status & 0x26) | (0x8 if overflow else 0) | (0x10 if cleared else 0)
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
        return words, lost
