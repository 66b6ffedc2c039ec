"""Detector testbench: frame-store stand-in, ingest stand-in and output collector."""

import random
from collections import deque

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from det_model import detect

LATENCY = 2
SEG_PIXELS = 32
BEAT_SOF, BEAT_ITEM, BEAT_EOF = 0, 1, 2

# Packed field positions (LSB, width), from pxt_pkg
CTX_W = 225
CAND_W = 56
STATUS_ABORTED, STATUS_CAL_ERROR, STATUS_CAND_OVERFLOW = 0, 1, 2
CTX_TMPL_SET, CTX_HEIGHT, CTX_WIDTH, CTX_BANK, CTX_FRAME_NUM = 78, 79, 87, 192, 193
LIVE_THRESHOLD, LIVE_TAPS, LIVE_BOX = 508, 532, 564


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


class Frame:
    """One frame to send and what came back for it."""

    def __init__(self, pix, box_width=7, taps=(64, 48, 24, 8), threshold=1000, abort_row=None,
                 cal_error=False, row_cycles=None, ctx_noise=0, label="", after_idle=False):
        self.pix = np.asarray(pix, dtype=np.int64)
        self.height, self.width = self.pix.shape
        self.box_width = box_width
        self.taps = tuple(taps)
        self.threshold = threshold
        self.abort_row = abort_row
        self.cal_error = cal_error
        self.row_cycles = self.width if row_cycles is None else row_cycles
        self.ctx_noise = ctx_noise
        self.label = label
        self.after_idle = after_idle
        self.bank = None
        self.ctx = None
        self.expected, self.overflow = detect(self.pix, box_width, taps, threshold)
        self.sof = None
        self.items = []
        self.eof = None
        self.start_cycle = None
        self.eof_cycle = None
        self.written_cycle = None
        self.released = 0

    def make_ctx(self, frame_num, bank):
        self.bank = bank
        ctx = self.ctx_noise & ((1 << CTX_W) - 1)
        ctx &= ~(((1 << 10) - 1) << CTX_WIDTH | ((1 << 8) - 1) << CTX_HEIGHT | 1 << CTX_BANK)
        ctx &= ~(((1 << 32) - 1) << CTX_FRAME_NUM | 0x7)
        ctx |= self.width << CTX_WIDTH | self.height << CTX_HEIGHT | bank << CTX_BANK
        ctx |= (frame_num & 0xffffffff) << CTX_FRAME_NUM
        self.ctx = ctx
        return ctx

    def live(self):
        value = (self.threshold & 0xffffff) << LIVE_THRESHOLD
        for k, tap in enumerate(self.taps):
            value |= tap << (LIVE_TAPS + 8 * k)
        value |= (self.box_width & 0xf) << LIVE_BOX
        return value


class Bank:
    def __init__(self):
        self.free = True
        self.frame = None
        self.rows = 0
        self.complete = False
        self.aborted = False
        self.cal_error = False

    def state(self):
        busy = not self.free
        return (int(busy) << 11 | int(self.complete) << 10 | int(self.aborted) << 9 |
                int(self.cal_error) << 8 | (self.rows & 0xff))


