"""Camera pixel stream: beat builders and the AXI4-Stream driver"""

import random
from collections import deque

from .signals import Port

MALFORMED_KINDS = (
    "short_line",
    "long_line",
    "missing_start",
    "sof_mid_line",
    "line_count",
    "extra_line",
)

# Error event cause and counter of each injected fault
CAUSE = {
    "short_line": 0,
    "long_line": 1,
    "missing_start": 2,
    "sof_mid_line": 3,
    "line_count": 4,
    "extra_line": 2,
}
COUNTER = {
    "short_line": "CNT_ABORT_SHORT_LINE",
    "long_line": "CNT_ABORT_LONG_LINE",
    "missing_start": "CNT_ABORT_MISSING_START",
    "sof_mid_line": "CNT_ABORT_SOF_MID_LINE",
    "line_count": "CNT_ABORT_LINE_COUNT",
    "extra_line": "CNT_ABORT_MISSING_START",
}


def frame_beats(frame):
    """One well-formed frame as (tdata, tuser, tlast) beats in raster order."""
    height, width = frame.shape
    beats = []
    for y in range(height):
        row = frame[y]
        for x in range(width):
            beats.append((int(row[x]), int(x == 0 and y == 0), int(x == width - 1)))
    return beats


def malformed_beats(frame, kind, rng):
    """A frame broken in one way, with where it breaks.

    sof_mid_line and line_count return only the frame up to the break; the
    next frame's own tuser pixel is the one that aborts it, so follow them
    with a whole frame. extra_line returns a whole frame and one more line
    without tuser."""
    height, width = frame.shape
    beats = frame_beats(frame)
    line = rng.randrange(0, height)
    if kind == "short_line":
        length = rng.randrange(1, width)
        start = line * width
        cut = beats[start : start + length]
        cut[-1] = (cut[-1][0], cut[-1][1], 1)
        beats = beats[:start] + cut + beats[start + width :]
        where = (line, length - 1)
    elif kind == "long_line":
        extra = rng.randrange(1, 4)
        start = line * width
        row = [(value, tuser, 0) for value, tuser, _ in beats[start : start + width]]
        row += [(int(frame[line, -1]), 0, 0)] * (extra - 1) + [(int(frame[line, -1]), 0, 1)]
        beats = beats[:start] + row + beats[start + width :]
        where = (line, width - 1)
    elif kind == "missing_start":
        first = beats[0]
        beats[0] = (first[0], 0, first[2])
        where = (0, 0)
    elif kind == "sof_mid_line":
        line = rng.randrange(0, height)
        column = rng.randrange(1, width)
        beats = beats[: line * width + column]
        where = (line, column)
    elif kind == "line_count":
        line = rng.randrange(1, height)
        beats = beats[: line * width]
        where = (line, 0)
    elif kind == "extra_line":
        beats = beats + [(int(v), 0, int(x == width - 1)) for x, v in enumerate(frame[-1])]
        where = (height, 0)
    else:
        raise ValueError(kind)
    return beats, where


class CameraDriver:
    """Drives s_axis_pix with random valid gaps and watches tready.

    Beats are queued and sent in order. A beat once offered is held until it
    is taken. Every taken beat is logged with its cycle, so the reference
    model gets exactly the stream the block took."""

    def __init__(self, dut, seed, gap_probability=0.0, max_gap=8):
        self.rng = random.Random(seed)
        self.seed = seed
        self.gap_probability = gap_probability
        self.max_gap = max_gap
        self.valid = Port(dut, "s_axis_pix_tvalid")
        self.ready = Port(dut, "s_axis_pix_tready")
        self.data = Port(dut, "s_axis_pix_tdata")
        self.user = Port(dut, "s_axis_pix_tuser")
        self.last = Port(dut, "s_axis_pix_tlast")
        self.queue = deque()
        self.taken = []
        self.taken_cycles = []
        self.offered = None
        self.gap_left = 0
        self.measure = False
        self.ready_low_cycles = 0
        self.ready_low_first = None
        self.idle_cycles = 0

    def send(self, beats):
        self.queue.extend(beats)

    def pending(self):
        return len(self.queue) + (self.offered is not None)

    def flush(self):
        """Drop every beat not yet taken (used around resets)."""
        self.queue.clear()
        self.offered = None
        self.valid.set(0)

    def idle(self):
        self.valid.force_set(0)
        self.data.force_set(0)
        self.user.force_set(0)
        self.last.force_set(0)

    def sample(self, cycle, in_reset):
        if self.offered is None and not self.measure:
            return
        ready = self.ready.get()
        if self.measure and not in_reset and ready != 1:
            self.ready_low_cycles += 1
            if self.ready_low_first is None:
                self.ready_low_first = cycle
        if self.offered is not None and ready == 1 and not in_reset:
            self.taken.append(self.offered)
            self.taken_cycles.append(cycle)
            self.offered = None

    def drive(self, cycle):
        if self.offered is None:
            if self.queue and self.gap_left == 0 and self.gap_probability > 0:
                if self.rng.random() < self.gap_probability:
                    self.gap_left = self.rng.randint(1, self.max_gap)
            if self.queue and self.gap_left == 0:
                self.offered = self.queue.popleft()
                tdata, tuser, tlast = self.offered
                self.valid.set(1)
                self.data.set(tdata)
                self.user.set(tuser)
                self.last.set(tlast)
            else:
                if self.gap_left:
                    self.gap_left -= 1
                self.valid.set(0)
