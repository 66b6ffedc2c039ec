"""APB driver and register model for pxt_regs, addresses from include/pxt_regs.h."""

import os
import random
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLK_NS = 3
HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "..", "include", "pxt_regs.h")


def parse_header(path=HEADER):
    """Every object-like #define of the header whose value is an integer expression."""
    defs = {}
    pattern = re.compile(r"^#define\s+(PXT_\w+)\s+(.+?)\s*$")
    with open(path) as f:
        for line in f:
            m = pattern.match(line.split("/*")[0].rstrip())
            if not m or "(" in m.group(1):
                continue
            expr = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uUlL]+\b", r"\1", m.group(2))
            if re.fullmatch(r"[0-9A-Fa-fx()<>\s|+*-]+", expr):
                defs[m.group(1)[4:]] = eval(expr)  # noqa: S307 - digits and operators only
    return defs


R = parse_header()
NUM_GATES = R["GATE_COUNT"]
NUM_SPECIES = R["STATE_SPECIES"]

# Name the per-species state words, whose header macros take the species
for _n in range(NUM_SPECIES):
    for _group in ("DARK", "BRIGHT", "BAND"):
        R[f"STATE_{_group}{_n}"] = R[f"STATE_{_group}_BASE"] + 4 * _n
STATE_LEVELS = [f"STATE_{g}{n}" for g in ("DARK", "BRIGHT") for n in range(NUM_SPECIES)]
STATE_BANDS = [f"STATE_BAND{n}" for n in range(NUM_SPECIES)]

# Name the per-species motion words the same way
for _n in range(NUM_SPECIES):
    for _group in ("BASE", "LIMIT"):
        R[f"MOTION_{_group}{_n}"] = R[f"MOTION_{_group}_BASE"] + 4 * _n
MOTION_BASES = [f"MOTION_BASE{n}" for n in range(NUM_SPECIES)]
MOTION_LIMITS = [f"MOTION_LIMIT{n}" for n in range(NUM_SPECIES)]

# Level window of the discriminator: four words a track, read with wait states
LEVEL_BASE = R["TRACK_LEVEL_BASE"]
LEVEL_WORDS = R["TRACK_LEVEL_WORDS"]
NUM_TRACKS = 64

COUNTERS = ["CNT_FRAMES_SEEN", "CNT_FRAMES_ACCEPTED", "CNT_ABORT_SHORT_LINE",
            "CNT_ABORT_LONG_LINE", "CNT_ABORT_MISSING_START", "CNT_ABORT_SOF_MID_LINE",
            "CNT_ABORT_LINE_COUNT", "CNT_FLAGGED_PIXELS", "CNT_CAL_ERRORS", "CNT_CAND_OVERFLOW",
            "CNT_ION_OVERFLOW", "CNT_RECORDS", "CNT_RECORD_OVERFLOW", "CNT_WRITE_ERRORS",
            "CNT_EVENTS_DROPPED", "CNT_IONS_LOST", "CNT_REORDERS", "CNT_TMPL_REFUSED",
            "CNT_STATE_DROPPED", "CNT_ROT_COASTED", "CNT_ROT_REJECTED", "CNT_ROT_LOST"]

