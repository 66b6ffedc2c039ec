"""Rotating-mode bench of the track unit"""

import copy
import math

import cocotb
from cocotb.triggers import RisingEdge

from test_track import Bench
from track_model import MODE_ROTATING, ROT_COASTED, ROT_LOST, ROT_REJECTED, Answer, Frame, Ion

TURN = 1 << 24
MASK24 = TURN - 1
STATUS_NAMES = {0x01: "accepted", 0x02: "coasted", 0x04: "rejected", 0x08: "lost",
                0x10: "acquired", 0x20: "locked"}


def binary_angle(rad):
    """A binary angle (2^24 a turn) of an angle in radians, as a register value."""
    return int(round(rad / (2 * math.pi) * TURN)) & MASK24


def status_text(status):
    return "+".join(name for bit, name in STATUS_NAMES.items() if status & bit) or "none"


def lattice(count, spacing, rng=None, squeeze=1.0):
    """The count sites of a triangular lattice nearest its centre, in px about the centre."""
    points = []
    reach = int(math.sqrt(count)) + 3
    for row in range(-reach, reach + 1):
        for col in range(-reach, reach + 1):
            x = (col + 0.5 * (row & 1)) * spacing
            y = row * spacing * math.sqrt(3) / 2
            points.append((x, y * squeeze))
    # Sort from a point just off the centre, to break the lattice's symmetry
    points.sort(key=lambda p: (math.hypot(p[0] - 0.31, p[1] - 0.17), p[0], p[1]))
    return points[:count]


class Crystal:
    """A planar crystal turning about a centre given in sensor pixels."""

    def __init__(self, rng, count, spacing=7.0, centre=(160.0, 64.0), species=None,
                 sites=None):
        self.rng = rng
        self.sites = sites if sites is not None else lattice(count, spacing)
        self.centre = centre
        self.species = species if species is not None else [rng.randint(0, 3)
                                                            for _ in self.sites]
        self.angle = 0.0

    def ions(self, x0=0, y0=0, noise=0.03, dark=(), keep=None):
        """Candidates in window Q.8 coordinates at the crystal's angle."""
        cos, sin = math.cos(self.angle), math.sin(self.angle)
        out = []
        for k, (px, py) in enumerate(self.sites):
            if k in dark or (keep is not None and k not in keep):
                continue
            x = self.centre[0] + cos * px - sin * py + self.rng.gauss(0.0, noise) - x0
            y = self.centre[1] + sin * px + cos * py + self.rng.gauss(0.0, noise) - y0
            out.append(Ion(x=max(0, int(round(x * 256))), y=max(0, int(round(y * 256))),
                           species=self.species[k], best=self.rng.randint(0, 0xFFFF),
                           margin=self.rng.randint(0, 0xFFFF), flags=0x4))
        self.rng.shuffle(out)
        return out

    def centre_q8(self):
        return int(round(self.centre[0] * 256)), int(round(self.centre[1] * 256))


