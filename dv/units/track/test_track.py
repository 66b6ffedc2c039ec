"""pxt_track with pxt_assign: records and events against the model of the tracking chapter."""

import os
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "assign"))

from track_model import EV_MOTION, MAX_IONS, Answer, Frame, Ion, Live, TrackModel

BEAT_SOF, BEAT_ITEM, BEAT_EOF = 0, 1, 2
EV_ION_LOST = 3


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TrackModel()
        self.records = []
        self.events = []
        self.p_ready = 1.0
        self.p_valid = 1.0
        self.p_site_ready = 1.0
        self.p_job_ready = 0.6
        self.p_state_site_ready = 0.6
        self.stall_rng = random.Random(seed + 1000)
        self.jobs = []
        self.event_cycles = []
        self.cycle = 0
        self.first_word_cycle = None
        self.last_word_cycle = None
        self.search = None  # SearchStub of a test that confirms species and declares reorders
        self.perm_jobs = []

    async def start(self):
        dut = self.dut
        for name in ("beat_valid", "beat_kind", "beat_frame_num", "beat_mode", "beat_ion_count",
                     "beat_win_width", "beat_win_height", "beat_win_x0", "beat_win_y0",
                     "beat_status", "beat_x", "beat_y", "beat_species", "beat_best_score",
                     "beat_margin", "beat_flags", "beat_vx", "beat_vy", "beat_est", "rec_ready",
                     "job_ready", "state_site_ready"):
            getattr(dut, name).value = 0
        dut.site_ready.value = 1
        self.set_answer(Answer())
        self.set_live(Live())
        Clock(dut.clk, 3, unit="ns").start()
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)

    def set_live(self, live):
        dut = self.dut
        dut.live_alpha.value = live.alpha
        dut.live_beta.value = live.beta
        dut.live_coast_limit.value = live.coast_word()
        dut.live_skip_site.value = live.skip_site
        dut.live_skip_ion.value = live.skip_ion
        dut.live_motion_rounds.value = live.rounds
        dut.live_motion_enable.value = live.enable
        dut.live_motion_rate.value = sum(k << (3 * s) for s, k in enumerate(live.rates()))
        dut.live_motion_limit.value = sum(
            limit << (15 * s) for s, limit in enumerate(live.alarm_limits()))
        gate = 0
        for i, g in enumerate(live.gate):
            gate |= g << (16 * i)
        dut.gate.value = gate

    def set_answer(self, answer):
        dut = self.dut
        dut.answer_word2.value = answer.word2
        dut.answer_word3.value = answer.word3
        dut.answer_conf.value = sum(int(conf) << n for n, conf in enumerate(answer.conf))
        dut.answer_species.value = sum(species << (2 * n) for n, species in enumerate(answer.species))

    def take_perm_beats(self):
        """Collect the jobs and site beats that the search stand-in takes in this cycle."""
        dut = self.dut
        if int(dut.perm_job_valid.value):
            self.perm_jobs.append({"frame_num": int(dut.perm_job_frame_num.value),
                                   "clear": int(dut.perm_job_clear.value),
                                   "sites": int(dut.perm_job_sites.value), "beats": []})
        if int(dut.perm_site_valid.value) and int(dut.site_ready.value):
            assert self.perm_jobs, "search site beat before any search job"
            self.perm_jobs[-1]["beats"].append({
                "site": int(dut.perm_site_site.value),
                "origin": int(dut.perm_site_origin.value),
                "fresh": int(dut.perm_site_fresh.value),
                "present": int(dut.perm_site_present.value),
                "species": int(dut.perm_site_species.value),
                "last": int(dut.perm_site_last.value),
            })

    def check_perm(self, label, n_perm, want, tracks):
        """The frame's one search job and its site beats against the model."""
        assert len(self.perm_jobs) == n_perm + 1, (
            f"{label}: {len(self.perm_jobs) - n_perm} search jobs for frame {want.frame_num}")
        job = self.perm_jobs[n_perm]
        want_job = {"frame_num": want.frame_num, "clear": int(want.cleared),
                    "sites": len(want.sites)}
        got_job = {key: job[key] for key in want_job}
        assert got_job == want_job, f"{label}: search job {got_job}, expected {want_job}"
        want_beats = []
        for site, track in zip(want.sites, tracks):
            present = track.kind != "coast"
            want_beats.append({"site": site.site, "origin": site.origin, "fresh": int(site.fresh),
                               "present": int(present),
                               "species": track.species if present else 0,
                               "last": int(site.site == len(want.sites) - 1)})
        assert job["beats"] == want_beats, (
            f"{label}: search site beats {job['beats']}, expected {want_beats}")

    def take_job_beats(self):
        """Collect state jobs and site beats taken in this cycle, checking their framing."""
        dut = self.dut
        if int(dut.job_valid.value) and int(dut.job_ready.value):
            assert not self.jobs or self.jobs[-1]["complete"], (
                f"job of frame {int(dut.job_frame_num.value)} before the sites of frame "
                f"{self.jobs[-1]['frame_num']} were sent")
            sites = int(dut.job_sites.value)
            self.jobs.append({
                "frame_num": int(dut.job_frame_num.value),
                "mode": int(dut.job_mode.value),
                "ion_count": int(dut.job_ion_count.value),
                "x0": int(dut.job_win_x0.value),
                "y0": int(dut.job_win_y0.value),
                "sites": sites,
                "cleared": int(dut.job_cleared.value),
                "beats": [],
                "complete": sites == 0,
                "done_cycle": self.cycle,
            })
        if int(dut.state_site_valid.value) and int(dut.state_site_ready.value):
            assert self.jobs and not self.jobs[-1]["complete"], "site beat without an open job"
            job = self.jobs[-1]
            beat = {
                "site": int(dut.state_site_site.value),
                "origin": int(dut.state_site_origin.value),
                "fresh": int(dut.state_site_fresh.value),
                "species": int(dut.state_site_species.value),
                "confirmed": int(dut.state_site_confirmed.value),
                "conf_species": int(dut.state_site_conf_species.value),
                "pred_x": dut.state_site_pred_x.value.to_signed(),
                "pred_y": dut.state_site_pred_y.value.to_signed(),
                "last": int(dut.state_site_last.value),
            }
            job["beats"].append(beat)
            final = len(job["beats"]) == job["sites"]
            assert beat["last"] == int(final), (
                f"frame {job['frame_num']}: last flag {beat['last']} on site beat "
                f"{len(job['beats']) - 1} of {job['sites']}")
            if final:
                job["complete"] = True
                job["done_cycle"] = self.cycle

    async def monitor(self):
        """Take record words, jobs and site beats with random ready, collect words and events."""
        dut = self.dut
        words = []
        while True:
            await FallingEdge(dut.clk)
            dut.rec_ready.value = 1 if self.rng.random() < self.p_ready else 0
            if self.p_site_ready < 1.0:
                dut.site_ready.value = 1 if self.rng.random() < self.p_site_ready else 0
            dut.job_ready.value = 1 if self.stall_rng.random() < self.p_job_ready else 0
            dut.state_site_ready.value = (
                1 if self.stall_rng.random() < self.p_state_site_ready else 0)
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.take_job_beats()
            self.take_perm_beats()
            if int(dut.event_valid.value):
                lost = int(dut.event_kind.value) == EV_ION_LOST
                assert int(dut.count_ion_lost.value) == int(lost), "lost counter pulse"
                self.event_cycles.append(self.cycle)
                self.events.append(
                    (int(dut.event_kind.value), int(dut.event_merged.value),
                     int(dut.event_payload.value), int(dut.event_frame_num.value))
                )
            else:
                assert int(dut.count_ion_lost.value) == 0, "lost counter pulse without an event"
            if int(dut.rec_valid.value) and self.first_word_cycle is None:
                self.first_word_cycle = self.cycle
            if int(dut.rec_valid.value) and int(dut.rec_ready.value):
                data = int(dut.rec_data.value)
                words.append((data, int(dut.rec_header.value), int(dut.rec_last.value),
                              int(dut.rec_frame_num.value)))
                if int(dut.rec_last.value):
                    self.last_word_cycle = self.cycle
                    self.records.append(words)
                    words = []

    async def send(self, kind, frame, ion=None):
        dut = self.dut
        while self.rng.random() >= self.p_valid:
            await FallingEdge(dut.clk)
        dut.beat_kind.value = kind
        dut.beat_frame_num.value = frame.frame_num
        dut.beat_mode.value = frame.mode
        dut.beat_ion_count.value = frame.ion_count
        dut.beat_win_width.value = frame.width
        dut.beat_win_height.value = frame.height
        dut.beat_win_x0.value = frame.x0
        dut.beat_win_y0.value = frame.y0
        dut.beat_status.value = frame.status if kind == BEAT_EOF else 0
        if ion is not None:
            dut.beat_x.value = ion.x
            dut.beat_y.value = ion.y
            dut.beat_species.value = ion.species
            dut.beat_best_score.value = ion.best
            dut.beat_margin.value = ion.margin
            dut.beat_flags.value = ion.flags
            dut.beat_vx.value = ion.vx & 0x3FFF
            dut.beat_vy.value = ion.vy & 0x3FFF
            dut.beat_est.value = ion.est
        dut.beat_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            fired = int(dut.beat_ready.value)
            await FallingEdge(dut.clk)
            if fired:
                break
        dut.beat_valid.value = 0
        return self.cycle

    async def frame(self, frame, live, label=""):
        """Send a frame, wait for its record and check it against the model."""
        self.set_live(live)
        expected = self.model.frame(frame, live)
        if expected is not None:
            self.answer(expected[0])
        marks = self.marks()
        n_records, n_events, n_jobs, n_perm = marks
        eof_cycle = await self.send_frame(frame)
        if expected is None:
            await self.check_aborted(label, marks)
            self.dut._log.info("%s: frame %d aborted, discarded", label, frame.frame_num)
            return None
        words, lost, motion = expected
        await self.take_record(label, frame, n_records, words, 20000)
        want_events = [(EV_ION_LOST, 0, site, frame.frame_num) for site in lost]
        want_events += [(EV_MOTION, 0, site | (int(rising) << 6), frame.frame_num)
                        for site, rising in motion]
        self.check_events(label, n_events, want_events)
        self.check_job(label, n_jobs, self.model.job, self.first_word_cycle)
        self.check_perm(label, n_perm, self.model.job, self.model.tracks)
        latency = self.first_word_cycle - eof_cycle
        held = (words[0] >> 40) & 0xFF
        self.dut._log.info(
            "%s: frame %d, %d ions, %d tracks held, %d matched, cost %d, %d lost, "
            "%d motion events, first word %d cycles after EOF",
            label, frame.frame_num, len(frame.ions), held, (words[1] >> 8) & 0xFF,
            (words[1] >> 16) & 0xFFFFFF, len(lost), len(motion), latency,
        )
        return latency, self.last_word_cycle - eof_cycle

    def marks(self):
        """Counts of records, events, state jobs and search jobs seen so far."""
        return len(self.records), len(self.events), len(self.jobs), len(self.perm_jobs)

    async def send_frame(self, frame):
        """Send the frame's SOF, ion and EOF beats; the cycle in which EOF was taken."""
        await self.send(BEAT_SOF, frame)
        for ion in frame.ions:
            await self.send(BEAT_ITEM, frame, ion)
        self.first_word_cycle = None
        return await self.send(BEAT_EOF, frame)

    async def check_aborted(self, label, marks):
        """Nothing comes out of an aborted frame in the 200 cycles after its EOF."""
        n_records, n_events, n_jobs, n_perm = marks
        await ClockCycles(self.dut.clk, 200)
        assert len(self.records) == n_records, f"{label}: aborted frame produced a record"
        assert len(self.events) == n_events, f"{label}: aborted frame produced events"
        assert len(self.jobs) == n_jobs, f"{label}: aborted frame produced a state job"
        assert len(self.perm_jobs) == n_perm, f"{label}: aborted frame produced a search job"

    async def take_record(self, label, frame, n_records, words, limit, note=""):
        """Wait up to limit cycles for the frame's record and check it word by word."""
        waited = 0
        while len(self.records) == n_records:
            await FallingEdge(self.dut.clk)
            waited += 1
            assert waited < limit, f"{label}: no record for frame {frame.frame_num}"
        got = self.records[n_records]
        assert len(got) == len(words), f"{label}: {len(got)} words, expected {len(words)}"
        for k, ((data, header, last, frame_num), want) in enumerate(zip(got, words)):
            assert frame_num == frame.frame_num, f"{label}: word {k} frame {frame_num}"
            assert header == (1 if k < 4 else 0), f"{label}: header flag on word {k}"
            assert last == (1 if k == len(words) - 1 else 0), f"{label}: last flag on word {k}"
            assert data == want, (
                f"{label}: word {k} of {len(words)} is {data:#018x}, expected {want:#018x}{note}")
        return got

    def check_events(self, label, n_events, want_events):
        """The frame's events, every one offered before the first record word."""
        events = self.events[n_events:]
        assert events == want_events, f"{label}: events {events}, expected {want_events}"
        cycles = self.event_cycles[n_events:]
        assert all(cycle < self.first_word_cycle for cycle in cycles), (
            f"{label}: event after the first record word (cycle {self.first_word_cycle}): {cycles}")
        return events

    def answer(self, words):
        """Drive the search's answer for the frame the model has just taken and put it in the
        expected record words and state site beats."""
        job = self.model.job
        if self.search is None:
            answer = Answer(conf=[False] * len(job.sites), species=[0] * len(job.sites))
        else:
            answer = self.search.frame(job, self.model.tracks)
        self.set_answer(answer)
        words[2], words[3] = answer.word2, answer.word3
        for n, site in enumerate(job.sites):
            site.confirmed = bool(answer.conf[n])
            site.conf_species = answer.species[n]
            words[5 + 2 * n] |= (int(site.confirmed) << 47) | (site.conf_species << 56)

    def check_job(self, label, n_jobs, want, record_cycle):
        """The frame's one state job, taken before its first record word is offered, against the model."""
        assert len(self.jobs) == n_jobs + 1, (
            f"{label}: {len(self.jobs) - n_jobs} state jobs for frame {want.frame_num}")
        job = self.jobs[n_jobs]
        assert job["complete"], f"{label}: record of frame {want.frame_num} before its last site beat"
        assert job["done_cycle"] < record_cycle, (
            f"{label}: first record word offered in cycle {record_cycle}, job and sites taken in "
            f"cycle {job['done_cycle']}")
        fields = {key: job[key] for key in ("frame_num", "mode", "ion_count", "x0", "y0", "sites",
                                            "cleared")}
        want_fields = {"frame_num": want.frame_num, "mode": want.mode,
                       "ion_count": want.ion_count, "x0": want.x0, "y0": want.y0,
                       "sites": len(want.sites), "cleared": int(want.cleared)}
        assert fields == want_fields, f"{label}: job {fields}, expected {want_fields}"
        for beat, site in zip(job["beats"], want.sites):
            want_beat = {"site": site.site, "origin": site.origin,
                         "fresh": int(site.fresh), "species": site.species,
                         "confirmed": int(site.confirmed), "conf_species": site.conf_species,
                         "pred_x": site.pred_x, "pred_y": site.pred_y, "last": beat["last"]}
            assert beat == want_beat, f"{label}: site beat {beat}, expected {want_beat}"


