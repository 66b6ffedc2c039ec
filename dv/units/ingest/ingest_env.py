"""Cycle driver for the ingest testbench (pxt_ingest_tb).

Every cycle the environment samples the outputs at the falling edge of the
clock, where every output of ingest is stable because it comes from flops,
and then drives the inputs for the next rising edge. A change that a real
register would make at a rising edge (the frame store's bank after a start
of frame, the active configuration after a capture) is driven one cycle
after the cycle that caused it, so ingest sees it in the cycle after the
edge, as it would in the block.
"""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ingest_model import IngestModel, NUM_CAUSES, unpack_cfg

CLK_NS = 3


class IngestEnv:
    def __init__(self, dut, seed, cfg, offset=0, gain=0x1000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.log = dut._log

        # Stimulus
        self.beats = deque()
        self.gap = 0.0
        self.offered = None
        self.hooks = []

        # Register model
        self.enable = 1
        self.active = cfg
        self.shadow = cfg
        self.pending = 0
        self.offset = offset
        self.gain = gain
        self.maps = 0
        self.map_regs = (0, 0, 0, 0, 0)
        self.ctx_ready_p = 1.0

        # Frame store model: two banks taken in turn
        self.bank = 0
        self.busy = [False, False]
        self.block = False
        self.release_delay = None
        self.releases = []
        self.writing = None

        # Effects of this cycle's outputs, driven in the next cycle
        self.after = []

        # What was seen
        self.writes = []
        self.ctx = []
        self.errors = []
        self.counts = {"seen": 0, "accepted": 0, "flagged": 0, "causes": [0] * NUM_CAUSES}
        self.captures = []
        self.taken = []
        self.ready_low = 0
        self.frame_sizes = []
        self.boundary_faults = 0

        self.model = IngestModel(cfg)

    # Setup
    async def start(self, reset_cycles=3):
        dut = self.dut
        Clock(dut.clk, CLK_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.s_axis_pix_tvalid.value = 0
        dut.s_axis_pix_tdata.value = 0
        dut.s_axis_pix_tuser.value = 0
        dut.s_axis_pix_tlast.value = 0
        self._drive_regs()
        self._drive_store()
        dut.ingest_det_ctx_ready.value = 1
        self._quiet_read()
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # Two cycles of the reset synchronizer and one of ingest's own
        for _ in range(3):
            await FallingEdge(dut.clk)
            self.cycle += 1

    def _drive_regs(self):
        dut = self.dut
        dut.regs_ingest_enable.value = self.enable
        dut.regs_ingest_cfg.value = self.active
        dut.regs_ingest_commit_pending.value = self.pending
        dut.regs_cal_offset.value = self.offset
        dut.regs_cal_gain.value = self.gain
        dut.regs_cal_enable.value = self.maps
        names = ("offset_base", "gain_base", "stride", "bad_base", "bad_count")
        for name, value in zip(names, self.map_regs):
            getattr(dut, f"regs_cal_{name}").value = value

    def _quiet_read(self):
        dut = self.dut
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0

    def _drive_store(self):
        free = not self.busy[self.bank] and not self.block
        self.dut.store_ingest_bank_free.value = int(free)
        self.dut.store_ingest_bank.value = self.bank

    # Test actions
    def send(self, beats):
        self.beats.extend(beats)

    def commit(self, cfg):
        """Write the shadow set and CTRL.COMMIT in this cycle."""
        self.shadow = cfg
        self.pending = 1
        self.model.commit(cfg)
        self.dut.regs_ingest_commit_pending.value = 1

    def set_live(self, offset=None, gain=None):
        if offset is not None:
            self.offset = offset
            self.dut.regs_cal_offset.value = offset
        if gain is not None:
            self.gain = gain
            self.dut.regs_cal_gain.value = gain

    def set_maps(self, enable, offset_base, gain_base, stride, bad_base, bad_count):
        """Write CAL_CTRL.MAP_ENABLE and the map registers in this cycle."""
        self.maps = enable
        self.map_regs = (offset_base, gain_base, stride, bad_base, bad_count)
        self._drive_regs()

    def set_enable(self, enable):
        self.enable = enable
        self.dut.regs_ingest_enable.value = enable

    def set_block(self, block):
        self.block = block
        self._drive_store()

    def idle(self):
        return not self.beats and self.offered is None

    # One cycle
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        for effect in self.after:
            effect()
        self.after = []

        self._sample()

        for hook in list(self.hooks):
            hook(self)

        # Context handshake
        ctx_ready = int(self.rng.random() < self.ctx_ready_p)
        dut.ingest_det_ctx_ready.value = ctx_ready
        if self.ctx_valid and ctx_ready:
            self.ctx.append(self.ctx_value)

        # Pixel stream
        # Register writes placed in the stream happen when it reaches them
        while self.beats and callable(self.beats[0]):
            self.beats.popleft()(self)
        if self.offered is None and self.beats and self.rng.random() >= self.gap:
            self.offered = self.beats.popleft()
            raw, tuser, tlast = self.offered
            dut.s_axis_pix_tvalid.value = 1
            dut.s_axis_pix_tdata.value = raw
            dut.s_axis_pix_tuser.value = tuser
            dut.s_axis_pix_tlast.value = tlast
        elif self.offered is None:
            dut.s_axis_pix_tvalid.value = 0
        if not self.tready:
            self.ready_low += 1
        if self.offered is not None and self.tready:
            raw, tuser, tlast = self.offered
            self.model.beat(raw, tuser, tlast, self.enable, self.offset, self.gain)
            self.taken.append(self.cycle)
            self.offered = None

        # Bank releases
        if self.release_delay is not None:
            due = [r for r in self.releases if r[0] <= self.cycle]
            for r in due:
                self.releases.remove(r)
                self.busy[r[1]] = False
            if due:
                self._drive_store()

    def _sample(self):
        dut = self.dut
        self.tready = int(dut.s_axis_pix_tready.value)
        self.ctx_valid = int(dut.ingest_det_ctx_valid.value)
        if self.ctx_valid:
            self.ctx_value = (int(dut.ingest_det_ctx_frame_num.value),
                              int(dut.ingest_det_ctx_bank.value),
                              int(dut.ingest_det_ctx_cfg.value))
            assert int(dut.ingest_det_ctx_status.value) == 0, "context status not zero"

        if int(dut.ingest_regs_capture.value):
            self.captures.append(self.cycle)
            if self.model.in_frame() and self.model.captures_at_abort == 0:
                self.boundary_faults += 1
                self.log.error("cycle %d: capture while a frame is in progress", self.cycle)
            elif self.model.in_frame():
                self.model.captures_at_abort -= 1
            self.after.append(self._capture)

        if int(dut.ingest_store_abort.value):
            self.writes.append(("A",))
            if self.writing is not None:
                self._complete(self.writing)
                self.writing = None
        if int(dut.ingest_store_wr_valid.value):
            word = (int(dut.ingest_store_wr_sof.value), int(dut.ingest_store_wr_eol.value),
                    int(dut.ingest_store_wr_eof.value), int(dut.ingest_store_wr_x.value),
                    int(dut.ingest_store_wr_y.value), int(dut.ingest_store_wr_data.value))
            self.writes.append(("W",) + word)
            if word[0]:
                size = (int(dut.ingest_store_width.value), int(dut.ingest_store_height.value))
                self.frame_sizes.append(size)
                bank = self.bank
                self.writing = bank
                self.after.append(lambda: self._open(bank))
            if word[2]:
                self._complete(self.writing)
                self.writing = None

        if int(dut.ingest_count_frame_seen.value):
            self.counts["seen"] += 1
        if int(dut.ingest_count_frame_accepted.value):
            self.counts["accepted"] += 1
        if int(dut.ingest_count_flagged_pixel.value):
            self.counts["flagged"] += 1
        causes = int(dut.ingest_count_abort_cause.value)
        for cause in range(NUM_CAUSES):
            if causes >> cause & 1:
                self.counts["causes"][cause] += 1
        if int(dut.ingest_result_err_valid.value):
            self.errors.append((int(dut.ingest_result_err_code.value),
                                int(dut.ingest_result_err_frame.value)))

    def _capture(self):
        self.active = self.shadow
        self.pending = 0
        self.dut.regs_ingest_cfg.value = self.active
        self.dut.regs_ingest_commit_pending.value = 0

    def _open(self, bank):
        if self.release_delay is not None:
            self.busy[bank] = True
        self.bank ^= 1
        self._drive_store()

    def _complete(self, bank):
        if self.release_delay is not None and bank is not None:
            self.releases.append((self.cycle + self.release_delay, bank))

    # Running
    async def run(self, limit=200000, tail=20):
        """Run until the stream is sent and the pipeline is empty."""
        start = self.cycle
        while not self.idle():
            await self.step()
            assert self.cycle - start < limit, "stream stuck"
        for _ in range(tail):
            await self.step()
        self.model.settle()

    async def reset(self, cycles=3):
        """Pulse rst_n low from this cycle on; the models start again."""
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        self.beats.clear()
        self.offered = None
        dut.s_axis_pix_tvalid.value = 0
        self.after = []
        self.pending = 0
        self.bank = 0
        self.busy = [False, False]
        self.releases = []
        self.writing = None
        self._drive_regs()
        self._drive_store()
        self.writes = []
        self.ctx = []
        self.errors = []
        self.counts = {"seen": 0, "accepted": 0, "flagged": 0, "causes": [0] * NUM_CAUSES}
        self.captures = []
        self.frame_sizes = []
        self.model = IngestModel(self.active)
        dut.rst_n.value = 1

    # Checking
    def check(self, label=""):
        model = self.model
        tag = f"{label}: " if label else ""
        assert len(self.writes) == len(model.writes), \
            f"{tag}{len(self.writes)} store beats, model {len(model.writes)}" + \
            self._first_difference()
        diff = self._first_difference()
        assert not diff, f"{tag}store stream differs{diff}"
        assert self.ctx == model.ctx, f"{tag}contexts {self.ctx[:4]}..., model {model.ctx[:4]}..."
        sizes = [(unpack_cfg(c[2])["win_width"], unpack_cfg(c[2])["win_height"]) for c in model.ctx]
        assert self.frame_sizes == sizes, f"{tag}frame sizes at sof {self.frame_sizes}, {sizes}"
        assert self.errors == model.errors, f"{tag}errors {self.errors}, model {model.errors}"
        assert self.counts == model.counts, f"{tag}counts {self.counts}, model {model.counts}"
        assert len(self.captures) == model.captures, \
            f"{tag}{len(self.captures)} captures, model {model.captures}"
        assert self.boundary_faults == 0, f"{tag}capture inside a frame"
        self.log.info("%schecked %d store beats, %d frames, %d errors, %d captures, counts %s",
                      tag, len(self.writes), len(self.ctx), len(self.errors),
                      len(self.captures), self.counts)

    def _first_difference(self):
        for n, (got, want) in enumerate(zip(self.writes, self.model.writes)):
            if got != want:
                lo = max(0, n - 3)
                return (f"\n  at beat {n}: got {got}, model {want}"
                        f"\n  got   {self.writes[lo:n + 3]}\n  model {self.model.writes[lo:n + 3]}")
        return ""
