"""Fitter testbench driver, monitor and checks"""

import os
import random
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

import fit_beats as fb
from fit_model import fit_frame

PERIOD_NS = 3

SEED = int(os.environ.get("PXT_SEED", "1"))

# One Q10.8 code is 1/256 pixel, so 4 codes is the 1/64 pixel bound
POS_TOLERANCE = 4

_shared = {"clock": None, "bench": None}


def stimulus_seed(base):
    """Named seed of a stimulus, moved by PXT_SEED; seed 1 keeps the named seed."""
    return base if SEED == 1 else base * 1000 + SEED


def cycle_now():
    return int(get_sim_time(unit="ns")) // PERIOD_NS


class FitBench:
    def __init__(self, dut, seed, converge_code=0x10, motion=None):
        self.dut = dut
        self.rng = random.Random(seed)
        # Draw the contexts from a stream of their own, so that a seed keeps its beat timing
        self.context_rng = random.Random(f"context {seed}")
        self.p_valid = 1.0
        self.p_ready = 1.0
        self.converge_code = converge_code
        self.motion = motion
        self.pending = []
        self.beats_out = []
        self.last_in_cycle = None
        self.in_taken = 0
        self.eofs = 0
        self.loop_task = None
        self.queued = Event()
        self.eof_seen = Event()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.match_fit_valid.value = 0
        dut.match_fit_beat.value = 0
        dut.fit_track_ready.value = 0
        self.set_live(self.converge_code, self.motion)
        clock = _shared["clock"]
        if clock is None or clock.done():
            _shared["clock"] = Clock(dut.clk, PERIOD_NS, unit="ns").start()

        # Stop an earlier bench of the same test, which would drive the same ports
        earlier = _shared["bench"]
        if earlier is not None and earlier is not self and earlier.loop_task is not None:
            earlier.loop_task.cancel()
            earlier.loop_task = None
        _shared["bench"] = self
        await self.reset()

    @property
    def cycle(self):
        return cycle_now()

    def set_live(self, converge_code, motion=None):
        """Drive FIT_CONVERGE and the MOTION_* fields, the live parameters that the fitter uses."""
        self.converge_code = converge_code
        self.motion = motion
        self.dut.regs_fit_live.value = live_word(converge_code, motion)

    async def reset(self, cycles=3):
        dut = self.dut
        await self.stop()
        dut.match_fit_valid.value = 0
        dut.fit_track_ready.value = 0
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.restart()

    async def stop(self):
        """Stop driving at a falling edge, dropping every beat not yet taken."""
        if self.loop_task is not None:
            self.loop_task.cancel()
            self.loop_task = None
        await FallingEdge(self.dut.clk)
        self.dut.match_fit_valid.value = 0

    def restart(self):
        self.pending = []
        self.beats_out = []
        self.eofs = 0
        self.loop_task = cocotb.start_soon(self.loop())

    def contexts(self, cfg, status=None, eof_status=None):
        """SOF and EOF contexts of one frame, the fields that the fitter passes on at random."""
        ctx = fb.random_ctx(self.context_rng, cfg, status)
        return ctx, fb.redraw_status(ctx, self.context_rng, **(eof_status or {}))

    def frame(self, scene, status=None, eof_status=None):
        """SOF context, EOF context and model results of one scene."""
        ctx, eof_ctx = self.contexts(scene.cfg, status, eof_status)
        return ctx, eof_ctx, fit_frame(scene.ions, scene.windows, scene.cfg)

    def send(self, beats):
        self.pending.extend(beats)
        self.queued.set()

    async def idle(self):
        """Skip the cycles in which nothing is offered and no beat is out."""
        dut = self.dut
        dut.fit_track_ready.value = 1 if self.rng.random() < self.p_ready else 0
        dut.match_fit_valid.value = 0
        self.queued.clear()
        if int(dut.fit_track_valid.value):
            return
        await First(RisingEdge(dut.fit_track_valid), self.queued.wait())
        await FallingEdge(dut.clk)

    async def loop(self):
        """Drive input beats with random gaps and take output beats with random ready.

        Inputs change on the falling edge and handshakes are sampled on the
        rising edge."""
        dut = self.dut
        offered = False
        held = None
        while True:
            if not offered and not self.pending and held is None:
                await self.idle()
            if not offered and self.pending and self.rng.random() < self.p_valid:
                dut.match_fit_beat.value = self.pending[0]
                dut.match_fit_valid.value = 1
                offered = True
            dut.fit_track_ready.value = 1 if self.rng.random() < self.p_ready else 0
            await RisingEdge(dut.clk)
            cycle = cycle_now()
            if offered and int(dut.match_fit_ready.value):
                self.pending.pop(0)
                self.in_taken += 1
                self.last_in_cycle = cycle
                offered = False
            out_valid = int(dut.fit_track_valid.value)
            if held is not None:
                assert out_valid and self.out_beat(cycle) == held, (
                    f"cycle {cycle}: ion beat dropped or changed before it was taken")
                held = None
            if out_valid and not int(dut.fit_track_ready.value):
                held = self.out_beat(cycle)
            if out_valid and int(dut.fit_track_ready.value):
                beat = fb.decode_ion_beat(self.out_beat(cycle))
                beat["cycle"] = cycle
                self.beats_out.append(beat)
                if beat["kind"] == fb.BEAT_EOF:
                    self.eofs += 1
                    self.eof_seen.set()
            await FallingEdge(dut.clk)
            if not offered:
                dut.match_fit_valid.value = 0

    def out_beat(self, cycle):
        value = self.dut.fit_track_beat.value
        assert value.is_resolvable, f"cycle {cycle}: X or Z in the ion beat on offer: {value}"
        return int(value)

    async def wait_frames(self, count, limit=60000):
        """Wait until count EOF beats have left the fitter since the last take."""
        start = cycle_now()
        while self.eofs < count:
            self.eof_seen.clear()
            await First(self.eof_seen.wait(), Timer(PERIOD_NS * 4096, unit="ns"))
            assert cycle_now() - start < limit, (
                f"fitter stuck: {len(self.beats_out)} beats out, {len(self.pending)} beats "
                f"not taken after {cycle_now() - start} cycles")

    def take_frames(self):
        """Split the output beats into frames (SOF .. EOF) and clear them."""
        frames = []
        current = None
        for beat in self.beats_out:
            if beat["kind"] == fb.BEAT_SOF:
                assert current is None, "SOF beat inside a frame"
                current = {"sof": beat, "ions": []}
            elif beat["kind"] == fb.BEAT_ITEM:
                assert current is not None, "ion beat outside a frame"
                current["ions"].append(beat)
            elif beat["kind"] == fb.BEAT_EOF:
                assert current is not None, "EOF beat without SOF"
                current["eof"] = beat
                frames.append(current)
                current = None
            else:
                raise AssertionError(f"beat kind {beat['kind']}")
        self.beats_out = [] if current is None else self.beats_out[-(1 + len(current["ions"])):]
        self.eofs -= len(frames)
        return frames