class RotBench(Bench):
    """The track bench with the rotation inputs, outputs, counters and rejected frames."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.counts = {"coasted": 0, "rejected": 0, "lost": 0}
        self.want_counts = {"coasted": 0, "rejected": 0, "lost": 0}
        self.rot_seen = []  # (angle, rate) when each record's first word is offered
        self.in_record = False
        self.last_answer = Answer()
        self.statuses = []  # rotation status of every record, from the design's word
        self.words1 = []  # (word0, word1) of every rotating record, from the design

    async def start(self):
        dut = self.dut
        for name in ("beat_rot_center_x", "beat_rot_center_y", "beat_rot_step"):
            getattr(dut, name).value = 0
        await super().start()
        cocotb.start_soon(self.monitor_rot())
        assert int(dut.rot_angle.value) == 0 and int(dut.rot_rate.value) == 0, (
            "ROT_ANGLE and ROT_RATE not 0 after reset")

    def set_live(self, live):
        super().set_live(live)
        dut = self.dut
        dut.live_rot_gain.value = live.rot_gain
        dut.live_rot_min.value = live.rot_min
        dut.live_rot_limit.value = live.rot_limit
        dut.live_rot_residual.value = live.rot_residual
        dut.live_rot_coast.value = live.rot_coast

    async def monitor_rot(self):
        """Count the rotation counter pulses, and take the angle and rate as each record opens."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.counts["coasted"] += int(dut.count_rot_coasted.value)
            self.counts["rejected"] += int(dut.count_rot_rejected.value)
            self.counts["lost"] += int(dut.count_rot_lost.value)
            if int(dut.rec_valid.value) and not self.in_record:
                self.in_record = True
                self.rot_seen.append((int(dut.rot_angle.value), int(dut.rot_rate.value)))
            if int(dut.rec_valid.value) and int(dut.rec_ready.value) and int(dut.rec_last.value):
                self.in_record = False

    async def send(self, kind, frame, ion=None):
        dut = self.dut
        dut.beat_rot_center_x.value = frame.rot_center_x
        dut.beat_rot_center_y.value = frame.rot_center_y
        dut.beat_rot_step.value = frame.rot_step & MASK24
        return await super().send(kind, frame, ion)

    def peek(self, frame, live):
        """What the model would do with a frame, without moving the bench's model."""
        model = copy.deepcopy(self.model)
        model.frame(frame, live)
        return model.rotation

    def answer_rejected(self, words):
        """A rejected frame asks no search: words 2 and 3 repeat the last answer, entries keep
        their confirmed species."""
        job = self.model.job
        words[2] = self.last_answer.word2 & ~(3 << 56)
        words[3] = self.last_answer.word3
        for n, site in enumerate(job.sites):
            if self.search is not None:
                site.confirmed, site.conf_species = self.search.entries[n]
                site.conf_species = site.conf_species if site.confirmed else 0
            else:
                site.confirmed = bool(self.last_answer.conf[n]) if n < len(self.last_answer.conf) \
                    else False
                site.conf_species = self.last_answer.species[n] if site.confirmed else 0
            words[5 + 2 * n] |= (int(site.confirmed) << 47) | (site.conf_species << 56)

    def answer(self, words):
        super().answer(words)
        self.last_answer = Answer(word2=words[2], word3=words[3],
                                  conf=[s.confirmed for s in self.model.job.sites],
                                  species=[s.conf_species for s in self.model.job.sites])

    async def frame(self, frame, live, label=""):
        """Send a frame and check its record, events, jobs, counters and rotation outputs."""
        self.set_live(live)
        before = (self.model.theta, self.model.omega)
        expected = self.model.frame(frame, live)
        rot = self.model.rotation
        if expected is not None:
            if self.model.searched:
                self.answer(expected[0])
            else:
                self.answer_rejected(expected[0])
        marks = self.marks()
        n_records, n_events, n_jobs, n_perm = marks
        n_seen = len(self.rot_seen)
        eof_cycle = await self.send_frame(frame)
        if expected is None:
            await self.check_aborted(label, marks)
            self.check_counts(label)
            angle, rate = int(self.dut.rot_angle.value), int(self.dut.rot_rate.value)
            assert (angle, rate) == (before[0], before[1] & MASK24), (
                f"{label}: aborted frame moved ROT_ANGLE/ROT_RATE to {angle:#x}/{rate:#x}")
            self.dut._log.info("%s: frame %d aborted, discarded", label, frame.frame_num)
            return None
        words = expected[0]
        note = (f" (rotation {status_text(rot.status)}, theta_p {rot.theta_p:#x}, "
                f"delta {rot.delta}, R {rot.residual}, n {rot.used})" if rot else "")
        got = await self.take_record(label, frame, n_records, words, 40000, note)

        # Check the rotation event first, then ion-lost and motion events
        want_events = [(kind, 0, payload, frame.frame_num) for kind, payload in self.model.events]
        events = self.check_events(label, n_events, want_events)

        # Check the counters, and ROT_ANGLE and ROT_RATE as the record opens
        if rot is not None:
            self.want_counts["coasted"] += int(bool(rot.status & ROT_COASTED))
            self.want_counts["rejected"] += int(bool(rot.status & ROT_REJECTED))
            self.want_counts["lost"] += int(bool(rot.status & ROT_LOST))
            self.statuses.append(rot.status)
            self.words1.append((got[-2][0], got[-1][0]))
        self.check_counts(label)
        assert len(self.rot_seen) == n_seen + 1, (
            f"{label}: record opened {len(self.rot_seen) - n_seen} times")
        want_rot = (self.model.theta, self.model.omega & MASK24)
        assert self.rot_seen[n_seen] == want_rot, (
            f"{label}: ROT_ANGLE/ROT_RATE {self.rot_seen[n_seen][0]:#08x}/"
            f"{self.rot_seen[n_seen][1]:#08x} as the record opens, expected "
            f"{want_rot[0]:#08x}/{want_rot[1]:#08x}")

        # Check the state job, and the search unless the frame was rejected
        self.check_job(label, n_jobs, self.model.job, self.first_word_cycle)
        if self.model.searched:
            self.check_perm(label, n_perm, self.model.job, self.model.tracks)
        else:
            assert len(self.perm_jobs) == n_perm, f"{label}: rejected frame asked the search"
        held = (words[0] >> 40) & 0xFF
        self.dut._log.info(
            "%s: frame %d, %d ions, %d held, %d matched, %s%s, %d events, first word %d cycles "
            "after EOF", label, frame.frame_num, len(frame.ions), held, (words[1] >> 8) & 0xFF,
            status_text(rot.status) if rot else "not rotating",
            (f" k {rot.k} n {rot.used} delta {rot.delta} R {rot.residual} theta {rot.theta:#08x} "
             f"omega {rot.omega}") if rot else "",
            len(events), self.first_word_cycle - eof_cycle)
        return rot

    def check_counts(self, label):
        assert self.counts == self.want_counts, (
            f"{label}: rotation counter pulses {self.counts}, expected {self.want_counts}")

    def seen_status(self, bits):
        """Number of records whose design's rotation word 1 had every bit of bits."""
        return sum(1 for _, word1 in self.words1 if ((word1 >> 48) & bits) == bits)


def rot_frame(frame_num, ions, crystal, count, step, x0=0, y0=0, width=320, height=128,
              status=0):
    cx, cy = crystal.centre_q8()
    return Frame(frame_num, ions, mode=MODE_ROTATING, ion_count=count, width=width,
                 height=height, status=status, x0=x0, y0=y0, rot_center_x=cx, rot_center_y=cy,
                 rot_step=step)