# Increment inputs: counter they step and interrupt bit they set
INCREMENTS = {
    "frame_seen": ("CNT_FRAMES_SEEN", None),
    "frame_accepted": ("CNT_FRAMES_ACCEPTED", None),
    "flagged_pixel": ("CNT_FLAGGED_PIXELS", None),
    "cal_error": ("CNT_CAL_ERRORS", "IRQ_CAL_ERROR"),
    "cand_overflow": ("CNT_CAND_OVERFLOW", "IRQ_CAND_OVERFLOW"),
    "ion_overflow": ("CNT_ION_OVERFLOW", None),
    "record_written": ("CNT_RECORDS", "IRQ_FRAME_DONE"),
    "record_overflow": ("CNT_RECORD_OVERFLOW", "IRQ_OVERFLOW"),
    "write_error": ("CNT_WRITE_ERRORS", "IRQ_WRITE_ERROR"),
    "event_dropped": ("CNT_EVENTS_DROPPED", "IRQ_EVENT_DROPPED"),
    "ion_lost": ("CNT_IONS_LOST", "IRQ_ION_LOST"),
    "reorder": ("CNT_REORDERS", "IRQ_REORDER"),
    "order_acquired": (None, "IRQ_ORDER_ACQUIRED"),
    "state_dropped": ("CNT_STATE_DROPPED", None),
    "rot_coasted": ("CNT_ROT_COASTED", None),
    "rot_rejected": ("CNT_ROT_REJECTED", None),
    "rot_lost": ("CNT_ROT_LOST", None),
}
ABORT_COUNTERS = ["CNT_ABORT_SHORT_LINE", "CNT_ABORT_LONG_LINE", "CNT_ABORT_MISSING_START",
                  "CNT_ABORT_SOF_MID_LINE", "CNT_ABORT_LINE_COUNT"]


def field(value, shift, width):
    return (value >> shift) & ((1 << width) - 1)


def refuse_mode(v, m):
    return not (field(v, 0, 2) <= 2 and 1 <= field(v, 8, 7) <= 64 and 1 <= field(v, 16, 3) <= 4
                and 1 <= field(v, 24, 3) <= 4)


def refuse_tmpl(v, m):
    return any(field(v, 4 * n, 4) not in (5, 7, 9) for n in range(4))


def refuse_size(v, m):
    return not (16 <= field(v, 0, 10) <= 512 and 8 <= field(v, 16, 8) <= 128)


def refuse_box(v, m):
    box = field(v, 0, 4)
    return not (box % 2 == 1 and 3 <= box <= 15)


def refuse_base(v, m):
    return m.enable or m.ring_busy() or field(v, 0, 11) != 0


def refuse_slots(v, m):
    return m.enable or m.ring_busy() or field(v, 0, 16) < 2


def refuse_tail(v, m):
    return field(v, 0, 16) >= m.values["RING_SLOTS"]


def refuse_aperture(v, m):
    return any(field(v, 4 * n, 4) not in (1, 3, 5, 7, 9) for n in range(NUM_SPECIES))


def refuse_band(v, m):
    return field(v, 0, 16) > field(v, 16, 16)


def refuse_motion_ctrl(v, m):
    return field(v, 0, 2) == 3


def refuse_motion_rate(v, m):
    return any(field(v, 4 * n, 4) > 7 for n in range(NUM_SPECIES))


def refuse_rot_min(v, m):
    return not 1 <= field(v, 0, 7) <= 64


def refuse_rot_coast(v, m):
    return field(v, 0, 4) == 0


