"""Cycle-driven testbench of the frame store: drivers, model checks, helpers."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from store_model import NUM_BANKS, READERS, SEG_PIXELS, StoreModel

CLK_NS = 3
LATENCY = 4  # response cycles after acceptance
STATE_LAG = 4  # bound on cycles from a beat to the bank state it changes
WAIT_LIMIT = 8  # cycles a ready read may lose to writes
STATE_BITS = 12
MAX_ERRORS = 20


# Field packing of the packed structs in pxt_pkg
def pack_beat(sof, eol, eof, x, y, data):
    return (sof << 34) | (eol << 33) | (eof << 32) | (x << 23) | (y << 16) | data


def pack_req(bank, row, x):
    return (bank << 20) | ((row & 0x1FF) << 11) | (x & 0x7FF)


def unpack_resp(value):
    pix = [(value >> (16 * lane)) & 0xFFFF for lane in range(SEG_PIXELS)]
    return ((value >> 544) & 1, (value >> 512) & 0xFFFFFFFF, pix)


def unpack_state(value, bank):
    field = (value >> (STATE_BITS * bank)) & ((1 << STATE_BITS) - 1)
    return {
        "busy": (field >> 11) & 1,
        "complete": (field >> 10) & 1,
        "aborted": (field >> 9) & 1,
        "cal_error": (field >> 8) & 1,
        "rows": field & 0xFF,
    }


class Request:
    def __init__(self, frame, row, x, bank=None):
        self.frame = frame
        self.row = row
        self.x = x
        self.bank = bank
        self.first_cycle = None
        self.accept_cycle = None
        self.waited = 0

    def __repr__(self):
        return f"read bank {self.bank} row {self.row} x {self.x} of {self.frame}"


class Release:
    def __init__(self, frame, after=None):
        self.frame = frame
        self.after = after


class Reader:
    def __init__(self, name, rng):
        self.name = name
        self.rng = rng
        self.queue = collections.deque()
        self.current = None
        self.expect = collections.deque()
        self.issue_prob = 1.0
        self.log = []
        self.stats = collections.Counter()

    def idle(self):
        return not self.queue and self.current is None and not self.expect


class StoreEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = StoreModel()
        self.cycle = 0
        self.ops = collections.deque()
        self.readers = {name: Reader(name, random.Random(seed * 7 + n)) for n, name in
                        enumerate(READERS)}
        self.reset_left = 0
        self.errors = []
        self.stats = collections.Counter()
        self.sample = None
        self.driven = {"beat": None, "abort": False, "reset": False,
                       "release": {name: None for name in READERS}}
        self.on_cycle = []

    # Set-up
    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ingest_store_wr_valid.value = 0
        dut.ingest_store_wr.value = 0
        dut.ingest_store_width.value = 0
        dut.ingest_store_height.value = 0
        dut.ingest_store_abort.value = 0
        dut.ingest_store_cal_error.value = 0
        for name in READERS:
            getattr(dut, f"{name}_store_req_valid").value = 0
            getattr(dut, f"{name}_store_req").value = 0
            getattr(dut, f"{name}_store_release").value = 0
            getattr(dut, f"{name}_store_release_bank").value = 0
        Clock(dut.clk, CLK_NS, unit="ns").start()
        self.reset_left = 3
        self.driven["reset"] = True
        cocotb.start_soon(self._run())
        await self.until(lambda: self.reset_left == 0 and not self.driven["reset"], 20)

    def error(self, text):
        if len(self.errors) < MAX_ERRORS:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # Scenario helpers
    def send_frame(self, frame, gap=0.0, abort_at=None):
        """Queue the beats of a frame, with idle cycles at probability gap, cut
        by an abort before pixel abort_at = (y, x)."""
        for y in range(frame.height):
            for x in range(frame.width):
                if abort_at == (y, x):
                    self.ops.append(("abort",))
                    return
                while gap and self.rng.random() < gap:
                    self.ops.append(("idle",))
                self.ops.append(("beat", frame, x, y))

    def read(self, name, frame, row, x, bank=None):
        request = Request(frame, row, x, bank)
        self.readers[name].queue.append(request)
        return request

    def release(self, name, frame, after=None):
        """Queue a release behind the reader's reads; it goes out once every
        response is back, the frame is finished and after() holds."""
        self.readers[name].queue.append(Release(frame, after))

    def reset(self, cycles):
        self.reset_left = cycles

    def idle(self):
        driven = self.driven
        pending = (driven["beat"] is not None or driven["abort"]
                   or any(bank is not None for bank in driven["release"].values()))
        return not pending and not self.ops and all(r.idle() for r in self.readers.values())

    async def until(self, predicate, limit, what="condition"):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.errors:
                raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
            if predicate():
                return
        raise AssertionError(f"timed out after {limit} cycles waiting for {what}")

    async def drain(self, limit=200000):
        await self.until(self.idle, limit, "the queues to drain")

    def check_done(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def summary(self):
        parts = [f"{key} {value}" for key, value in sorted(self.stats.items())]
        for reader in self.readers.values():
            parts += [f"{reader.name} {key} {value}" for key, value in sorted(reader.stats.items())]
        return ", ".join(parts)

    def _release_due(self, reader, item):
        frame = item.frame
        finished = frame.eof_cycle if frame.abort_cycle is None else frame.abort_cycle
        if reader.expect or frame.sof_cycle is None or finished is None:
            return False
        if self.cycle <= finished + STATE_LAG:
            return False
        return item.after is None or item.after()

    # Engine
    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self._sample()
            self._check()
            for hook in list(self.on_cycle):
                hook(self.cycle, self.sample)
            self.cycle += 1
            if self.cycle % 5000 == 0:
                self.dut._log.info("cycle %d: %s", self.cycle, self.summary())
            self._drive()

    def _sample(self):
        dut = self.dut
        in_reset = self.driven["reset"]

        def read(handle):
            value = handle.value
            if not value.is_resolvable:
                if not in_reset:
                    self.error(f"{handle._name} is {value}")
                return 0
            return int(value)

        state_value = read(dut.store_all_bank_state)
        sample = {
            "bank_free": read(dut.store_ingest_bank_free),
            "bank": read(dut.store_ingest_bank),
            "state": [unpack_state(state_value, bank) for bank in range(NUM_BANKS)],
        }
        for name in READERS:
            sample[f"{name}_ready"] = read(getattr(dut, f"{name}_store_req_ready"))
            valid = read(getattr(dut, f"store_{name}_resp_valid"))
            sample[f"{name}_resp_valid"] = valid
            if valid:
                sample[f"{name}_resp"] = unpack_resp(read(getattr(dut, f"store_{name}_resp")))
        self.sample = sample

    def _check(self):
        cycle = self.cycle
        sample = self.sample
        if self.driven["reset"]:
            for name, reader in self.readers.items():
                if reader.current is not None and sample[f"{name}_ready"]:
                    self.error(f"{name} request ready during reset")
                if sample[f"{name}_resp_valid"]:
                    self.error(f"{name} response during reset")
            self.stats["reset cycles"] += 1
            return

        self._check_state(cycle, sample)
        for name, reader in self.readers.items():
            self._check_response(cycle, reader, sample)
        self._check_requests(cycle, sample)
        self._apply_events(cycle, sample)

    def _check_state(self, cycle, sample):
        model = self.model
        if sample["bank"] != model.next_bank:
            self.error(f"offered bank {sample['bank']}, model {model.next_bank}")
        if sample["bank_free"] != int(not model.busy(model.next_bank)):
            self.error(f"bank_free {sample['bank_free']} for bank {model.next_bank}")
        for bank in range(NUM_BANKS):
            state = sample["state"][bank]
            frame = model.banks[bank]
            if state["cal_error"]:
                self.error(f"bank {bank} cal_error set")
            if frame is None:
                if state["busy"] or state["complete"] or state["aborted"] or state["rows"]:
                    self.error(f"free bank {bank} shows state {state}")
                continue
            if not state["busy"]:
                self.error(f"bank {bank} of {frame} not busy")
            aborted = frame.aborted_before(cycle)
            if state["aborted"] != int(aborted):
                self.error(f"bank {bank} aborted {state['aborted']}, model {int(aborted)}")
            eof_sent = frame.eof_cycle is not None and frame.eof_cycle < cycle
            if aborted:
                if not state["complete"]:
                    self.error(f"aborted bank {bank} not complete")
            else:
                if state["complete"] and not eof_sent:
                    self.error(f"bank {bank} complete before its end of frame")
                if (frame.eof_cycle is not None and frame.eof_cycle <= cycle - STATE_LAG
                        and not state["complete"]):
                    self.error(f"bank {bank} not complete {STATE_LAG} cycles after end of frame")
                if state["rows"] < frame.rows_sent_by(cycle - STATE_LAG):
                    self.error(f"bank {bank} rows {state['rows']} lag the rows sent")
            if state["rows"] > frame.rows_sent_by(cycle - 1):
                self.error(f"bank {bank} rows {state['rows']} ahead of the rows sent")

    def _check_response(self, cycle, reader, sample):
        valid = sample[f"{reader.name}_resp_valid"]
        due = reader.expect[0][0] if reader.expect else None
        if not valid:
            if due is not None and due <= cycle:
                self.error(f"{reader.name} response missing for {reader.expect[0][2]}")
                reader.expect.popleft()
            return
        if due != cycle:
            self.error(f"{reader.name} response in cycle {cycle}, expected in {due}")
            return
        _, expected, request = reader.expect.popleft()
        got = sample[f"{reader.name}_resp"]
        if got != expected:
            lanes = [lane for lane in range(SEG_PIXELS)
                     if got[2][lane] != expected[2][lane]]
            self.error(f"{reader.name} {request}: aborted {got[0]}/{expected[0]}, "
                       f"valid {got[1]:08x}/{expected[1]:08x}, lanes wrong {lanes[:8]}")
        reader.stats["responses"] += 1
        if expected[0]:
            reader.stats["aborted"] += 1
        elif expected[1] == 0:
            reader.stats["empty"] += 1

    def _check_requests(self, cycle, sample):
        model = self.model
        fired = {}
        for name, reader in self.readers.items():
            request = reader.current
            if request is None:
                continue
            frame = model.banks[request.bank]
            if sample[f"{name}_ready"]:
                fired[name] = request
                reader.current = None
                request.accept_cycle = cycle
                if frame is None:
                    self.error(f"{name} {request} accepted for a free bank")
                    continue
                if request.frame is not None and frame is not request.frame:
                    self.error(f"{name} {request} accepted for {frame}")
                if model.needs_data(frame, request.row, cycle):
                    if not frame.row_sent_before(request.row, cycle):
                        self.error(f"{name} {request} accepted before its row was sent")
                    reader.stats["waited"] += request.waited > 0
                expected = model.response(frame, request.row, request.x, cycle)
                reader.expect.append((cycle + LATENCY, expected, request))
                reader.stats["reads"] += 1
                continue
            if frame is None:
                continue
            if not model.needs_data(frame, request.row, cycle):
                self.error(f"{name} {request} held though it needs no data")
            elif frame.row_sent_before(request.row, cycle):
                request.waited += 1
                ahead = [other for other in READERS[:READERS.index(name)]
                         if other in fired and fired[other].bank == request.bank
                         and model.needs_data(frame, fired[other].row, cycle)]
                if ahead:
                    request.waited -= 1
                    reader.stats[f"lost to {ahead[0]}"] += 1
                if request.waited > WAIT_LIMIT:
                    self.error(f"{name} {request} held {request.waited} cycles after its row")
            else:
                reader.stats["watermark cycles"] += 1

        names = [name for name in READERS if name in fired]
        for n, first in enumerate(names):
            for second in names[n + 1:]:
                one, two = fired[first], fired[second]
                frame = model.banks[one.bank]
                if (one.bank == two.bank and frame is not None
                        and model.needs_data(frame, one.row, cycle)
                        and model.needs_data(frame, two.row, cycle)):
                    self.error(f"{first} and {second} both read bank {one.bank} in one cycle")
                if one.bank != two.bank:
                    self.stats["parallel reads"] += 1

    def _apply_events(self, cycle, sample):
        model = self.model
        beat = self.driven["beat"]
        if beat is not None:
            frame, x, y = beat
            if x == 0 and y == 0:
                if not sample["bank_free"]:
                    self.error("start of frame sent to a busy bank")
                model.allocate(frame, cycle)
                self.stats["frames"] += 1
            if x == frame.width - 1:
                frame.eol_cycles.append(cycle)
                if y == frame.height - 1:
                    frame.eof_cycle = cycle
            self.stats["beats"] += 1
        if self.driven["abort"]:
            if model.abort(cycle) is not None:
                self.stats["aborts"] += 1
        for name in READERS:
            bank = self.driven["release"][name]
            if bank is not None:
                model.release(name, bank, cycle)
                self.stats[f"{name} releases"] += 1

    def _drive(self):
        dut = self.dut
        driven = {"beat": None, "abort": False, "reset": False,
                  "release": {name: None for name in READERS}}

        # Reset
        if self.reset_left > 0:
            self.reset_left -= 1
            driven["reset"] = True
            if not self.driven["reset"]:
                self.model.reset()
                self.ops.clear()
                for reader in self.readers.values():
                    reader.expect.clear()
        if self.driven["reset"] and not driven["reset"]:
            for reader in self.readers.values():
                reader.current = None
        dut.rst_n.value = 0 if driven["reset"] else 1

        # Ingest
        wr_valid = 0
        wr_value = 0
        if self.ops and not driven["reset"]:
            op = self.ops[0]
            if op[0] == "beat":
                frame, x, y = op[1], op[2], op[3]
                sof = x == 0 and y == 0
                if not sof or self.sample["bank_free"]:
                    self.ops.popleft()
                    eol = x == frame.width - 1
                    eof = eol and y == frame.height - 1
                    wr_valid = 1
                    wr_value = pack_beat(int(sof), int(eol), int(eof), x, y,
                                         int(frame.data[y, x]))
                    driven["beat"] = (frame, x, y)
                    if sof:
                        dut.ingest_store_width.value = frame.width
                        dut.ingest_store_height.value = frame.height
            elif op[0] == "abort":
                self.ops.popleft()
                driven["abort"] = True
            else:
                self.ops.popleft()
        dut.ingest_store_wr_valid.value = wr_valid
        dut.ingest_store_wr.value = wr_value
        dut.ingest_store_abort.value = int(driven["abort"])

        # Readers
        for name, reader in self.readers.items():
            release = None
            if reader.current is None and reader.queue and not driven["reset"]:
                item = reader.queue[0]
                if isinstance(item, Release):
                    if self._release_due(reader, item):
                        reader.queue.popleft()
                        release = item.frame.bank
                elif item.bank is not None or item.frame.sof_cycle is not None:
                    if reader.rng.random() < reader.issue_prob:
                        reader.queue.popleft()
                        if item.bank is None:
                            item.bank = item.frame.bank
                        item.first_cycle = self.cycle
                        reader.current = item
            request = reader.current
            getattr(dut, f"{name}_store_req_valid").value = int(request is not None)
            if request is not None:
                getattr(dut, f"{name}_store_req").value = pack_req(request.bank, request.row,
                                                                  request.x)
            driven["release"][name] = release
            getattr(dut, f"{name}_store_release").value = int(release is not None)
            if release is not None:
                getattr(dut, f"{name}_store_release_bank").value = release

        self.driven = driven


def random_reads(rng, frame, count, inside=0.8):
    """Reads of one frame: aligned and unaligned, mostly inside the window."""
    reads = []
    for _ in range(count):
        if rng.random() < inside:
            row = rng.randrange(frame.height)
            x = rng.randrange(-30, frame.width)
        else:
            row = rng.choice([-2, -1, frame.height, frame.height + 3,
                              rng.randrange(frame.height)])
            x = rng.choice([-64, -32, -34, frame.width, frame.width + 10, 480, 1022,
                            -1024, rng.randrange(-100, 600)])
        x &= ~31 if rng.random() < 0.3 else ~1
        reads.append((row, x))
    return reads
