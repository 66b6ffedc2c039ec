"""Matcher testbench: frame store, detector and register stand-ins, fit-stream sink."""

import random
from collections import deque

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import match_model as mm
from match_types import (BANK_STATE, BEAT_EOF, BEAT_ITEM, BEAT_SOF, CAND, CAND_BEAT, CFG, CTX,
                         FIT_BEAT, FIT_ION, FIT_ROW, LIVE, SEG_PIXELS, SEG_REQ, SEG_RESP, STATUS,
                         TMPL_REQ, ctx_diff, pack_array, signed, unpack_array)

STORE_LATENCY = 4
TMPL_READ_LATENCY = 2
SCORE_TOL = 2
TIE_TOL = 4
# Cycles without a fit beat after which a run counts as hung
STALL_CYCLES = 60000


class MatchFrame:
    """One frame to send, its expected ions and what came back for it."""

    def __init__(self, codes, candidates, species_count=1, tmpl_size=(9, 9, 9, 9), tmpl_set=0,
                 threshold=0, row_cycles=0, abort_row=None, cand_gap=(0, 0), hold=None,
                 label=""):
        self.codes = mm.as_codes(codes)
        self.height, self.width = self.codes.shape
        self.candidates = [tuple(int(v) for v in c) for c in candidates]
        self.cfg = mm.MatchConfig(species_count, tuple(tmpl_size))
        self.tmpl_set = tmpl_set
        self.threshold = threshold
        self.row_cycles = row_cycles
        self.abort_row = abort_row
        self.cand_gap = cand_gap
        # Candidate index -> cycles to hold that candidate back once it is due
        self.hold = hold or {}
        self.label = label
        self.templates = None
        self.bank = None
        self.ctx = None
        self.eof_ctx = None
        self.sof = None
        self.ions = []
        self.eof = None
        self.cand_taken = 0
        self.eof_taken = False
        self.max_y_taken = -1
        self.released = 0
        self.frame_done = []
        self.sof_cycle = None
        self.cand_sof_cycle = None
        self.cand_eof_cycle = None
        self.eof_cycle = None
        self.ion_cycles = []
        self.cut = False
        self.stalled = False
        self.score_errors = []
        self.near_ties = 0

    @property
    def aborted(self):
        return self.abort_row is not None and self.abort_row < self.height

    def make_ctx(self, bank, rng):
        """SOF and EOF contexts, with every field that the matcher only passes on drawn from rng.

        The SOF status is drawn whole, as the matcher reads none of it. On
        the EOF beat aborted follows the bank, as the detector sets it, and
        ion_overflow is 0, because only the matcher sets it.
        """
        self.bank = bank
        cfg = CFG.replace(rng.getrandbits(CFG.width), species_count=self.cfg.species_count,
                          tmpl_size=pack_array(self.cfg.tmpl_size, 4), win_width=self.width,
                          win_height=self.height, tmpl_set=self.tmpl_set)
        self.ctx = CTX.pack(frame_num=rng.getrandbits(32), bank=bank, cfg=cfg,
                            status=rng.getrandbits(STATUS.width))
        status = STATUS.replace(rng.getrandbits(STATUS.width), aborted=int(self.aborted),
                                ion_overflow=0)
        self.eof_ctx = CTX.replace(self.ctx, status=status)
        return self.ctx

    def sent_candidates(self):
        """Candidates the detector stand-in sends: those above the abort row."""
        if not self.aborted:
            return self.candidates
        return [c for c in self.candidates if c[1] + 7 < self.abort_row]

    def expected(self):
        return mm.match_frame(self.codes, self.sent_candidates(), self.templates, self.cfg,
                              self.threshold)


class Bank:
    def __init__(self):
        self.clear()

    def clear(self):
        self.free = True
        self.frame = None
        self.rows = 0
        self.complete = False
        self.aborted = False

    def state(self):
        return BANK_STATE.pack(busy=int(not self.free), complete=int(self.complete),
                               aborted=int(self.aborted), rows=self.rows)