def chain(rng, count, spacing=6.0, x0=10.0, y=32.0, jitter=0.0):
    """Integer candidate positions of a chain along x, in Q.8."""
    ions = []
    for k in range(count):
        x = x0 + k * spacing + rng.uniform(-jitter, jitter)
        yy = y + rng.uniform(-jitter, jitter)
        ions.append(Ion(x=int(round(x)) * 256, y=int(round(yy)) * 256,
                        species=rng.randint(0, 3), best=rng.randint(0, 0xFFFF),
                        margin=rng.randint(0, 0xFFFF), flags=rng.choice([0x8, 0x4, 0x2, 0xA])))
    return ions


@cocotb.test()
async def test_chain_motion(dut):
    """A chain that drifts: alpha-beta updates, records word for word, record backpressure."""
    bench = Bench(dut, 21)
    await bench.start()
    rng = random.Random(21)
    live = Live(alpha=0x80, beta=0x40, coast_limit=3, skip_site=0x200, skip_ion=0x200)
    bench.p_ready = 0.6
    for n in range(12):
        ions = chain(rng, 10, x0=10.0 + 0.7 * n, jitter=0.6)
        rng.shuffle(ions)
        await bench.frame(Frame(n, ions, ion_count=10, width=96, height=64), live, f"motion {n}")


