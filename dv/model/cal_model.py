# Calibration maps and bad pixels

from dataclasses import dataclass, field

import numpy as np

MASK32 = 0xFFFFFFFF
WORD_BYTES = 8
LOOK_AHEAD = 8


@dataclass
class CalSetup:
    offset_base: int
    gain_base: int
    stride: int
    bad_base: int
    bad_count: int
    x0: int
    y0: int
    width: int
    height: int
    offset: int
    gain: int


def convert_pixels(raw, offset, gain):
    """Stored codes (int64) of raw pixels, each with its own offset and gain."""
    raw = np.asarray(raw, dtype=np.int64) & 0xFFFF
    offset = np.asarray(offset, dtype=np.int64) & 0xFFFF
    gain = np.asarray(gain, dtype=np.int64) & 0xFFFF
    q = ((raw - offset) * gain + 128) >> 8
    code = np.where(q < -32767, -32768, q)
    return np.where((raw == 0xFFFF) | (q > 32766), 32767, code)


def map_value_address(base, stride, sensor_x, sensor_y):
    return (base + sensor_y * stride + 2 * sensor_x) & MASK32


def row_map_words(base, setup, row):
    """Word addresses one map reads for a frame row, in order."""
    first = map_value_address(base, setup.stride, setup.x0, setup.y0 + row) & ~(WORD_BYTES - 1)
    count = (setup.x0 % 4 + setup.width + 3) // 4
    return [(first + WORD_BYTES * k) & MASK32 for k in range(count)]