class MatchEnv:
    def __init__(self, dut, seed, fit_ready=1.0, store_stall=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        # Draw the contexts from a stream of their own, so that a seed keeps its beat timing
        self.context_rng = random.Random(f"context {seed}")
        self.fit_ready_prob = fit_ready
        self.store_stall = store_stall
        self.cycle = 0
        self.last_beat_cycle = 0
        self.banks = [Bank(), Bank()]
        self.frames = []
        self.pending = deque()
        self.writing = None
        self.next_row_at = 0
        self.frame_num = 0
        self.cand_queue = deque()
        self.cand_beat = None
        self.cand_ready_at = 0
        self.cand_open = None
        self.match_frames = deque()
        self.resp_queue = deque()
        self.out_frame = None
        self.current_ion = None
        self.fit_held = None
        self.req_held = None
        self.tmpl_queue = deque()
        self.tmpl_pending_read = None
        self.tmpl_reads = []
        self.tmpl_busy_cycles = 0
        self.tmpl_sets = np.zeros((2, 4, 9, 9), dtype=np.int64)
        self.tmpl_written = np.zeros((2, 4, 9, 9), dtype=bool)
        self.errors = []
        self.reset_errors = []
        self.problems = []

    def log(self, msg, *args):
        self.dut._log.info("cycle %d: " + msg, self.cycle, *args)

    def error(self, msg):
        if len(self.errors) < 50:
            self.dut._log.error("cycle %d: %s", self.cycle, msg)
        self.errors.append(f"cycle {self.cycle}: {msg}")

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 3, unit="ns").start()
        self.idle_inputs()
        await self.reset(5)

    def idle_inputs(self):
        dut = self.dut
        dut.det_match_valid.value = 0
        dut.det_match_beat.value = 0
        dut.match_store_req_ready.value = 0
        dut.store_match_resp_valid.value = 0
        dut.store_match_resp.value = 0
        dut.store_match_bank_state.value = 0
        dut.regs_match_live.value = 0
        dut.regs_match_tmpl_valid.value = 0
        dut.regs_match_tmpl_req.value = 0
        dut.match_fit_ready.value = 0

    async def reset(self, cycles):
        """Hold rst_n low for some cycles, checking that no output is active meanwhile."""
        dut = self.dut
        dut.rst_n.value = 0
        outputs = (dut.det_match_ready, dut.match_store_req_valid, dut.match_store_release,
                   dut.match_regs_tmpl_ready, dut.match_regs_tmpl_rvalid,
                   dut.match_regs_frame_done, dut.match_fit_valid)
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            for sig in outputs:
                if not sig.value.is_resolvable or int(sig.value):
                    message = f"{sig._name} is {sig.value} in reset"
                    if message not in self.reset_errors:
                        dut._log.error("cycle %d: %s", self.cycle, message)
                        self.reset_errors.append(message)
        dut.rst_n.value = 1

        # Present the next transfers in the first cycle after reset
        self.ingest_step()
        self.drive_candidates()
        self.drive_store()
        dut.match_fit_ready.value = int(self.rng.random() < self.fit_ready_prob)
        self.drive_template()

    def cut_in_flight(self):
        """Cut the frames in flight before a reset, so that the stand-ins start afresh."""
        self.idle_inputs()
        for frame in self.frames:
            if frame.ctx is not None and frame.eof is None:
                frame.cut = True
                self.log("frame %s cut by reset", frame.label)
        for bank in self.banks:
            bank.clear()
        self.writing = None
        self.cand_queue.clear()
        self.cand_beat = None
        self.cand_open = None
        self.match_frames.clear()
        self.resp_queue.clear()
        self.out_frame = None
        self.current_ion = None
        self.fit_held = None
        self.req_held = None
        self.tmpl_pending_read = None
        assert not self.tmpl_queue, "a reset with template requests queued has no defined outcome"

    # Stimulus queues

    def send(self, frame):
        frame.templates = None
        self.pending.append(frame)
        self.frames.append(frame)

    def write_template(self, tmpl_set, species, row, col, value):
        self.tmpl_queue.append((1, tmpl_set, species, row, col, value & 0xFFFF))

    def read_template(self, tmpl_set, species, row, col):
        self.tmpl_queue.append((0, tmpl_set, species, row, col, self.rng.getrandbits(16)))

    def load_templates(self, tmpl_set, templates):
        """Queue writes of every coefficient of four 9 x 9 templates."""
        for s in range(4):
            for r in range(9):
                for c in range(9):
                    self.write_template(tmpl_set, s, r, c, int(templates[s][r][c]))

    # Ingest and frame store writer stand-in

    def ingest_step(self):
        if self.writing is None and self.pending:
            frame = self.pending[0]
            bank_idx = self.frame_num % 2
            bank = self.banks[bank_idx]
            if bank.free:
                self.pending.popleft()
                bank.clear()
                bank.free = False
                bank.frame = frame
                frame.make_ctx(bank_idx, self.context_rng)
                frame.templates = [self.tmpl_sets[frame.tmpl_set][s].copy() for s in range(4)]
                self.frame_num += 1
                self.writing = frame
                self.next_row_at = self.cycle + frame.row_cycles
                self.queue_candidates(frame)
        frame = self.writing
        if frame is None:
            return
        bank = self.banks[frame.bank]
        while self.writing is not None and self.cycle >= self.next_row_at:
            bank.rows += 1
            self.next_row_at += frame.row_cycles
            if frame.aborted and bank.rows >= frame.abort_row:
                bank.aborted = True
                bank.complete = True
                self.log("frame %s aborted at row %d", frame.label, bank.rows)
                self.writing = None
            elif bank.rows == frame.height:
                bank.complete = True
                self.writing = None

    def queue_candidates(self, frame):
        self.cand_queue.append((frame, "sof", None, 0))
        for index, cand in enumerate(frame.sent_candidates()):
            self.cand_queue.append((frame, "cand", cand, frame.hold.get(index, 0)))
        self.cand_queue.append((frame, "eof", None, 0))

    def cand_due(self, frame, kind, cand):
        """A beat is due once the detector would have seen its rows."""
        bank = self.banks[frame.bank]
        if bank.frame is not frame:
            return kind == "sof"
        if kind == "sof":
            return True
        if kind == "eof":
            return bank.complete
        return bank.complete or bank.rows >= min(cand[1] + 7, frame.height)

    # Frame store reader stand-in

    def respond(self, req):
        bank = self.banks[req["bank"]]
        row = signed(req["row"], 9)
        x = signed(req["x"], 11)
        frame = bank.frame
        if bank.aborted:
            return SEG_RESP.pack(aborted=1)
        valid = 0
        pix = 0
        for lane in range(SEG_PIXELS):
            col = x + lane
            if 0 <= row < frame.height and 0 <= col < frame.width:
                valid |= 1 << lane
                pix |= (int(frame.codes[row, col]) & 0xFFFF) << (16 * lane)
        return SEG_RESP.pack(pix_valid=valid, pix=pix)

    def req_ready(self, req):
        bank = self.banks[req["bank"]]
        row = signed(req["row"], 9)
        x = signed(req["x"], 11)
        if x % 2:
            self.error(f"read at odd x {x}")
        if bank.free or bank.frame is None:
            if self.req_held is None:
                self.error(f"read of bank {req['bank']}, which is free (after its release)")
            return False
        # Only reads that need data wait, for the watermark or for the other readers
        if bank.aborted or not 0 <= row < bank.frame.height:
            return True
        if self.rng.random() < self.store_stall:
            return False
        return row < bank.rows or bank.complete

    # Fit-stream sink

    def take_fit_beat(self, word):
        beat = FIT_BEAT.unpack(word)
        kind = beat["kind"]
        self.last_beat_cycle = self.cycle
        if kind == BEAT_SOF:
            if self.out_frame is not None:
                self.error("fit SOF inside a frame")
            if not self.match_frames:
                self.error("fit SOF with no frame started")
                return
            self.out_frame = self.match_frames[0]
            self.out_frame.sof = beat
            self.out_frame.sof_cycle = self.cycle
        elif kind == BEAT_ITEM:
            frame = self.out_frame
            if frame is None:
                self.error("fit row outside a frame")
                return
            row = FIT_ROW.unpack(beat["row"])
            if self.current_ion is None:
                self.current_ion = {"ion": beat["ion"], "rows": [], "ctx": beat["ctx"],
                                    "cand_taken": frame.cand_taken,
                                    "eof_taken": frame.eof_taken,
                                    "max_y_taken": frame.max_y_taken}
                frame.ion_cycles.append(self.cycle)
            ion = self.current_ion
            if beat["ion"] != ion["ion"]:
                self.error(f"frame {frame.label}: ion field changed within a window")
            if beat["ctx"] != frame.ctx:
                self.error(f"frame {frame.label}: row beat context differs in "
                           f"{', '.join(ctx_diff(beat['ctx'], frame.ctx))}")
            ion["rows"].append(row)
            if row["last"]:
                frame.ions.append(ion)
                self.current_ion = None
        elif kind == BEAT_EOF:
            frame = self.out_frame
            if frame is None:
                self.error("fit EOF outside a frame")
                return
            if self.current_ion is not None:
                self.error(f"frame {frame.label}: EOF inside a window")
                self.current_ion = None
            frame.eof = beat
            frame.eof_cycle = self.cycle
            self.match_frames.popleft()
            self.out_frame = None
            self.log("frame %s: fit EOF, %d ions, %d cycles after the candidate SOF",
                     frame.label, len(frame.ions), self.cycle - frame.cand_sof_cycle)
        else:
            self.error(f"fit beat kind {kind}")

    # One cycle

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1

        # Sample the handshakes of this edge
        cand_ready = int(dut.det_match_ready.value)
        cand_fire = int(dut.det_match_valid.value) and cand_ready
        req_fire = int(dut.match_store_req_valid.value) and int(dut.match_store_req_ready.value)
        req = int(dut.match_store_req.value) if req_fire else None
        fit_valid = int(dut.match_fit_valid.value)
        fit_ready = int(dut.match_fit_ready.value)
        fit_word = int(dut.match_fit_beat.value) if fit_valid else None
        tmpl_fire = int(dut.regs_match_tmpl_valid.value) and int(dut.match_regs_tmpl_ready.value)
        rvalid = int(dut.match_regs_tmpl_rvalid.value)
        rdata = int(dut.match_regs_tmpl_rdata.value) if rvalid else None
        release = int(dut.match_store_release.value)
        release_bank = int(dut.match_store_release_bank.value) if release else None
        frame_done = int(dut.match_regs_frame_done.value)
        frame_set = int(dut.match_regs_frame_set.value) if frame_done else None
        await FallingEdge(dut.clk)

        if self.cand_open is not None and not cand_ready and not self.cand_open.stalled:
            self.cand_open.stalled = True
            self.error(f"frame {self.cand_open.label}: candidate stream stalled in an open frame")
        if cand_fire:
            self.cand_taken()
        if req_fire:
            self.resp_queue.append((self.cycle + STORE_LATENCY, self.respond(SEG_REQ.unpack(req))))
            self.req_held = None
        self.fit_step(fit_valid, fit_ready, fit_word)
        self.tmpl_step(tmpl_fire, rvalid, rdata)
        if release:
            self.release(release_bank)
        if frame_done:
            self.frame_done(frame_set)

        self.ingest_step()
        self.drive_candidates()
        self.drive_store()
        dut.match_fit_ready.value = int(self.rng.random() < self.fit_ready_prob)
        self.drive_template()

    def cand_taken(self):
        frame, kind, cand, _ = self.cand_beat
        if kind == "sof":
            if self.match_frames:
                self.error(f"frame {frame.label}: SOF taken before the fit EOF of frame "
                           f"{self.match_frames[-1].label}")
            frame.cand_sof_cycle = self.cycle
            self.match_frames.append(frame)
            self.cand_open = frame
        elif kind == "cand":
            frame.cand_taken += 1
            frame.max_y_taken = max(frame.max_y_taken, cand[1])
        else:
            frame.eof_taken = True
            frame.cand_eof_cycle = self.cycle
            self.cand_open = None
        self.cand_beat = None
        lo, hi = self.cand_queue[0][0].cand_gap if self.cand_queue else (0, 0)
        self.cand_ready_at = self.cycle + self.rng.randint(lo, hi)

    def drive_candidates(self):
        dut = self.dut
        if self.cand_beat is None and self.cand_queue and self.cycle >= self.cand_ready_at:
            frame, kind, cand, hold = self.cand_queue[0]
            if self.cand_due(frame, kind, cand):
                if hold:
                    self.cand_queue[0] = (frame, kind, cand, 0)
                    self.cand_ready_at = self.cycle + hold
                else:
                    self.cand_beat = self.cand_queue.popleft()
        if self.cand_beat is None:
            dut.det_match_valid.value = 0
            dut.det_match_beat.value = self.rng.getrandbits(CAND_BEAT.width)
            return
        frame, kind, cand, _ = self.cand_beat
        if kind == "sof":
            word = CAND_BEAT.pack(kind=BEAT_SOF, ctx=frame.ctx)
            dut.regs_match_live.value = LIVE.pack(match_threshold=frame.threshold)
        elif kind == "cand":
            word = CAND_BEAT.pack(kind=BEAT_ITEM, ctx=frame.ctx,
                                  cand=CAND.pack(x=cand[0], y=cand[1], peak=cand[2],
                                                 background=cand[3]))
        else:
            word = CAND_BEAT.pack(kind=BEAT_EOF, ctx=frame.eof_ctx)
        if kind != "sof":
            # The threshold counts only on the SOF beat
            dut.regs_match_live.value = LIVE.pack(match_threshold=self.rng.getrandbits(16))
        dut.det_match_valid.value = 1
        dut.det_match_beat.value = word

    def drive_store(self):
        dut = self.dut
        ready = 0
        if int(dut.match_store_req_valid.value):
            req = int(dut.match_store_req.value)
            if self.req_held is not None and self.req_held != req:
                self.error("read request changed before it was accepted")
            ready = int(self.req_ready(SEG_REQ.unpack(req)))
            self.req_held = None if ready else req
        elif self.req_held is not None:
            self.error("read request withdrawn before it was accepted")
            self.req_held = None
        dut.match_store_req_ready.value = ready

        # A response is due at the edge STORE_LATENCY cycles after its accept
        if self.resp_queue and self.resp_queue[0][0] <= self.cycle + 1:
            dut.store_match_resp_valid.value = 1
            dut.store_match_resp.value = self.resp_queue.popleft()[1]
        else:
            dut.store_match_resp_valid.value = 0
            dut.store_match_resp.value = self.rng.getrandbits(SEG_RESP.width)
        dut.store_match_bank_state.value = (self.banks[1].state() << BANK_STATE.width |
                                            self.banks[0].state())

    def release(self, bank_idx):
        bank = self.banks[bank_idx]
        frame = bank.frame
        if frame is None or bank.free:
            self.error(f"release of free bank {bank_idx}")
            return
        frame.released += 1
        if not bank.complete:
            self.error(f"frame {frame.label}: bank {bank_idx} released before it is complete")
        if not frame.eof_taken:
            self.error(f"frame {frame.label}: bank released before the candidate EOF beat")
        # The detector has released it already, so the bank is free from the next cycle
        if bank.complete:
            bank.clear()

    def frame_done(self, frame_set):
        done = [f for f in self.frames if f.eof is not None and not f.frame_done]
        if not done:
            self.error("frame done pulse with no fit EOF beat sent")
            return
        frame = done[0]
        frame.frame_done.append(self.cycle - frame.eof_cycle)
        if frame_set != frame.tmpl_set:
            self.error(f"frame {frame.label}: frame done set {frame_set}, "
                       f"expected {frame.tmpl_set}")

    def fit_step(self, valid, ready, word):
        if self.fit_held is not None:
            if not valid:
                self.error("fit valid dropped before ready")
            elif word != self.fit_held:
                self.error("fit beat changed before ready")
        self.fit_held = None
        if valid and ready:
            self.take_fit_beat(word)
        elif valid:
            self.fit_held = word

    # Template port

    def tmpl_step(self, fire, rvalid, rdata):
        pending = self.tmpl_pending_read
        if rvalid:
            if pending is None:
                self.error("template read data with no read taken")
            else:
                taken_at, expected, where = pending
                if self.cycle - taken_at != TMPL_READ_LATENCY:
                    self.error(f"template read {where} answered after {self.cycle - taken_at} "
                               f"cycles")
                if expected is not None and rdata != expected:
                    self.error(f"template read {where}: {rdata:#06x}, expected {expected:#06x}")
                self.tmpl_reads.append((where, rdata))
                self.tmpl_pending_read = None
        elif pending is not None and self.cycle - pending[0] > TMPL_READ_LATENCY:
            self.error(f"template read {pending[2]} not answered")
            self.tmpl_pending_read = None
        if fire:
            write, tmpl_set, species, row, col, data = self.tmpl_queue.popleft()
            if self.tmpl_pending_read is not None:
                self.error("template request taken before the last read was answered")
            inside = row < 9 and col < 9
            if write:
                if inside:
                    self.tmpl_sets[tmpl_set, species, row, col] = signed(data, 16)
                    self.tmpl_written[tmpl_set, species, row, col] = True
            else:
                if not inside:
                    expected = 0
                elif self.tmpl_written[tmpl_set, species, row, col]:
                    expected = int(self.tmpl_sets[tmpl_set, species, row, col]) & 0xFFFF
                else:
                    expected = None
                self.tmpl_pending_read = (self.cycle, expected, (tmpl_set, species, row, col))
        elif int(self.dut.regs_match_tmpl_valid.value):
            self.tmpl_busy_cycles += 1

    def drive_template(self):
        dut = self.dut
        if self.tmpl_queue:
            write, tmpl_set, species, row, col, data = self.tmpl_queue[0]
            dut.regs_match_tmpl_valid.value = 1
            dut.regs_match_tmpl_req.value = TMPL_REQ.pack(write=write, set=tmpl_set,
                                                          species=species, row=row, col=col,
                                                          data=data)
        else:
            dut.regs_match_tmpl_valid.value = 0
            dut.regs_match_tmpl_req.value = self.rng.getrandbits(TMPL_REQ.width)

    # Running and checking

    def done(self):
        return (not self.pending and not self.tmpl_queue and self.tmpl_pending_read is None and
                all(f.eof is not None or f.cut for f in self.frames))

    async def run(self, max_cycles=400000, cycles=None):
        """Run until every frame and template request is through, or for `cycles` cycles."""
        start = self.cycle
        if cycles is not None:
            while self.cycle - start < cycles:
                await self.step()
            return
        while not self.done():
            if self.cycle - start > max_cycles:
                raise AssertionError(f"time-out after {max_cycles} cycles: {self.summary()}")
            if self.cycle - max(start, self.last_beat_cycle) > STALL_CYCLES:
                raise AssertionError(f"no fit beat for {STALL_CYCLES} cycles: {self.summary()}")
            await self.step()
        for _ in range(20):
            await self.step()

    def summary(self):
        done = sum(f.eof is not None for f in self.frames)
        return (f"{done}/{len(self.frames)} frames done, {len(self.tmpl_queue)} template "
                f"requests left, {len(self.errors)} errors")

    def check(self):
        """Compare every frame with the model. Returns the number of problems."""
        bad = 0
        self.problems = list(self.errors)
        for frame in self.frames:
            if frame.cut:
                continue
            problems = check_frame(frame)
            self.problems += [f"frame {frame.label}: {p}" for p in problems]
            if problems:
                bad += 1
                for problem in problems[:8]:
                    self.dut._log.error("frame %s: %s", frame.label, problem)
                got = [(ion["x"], ion["y"], ion["species"], ion["best_score"])
                       for ion in (decode_ion(g["ion"]) for g in frame.ions)]
                _, want, _ = frame.expected()
                self.dut._log.error("frame %s: ions (x, y, species, score) %s", frame.label, got)
                self.dut._log.error("frame %s: model %s", frame.label,
                                    [(i.x, i.y, i.species, i.best_score) for i in want])
            else:
                self.dut._log.info("frame %s (%dx%d, S=%d, sizes %s) matches the model: %d ions%s",
                                   frame.label, frame.width, frame.height,
                                   frame.cfg.species(),
                                   [frame.cfg.size(s) for s in range(frame.cfg.species())],
                                   len(frame.ions), ", aborted" if frame.aborted else "")
        errors = [e for f in self.frames for e in f.score_errors]
        if errors:
            spread = {e: errors.count(e) for e in sorted(set(errors))}
            self.dut._log.info("score error (hardware - model, LSB) over %d scores: %s; "
                               "%d ions took a near-tied species or offset", len(errors), spread,
                               sum(f.near_ties for f in self.frames))
        return bad + len(self.errors)