class DetEnv:
    def __init__(self, dut, seed, ready_prob=1.0, latency=LATENCY):
        self.dut = dut
        self.latency = latency
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.cycle = 0
        self.banks = [Bank(), Bank()]
        self.pending = deque()
        self.frames = []
        self.ctx_queue = deque()
        self.writing = None
        self.next_row_at = 0
        self.resp_queue = deque()
        self.out_frames = deque()
        self.current_out = None
        self.det_frames = deque()
        self.overflow_pulses = 0
        self.releases = 0
        self.frame_num = 0
        self.max_in_flight = 0
        self.in_flight = 0
        self.req_held = None
        self.errors = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 3, unit="ns").start()
        dut.rst_n.value = 0
        dut.ingest_det_ctx_valid.value = 0
        dut.ingest_det_ctx.value = 0
        dut.regs_det_live.value = 0
        dut.det_store_req_ready.value = 0
        dut.store_det_resp_valid.value = 0
        dut.store_det_resp.value = 0
        dut.store_det_bank_state.value = 0
        dut.det_match_ready.value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
            if int(dut.ingest_det_ctx_ready.value) or int(dut.det_store_req_valid.value):
                self.errors.append("handshake active in reset")
        dut.rst_n.value = 1

    def send(self, frame):
        self.pending.append(frame)
        self.frames.append(frame)

    def log(self, msg, *args):
        self.dut._log.info("cycle %d: " + msg, self.cycle, *args)

    # Ingest stand-in: one frame at a time, banks used alternately
    def ingest_step(self):
        if self.writing is None and self.pending:
            frame = self.pending[0]
            bank_idx = self.frame_num % 2
            bank = self.banks[bank_idx]
            idle = all(f.eof is not None for f in self.frames if f.ctx is not None)
            if bank.free and (idle or not frame.after_idle):
                self.pending.popleft()
                bank.free = False
                bank.frame = frame
                bank.rows = 0
                bank.complete = False
                bank.aborted = False
                bank.cal_error = False
                frame.make_ctx(self.frame_num, bank_idx)
                self.frame_num += 1
                self.ctx_queue.append(frame)
                self.writing = frame
                self.next_row_at = self.cycle + frame.row_cycles
        frame = self.writing
        if frame is None:
            return
        bank = self.banks[frame.bank]
        while self.writing is not None and self.cycle >= self.next_row_at:
            bank.rows += 1
            self.next_row_at += frame.row_cycles
            if frame.abort_row is not None and bank.rows >= frame.abort_row:
                bank.aborted = True
                self.log("frame %s aborted at row %d", frame.label, bank.rows)
                self.writing = None
            elif bank.rows == frame.height:
                bank.complete = True
                bank.cal_error = frame.cal_error
                frame.written_cycle = self.cycle
                self.writing = None

    def respond(self, req):
        bank_idx = req >> 20
        row = signed(field(req, 11, 9), 9)
        x = signed(field(req, 0, 11), 11)
        bank = self.banks[bank_idx]
        frame = bank.frame
        value = 0
        if bank.aborted:
            value = 1 << 544
        else:
            valid = 0
            for lane in range(SEG_PIXELS):
                col = x + lane
                if 0 <= row < frame.height and 0 <= col < frame.width:
                    valid |= 1 << lane
                    value |= (int(frame.pix[row, col]) & 0xffff) << (16 * lane)
                else:
                    value |= self.rng.getrandbits(16) << (16 * lane)
            value |= valid << 512
        return value

    def req_ready(self, req):
        bank_idx = req >> 20
        row = signed(field(req, 11, 9), 9)
        bank = self.banks[bank_idx]
        if bank.free or bank.frame is None:
            self.errors.append(f"cycle {self.cycle}: read of free bank {bank_idx}")
            return False
        if self.det_frames and self.det_frames[0].bank != bank_idx:
            self.errors.append(f"cycle {self.cycle}: read of bank {bank_idx}, frame is in "
                               f"bank {self.det_frames[0].bank}")
        return row < bank.rows or bank.complete or bank.aborted

    def take_beat(self, beat):
        kind = beat >> (CTX_W + CAND_W)
        ctx = field(beat, CAND_W, CTX_W)
        cand = field(beat, 0, CAND_W)
        if kind == BEAT_SOF:
            if self.current_out is not None:
                self.errors.append(f"cycle {self.cycle}: SOF inside a frame")
            if not self.out_frames:
                self.errors.append(f"cycle {self.cycle}: SOF with no frame started")
                return
            self.current_out = self.out_frames.popleft()
            self.current_out.sof = ctx
        elif kind == BEAT_ITEM:
            if self.current_out is None:
                self.errors.append(f"cycle {self.cycle}: item outside a frame")
                return
            self.current_out.items.append((field(cand, 47, 9), field(cand, 40, 7),
                                           signed(field(cand, 16, 24), 24),
                                           signed(field(cand, 0, 16), 16)))
        elif kind == BEAT_EOF:
            if self.current_out is None:
                self.errors.append(f"cycle {self.cycle}: EOF outside a frame")
                return
            self.current_out.eof = ctx
            self.current_out.eof_cycle = self.cycle
            self.log("frame %s EOF, %d candidates, %d cycles from start", self.current_out.label,
                     len(self.current_out.items), self.cycle - self.current_out.start_cycle)
            self.current_out = None
        else:
            self.errors.append(f"cycle {self.cycle}: beat kind {kind}")

    async def step(self):
        """Sample at the falling edge, drive inputs for the next rising edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # Pulses of the last rising edge
        if int(dut.det_store_release.value):
            bank_idx = int(dut.det_store_release_bank.value)
            bank = self.banks[bank_idx]
            if not self.det_frames or self.det_frames[0].bank != bank_idx:
                self.errors.append(f"cycle {self.cycle}: release of bank {bank_idx} unexpected")
            else:
                frame = self.det_frames.popleft()
                frame.released += 1
            if self.in_flight:
                self.errors.append(f"cycle {self.cycle}: release with reads in flight")
            self.releases += 1
            bank.free = True
            bank.frame = None
            bank.rows = 0
            bank.complete = bank.aborted = bank.cal_error = False
        if int(dut.det_count_cand_overflow.value):
            self.overflow_pulses += 1

        self.ingest_step()

        # Context
        ctx_valid = bool(self.ctx_queue)
        if ctx_valid:
            frame = self.ctx_queue[0]
            dut.ingest_det_ctx.value = frame.ctx
            dut.regs_det_live.value = frame.live()
            if int(dut.ingest_det_ctx_ready.value):
                self.ctx_queue.popleft()
                frame.start_cycle = self.cycle
                self.out_frames.append(frame)
                self.det_frames.append(frame)
        else:
            dut.regs_det_live.value = self.rng.getrandbits(len(dut.regs_det_live))
        dut.ingest_det_ctx_valid.value = int(ctx_valid)

        # Read requests
        ready = 0
        if int(dut.det_store_req_valid.value):
            req = int(dut.det_store_req.value)
            if self.req_held is not None and self.req_held != req:
                self.errors.append(f"cycle {self.cycle}: request changed before ready")
            ready = int(self.req_ready(req))
            if ready:
                self.resp_queue.append((self.cycle + self.latency, self.respond(req)))
                self.in_flight += 1
                self.max_in_flight = max(self.max_in_flight, self.in_flight)
                self.req_held = None
            else:
                self.req_held = req
        dut.det_store_req_ready.value = ready

        # Responses
        if self.resp_queue and self.resp_queue[0][0] <= self.cycle:
            dut.store_det_resp_valid.value = 1
            dut.store_det_resp.value = self.resp_queue.popleft()[1]
            self.in_flight -= 1
        else:
            dut.store_det_resp_valid.value = 0
            dut.store_det_resp.value = self.rng.getrandbits(545)
        dut.store_det_bank_state.value = self.banks[1].state() << 12 | self.banks[0].state()

        # Output beats
        match_ready = int(self.rng.random() < self.ready_prob)
        if match_ready and int(dut.det_match_valid.value):
            self.take_beat(int(dut.det_match_beat.value))
        dut.det_match_ready.value = match_ready

    def done(self):
        return not self.pending and all(f.eof is not None for f in self.frames)

    async def run(self, max_cycles=200000):
        start = self.cycle
        while not self.done():
            if self.cycle - start > max_cycles:
                raise AssertionError(f"timeout after {max_cycles} cycles, {self.summary()}")
            await self.step()
        for _ in range(20):
            await self.step()

    def summary(self):
        return (f"{sum(f.eof is not None for f in self.frames)}/{len(self.frames)} frames done, "
                f"{self.releases} releases, {len(self.errors)} errors")

    def check(self):
        """Compare every frame with the model; returns the number of mismatching frames."""
        bad = 0
        overflow_frames = 0
        for frame in self.frames:
            problems = []
            aborted = frame.abort_row is not None and frame.abort_row < frame.height
            if frame.sof != frame.ctx:
                problems.append(f"SOF ctx {frame.sof:#x} != {frame.ctx:#x}")
            if frame.released != 1:
                problems.append(f"{frame.released} releases")
            eof = frame.eof
            expected_status = (frame.ctx & 0x3f) | (int(aborted) << STATUS_ABORTED)
            # An aborted frame may have overflowed before its abort
            status_mask = 0x3f & ~(int(aborted) << STATUS_CAND_OVERFLOW)
            expected_status &= status_mask
            if not aborted:
                expected_status |= int(frame.overflow) << STATUS_CAND_OVERFLOW
                expected_status |= int(frame.cal_error) << STATUS_CAL_ERROR
                overflow_frames += int(frame.overflow)
                if frame.items != frame.expected:
                    problems.append(f"{len(frame.items)} candidates, expected {len(frame.expected)}")
                    for n, (got, want) in enumerate(zip(frame.items, frame.expected)):
                        if got != want:
                            problems.append(f"first difference at {n}: got {got}, expected {want}")
                            break
                    else:
                        longer = frame.items if len(frame.items) > len(frame.expected) else frame.expected
                        problems.append(f"next {longer[min(len(frame.items), len(frame.expected))]}")
            else:
                if frame.items != frame.expected[:len(frame.items)]:
                    problems.append("candidates of the aborted frame are no prefix of the model's")
            if eof is None:
                problems.append("no EOF")
            elif (eof >> 6) != (frame.ctx >> 6) or (eof & status_mask) != expected_status:
                problems.append(f"EOF ctx {eof:#x}, expected status {expected_status:#x}")
            if problems:
                bad += 1
                self.dut._log.error("frame %s (%dx%d): %s", frame.label, frame.width, frame.height,
                                    "; ".join(problems))
            else:
                self.dut._log.info("frame %s (%dx%d) matches: %d candidates%s", frame.label,
                                   frame.width, frame.height, len(frame.items),
                                   ", aborted" if aborted else "")
        if overflow_frames != self.overflow_pulses:
            self.errors.append(f"{self.overflow_pulses} overflow pulses for {overflow_frames} frames")
        for err in self.errors[:10]:
            self.dut._log.error("%s", err)
        return bad + len(self.errors)