@cocotb.test()
async def test_dark_ion(dut):
    """An ion goes dark: it coasts, is lost past the coast limit, and its neighbour stays."""
    bench = Bench(dut, 22)
    await bench.start()
    rng = random.Random(22)
    live = Live(alpha=0xC0, beta=0x20, coast_limit=2, skip_site=0x100, skip_ion=0x100)
    base = chain(rng, 6, spacing=8.0)
    frame_num = 100
    for n in range(7):
        ions = [ion for k, ion in enumerate(base) if not (n >= 2 and k == 3)]
        await bench.frame(Frame(frame_num, ions, ion_count=6), live, f"dark {n}")
        frame_num += 1
    assert len(bench.events) == 1 and bench.events[0][2] == 3, f"events {bench.events}"
    # The ion comes back: a new track in its place
    await bench.frame(Frame(frame_num, base, ion_count=6), live, "back")


@cocotb.test()
async def test_gates(dut):
    """Tight gates forbid pairs: tracks coast instead of jumping to far ions."""
    bench = Bench(dut, 23)
    await bench.start()
    rng = random.Random(23)
    live = Live(coast_limit=4, skip_site=0x4000, skip_ion=0x4000)
    base = chain(rng, 5, spacing=10.0)
    await bench.frame(Frame(1, base, ion_count=5), live, "gate seed")
    gate = [0xFFFF] * MAX_IONS
    gate[1] = 0
    gate[3] = 2
    live.gate = gate
    moved = [Ion(x=ion.x + 256 * (k % 3), y=ion.y + 256, species=ion.species) for k, ion in enumerate(base)]
    for n in range(3):
        await bench.frame(Frame(2 + n, moved, ion_count=5), live, f"gated {n}")


