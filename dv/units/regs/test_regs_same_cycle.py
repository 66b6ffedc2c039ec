"""pxt_regs: when a write reaches the units, and transfers under way at reset."""

import cocotb
from cocotb.triggers import FallingEdge, Timer

from regs_bench import R, RegsBench

# The block's reset synchronizer releases the register file two edges after
# rst_n rises, and this bench drives pxt_regs without it
SYNC_EDGES = 2

# Species 1, row 2, column 3 of the template table
TMPL_ADDR = R["TMPL_BASE"] + 1 * 0x400 + 2 * 0x40 + 3 * 4
TMPL_COLUMNS = 9


async def access_phase(bench, name, data, output):
    """Write name and return output in the access phase and in the cycle after it."""
    dut = bench.dut
    dut.psel.value, dut.penable.value, dut.pwrite.value = 1, 0, 1
    dut.paddr.value, dut.pwdata.value, dut.pstrb.value = R[name], data, 0xF
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await Timer(1, unit="ns")
    assert int(dut.pready.value) == 1 and int(dut.pslverr.value) == 0, f"{name} write not taken"
    during = int(getattr(dut, output).value)
    await FallingEdge(dut.clk)
    dut.psel.value = dut.penable.value = 0
    after = int(getattr(dut, output).value)
    bench.model.write(R[name], data)
    dut._log.info("%s write %#x: %s %d in the access phase, %d after", name, data, output,
                  during, after)
    return during, after


@cocotb.test()
async def test_enable_after_access(dut):
    """ENABLE reaches ingest in the cycle after the access phase, both ways."""
    bench = RegsBench(dut, 81)
    await bench.start()
    assert await access_phase(bench, "CTRL", 1, "enable") == (0, 1)
    assert await access_phase(bench, "CTRL", 0, "enable") == (1, 0)
    bench.check_outputs()


@cocotb.test()
async def test_tail_after_access(dut):
    """RING_TAIL reaches the result writer in the cycle after the access phase."""
    bench = RegsBench(dut, 82)
    await bench.start()
    await bench.write("RING_SLOTS", 8)
    assert await access_phase(bench, "RING_TAIL", 5, "ring_tail") == (0, 5)
    assert await access_phase(bench, "RING_TAIL", 2, "ring_tail") == (5, 2)
    bench.check_outputs()


async def tmpl_read(dut, addr):
    """A template read with its wait states. Returns (pslverr, prdata)."""
    dut.psel.value, dut.penable.value, dut.pwrite.value = 1, 0, 0
    dut.paddr.value, dut.pstrb.value = addr, 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    for _ in range(40):
        await Timer(1, unit="ns")
        if int(dut.pready.value):
            err, rdata = int(dut.pslverr.value), int(dut.prdata.value)
            await FallingEdge(dut.clk)
            dut.psel.value = dut.penable.value = 0
            return err, rdata
        await FallingEdge(dut.clk)
    raise AssertionError("template read never ended")


async def under_way_at_reset(bench, addr, write, data=0):
    """Start a transfer in reset, keep it in its access phase, release reset and
    return the cycle, counted as the block counts it, in which pready rises."""
    dut = bench.dut
    dut.rst_n.value = 0
    dut.psel.value, dut.penable.value, dut.pwrite.value = 1, 0, int(write)
    dut.paddr.value, dut.pwdata.value = addr, data
    dut.pstrb.value = 0xF if write else 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0, "pready in reset"
    dut.rst_n.value = 1
    bench.model = type(bench.model)()

    # This falling edge lies in the first cycle after the release
    cycle = SYNC_EDGES + 1
    for _ in range(40):
        await Timer(1, unit="ns")
        if int(dut.pready.value):
            err, rdata = int(dut.pslverr.value), int(dut.prdata.value)
            await FallingEdge(dut.clk)
            dut.psel.value = dut.penable.value = 0
            return cycle, err, rdata
        await FallingEdge(dut.clk)
        cycle += 1
    raise AssertionError("transfer under way at reset never ended")


@cocotb.test()
async def test_reset_register_write(dut):
    """A register write under way in reset ends in cycle 4."""
    bench = RegsBench(dut, 83)
    await bench.start()
    cycle, err, _ = await under_way_at_reset(bench, R["CAL_OFFSET"], True, 0x1234)
    dut._log.info("register write under way at reset ended in cycle %d", cycle)
    assert (cycle, err) == (4, 0), f"ended in cycle {cycle}, pslverr {err}"
    bench.model.write(R["CAL_OFFSET"], 0x1234)
    await bench.read("CAL_OFFSET")


@cocotb.test()
async def test_reset_template_write(dut):
    """A template write under way in reset is a first write to its row: setup in
    cycle 3, nine columns taken in cycles 4 to 12, end in cycle 13."""
    bench = RegsBench(dut, 84)
    await bench.start()
    cycle, err, _ = await under_way_at_reset(bench, TMPL_ADDR, True, 0xFFFF8001)
    dut._log.info("template write under way at reset ended in cycle %d", cycle)
    assert (cycle, err) == (SYNC_EDGES + 2 + TMPL_COLUMNS, 0), \
        f"ended in cycle {cycle}, pslverr {err}"
    err, rdata = await tmpl_read(dut, TMPL_ADDR)
    assert (err, rdata) == (0, 0xFFFF8001), f"read back {rdata:#x}, pslverr {err}"


@cocotb.test()
async def test_reset_template_read(dut):
    """A template read under way in reset: taken in cycle 4, data in cycle 5 from a
    matcher that answers in the next cycle, end in cycle 6, value 0."""
    bench = RegsBench(dut, 85)
    await bench.start()
    cycle, err, rdata = await under_way_at_reset(bench, TMPL_ADDR, False)
    dut._log.info("template read under way at reset ended in cycle %d", cycle)
    assert (cycle, err, rdata) == (6, 0, 0), f"ended in cycle {cycle}, pslverr {err}, {rdata:#x}"


@cocotb.test()
async def test_reset_level_read(dut):
    """A level read under way in reset: setup in cycle 3, request in cycle 4 answered
    at once by the discriminator, end in cycle 5 with its word."""
    bench = RegsBench(dut, 86)
    await bench.start()
    bench.levels.max_delay = 0
    addr = R["TRACK_LEVEL_BASE"] + 16 * 37 + 4 * 1
    cycle, err, rdata = await under_way_at_reset(bench, addr, False)
    dut._log.info("level read under way at reset ended in cycle %d", cycle)
    want = bench.levels.word(37, 1)
    assert (cycle, err, rdata) == (5, 0, want), f"ended in cycle {cycle}, pslverr {err}, {rdata:#x}"
    assert bench.levels.requests == [(37 << 2) | 1], f"requests {bench.levels.requests}"


@cocotb.test()
async def test_level_read_first_cycle(dut):
    """A level read whose setup phase is the first cycle after reset waits for its
    answer, and a write to the window in that cycle is refused at once."""
    bench = RegsBench(dut, 87)
    await bench.start()
    bench.levels.max_delay = 2
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.model = type(bench.model)()
    assert await bench.write(R["TRACK_LEVEL_BASE"] + 4, 0x1234) == 1
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    addr = R["TRACK_LEVEL_BASE"] + 16 * 63 + 4 * 3
    err, rdata = await tmpl_read(dut, addr)
    want = bench.levels.word(63, 3)
    assert (err, rdata) == (0, want), f"pslverr {err}, {rdata:#x}, want {want:#x}"
    assert bench.levels.requests == [(63 << 2) | 3], f"requests {bench.levels.requests}"
