"""pxt_state_level: classification and level moves at their limits against level_model.py."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from level_model import (BAND_W, COUNT_MAX, COUNT_MIN, IN_W, LevelIn, LevelOut, level_step,
                         pack_in, unpack_out)

BAND_MAX = (1 << BAND_W) - 1
DEFAULT_BAND = (0x0100, 0x3E80)

# Hand-worked cases of the Threshold and levels section: (input, output)
WORKED = [
    (LevelIn(800, 0, 1600, 128, 3, *DEFAULT_BAND), LevelOut(1, 0, 1500)),
    (LevelIn(799, 0, 1600, 128, 3, *DEFAULT_BAND), LevelOut(0, 99, 1600)),
    (LevelIn(5000, 0, 1000, 128, 1, 256, 1500), LevelOut(1, 1500, 3000)),
    (LevelIn(-5000, 0, 1000, 128, 1, 256, 1500), LevelOut(0, -2500, -1000)),
    (LevelIn(99, 0, 100, 0, 15, 0, BAND_MAX), LevelOut(1, 0, 99)),
    (LevelIn(524284, 524000, 524287, 255, 1, 1000, 5000), LevelOut(0, 524142, COUNT_MAX)),
    (LevelIn(-523000, COUNT_MIN, -524000, 128, 1, 2000, 5000), LevelOut(1, COUNT_MIN, -523500)),
    (LevelIn(600, 1000, 0, 128, 2, 0, 4000), LevelOut(1, 150, 150)),
    (LevelIn(600, 1000, 0, 128, 2, 256, 4000), LevelOut(1, -106, 150)),
    (LevelIn(5000, 0, 1000, 128, 0, 256, 1500), LevelOut(1, 0, 1000)),
    (LevelIn(5000, 0, 1000, 128, 4, 256, 1500, 1), LevelOut(1, 0, 1000)),
]


def seeded(default):
    """The testcase's own seed at PXT_SEED 1, and another one for every other PXT_SEED."""
    run = int(os.environ.get("PXT_SEED", "1"))
    return default if run == 1 else default + 1000 * (run - 1)


class LevelBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sent = []
        self.seen = []
        self.sent_cycles = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        dut.level_in_valid.value = 0
        dut.level_in.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 3, unit="ns").start()
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if int(dut.level_in_valid.value) and int(dut.rst_n.value):
                self.sent_cycles.append(self.cycle)
            if int(dut.level_out_valid.value):
                self.seen.append((self.cycle, unpack_out(int(dut.level_out.value))))

    async def drive(self, items, p_valid=1.0):
        """Offer every item once, with random idle cycles in between."""
        dut = self.dut
        for item in items:
            while self.rng.random() >= p_valid:
                dut.level_in_valid.value = 0
                dut.level_in.value = self.rng.getrandbits(IN_W)
                await FallingEdge(dut.clk)
            dut.level_in_valid.value = 1
            dut.level_in.value = pack_in(item)
            self.sent.append(item)
            await FallingEdge(dut.clk)
        dut.level_in_valid.value = 0
        dut.level_in.value = self.rng.getrandbits(IN_W)

    async def settle(self, cycles=64):
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)

    def check(self, label):
        """Every output in order against the model, at one fixed latency."""
        sent, cycles, seen = self.sent, self.sent_cycles, self.seen
        assert len(seen) == len(sent), f"{label}: {len(seen)} outputs for {len(sent)} inputs"
        latencies = {out_cycle - in_cycle for (out_cycle, _), in_cycle in zip(seen, cycles)}
        assert len(latencies) == 1, f"{label}: latencies {sorted(latencies)}"
        errors = []
        for index, (item, (_, got)) in enumerate(zip(sent, seen)):
            want = level_step(item)
            if got != want:
                errors.append(f"{label} case {index}: {item} gave {got}, expected {want}")
        for line in errors[:10]:
            self.dut._log.error(line)
        assert not errors, f"{label}: {len(errors)} of {len(sent)} cases differ, first: {errors[0]}"
        self.dut._log.info("%s: %d cases match, latency %d cycles", label, len(sent),
                           latencies.pop())


async def bench_for(dut, seed):
    bench = LevelBench(dut, seed)
    await bench.start()
    return bench