@cocotb.test()
async def test_clear_and_new(dut):
    """New tracks fill the table; a mode or ion-count change clears it."""
    bench = Bench(dut, 24)
    await bench.start()
    rng = random.Random(24)
    live = Live()
    ions = chain(rng, 8)
    await bench.frame(Frame(1, ions[:3], ion_count=8), live, "three")
    await bench.frame(Frame(2, ions, ion_count=8), live, "eight")
    await bench.frame(Frame(3, ions + chain(rng, 3, x0=80.0), ion_count=8), live, "extra ions")
    await bench.frame(Frame(4, ions, ion_count=8, mode=1), live, "mode 2D")
    await bench.frame(Frame(5, ions, ion_count=8, mode=1), live, "2D again")
    await bench.frame(Frame(6, ions, ion_count=7, mode=1), live, "count 7")
    await bench.frame(Frame(7, [], ion_count=7, mode=1), live, "no ions")
    await bench.frame(Frame(8, ions, ion_count=7, mode=1), live, "back")


@cocotb.test()
async def test_overflow_and_abort(dut):
    """More than 64 ions, an aborted frame, and upstream status bits."""
    bench = Bench(dut, 25)
    await bench.start()
    rng = random.Random(25)
    live = Live()
    many = [Ion(x=rng.randint(0, 400) * 256, y=rng.randint(0, 100) * 256, species=rng.randint(0, 3))
            for _ in range(100)]
    await bench.frame(Frame(1, many, ion_count=64, width=512, height=128), live, "overflow")
    await bench.frame(Frame(2, many[:40], ion_count=64, width=512, height=128, status=0x1), live,
                      "aborted")
    await bench.frame(Frame(3, many[:64], ion_count=64, width=512, height=128, status=0x26), live,
                      "status bits")


