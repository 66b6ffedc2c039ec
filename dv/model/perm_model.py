"""Permutation search and order acquisition

Bit-exact model of the search as the permutation chapter defines it. One
``PermSearch`` holds the confirmed order between frames. For each processed
frame you give it the job and the site beats in site order:

    search = PermSearch()
    answer = search.frame(PermJob(...), [SiteBeat(...), ...])

``answer`` is a ``PermAnswer``: header words 2 and 3 of the record
(``word2``, ``word3``), the confirmed flag and species of every site after
the frame (``confirmed``), the events the search raises for the frame as
``(kind, payload)`` pairs in the order it raises them (reorder first, then
order acquired), the best and runner-up hypotheses with their gains and
eligibility, and the whole ranking (``ranking``) for checks.

A series of order reports follows every declared double exchange, and
``frame`` puts it in the events of that frame, behind the reorder. A series
is also owed when the event queue merges a reorder, which depends on how long
the sequencer holds the stream, so the model leaves it out. For that case
``order_reports(frame_num)`` gives the payloads of the series that describes
the confirmed order at the end of a frame, and ``history`` keeps that order
for every frame by frame number.

``ReorderOutput`` follows the search's hold register. You give it each
declaration, each merge of a raised reorder by the event queue and the end
of each series, in the order they happen, and ``sent`` lists the reorder and
report events with their merged counts.

The steps are also functions of their own, which a unit testbench can use
apart: ``site_terms(entries, beats)`` gives ``m(i, s)``,
``hypotheses(mode, entries, beats, terms)`` every scored hypothesis with its
entries and eligibility, ``rank`` the ranking, ``code_of`` and ``decode`` the
27-bit codes, ``reorder_payload`` and ``report_payloads`` the event
payloads. Entries are ``(confirmed, species)`` pairs.
"""

from dataclasses import dataclass, field

EV_ORDER_ACQUIRED = 1
EV_REORDER = 2
EV_ORDER_REPORT = 5

MODE_LINEAR = 0
MODE_2D = 1

KIND_SWAP = 1
KIND_DOUBLE_SWAP = 2
KIND_ROTATE_LEFT = 3
KIND_ROTATE_RIGHT = 4
KIND_LOSS = 5
KIND_EXCHANGE = 6
KIND_DOUBLE_EXCHANGE = 7

MAX_COUNT = 15
MAX_CANDIDATES = 8
SITES_PER_REPORT = 6
UNCONFIRMED = (0, 0)


@dataclass
class PermJob:
    frame_num: int
    mode: int
    clear: bool
    sites: int
    acquire_margin: int = 0x0800
    acquire_frames: int = 3
    reorder_margin: int = 0x0800
    reorder_frames: int = 2


@dataclass
class SiteBeat:
    site: int
    origin: int = None
    present: bool = False
    species: int = 0
    margin: int = 0
    scores: tuple = (0, 0, 0, 0)

    @property
    def fresh(self):
        return self.origin is None


@dataclass
class Hypothesis:
    code: int
    entries: list
    gain: int
    eligible: bool

    @property
    def kind(self):
        return self.code >> 24 & 0x7


NO_HYPOTHESIS = Hypothesis(code=0, entries=None, gain=0, eligible=False)


@dataclass
class PermAnswer:
    word2: int
    word3: int
    confirmed: list
    events: list
    best: Hypothesis
    runner_up: Hypothesis
    streak: int
    declared: bool
    acquired: list
    site_edit: bool
    ranking: list = field(default_factory=list)

    def site_flags(self, site):
        """(confirmed flag, confirmed species) of a site, (0, 0) past the last site."""
        if site >= len(self.confirmed):
            return UNCONFIRMED
        return self.confirmed[site]


def code_of(kind, a=0, b=0, c=0, d=0):
    return (kind & 7) << 24 | (a & 63) << 18 | (b & 63) << 12 | (c & 63) << 6 | (d & 63)


def decode(code):
    """(kind, a, b, c, d) of a hypothesis code."""
    return (code >> 24 & 7, code >> 18 & 63, code >> 12 & 63, code >> 6 & 63, code & 63)


