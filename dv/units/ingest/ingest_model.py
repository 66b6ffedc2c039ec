"""Reference model of ingest, written from the Ingest and calibration and
Interface specification chapters.

The model works on the sequence of pixels taken from the stream, not on
cycles: each taken pixel goes to beat() with the enable, offset and gain
that were driven in the cycle it was taken. It predicts the frame store
write stream (pixels and aborts in order), the frame contexts, the error
events and the counter totals.
"""

import numpy as np

ERR_SHORT_LINE = 0
ERR_LONG_LINE = 1
ERR_MISSING_START = 2
ERR_SOF_MID_LINE = 3
ERR_LINE_COUNT = 4
ERR_NAMES = ["short line", "long line", "missing start", "start in mid-line", "line count"]
NUM_CAUSES = 5

SAT_HIGH = 0x7FFF
SAT_LOW = 0x8000

# pxt_cfg_t fields, most significant first, with their widths
CFG_FIELDS = [
    ("mode", 2),
    ("ion_count", 7),
    ("species_count", 3),
    ("tmpl_size", 16),
    ("psf_width", 32),
    ("fit_iters", 3),
    ("win_x0", 16),
    ("win_y0", 16),
    ("win_width", 10),
    ("win_height", 8),
    ("tmpl_set", 1),
    ("rot_center_x", 24),
    ("rot_center_y", 24),
    ("rot_step", 24),
]
CFG_BITS = sum(w for _, w in CFG_FIELDS)


def pack_cfg(fields):
    value = 0
    for name, width in CFG_FIELDS:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


def unpack_cfg(value):
    fields = {}
    for name, width in reversed(CFG_FIELDS):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def random_cfg(rng, width, height):
    """A configuration with the given window and random other fields."""
    fields = {name: rng.getrandbits(w) for name, w in CFG_FIELDS}
    fields["win_width"] = width
    fields["win_height"] = height
    return pack_cfg(fields)


def convert(raw, offset, gain):
    """Calibrated Q12.4 codes of raw pixels (arrays or scalars), as 16-bit
    unsigned patterns."""
    raw = np.asarray(raw, dtype=np.int64)
    diff = raw - np.int64(offset)
    prod = diff * np.int64(gain)
    level = (prod + 128) >> 8
    code = np.where(level < -32767, SAT_LOW, level & 0xFFFF)
    code = np.where((raw == 0xFFFF) | (level > 32766), SAT_HIGH, code)
    return code.astype(np.int64)


class IngestModel:
    def __init__(self, cfg):
        self.active = cfg
        self.pending = None
        self.state = "idle"
        self.frame_next = 0
        self.frame_cur = None
        self.starts = 0
        self.x = 0
        self.y = 0
        self.width = 0
        self.height = 0
        self.offset = 0
        self.gain = 0
        self.writes = []
        self.ctx = []
        self.errors = []
        self.counts = {"seen": 0, "accepted": 0, "flagged": 0, "causes": [0] * NUM_CAUSES}
        self.commits = 0
        self.captures = 0
        self.captures_at_abort = 0

    # Registers
    def commit(self, cfg):
        assert self.pending is None, "test issues a commit only after the last one was captured"
        self.pending = cfg
        self.commits += 1

    def _capture(self):
        if self.pending is not None:
            self.active = self.pending
            self.pending = None
            self.captures += 1

    def in_frame(self):
        return self.state == "frame"

    # Events
    def _error(self, cause, frame):
        self.errors.append((cause, frame))
        self.counts["causes"][cause] += 1

    def _abort(self, cause):
        self.writes.append(("A",))
        self._error(cause, self.frame_cur)
        self.state = "idle"

    def _write(self, sof, eol, eof, x, y, raw):
        code = int(convert(raw, self.offset, self.gain))
        if code in (SAT_HIGH, SAT_LOW):
            self.counts["flagged"] += 1
        self.writes.append(("W", sof, eol, eof, x, y, code))

    def _start(self, raw, tlast, offset, gain):
        fields = unpack_cfg(self.active)
        self.width = fields["win_width"]
        self.height = fields["win_height"]
        self.offset = offset
        self.gain = gain
        self.frame_cur = self.frame_next
        self.frame_next = (self.frame_next + 1) & 0xFFFFFFFF
        self.ctx.append((self.frame_cur, self.starts % 2, self.active))
        self.starts += 1
        self.counts["seen"] += 1
        self._write(1, 0, 0, 0, 0, raw)
        if tlast:
            self._abort(ERR_SHORT_LINE)
            self.state = "drop"
        else:
            self.state = "frame"
            self.x = 1
            self.y = 0

    # One pixel taken from the stream
    def beat(self, raw, tuser, tlast, enable, offset, gain):
        if self.state != "frame":
            self._capture()
        if tuser:
            if self.state == "frame":
                self._abort(ERR_LINE_COUNT if self.x == 0 else ERR_SOF_MID_LINE)
                if self.pending is not None and enable:
                    self.captures_at_abort += 1
                self._capture()
            if not enable:
                self.state = "drop"
                return
            self._start(raw, tlast, offset, gain)
            return
        if self.state == "frame":
            line_end = self.x == self.width - 1
            if bool(tlast) != line_end:
                self._abort(ERR_LONG_LINE if line_end else ERR_SHORT_LINE)
                self.state = "drop"
                return
            frame_end = line_end and self.y == self.height - 1
            self._write(0, int(line_end), int(frame_end), self.x, self.y, raw)
            if frame_end:
                self.counts["accepted"] += 1
                self.state = "idle"
            elif line_end:
                self.x = 0
                self.y += 1
            else:
                self.x += 1
        elif self.state == "idle":
            if enable:
                self._error(ERR_MISSING_START, self.frame_next)
            self.state = "drop"

    def settle(self):
        """The stream has stopped: a pending commit is captured at once
        unless a frame is in progress."""
        if self.state != "frame":
            self._capture()


