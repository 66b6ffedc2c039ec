"""Constrained-random regression over many frames"""

import random

import cocotb

from env.axi_mem import DECERR, SLVERR
from env.camera import MALFORMED_KINDS, frame_beats, malformed_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import chain_frames, dark_ion_frames
from env.scoreboard import check_irq_pin, compare_registers
from env.tb import mode_word, seed_from_env

# One coast limit for every species
EVERY_SPECIES = 0x01010101

WIDTHS = (64, 72, 96, 99, 100, 128)
HEIGHTS = (16, 20, 24, 32)
EPOCH_FRAMES = 80
WATCHDOG_CYCLES = 600_000


class Epoch:
    """One active configuration and the scene that suits it."""

    def __init__(self, rng, seed):
        self.width = rng.choice(WIDTHS)
        self.height = rng.choice(HEIGHTS)
        self.ions = rng.randint(2, 8)
        self.scene = rng.choice(("chain", "chain", "dark"))
        if self.scene == "dark":
            first = rng.randint(0, 6)
            self.dark = (rng.randrange(self.ions), (first, first + rng.randint(1, 8)))
            images = dark_ion_frames(self.ions, EPOCH_FRAMES, self.width, self.height, seed,
                                     dark_index=self.dark[0], dark_frames=self.dark[1])
        else:
            images = chain_frames(self.ions, EPOCH_FRAMES, self.width, self.height, seed)
        self.images = iter(images)

    def next_image(self):
        return next(self.images)

    def describe(self):
        extra = f", ion {self.dark[0]} dark in frames {self.dark[1]}" if self.scene == "dark" else ""
        return f"{self.width}x{self.height}, {self.ions} ions, {self.scene}{extra}"