def list_words(setup):
    return [(setup.bad_base + WORD_BYTES * k) & MASK32 for k in range((setup.bad_count + 1) // 2)]


def burst_split(addresses):
    """Word addresses grouped into the bursts of the chapter: ascending, cut at 128-byte boundaries."""
    bursts = []
    for addr in addresses:
        if bursts and addr % 128 != 0 and addr == bursts[-1][-1] + WORD_BYTES:
            bursts[-1].append(addr)
        else:
            bursts.append([addr])
    return bursts


def _read_fails(memory, addr):
    check = getattr(memory, "read_fails", None)
    return bool(check(addr)) if check else False


def _map_row(memory, base, setup, row):
    """The 16-bit map values of a frame row."""
    values = np.zeros(setup.width, dtype=np.int64)
    for x in range(setup.width):
        addr = map_value_address(base, setup.stride, setup.x0 + x, setup.y0 + row)
        word = memory.read_word(addr & ~(WORD_BYTES - 1))
        values[x] = word >> (16 * ((addr >> 1) & 3)) & 0xFFFF
    return values


def gather_list(memory, setup):
    """Bad columns per frame row and the frame rows that met a failed list word.

    Entries are taken in list order. An entry whose row is below the highest
    row taken before it is ignored, and a failed word loses both its entries
    and is charged to the row in which gathering reaches it."""
    bad = {}
    error_rows = set()
    highest = None
    for word_index, addr in enumerate(list_words(setup)):
        if _read_fails(memory, addr):
            reached = max(0, (highest or 0) - setup.y0)
            if reached < setup.height:
                error_rows.add(reached)
            continue
        word = memory.read_word(addr)
        for half in range(2):
            entry_index = 2 * word_index + half
            if entry_index >= setup.bad_count:
                break
            entry = word >> (32 * half) & MASK32
            column, row = entry & 0xFFFF, entry >> 16
            if highest is not None and row < highest:
                continue
            highest = row
            x, y = column - setup.x0, row - setup.y0
            if 0 <= x < setup.width and 0 <= y < setup.height:
                bad.setdefault(y, set()).add(x)
    return bad, error_rows


def replace_row(codes, bad_columns, end=None):
    """A row of codes after bad-pixel replacement.

    end limits the pixels seen to the right, for a row cut short by an abort."""
    codes = [int(value) for value in codes]
    end = len(codes) if end is None else end
    out = list(codes)
    left = None
    for x in range(end):
        if x not in bad_columns:
            left = codes[x]
            continue
        right = None
        for step in range(1, LOOK_AHEAD + 1):
            if x + step < end and x + step not in bad_columns:
                right = codes[x + step]
                break
        if left is not None and right is not None:
            out[x] = (left + right + 1) >> 1
        elif left is not None:
            out[x] = left
        elif right is not None:
            out[x] = right
    return out


@dataclass
class CalFrame:
    """Calibration of one frame started with MAP_ENABLE set."""

    setup: CalSetup
    memory: object
    bad: dict = field(default_factory=dict)
    error_rows: set = field(default_factory=set)

    def __post_init__(self):
        setup = self.setup
        if setup.bad_count:
            self.bad, self.error_rows = gather_list(self.memory, setup)
        for row in range(setup.height):
            for base in (setup.offset_base, setup.gain_base):
                if any(_read_fails(self.memory, addr) for addr in row_map_words(base, setup, row)):
                    self.error_rows.add(row)
        self.error_rows = set(sorted(self.error_rows))
        self._maps = {}

    def maps(self, row):
        if row not in self._maps:
            self._maps[row] = (_map_row(self.memory, self.setup.offset_base, self.setup, row),
                               _map_row(self.memory, self.setup.gain_base, self.setup, row))
        return self._maps[row]

    def row_codes(self, raw_row, row, end=None):
        setup = self.setup
        if row in self.error_rows:
            return [int(v) for v in convert_pixels(raw_row, setup.offset, setup.gain)]
        offsets, gains = self.maps(row)
        codes = convert_pixels(raw_row, offsets, gains)
        if row in self.bad:
            return replace_row(codes, self.bad[row], end)
        return [int(v) for v in codes]

    def codes(self, raw, written=None):
        """Codes of the frame (H x W) or of its first written pixels in raster order."""
        raw = np.asarray(raw, dtype=np.int64)
        height, width = raw.shape
        total = height * width if written is None else written
        out = []
        for row in range(height):
            start = row * width
            if start >= total:
                break
            end = min(width, total - start)
            out.extend(self.row_codes(raw[row], row, end)[:end])
        codes = np.array(out, dtype=np.int64)
        return codes.reshape(height, width) if written is None else codes


def prepare(live, active, memory):
    """The calibration of a frame starting now, or None without maps.

    live and active hold register values by address, as in PxtModel."""
    import pxt_model as regs

    addresses = {name: getattr(regs, name) for name in (
        "CAL_CTRL", "CAL_OFFSET", "CAL_GAIN", "CAL_OFFSET_BASE", "CAL_GAIN_BASE", "CAL_STRIDE",
        "CAL_BAD_BASE", "CAL_BAD_COUNT", "SH_WIN_ORIGIN", "SH_WIN_SIZE")}
    if not live[addresses["CAL_CTRL"]] & 1:
        return None
    if memory is None:
        raise AssertionError("MAP_ENABLE set, but the model was given no host memory (cal_memory)")
    origin = active[addresses["SH_WIN_ORIGIN"]]
    size = active[addresses["SH_WIN_SIZE"]]
    setup = CalSetup(
        offset_base=live[addresses["CAL_OFFSET_BASE"]],
        gain_base=live[addresses["CAL_GAIN_BASE"]],
        stride=live[addresses["CAL_STRIDE"]],
        bad_base=live[addresses["CAL_BAD_BASE"]],
        bad_count=live[addresses["CAL_BAD_COUNT"]],
        x0=origin & 0xFFFF,
        y0=origin >> 16 & 0xFFFF,
        width=size & 0x3FF,
        height=size >> 16 & 0xFF,
        offset=live[addresses["CAL_OFFSET"]],
        gain=live[addresses["CAL_GAIN"]],
    )
    return CalFrame(setup, memory)


class SparseMemory:
    """Host memory for the model alone: 64-bit words by address and failing word addresses."""

    def __init__(self):
        self.words = {}
        self.failing = set()

    def write_word(self, addr, value):
        self.words[addr & ~7] = value & ((1 << 64) - 1)

    def read_word(self, addr):
        return self.words.get(addr & ~7, 0)

    def read_fails(self, addr):
        return (addr & ~7) in self.failing


def write_map(memory, base, stride, values, sensor_x=0, sensor_y=0):
    """Store a map (rows x columns of 16-bit values) with its top-left value at (sensor_x, sensor_y)."""
    values = np.asarray(values, dtype=np.int64)
    words = {}
    for y in range(values.shape[0]):
        for x in range(values.shape[1]):
            addr = map_value_address(base, stride, sensor_x + x, sensor_y + y)
            word_addr = addr & ~7
            if word_addr not in words:
                words[word_addr] = memory.read_word(word_addr)
            shift = 16 * ((addr >> 1) & 3)
            words[word_addr] = words[word_addr] & ~(0xFFFF << shift) | (int(values[y, x]) & 0xFFFF) << shift
    for addr, word in words.items():
        memory.write_word(addr, word)


def write_list(memory, base, entries):
    """Store a bad-pixel list of (sensor_x, sensor_y) entries; returns CAL_BAD_COUNT."""
    for index in range(0, len(entries), 2):
        word = 0
        for half, (x, y) in enumerate(entries[index:index + 2]):
            word |= ((y & 0xFFFF) << 16 | (x & 0xFFFF)) << (32 * half)
        memory.write_word((base + 4 * index) & MASK32, word)
    return len(entries)
