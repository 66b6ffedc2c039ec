"""Monitor of the fitted-ion stream between the fitter and the track table"""

from .signals import Port

# Packed layouts, most significant field first, as in pxt_pkg
CFG_FIELDS = (
    ("mode", 2),
    ("ion_count", 7),
    ("species_count", 3),
    ("tmpl_size", (4, 4)),
    ("psf_width", (4, 8)),
    ("fit_iters", 3),
    ("win_x0", 16),
    ("win_y0", 16),
    ("win_width", 10),
    ("win_height", 8),
    ("tmpl_set", 1),
    ("rot_center_x", 24),
    ("rot_center_y", 24),
    ("rot_step", 24),
)
STATUS_FIELDS = (
    ("crowded", 1),
    ("tracks_cleared", 1),
    ("ion_overflow", 1),
    ("cand_overflow", 1),
    ("cal_error", 1),
    ("aborted", 1),
)
CTX_FIELDS = (
    ("frame_num", 32),
    ("bank", 1),
    ("cfg", CFG_FIELDS),
    ("status", STATUS_FIELDS),
)
FLAG_FIELDS = (
    ("unfitted", 1),
    ("converged", 1),
    ("clipped", 1),
    ("crowded", 1),
)
MOTION_FIELDS = (
    ("vx", 14),
    ("vy", 14),
    ("estimated", 1),
    ("converged", 1),
    ("clipped", 1),
    ("singular", 1),
    ("saturated", 1),
)
ION_FIELDS = (
    ("x", 18),
    ("y", 18),
    ("species", 2),
    ("best_score", 16),
    ("margin", 16),
    ("scores", (4, 16)),
    ("flags", FLAG_FIELDS),
    ("motion", MOTION_FIELDS),
)
ION_BEAT_FIELDS = (
    ("kind", 2),
    ("ctx", CTX_FIELDS),
    ("ion", ION_FIELDS),
)
BEAT_SOF, BEAT_ITEM, BEAT_EOF = 0, 1, 2


def field_width(spec):
    if isinstance(spec, int):
        return spec
    if isinstance(spec, tuple) and len(spec) == 2 and all(isinstance(item, int) for item in spec):
        return spec[0] * spec[1]
    return sum(field_width(width) for _, width in spec)


def unpack(value, fields):
    """A packed struct value as a dict; packed arrays become lists, element 0 lowest."""
    out = {}
    position = field_width(fields)
    for name, spec in fields:
        width = field_width(spec)
        position -= width
        bits = (value >> position) & ((1 << width) - 1)
        if isinstance(spec, int):
            out[name] = bits
        elif len(spec) == 2 and all(isinstance(item, int) for item in spec):
            count, element = spec
            out[name] = [(bits >> (element * k)) & ((1 << element) - 1) for k in range(count)]
        else:
            out[name] = unpack(bits, spec)
    return out


ION_BEAT_WIDTH = field_width(ION_BEAT_FIELDS)


class IonFrame:
    def __init__(self, frame_num, ctx):
        self.frame_num = frame_num
        self.ctx = ctx
        self.ions = []
        self.status = None
        self.complete = False
        self.cycle = None
        self.start_cycle = None
        self.first_ion_cycle = None


class IonMonitor:
    """Collects every frame on fit_track_* from its SOF to its EOF beat.

    Frames are kept by frame number. An aborted frame is kept too, so that a
    test can see that it carried no ions."""

    def __init__(self, dut, checker):
        self.checker = checker
        self.valid = Port(dut, "fit_track_valid")
        self.ready = Port(dut, "fit_track_ready")
        self.beat = Port(dut, "fit_track_beat")
        width = len(self.beat.handle)
        if width != ION_BEAT_WIDTH:
            raise AssertionError(f"fit_track_beat is {width} bits, the ion beat layout has {ION_BEAT_WIDTH}")
        self.frames = {}
        self.order = []
        self.current = None

    def idle(self):
        pass

    def drive(self, cycle):
        pass

    def reset_state(self):
        self.current = None

    def sample(self, cycle, in_reset):
        if in_reset:
            self.current = None
            return
        if self.valid.get() != 1 or self.ready.get() != 1:
            return
        value = self.beat.get()
        if value is None:
            self.checker.error(cycle, "fit_track_beat has unknown bits while valid")
            return
        beat = unpack(value, ION_BEAT_FIELDS)
        kind = beat["kind"]
        frame_num = beat["ctx"]["frame_num"]
        if kind == BEAT_SOF:
            if self.current is not None:
                self.checker.error(cycle, f"ion stream: SOF of frame {frame_num} inside frame {self.current.frame_num}")
            self.current = IonFrame(frame_num, beat["ctx"])
            self.current.start_cycle = cycle
            return
        if self.current is None:
            self.checker.error(cycle, f"ion stream: beat kind {kind} of frame {frame_num} outside a frame")
            return
        if frame_num != self.current.frame_num:
            self.checker.error(cycle, f"ion stream: frame {frame_num} beat inside frame {self.current.frame_num}")
        if kind == BEAT_ITEM:
            if not self.current.ions:
                self.current.first_ion_cycle = cycle
            self.current.ions.append(beat["ion"])
            return
        self.current.status = beat["ctx"]["status"]
        self.current.complete = True
        self.current.cycle = cycle
        self.frames[frame_num] = self.current
        self.order.append(frame_num)
        self.current = None

    def take(self, frame_num):
        """The complete frame frame_num, or None while it has not ended."""
        return self.frames.get(frame_num)