# Writable registers: reset value, implemented bits, refusal rule
WRITABLE = {
    "IRQ_ENABLE": (0, 0x7FF, None),
    "SH_MODE": (0x01010100, 0x07077F03, refuse_mode),
    "SH_TMPL": (0x00009999, 0x0000FFFF, refuse_tmpl),
    "SH_PSF": (0x18181818, 0xFFFFFFFF, None),
    "SH_WIN_ORIGIN": (0, 0xFFFFFFFF, None),
    "SH_WIN_SIZE": (0x00400080, 0x00FF03FF, refuse_size),
    "SH_ROT_CENTER_X": (0, 0x00FFFFFF, None),
    "SH_ROT_CENTER_Y": (0, 0x00FFFFFF, None),
    "SH_ROT_STEP": (0, 0x00FFFFFF, None),
    "CAL_CTRL": (0, 0x1, None),
    "CAL_OFFSET": (0, 0xFFFF, None),
    "CAL_GAIN": (0x1000, 0xFFFF, None),
    "DET_BOX": (15, 0xF, refuse_box),
    "DET_TAPS": (0x060F1B22, 0xFFFFFFFF, None),
    "DET_THRESHOLD": (0x000400, 0xFFFFFF, None),
    "MATCH_THRESHOLD": (0x4000, 0xFFFF, None),
    "TRACK_GAIN": (0x4080, 0xFFFF, None),
    "TRACK_COAST": (0x03030303, 0xFFFFFFFF, None),
    "ASSIGN_SKIP": (0x01000100, 0xFFFFFFFF, None),
    "ACQUIRE": (0x00030800, 0xFFFFF, None),
    "REORDER": (0x00020800, 0xFFFFF, None),
    "FIT_CONVERGE": (0x0010, 0xFFFF, None),
    "RING_BASE": (0, 0xFFFFF800, refuse_base),
    "RING_SLOTS": (2, 0xFFFF, refuse_slots),
    "RING_TAIL": (0, 0xFFFF, refuse_tail),
    "STATE_ENABLE": (0, 0xF, None),
    "STATE_APERTURE": (0x00005555, 0xFFFF, refuse_aperture),
    "STATE_WEIGHT": (0x80808080, 0xFFFFFFFF, None),
    "STATE_RATE": (0x00002222, 0xFFFF, None),
    "MOTION_CTRL": (0, 0x00000F03, refuse_motion_ctrl),
    "MOTION_RATE": (0x00003333, 0x00007777, refuse_motion_rate),
    "MOTION_CONVERGE": (0x0040, 0xFFFF, None),
    "ROT_GAIN": (0x20, 0xFF, None),
    "ROT_MIN": (3, 0x7F, refuse_rot_min),
    "ROT_LIMIT": (0x040000, 0x7FFFFF, None),
    "ROT_RESIDUAL": (0x0100, 0xFFFF, None),
    "ROT_COAST": (3, 0xF, refuse_rot_coast),
}
for _name in MOTION_BASES:
    WRITABLE[_name] = (0, 0xFFFF, None)
for _name in MOTION_LIMITS:
    WRITABLE[_name] = (0x0040, 0x7FFF, None)
for _name in STATE_LEVELS:
    WRITABLE[_name] = (0x00000640 if "BRIGHT" in _name else 0, 0x000FFFFF, None)
for _name in STATE_BANDS:
    WRITABLE[_name] = (0x3E800100, 0xFFFFFFFF, refuse_band)
SHADOW = ["SH_MODE", "SH_TMPL", "SH_PSF", "SH_WIN_ORIGIN", "SH_WIN_SIZE", "SH_ROT_CENTER_X",
          "SH_ROT_CENTER_Y", "SH_ROT_STEP"]
ROT_STATUS = ["ROT_ANGLE", "ROT_RATE"]
READ_ONLY = ["ID", "VERSION", "STATUS", "RING_HEAD"] + ["ACT_" + n[3:] for n in SHADOW] + COUNTERS \
    + ROT_STATUS


def legal_value(rng, name, m):
    """A random value that the register takes."""
    v = rng.getrandbits(32)
    if name == "SH_MODE":
        v = (v & ~0x07077F03) | rng.randint(0, 2) | (rng.randint(1, 64) << 8) \
            | (rng.randint(1, 4) << 16) | (rng.randint(1, 4) << 24)
    elif name == "SH_TMPL":
        v = (v & 0xFFFF0000) | sum(rng.choice((5, 7, 9)) << (4 * n) for n in range(4))
    elif name == "SH_WIN_SIZE":
        v = (v & ~0x00FF03FF) | rng.randint(16, 512) | (rng.randint(8, 128) << 16)
    elif name == "DET_BOX":
        v = (v & ~0xF) | rng.choice((3, 5, 7, 9, 11, 13, 15))
    elif name == "RING_BASE":
        v &= ~0x7FF
    elif name == "RING_SLOTS":
        v = (v & 0xFFFF0000) | rng.randint(2, 65535)
    elif name == "RING_TAIL":
        v = (v & 0xFFFF0000) | rng.randrange(m.values["RING_SLOTS"])
    elif name == "STATE_APERTURE":
        v = (v & 0xFFFF0000) | sum(rng.choice((1, 3, 5, 7, 9)) << (4 * n)
                                   for n in range(NUM_SPECIES))
    elif name in STATE_BANDS:
        low, high = sorted((rng.getrandbits(16), rng.getrandbits(16)))
        v = low | (high << 16)
    elif name == "MOTION_CTRL":
        v = (v & ~0x3) | rng.randrange(3)
    elif name == "MOTION_RATE":
        v &= 0xFFFF7777
    elif name == "ROT_MIN":
        v = (v & ~0x7F) | rng.randint(1, 64)
    elif name == "ROT_COAST":
        v = (v & ~0xF) | rng.randint(1, 15)
    return v