# Stream builders: lists of (raw, tuser, tlast)
def frame_beats(rng, width, height, raw=None):
    """A well-formed frame; raw values random with the extremes mixed in."""
    if raw is None:
        raw = random_raw(rng, width * height)
    beats = []
    for y in range(height):
        for x in range(width):
            beats.append((int(raw[y * width + x]), int(x == 0 and y == 0), int(x == width - 1)))
    return beats


def random_raw(rng, count):
    special = [0, 1, 0x7FFF, 0x8000, 0xFFFE, 0xFFFF]
    out = []
    for _ in range(count):
        if rng.random() < 0.1:
            out.append(rng.choice(special))
        else:
            out.append(rng.getrandbits(16))
    return out


def malformed_beats(rng, kind, width, height):
    """A frame broken in the way named by kind, followed by nothing."""
    beats = frame_beats(rng, width, height)
    if kind == "good":
        return beats
    if kind == "short_line":
        y = rng.randrange(height)
        x = rng.randrange(0 if y else 1, width - 1)
        # The line ends early, the camera carries on with the next line
        cut = y * width + x
        raw, tuser, _ = beats[cut]
        return beats[:cut] + [(raw, tuser, 1)] + beats[(y + 1) * width:]
    if kind == "long_line":
        y = rng.randrange(height)
        end = y * width + width - 1
        raw, tuser, _ = beats[end]
        extra = [(rng.getrandbits(16), 0, 0) for _ in range(rng.randrange(0, 4))]
        return beats[:end] + [(raw, tuser, 0)] + extra + [(rng.getrandbits(16), 0, 1)] + \
            beats[end + 1:]
    if kind == "missing_start":
        raw, _, tlast = beats[0]
        return [(raw, 0, tlast)] + beats[1:]
    if kind == "sof_mid_line":
        y = rng.randrange(height)
        x = rng.randrange(1, width)
        return beats[:y * width + x]
    if kind == "line_count":
        y = rng.randrange(1, height)
        return beats[:y * width]
    if kind == "extra_lines":
        lines = rng.randrange(1, 3)
        return beats + [(rng.getrandbits(16), 0, int(x == width - 1))
                        for _ in range(lines) for x in range(width)]
    if kind == "sof_tlast":
        raw, _, _ = beats[0]
        return [(raw, 1, 1)] + beats[1:]
    raise ValueError(kind)


MALFORMED_KINDS = ["short_line", "long_line", "missing_start", "sof_mid_line", "line_count",
                   "extra_lines", "sof_tlast"]