# Width of pxt_state_live_t, the last field of pxt_live_t
LIVE_STATE_W = 356

# pxt_motion_live_t leads pxt_live_t, above the 601 bits of the release before
LIVE_MOTION_LSB = 601
MOTION_LIVE_FIELDS = [("rounds", 2), ("enable", 4), ("base", 64), ("converge", 16),
                      ("rate", 12), ("limit", 60)]

# Register defaults of MOTION_RATE and MOTION_LIMIT, which the fitter must ignore
MOTION_RATE_DEFAULT = 3
MOTION_LIMIT_DEFAULT = 0x40


async def reset_with_beat_offered(dut, beat):
    """Hold reset three cycles with a beat on offer and both handshakes checked, then release it."""
    dut.match_fit_beat.value = beat
    dut.match_fit_valid.value = 1
    dut.fit_track_ready.value = 1
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert int(dut.match_fit_ready.value) == 0, "ready asserted in reset"
        assert int(dut.fit_track_valid.value) == 0, "valid asserted in reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert int(dut.match_fit_ready.value) == 0, "ready asserted in the first cycle after reset"
    assert int(dut.fit_track_valid.value) == 0, "valid asserted in the first cycle after reset"
    await FallingEdge(dut.clk)
    dut.match_fit_valid.value = 0