@cocotb.test()
async def test_random_frames(dut):
    """Random chains, random parameters, ions appearing and vanishing."""
    bench = Bench(dut, 26)
    await bench.start()
    rng = random.Random(26)
    bench.p_ready = 0.5
    bench.p_valid = 0.8
    ion_count = 12
    x0, y0 = 400, 300
    base = chain(rng, ion_count, spacing=7.0, jitter=0.0)
    for n in range(25):
        if n == 12:
            ion_count = 20
            base = chain(rng, ion_count, spacing=5.0)
        live = Live(alpha=rng.randint(0, 255), beta=rng.randint(0, 255),
                    coast_limit=tuple(rng.choice([0, 1, 2, 3, 255]) for _ in range(4)),
                    skip_site=rng.choice([0x40, 0x100, 0x1000]),
                    skip_ion=rng.choice([0x40, 0x100, 0x1000]),
                    gate=[rng.choice([0xFFFF, 0xFFFF, 0x400, 0x10]) for _ in range(MAX_IONS)])
        if rng.random() < 0.25:
            x0 = max(0, min(0xFFFF, x0 + rng.randint(-3, 3)))
            y0 = max(0, min(0xFFFF, y0 + rng.randint(-2, 2)))
        ions = []
        for ion in base:
            if rng.random() < 0.1:
                continue
            ions.append(Ion(x=max(0, ion.x + 256 * rng.randint(-2, 2)),
                            y=max(0, ion.y + 256 * rng.randint(-1, 1)), species=ion.species,
                            best=rng.randint(0, 0xFFFF), flags=0x8))
        if rng.random() < 0.3:
            ions.append(Ion(x=rng.randint(0, 120) * 256, y=rng.randint(0, 60) * 256))
        rng.shuffle(ions)
        status = 0x1 if rng.random() < 0.1 else 0
        await bench.frame(Frame(200 + n, ions, ion_count=ion_count, status=status, x0=x0, y0=y0),
                          live, f"random {n}")


