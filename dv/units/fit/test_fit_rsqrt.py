"""pxt_fit_rsqrt against the bit-exact reference"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import rsqrt_reference as ref
from fit_bench import PERIOD_NS, stimulus_seed

LATENCY = 5
SQUARE_MAX = (1 << ref.SQUARE_BITS) - 1


class RsqrtBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tag_bits = len(dut.in_tag)
        self.clear()
        self.compared = 0
        self.errors = []

    def clear(self):
        # Outputs read at a falling edge are what the next rising edge samples, so a result
        # is read LATENCY - 1 falling edges after its input was driven
        self.pipe = deque([None] * (LATENCY - 1))

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.in_square.value = 0
        dut.in_tag.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.dut._log.info("reset released, tag width %d", self.tag_bits)

    def compare(self, expected):
        """Compare the outputs of this cycle with the input sent LATENCY cycles ago."""
        dut = self.dut
        valid = int(dut.out_valid.value)
        if expected is None:
            if valid:
                self.errors.append("out_valid high without an input five cycles before")
            return
        square, tag = expected
        if not valid:
            self.errors.append(f"s = {square}: out_valid low five cycles after the input")
            return
        want = ref.rsqrt(square)
        got = ref.Rsqrt(int(dut.out_inv.value), int(dut.out_ratio.value),
                        dut.out_shift.value.to_signed())
        got_tag = int(dut.out_tag.value)
        if got != want or got_tag != tag:
            self.errors.append(f"s = {square} tag {tag}: expected {want} tag {tag}, "
                               f"got {got} tag {got_tag}")
        self.compared += 1

    async def cycle(self, square=None):
        """Drive one cycle, an input or a gap, and check the outputs due in it."""
        dut = self.dut
        if square is None:
            dut.in_valid.value = 0
            dut.in_square.value = self.rng.getrandbits(ref.SQUARE_BITS)
            dut.in_tag.value = self.rng.getrandbits(self.tag_bits)
            self.pipe.append(None)
        else:
            tag = self.rng.getrandbits(self.tag_bits)
            dut.in_valid.value = 1
            dut.in_square.value = square
            dut.in_tag.value = tag
            self.pipe.append((square, tag))
        await FallingEdge(dut.clk)
        self.compare(self.pipe.popleft())

    async def stream(self, squares, p_valid=1.0, label=""):
        for square in squares:
            while self.rng.random() >= p_valid:
                await self.cycle()
            await self.cycle(square)
        await self.drain()
        self.dut._log.info("%s: %d inputs at valid rate %.2f, %d results compared so far",
                           label, len(squares), p_valid, self.compared)

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.cycle()

    def report(self):
        for line in self.errors[:20]:
            self.dut._log.error(line)
        assert not self.errors, f"{len(self.errors)} mismatches in {self.compared} results"
        self.dut._log.info("%d results equal to the reference", self.compared)


def step_ends(exponent):
    """Lowest and highest input of every seed step j at exponent e >= 3."""
    squares = []
    span = 2 * exponent - 6
    for index in range(64, 256):
        low = index << span
        high = ((index + 1) << span) - 1
        for square in (low, high):
            if square <= SQUARE_MAX and ref.normalize(square)[0] == exponent:
                squares.append(square)
    return squares


def lift_edges():
    """Inputs on both sides of the two lift bounds at every exponent."""
    squares = []
    for exponent in range(3, 12):
        for mantissa in (ref.LIFT_TWO - 1, ref.LIFT_TWO, ref.LIFT_THREE - 1, ref.LIFT_THREE):
            square = (mantissa << (2 * exponent)) >> 16
            for near in (square - 1, square, square + 1):
                if 0 < near <= SQUARE_MAX:
                    squares.append(near)
    return squares


def exact_lift_edges():
    squares = []
    for exponent in range(8, 12):
        for mantissa in (ref.LIFT_TWO - 1, ref.LIFT_TWO, ref.LIFT_THREE - 1, ref.LIFT_THREE):
            if (mantissa << (2 * exponent)) >> 16 <= SQUARE_MAX:
                squares.append(ref.square_of(exponent, mantissa))
    return squares


def random_squares(rng, count):
    """Half uniform over the code range, half with a uniform bit length."""
    squares = []
    for n in range(count):
        if n % 2:
            squares.append(rng.randint(0, SQUARE_MAX))
        else:
            bits = rng.randint(1, ref.SQUARE_BITS)
            squares.append(rng.randint(1 << (bits - 1), (1 << bits) - 1))
    return squares


@cocotb.test()
async def test_known_points(dut):
    """Three points worked out by hand from the chapter, and the reference agreeing with them."""
    points = {24576: (53510, 174760), 36864: (43691, 233015), 16384: (65535, 131067)}
    for square, (inv, ratio) in points.items():
        result = ref.rsqrt(square)
        assert (result.inv, result.ratio) == (inv, ratio), f"reference at {square}: {result}"
    bench = RsqrtBench(dut, stimulus_seed(8301))
    await bench.start()
    seen = {}
    for square in points:
        bench.pipe.append((square, 0))
        dut.in_valid.value = 1
        dut.in_square.value = square
        dut.in_tag.value = 0
        await FallingEdge(dut.clk)
        bench.compare(bench.pipe.popleft())
    for _ in range(LATENCY):
        dut.in_valid.value = 0
        bench.pipe.append(None)
        await FallingEdge(dut.clk)
        expected = bench.pipe.popleft()
        if expected is not None:
            seen[expected[0]] = (int(dut.out_inv.value), int(dut.out_ratio.value))
        bench.compare(expected)
    for square, (inv, ratio) in points.items():
        dut._log.info("s = %d: out_inv %s, out_ratio %s, expected %d / %d", square,
                      *seen.get(square, ("none", "none")), inv, ratio)
    bench.report()


@cocotb.test()
async def test_exponents(dut):
    """Every input below 4096 (e = 0 to 5), every power of two and its neighbours, e = 4, 5 and 6 bounds, the top of the range."""
    bench = RsqrtBench(dut, stimulus_seed(8302))
    await bench.start()
    await bench.stream(list(range(4096)), label="s = 0 to 4095")

    powers = []
    for bit in range(ref.SQUARE_BITS):
        powers += [(1 << bit) - 1, 1 << bit, (1 << bit) + 1]
    await bench.stream([s for s in powers if s <= SQUARE_MAX], label="powers of two")

    bounds = []
    for exponent in (4, 5, 6, 7):
        first = 1 << (2 * exponent)
        bounds += [first - 2, first - 1, first, first + 1, 3 * first - 1, 3 * first,
                   4 * first - 1]
    top = [SQUARE_MAX - k for k in range(64)] + [1 << 22, (1 << 22) + 1, 3 << 21]
    await bench.stream(bounds + top, p_valid=0.6, label="exponent bounds and top")
    bench.report()


@cocotb.test()
async def test_seed_steps(dut):
    """Both ends of every seed step at every exponent from 3 to 11, and every mantissa index at e = 8."""
    bench = RsqrtBench(dut, stimulus_seed(8303))
    await bench.start()
    for exponent in range(3, 12):
        squares = step_ends(exponent)
        await bench.stream(squares, p_valid=(1.0, 0.7)[exponent % 2],
                           label=f"seed step ends at e = {exponent}")

    # Every mantissa of one step in four, so each index is seen inside its step too
    inside = [ref.square_of(8, (index << 10) + offset) for index in range(64, 256, 4)
              for offset in range(0, 1024, 7)]
    await bench.stream(inside, label="inside the seed steps at e = 8")
    bench.report()


@cocotb.test()
async def test_lift(dut):
    """Mantissas 68984, 68985, 137969 and 137970 exactly at e = 8 to 11, and the nearest inputs below."""
    bench = RsqrtBench(dut, stimulus_seed(8304))
    await bench.start()
    exact = exact_lift_edges()
    lifts = [ref.rsqrt(square).shift - 2 * ref.normalize(square)[0] + 14 for square in exact]
    dut._log.info("exact lift bounds: %d inputs, lifts %s", len(exact), lifts)
    await bench.stream(exact, label="exact lift bounds")
    await bench.stream(lift_edges(), p_valid=0.5, label="lift bounds at every exponent")
    bench.report()


@cocotb.test()
async def test_random_stream(dut):
    """Random inputs at a fixed seed: back to back, with gaps, and single inputs between idle cycles."""
    bench = RsqrtBench(dut, stimulus_seed(8305))
    await bench.start()
    rng = random.Random(stimulus_seed(8306))
    for p_valid in (1.0, 0.8, 0.5, 0.2):
        await bench.stream(random_squares(rng, 5000), p_valid=p_valid, label="random")

    # Single inputs with every gap from one to seven cycles
    for gap in range(1, 8):
        for square in random_squares(rng, 20):
            await bench.cycle(square)
            for _ in range(gap):
                await bench.cycle()
    await bench.drain()
    dut._log.info("single inputs with gaps of 1 to 7 cycles done")
    bench.report()


@cocotb.test()
async def test_reset(dut):
    """Reset with inputs in flight: no result leaves in reset or after it."""
    bench = RsqrtBench(dut, stimulus_seed(8307))
    await bench.start()
    for square in random_squares(bench.rng, 3):
        await bench.cycle(square)
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    for _ in range(LATENCY + 2):
        await FallingEdge(dut.clk)
        assert int(dut.out_valid.value) == 0, "out_valid high in reset"
    dut.rst_n.value = 1
    bench.clear()
    for _ in range(LATENCY + 2):
        await bench.cycle()
    await bench.stream(random_squares(bench.rng, 200), label="after reset")
    bench.report()