def decode_ion(word):
    ion = FIT_ION.unpack(word)
    ion["scores"] = [signed(v, 16) for v in unpack_array(ion["scores"], 4, 16)]
    ion["best_score"] = signed(ion["best_score"], 16)
    ion["amplitude"] = signed(ion["amplitude"], 16)
    ion["background"] = signed(ion["background"], 16)
    return ion


def ion_problems(frame, got, cand, cand_index, candidates):
    """Differences between one ion of the hardware and the model's candidate."""
    problems = []
    ion = decode_ion(got["ion"])
    species_count = frame.cfg.species()
    where = f"ion of candidate {cand_index} at ({cand.x}, {cand.y})"

    # Scores within the tolerance, absent species 0x8000
    for s in range(4):
        if s < species_count:
            want = mm.to_q15(cand.species[s].best.score)
            frame.score_errors.append(ion["scores"][s] - want)
            if abs(ion["scores"][s] - want) > SCORE_TOL:
                problems.append(f"{where}: score[{s}] {ion['scores'][s]}, model {want} "
                                f"({cand.species[s].best.score:.6f})")
        elif ion["scores"][s] != mm.SCORE_ABSENT:
            problems.append(f"{where}: score[{s}] {ion['scores'][s]} for an absent species")

    # Best species, best or near-tied
    species = ion["species"]
    if species >= species_count:
        return problems + [f"{where}: species {species} of {species_count}"]
    if (cand.best_score - cand.species[species].best.score) * mm.SCORE_ONE > TIE_TOL:
        problems.append(f"{where}: species {species} ({cand.species[species].best.score:.6f}), "
                        f"model best {cand.best_species} ({cand.best_score:.6f})")
    if ion["best_score"] != ion["scores"][species]:
        problems.append(f"{where}: best_score {ion['best_score']} is not scores[{species}]")
    others = [ion["scores"][s] for s in range(species_count) if s != species]
    runner = max(others) if others else -mm.SCORE_ONE
    margin = min(ion["best_score"] - runner, 0x7FFF)
    if ion["margin"] != margin:
        problems.append(f"{where}: margin {ion['margin']}, its own scores give {margin}")

    # Offset allowed and best or near-tied
    dx, dy = ion["x"] - cand.x, ion["y"] - cand.y
    if max(abs(dx), abs(dy)) > mm.SEARCH:
        return problems + [f"{where}: centre ({ion['x']}, {ion['y']}) outside the search"]
    if not (0 <= ion["x"] < frame.width and 0 <= ion["y"] < frame.height):
        return problems + [f"{where}: centre ({ion['x']}, {ion['y']}) outside the window"]
    allowed = mm.allowed_placements(candidates, cand_index, frame.height, frame.width)
    if not allowed[dy + mm.SEARCH, dx + mm.SEARCH]:
        problems.append(f"{where}: offset ({dx}, {dy}) is not its own placement")
    species_best = cand.species[species].best
    at = cand.species[species].placements[dy + mm.SEARCH, dx + mm.SEARCH]
    if species != cand.best_species or (dx, dy) != species_best.offset:
        frame.near_ties += 1
    if (species_best.score - at) * mm.SCORE_ONE > TIE_TOL:
        problems.append(f"{where}: offset ({dx}, {dy}) scores {at:.6f}, model best "
                        f"{species_best.offset} scores {species_best.score:.6f}")

    # Amplitude, background and window of the chosen placement, exact
    centre = int(frame.codes[ion["y"], ion["x"]])
    amplitude = 0 if mm.flagged(centre) else mm.sat16(centre - cand.background)
    if ion["amplitude"] != amplitude:
        problems.append(f"{where}: amplitude {ion['amplitude']}, expected {amplitude}")
    if ion["background"] != cand.background:
        problems.append(f"{where}: background {ion['background']}, expected {cand.background}")
    size = frame.cfg.size(species)
    rows = mm.fit_rows(frame.codes, ion["x"], ion["y"], size)
    if len(got["rows"]) != size:
        problems.append(f"{where}: {len(got['rows'])} rows for size {size}")
    for r, row in enumerate(got["rows"][:size]):
        valid = unpack_array(row["valid"], 9, 1)
        pix = [signed(v, 16) for v in unpack_array(row["pix"], 9, 16)]
        if row["row"] != r or row["last"] != int(r == size - 1):
            problems.append(f"{where}: row beat {r} numbered {row['row']}, last {row['last']}")
        if (valid, pix) != (rows[r][0], rows[r][1]):
            problems.append(f"{where}: window row {r} {valid} {pix}, expected {rows[r][0]} "
                            f"{rows[r][1]}")
            break

    # Start rule: a later row of at least y + 7 or the EOF had arrived
    if not got["eof_taken"] and got["max_y_taken"] < cand.y + 7:
        problems.append(f"{where}: started with candidates only up to row "
                        f"{got['max_y_taken']} and no EOF")
    return problems