@dataclass
class MotionLive:
    """MOTION_CTRL, MOTION_BASE and MOTION_CONVERGE as the fitter samples them."""
    rounds: int = 0
    enable: int = 0
    base: tuple = (0, 0, 0, 0)
    converge: int = 0x40

    @classmethod
    def of(cls, cfg):
        return cls(rounds=cfg.motion_rounds, enable=cfg.motion_enable,
                   base=tuple(cfg.motion_base), converge=cfg.motion_converge)

    def word(self):
        return fb.pack(MOTION_LIVE_FIELDS, {
            "rounds": self.rounds,
            "enable": self.enable,
            "base": fb.pack_array(self.base, 16),
            "converge": self.converge,
            "rate": fb.pack_array([MOTION_RATE_DEFAULT] * 4, 3),
            "limit": fb.pack_array([MOTION_LIMIT_DEFAULT] * 4, 15),
        })


def live_word(converge_code, motion=None):
    """pxt_live_t with converge_threshold and the motion fields set, everything else zero."""
    word = (converge_code & 0xFFFF) << LIVE_STATE_W
    if motion is not None:
        word |= motion.word() << LIVE_MOTION_LSB
    return word


def expected_frame(scene, frame_num, status=None):
    """Context word and model results of one scene."""
    ctx = fb.make_ctx(frame_num, scene.cfg, scene.species_count, status=status)
    results = fit_frame(scene.ions, scene.windows, scene.cfg)
    return ctx, results