def band_cases():
    """Separation clamped at LO and at HI after bright and after dark moves, and exactly at both."""
    cases = []
    for low, high in ((0x100, 0x3E80), (0, 0), (0x200, 0x200), (0, BAND_MAX), (1, 2)):
        for dark, bright in ((0, 1600), (-3000, 2000), (100000, 100300), (-200, -100)):
            middle = (dark + bright) // 2
            for count in (bright + 40000, bright + 1, middle, dark - 1, dark - 40000,
                          dark + high, bright - low, COUNT_MAX, COUNT_MIN):
                for rate in (1, 2, 5):
                    cases.append(LevelIn(max(COUNT_MIN, min(COUNT_MAX, count)), dark, bright, 128,
                                         rate, low, high))

    # Separations landing exactly on the band ends: no move of the other level
    for rate in (1, 3):
        dark, bright = 0, 1024
        count = bright + (1 << rate) * 100
        cases.append(LevelIn(count, dark, bright, 128, rate, 0, 1124))
        cases.append(LevelIn(count, dark, bright, 128, rate, 1124, 4000))
        count = dark - (1 << rate) * 100
        cases.append(LevelIn(count, dark, bright, 128, rate, 0, 1124))
        cases.append(LevelIn(count, dark, bright, 128, rate, 1124, 4000))
    return cases


def rate_cases(rng):
    """k = 0 and the hold flag keep the levels; k = 15 moves by a floor of 2^-15."""
    cases = []
    for rate in (0, 1, 15):
        for hold in (0, 1):
            for _ in range(40):
                dark = rng.randint(-5000, 5000)
                bright = dark + rng.randint(-2000, 8000)
                count = rng.choice([rng.randint(-60000, 60000), COUNT_MAX, COUNT_MIN,
                                    bright, dark, bright - 1, dark + 1])
                cases.append(LevelIn(count, dark, bright, rng.randint(0, 255), rate,
                                     rng.randint(0, 600), rng.randint(600, BAND_MAX), hold))
    for count in (-1, 0, 1, 32767, 32768, -32768, -32769, COUNT_MAX, COUNT_MIN):
        for dark, bright in ((0, 0), (0, 1), (-1, 0), (COUNT_MIN, COUNT_MAX), (COUNT_MAX, COUNT_MIN)):
            cases.append(LevelIn(count, dark, bright, 0, 15, 0, BAND_MAX))
            cases.append(LevelIn(count, dark, bright, 255, 15, 0, BAND_MAX))
    return cases


def saturation_cases(rng):
    """Levels driven past the 20-bit limits by the band, counts at the limits."""
    cases = []
    for high in (0, 1000, BAND_MAX):
        for low in (0, 500, high):
            if low > high:
                continue
            for dark, bright in ((COUNT_MAX - 100, COUNT_MAX), (COUNT_MIN, COUNT_MIN + 100),
                                 (COUNT_MAX, COUNT_MAX), (COUNT_MIN, COUNT_MIN),
                                 (COUNT_MIN, COUNT_MAX), (COUNT_MAX, COUNT_MIN),
                                 (COUNT_MAX - BAND_MAX, COUNT_MAX), (COUNT_MIN, COUNT_MIN + BAND_MAX)):
                for count in (COUNT_MAX, COUNT_MAX - 1, COUNT_MIN, COUNT_MIN + 1, 0):
                    for rate in (1, 2, 15):
                        weight = rng.choice([0, 1, 128, 254, 255])
                        cases.append(LevelIn(count, dark, bright, weight, rate, low, high))
    return cases


def weight_cases(rng):
    """w = 0 puts the threshold on the dark level, w = 255 just below the bright level."""
    cases = []
    for weight in (0, 255, 1, 128):
        for _ in range(60):
            dark = rng.randint(-300000, 300000)
            bright = dark + rng.randint(-70000, 70000)
            bright = max(COUNT_MIN, min(COUNT_MAX, bright))
            thr = dark + ((weight * (bright - dark)) >> 8)
            for count in (thr - 1, thr, thr + 1):
                if COUNT_MIN <= count <= COUNT_MAX:
                    cases.append(LevelIn(count, dark, bright, weight, rng.randint(1, 4),
                                         rng.randint(0, 3000), rng.randint(3000, BAND_MAX)))
    return cases


def reversed_cases(rng):
    """Bright level below the dark level, as a programmed pair or after a saturation."""
    cases = []
    for _ in range(200):
        bright = rng.randint(-400000, 400000)
        dark = bright + rng.randint(1, 120000)
        dark = min(dark, COUNT_MAX)
        count = rng.randint(bright - 50000, dark + 50000)
        count = max(COUNT_MIN, min(COUNT_MAX, count))
        cases.append(LevelIn(count, dark, bright, rng.randint(0, 255), rng.randint(0, 15),
                             rng.choice([0, rng.randint(0, BAND_MAX)]), BAND_MAX, rng.randint(0, 1)))
    return cases


