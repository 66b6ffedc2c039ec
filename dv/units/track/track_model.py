"""Model of the track table, written from the Track table and assignment chapter."""

import os
import sys
from dataclasses import dataclass, field

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "assign"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from assign_model import dp_reference
from km_model import procedure_answer
import rot_arith

FORBIDDEN = 0xFFFF
MAX_IONS = 64
MAX_SPECIES = 4
EV_ION_LOST = 3
EV_MOTION = 7
EV_ROTATION = 8
MODE_LINEAR = 0
MODE_ROTATING = 2

# Rotation event payload and the status bits of rotation word 1 from bit 48
ROT_LOCKED_EVENT = 1
ROT_LOST_EVENT = 2
ROT_ACCEPTED = 0x01
ROT_COASTED = 0x02
ROT_REJECTED = 0x04
ROT_LOST = 0x08
ROT_ACQUIRED = 0x10
ROT_LOCKED = 0x20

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
    rot_gain: int = 0x20
    rot_min: int = 3
    rot_limit: int = 0x040000
    rot_residual: int = 0x0100
    rot_coast: int = 3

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
    rot_center_x: int = 0  # unsigned Q16.8 sensor coordinates
    rot_center_y: int = 0
    rot_step: int = 0  # binary angle per frame, register value or signed


@dataclass
class Rotation:
    """What a rotating-mode frame did to the rotation; the record's rotation words."""
    status: int = 0
    theta: int = 0
    omega: int = 0
    theta_p: int = 0
    k: int = 0
    used: int = 0
    delta: int = 0
    residual: int = 0

    def words(self):
        return [
            self.theta | ((self.omega & 0xFFFFFF) << 24) | (min(self.k, 255) << 48) | (self.used << 56),
            (self.delta & 0xFFFFFF) | (min(self.residual, 0xFFFFFF) << 24) | (self.status << 48),
        ]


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
    ion = track.ion if track.kind in ("match", "new") else None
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
    if track.kind in ("match", "new"):
        ion = track.ion
        word |= ((ion.vx & 0x3FFF) << 28) | ((ion.vy & 0x3FFF) << 42) | ((ion.est & 0x1F) << 56)
    return word | (int(track.alarm) << 61)


def turn_round(angle, x, y, back=False):
    """(x, y) turned by a binary angle, rounded to Q.8."""
    sin, cos = rot_arith.sincos(angle)
    tx, ty = rot_arith.turn(sin, cos, x, y, back)
    return rot_arith.round8(tx), rot_arith.round8(ty)