class FrameCheck:
    """Compares output frames with the model and keeps the position errors.

    The fixed-point fit may decide a flag or a singular system differently
    from float64 only where the model's compared quantity lies within
    2^-10 of its limit, or within a factor of 2 of the pivot limit. Such
    flags are not compared, and an ion with a pivot that close in any round
    is not compared at all.
    """

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.failures = []
        self.position_failures = []
        self.flags_skipped = 0
        self.ions_skipped = 0
        self.ions = 0
        self.estimates = []
        self.motion_failures = []
        self.motion_flags_skipped = 0
        self.estimates_skipped = 0

    def check(self, label, got, scene, ctx, results, eof_ctx=None):
        if got["sof"]["ctx"] != ctx:
            self.failures.append(f"{label}: SOF context differs in "
                                 f"{', '.join(fb.ctx_diff(got['sof']['ctx'], ctx))}")
        eof_ctx = ctx if eof_ctx is None else eof_ctx
        if got["eof"]["ctx"] != eof_ctx:
            self.failures.append(f"{label}: EOF context differs in "
                                 f"{', '.join(fb.ctx_diff(got['eof']['ctx'], eof_ctx))}, status "
                                 f"{fb.ctx_status(got['eof']['ctx'])}, expected "
                                 f"{fb.ctx_status(eof_ctx)}")
        if len(got["ions"]) != len(results):
            self.failures.append(f"{label}: {len(got['ions'])} ions out, {len(results)} expected")
            return

        # Width round 1 alone, for the clip of the first of two rounds
        first = None
        if getattr(scene.cfg, "width_rounds", 0) == 2:
            first = fit_frame(scene.ions, scene.windows, scene.cfg, width_rounds=1)
        for i, (beat, ion, res) in enumerate(zip(got["ions"], scene.ions, results)):
            self.ions += 1
            where = f"{label} ion {i} at ({ion.x}, {ion.y})"
            if self.check_ion(where, beat, ctx, ion, res, scene, i):
                self.check_motion(where, beat["ion"]["motion"], res,
                                  None if first is None else first[i], scene.cfg, ion.species)

    def check_ion(self, where, beat, ctx, ion, res, scene, i):
        out = beat["ion"]
        cfg = scene.cfg
        if beat["ctx"] != ctx:
            self.failures.append(f"{where}: context differs in "
                                 f"{', '.join(fb.ctx_diff(beat['ctx'], ctx))}")
        for name in ("species", "best_score", "margin", "scores"):
            want = getattr(ion, name)
            if out[name] != want:
                self.failures.append(f"{where}: {name} {out[name]}, expected {want}")
        flags = out["flags"]
        if flags["unfitted"] != 0:
            self.failures.append(f"{where}: unfitted set")
        if flags["reserved"] != 0:
            self.failures.append(f"{where}: reserved flag bit set")
        if out["x"] > (cfg.win_width - 1) * 256 or out["y"] > (cfg.win_height - 1) * 256:
            self.failures.append(f"{where}: position ({out['x']}, {out['y']}) outside the window")
        if not pivots_decided(res):
            self.ions_skipped += 1
            return False

        for name, decided in (("converged", converged_decided(res, cfg)),
                              ("clipped", clipped_decided(res, cfg))):
            if not decided:
                self.flags_skipped += 1
            elif flags[name] != int(getattr(res, name)):
                self.failures.append(f"{where}: {name} {flags[name]}, expected "
                                     f"{int(getattr(res, name))} (model step {res.step})")

        # Compare positions with the unrounded model
        dx = out["x"] - res.x * 256.0
        dy = out["y"] - res.y * 256.0
        self.errors.append((dx, dy, out["x"], out["y"], res, scene.truth_x[i], scene.truth_y[i],
                            where))
        if abs(dx) > POS_TOLERANCE or abs(dy) > POS_TOLERANCE:
            self.position_failures.append(
                f"{where}: position ({out['x'] / 256:.4f}, {out['y'] / 256:.4f}), model "
                f"({res.x:.4f}, {res.y:.4f}), truth ({scene.truth_x[i]:.3f}, "
                f"{scene.truth_y[i]:.3f})")
        return True

    def check_motion(self, where, got, res, first, cfg, species):
        model = getattr(res, "motion", None)
        if model is None or not model.estimated:
            if any(got.values()):
                self.motion_failures.append(f"{where}: motion {got} on an ion without the "
                                            "estimator")
            return
        vx = signed(got["vx"], MOTION_W)
        vy = signed(got["vy"], MOTION_W)
        if not got["estimated"]:
            self.motion_failures.append(f"{where}: estimated clear")
        if got["saturated"] != int(model.saturated):
            self.motion_failures.append(f"{where}: saturated {got['saturated']}, expected "
                                        f"{int(model.saturated)}")
        rounds = [model] if first is None else [first, model]
        band = width_band(cfg, species)
        if not all(width_pivots_decided(r) for r in rounds):
            self.estimates_skipped += 1
            return
        if got["singular"] != int(model.singular):
            self.motion_failures.append(f"{where}: motion singular {got['singular']}, expected "
                                        f"{int(model.singular)}")
        for name, decided in (("converged", width_converged_decided(model, cfg)),
                              ("clipped", all(width_clipped_decided(r, band) for r in rounds))):
            if not decided:
                self.motion_flags_skipped += 1
            elif got[name] != int(getattr(model, name)):
                self.motion_failures.append(
                    f"{where}: motion {name} {got[name]}, expected {int(getattr(model, name))} "
                    f"(model step {model.step}, before the band {model.moved})")

        # Compare the estimate with the unrounded model, held to the Q5.9 range
        want_x = float(np.clip(model.vx * MOTION_SCALE, *MOTION_CODE_RANGE))
        want_y = float(np.clip(model.vy * MOTION_SCALE, *MOTION_CODE_RANGE))
        self.estimates.append((vx - want_x, vy - want_y, where))
        if abs(vx - want_x) > MOTION_TOLERANCE or abs(vy - want_y) > MOTION_TOLERANCE:
            self.motion_failures.append(
                f"{where}: motion ({vx / MOTION_SCALE:.4f}, {vy / MOTION_SCALE:.4f}) px^2, model "
                f"({model.vx:.4f}, {model.vy:.4f}), squared widths ({model.sx:.4f}, "
                f"{model.sy:.4f})")

    def report(self, strict=True):
        self.log.info("checked %d ions: %d problems, %d positions off by more than 1/64 pixel, "
                      "%d flags and %d ions too close to a limit to compare", self.ions,
                      len(self.failures), len(self.position_failures), self.flags_skipped,
                      self.ions_skipped)
        if self.estimates or self.estimates_skipped:
            worst = max((max(abs(dx), abs(dy)) for dx, dy, _ in self.estimates), default=0.0)
            self.log.info("checked %d motion estimates: %d problems, largest difference %.4f "
                          "px^2, %d flags and %d estimates too close to a limit to compare",
                          len(self.estimates), len(self.motion_failures), worst / MOTION_SCALE,
                          self.motion_flags_skipped, self.estimates_skipped)
        problems = self.failures + self.position_failures + self.motion_failures
        for line in problems[:20]:
            self.log.error(line)
        if strict:
            assert not problems, f"{len(problems)} problems, first: {problems[0]}"