def check_frame(frame):
    problems = []
    if frame.sof is None or frame.eof is None:
        return [f"SOF {'seen' if frame.sof else 'missing'}, EOF "
                f"{'seen' if frame.eof else 'missing'}"]
    if frame.sof["ctx"] != frame.ctx:
        problems.append(f"SOF context differs from the candidate SOF context in "
                        f"{', '.join(ctx_diff(frame.sof['ctx'], frame.ctx))}")
    if frame.sof["ion"] or frame.sof["row"]:
        problems.append("SOF beat carries ion or row bits")
    if frame.released != 1:
        problems.append(f"{frame.released} bank releases")
    if len(frame.frame_done) != 1 or frame.frame_done[0] not in (0, 1, 2):
        problems.append(f"frame done pulses at {frame.frame_done} cycles after the EOF beat")

    results, _, _ = frame.expected()
    candidates = frame.sent_candidates()
    threshold = signed(frame.threshold, 16)
    got = frame.ions
    taken = 0
    accepted = 0
    overflow_possible = False
    overflow_certain = False
    for index, cand in enumerate(results):
        q = mm.to_q15(cand.best_score)
        firm_accept = q - SCORE_TOL >= threshold
        firm_reject = q + SCORE_TOL < threshold
        if firm_reject:
            continue
        if accepted >= mm.MAX_IONS:
            overflow_possible = True
            overflow_certain |= firm_accept
            continue
        if taken < len(got):
            found = ion_problems(frame, got[taken], cand, index, candidates)
            if not found or firm_accept:
                problems += found
                taken += 1
                accepted += 1
                continue
        if firm_accept and not frame.aborted:
            problems.append(f"candidate {index} at ({cand.x}, {cand.y}) scores {q}, threshold "
                            f"{threshold}, but no ion came for it")
        if firm_accept and frame.aborted:
            break
    if taken < len(got):
        extra = decode_ion(got[taken]["ion"])
        problems.append(f"{len(got) - taken} ions more than the model's, first at "
                        f"({extra['x']}, {extra['y']})")

    # Compare all but the two status bits that the matcher sets
    status = STATUS.unpack(CTX.get(frame.eof["ctx"], "status"))
    passed = CTX.replace(frame.eof["ctx"], status=STATUS.replace(
        CTX.get(frame.eof["ctx"], "status"), aborted=0, ion_overflow=0))
    want_ctx = CTX.replace(frame.eof_ctx, status=STATUS.replace(
        CTX.get(frame.eof_ctx, "status"), aborted=0, ion_overflow=0))
    if passed != want_ctx:
        problems.append(f"EOF context differs from the candidate EOF context in "
                        f"{', '.join(ctx_diff(passed, want_ctx))}")
    if status["aborted"] != int(frame.aborted):
        problems.append(f"EOF aborted {status['aborted']}")
    if not frame.aborted and status["ion_overflow"] != int(overflow_certain):
        if not (overflow_possible and not overflow_certain):
            problems.append(f"EOF ion_overflow {status['ion_overflow']}, expected "
                            f"{int(overflow_certain)}")
    return problems