class TrackModel:
    def __init__(self):
        self.tracks = []
        self.first = True
        self.prev = None
        self.prev_origin = None
        self.prev_step = None
        self.job = None
        self.theta = 0
        self.omega = 0
        self.last_frame = 0
        self.rejects = 0
        self.locked = False
        self.lost = False
        self.rotation = None
        self.events = []
        self.searched = True

    def frame(self, frame, live):
        """Process one frame; return (record words, lost sites, motion events) or None if discarded.

        A motion event is (site, rising). The job sent to the state
        discriminator is left in self.job, every event of the frame as
        (kind, payload) in the order raised in self.events, and in rotating
        mode the frame's Rotation in self.rotation (None otherwise).
        self.searched is False for a rejected rotating-mode frame, which
        sends the search nothing: its words 2 and 3 repeat the last answer
        with bits 56 and 57 clear, and its entries keep their confirmed
        species."""
        if frame.status & 1:
            return None
        kept = frame.ions[:MAX_IONS]
        overflow = len(frame.ions) > MAX_IONS or bool(frame.status & 0x8)
        rotating = frame.mode == MODE_ROTATING
        self.rotation = None
        self.events = []
        self.searched = True

        cleared = self.first or self.prev != (frame.mode, frame.ion_count) or (rotating and self.lost)
        self.first = False
        self.prev = (frame.mode, frame.ion_count)
        if cleared:
            self.tracks = []
            if rotating:
                self.lost = False
        step = frame.rot_step & 0xFFFFFF
        step_changed = step != self.prev_step
        self.prev_step = step

        # Shift tracks by a move of the window origin
        if not rotating and self.prev_origin is not None and (frame.x0, frame.y0) != self.prev_origin:
            dx = (frame.x0 - self.prev_origin[0]) << 8
            dy = (frame.y0 - self.prev_origin[1]) << 8
            for t in self.tracks:
                t.x = sat(t.x - dx, 20)
                t.y = sat(t.y - dy, 20)
        self.prev_origin = (frame.x0, frame.y0)

        preds = [(sat(t.x + t.vx, 20), sat(t.y + t.vy, 20)) for t in self.tracks]
        ions = sorted(kept, key=lambda ion: ion.x)  # stable
        sites, count = len(self.tracks), len(ions)
        ox = frame.rot_center_x - (frame.x0 << 8)
        oy = frame.rot_center_y - (frame.y0 << 8)
        rel = [(sat(ion.x - ox, 20), sat(ion.y - oy, 20)) for ion in ions]

        # Rotating mode: acquire, or step theta and turn the predictions into the window
        gated = preds
        fine = []
        rot = None
        if rotating:
            rot = Rotation()
            if cleared:
                self.theta, self.omega = 0, rot_arith.signed24(step)
                self.rejects, self.locked = 0, False
                rot.status = ROT_ACQUIRED
            else:
                if step_changed:
                    self.omega = rot_arith.signed24(step)
                rot.k = (frame.frame_num - self.last_frame) & 0xFFFFFFFF
                rot.theta_p = (self.theta + (rot.k & 0xFFFFFF) * self.omega) & 0xFFFFFF
                sin, cos = rot_arith.sincos(rot.theta_p)
                gated = []
                for px, py in preds:
                    tx, ty = rot_arith.turn(sin, cos, px, py)
                    gated.append((sat(rot_arith.round8(tx) + ox, 20), sat(rot_arith.round8(ty) + oy, 20)))
                    fine.append((rot_arith.round16(tx), rot_arith.round16(ty)))
            self.last_frame = frame.frame_num

        cost = [[cost_of(gated[i], ions[j], live.gate[i]) for j in range(count)] for i in range(sites)]
        if frame.mode == MODE_LINEAR:
            total, match = dp_reference(cost, sites, count, live.skip_site, live.skip_ion)
        else:
            match, _ = procedure_answer(cost, sites, count, live.skip_site, live.skip_ion)
            used_ions = sum(1 for j in match if j is not None)
            total = (sum(cost[i][j] for i, j in enumerate(match) if j is not None)
                     + live.skip_site * (sites - used_ions) + live.skip_ion * (count - used_ions))
        meas = [(ion.x, ion.y) for ion in ions]

        # Sums over the matched sites and the lock rule
        if rot is not None and not cleared:
            n = sx = sd = q2 = m2 = 0
            for i, j in enumerate(match):
                if j is None:
                    continue
                (qx, qy), (mx, my) = fine[i], rel[j]
                n += 1
                sx += qx * my - qy * mx
                sd += qx * mx + qy * my
                q2 += qx * qx + qy * qy
                m2 += mx * mx + my * my
            rot.used = n
            self.theta = rot.theta_p
            if n < live.rot_min or 2 * n < sites:
                rot.status = ROT_COASTED
            else:
                rot.delta, mag = rot_arith.vector(sd, sx)
                rot.residual = rot_arith.residual(q2, m2, mag)
                if abs(rot.delta) <= live.rot_limit and rot.residual <= live.rot_residual * n:
                    rot.status = ROT_ACCEPTED
                    self.theta = (rot.theta_p + rot.delta) & 0xFFFFFF
                    self.omega = rot_arith.signed24(self.omega + ((live.rot_gain * rot.delta + 128) >> 8))
                    self.rejects = 0
                    if not self.locked:
                        self.locked = True
                        rot.status |= ROT_LOCKED
                        self.events.append((EV_ROTATION, ROT_LOCKED_EVENT))
                else:
                    rot.status = ROT_REJECTED
                    self.rejects = min(self.rejects + 1, 15)
                    if self.rejects >= live.rot_coast:
                        rot.status |= ROT_LOST
                        self.rejects = 0
                        self.lost = True
                        self.events.append((EV_ROTATION, ROT_LOST_EVENT))
        if rot is not None:
            rot.theta, rot.omega = self.theta, self.omega
            self.rotation = rot
            if rot.status & ROT_REJECTED:
                return self.hold(frame, live, kept, overflow)
            meas = [tuple(sat(v, 20) for v in turn_round(self.theta, mx, my, back=True)) for mx, my in rel]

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
                rx, ry = meas[j][0] - px, meas[j][1] - py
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
                fresh.append(Track(x=meas[j][0], y=meas[j][1], species=ion.species, kind="new", ion=ion))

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
        self.events += [(EV_ION_LOST, site) for site in lost]
        self.events += [(EV_MOTION, n | (int(rising) << 6)) for n, rising in motion_events]
        self.job = self.make_job(frame, cleared)
        status = (frame.status & 0x6) | (0x8 if overflow else 0) | (0x10 if cleared else 0)
        words = self.record(frame, live, len(kept), status, matched, total)
        return words, lost, motion_events

    def hold(self, frame, live, kept, overflow):
        """A rejected frame: every track held unchanged and shown coasting."""
        for n, t in enumerate(self.tracks):
            t.origin = n
            t.kind = "held"
            t.ion = None
        self.searched = False
        self.job = self.make_job(frame, False)
        status = (frame.status & 0x6) | (0x8 if overflow else 0)
        return self.record(frame, live, len(kept), status, 0, 0), [], []

    def lab_position(self, frame, angle, x, y):
        """A rotating-frame position turned by angle and placed in the window (before any clamp)."""
        tx, ty = turn_round(angle, x, y)
        return tx + frame.rot_center_x - (frame.x0 << 8), ty + frame.rot_center_y - (frame.y0 << 8)

    def make_job(self, frame, cleared):
        sites = []
        for n, t in enumerate(self.tracks):
            pred = (sat(t.x + t.vx, 20), sat(t.y + t.vy, 20))
            if frame.mode == MODE_ROTATING:
                ahead = (self.theta + self.omega) & 0xFFFFFF
                pred = tuple(sat(v, 20) for v in self.lab_position(frame, ahead, *pred))
            sites.append(Site(site=n, origin=t.origin or 0, fresh=t.origin is None, species=t.species,
                              confirmed=False, conf_species=0, pred_x=pred[0], pred_y=pred[1]))
        return Job(frame_num=frame.frame_num, mode=frame.mode, ion_count=frame.ion_count, x0=frame.x0,
                   y0=frame.y0, cleared=cleared, sites=sites)

    def record(self, frame, live, received, status, matched, total):
        held = self.tracks
        words = [
            frame.frame_num
            | (frame.ion_count << 32)
            | (len(held) << 40)
            | (received << 48)
            | (frame.mode << 56),
            status | (matched << 8) | (total << 16),
            0,
            0,
        ]
        max_x = frame.width * 256 - 1
        max_y = frame.height * 256 - 1
        for n in range(frame.ion_count):
            if n >= len(held):
                words += [0, (n << 32) | (1 << 46)]
                continue
            t = held[n]
            x, y = t.x, t.y
            if frame.mode == MODE_ROTATING:
                x, y = self.lab_position(frame, self.theta, x, y)
            x = max(0, min(max_x, x))
            y = max(0, min(max_y, y))
            seen = t.kind in ("match", "new")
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
            words.append(motion_word(held[n], live) if n < len(held) else 0)
        words += self.rotation.words() if self.rotation is not None else [0, 0]
        return words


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
            if not self.entries[n][0] and track.kind in ("match", "new"):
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
