"""Brute-force permutation search"""

from dataclasses import dataclass, field
from itertools import combinations

MAX_IONS = 64
MAX_CANDIDATES = 8
STREAK_MAX = 15

LINEAR = 0
MODE_2D = 1

SWAP = 1
DOUBLE_SWAP = 2
ROTATE_LEFT = 3
ROTATE_RIGHT = 4
LOSS = 5
EXCHANGE = 6
DOUBLE_EXCHANGE = 7

EV_ORDER_ACQUIRED = 1
EV_REORDER = 2
EV_ORDER_REPORT = 5

UNCONFIRMED = (0, 0)


def make_code(kind, a=0, b=0, c=0, d=0):
    return (kind << 24) | (a << 18) | (b << 12) | (c << 6) | d


def code_fields(code):
    return (code >> 24) & 7, (code >> 18) & 63, (code >> 12) & 63, (code >> 6) & 63, code & 63


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


@dataclass
class Job:
    frame_num: int = 0
    mode: int = LINEAR
    clear: int = 0
    sites: int = 0
    acquire_margin: int = 0
    acquire_frames: int = 1
    reorder_margin: int = 0
    reorder_frames: int = 1


@dataclass
class Site:
    site: int = 0
    origin: int = 0
    fresh: int = 0
    present: int = 0
    species: int = 0
    margin: int = 0
    scores: tuple = (0, 0, 0, 0)


@dataclass
class Hypothesis:
    code: int
    gain: int
    eligible: int
    order: list


@dataclass
class Outcome:
    best: Hypothesis
    runner: Hypothesis
    streak: int
    declared: int
    acquired: int
    confirmed: int
    entries: list
    word2: int
    word3: int
    events: list = field(default_factory=list)
    series_owed: bool = False
    count: int = 0


def _none():
    return Hypothesis(0, 0, 0, [])


