"""AXI4 subordinate memory for the block's manager port"""

import random
from collections import deque

from .signals import Port

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
BURST_INCR = 1

AW_FIELDS = ("awaddr", "awlen", "awsize", "awburst", "awid", "awlock", "awcache", "awprot", "awqos")
AR_FIELDS = ("araddr", "arlen", "arsize", "arburst", "arid", "arlock", "arcache", "arprot", "arqos")


class Burst:
    def __init__(self, index, fields, cycle):
        self.index = index
        self.addr = fields["awaddr"]
        self.len = fields["awlen"]
        self.fields = fields
        self.cycle = cycle
        self.beats = 0
        self.resp = OKAY


class AxiMemory:
    """Byte-addressed sparse memory with random channel timing.

    Write data may come before, with or after its address. Beats that come
    ahead are kept and paired with the next addresses in order. Write
    responses come back in order after a random latency, counted from the
    later of the address and the last beat. A response other than OKAY can
    be set per address range or per burst index; such a burst leaves memory
    untouched. Reads are answered from memory, in order, after read_latency
    cycles, with a response per word from read_errors, and every read is
    logged as unexpected while reads_expected is False.

    awready_waits_for_w is the share of bursts whose address is held until
    wvalid of that burst was seen high in an earlier cycle (1.0 every burst).
    With wready_waits_for_aw, wready is raised only behind an accepted
    address, as a subordinate does that takes data only behind an address."""

    def __init__(self, dut, seed, checker, awready_probability=1.0, wready_probability=1.0,
                 b_latency=(0, 0), awready_waits_for_w=0.0, wready_waits_for_aw=False):
        self.rng = random.Random(seed)
        self.checker = checker
        self.awready_probability = awready_probability
        self.wready_probability = wready_probability
        self.b_latency = b_latency
        self.awready_waits_for_w = awready_waits_for_w
        self.wready_waits_for_aw = wready_waits_for_aw
        self.waiting_bursts = []
        self.error_ranges = []
        self.error_bursts = {}
        self.fail_next = deque()
        self.reads_expected = False
        self.read_latency = (0, 0)
        self.read_gap_probability = 0.0
        self.arready_probability = awready_probability
        self.arready_hold = (0, 0)
        self.read_errors = {}
        self.read_log = []
        self.max_reads_outstanding = 8
        self.stale_beats = 0
        self.most_reads_outstanding = 0
        self.write_guard = None
        self.bytes = {}
        self.bursts = []
        self.unexpected_reads = []
        self.writes = []

        names = ["awvalid", "awready", "wvalid", "wready", "wdata", "wstrb", "wlast",
                 "bvalid", "bready", "bid", "bresp", "arvalid", "arready", "rvalid", "rready",
                 "rid", "rdata", "rresp", "rlast"]
        self.port = {name: Port(dut, f"m_axi_{name}") for name in names + list(AW_FIELDS + AR_FIELDS)}
        self.reset_state()

    def reset_state(self):
        self.pending_data = deque()
        self.early = deque()
        self.early_open = False
        self.w_bursts_done = 0
        self.w_bursts_seen = 0
        self.aw_accepted = 0
        self.aw_draw = None
        self.responses = deque()
        self.reads = deque()
        self.aw_held = None
        self.w_held = None
        self.ar_held = None
        self.arready_held_left = 0
        self.stale = False
        self.awready = 0
        self.wready = 0
        self.bvalid = 0
        self.rvalid = 0
        self.arready = 0

    def idle(self):
        for name in ("awready", "wready", "bvalid", "arready", "rvalid"):
            self.port[name].force_set(0)
        for name in ("bid", "bresp", "rid", "rdata", "rresp", "rlast"):
            self.port[name].force_set(0)
        self.reset_state()

    # Memory access
    def write_word(self, addr, data, strobe=0xFF):
        for lane in range(8):
            if strobe >> lane & 1:
                self.bytes[addr + lane] = (data >> (8 * lane)) & 0xFF

    def read_word(self, addr):
        value = 0
        for lane in range(8):
            value |= self.bytes.get(addr + lane, 0) << (8 * lane)
        return value

    def read_words(self, addr, count):
        return [self.read_word(addr + 8 * k) for k in range(count)]

    def read_fails(self, addr):
        return self.read_response(addr) != OKAY

    def read_response(self, addr):
        return self.read_errors.get(addr & ~7, OKAY)

    def fill(self, addr, count, pattern):
        for k in range(count):
            self.write_word(addr + 8 * k, pattern)

    def response_for(self, burst):
        if self.fail_next:
            return self.fail_next.popleft()
        if burst.index in self.error_bursts:
            return self.error_bursts[burst.index]
        for low, high, resp in self.error_ranges:
            if low <= burst.addr < high:
                return resp
        return OKAY

    # One clock edge
    def sample(self, cycle, in_reset):
        port = self.port
        if in_reset:
            return
        check = self.checker

        awvalid = port["awvalid"].get()
        if awvalid:
            fields = {name: port[name].get() for name in AW_FIELDS}
            if self.aw_held is not None:
                check.expect(fields == self.aw_held, cycle, f"AW changed while waiting: {self.aw_held} -> {fields}")
            self.check_aw(cycle, fields)
            if self.awready:
                self.take_address(cycle, fields)
                self.aw_held = None
            else:
                self.aw_held = fields
        else:
            check.expect(self.aw_held is None, cycle, "awvalid dropped before awready")
            self.aw_held = None

        wvalid = port["wvalid"].get()
        if wvalid:
            beat = (port["wdata"].get(), port["wstrb"].get(), port["wlast"].get())
            if self.w_held is not None:
                check.expect(beat == self.w_held, cycle, f"W changed while waiting: {self.w_held} -> {beat}")
            self.w_bursts_seen = max(self.w_bursts_seen, self.w_bursts_done + 1)
            if self.wready:
                self.take_beat(cycle, beat)
                self.w_held = None
            else:
                self.w_held = beat
        else:
            check.expect(self.w_held is None, cycle, "wvalid dropped before wready")
            self.w_held = None

        if self.bvalid:
            if port["bready"].get() == 1:
                self.responses.popleft()
                self.bvalid = 0

        # rready may be high at any time, so only an address counts as a read
        arvalid = port["arvalid"].get()
        rready = port["rready"].get()
        if arvalid and not self.reads_expected:
            if len(self.unexpected_reads) < 10:
                check.error(cycle, f"read address while no read is expected: arvalid={arvalid}")
            self.unexpected_reads.append(cycle)
        if arvalid:
            fields = {name: port[name].get() for name in AR_FIELDS}
            if self.ar_held is not None:
                check.expect(fields == self.ar_held, cycle, f"AR changed while waiting: {self.ar_held} -> {fields}")
            self.check_ar(cycle, fields)
            if self.arready:
                latency = self.rng.randint(*self.read_latency)
                self.reads.append([fields, 0, cycle + 1 + latency])
                self.read_log.append((cycle, fields["araddr"], fields["arlen"]))
                self.most_reads_outstanding = max(self.most_reads_outstanding, len(self.reads))
                check.expect(len(self.reads) <= self.max_reads_outstanding, cycle,
                             f"{len(self.reads)} read bursts outstanding")
                self.ar_held = None
            else:
                self.ar_held = fields
        else:
            check.expect(self.ar_held is None, cycle, "arvalid dropped before arready")
            self.ar_held = None
        if self.rvalid and rready == 1:
            if self.stale:
                self.stale = False
                self.stale_beats -= 1
            else:
                request = self.reads[0]
                request[1] += 1
                if request[1] > request[0]["arlen"]:
                    self.reads.popleft()
            self.rvalid = 0

    def check_aw(self, cycle, fields):
        check = self.checker
        addr = fields["awaddr"]
        expect = {"awid": 0, "awsize": 3, "awburst": BURST_INCR, "awlock": 0, "awcache": 3, "awprot": 0, "awqos": 0}
        for name, value in expect.items():
            check.expect(fields[name] == value, cycle, f"{name}={fields[name]}, expected {value}")
        check.expect(fields["awlen"] <= 15, cycle, f"awlen {fields['awlen']} over 16 beats")
        check.expect(addr % 128 == 0, cycle, f"awaddr {addr:#x} not on a 128-byte boundary")
        end = addr + 8 * (fields["awlen"] + 1) - 1
        check.expect(addr >> 12 == end >> 12, cycle, f"burst at {addr:#x} crosses 4 KiB")

    def check_ar(self, cycle, fields):
        check = self.checker
        addr = fields["araddr"]
        expect = {"arid": 0, "arsize": 3, "arburst": BURST_INCR, "arlock": 0, "arcache": 3, "arprot": 0, "arqos": 0}
        for name, value in expect.items():
            check.expect(fields[name] == value, cycle, f"{name}={fields[name]}, expected {value}")
        check.expect(addr is not None and addr % 8 == 0, cycle, f"araddr {addr} not on an 8-byte word")
        if addr is None or fields["arlen"] is None:
            return
        end = addr + 8 * (fields["arlen"] + 1) - 1
        check.expect(addr >> 7 == end >> 7, cycle, f"read burst at {addr:#x}, {fields['arlen'] + 1} beats, crosses 128 bytes")

    # Write pairing
    def take_address(self, cycle, fields):
        burst = Burst(len(self.bursts), fields, cycle)
        burst.resp = self.response_for(burst)
        self.bursts.append(burst)
        self.aw_accepted += 1
        self.waiting_bursts.append(self.address_waits())
        self.aw_draw = None
        if not self.early:
            self.pending_data.append(burst)
            return
        beats = self.early.popleft()
        whole = bool(self.early) or not self.early_open
        if not self.early:
            self.early_open = False
        for beat_cycle, beat in beats:
            if burst.beats > burst.len:
                self.checker.error(beat_cycle, f"beat {burst.beats} ahead of burst len {burst.len + 1} at {burst.addr:#x}")
                break
            self.write_beat(beat_cycle, burst, beat)
        if burst.beats > burst.len:
            self.respond(cycle, burst)
        elif whole:
            self.checker.error(cycle, f"{len(beats)} beats ahead of burst len {burst.len + 1} at {burst.addr:#x}")
            self.respond(cycle, burst)
        else:
            self.pending_data.append(burst)

    def take_beat(self, cycle, beat):
        last = beat[2]
        if self.pending_data:
            burst = self.pending_data[0]
            self.write_beat(cycle, burst, beat)
            if burst.beats > burst.len:
                self.pending_data.popleft()
                self.respond(cycle, burst)
        else:
            if not self.early_open:
                self.early.append([])
                self.early_open = True
            self.early[-1].append((cycle, beat))
            self.checker.expect(last or len(self.early[-1]) < 16, cycle,
                                f"{len(self.early[-1])} beats ahead of their address without wlast")
            if last:
                self.early_open = False
        if last:
            self.w_bursts_done += 1

    def write_beat(self, cycle, burst, beat):
        data, strobe, last = beat
        addr = burst.addr + 8 * burst.beats
        self.checker.expect(strobe == 0xFF, cycle, f"wstrb {strobe:#x} at {addr:#x}")
        final = burst.beats == burst.len
        self.checker.expect(bool(last) == final, cycle,
                            f"wlast={last} on beat {burst.beats} of burst len {burst.len + 1} at {burst.addr:#x}")
        if self.write_guard is not None:
            self.write_guard(cycle, addr)
        if burst.resp == OKAY:
            self.write_word(addr, data, strobe)
        self.writes.append((cycle, addr, burst.index))
        burst.beats += 1

    def respond(self, cycle, burst):
        """Queue the response of a burst whose address and last beat are both in."""
        latency = self.rng.randint(*self.b_latency)
        self.responses.append((cycle + 1 + latency, burst.fields["awid"], burst.resp))

    def data_outstanding(self):
        return bool(self.pending_data or self.early)

    def address_waits(self):
        """Whether the next address waits for its data. The draw is made once
        a burst and compared with the share in force, so that a test can set
        the share after bring-up."""
        if self.aw_draw is None:
            self.aw_draw = self.rng.random()
        return self.aw_draw < self.awready_waits_for_w

    def address_ready(self):
        """awready for the next cycle, held low while the address waits for its data."""
        if self.address_waits() and self.w_bursts_seen <= self.aw_accepted:
            return 0
        return int(self.rng.random() < self.awready_probability)

    def drive(self, cycle):
        port = self.port
        self.awready = self.address_ready()
        self.wready = int(self.rng.random() < self.wready_probability)
        if self.wready_waits_for_aw and not self.pending_data:
            self.wready = 0
        port["awready"].set(self.awready)
        port["wready"].set(self.wready)
        if not self.bvalid and self.responses and self.responses[0][0] <= cycle:
            _, bid, bresp = self.responses[0]
            self.bvalid = 1
            port["bid"].set(bid)
            port["bresp"].set(bresp)
        port["bvalid"].set(self.bvalid)

        # arready is drawn each cycle, or held low for a drawn number of cycles
        if self.arready_held_left:
            self.arready_held_left -= 1
            self.arready = 0
        else:
            self.arready = int(self.rng.random() < self.arready_probability)
            if not self.arready and self.arready_hold[1]:
                self.arready_held_left = self.rng.randint(*self.arready_hold)
        port["arready"].set(self.arready)
        # A beat with no read behind it, as from a burst the reset cut off
        if not self.rvalid and not self.reads and self.stale_beats:
            self.rvalid = 1
            self.stale = True
            port["rid"].set(0)
            port["rdata"].set(self.rng.getrandbits(64))
            port["rresp"].set(OKAY)
            port["rlast"].set(1)
        if not self.rvalid and self.reads and self.reads[0][2] <= cycle:
            if not (self.read_gap_probability and self.rng.random() < self.read_gap_probability):
                fields, beat, _ = self.reads[0]
                addr = fields["araddr"] + 8 * beat
                self.rvalid = 1
                port["rid"].set(fields["arid"])
                port["rdata"].set(self.read_word(addr))
                port["rresp"].set(self.read_response(addr))
                port["rlast"].set(int(beat == fields["arlen"]))
        port["rvalid"].set(self.rvalid)