LIMIT_MARGIN = 2.0 ** -10

# Motion estimates are signed Q5.9 px^2, so 8 codes is the 1/64 px^2 bound
MOTION_W = 14
MOTION_SCALE = 512.0
MOTION_CODE_RANGE = (-8192, 8191)
MOTION_TOLERANCE = 8
WIDTH_STEP_LIMIT = 2.0


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def near(value, limit):
    return abs(value - limit) < LIMIT_MARGIN


def pivots_decided(res):
    """False when a round's least pivot ratio is within a factor of 2 of 2^-12."""
    return not any(2.0 ** -13 <= ratio <= 2.0 ** -11 for _, ratio in res.history)


def converged_decided(res, cfg):
    if res.singular:
        return True
    threshold = cfg.converge_threshold
    return not (near(abs(res.step[0]), threshold) or near(abs(res.step[1]), threshold))


def clipped_decided(res, cfg):
    if res.singular:
        return True
    x_max = cfg.win_width - 1.0
    y_max = cfg.win_height - 1.0
    return not (near(abs(res.step[0]), 1.0) or near(abs(res.step[1]), 1.0)
                or near(res.moved[0], 0.0) or near(res.moved[0], x_max)
                or near(res.moved[1], 0.0) or near(res.moved[1], y_max))


def width_pivots_decided(motion):
    return not any(2.0 ** -13 <= ratio <= 2.0 ** -11 for _, ratio in motion.history)


def width_band(cfg, species):
    variance = cfg.sigma(species) ** 2
    return variance / 2.0, variance + 2.5


def width_converged_decided(motion, cfg):
    if motion.step is None:
        return True
    threshold = cfg.width_threshold
    return not (near(abs(motion.step[0]), threshold) or near(abs(motion.step[1]), threshold))


def width_clipped_decided(motion, band):
    """False when a width round's step or width before the band lies within 2^-10 of a limit."""
    if motion.step is None:
        return True
    low, high = band
    return not (near(abs(motion.step[0]), WIDTH_STEP_LIMIT)
                or near(abs(motion.step[1]), WIDTH_STEP_LIMIT)
                or any(near(value, low) or near(value, high) for value in motion.moved))
