"""pxt_top testbench: agents, one cycle loop, reset, watchdog and model mirror"""

import importlib
import os
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer

from .apb import ApbDriver
from .axi_mem import AxiMemory
from .camera import CameraDriver
from .ion_monitor import IonMonitor
from .regs import REGS, REPO_ROOT
from .result_sink import ResultSink
from .signals import Checker, Port

CLOCK_NS = 3

# Outputs that must be low in reset and for two cycles after it
RESET_QUIET = (
    "s_axis_pix_tready",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bready",
    "m_axi_arvalid",
    "m_axi_rready",
    "pready",
    "m_axis_res_tvalid",
    "irq",
)
RESET_QUIET_CYCLES = 2


class WatchdogExpired(AssertionError):
    pass


def load_model():
    """The reference model from dv/model, or None with the reason."""
    path = str(REPO_ROOT / "dv" / "model")
    if path not in sys.path:
        sys.path.insert(0, path)
    try:
        module = importlib.import_module("pxt_model")
        return module.PxtModel, None
    except Exception as error:  # the model is developed alongside
        return None, f"{type(error).__name__}: {error}"


class PxtTb:
    def __init__(self, dut, seed, name="pxt", camera_gap=0.0, awready=1.0, wready=1.0,
                 b_latency=(0, 4), result_ready=1.0, watchdog_cycles=200_000):
        self.dut = dut
        self.log = dut._log
        self.seed = seed
        self.name = name
        self.checker = Checker(self.log)
        self.cycle = 0
        self.watchdog_cycles = watchdog_cycles
        self.watchdog_note = ""
        self.rst_n = Port(dut, "rst_n")
        self.reset_low = True
        self.edges_since_rise = 0
        self.reset_count = 0
        self.camera = CameraDriver(dut, seed * 10 + 1, gap_probability=camera_gap)
        self.memory = AxiMemory(dut, seed * 10 + 2, self.checker, awready, wready, b_latency)
        self.apb = ApbDriver(dut, seed * 10 + 3, self.checker)
        self.sink = ResultSink(dut, seed * 10 + 4, self.checker, result_ready)
        self.ions = IonMonitor(dut, self.checker)
        self.agents = (self.camera, self.memory, self.apb, self.sink, self.ions)
        self.quiet_ports = [Port(dut, name) for name in RESET_QUIET]
        self.irq = Port(dut, "irq")
        self.cycle_event = Event()
        self.waiters = []

        model_class, self.model_problem = load_model()
        self.model_class = model_class
        self.model_beats = 0
        self.model_generation = 0
        self.model = self.new_model() if model_class else None
        if self.model is None:
            self.log.warning("reference model not available (%s)", self.model_problem)

    # Start and reset
    async def start(self, reset_cycles=4):
        for agent in (self.camera, self.memory, self.apb):
            agent.idle()
        self.sink.tready.force_set(0)

        # Give rst_n a falling edge before the first clock edge. A state drawn
        # at random is then cleared at once, as at power-up, and not only at
        # the first clock edge.
        self.rst_n.force_set(1)
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await Timer(CLOCK_NS / 4, unit="ns")
        self.rst_n.set(0)
        cocotb.start_soon(self.run())
        await self.wait_cycles(reset_cycles)
        await self.release_reset()
        await self.wait_cycles(RESET_QUIET_CYCLES)

    async def assert_reset(self, offset_ns=1.0):
        """Pull rst_n low between edges; every agent drops what it had in flight."""
        await Timer(offset_ns, unit="ns")
        self.rst_n.set(0)
        self.reset_count += 1
        self.log.info("cycle %d: rst_n asserted", self.cycle)
        self.apb.abort(self.cycle)
        self.memory.idle()
        self.sink.reset_state()
        self.ions.reset_state()

    async def release_reset(self):
        await FallingEdge(self.dut.clk)
        self.rst_n.set(1)
        self.log.info("cycle %d: rst_n released", self.cycle)

    def in_reset(self):
        return self.reset_low or self.edges_since_rise <= RESET_QUIET_CYCLES

    # Cycle loop
    async def run(self):
        clock = self.dut.clk
        while True:
            await RisingEdge(clock)
            self.cycle += 1
            self.reset_low = self.rst_n.last == 0
            if self.reset_low:
                self.edges_since_rise = 0
            else:
                self.edges_since_rise += 1
            in_reset = self.in_reset()
            if in_reset:
                for port in self.quiet_ports:
                    value = port.get()
                    if value != 0 and self.cycle > 1:
                        self.checker.error(self.cycle, f"{port.name}={value} within reset or two cycles after it")
            for agent in self.agents:
                agent.sample(self.cycle, in_reset)
            for agent in self.agents:
                agent.drive(self.cycle)
            if self.cycle > self.watchdog_cycles:
                message = f"watchdog: {self.watchdog_cycles} cycles passed {self.watchdog_note}"
                self.checker.error(self.cycle, message)
                raise WatchdogExpired(message)
            if self.waiters:
                ready = [item for item in self.waiters if item[0] <= self.cycle]
                for item in ready:
                    self.waiters.remove(item)
                    item[1].set()

    async def wait_cycles(self, count):
        event = Event()
        self.waiters.append((self.cycle + count, event))
        await event.wait()

    def extend_watchdog(self, cycles, note=""):
        self.watchdog_cycles = self.cycle + cycles
        self.watchdog_note = note

    # Register access
    async def read(self, addr):
        transfer = await self.apb.transfer(addr, False)
        return transfer.rdata, transfer.slverr

    async def read_ok(self, addr):
        """Read that must succeed without wait states; None if a reset cut it."""
        transfer = await self.apb.transfer(addr, False)
        if transfer.aborted:
            return None
        self.checker.expect(transfer.slverr == 0, self.cycle, f"pslverr on read of {addr:#x}")
        self.checker.expect(transfer.wait_states == 0, self.cycle,
                            f"read of {addr:#x} took {transfer.wait_states} wait states")
        return transfer.rdata

    async def read_table(self, addr):
        """Template table read, which may take wait states; None if a reset cut it."""
        transfer = await self.apb.transfer(addr, False)
        if transfer.aborted:
            return None
        self.checker.expect(transfer.slverr == 0, self.cycle, f"pslverr on read of {addr:#x}")
        return transfer.rdata

    async def write(self, addr, data, strobe=0xF, mirror=True, expect_error=None):
        """Write over APB and, if mirror, into the model at the same point of the pixel stream.

        Template table writes may take wait states, every other write none."""
        transfer = await self.apb.transfer(addr, True, data, strobe)
        if transfer.aborted:
            return transfer
        if not is_template_address(addr):
            self.checker.expect(transfer.wait_states == 0, self.cycle,
                                f"write of {addr:#x} took {transfer.wait_states} wait states")
        if expect_error is not None:
            self.checker.expect(transfer.slverr == int(expect_error), self.cycle,
                                f"write {data:#x} to {addr:#x}: pslverr {transfer.slverr}, expected {int(expect_error)}")
        if mirror and self.model is not None:
            self.sync_model()
            if strobe == 0xF:
                model_error = self.model.write(addr, data)
            else:
                model_error = 1
            self.checker.expect(int(bool(model_error)) == transfer.slverr, self.cycle,
                                f"write {data:#x} to {addr:#x}: pslverr {transfer.slverr}, model says {int(bool(model_error))}")
        return transfer

    async def wait_status(self, mask, value, limit=2000, poll=8):
        for _ in range(limit):
            status = await self.read_ok(REGS.STATUS)
            if status is not None and status & mask == value:
                return status
            await self.wait_cycles(poll)
        raise AssertionError(f"STATUS & {mask:#x} never became {value:#x}")

    # Model mirror
    def sync_model(self):
        """Give the model every beat the block has taken since the last call."""
        if self.model is None:
            return
        taken = self.camera.taken
        if self.model_beats < len(taken):
            self.model.push_beats(taken[self.model_beats :])
            self.model_beats = len(taken)

    def new_model(self):
        """A model whose ions come from the ion stream of this reset generation.

        Matcher and fitter results are compared with the model's own float64
        results within the specification's tolerances, and the ions seen then
        drive the bit-exact track table, so that records and events can be
        compared word for word."""
        model = self.model_class()
        frames = {}
        self.ions.frames = frames
        model.ion_source = frames.get
        return model

    def renew_model(self):
        """A fresh model after a reset; later beats go to it only."""
        if self.model_class is None:
            return None
        old = self.model
        self.sync_model()
        old.close_generation()
        self.model = self.new_model()
        self.model_beats = len(self.camera.taken)
        self.model_generation += 1
        return old

    def ion_checks(self):
        """Report every difference the model found between its fit and the ion stream, and log its tie notes."""
        if self.model is None:
            return
        for frame_num, message in self.model.ion_mismatches:
            self.checker.error(self.cycle, f"frame {frame_num}: {message}")
        self.model.ion_mismatches.clear()
        for frame_num, note in self.model.ion_notes:
            self.log.info("frame %d: %s", frame_num, note)
        self.model.ion_notes.clear()

    def require_model(self):
        assert self.model is not None, f"reference model not available: {self.model_problem}"

    # Configuration
    async def configure(self, width, height, ion_count, mode=0, ring_base=0x1000_0000, ring_slots=64,
                        irq_enable=None, cal_offset=100, enable=True, extra=(), species=1, sizes=None,
                        templates=None, fit_iters=1):
        """Program window, mode, calibration, ring and templates, commit, then enable.

        Both template sets are loaded, one before the commit and the other
        after it, so that a later commit in the test flips to valid templates."""
        sizes = sizes or (9,) * 4
        await self.write(REGS.SH_WIN_SIZE, (width << REGS.WIN_WIDTH_SHIFT) | (height << REGS.WIN_HEIGHT_SHIFT),
                         expect_error=False)
        await self.write(REGS.SH_MODE, mode_word(ion_count, mode, species, fit_iters), expect_error=False)
        await self.write(REGS.SH_TMPL, tmpl_word(sizes), expect_error=False)
        await self.write(REGS.CAL_OFFSET, cal_offset, expect_error=False)
        for addr, data in extra:
            await self.write(addr, data, expect_error=False)
        await self.write(REGS.RING_BASE, ring_base, expect_error=False)
        await self.write(REGS.RING_SLOTS, ring_slots, expect_error=False)
        await self.write(REGS.IRQ_ENABLE, REGS.IRQ_ALL if irq_enable is None else irq_enable, expect_error=False)
        templates = default_templates(species, sizes) if templates is None else templates
        await self.load_templates(templates)
        await self.write(REGS.CTRL, REGS.CTRL_COMMIT, expect_error=False)
        await self.wait_status(REGS.STATUS_COMMIT_PENDING, 0)
        await self.load_templates(templates)
        if enable:
            await self.write(REGS.CTRL, REGS.CTRL_ENABLE, expect_error=False)
        self.ring_base = ring_base
        self.ring_slots = ring_slots
        self.log.info("configured %dx%d, %d ions, mode %d, %d species of sizes %s, ring of %d slots at %#x",
                      width, height, ion_count, mode, species, sizes[:species], ring_slots, ring_base)

    async def load_templates(self, templates, expect_error=False):
        """Write every coefficient of templates ({species: k x k array}) into the inactive set."""
        status = await self.read_ok(REGS.STATUS)
        target = 0 if status is None else 1 - ((status & REGS.STATUS_TMPL_SET) != 0)
        count = 0
        for species, coefficients in sorted(templates.items()):
            size = len(coefficients)
            for row in range(size):
                for col in range(size):
                    value = int(coefficients[row][col]) & 0xFFFF
                    await self.write(template_address(species, row, col), value, expect_error=expect_error)
                    count += 1
        self.log.info("cycle %d: %d template coefficients written to set %d", self.cycle, count, target)

    # Finish
    def report_errors(self):
        errors = self.checker.errors
        if errors:
            shown = "\n".join(f"  cycle {cycle}: {message}" for cycle, message in self.checker.first_of_each_kind(20))
            raise AssertionError(f"{len(errors)} check(s) failed, the first of each kind:\n{shown}")


