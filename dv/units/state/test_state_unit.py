"""Smoke test of pxt_state against a direct reading of the state chapter."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Lock

MAX_SPECIES = 4
MODE_ROTATE = 2
FRAME_MASK = 0xFFFFFFFF
SEG_PIXELS = 32
RESP_LATENCY = 4
SAT_HIGH = 0x7FFF
SAT_LOW = 0x8000


def seeded(default):
    """The testcase's own seed at PXT_SEED 1, and another one for every other PXT_SEED."""
    run = int(os.environ.get("PXT_SEED", "1"))
    return default if run == 1 else default + 1000 * (run - 1)


# Packed struct layouts of pxt_pkg, most significant field first
CFG = [("mode", 2), ("ion_count", 7), ("species_count", 3), ("tmpl_size", 16),
       ("psf_width", 32), ("fit_iters", 3), ("win_x0", 16), ("win_y0", 16),
       ("win_width", 10), ("win_height", 8), ("tmpl_set", 1), ("rot_center_x", 24),
       ("rot_center_y", 24), ("rot_step", 24)]
CTX = [("frame_num", 32), ("bank", 1), ("cfg", sum(width for _, width in CFG)), ("status", 6)]
STATE_LIVE = [("enable", 4), ("aperture", 16), ("weight", 32), ("rate", 16), ("dark", 80),
              ("bright", 80), ("band_low", 64), ("band_high", 64)]
JOB = [("frame_num", 32), ("mode", 2), ("ion_count", 7), ("win_x0", 16), ("win_y0", 16),
       ("sites", 7), ("cleared", 1), ("clear_next", 1)]
SITE = [("site", 6), ("origin", 6), ("fresh", 1), ("species", 2), ("confirmed", 1),
        ("conf_species", 2), ("pred_x", 20), ("pred_y", 20), ("last", 1)]
REC = [("frame_num", 32), ("data", 64), ("header", 1), ("last", 1)]
REQ = [("bank", 1), ("row", 9), ("x", 11)]
REPORT = [("frame_num", 32), ("beats", 3), ("payload", 168)]
LIVE_OTHER_BITS = 245


def pack(layout, values):
    word = 0
    for name, width in layout:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    out = {}
    for name, width in reversed(layout):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


def pack_array(values, width):
    return sum((v & ((1 << width) - 1)) << (width * n) for n, v in enumerate(values))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


# Reference: the state chapter read directly
def level_step(count, dark, bright, weight, rate, low, high, hold):
    thr = dark + ((weight * (bright - dark)) >> 8)
    is_bright = count >= thr
    if rate == 0 or hold:
        return is_bright, dark, bright
    if is_bright:
        b1, d1 = bright + ((count - bright) >> rate), dark
    else:
        d1, b1 = dark + ((count - dark) >> rate), bright
    if b1 - d1 > high:
        if is_bright:
            d1 = b1 - high
        else:
            b1 = d1 + high
    elif b1 - d1 < low:
        if is_bright:
            d1 = b1 - low
        else:
            b1 = d1 + low
    return is_bright, sat(d1, 20), sat(b1, 20)


