"""Reference model of the frame store rules, kept per cycle by the testbench."""

import numpy as np

SEG_PIXELS = 32
NUM_BANKS = 2
READERS = ("det", "match", "state")  # in priority order


class Frame:
    """One frame: its pixels and what the testbench has sent or seen for it."""

    def __init__(self, index, width, height, data):
        self.index = index
        self.width = width
        self.height = height
        self.data = data
        self.bank = None
        self.sof_cycle = None
        self.eol_cycles = []
        self.eof_cycle = None
        self.abort_cycle = None
        self.released = {name: None for name in READERS}
        self.free_cycle = None

    def __repr__(self):
        return f"frame {self.index} ({self.width}x{self.height}, bank {self.bank})"

    def aborted_before(self, cycle):
        return self.abort_cycle is not None and self.abort_cycle < cycle

    def row_sent_before(self, row, cycle):
        return row < len(self.eol_cycles) and self.eol_cycles[row] < cycle

    def rows_sent_by(self, cycle):
        return sum(1 for c in self.eol_cycles if c <= cycle)

    def row_inside(self, row):
        return 0 <= row < self.height


class StoreModel:
    """Bank allocation, watermark and response rules of the frame store."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.next_bank = 0
        self.banks = [None] * NUM_BANKS
        self.writing = None

    # Allocation and release
    def allocate(self, frame, cycle):
        bank = self.next_bank
        assert self.banks[bank] is None, f"bank {bank} allocated while busy"
        frame.bank = bank
        frame.sof_cycle = cycle
        self.banks[bank] = frame
        self.next_bank = (bank + 1) % NUM_BANKS
        self.writing = frame
        return bank

    def abort(self, cycle):
        frame = self.writing
        if frame is None or frame.eof_cycle is not None or frame.abort_cycle is not None:
            return None
        frame.abort_cycle = cycle
        self.writing = None
        return frame

    def release(self, who, bank, cycle):
        frame = self.banks[bank]
        assert frame is not None, f"{who} released free bank {bank}"
        assert frame.released[who] is None, f"{who} released bank {bank} twice"
        frame.released[who] = cycle
        if all(frame.released[name] is not None for name in READERS):
            frame.free_cycle = cycle
            self.banks[bank] = None

    def busy(self, bank):
        return self.banks[bank] is not None

    # Reads
    @staticmethod
    def needs_data(frame, row, cycle):
        """A read that returns pixels, so it waits for the row and for the bank."""
        return frame.row_inside(row) and not frame.aborted_before(cycle)

    @staticmethod
    def response(frame, row, x, cycle):
        """Expected (aborted, pix_valid, pix) of a read accepted in cycle."""
        pix = [0] * SEG_PIXELS
        if frame.aborted_before(cycle):
            return (1, 0, pix)
        valid = 0
        if frame.row_inside(row):
            for lane in range(SEG_PIXELS):
                column = x + lane
                if 0 <= column < frame.width:
                    valid |= 1 << lane
                    pix[lane] = int(frame.data[row, column])
        return (0, valid, pix)


def random_frame(rng, index, width, height):
    data = rng.integers(0, 1 << 16, size=(height, width), dtype=np.uint16)
    return Frame(index, width, height, data)