# Records owed are counted in four bits, saturating at both ends
OWED_MAX = 15


class RegModel:
    """Register state as the interface specification describes it."""

    def __init__(self):
        self.values = {name: spec[0] for name, spec in WRITABLE.items()}
        self.active = {name: self.values[name] for name in SHADOW}
        self.gates = [0xFFFF] * NUM_GATES
        self.counters = {name: 0 for name in COUNTERS}
        self.enable = 0
        self.pending = 0
        self.tmpl_set = 0
        self.irq_status = 0
        self.head = 0
        self.owed = 0
        self.accepting = 0
        self.frame_active = 0
        self.frame_held = 0
        self.rot_angle = 0
        self.rot_rate = 0

    def ring_busy(self):
        return self.owed != 0 or bool(self.accepting) or bool(self.frame_active) \
            or bool(self.frame_held)

    def irq(self):
        return int(self.irq_status & self.values["IRQ_ENABLE"] != 0)

    def read(self, addr):
        """(pslverr, data) of a read."""
        name = self.name_of(addr)
        if name is None:
            return 1, 0
        if name == "ID":
            return 0, R["ID_VALUE"]
        if name == "VERSION":
            return 0, R["VERSION_VALUE"]
        if name == "CTRL":
            return 0, self.enable | (self.pending << 1)
        if name == "STATUS":
            return 0, self.pending | (self.frame_active << 1) | (self.tmpl_set << 2) \
                | (int(self.ring_busy()) << 3)
        if name == "IRQ_STATUS":
            return 0, self.irq_status
        if name == "RING_HEAD":
            return 0, self.head
        if name == "ROT_ANGLE":
            return 0, self.rot_angle & 0xFFFFFF
        if name == "ROT_RATE":
            rate = self.rot_rate & 0xFFFFFF
            return 0, rate | (0xFF000000 if rate >> 23 else 0)
        if name.startswith("ACT_"):
            return 0, self.active["SH_" + name[4:]]
        if name.startswith("GATE"):
            return 0, self.gates[int(name[4:])]
        if name in self.counters:
            return 0, self.counters[name]
        return 0, self.values[name]

    def write(self, addr, value, strb=0xF, capture=False):
        """Apply a write in its access cycle, with an optional capture in the same
        cycle. Returns the expected pslverr."""
        name = self.name_of(addr)
        err = name is None or name in READ_ONLY or name == "TRACK_LEVEL" or strb != 0xF
        if not err and name in WRITABLE and WRITABLE[name][2] is not None:
            err = WRITABLE[name][2](value, self)
        new_pending = self.pending
        if capture:
            self.active = {n: self.values[n] for n in SHADOW}
            self.tmpl_set ^= 1
            new_pending = 0
        if not err:
            if name == "CTRL":
                self.enable = value & 1
                if value & 2:
                    new_pending = 1
            elif name == "IRQ_STATUS":
                self.irq_status &= ~value
            elif name.startswith("GATE"):
                self.gates[int(name[4:])] = value & 0xFFFF
            else:
                self.values[name] = value & WRITABLE[name][1]
                if name == "RING_SLOTS":
                    self.values["RING_TAIL"] = 0
        self.pending = new_pending
        return int(err)

    def capture(self):
        self.active = {n: self.values[n] for n in SHADOW}
        self.tmpl_set ^= 1
        self.pending = 0

    def increment(self, fields):
        """Counter and interrupt effect of one cycle of increments."""
        done = fields.get("record_written", 0) or fields.get("record_overflow", 0)
        self.owed = min(max(self.owed + fields.get("frame_accepted", 0) - int(bool(done)), 0), OWED_MAX)
        for name, bit in fields.items():
            if name == "abort_cause":
                for i in range(5):
                    if bit >> i & 1:
                        self.counters[ABORT_COUNTERS[i]] = (self.counters[ABORT_COUNTERS[i]] + 1) \
                            & 0xFFFFFFFF
                if bit:
                    self.irq_status |= R["IRQ_MALFORMED"]
                continue
            if not bit:
                continue
            counter, irq = INCREMENTS[name]
            if counter:
                self.counters[counter] = (self.counters[counter] + 1) & 0xFFFFFFFF
            if irq:
                self.irq_status |= R[irq]

    @staticmethod
    def name_of(addr):
        for name, value in R.items():
            if (name in WRITABLE or name in READ_ONLY or name in ("CTRL", "IRQ_STATUS")) \
                    and value == addr:
                return name
        base = R["GATE_BASE"]
        if base <= addr < base + 4 * NUM_GATES and addr % 4 == 0:
            return f"GATE{(addr - base) // 4}"
        if LEVEL_BASE <= addr < LEVEL_BASE + 4 * LEVEL_WORDS * NUM_TRACKS and addr % 4 == 0:
            return "TRACK_LEVEL"
        return None


class RegsBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.model = RegModel()
        self.inc_fields = ["frame_seen", "frame_accepted", "abort_cause", "flagged_pixel",
                           "cal_error", "cand_overflow", "ion_overflow", "record_written",
                           "record_overflow", "write_error", "event_dropped", "ion_lost",
                           "reorder", "order_acquired", "state_dropped", "rot_coasted",
                           "rot_rejected", "rot_lost"]

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        dut.ring_head.value = 0
        self.set_rotation(0, 0)
        Clock(dut.clk, CLK_NS, unit="ns").start()
        self.levels = LevelResponder(dut, self.rng)
        cocotb.start_soon(self.levels.run())
        await FallingEdge(dut.clk)
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
                     "capture", "frame_active", "frame_held", "checks_paused", "level_ack",
                     "level_data"):
            getattr(dut, name).value = 0
        self.drive_inc({})

    def drive_inc(self, fields):
        for name in self.inc_fields:
            getattr(self.dut, "inc_" + name).value = fields.get(name, 0)

    async def cycle(self, inc=None, capture=False):
        """One idle bus cycle with optional increments and capture."""
        inc = inc or {}
        self.drive_inc(inc)
        self.dut.capture.value = int(capture)
        self.model.increment(inc)
        if capture:
            self.model.capture()
        await FallingEdge(self.dut.clk)
        self.drive_inc({})
        self.dut.capture.value = 0
        self.check_outputs()

    async def transfer(self, addr, write, data=0, strb=0xF, inc=None, capture=False):
        """One APB transfer, setup then access, from a falling edge to a falling edge.
        inc and capture are driven in the access cycle. Returns (pslverr, prdata)."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = addr
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strb if write else 0
        dut.pprot.value = self.rng.randrange(8)
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        inc = inc or {}
        self.drive_inc(inc)
        dut.capture.value = int(capture)
        await Timer(1, unit="ns")
        ready, err, rdata = int(dut.pready.value), int(dut.pslverr.value), int(dut.prdata.value)
        assert ready == 1, f"no pready in the access phase at {addr:#x}"
        if write:
            exp_err = self.model.write(addr, data, strb, capture)
            self.model.increment(inc)
            assert err == exp_err, f"write {data:#x} to {addr:#x}: pslverr {err}, expected {exp_err}"
        else:
            self.model.accepting = inc.get("frame_accepted", 0)
            exp_err, exp_data = self.model.read(addr)
            self.model.accepting = 0
            if capture:
                self.model.capture()
            self.model.increment(inc)
            assert err == exp_err, f"read of {addr:#x}: pslverr {err}, expected {exp_err}"
            if not err:
                assert rdata == exp_data, f"read of {addr:#x}: {rdata:#x}, expected {exp_data:#x}"
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        self.drive_inc({})
        dut.capture.value = 0
        self.check_outputs()
        return err, rdata

    def set_frame(self, active=0, held=0):
        """Ingest state seen by STATUS and the ring refusal from the next cycle."""
        self.dut.frame_active.value = active
        self.dut.frame_held.value = held
        self.model.frame_active = active
        self.model.frame_held = held

    def set_rotation(self, angle, rate):
        """Drive theta and omega from the track table, seen by the next read."""
        self.dut.rot_angle.value = angle & 0xFFFFFF
        self.dut.rot_rate.value = rate & 0xFFFFFF
        self.model.rot_angle = angle
        self.model.rot_rate = rate

    async def write(self, name_or_addr, data, **kw):
        addr = R[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        return (await self.transfer(addr, True, data, **kw))[0]

    async def read(self, name_or_addr, **kw):
        addr = R[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        return await self.transfer(addr, False, **kw)

    def check_outputs(self):
        """Every output port against the model, after a falling edge."""
        dut, m = self.dut, self.model
        v, a = m.values, m.active
        assert int(dut.irq.value) == m.irq(), f"irq {int(dut.irq.value)}, model {m.irq()}"
        assert int(dut.enable.value) == m.enable
        assert int(dut.commit_pending.value) == m.pending
        assert int(dut.cfg_tmpl_set.value) == m.tmpl_set
        cfg = {
            "cfg_mode": field(a["SH_MODE"], 0, 2),
            "cfg_ion_count": field(a["SH_MODE"], 8, 7),
            "cfg_species_count": field(a["SH_MODE"], 16, 3),
            "cfg_fit_iters": field(a["SH_MODE"], 24, 3),
            "cfg_tmpl_size": a["SH_TMPL"],
            "cfg_psf_width": a["SH_PSF"],
            "cfg_win_x0": field(a["SH_WIN_ORIGIN"], 0, 16),
            "cfg_win_y0": field(a["SH_WIN_ORIGIN"], 16, 16),
            "cfg_win_width": field(a["SH_WIN_SIZE"], 0, 10),
            "cfg_win_height": field(a["SH_WIN_SIZE"], 16, 8),
            "cfg_rot_center_x": a["SH_ROT_CENTER_X"],
            "cfg_rot_center_y": a["SH_ROT_CENTER_Y"],
            "cfg_rot_step": a["SH_ROT_STEP"],
            "live_cal_enable": v["CAL_CTRL"],
            "live_cal_offset": v["CAL_OFFSET"],
            "live_cal_gain": v["CAL_GAIN"],
            "live_box_width": v["DET_BOX"],
            "live_gauss_tap": v["DET_TAPS"],
            "live_det_threshold": v["DET_THRESHOLD"],
            "live_match_threshold": v["MATCH_THRESHOLD"],
            "live_track_alpha": field(v["TRACK_GAIN"], 0, 8),
            "live_track_beta": field(v["TRACK_GAIN"], 8, 8),
            "live_coast_limit": v["TRACK_COAST"],
            "live_skip_site_cost": field(v["ASSIGN_SKIP"], 0, 16),
            "live_skip_ion_cost": field(v["ASSIGN_SKIP"], 16, 16),
            "live_acquire_margin": field(v["ACQUIRE"], 0, 16),
            "live_acquire_frames": field(v["ACQUIRE"], 16, 4),
            "live_reorder_margin": field(v["REORDER"], 0, 16),
            "live_reorder_frames": field(v["REORDER"], 16, 4),
            "live_converge_threshold": v["FIT_CONVERGE"],
            "ring_base": v["RING_BASE"],
            "ring_slots": v["RING_SLOTS"],
            "ring_tail": v["RING_TAIL"],
            "live_state_enable": v["STATE_ENABLE"],
            "live_state_aperture": v["STATE_APERTURE"],
            "live_state_weight": v["STATE_WEIGHT"],
            "live_state_rate": v["STATE_RATE"],
            "live_state_dark": sum(v[f"STATE_DARK{n}"] << (20 * n) for n in range(NUM_SPECIES)),
            "live_state_bright": sum(v[f"STATE_BRIGHT{n}"] << (20 * n)
                                     for n in range(NUM_SPECIES)),
            "live_state_band_low": sum(field(v[f"STATE_BAND{n}"], 0, 16) << (16 * n)
                                       for n in range(NUM_SPECIES)),
            "live_state_band_high": sum(field(v[f"STATE_BAND{n}"], 16, 16) << (16 * n)
                                        for n in range(NUM_SPECIES)),
            "live_motion_rounds": field(v["MOTION_CTRL"], 0, 2),
            "live_motion_enable": field(v["MOTION_CTRL"], 8, 4),
            "live_motion_base": sum(v[f"MOTION_BASE{n}"] << (16 * n) for n in range(NUM_SPECIES)),
            "live_motion_converge": v["MOTION_CONVERGE"],
            "live_motion_rate": sum(field(v["MOTION_RATE"], 4 * n, 3) << (3 * n)
                                    for n in range(NUM_SPECIES)),
            "live_motion_limit": sum(v[f"MOTION_LIMIT{n}"] << (15 * n) for n in range(NUM_SPECIES)),
            "live_rot_gain": v["ROT_GAIN"],
            "live_rot_min_tracks": v["ROT_MIN"],
            "live_rot_limit": v["ROT_LIMIT"],
            "live_rot_residual": v["ROT_RESIDUAL"],
            "live_rot_coast": v["ROT_COAST"],
        }
        for name, exp in cfg.items():
            got = int(getattr(dut, name).value)
            assert got == exp, f"{name} {got:#x}, expected {exp:#x}"
        gates = int(dut.gate.value)
        for n in range(NUM_GATES):
            assert field(gates, 16 * n, 16) == m.gates[n], f"gate {n}"


class LevelResponder:
    """The discriminator side of the level window: answers a held request after a
    random delay with one cycle of ack, from a table of its own."""

    def __init__(self, dut, rng, max_delay=4):
        self.dut = dut
        self.rng = rng
        self.max_delay = max_delay
        self.table = {}
        self.requests = []
        self.answered = []

    def word(self, track, word):
        key = (track, word)
        if key not in self.table:
            self.table[key] = self.rng.getrandbits(32)
        return self.table[key]

    async def run(self):
        dut = self.dut
        waiting = None
        while True:
            await FallingEdge(dut.clk)
            dut.level_ack.value = 0
            if not int(dut.rst_n.value):
                waiting = None
                assert int(dut.level_req.value) == 0, "level request in reset"
                continue
            if not int(dut.level_req.value):
                assert waiting is None, "level request dropped before its ack"
                continue
            address = int(dut.level_addr.value)
            if waiting is None:
                waiting = [address, self.rng.randint(0, self.max_delay)]
                self.requests.append(address)
            assert address == waiting[0], f"level address moved from {waiting[0]:#x} to {address:#x}"
            if waiting[1] == 0:
                track, word = address >> 2, address & 3
                dut.level_ack.value = 1
                dut.level_data.value = self.word(track, word)
                self.answered.append(address)
                waiting = None
            else:
                waiting[1] -= 1
