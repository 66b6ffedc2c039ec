"""Calibration maps in host memory and a monitor of the frame store writes"""

import numpy as np

import cal_model
from env.regs import REGS
from env.signals import Port

OFFSET_BASE = 0x2000_0000
GAIN_BASE = 0x2008_0000
BAD_BASE = 0x2010_0000
STRIDE = 1024
SATURATED = 0xFFFF


class CalLayout:
    """Maps and list placed in host memory, and the registers that point at them."""

    def __init__(self, rng, rows, columns, offsets=(85, 115), gains=(0x0E00, 0x1200)):
        self.rows = rows
        self.columns = columns
        self.offsets = rng.integers(offsets[0], offsets[1] + 1, (rows, columns))
        self.gains = rng.integers(gains[0], gains[1] + 1, (rows, columns))
        self.entries = []

    def store(self, memory, entries=()):
        cal_model.write_map(memory, OFFSET_BASE, STRIDE, self.offsets)
        cal_model.write_map(memory, GAIN_BASE, STRIDE, self.gains)
        self.entries = list(entries)
        return cal_model.write_list(memory, BAD_BASE, self.entries)

    def registers(self):
        return (
            (REGS.CAL_OFFSET_BASE, OFFSET_BASE),
            (REGS.CAL_GAIN_BASE, GAIN_BASE),
            (REGS.CAL_STRIDE, STRIDE),
            (REGS.CAL_BAD_BASE, BAD_BASE),
            (REGS.CAL_BAD_COUNT, len(self.entries)),
        )


def edge_case_list(rng, x0, y0, width, height, scattered=12):
    """Bad pixels in sensor coordinates, sorted by row, with the chapter's corner cases.

    Adjacent pairs, both ends of a row, a run longer than the look-ahead in the
    middle and at the start of a row, a run at the end of a row, entries
    outside the window, a repeated entry and one whose row goes back."""
    entries = [(x0 + 3, y0 - 1)]
    entries += [(x0 + 20, y0 + 1), (x0 + 21, y0 + 1), (x0 + 100, y0 + 1), (x0 + 101, y0 + 1), (x0 + width, y0 + 1)]
    entries += [(x0, y0 + 2), (x0 + width - 1, y0 + 2), (x0 - 1, y0 + 2)]
    entries += [(x0 + x, y0 + 3) for x in range(30, 42)]
    entries += [(x0 + x, y0 + 4) for x in range(0, 10)]
    entries += [(x0 + width - 3, y0 + 5), (x0 + width - 2, y0 + 5), (x0 + width - 1, y0 + 5)]
    entries += [(x0 + 7, y0 + 4)]
    entries += [(x0 + 50, y0 + 6), (x0 + 60, y0 + 6), (x0 + 60, y0 + 6)]
    rows = sorted(rng.integers(7, height, scattered))
    entries += [(x0 + int(rng.integers(0, width)), y0 + int(row)) for row in rows]
    entries += [(x0 + 1, y0 + height)]
    return entries


def effective_bad(memory, x0, y0, width, height, count):
    """Window pixels that the list really marks, as {row: columns}."""
    setup = cal_model.CalSetup(OFFSET_BASE, GAIN_BASE, STRIDE, BAD_BASE, count, x0, y0, width, height, 0, 0)
    bad, _ = cal_model.gather_list(memory, setup)
    return bad


def mark_hot(images, bad, neighbours=((6, 49), (6, 51), (6, 59))):
    """Make every listed pixel hot, and a few good neighbours saturated, so that
    replacement shows in the flagged-pixel count and the detector."""
    for image in images:
        for row, columns in bad.items():
            for column in columns:
                image[row, column] = SATURATED
        for row, column in neighbours:
            if row < image.shape[0] and column < image.shape[1] and column not in bad.get(row, ()):
                image[row, column] = SATURATED
    return images


class StoreMonitor:
    """Every pixel ingest writes to the frame store, kept per frame until its eof pixel.

    The pixels of an aborted frame go to aborted. Completed frames are
    compared in order with the codes of the model's accepted frames."""

    def __init__(self, dut, checker):
        self.checker = checker
        try:
            self.valid = Port(dut, "ingest_store_wr_valid")
            self.write = Port(dut, "ingest_store_wr")
            self.abort = Port(dut, "ingest_store_abort")
        except AttributeError as error:
            raise AssertionError(f"frame store write port not found in pxt_top: {error}") from error
        self.frames = []
        self.aborted = []
        self.current = None
        self.compared = 0

    def idle(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle, in_reset):
        if in_reset:
            self.current = None
            return
        if self.abort.get() == 1:
            if self.current is not None:
                self.aborted.append(self.current)
            self.current = None
        if self.valid.get() != 1:
            return
        value = self.write.get()
        if value is None:
            self.checker.error(cycle, "ingest_store_wr has unknown bits while valid")
            return
        data = value & 0xFFFF
        y = value >> 16 & 0x7F
        x = value >> 23 & 0x1FF
        eof = value >> 32 & 1
        sof = value >> 34 & 1
        if sof:
            self.current = {}
        if self.current is None:
            self.checker.error(cycle, f"store write at ({x}, {y}) outside a frame")
            return
        if (y, x) in self.current:
            self.checker.error(cycle, f"pixel ({x}, {y}) written twice")
        self.current[(y, x)] = data
        if eof:
            self.frames.append(self.current)
            self.current = None

    def compare(self, tb, model, label="codes"):
        """Codes of every completed frame, bit for bit, against the model's frames."""
        model.flush(partial=True)
        log = model.frame_log
        count = min(len(self.frames), len(log)) - self.compared
        for index in range(self.compared, self.compared + count):
            seen = self.frames[index]
            entry = log[index]
            want = np.asarray(entry["codes"], dtype=np.int64) & 0xFFFF
            height, width = want.shape
            tb.checker.expect(len(seen) == height * width, tb.cycle,
                              f"{label}: frame {entry['frame_num']} has {len(seen)} pixels written, "
                              f"{height * width} expected")
            wrong = [(x, y, seen.get((y, x)), int(want[y, x])) for y in range(height) for x in range(width)
                     if seen.get((y, x)) != int(want[y, x])]
            for x, y, got, expect in wrong[:5]:
                tb.checker.error(tb.cycle, f"{label}: frame {entry['frame_num']} pixel ({x}, {y}) code "
                                           f"{got if got is None else hex(got)}, model {expect:#06x}")
            if wrong:
                tb.log.error("%s: frame %d has %d codes unlike the model", label, entry["frame_num"], len(wrong))
        self.compared += count
        tb.log.info("%s: %d frames compared pixel for pixel, %d written, %d in the model", label, count,
                    len(self.frames), len(log))
        return count

    def restart(self):
        """After a reset the model starts afresh."""
        self.frames = []
        self.aborted = []
        self.current = None
        self.compared = 0