@cocotb.test()
async def test_latency(dut):
    """Cycles from the EOF beat to the first record word, 32 sites by 32 ions."""
    bench = Bench(dut, 27)
    bench.p_job_ready = bench.p_state_site_ready = 1.0
    await bench.start()
    rng = random.Random(27)
    live = Live()
    base = chain(rng, 32, spacing=3.0)
    result = None
    for n in range(3):
        ions = [Ion(x=ion.x + 256 * rng.randint(-1, 1), y=ion.y) for ion in base]
        result = await bench.frame(Frame(n, ions, ion_count=32, width=128), live, f"latency {n}")
    first, last = result
    dut._log.info("32 x 32: first record word %d cycles after EOF, last word %d", first, last)
    assert first <= 800, f"first record word {first} cycles after EOF"


@cocotb.test()
async def test_site_backpressure(dut):
    """Site beats to the search taken one in five cycles: records unchanged."""
    bench = Bench(dut, 28)
    await bench.start()
    rng = random.Random(28)
    bench.p_site_ready = 0.2
    bench.p_ready = 0.7
    live = Live(coast_limit=2)
    base = chain(rng, 24, spacing=5.0)
    for n in range(6):
        ions = [Ion(x=ion.x + 256 * rng.randint(-1, 1), y=ion.y, species=ion.species)
                for ion in base if rng.random() > 0.05]
        await bench.frame(Frame(300 + n, ions, ion_count=24, width=160), live, f"site hold {n}")


@cocotb.test()
async def test_coast_limit_per_species(dut):
    """Each track coasts up to the limit of its own species; 255 never loses one."""
    bench = Bench(dut, 29)
    await bench.start()
    live = Live(coast_limit=(1, 4, 255, 0), skip_site=0x100, skip_ion=0x100)
    species = [0, 1, 2, 3, 1, 0]
    base = [Ion(x=(10 + 9 * k) * 256, y=20 * 256, species=s, flags=0x8)
            for k, s in enumerate(species)]
    frame_num = 0
    await bench.frame(Frame(frame_num, base, ion_count=6), live, "all present")
    for n in range(8):
        frame_num += 1
        await bench.frame(Frame(frame_num, [], ion_count=6), live, f"all dark {n}")
    lost_frames = sorted({event[3] for event in bench.events})
    dut._log.info("ion-lost events %s", bench.events)
    assert lost_frames == [1, 2, 5], f"losses in frames {lost_frames}"
    assert [t.species for t in bench.model.tracks] == [2], "species 2 must stay"

    # A track takes the limit of its last ion's species
    frame_num += 1
    await bench.frame(Frame(frame_num, base[:3], ion_count=6), live, "three back")
    changed = [Ion(x=ion.x, y=ion.y, species=(2, 2, 0)[k], flags=0x8)
               for k, ion in enumerate(base[:3])]
    frame_num += 1
    await bench.frame(Frame(frame_num, changed, ion_count=6), live, "species change")
    for n in range(300):
        frame_num += 1
        await bench.frame(Frame(frame_num, [], ion_count=6), live, f"long dark {n}")
    held = (bench.records[-1][0][0] >> 40) & 0xFF
    coast = (bench.records[-1][5][0] >> 48) & 0xFF
    dut._log.info("after 300 dark frames: %d tracks held, coast count %d", held, coast)
    assert held == 2 and coast == 255, f"{held} tracks, coast count {coast}"