class RandomRun:
    def __init__(self, dut, seed, frames):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.frames = frames
        self.tb = None
        self.host = None
        self.epoch = None
        self.epochs = 0
        self.injected = {kind: 0 for kind in MALFORMED_KINDS}
        self.fault_bag = []
        self.write_errors = 0
        self.commits = 0

    def new_epoch(self):
        self.epochs += 1
        self.epoch = Epoch(self.rng, self.seed * 100 + self.epochs)
        return self.epoch

    async def start(self):
        rng = self.rng
        epoch = self.new_epoch()
        slots = rng.randint(5, 16)
        self.tb, self.host = await bring_up(
            self.dut, self.seed, epoch.width, epoch.height, epoch.ions, ring_slots=slots, auto_free=False,
            watchdog_cycles=WATCHDOG_CYCLES, camera_gap=0.05, awready=0.7, wready=0.7, b_latency=(0, 12),
            result_ready=0.7)
        self.tb.log.info("epoch 1: %s, ring of %d slots", epoch.describe(), slots)

    # Change timing knobs that change no result
    def shuffle_timing(self):
        rng, tb = self.rng, self.tb
        tb.camera.gap_probability, tb.camera.max_gap = rng.choice(((0.0, 1), (0.0, 1), (0.02, 40), (0.1, 8), (0.3, 4)))
        tb.memory.awready_probability = rng.uniform(0.3, 1.0)
        tb.memory.wready_probability = rng.uniform(0.3, 1.0)
        tb.memory.b_latency = (0, rng.choice((0, 4, 16, 40)))
        tb.sink.ready_probability = rng.uniform(0.3, 1.0)

    def next_fault(self):
        # Draw every cause once before any repeats, so each run sees them all
        if not self.fault_bag:
            self.fault_bag = list(MALFORMED_KINDS)
            self.rng.shuffle(self.fault_bag)
        return self.fault_bag.pop()

    # Queue the frames of one batch, with faults between them
    def queue_batch(self):
        rng, tb = self.rng, self.tb
        count = rng.randint(1, 4)
        kinds = []
        for _ in range(count):
            if rng.random() < 0.3:
                kind = self.next_fault()
                beats, where = malformed_beats(self.epoch.next_image(), kind, rng)
                tb.camera.send(beats)
                self.injected[kind] += 1
                kinds.append(f"{kind}@{where[0]}.{where[1]}")
            tb.camera.send(frame_beats(self.epoch.next_image()))
            kinds.append("clean")
        return count, kinds

    async def commit_new_epoch(self, in_flight):
        tb = self.tb
        epoch = self.new_epoch()
        self.commits += 1
        if self.rng.random() < 0.3:
            await tb.write(REGS.SH_WIN_SIZE, 8 | 8 << REGS.WIN_HEIGHT_SHIFT, expect_error=True)
        await tb.write(REGS.SH_WIN_SIZE, epoch.width | epoch.height << REGS.WIN_HEIGHT_SHIFT, expect_error=False)
        await tb.write(REGS.SH_MODE, mode_word(epoch.ions), expect_error=False)
        await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
        tb.log.info("cycle %d: commit %s (%s)", tb.cycle, epoch.describe(),
                    "while the last frame is received" if in_flight else "while idle")
        if not in_flight:
            await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0)

    async def change_live_parameters(self):
        rng, tb = self.rng, self.tb
        choices = [
            (REGS.CAL_OFFSET, lambda: rng.randint(96, 104)),
            (REGS.CAL_GAIN, lambda: rng.randint(0x0E00, 0x1200)),
            (REGS.DET_BOX, lambda: rng.choice((11, 13, 15))),
            (REGS.DET_THRESHOLD, lambda: rng.randint(36, 72)),
            (REGS.TRACK_GAIN, lambda: rng.randint(0x40, 0xC0) | rng.randint(0x10, 0x60) << 8),
            (REGS.TRACK_COAST, lambda: rng.randint(0, 4) * EVERY_SPECIES),
            (REGS.ASSIGN_SKIP, lambda: rng.randint(0x80, 0x300) | rng.randint(0x80, 0x300) << 16),
        ]
        changed = []
        for addr, value in rng.sample(choices, rng.randint(1, 3)):
            data = value()
            await tb.write(addr, data, expect_error=False)
            changed.append(f"{addr:#x}={data:#x}")
        for _ in range(rng.randint(0, 3)):
            site = rng.randrange(8)
            data = rng.choice((0xFFFF, rng.randint(0x200, 0x4000)))
            await tb.write(REGS.GATE(site), data, expect_error=False)
            changed.append(f"GATE({site})={data:#x}")
        if rng.random() < 0.3:
            await tb.write(REGS.DET_BOX, rng.choice((1, 4, 14)), expect_error=True)
        tb.log.info("cycle %d: live parameters %s", tb.cycle, " ".join(changed))

    async def free_ring(self):
        host, tb = self.host, self.tb
        owned = (host.head - host.tail) % tb.ring_slots
        if not owned:
            return
        count = owned if self.rng.random() < 0.6 else self.rng.randint(0, owned)
        if count:
            await host.free((host.tail + count) % tb.ring_slots)
            tb.log.info("cycle %d: host freed %d of %d slots", tb.cycle, count, owned)

    async def arm_write_error(self):
        tb = self.tb
        response = self.rng.choice((SLVERR, DECERR))
        tb.sync_model()
        tb.model.fail_record_writes(1)
        tb.memory.fail_next.append(response)
        self.write_errors += 1
        tb.log.info("cycle %d: next record answered %s", tb.cycle, "SLVERR" if response == SLVERR else "DECERR")

    async def touch_interrupts(self):
        rng, tb = self.rng, self.tb
        if rng.random() < 0.5:
            await tb.write(REGS.IRQ_STATUS, rng.getrandbits(11), expect_error=False)
        if rng.random() < 0.3:
            await tb.write(REGS.IRQ_ENABLE, rng.getrandbits(11), expect_error=False)
        await check_irq_pin(tb)

    async def idle_actions(self):
        rng = self.rng
        if rng.random() < 0.35:
            await self.change_live_parameters()
        if rng.random() < 0.8:
            await self.free_ring()
        if rng.random() < 0.12 and not self.tb.memory.fail_next:
            await self.arm_write_error()
        if rng.random() < 0.25:
            await self.touch_interrupts()
        if rng.random() < 0.15:
            await self.commit_new_epoch(in_flight=False)

    async def run(self):
        await self.start()
        tb, rng = self.tb, self.rng
        sent = 0
        batch = 0
        while sent < self.frames:
            batch += 1
            self.shuffle_timing()
            count, kinds = self.queue_batch()
            sent += count
            tb.log.info("cycle %d: batch %d (%s): %s", tb.cycle, batch, self.epoch.describe(), " ".join(kinds))

            # Commit while the last frame of the batch is still arriving
            if rng.random() < 0.15:
                width, height = self.epoch.width, self.epoch.height
                while tb.camera.pending() > width * height // 2:
                    await tb.wait_cycles(16)
                await self.commit_new_epoch(in_flight=True)

            accepted, records, overflow = await drain(tb, self.host)
            tb.log.info("cycle %d: batch %d done, %d sent, %d accepted, %d records, %d overflows",
                        tb.cycle, batch, sent, accepted, records, overflow)
            await compare_registers(tb)
            if tb.checker.errors:
                tb.log.error("cycle %d: stopping after batch %d, the first to fail", tb.cycle, batch)
                break
            await self.idle_actions()

        tb.log.info("cycle %d: %d frames in %d batches, %d commits, faults %s, %d write errors", tb.cycle, sent,
                    batch, self.commits, self.injected, self.write_errors)
        missed = [kind for kind, count in self.injected.items() if not count]
        tb.checker.expect(not missed, tb.cycle, f"faults never injected: {missed}")
        await finish(tb, self.host, events="sourced")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def random_seed_1(dut):
    """Random frames, faults, commits and backpressure, first seed"""
    await RandomRun(dut, seed_from_env(1301), frames=40).run()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def random_seed_2(dut):
    """Random frames, faults, commits and backpressure, second seed"""
    await RandomRun(dut, seed_from_env(1302), frames=40).run()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def random_seed_3(dut):
    """Random frames, faults, commits and backpressure, third seed"""
    await RandomRun(dut, seed_from_env(1303), frames=40).run()