def attach(tb):
    """Give the model the testbench memory and add the store monitor to the agents."""
    tb.model.cal_memory = tb.memory
    monitor = StoreMonitor(tb.dut, tb.checker)
    tb.agents = tb.agents + (monitor,)
    return monitor


async def enable_maps(tb, layout, entries=()):
    """Store maps and list, program their registers, then set MAP_ENABLE, while no frame is in flight."""
    count = layout.store(tb.memory, entries)
    for addr, value in layout.registers():
        await tb.write(addr, value, expect_error=False)
    tb.memory.reads_expected = True
    await tb.write(REGS.CAL_CTRL, REGS.CAL_CTRL_MAP_ENABLE, expect_error=False)
    tb.log.info("cycle %d: maps on, %d list entries", tb.cycle, count)
    return count


def log_reads(tb):
    memory = tb.memory
    beats = sum(length + 1 for _, _, length in memory.read_log)
    tb.log.info("%d read bursts, %d beats, at most %d outstanding", len(memory.read_log), beats,
                memory.most_reads_outstanding)


class FlightMonitor:
    """Frames in flight per template set, cycle by cycle, from the start and done pulses.

    A frame counts from the cycle of its start pulse to the cycle of its done
    pulse, both included."""

    def __init__(self, dut, checker):
        self.checker = checker
        try:
            self.start = Port(dut, "ingest_regs_frame_start")
            self.start_set = Port(dut, "ingest_regs_frame_set")
            self.done = Port(dut, "match_regs_frame_done")
            self.done_set = Port(dut, "match_regs_frame_set")
        except AttributeError as error:
            raise AssertionError(f"frame start or done pulse not found in pxt_top: {error}") from error
        self.flight = [0, 0]
        self.leaving = [0, 0]
        self.history = {}
        self.starts = []
        self.dones = []

    def idle(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle, in_reset):
        if in_reset:
            self.flight = [0, 0]
            self.leaving = [0, 0]
            return
        for flight_set in (0, 1):
            self.flight[flight_set] -= self.leaving[flight_set]
            self.leaving[flight_set] = 0
        if self.start.get() == 1:
            self.flight[self.start_set.get()] += 1
            self.starts.append((cycle, self.start_set.get()))
        if self.done.get() == 1:
            done_set = self.done_set.get()
            self.checker.expect(self.flight[done_set] > 0, cycle, f"frame done of set {done_set} with none in flight")
            self.leaving[done_set] += 1
            self.dones.append((cycle, done_set))
        self.history[cycle] = tuple(self.flight)

    def busy(self, cycle):
        """Sets with a frame in flight in the given cycle."""
        flight = self.history.get(cycle)
        if flight is None:
            raise AssertionError(f"no record of frames in flight for cycle {cycle}")
        return {flight_set for flight_set in (0, 1) if flight[flight_set]}


def attach_flight(tb):
    monitor = FlightMonitor(tb.dut, tb.checker)
    tb.agents = tb.agents + (monitor,)
    return monitor


def check_read_order(tb, setup, frames):
    """Map bursts in the chapter's order, offset then gain row by row, and list bursts inside the list.

    Reads past the last frame may prepare rows of a frame that never comes."""
    check = tb.checker
    rows = []
    for row in range(setup.height):
        rows += [(words[0], len(words)) for words in cal_model.burst_split(cal_model.row_map_words(OFFSET_BASE, setup, row))]
        rows += [(words[0], len(words)) for words in cal_model.burst_split(cal_model.row_map_words(GAIN_BASE, setup, row))]
    expected = rows * (frames + 1)
    list_end = BAD_BASE + 8 * ((setup.bad_count + 1) // 2)
    seen = []
    for cycle, addr, length in tb.memory.read_log:
        if BAD_BASE <= addr < BAD_BASE + 0x10_0000:
            check.expect(addr + 8 * (length + 1) <= list_end, cycle,
                         f"list burst at {addr:#x}, {length + 1} beats, past the list's end {list_end:#x}")
            continue
        seen.append((addr, length + 1))
    check.expect(len(seen) >= len(rows) * frames, tb.cycle,
                 f"{len(seen)} map bursts, at least {len(rows) * frames} expected for {frames} frames")
    for index, (got, want) in enumerate(zip(seen, expected)):
        if got != want:
            check.error(tb.cycle, f"map burst {index} (frame {index // len(rows)}) at {got[0]:#x} of {got[1]} beats, "
                                  f"expected {want[0]:#x} of {want[1]}")
            break
    tb.log.info("%d map bursts in order, %d per frame", len(seen), len(rows))
