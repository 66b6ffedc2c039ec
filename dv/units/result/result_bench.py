"""Cycle bench for pxt_result: record source, AXI memory, result sink, models."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLK_NS = 3
SLOT_BYTES = 2048
BURST_BEATS = 16
QUEUE_DEPTH = 8
MERGE_MAX = 15

EV_FRAME_DONE = 0
EV_ION_LOST = 3
EV_ERROR = 4
EV_STATE_REPORT = 6
EV_MOTION = 7
EV_ROTATION = 8
STATE_MAX_EVENTS = 7
STATE_TRACKS_PER_EVENT = 10
ERR_WRITE = 5
RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3


def pack_event(kind, merged, payload, frame):
    return (kind << 60) | (merged << 56) | ((payload & 0xFFFFFF) << 32) | (frame & 0xFFFFFFFF)


def unpack_event(word):
    return ((word >> 60) & 0xF, (word >> 56) & 0xF, (word >> 32) & 0xFFFFFF, word & 0xFFFFFFFF)


def make_series(rng, frame, tracks):
    """Payloads of the state report series of a frame with tracks held: two bits a
    track, ten tracks an event, report number in [22:20], last flag in [23]."""
    beats = max(1, -(-tracks // STATE_TRACKS_PER_EVENT))
    payloads = []
    for r in range(beats):
        bits = 0
        for j in range(STATE_TRACKS_PER_EVENT):
            if STATE_TRACKS_PER_EVENT * r + j < tracks:
                bits |= rng.getrandbits(2) << (2 * j)
        payloads.append(bits | (r << 20) | (int(r == beats - 1) << 23))
    return {"frame": frame, "payloads": payloads}


def record_words(ions):
    """Length of a record: 4 header words, two entry words and one motion word an ion,
    and two rotation words."""
    return 6 + 3 * ions


def make_record(rng, frame, ions):
    """Words of one record of the given ion count, random contents."""
    words = [(frame & 0xFFFFFFFF) | (ions << 32) | (rng.getrandbits(24) << 40)]
    words += [rng.getrandbits(64) for _ in range(record_words(ions) - 1)]
    return {"frame": frame, "words": words}


def bursts_of(length):
    """(first word, beats) of every burst of a record of length words."""
    return [(k, min(BURST_BEATS, length - k)) for k in range(0, length, BURST_BEATS)]


class EventModel:
    """The event queue rules of the result writer chapter, one cycle at a time."""

    def __init__(self):
        self.queue = deque()
        self.pending = {}  # kind -> [merged, payload, frame, events carried]
        self.order = []  # kinds of occupied pending registers, oldest first
        self.dropped = 0
        self.state_dropped = 0
        self.state_taken = 0
        self.state_drop_causes = []  # "pending" when the series had room, else "room"
        self.raised = {}  # kind -> number of events raised
        self.delivered = {}  # kind -> number of events carried by delivered messages

    def cycle(self, raised, pop, series=None):
        """raised: events of this cycle, oldest source first, as (kind, payload, frame).
        pop: whether the head entry leaves at the end of this cycle. series: a state
        report series raised in the same cycle, behind the events."""
        count = len(self.queue)
        pend_any = bool(self.order)
        popped = self.queue.popleft() if pop else None
        drain = None
        if pend_any and count < QUEUE_DEPTH:
            kind = self.order.pop(0)
            merged, payload, frame, carried = self.pending.pop(kind)
            drain = (kind, merged, payload, frame, carried)
        blocked = pend_any
        pushes = []
        for kind, payload, frame in raised:
            self.raised[kind] = self.raised.get(kind, 0) + 1
            if blocked or count + len(pushes) == QUEUE_DEPTH:
                if kind == EV_FRAME_DONE:
                    self.dropped += 1
                else:
                    blocked = True
                    if kind in self.pending:
                        entry = self.pending[kind]
                        entry[0] = min(entry[0] + 1, MERGE_MAX)
                        # A merged rotation event keeps every outcome it collected
                        entry[1] = payload | entry[1] if kind == EV_ROTATION else payload
                        entry[2] = frame
                        entry[3] += 1
                    else:
                        self.pending[kind] = [1, payload, frame, 1]
                        self.order.append(kind)
            else:
                pushes.append((kind, 0, payload, frame, 1))
        if series is not None:
            beats = series["payloads"]
            if not blocked and count + len(pushes) + len(beats) <= QUEUE_DEPTH:
                pushes += [(EV_STATE_REPORT, 0, p, series["frame"], 1) for p in beats]
                self.state_taken += 1
            else:
                self.state_dropped += 1
                room = count + len(pushes) + len(beats) <= QUEUE_DEPTH
                self.state_drop_causes.append("pending" if room else "room")
        if drain is not None:
            pushes = [drain]
        self.queue.extend(pushes)
        return popped


class AxiMemory:
    """AXI4 write subordinate with random ready, random B latency and injected errors.

    Data may arrive before, with or after its address. With aw_after_w set,
    awready stays low until wvalid has been high for the burst on the
    address channel, as a subordinate may do."""

    def __init__(self, rng, p_aw=1.0, p_w=1.0, b_latency=(0, 0)):
        self.rng = rng
        self.p_aw, self.p_w, self.b_latency = p_aw, p_w, b_latency
        self.aw_after_w = False
        self.mem = {}
        self.fail = {}  # AW serial -> response
        self.reset()

    def reset(self):
        self.aw = deque()  # (addr, len, resp) awaiting data
        self.w = deque()  # beats of whole bursts awaiting their address
        self.beats = []  # beats of the burst under way
        self.w_seen = 0  # bursts whose data has shown wvalid
        self.ahead = 0  # beats taken before their address
        self.b = deque()  # (cycle due, resp)
        self.aw_serial = 0
        self.b_out = None
        self.awready = self.wready = 0


class ResultBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle_no = 0
        self.axi = AxiMemory(self.rng)
        self.events = EventModel()
        self.p_rec = 1.0
        self.p_res = 1.0
        self.res_hold = False
        self.rec_queue = deque()
        self.rec_word = None  # (record, index) being offered
        self.rec_stalls = 0
        self.track_events = deque()  # (cycle, kind, payload, frame)
        self.err_events = deque()  # (cycle, code, frame)
        self.state_reports = deque()  # (cycle, series)
        self.series_before = None
        self.state_drop_expect = 0
        self.state_drops_seen = 0
        self.base = 0x4000_0000
        self.slots = 4
        self.tail = 0
        self.head = 0
        self.clear = False
        self.host_follow = False
        self.expect_aw = deque()  # (addr, len) expected in order
        self.outcomes = deque()  # per record in order: expected result
        self.in_flight = deque()  # records handed to the DUT, oldest first
        self.totals = {"written": 0, "overflow": 0, "write_error": 0, "dropped": 0}
        self.seen = {"written": 0, "overflow": 0, "write_error": 0, "dropped": 0}
        self.published = []
        self.got_events = []
        self.aw_serial_expect = 0
        self.drop_pulse_expect = 0
        self.raised_before = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("rec_valid", "rec_frame_num", "rec_data", "rec_header", "rec_last",
                     "track_event_valid", "track_event", "err_valid", "err_code", "err_frame",
                     "ring_clear", "awready", "wready", "bvalid", "bresp", "res_tready",
                     "perm_event_valid", "perm_event", "perm_report_valid", "perm_report",
                     "state_report_valid", "state_report_frame", "state_report_beats",
                     "state_report_payload"):
            getattr(dut, name).value = 0
        self.drive_ring()
        Clock(dut.clk, CLK_NS, unit="ns").start()
        await FallingEdge(dut.clk)
        await self.reset(4)

    def drive_ring(self):
        self.dut.ring_base.value = self.base
        self.dut.ring_slots.value = self.slots
        self.dut.ring_tail.value = self.tail

    async def reset(self, cycles):
        """Hold rst_n low for cycles; every valid and ready output must stay low.
        Returns at the falling edge that starts the first cycle after reset."""
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("rec_valid", "track_event_valid", "err_valid", "awready", "wready",
                     "bvalid", "res_tready", "perm_event_valid", "perm_report_valid",
                     "state_report_valid"):
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            for name in ("awvalid", "wvalid", "bready", "res_tvalid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        self.axi.reset()
        self.rec_word = None
        self.in_flight.clear()
        self.expect_aw.clear()
        self.events = EventModel()
        self.head = 0
        self.aw_serial_expect = 0
        self.drop_pulse_expect = 0
        self.raised_before = []
        self.series_before = None
        self.state_drop_expect = 0
        self.state_drops_seen = 0
        self.seen["dropped"] = self.events.dropped
        dut.rst_n.value = 1

    # Model of the writer: what each record handed over must become
    def plan_record(self, rec):
        """Outcome of rec, decided in record order against the current ring."""
        nxt = (self.head + 1) % self.slots
        if nxt == self.tail:
            rec["outcome"] = "full"
            return
        bursts = bursts_of(len(rec["words"]))
        slot = self.head
        resp = RESP_OKAY
        for first, beats in bursts:
            addr = self.base + slot * SLOT_BYTES + first * 8
            r = self.axi.fail.get(self.aw_serial_expect, RESP_OKAY)
            self.aw_serial_expect += 1
            if r != RESP_OKAY:
                resp = r
            self.expect_aw.append((addr, beats - 1))
        rec["slot"] = slot
        if resp == RESP_OKAY:
            rec["outcome"] = "written"
            self.head = nxt
        else:
            rec["outcome"] = "error"

    def send(self, rec):
        self.rec_queue.append(rec)

    def drive_cycle_inputs(self):
        """Choose this cycle's record word."""
        dut = self.dut
        if self.rec_word is None and self.rec_queue and self.rng.random() < self.p_rec:
            self.rec_word = (self.rec_queue.popleft(), 0)
        if self.rec_word is not None:
            rec, idx = self.rec_word
            dut.rec_valid.value = 1
            dut.rec_frame_num.value = rec["frame"]
            dut.rec_data.value = rec["words"][idx]
            dut.rec_header.value = 1 if idx < 4 else 0
            dut.rec_last.value = 1 if idx == len(rec["words"]) - 1 else 0
        else:
            dut.rec_valid.value = 0

    async def step(self):
        """One clock cycle, entered at its falling edge: read the outputs, drive the
        inputs, account for the handshakes of the coming rising edge."""
        dut = self.dut
        axi = self.axi
        self.cycle_no += 1
        cyc = self.cycle_no

        # Read this cycle's outputs (all come from flops)
        rec_ready = int(dut.rec_ready.value)
        awvalid = int(dut.awvalid.value)
        wvalid = int(dut.wvalid.value)
        bready = int(dut.bready.value)
        res_tvalid = int(dut.res_tvalid.value)
        written = int(dut.count_record_written.value)
        overflow = int(dut.count_record_overflow.value)
        write_error = int(dut.count_write_error.value)
        dropped = int(dut.count_event_dropped.value)
        state_dropped = int(dut.count_state_dropped.value)
        head = int(dut.ring_head.value)

        # Record source
        self.drive_cycle_inputs()
        rec_fire = False
        if self.rec_word is not None:
            rec_fire = bool(rec_ready)
            if not rec_ready:
                self.rec_stalls += 1

        # Track and ingest events of this cycle
        raised_writer = []
        if written:
            rec = self.in_flight[0]
            raised_writer.append((EV_FRAME_DONE, rec["slot"], rec["frame"]))
        if write_error:
            rec = self.in_flight[0]
            raised_writer.append((EV_ERROR, ERR_WRITE, rec["frame"]))
        raised = list(raised_writer)
        if self.track_events and self.track_events[0][0] <= cyc:
            _, kind, payload, frame = self.track_events.popleft()
            dut.track_event_valid.value = 1
            dut.track_event.value = pack_event(kind, 0, payload, frame)
            raised.append((kind, payload, frame))
        else:
            dut.track_event_valid.value = 0
        if self.err_events and self.err_events[0][0] <= cyc:
            _, code, frame = self.err_events.popleft()
            dut.err_valid.value = 1
            dut.err_code.value = code
            dut.err_frame.value = frame
            raised.append((EV_ERROR, code, frame))
        else:
            dut.err_valid.value = 0

        # State report series of this cycle
        series = None
        if self.state_reports and self.state_reports[0][0] <= cyc:
            _, series = self.state_reports.popleft()
            dut.state_report_valid.value = 1
            dut.state_report_frame.value = series["frame"]
            dut.state_report_beats.value = len(series["payloads"])
            dut.state_report_payload.value = sum(p << (24 * r)
                                                 for r, p in enumerate(series["payloads"]))
        else:
            dut.state_report_valid.value = 0

        # Result sink
        tready = 0 if self.res_hold else int(self.rng.random() < self.p_res)
        dut.res_tready.value = tready
        res_fire = res_tvalid and tready
        model_valid = len(self.events.queue) > 0
        assert res_tvalid == model_valid, \
            f"cycle {cyc}: tvalid {res_tvalid}, model queue holds {len(self.events.queue)}"
        # Events are routed in the cycle after they are raised
        expected = self.events.cycle(self.raised_before, res_fire, self.series_before)
        self.raised_before = raised
        self.series_before = series
        if res_fire:
            got = int(dut.res_tdata.value)
            assert got == pack_event(*expected[:4]), \
                f"cycle {cyc}: event {unpack_event(got)}, expected {expected[:4]}"
            self.got_events.append(expected)
            kind, merged, carried = expected[0], expected[1], expected[4]
            assert (merged == 0 and carried == 1) or merged == min(carried, 15)
            self.events.delivered[kind] = self.events.delivered.get(kind, 0) + carried
        assert dropped == self.drop_pulse_expect, f"cycle {cyc}: dropped pulse {dropped}"
        self.drop_pulse_expect = self.events.dropped - self.seen["dropped"] - dropped
        self.seen["dropped"] += dropped
        assert state_dropped == self.state_drop_expect, \
            f"cycle {cyc}: state report dropped pulse {state_dropped}"
        self.state_drop_expect = self.events.state_dropped - self.state_drops_seen - state_dropped
        self.state_drops_seen += state_dropped

        # Burst numbers on the two channels: accepted addresses, whole bursts of data
        w_burst = axi.aw_serial - len(axi.aw) + len(axi.w)
        if wvalid:
            # The writer offers the data of a burst only once its address is valid
            assert w_burst < axi.aw_serial + awvalid, \
                f"cycle {cyc}: data of burst {w_burst} before its address"
            axi.w_seen = max(axi.w_seen, w_burst + 1)

        # AXI address
        axi.awready = int(self.rng.random() < axi.p_aw)
        if axi.aw_after_w and axi.w_seen <= axi.aw_serial:
            axi.awready = 0
        dut.awready.value = axi.awready
        if awvalid and axi.awready:
            addr, alen = int(dut.awaddr.value), int(dut.awlen.value)
            assert self.expect_aw, f"cycle {cyc}: unexpected burst at {addr:#x}"
            exp = self.expect_aw.popleft()
            assert (addr, alen) == exp, \
                f"cycle {cyc}: burst {addr:#x} len {alen}, expected {exp[0]:#x} len {exp[1]}"
            resp = axi.fail.get(axi.aw_serial, RESP_OKAY)
            axi.aw_serial += 1
            axi.aw.append((addr, alen, resp))

        # AXI data, paired with addresses in order
        axi.wready = int(self.rng.random() < axi.p_w)
        dut.wready.value = axi.wready
        if wvalid and axi.wready:
            if len(axi.aw) <= len(axi.w):
                axi.ahead += 1
            axi.beats.append(int(dut.wdata.value))
            assert len(axi.beats) <= BURST_BEATS, f"cycle {cyc}: burst of over 16 beats"
            if int(dut.wlast.value):
                axi.w.append(axi.beats)
                axi.beats = []

        # Whole bursts with their address: written only when they answer OKAY
        while axi.aw and axi.w:
            addr, alen, resp = axi.aw.popleft()
            beats = axi.w.popleft()
            assert len(beats) == alen + 1, \
                f"cycle {cyc}: wlast on beat {len(beats) - 1} of a burst with awlen {alen}"
            if resp == RESP_OKAY:
                for k, word in enumerate(beats):
                    axi.mem[addr + 8 * k] = word
            lo, hi = axi.b_latency
            axi.b.append((cyc + 1 + self.rng.randint(lo, hi), resp))

        # AXI response, in order, each after its own latency
        if axi.b_out is None and axi.b and axi.b[0][0] <= cyc:
            axi.b_out = axi.b.popleft()[1]
        if axi.b_out is not None:
            dut.bvalid.value = 1
            dut.bresp.value = axi.b_out
            if bready:
                axi.b_out = None
        else:
            dut.bvalid.value = 0

        # Record handed over
        if rec_fire:
            rec, idx = self.rec_word
            if idx == 0:
                self.plan_record(rec)
                self.in_flight.append(rec)
            if idx + 1 == len(rec["words"]):
                self.rec_word = None
            else:
                self.rec_word = (rec, idx + 1)

        # Outcomes, in record order
        if overflow and self.in_flight and self.in_flight[0]["outcome"] == "full":
            rec = self.in_flight.popleft()
            self.log.info("cycle %d: frame %d dropped, ring full", cyc, rec["frame"])
            self.check_counts(overflow=1)
        elif written or write_error:
            rec = self.in_flight.popleft()
            if written:
                assert rec["outcome"] == "written", \
                    f"cycle {cyc}: frame {rec['frame']} published, expected {rec['outcome']}"
                self.check_slot(rec)
                self.published.append((rec["frame"], rec["slot"]))
                self.log.info("cycle %d: frame %d (%d words) published in slot %d",
                              cyc, rec["frame"], len(rec["words"]), rec["slot"])
                self.check_counts(written=1)
                assert head == (rec["slot"] + 1) % self.slots, f"cycle {cyc}: head {head}"
                if self.host_follow:
                    self.tail = rec["slot"]
                    dut.ring_tail.value = self.tail
            else:
                assert rec["outcome"] == "error", \
                    f"cycle {cyc}: frame {rec['frame']} refused, expected {rec['outcome']}"
                assert overflow, f"cycle {cyc}: write error without record overflow"
                self.log.info("cycle %d: frame %d refused after a write error", cyc, rec["frame"])
                self.check_counts(write_error=1, overflow=1)
                assert head == rec["slot"], f"cycle {cyc}: head {head} moved on an error"
        else:
            assert not overflow, f"cycle {cyc}: unexpected record overflow"

        await FallingEdge(dut.clk)

    def check_counts(self, written=0, overflow=0, write_error=0):
        self.totals["written"] += written
        self.totals["overflow"] += overflow
        self.totals["write_error"] += write_error

    def check_slot(self, rec):
        base = self.base + rec["slot"] * SLOT_BYTES
        for k, word in enumerate(rec["words"]):
            got = self.axi.mem.get(base + 8 * k)
            assert got == word, \
                f"frame {rec['frame']} word {k} at {base + 8 * k:#x}: {got}, expected {word:#x}"

    async def run_until_idle(self, limit=20000):
        """Step until every record and event has left and the AXI side is quiet."""
        for _ in range(limit):
            await self.step()
            if (not self.rec_queue and self.rec_word is None and not self.in_flight
                    and not self.axi.aw and not self.axi.w and not self.axi.beats
                    and not self.axi.b and self.axi.b_out is None
                    and not self.events.queue and not self.events.order
                    and not self.track_events and not self.err_events
                    and self.drop_pulse_expect == 0 and not self.raised_before
                    and not self.state_reports and self.series_before is None
                    and self.state_drop_expect == 0):
                for _ in range(4):
                    await self.step()
                return
        raise AssertionError(f"not idle after {limit} cycles: {len(self.in_flight)} records left")

    async def cycles(self, n):
        for _ in range(n):
            await self.step()

    async def fill_queue(self, code, frame):
        """Hold the stream and fill the event queue with error events of code, frames frame on."""
        self.got_events.clear()
        self.res_hold = True
        first = self.cycle_no + 1
        for n in range(QUEUE_DEPTH):
            self.err_events.append((first + n, code, frame + n))
        await self.cycles(QUEUE_DEPTH + 2)

    async def raise_events(self, frame, hold, cycles, sources, p_error, p_record, ions):
        """Raise events and send records for cycles cycles with the stream held or not.

        sources lists (probability, kind, payload) of the track table's
        events, of which at most one is raised a cycle; payload takes the
        random generator. Returns the next frame number."""
        rng = self.rng
        self.res_hold = hold
        start = self.cycle_no
        for c in range(cycles):
            cyc = start + c + 1
            draw = rng.random()
            bound = 0.0
            for probability, kind, payload in sources:
                bound += probability
                if draw < bound:
                    self.track_events.append((cyc, kind, payload(rng), frame))
                    break
            if rng.random() < p_error:
                self.err_events.append((cyc, rng.randrange(5), frame))
            if rng.random() < p_record:
                self.send(make_record(rng, frame, rng.choice(ions)))
                frame += 1
            await self.step()
        return frame

    def check_held_stream(self, kinds, kind, name):
        """Every event of kinds delivered, those of kind merged up to a saturated count,
        and a frame-done event dropped."""
        model = self.events
        for each in kinds:
            assert model.delivered.get(each, 0) == model.raised.get(each, 0), \
                f"kind {each}: raised {model.raised.get(each, 0)}, delivered {model.delivered.get(each, 0)}"
        messages = [e for e in self.got_events if e[0] == kind]
        merged = [e for e in messages if e[1] > 0]
        self.log.info("%d %s events raised, %d messages, %d of them merged, largest count %d",
                      model.raised.get(kind, 0), name, len(messages), len(merged),
                      max((e[1] for e in merged), default=0))
        assert any(e[1] > 1 for e in merged), f"no {name} event merged into an occupied register"
        assert any(e[1] == MERGE_MAX for e in merged), f"{name} merge count never saturated"
        assert model.raised.get(EV_FRAME_DONE, 0) > \
            len([e for e in self.got_events if e[0] == EV_FRAME_DONE]), "no frame done dropped"