def _signed_score(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def site_terms(entries, beats):
    """m(i, s) for every site and species."""
    terms = []
    for (conf, _), beat in zip(entries, beats):
        if conf and beat.present:
            terms.append([max(_signed_score(score), 0) for score in beat.scores])
        else:
            terms.append([0, 0, 0, 0])
    return terms


def order_score(order, terms):
    return sum(terms[i][c] for i, (conf, c) in enumerate(order) if conf)


def _swap(order, a, b):
    order[a], order[b] = order[b], order[a]


def linear_orders(entries):
    """Linear hypotheses as (code, entries)."""
    count = len(entries)
    out = []
    for a in range(count - 1):
        h = list(entries)
        _swap(h, a, a + 1)
        out.append((code_of(KIND_SWAP, a), h))
    for a in range(count - 1):
        for b in range(a + 2, count - 1):
            h = list(entries)
            _swap(h, a, a + 1)
            _swap(h, b, b + 1)
            out.append((code_of(KIND_DOUBLE_SWAP, a, b), h))
    for a in range(count - 2):
        h = list(entries)
        h[a], h[a + 1], h[a + 2] = entries[a + 1], entries[a + 2], entries[a]
        out.append((code_of(KIND_ROTATE_LEFT, a), h))
        h = list(entries)
        h[a], h[a + 1], h[a + 2] = entries[a + 2], entries[a], entries[a + 1]
        out.append((code_of(KIND_ROTATE_RIGHT, a), h))
    for a in range(count):
        h = list(entries)
        for i in range(a, count - 1):
            h[i] = entries[i + 1]
        h[count - 1] = UNCONFIRMED
        out.append((code_of(KIND_LOSS, a), h))
    return out


def exchange_candidates(entries, beats, terms):
    """Sites that may trade species in 2D mode, the eight of highest gain, by site index."""
    found = []
    for i, ((conf, c), beat) in enumerate(zip(entries, beats)):
        if conf and beat.present and beat.species != c:
            found.append((terms[i][beat.species] - terms[i][c], i))
    found.sort(key=lambda item: (-item[0], item[1]))
    return sorted(site for _, site in found[:MAX_CANDIDATES])


def exchange_orders(entries, candidates):
    """2D hypotheses as (code, entries)."""
    out = []
    pairs = [(a, b) for k, a in enumerate(candidates) for b in candidates[k + 1:]]
    for a, b in pairs:
        h = list(entries)
        _swap(h, a, b)
        out.append((code_of(KIND_EXCHANGE, a, b), h))
    for a, b in pairs:
        for c, d in pairs:
            if c <= a or len({a, b, c, d}) < 4:
                continue
            h = list(entries)
            _swap(h, a, b)
            _swap(h, c, d)
            out.append((code_of(KIND_DOUBLE_EXCHANGE, a, b, c, d), h))
    return out


def hypotheses(mode, entries, beats, terms):
    """Every hypothesis of a frame, scored, in enumeration order."""
    if mode == MODE_LINEAR:
        orders = linear_orders(entries)
    else:
        orders = exchange_orders(entries, exchange_candidates(entries, beats, terms))
    base = order_score(entries, terms)
    out = []
    for code, h in orders:
        kind = code >> 24 & 7
        if kind <= KIND_ROTATE_RIGHT:
            eligible = all(beats[i].present for i in range(len(h)) if h[i] != entries[i])
        else:
            eligible = True
        out.append(Hypothesis(code=code, entries=h, gain=order_score(h, terms) - base,
                              eligible=eligible))
    return out


def rank(hypothesis_list):
    """Best first: higher gain, then lower code."""
    return sorted(hypothesis_list, key=lambda h: (-h.gain, h.code))


def report_payloads(order):
    """Order-report payloads of one series for a confirmed order [(conf, c), ...]."""
    count = max(1, -(-len(order) // SITES_PER_REPORT))
    out = []
    for r in range(count):
        payload = 0
        for j in range(SITES_PER_REPORT):
            site = SITES_PER_REPORT * r + j
            if site < len(order):
                conf, c = order[site]
                payload |= (int(bool(conf)) << 2 | (c & 3)) << (3 * j)
        payload |= (r & 0xF) << 18
        payload |= int(r == count - 1) << 22
        out.append(payload)
    return out


def reorder_payload(code):
    kind, a, b, c, _ = decode(code)
    return kind << 21 | a << 15 | b << 9 | c << 3


def _field24(value):
    return value & 0xFFFFFF


class PermSearch:
    def __init__(self):
        self.reset()

    def reset(self):
        self.entries = []
        self.acquiring = []
        self.streak = 0
        self.previous_code = 0
        self.previous_sites = 0
        self.history = {}

    def order_reports(self, frame_num):
        return report_payloads(self.history[frame_num])

    def frame(self, job, beats):
        beats = list(beats)
        count = job.sites

        # Clear
        entries = self.entries
        acquiring = self.acquiring
        if job.clear:
            entries = [UNCONFIRMED] * len(entries)
            acquiring = [(0, 0)] * len(acquiring)
            self.streak = 0
            self.previous_code = 0

        # Site edits
        new_entries = []
        new_acquiring = []
        edit = count != self.previous_sites
        for i, beat in enumerate(beats):
            if beat.fresh or beat.origin >= len(entries):
                new_entries.append(UNCONFIRMED)
                new_acquiring.append((0, 0))
                edit = True
                continue
            new_entries.append(entries[beat.origin])
            new_acquiring.append(acquiring[beat.origin])
            edit |= beat.origin != i
        entries = new_entries
        acquiring = new_acquiring

        # Hypotheses, best and runner-up
        terms = site_terms(entries, beats)
        ranking = rank(hypotheses(job.mode, entries, beats, terms))
        best = ranking[0] if ranking else NO_HYPOTHESIS
        runner_up = ranking[1] if len(ranking) > 1 else NO_HYPOTHESIS

        # Reorder rule
        qualifies = best.eligible and best.gain > job.reorder_margin
        if qualifies and self.streak > 0 and best.code == self.previous_code and not edit and not job.clear:
            self.streak = min(self.streak + 1, MAX_COUNT)
        elif qualifies:
            self.streak = 1
        else:
            self.streak = 0
        self.previous_code = best.code
        streak = self.streak
        declared = qualifies and self.streak >= max(job.reorder_frames, 1)
        events = []
        if declared:
            entries = list(best.entries)
            self.streak = 0
            events.append((EV_REORDER, reorder_payload(best.code)))

        # Acquisition
        acquired = []
        for i, beat in enumerate(beats):
            conf, _ = entries[i]
            if conf:
                acquiring[i] = (acquiring[i][0], 0)
                continue
            a, n = acquiring[i]
            if beat.present and beat.margin >= job.acquire_margin:
                if n > 0 and a == beat.species:
                    n = min(n + 1, MAX_COUNT)
                else:
                    a, n = beat.species, 1
            else:
                n = 0
            if n >= max(job.acquire_frames, 1):
                entries[i] = (1, a)
                n = 0
                acquired.append(i)
            acquiring[i] = (a, n)
        confirmed_count = sum(1 for conf, _ in entries if conf)
        if acquired:
            events.append((EV_ORDER_ACQUIRED, (len(acquired) & 0x7F) | (confirmed_count & 0x7F) << 8
                           | (count & 0x7F) << 16))

        # Order-report series
        self.history[job.frame_num] = list(entries)
        if declared and best.kind == KIND_DOUBLE_EXCHANGE:
            events += [(EV_ORDER_REPORT, payload) for payload in report_payloads(entries)]

        self.entries = entries
        self.acquiring = acquiring
        self.previous_sites = count

        word2 = (best.code | int(best.eligible) << 27 | (streak & 0xF) << 28
                 | _field24(best.gain) << 32 | int(declared) << 56 | int(bool(acquired)) << 57)
        word3 = runner_up.code | _field24(runner_up.gain) << 32 | (confirmed_count & 0x7F) << 56
        return PermAnswer(word2=word2, word3=word3, confirmed=list(entries), events=events,
                          best=best, runner_up=runner_up, streak=streak, declared=declared,
                          acquired=acquired, site_edit=edit, ranking=ranking)


# A held reorder that stands for one declaration leaves like one raised at once
HELD_SINGLE_COUNT = 0


@dataclass
class HeldReorder:
    frame_num: int
    payload: int
    order: list
    count: int
    double: bool


class ReorderOutput:
    """Reorder and order-report events as the search sends them, in order.

    The search learns of the event queue only through two facts, which the
    caller gives in the order they happen: merged() when the queue put the
    last raised reorder into a pending register, and series_done() when the
    last report of the owed series was taken. sent holds the events as
    (kind, merged, payload, frame_num)."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.sent = []
        self.owed = None
        self.held = None
        self.last_raised = None

    def _raise(self, frame_num, payload, order, merged, double):
        self.sent.append((EV_REORDER, merged, payload, frame_num))
        self.last_raised = (frame_num, list(order))
        self.owed = (frame_num, list(order)) if double or merged > 1 else None

    def declare(self, frame_num, payload, order, double=False):
        if self.owed is not None or self.held is not None:
            if self.held is None:
                self.held = HeldReorder(frame_num, payload, list(order), 1, double)
            else:
                self.held = HeldReorder(frame_num, payload, list(order), min(self.held.count + 1, MAX_COUNT),
                                        self.held.double or double)
            return
        self._raise(frame_num, payload, order, 0, double)

    def merged(self):
        if self.last_raised is None:
            raise AssertionError("merged() without a reorder raised")
        self.owed = self.last_raised

    def series_done(self):
        if self.owed is None:
            raise AssertionError("series_done() without a series owed")
        frame_num, order = self.owed
        self.sent += [(EV_ORDER_REPORT, 0, payload, frame_num) for payload in report_payloads(order)]
        self.owed = None
        held, self.held = self.held, None
        if held is not None:
            merged = held.count if held.count > 1 else HELD_SINGLE_COUNT
            self._raise(held.frame_num, held.payload, held.order, merged, held.double)