class BrutePerm:
    """Confirmed order and acquisition state, one frame at a time."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.entries = [UNCONFIRMED] * MAX_IONS
        self.acquiring = [(0, 0)] * MAX_IONS
        self.streak = 0
        self.previous_code = 0
        self.previous_sites = 0

    # Hypothesis orders, each built in full from the confirmed order
    def linear_orders(self, entries, count):
        orders = []

        def swapped(order, a):
            order = list(order)
            order[a], order[a + 1] = order[a + 1], order[a]
            return order

        for a in range(count - 1):
            orders.append((make_code(SWAP, a), swapped(entries, a)))
        for a in range(count - 3):
            for b in range(a + 2, count - 1):
                orders.append((make_code(DOUBLE_SWAP, a, b), swapped(swapped(entries, a), b)))
        for a in range(count - 2):
            left = list(entries)
            left[a], left[a + 1], left[a + 2] = entries[a + 1], entries[a + 2], entries[a]
            orders.append((make_code(ROTATE_LEFT, a), left))
            right = list(entries)
            right[a], right[a + 1], right[a + 2] = entries[a + 2], entries[a], entries[a + 1]
            orders.append((make_code(ROTATE_RIGHT, a), right))
        for a in range(count):
            lost = list(entries)
            for i in range(a, count - 1):
                lost[i] = entries[i + 1]
            lost[count - 1] = UNCONFIRMED
            orders.append((make_code(LOSS, a), lost))
        return orders

    def candidates(self, entries, beats, terms):
        chosen = []
        for i, beat in enumerate(beats):
            conf, species = entries[i]
            if conf and beat.present and beat.species != species:
                chosen.append((-(terms[i][beat.species] - terms[i][species]), i))
        chosen.sort()
        return sorted(i for _, i in chosen[:MAX_CANDIDATES])

    def exchange_orders(self, entries, picked):
        orders = []

        def exchanged(order, a, b):
            order = list(order)
            order[a], order[b] = order[b], order[a]
            return order

        for a, b in combinations(picked, 2):
            orders.append((make_code(EXCHANGE, a, b), exchanged(entries, a, b)))
        for w, x, y, z in combinations(picked, 4):
            for (a, b), (c, d) in (((w, x), (y, z)), ((w, y), (x, z)), ((w, z), (x, y))):
                order = exchanged(exchanged(entries, a, b), c, d)
                orders.append((make_code(DOUBLE_EXCHANGE, a, b, c, d), order))
        return orders

    def frame(self, job, beats):
        count = job.sites
        assert len(beats) == count

        # Clear
        if job.clear:
            self.entries = [UNCONFIRMED] * MAX_IONS
            self.acquiring = [(0, 0)] * MAX_IONS
            self.streak = 0
            self.previous_code = 0

        # Site edits
        entries = [UNCONFIRMED] * MAX_IONS
        acquiring = [(0, 0)] * MAX_IONS
        edited = count != self.previous_sites
        for i, beat in enumerate(beats):
            if beat.fresh:
                edited = True
                continue
            if beat.origin != i:
                edited = True
            entries[i] = self.entries[beat.origin]
            acquiring[i] = self.acquiring[beat.origin]

        # Terms of every site and species
        terms = []
        for i, beat in enumerate(beats):
            scoring = entries[i][0] and beat.present
            terms.append([max(signed16(s), 0) if scoring else 0 for s in beat.scores])

        def score(order):
            return sum(terms[i][order[i][1]] for i in range(count) if order[i][0])

        # Every hypothesis, scored directly
        if job.mode == LINEAR:
            orders = self.linear_orders(entries[:count], count)
        else:
            picked = self.candidates(entries[:count], beats, terms)
            orders = self.exchange_orders(entries[:count], picked)
        base = score(entries)
        hypotheses = []
        for code, order in orders:
            kind = code >> 24
            eligible = 1
            if kind <= ROTATE_RIGHT:
                eligible = int(all(beats[i].present for i in range(count)
                                   if order[i] != entries[i]))
            hypotheses.append(Hypothesis(code, score(order) - base, eligible, order))
        hypotheses.sort(key=lambda h: (-h.gain, h.code))
        best = hypotheses[0] if hypotheses else _none()
        runner = hypotheses[1] if len(hypotheses) > 1 else _none()

        # Reorder rule
        qualifies = best.eligible and best.gain > job.reorder_margin
        if (qualifies and self.streak > 0 and best.code == self.previous_code
                and not edited and not job.clear):
            self.streak = min(self.streak + 1, STREAK_MAX)
        elif qualifies:
            self.streak = 1
        else:
            self.streak = 0
        self.previous_code = best.code
        streak = self.streak
        declared = int(qualifies and self.streak >= max(job.reorder_frames, 1))
        if declared:
            entries[:count] = best.order
            self.streak = 0

            # Zero the count of a site that the declaration confirms, because a
            # confirmed site keeps n = 0
            for i in range(count):
                if entries[i][0]:
                    acquiring[i] = (acquiring[i][0], 0)

        # Acquisition
        acquired = 0
        for i, beat in enumerate(beats):
            if entries[i][0]:
                continue
            species, frames = acquiring[i]
            if beat.present and beat.margin >= job.acquire_margin:
                if frames > 0 and species == beat.species:
                    frames = min(frames + 1, STREAK_MAX)
                else:
                    species, frames = beat.species, 1
            else:
                frames = 0
            if frames >= max(job.acquire_frames, 1):
                entries[i] = (1, species)
                frames = 0
                acquired += 1
            acquiring[i] = (species, frames)

        self.entries = entries
        self.acquiring = acquiring
        self.previous_sites = count
        confirmed = sum(entries[i][0] for i in range(count))

        word2 = (best.code | best.eligible << 27 | streak << 28
                 | (best.gain & 0xFFFFFF) << 32 | declared << 56 | int(acquired > 0) << 57)
        word3 = runner.code | (runner.gain & 0xFFFFFF) << 32 | confirmed << 56
        outcome = Outcome(best, runner, streak, declared, acquired, confirmed,
                          list(entries[:count]), word2, word3)
        if declared:
            kind, a, b, c, _ = code_fields(best.code)
            payload = kind << 21 | a << 15 | b << 9 | c << 3
            outcome.events.append((EV_REORDER, payload))
            outcome.series_owed = kind == DOUBLE_EXCHANGE
        if acquired:
            outcome.events.append((EV_ORDER_ACQUIRED, acquired | confirmed << 8 | count << 16))
        outcome.count = count
        return outcome


def order_reports(entries):
    """Order-report payloads describing a confirmed order."""
    reports = max((len(entries) + 5) // 6, 1)
    payloads = []
    for r in range(reports):
        payload = r << 18 | int(r == reports - 1) << 22
        for j in range(6):
            i = 6 * r + j
            if i < len(entries):
                conf, species = entries[i]
                payload |= (conf << 2 | (species if conf else 0)) << (3 * j)
        payloads.append(payload)
    return payloads