def random_case(rng):
    def level():
        kind = rng.random()
        if kind < 0.1:
            return rng.choice([COUNT_MAX, COUNT_MIN, COUNT_MAX - 1, COUNT_MIN + 1, 0, -1])
        if kind < 0.6:
            return rng.randint(-20000, 60000)
        return rng.randint(COUNT_MIN, COUNT_MAX)

    dark = level()
    bright = dark + rng.randint(-5000, 70000) if rng.random() < 0.7 else level()
    bright = max(COUNT_MIN, min(COUNT_MAX, bright))
    count = level() if rng.random() < 0.5 else max(COUNT_MIN, min(COUNT_MAX, dark + rng.randint(
        -30000, 90000)))
    low = rng.choice([0, rng.randint(0, 4000), rng.randint(0, BAND_MAX)])
    high = rng.choice([BAND_MAX, low, rng.randint(low, BAND_MAX), min(BAND_MAX, low + 16)])
    weight = rng.choice([0, 255, rng.randint(0, 255)])
    rate = rng.choice([0, 15, rng.randint(0, 15)])
    hold = int(rng.random() < 0.1)
    return LevelIn(count, dark, bright, weight, rate, low, high, hold)


@cocotb.test()
async def worked_cases(dut):
    """The hand-worked cases give the hand-worked answers, in the model and in the unit."""
    for item, want in WORKED:
        assert level_step(item) == want, f"model: {item} gave {level_step(item)}, worked {want}"
    bench = await bench_for(dut, seeded(61))
    await bench.drive([item for item, _ in WORKED])
    await bench.settle()
    bench.check("worked")


@cocotb.test()
async def band_ends(dut):
    """Separation clamped at LO and HI after bright and dark moves."""
    bench = await bench_for(dut, seeded(62))
    cases = band_cases()
    await bench.drive(cases)
    await bench.settle()
    clamped = sum(1 for item in cases
                  if not (item.band_low <= level_step(item).bright - level_step(item).dark
                          <= item.band_high))
    dut._log.info("band cases: %d, %d still outside the band after saturation", len(cases),
                  clamped)
    bench.check("band ends")


@cocotb.test()
async def rate_and_hold(dut):
    """k = 0, k = 15 and the hold flag."""
    bench = await bench_for(dut, seeded(63))
    await bench.drive(rate_cases(random.Random(seeded(63))), p_valid=0.7)
    await bench.settle()
    bench.check("rate and hold")


@cocotb.test()
async def level_saturation(dut):
    """Levels pushed past the 20-bit limits, counts at the limits."""
    bench = await bench_for(dut, seeded(64))
    cases = saturation_cases(random.Random(seeded(64)))
    saturated = sum(1 for item in cases
                    if (out := level_step(item)).dark in (COUNT_MAX, COUNT_MIN)
                    or out.bright in (COUNT_MAX, COUNT_MIN))
    dut._log.info("saturation cases: %d, %d with a level at a limit", len(cases), saturated)
    await bench.drive(cases)
    await bench.settle()
    bench.check("saturation")


@cocotb.test()
async def weight_limits(dut):
    """w = 0 and w = 255, counts one below, on and one above the threshold."""
    bench = await bench_for(dut, seeded(65))
    await bench.drive(weight_cases(random.Random(seeded(65))), p_valid=0.5)
    await bench.settle()
    bench.check("weight limits")


@cocotb.test()
async def reversed_levels(dut):
    """B below D."""
    bench = await bench_for(dut, seeded(66))
    await bench.drive(reversed_cases(random.Random(seeded(66))))
    await bench.settle()
    bench.check("reversed levels")


@cocotb.test()
async def random_cases(dut):
    """Twenty thousand random cases, back to back and with gaps."""
    bench = await bench_for(dut, seeded(67))
    rng = random.Random(seeded(67))
    cases = [random_case(rng) for _ in range(20000)]
    await bench.drive(cases[:12000])
    await bench.drive(cases[12000:], p_valid=0.4)
    await bench.settle()
    moved = sum(1 for item in cases if level_step(item) != LevelOut(
        level_step(item).bright_state, item.dark, item.bright))
    dut._log.info("random: %d cases, %d moved a level", len(cases), moved)
    bench.check("random")


@cocotb.test()
async def reset_in_flight(dut):
    """Reset with cases in the pipeline: none of them leaves, the next ones do."""
    bench = await bench_for(dut, seeded(68))
    rng = random.Random(seeded(68))
    await bench.drive([random_case(rng) for _ in range(5)])
    dut.rst_n.value = 0
    before = len(bench.seen)
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.settle()
    dut._log.info("%d of 5 cases had left before the reset", before)
    assert len(bench.seen) == before, f"{len(bench.seen) - before} outputs after the reset"
    bench.sent, bench.seen, bench.sent_cycles = [], [], []
    await bench.drive([random_case(rng) for _ in range(50)])
    await bench.settle()
    bench.check("after reset")