class Reference:
    def __init__(self):
        self.job = None
        self.levels = []

    def frame(self, frame):
        """Results by track, the report and the levels after frame N."""
        live = frame["live"]
        job = self.job
        tracks = 0
        if job and job["mode"] == frame["mode"] and job["ion_count"] == frame["ion_count"] \
                and not job.get("clear_next"):
            tracks = len(job["sites"])
        # In rotating mode only a job of frame N - 1 fits frame N
        stale = frame["mode"] == MODE_ROTATE and \
            (job is None or job["frame_num"] != (frame["num"] - 1) & FRAME_MASK)
        frame["stale"] = stale
        results = []
        for t in range(tracks):
            site = job["sites"][t]
            species = site["conf_species"] if site["confirmed"] else site["species"]
            if stale or not live["enable"] >> species & 1:
                results.append(None)
                continue
            side = live["aperture"][species]
            half = side // 2
            cx = ((site["pred_x"] + 128) >> 8) - (frame["x0"] - job["x0"])
            cy = ((site["pred_y"] + 128) >> 8) - (frame["y0"] - job["y0"])
            total, clipped, saturated = 0, False, False
            for y in range(cy - half, cy + half + 1):
                for x in range(cx - half, cx + half + 1):
                    if not (0 <= x < frame["width"] and 0 <= y < frame["height"]):
                        clipped = True
                        continue
                    code = frame["image"][y][x]
                    saturated |= code in (SAT_HIGH, SAT_LOW)
                    total += signed(code, 16)
            count = sat(total, 20)
            dark, bright, key = self.levels[t]
            is_bright, dark, bright = level_step(
                count, dark, bright, live["weight"][species], live["rate"][species],
                live["low"][species], live["high"][species], clipped or saturated)
            self.levels[t] = (dark, bright, key)
            results.append({"count": sat(count >> 4, 14), "bright": int(is_bright),
                            "clipped": int(clipped), "saturated": int(saturated)})
        report = None
        if live["enable"]:
            beats = max(1, -(-tracks // 10))
            payloads = []
            for r in range(beats):
                bits = 0
                for j in range(10):
                    t = 10 * r + j
                    if t < tracks and results[t] is not None:
                        bits |= (results[t]["bright"] | 2) << (2 * j)
                payloads.append(bits | (r << 20) | (int(r == beats - 1) << 23))
            report = (frame["num"], beats, payloads)
        return results, report

    def take_job(self, frame, results, job):
        live = frame["live"]
        levels, fields = [], []
        for site in job["sites"]:
            species = site["conf_species"] if site["confirmed"] else site["species"]
            key = (site["confirmed"], species)
            origin = site["origin"]
            if not site["fresh"] and self.levels[origin][2] == key:
                levels.append(self.levels[origin])
            else:
                levels.append((live["dark"][species], live["bright"][species], key))
            result = None if site["fresh"] or origin >= len(results) else results[origin]
            fields.append(result)
        self.levels = levels
        self.job = job
        return fields


def merge_fields(data, fields):
    if fields is None:
        return data
    data |= (fields["count"] & 0x3FFF) << 18
    flags = fields["bright"] | 2 | fields["clipped"] << 2 | fields["saturated"] << 3
    return data | flags << 50


# Record format of the interface chapter
HEADER_WORDS = 4
ENTRY_WORDS = 2
ROT_WORDS = 2
STATE_BITS = 0x3FFF << 18 | 0xF << 50
ENTRY_EMPTY = 1 << 46
MOTION_ALARM = 61
MOTION_FIELDS = (1 << 62) - 1
WORD_MASK = (1 << 64) - 1


def record_length(ion_count):
    return HEADER_WORDS + (ENTRY_WORDS + 1) * ion_count + ROT_WORDS


def header_words(draws, frame_num, mode, ion_count, held, cleared):
    """Header fields at their places, drawn from one random word each."""
    word0 = (frame_num & 0xFFFFFFFF) | ion_count << 32 | held << 40 | \
        (draws[0] >> 48 & 0xFF) % 65 << 48 | (mode & 3) << 56
    matched = (draws[1] >> 8 & 0xFF) % (held + 1)
    word1 = draws[1] & 0xE | cleared << 4 | matched << 8 | draws[1] & 0xFFFFFF << 16
    word2 = draws[2] & ((1 << 58) - 1)
    confirmed = (draws[3] >> 56 & 0x7F) % (held + 1)
    word3 = draws[3] & (0x7FFFFFF | 0xFFFFFF << 32) | confirmed << 56
    return [word0, word1, word2, word3]


def entry_words(draws, n, held, raw):
    """Both words of entry n with the state bits 0, as the track table writes them."""
    first, second = draws
    if raw:
        return [first & ~STATE_BITS, second]
    if n >= held:
        return [0, ENTRY_EMPTY | n << 32]
    first &= 0x3FFFF | 0x3FFFF << 32
    second = second & (0xFFFFFFFF | 0x3 << 38 | 0xFF << 40 | 0xFF << 48 | 0x3 << 56) & \
        ~ENTRY_EMPTY | n << 32
    return [first, second]


def motion_word(rng, n, held, raw):
    """Motion word of entry n: any bit pattern in a raw record, else the fields of the format."""
    if raw:
        pick = rng.random()
        if pick < 0.05:
            return WORD_MASK
        if pick < 0.1:
            return 1 << rng.randrange(64)
        if pick < 0.15:
            return WORD_MASK ^ 1 << rng.randrange(64)
        return rng.getrandbits(64)
    if n >= held:
        return 0
    return rng.getrandbits(64) & MOTION_FIELDS


class RecordSource:
    """Record words as the track table sends them, with the words the unit must give back."""

    def __init__(self, seed):
        self.rng = random.Random(seed * 7919 + 17)
        self.motion_ones = 0
        self.motion_zeros = 0
        self.alarms = 0
        self.motion_words = 0
        self.raw_records = 0
        self.records = 0
        self.rot_words = 0

    def record(self, frame_num, mode, ion_count, held, cleared, merged):
        """Sent and expected words of one record, merged(n, data) giving entry n's state bits."""
        # Make every other record raw, so that short tests reach every motion bit
        rng = self.rng
        raw = self.records % 2 == 0
        self.records += 1
        self.raw_records += raw
        draws = [rng.getrandbits(64) for _ in range(HEADER_WORDS + ENTRY_WORDS * ion_count)]
        data = header_words(draws, frame_num, mode, ion_count, held, cleared)
        expect = list(data)
        for n in range(ion_count):
            words = entry_words(draws[HEADER_WORDS + ENTRY_WORDS * n:][:ENTRY_WORDS], n, held,
                                raw)
            data += words
            expect += [merged(n, words[0]) if n < held else words[0]] + words[1:]
        for n in range(ion_count):
            word = motion_word(rng, n, held, raw)
            self.motion_ones |= word
            self.motion_zeros |= ~word & WORD_MASK
            self.alarms += word >> MOTION_ALARM & 1
            self.motion_words += 1
            data.append(word)
            expect.append(word)
        # Rotation words pass unchanged, whatever they hold
        for _ in range(ROT_WORDS):
            word = motion_word(rng, 0, 1, True)
            self.rot_words += 1
            data.append(word)
            expect.append(word)
        total = record_length(ion_count)
        sent = [{"frame_num": frame_num, "data": d, "header": int(w < HEADER_WORDS),
                 "last": int(w == total - 1)} for w, d in enumerate(data)]
        return sent, [dict(word, data=d) for word, d in zip(sent, expect)]


# Stimulus
def random_live(rng, enable=None):
    return {
        "enable": rng.randrange(16) if enable is None else enable,
        "aperture": [rng.choice([1, 3, 5, 7, 9]) for _ in range(MAX_SPECIES)],
        "weight": [rng.randrange(256) for _ in range(MAX_SPECIES)],
        "rate": [rng.choice([0, 1, 2, 3, 4, 15]) for _ in range(MAX_SPECIES)],
        "dark": [rng.randrange(-3000, 3000) for _ in range(MAX_SPECIES)],
        "bright": [rng.randrange(0, 20000) for _ in range(MAX_SPECIES)],
        "low": [rng.randrange(0, 400) for _ in range(MAX_SPECIES)],
        "high": [rng.randrange(400, 70000) & 0xFFFF for _ in range(MAX_SPECIES)],
    }


def pack_live(live):
    low = live["low"]
    high = [max(h, lo) for h, lo in zip(live["high"], low)]
    state = pack(STATE_LIVE, {
        "enable": live["enable"],
        "aperture": pack_array(live["aperture"], 4),
        "weight": pack_array(live["weight"], 8),
        "rate": pack_array(live["rate"], 4),
        "dark": pack_array(live["dark"], 20),
        "bright": pack_array(live["bright"], 20),
        "band_low": pack_array(low, 16),
        "band_high": pack_array(high, 16),
    })
    live["high"] = high
    return state


def random_image(rng, width, height):
    image = []
    for _ in range(height):
        row = []
        for _ in range(width):
            pick = rng.random()
            if pick < 0.01:
                row.append(SAT_HIGH)
            elif pick < 0.015:
                row.append(SAT_LOW)
            else:
                row.append(rng.randrange(-400, 2000) & 0xFFFF)
        image.append(row)
    return image


def random_sites(rng, count, previous, cleared, width, height):
    origins = [] if cleared else list(range(len(previous)))
    rng.shuffle(origins)
    sites = []
    for n in range(count):
        fresh = not origins or rng.random() < 0.1
        origin = 0 if fresh else origins.pop()
        site = {"site": n, "origin": origin, "fresh": int(fresh),
                "species": rng.randrange(4), "confirmed": int(rng.random() < 0.4),
                "conf_species": rng.randrange(4)}
        if fresh:
            site["pred_x"] = rng.choice([rng.randrange(-3 * 256, (width + 3) * 256),
                                         rng.randrange(-(1 << 19), 1 << 19),
                                         rng.randrange(0, width * 256)])
            site["pred_y"] = rng.choice([rng.randrange(-3 * 256, (height + 3) * 256),
                                         rng.randrange(0, height * 256)])
        else:
            # Most tracks keep their species and stay near their place
            old = previous[origin]
            if rng.random() < 0.9:
                for name in ("species", "confirmed", "conf_species"):
                    site[name] = old[name]
            site["pred_x"] = max(-(1 << 19), min((1 << 19) - 1,
                                                 old["pred_x"] + rng.randrange(-200, 201)))
            site["pred_y"] = max(-(1 << 19), min((1 << 19) - 1,
                                                 old["pred_y"] + rng.randrange(-200, 201)))
        sites.append(site)
    return sites


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.source = RecordSource(seed)
        self.cycle = 0
        self.banks = [{"busy": 0, "complete": 0, "aborted": 0, "rows": 0, "frame": None,
                       "released": 0} for _ in range(2)]
        self.responses = {}
        self.job_queue = collections.deque()
        self.site_queue = collections.deque()
        self.rec_queue = collections.deque()
        self.take = None
        self.reports = []
        self.records = []
        self.records_ended = 0
        self.errors = 0
        self.ready_prob = 0.7
        self.marker_cycle = {}
        self.release_cycle = {}
        self.tracks = {}
        self.class_lag = collections.Counter()
        self.report_lag = []
        self.last_site_cycle = None
        self.fields_lag = []
        self.out_ready_prob = 0.8
        self.reads = collections.Counter()

    async def start(self):
        dut = self.dut
        for name in ["ingest_state_ctx_take", "ingest_state_ctx", "regs_state_live",
                     "store_state_bank_state", "state_store_req_ready", "store_state_resp_valid",
                     "store_state_resp", "track_state_job_valid", "track_state_job",
                     "track_state_site_valid", "track_state_site", "track_state_rec_valid",
                     "track_state_rec", "state_result_rec_ready", "regs_state_level_req",
                     "regs_state_level_addr"]:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 3, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def bank_word(self):
        word = 0
        for bank in reversed(self.banks):
            word = (word << 12) | (bank["busy"] << 11) | (bank["complete"] << 10) | \
                (bank["aborted"] << 9) | bank["rows"]
        return word

    def answer(self, req):
        bank = self.banks[req["bank"]]
        frame = bank["frame"]
        row, x = signed(req["row"], 9), signed(req["x"], 11)
        valid, pix = 0, 0
        if not bank["aborted"] and 0 <= row < frame["height"]:
            for lane in range(SEG_PIXELS):
                if 0 <= x + lane < frame["width"]:
                    valid |= 1 << lane
                    pix |= frame["image"][row][x + lane] << (16 * lane)
        return (bank["aborted"] << 544) | (valid << 512) | pix

    def req_ready(self, req):
        bank = self.banks[req["bank"]]
        if not bank["busy"]:
            return False
        row = signed(req["row"], 9)
        frame = bank["frame"]
        outside = row < 0 or row >= frame["height"] or bank["aborted"]
        return outside or ((row < bank["rows"] or bank["complete"]) and
                           self.rng.random() < self.ready_prob)

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            # Outputs of the cycle
            if int(dut.state_result_report_valid.value):
                report = unpack(REPORT, int(dut.state_result_report.value))
                self.reports.append(report)
                marker = self.marker_cycle.get(report["frame_num"])
                if marker is not None:
                    self.report_lag.append(self.cycle - marker)
                    tracks = self.tracks[report["frame_num"]]
                    lag = self.cycle - self.release_cycle[report["frame_num"]] - tracks
                    self.class_lag[lag] += 1
            if self.last_site_cycle is not None and int(dut.track_state_rec_ready.value):
                self.fields_lag.append(self.cycle - self.last_site_cycle)
                self.last_site_cycle = None
            if int(dut.state_store_release.value):
                bank = self.banks[int(dut.state_store_release_bank.value)]
                if not bank["complete"] or bank["released"]:
                    raise AssertionError(f"cycle {self.cycle}: bad release of frame {bank['frame']['num']}")
                bank["released"] = 1
                self.release_cycle[bank["frame"]["num"]] = self.cycle
            out_ready = self.rng.random() < self.out_ready_prob
            if int(dut.state_result_rec_valid.value) and out_ready:
                self.records.append(unpack(REC, int(dut.state_result_rec.value)))
                self.records_ended += self.records[-1]["last"]
            dut.state_result_rec_ready.value = int(out_ready)

            # Frame store
            resp = self.responses.pop(self.cycle, None)
            dut.store_state_resp_valid.value = int(resp is not None)
            dut.store_state_resp.value = resp if resp is not None else 0
            ready = 0
            if int(dut.state_store_req_valid.value):
                req = unpack(REQ, int(dut.state_store_req.value))
                if self.req_ready(req):
                    ready = 1
                    self.responses[self.cycle + RESP_LATENCY] = self.answer(req)
                    self.reads[self.banks[req["bank"]]["frame"]["num"]] += 1
            dut.state_store_req_ready.value = ready
            dut.store_state_bank_state.value = self.bank_word()

            # Context take
            dut.ingest_state_ctx_take.value = int(self.take is not None)
            if self.take is not None:
                dut.ingest_state_ctx.value = self.take[0]
                dut.regs_state_live.value = self.take[1]
                self.take = None

            # Track table: job, sites, record words
            self.drive_stream("track_state_job", self.job_queue, JOB)
            self.drive_stream("track_state_site", self.site_queue, SITE)
            self.drive_stream("track_state_rec", self.rec_queue, REC, prob=0.8)

    def drive_stream(self, name, queue, layout, prob=1.0):
        dut = self.dut
        valid = getattr(dut, name + "_valid")
        ready = int(getattr(dut, name + "_ready").value)
        held = int(valid.value)
        if queue and (held or self.rng.random() < prob):
            valid.value = 1
            getattr(dut, name).value = pack(layout, queue[0])
            if ready:
                beat = queue.popleft()
                if name == "track_state_site" and beat["last"]:
                    self.last_site_cycle = self.cycle
        else:
            valid.value = 0

    async def wait(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"cycle {self.cycle}: timed out waiting for {what}")


async def offer_frame(bench, rng, num, frame_num, mode, ion_count, x0, y0, width, height, live,
                      live_word):
    """Wait for the frame's bank, fill it with a random image and offer its context."""
    bank_index = num % 2
    bank = bench.banks[bank_index]
    await bench.wait(lambda: not bank["busy"], 20000, f"bank {bank_index} free")
    frame = {"num": frame_num, "mode": mode, "ion_count": ion_count, "x0": x0, "y0": y0,
             "width": width, "height": height, "live": live,
             "image": random_image(rng, width, height)}
    cfg = pack(CFG, {"mode": mode, "ion_count": ion_count, "win_x0": x0, "win_y0": y0,
                     "win_width": width, "win_height": height})
    ctx = pack(CTX, {"frame_num": frame["num"], "bank": bank_index, "cfg": cfg})
    bank.update(busy=1, complete=0, aborted=0, rows=0, frame=frame, released=0)
    bench.take = (ctx, live_word)
    return bank, frame


async def run_sequence(dut, seed, frames, enable=None, abort_prob=0.15, tracks_max=24, mode=0,
                       first_frame=1000, abort_at=(), lost_prob=0.0):
    bench = Bench(dut, seed)
    rng = bench.rng
    await bench.start()
    ref = Reference()
    width, height, ion_count = 48, 20, 64
    stale_frames = []
    previous_aborted = False
    x0, y0 = 100, 40
    previous = []
    expected_reports = []
    expected_records = []
    seen = collections.Counter()
    for num in range(frames):
        # Occasional change of mode, ion count or window
        change = rng.random()
        if change < 0.05:
            ion_count = rng.randrange(max(1, tracks_max // 2), 64)
        elif change < 0.2:
            x0 += rng.randrange(-4, 5)
            y0 += rng.randrange(-4, 5)
        live = random_live(rng, enable)
        live_word = pack_live(live)
        bank, frame = await offer_frame(bench, rng, num, (first_frame + num) & FRAME_MASK, mode,
                                        ion_count, x0, y0, width, height, live, live_word)
        aborted = rng.random() < abort_prob or num in abort_at
        abort_row = rng.randrange(height)
        # Write the rows
        for row in range(height):
            for _ in range(rng.choice([1, 3, 10])):
                await FallingEdge(dut.clk)
            if aborted and row == abort_row:
                bank.update(complete=1, aborted=1)
                break
            bank["rows"] = row + 1
        if not aborted:
            bank["complete"] = 1
            bench.marker_cycle[frame["num"]] = bench.cycle
        results, report = (None, None)
        if not aborted:
            results, report = ref.frame(frame)
            bench.tracks[frame["num"]] = len(results)
            if frame["stale"]:
                stale_frames.append(frame["num"])
                seen["stale_tracks"] += len(results)
            elif mode == MODE_ROTATE:
                seen["rotating_discriminated"] += sum(r is not None for r in results)
            if previous_aborted:
                seen["after_abort_discriminated"] += sum(r is not None for r in results)
            if report:
                expected_reports.append(report)
            # Job of the tracked frame, a little later
            cleared = ion_count != (ref.job or {}).get("ion_count", ion_count) or \
                bool((ref.job or {}).get("clear_next"))
            # A rotating frame that declares the rotation lost clears the next one
            clear_next = int(mode == MODE_ROTATE and rng.random() < lost_prob)
            seen["clear_next"] += clear_next
            count = len(previous) + rng.randrange(-2, 4)
            if rng.random() < 0.1:
                count = rng.randrange(0, tracks_max + 1)
            count = max(0, min(ion_count, tracks_max, count))
            sites = random_sites(rng, count, previous, cleared or ref.job is None, width,
                                 height)
            previous = sites
            job = {"frame_num": frame["num"], "mode": mode, "ion_count": ion_count,
                   "x0": x0, "y0": y0, "sites": sites, "clear_next": clear_next}
            for n, site in enumerate(sites):
                site["last"] = int(n == len(sites) - 1)
            fields = ref.take_job(frame, results, job)
            for _ in range(rng.randrange(1, 60)):
                await FallingEdge(dut.clk)
            bench.job_queue.append({"frame_num": frame["num"], "mode": mode,
                                    "ion_count": ion_count, "win_x0": x0, "win_y0": y0,
                                    "sites": len(sites), "cleared": int(cleared),
                                    "clear_next": clear_next})
            bench.site_queue.extend(sites)
            for result in fields:
                if result is not None:
                    seen["discriminated"] += 1
                    for flag in ("bright", "clipped", "saturated"):
                        seen[flag] += result[flag]
            sent, expect = bench.source.record(
                frame["num"], mode, ion_count, len(sites), int(cleared),
                lambda n, data: merge_fields(data, fields[n]))
            bench.rec_queue.extend(sent)
            expected_records.extend(expect)
        previous_aborted = aborted
        # The detector and matcher have released the bank
        cocotb.start_soon(free_bank(bench, bank, frame["num"]))
        dut._log.info("frame %d sent (%s), %d reports and %d record words so far", frame["num"],
                      "aborted" if aborted else "complete", len(bench.reports),
                      len(bench.records))
    await bench.wait(lambda: bench.records_ended == bench.source.records and
                     len(bench.reports) == len(expected_reports), 50000, "the last record")
    for _ in range(50):
        await FallingEdge(dut.clk)
    dut._log.info("fields expected: %s", dict(seen))
    dut._log.info("report after the marker: %d to %d cycles; record open after the last site "
                  "beat: %d to %d cycles", min(bench.report_lag), max(bench.report_lag),
                  min(bench.fields_lag), max(bench.fields_lag))
    dut._log.info("report after the release, less one cycle a track: %s cycles (frames)",
                  dict(bench.class_lag))
    check(dut, bench, expected_reports, expected_records)
    read_stale = {num: bench.reads[num] for num in stale_frames if bench.reads[num]}
    dut._log.info("%d rotating frames bound to an older job (%s), %d of their tracks; reads %s",
                  len(stale_frames), stale_frames[:8], seen["stale_tracks"], read_stale)
    assert not read_stale, f"pixels read for frames bound to an older job: {read_stale}"
    seen["stale_frames"] = len(stale_frames)
    return seen


async def free_bank(bench, bank, num):
    await bench.wait(lambda: bank["released"], 60000, f"release of frame {num}")
    await FallingEdge(bench.dut.clk)
    bank.update(busy=0, complete=0, aborted=0, rows=0)


def check(dut, bench, expected_reports, expected_records):
    got = [(r["frame_num"], r["beats"],
            [(r["payload"] >> (24 * n)) & 0xFFFFFF for n in range(r["beats"])])
           for r in bench.reports]
    errors = 0
    assert len(got) == len(expected_reports), \
        f"{len(got)} reports, expected {len(expected_reports)}"
    for have, want in zip(got, expected_reports):
        if have != (want[0], want[1], want[2]):
            errors += 1
            dut._log.error("report %s, expected %s", have, want)
    motion_words, motion_errors = check_motion(dut, bench, expected_records)
    if len(bench.records) != len(expected_records):
        errors += 1
        dut._log.error("%d record words, expected %d", len(bench.records), len(expected_records))
    for have, want in zip(bench.records, expected_records):
        if have != want:
            errors += 1
            if errors < 20:
                dut._log.error("record word %s, expected %s (xor %x)", have, want,
                               have["data"] ^ want["data"])
    dut._log.info("%d reports and %d record words checked, %d mismatches", len(got),
                  len(bench.records), errors)
    assert errors == 0 and motion_errors == 0, \
        f"{errors} record word and {motion_errors} motion word mismatches"


def split_records(words):
    records, current = [], []
    for word in words:
        current.append(word)
        if word["last"]:
            records.append(current)
            current = []
    if current:
        records.append(current)
    return records


def check_motion(dut, bench, expected_records):
    """Every record's length and its motion section, word by word in place."""
    source = bench.source
    full = WORD_MASK
    assert source.motion_words > 0, "no motion word was sent"
    assert source.motion_ones == full and source.motion_zeros == full, \
        (f"motion bits never 1: {full & ~source.motion_ones:#x}, "
         f"never 0: {full & ~source.motion_zeros:#x}")
    assert source.alarms > 0, "no motion word with the alarm set was sent"
    got, want = split_records(bench.records), split_records(expected_records)
    checked, errors, rotation_checked = 0, 0, 0
    if len(got) != len(want):
        errors += 1
        dut._log.error("%d records left the unit, expected %d", len(got), len(want))
    for number, (have, record) in enumerate(zip(got, want)):
        ions = (len(record) - HEADER_WORDS - ROT_WORDS) // (ENTRY_WORDS + 1)
        assert record_length(ions) == len(record), f"expected record {number} is malformed"
        frame = record[0]["frame_num"]
        if len(have) != len(record):
            errors += 1
            dut._log.error("record of frame %d has %d words, expected %d", frame, len(have),
                           len(record))
        for n in range(ions):
            index = HEADER_WORDS + ENTRY_WORDS * ions + n
            checked += 1
            if index < len(have) and have[index] == record[index]:
                continue
            errors += 1
            if errors < 20:
                seen = "missing" if index >= len(have) else f"{have[index]['data']:#018x}"
                dut._log.error("frame %d motion word %d (record word %d): %s, expected %#018x",
                               frame, n, index, seen, record[index]["data"])
        for k in range(ROT_WORDS):
            index = HEADER_WORDS + (ENTRY_WORDS + 1) * ions + k
            rotation_checked += 1
            if index >= len(have) or have[index] != record[index]:
                errors += 1
                dut._log.error("frame %d rotation word %d (record word %d) changed", frame, k,
                               index)
    dut._log.info("%d records with %d motion words checked (%d raw, %d words with the alarm "
                  "set), %d rotation words checked, %d mismatches", len(want), checked,
                  source.raw_records, source.alarms, rotation_checked, errors)
    assert rotation_checked == source.rot_words, \
        f"{rotation_checked} rotation words checked, {source.rot_words} sent"
    assert checked == source.motion_words, \
        f"{checked} motion words checked, {source.motion_words} sent"
    return checked, errors


@cocotb.test()
async def test_state_random(dut):
    """Random tracks, apertures, parameters and aborts over 40 frames."""
    seen = await run_sequence(dut, seeded(5), 40)
    assert min(seen[k] for k in ("discriminated", "bright", "clipped", "saturated")) > 0, seen


@cocotb.test()
async def test_state_all_enabled(dut):
    """Every species enabled, up to 64 tracks, no aborts."""
    await run_sequence(dut, seeded(9), 16, enable=0xF, abort_prob=0.0, tracks_max=64)


# Level window
WINDOW_LIMIT = 80


def window_words(levels, weights):
    """Every word of the level window for the levels of one job, by (track, word)."""
    words = {}
    for n in range(64):
        if n < len(levels):
            dark, bright, key = levels[n]
            threshold = dark + ((weights[key[1]] * (bright - dark)) >> 8)
            values = (dark, bright, threshold, 1 | key[0] << 1 | key[1] << 2)
        else:
            values = (0, 0, 0, 0)
        for word, value in enumerate(values):
            words[n, word] = value & 0xFFFFFFFF
    return words


class WindowReader:
    """Reads of the level window as the register block makes them, one at a time."""

    def __init__(self, bench):
        self.bench = bench
        self.waits = []
        self.lock = Lock()

    async def read(self, track, word):
        async with self.lock:
            return await self.transfer(track, word)

    async def transfer(self, track, word):
        dut = self.bench.dut
        dut.regs_state_level_addr.value = track << 2 | word
        dut.regs_state_level_req.value = 1
        for wait in range(WINDOW_LIMIT):
            await FallingEdge(dut.clk)
            if int(dut.state_regs_level_ack.value):
                value = int(dut.state_regs_level_data.value)
                self.waits.append(wait + 1)
                # Drop the request after the cycle of the answer, as the register block does
                await FallingEdge(dut.clk)
                dut.regs_state_level_req.value = 0
                if int(dut.state_regs_level_ack.value):
                    raise AssertionError(f"cycle {self.bench.cycle}: second ack for one read")
                return value
        raise AssertionError(f"cycle {self.bench.cycle}: no ack within {WINDOW_LIMIT} cycles")


async def background_reads(reader, versions, stop, rng):
    """Random reads while frames run; each must give a version of the table the read can meet."""
    checked = 0
    while not stop["now"]:
        track, word = rng.randrange(64), rng.choice([0, 1, 3])
        allowed = {v[track, word] for v in versions[-4:]}
        value = await reader.read(track, word)
        allowed |= {v[track, word] for v in versions[-4:]}
        assert value in allowed, \
            f"cycle {reader.bench.cycle}: track {track} word {word} read {value:#x}, none of {allowed}"
        checked += 1
        for _ in range(rng.randrange(1, 6)):
            await FallingEdge(reader.bench.dut.clk)
    stop["checked"] = checked


@cocotb.test()
async def test_state_window(dut):
    """Level window read after every frame, and at random while frames run."""
    bench = Bench(dut, seeded(13))
    rng = bench.rng
    await bench.start()
    reader = WindowReader(bench)
    ref = Reference()
    width, height, mode, ion_count = 48, 20, 0, 64
    x0, y0 = 100, 40
    previous = []
    versions = [window_words([], [0] * MAX_SPECIES)]
    stop = {"now": False}
    expected_reports, expected_records = [], []
    background = cocotb.start_soon(background_reads(reader, versions, stop, random.Random(seeded(14))))
    quiet_words = 0
    for num in range(24):
        live = random_live(rng, 0xF)
        live_word = pack_live(live)
        bank, frame = await offer_frame(bench, rng, num, 500 + num, mode, ion_count, x0, y0,
                                        width, height, live, live_word)
        aborted = num % 7 == 5
        for row in range(height):
            await FallingEdge(dut.clk)
            if aborted and row == height - 1:
                bank.update(complete=1, aborted=1)
                break
            bank["rows"] = row + 1
        if not aborted:
            bank["complete"] = 1
            bench.marker_cycle[frame["num"]] = bench.cycle
        cocotb.start_soon(free_bank(bench, bank, frame["num"]))
        # Weights change with the take, so the versions of the table carry the new ones
        versions.append(window_words(ref.levels, live["weight"]))
        if aborted:
            continue
        results, report = ref.frame(frame)
        bench.tracks[frame["num"]] = len(results)
        expected_reports.append(report)
        versions.append(window_words(ref.levels, live["weight"]))
        count = max(0, min(64, len(previous) + rng.randrange(-3, 6)))
        if num == 12:
            count = 64
        sites = random_sites(rng, count, previous, ref.job is None, width, height)
        previous = sites
        for n, site in enumerate(sites):
            site["last"] = int(n == len(sites) - 1)
        job = {"frame_num": frame["num"], "mode": mode, "ion_count": ion_count, "x0": x0,
               "y0": y0, "sites": sites}
        fields = ref.take_job(frame, results, job)
        versions.append(window_words(ref.levels, live["weight"]))
        bench.job_queue.append({"frame_num": frame["num"], "mode": mode, "ion_count": ion_count,
                                "win_x0": x0, "win_y0": y0, "sites": len(sites), "cleared": 0})
        bench.site_queue.extend(sites)
        sent, expect = bench.source.record(frame["num"], mode, ion_count, len(sites), 0,
                                           lambda n, data: merge_fields(data, fields[n]))
        bench.rec_queue.extend(sent)
        expected_records.extend(expect)
        await bench.wait(lambda: bench.records_ended == bench.source.records, 50000,
                         f"record of frame {frame['num']}")
        # Read every word of the held tracks and two past them between frames
        want = versions[-1]
        for track in range(min(64, len(sites) + 2)):
            for word in range(4):
                value = await reader.read(track, word)
                quiet_words += 1
                assert value == want[track, word], \
                    (f"frame {frame['num']} track {track} word {word}: read {value:#x}, "
                     f"model {want[track, word]:#x}")
        dut._log.info("frame %d: %d tracks, window matches the levels", frame["num"], len(sites))
    stop["now"] = True
    await background
    await bench.wait(lambda: len(bench.reports) == len(expected_reports), 50000, "the last report")
    dut._log.info("%d window words read between frames and %d while frames ran, ack after %d to %d "
                  "cycles", quiet_words, stop["checked"], min(reader.waits), max(reader.waits))
    check(dut, bench, expected_reports, expected_records)


@cocotb.test()
async def test_state_rotating(dut):
    """Rotating mode with aborted frames: a frame whose job is not from the frame just before
    it reads no pixel and discriminates no track, the others are discriminated as usual, a
    job that declared the rotation lost leaves the next frame no tracks, and frame numbers
    wrap through 2^32."""
    seen = await run_sequence(dut, seeded(13), 40, enable=0xF, abort_prob=0.2, tracks_max=20,
                              mode=MODE_ROTATE, first_frame=0xFFFFFFF0, lost_prob=0.1)
    dut._log.info("rotating: %s", dict(seen))
    assert seen["stale_frames"] > 0 and seen["stale_tracks"] > 0, seen
    assert seen["clear_next"] > 0, seen
    assert seen["rotating_discriminated"] > 0, seen


@cocotb.test()
async def test_state_job_two_back_rotating(dut):
    """In rotating mode the frame after an aborted one, whose job is that of frame N - 2,
    is not discriminated."""
    seen = await run_sequence(dut, seeded(17), 8, enable=0xF, abort_prob=0.0, tracks_max=12,
                              mode=MODE_ROTATE, abort_at=(3, 6))
    dut._log.info("rotating: %s", dict(seen))
    assert seen["stale_frames"] == 3 and seen["stale_tracks"] > 0, seen
    assert seen["after_abort_discriminated"] == 0 and seen["rotating_discriminated"] > 0, seen


@cocotb.test()
async def test_state_job_two_back_2d(dut):
    """The same frames in 2D mode: the frame after an aborted one is discriminated with
    the job of frame N - 2."""
    seen = await run_sequence(dut, seeded(17), 8, enable=0xF, abort_prob=0.0, tracks_max=12,
                              mode=1, abort_at=(3, 6))
    dut._log.info("2D: %s", dict(seen))
    assert seen["stale_frames"] == 0 and seen["after_abort_discriminated"] > 0, seen