@cocotb.test()
async def test_coast_velocity_held(dut):
    """A moving chain goes dark: one step at the old velocity, then the tracks stand still."""
    bench = Bench(dut, 30)
    await bench.start()
    rng = random.Random(30)
    live = Live(alpha=0x80, beta=0x60, coast_limit=(20, 20, 20, 20))
    base = chain(rng, 5, spacing=10.0, x0=10.0, y=12.0)
    for n in range(6):
        ions = [Ion(x=ion.x + 200 * n, y=ion.y + 90 * n, species=ion.species, flags=0x8)
                for ion in base]
        await bench.frame(Frame(n, ions, ion_count=5, width=96, height=32), live, f"moving {n}")
    moving = [(t.vx, t.vy) for t in bench.model.tracks]
    assert all(vx > 0 and vy > 0 for vx, vy in moving), f"velocities {moving}"
    for n in range(6, 14):
        ions = [ion for k, ion in enumerate(base) if k in (0, 4)]
        ions = [Ion(x=ion.x + 200 * n, y=ion.y + 90 * n, species=ion.species, flags=0x8)
                for ion in ions]
        await bench.frame(Frame(n, ions, ion_count=5, width=96, height=32), live, f"dark {n}")
    still = [(t.x, t.y, t.vx, t.vy) for t in bench.model.tracks[1:4]]
    assert all(vx == 0 and vy == 0 for _, _, vx, vy in still), f"coasting tracks {still}"
    positions = [(bench.records[-1][4 + 2 * k][0], bench.records[-3][4 + 2 * k][0]) for k in (1, 2, 3)]
    assert all(now == before for now, before in positions), f"coasting positions moved {positions}"
    for n in range(14, 17):
        await bench.frame(Frame(n, [Ion(x=ion.x + 200 * 6, y=ion.y + 90 * 6, species=ion.species,
                                        flags=0x8) for ion in base],
                                ion_count=5, width=96, height=32), live, f"back {n}")


@cocotb.test()
async def test_origin_shift(dut):
    """Window moves between frames: tracks shift by the difference, not on a clear or an abort."""
    bench = Bench(dut, 32)
    await bench.start()
    rng = random.Random(32)
    live = Live(alpha=0xA0, beta=0x30, coast_limit=(4, 4, 4, 4), skip_site=0x400, skip_ion=0x400)
    base = chain(rng, 6, spacing=9.0, x0=20.0, y=16.0)
    sensor = [(ion.x + 100 * 256, ion.y + 40 * 256, ion.species) for ion in base]

    def seen(x0, y0, drop=()):
        return [Ion(x=x - x0 * 256, y=y - y0 * 256, species=s, flags=0x8)
                for k, (x, y, s) in enumerate(sensor) if k not in drop]

    # (x0, y0, aborted, ion count, dark ions) per frame
    plan = [
        (100, 40, 0, 6, ()), (100, 40, 0, 6, ()), (104, 38, 0, 6, ()), (104, 38, 0, 6, (2,)),
        (97, 43, 0, 6, (2,)), (90, 50, 1, 6, ()), (97, 43, 0, 6, ()), (95, 43, 0, 6, (0, 5)),
        (95, 44, 0, 6, ()), (88, 44, 0, 7, ()), (92, 41, 0, 7, ()), (92, 41, 0, 7, ()),
        (65535, 0, 0, 7, range(6)), (92, 41, 0, 7, ()), (92, 41, 0, 7, ()),
    ]
    for n, (x0, y0, aborted, count, drop) in enumerate(plan):
        frame = Frame(500 + n, seen(x0, y0, drop), ion_count=count, width=128, height=32,
                      status=aborted, x0=x0, y0=y0)
        await bench.frame(frame, live, f"origin {x0},{y0}{' aborted' if aborted else ''}")


@cocotb.test()
async def test_state_job_stalls(dut):
    """Jobs and site beats taken rarely, back-to-back frames with clears and losses."""
    bench = Bench(dut, 33)
    bench.p_job_ready = 0.05
    bench.p_state_site_ready = 0.1
    bench.p_ready = 0.8
    await bench.start()
    rng = random.Random(33)
    live = Live(coast_limit=(1, 2, 3, 255))
    base = chain(rng, 16, spacing=6.0)
    for n in range(10):
        ions = [Ion(x=ion.x + 256 * rng.randint(-1, 1), y=ion.y, species=ion.species, flags=0x8)
                for ion in base if rng.random() > 0.2]
        count = 16 if n < 6 else 15
        await bench.frame(Frame(700 + n, ions, ion_count=count, width=128, height=64), live,
                          f"stalled job {n}")
    await bench.frame(Frame(710, [], ion_count=15), live, "no ions")
    await bench.frame(Frame(711, [], ion_count=14), live, "cleared, no sites")