def is_template_address(addr):
    return REGS.TMPL_BASE <= addr <= REGS.TMPL_END


def template_address(species, row, col):
    return REGS.TMPL(species, row, col)


def tmpl_word(sizes):
    return sum((size & 0xF) << (4 * species) for species, size in enumerate(sizes))


def default_templates(species=1, sizes=(9, 9, 9, 9)):
    """Gaussian templates of the synthetic species, one per species in use."""
    from .scene import frames

    return {k: frames.template_coefficients(sizes[k], frames.SPECIES_SIGMA[k]) for k in range(species)}


def mode_word(ion_count, mode=0, species=1, fit_iters=1):
    return (
        (mode & 3)
        | (ion_count << REGS.MODE_ION_COUNT_SHIFT)
        | (species << REGS.MODE_SPECIES_SHIFT)
        | (fit_iters << REGS.MODE_FIT_ITERS_SHIFT)
    )


def seed_from_env(default):
    return int(os.environ.get("PXT_TB_SEED", default))


def find_signal(dut, name):
    """A signal of the top or of one of its instances, None when the hierarchy has none."""
    if hasattr(dut, name):
        return getattr(dut, name)
    for child in dut:
        try:
            if hasattr(child, name):
                return getattr(child, name)
        except Exception:
            continue
    return None
