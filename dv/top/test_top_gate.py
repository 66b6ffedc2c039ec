"""Short end-to-end runs for the gate-level netlist"""

import os
import pickle

import cocotb
from cocotb.triggers import FallingEdge, Timer

import env.tb
import pxt_model as pm
from env.motion import motion_entries, motion_registers
from env.regs import REGS
from env.tb import CLOCK_NS, PxtTb, seed_from_env
from test_top_clean import run_chain

# Outputs that a bus partner acts on, and must be known from reset on
CONTROL_OUTPUTS = (
    "s_axis_pix_tready",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_wlast",
    "m_axi_bready",
    "m_axi_arvalid",
    "m_axi_rready",
    "pready",
    "pslverr",
    "m_axis_res_tvalid",
    "m_axis_res_tlast",
    "irq",
)
CHECK_CYCLES = 32

# Two width rounds and a short average, so that the netlist's width rounds,
# averages and motion words are compared with the model as well
WIDTH_ROUNDS = motion_registers(rounds=2, rate=1, limit=0.4)

# Rotating mode about the middle of a 64x16 window, so that the netlist's
# turns, sums and CORDIC runs are compared with the model as well
ROTATING = WIDTH_ROUNDS + ((REGS.SH_ROT_CENTER_X, 32 << 8), (REGS.SH_ROT_CENTER_Y, 8 << 8))


class ReplayedIons:
    """Ion frames that an RTL run of the same test saw on the fitter's ion stream.

    A netlist has no fit_track_* signals, so the model takes its ions from
    that run to keep records bit-exact."""

    def __init__(self, recorded):
        self.recorded = recorded
        self.stored = {}

    @property
    def frames(self):
        return self.stored

    @frames.setter
    def frames(self, frames):
        frames.update(self.recorded)
        self.stored = frames

    def idle(self):
        pass

    def drive(self, cycle):
        pass

    def reset_state(self):
        pass

    def sample(self, cycle, in_reset):
        pass


def has_ion_stream(dut):
    try:
        getattr(dut, "fit_track_valid")
    except AttributeError:
        return False
    return True


def prepare(dut, name=None):
    """Replay the recorded ions on a netlist, or none for a test without frames"""
    if has_ion_stream(dut):
        env.tb.IonMonitor = ORIGINAL_MONITOR
        return
    if name is None:
        env.tb.IonMonitor = lambda dut, checker: ReplayedIons({})
        return
    folder = os.environ.get("PXT_ION_REPLAY")
    assert folder, "a netlist needs PXT_ION_REPLAY, the ion streams of an RTL run of this test"
    path = os.path.join(folder, f"{name}.pkl")
    with open(path, "rb") as handle:
        recorded = pickle.load(handle)
    dut._log.info("replaying %d ion frames of the RTL run from %s", len(recorded), path)
    env.tb.IonMonitor = lambda dut, checker: ReplayedIons(recorded)


def check_estimates(tb):
    """Fail unless the records carry motion estimates, so that the width rounds did run"""
    estimated = sum(1 for _, _, words in tb.model.records() for entry in motion_entries(words)
                    if entry.flags & pm.MOTION_ESTIMATED)
    tb.log.info("%d record entries carry a motion estimate", estimated)
    assert estimated > 0, "no record entry carries a motion estimate"


def record(tb, name):
    """Keep the ion frames of an RTL run for a later netlist run"""
    folder = os.environ.get("PXT_ION_RECORD")
    if not folder or not isinstance(tb.ions, ORIGINAL_MONITOR):
        return
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, f"{name}.pkl")
    with open(path, "wb") as handle:
        pickle.dump(dict(tb.ions.frames), handle)
    tb.log.info("kept %d ion frames in %s", len(tb.ions.frames), path)


ORIGINAL_MONITOR = env.tb.IonMonitor


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def control_outputs_known_after_reset(dut):
    """Every control output is 0 or 1 on each of the first cycles after reset"""
    prepare(dut)
    tb = PxtTb(dut, seed_from_env(1601))
    await tb.start()
    unknown = {}
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        for name in CONTROL_OUTPUTS:
            value = getattr(dut, name).value
            if not value.is_resolvable and name not in unknown:
                unknown[name] = (cycle, str(value))
    for name, (cycle, value) in unknown.items():
        dut._log.error("%s is %s on cycle %d after reset", name, value, cycle)
    dut._log.info("%d control outputs checked on %d cycles after reset", len(CONTROL_OUTPUTS), CHECK_CYCLES)
    assert not unknown, f"unknown after reset: {', '.join(sorted(unknown))}"
    await Timer(CLOCK_NS, unit="ns")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def linear_chain_64x16(dut):
    """Linear mode: two 64x16 frames with 3 ions and two width rounds, records against the model"""
    prepare(dut, "linear_chain_64x16")
    tb = await run_chain(dut, seed_from_env(1602), 64, 16, 3, 2, extra=WIDTH_ROUNDS)
    check_estimates(tb)
    record(tb, "linear_chain_64x16")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def assignment_2d_64x16(dut):
    """2D mode: two 64x16 frames with 3 ions and two width rounds, records against the model"""
    prepare(dut, "assignment_2d_64x16")
    tb = await run_chain(dut, seed_from_env(1603), 64, 16, 3, 2, mode=1, extra=WIDTH_ROUNDS)
    check_estimates(tb)
    record(tb, "assignment_2d_64x16")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def rotating_chain_64x16(dut):
    """Rotating mode: three 64x16 frames with 3 ions and two width rounds, records against the model"""
    prepare(dut, "rotating_chain_64x16")
    tb = await run_chain(dut, seed_from_env(1604), 64, 16, 3, 3, mode=2, extra=ROTATING)
    check_estimates(tb)
    words = [words for _, _, words in tb.model.records()]
    rotating = sum(1 for record in words if record[0] >> 56 & 3 == 2 and record[-1] >> 48 & 0x3F)
    tb.log.info("%d of %d records carry rotating-mode status bits", rotating, len(words))
    assert rotating == len(words), "a record of the rotating run has no rotation status"
    record(tb, "rotating_chain_64x16")
