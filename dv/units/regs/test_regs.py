"""pxt_regs: reset values, read and write, refusals, interrupt, counters, commit, reset."""

import cocotb
from cocotb.triggers import FallingEdge, Timer

from regs_bench import (COUNTERS, LEVEL_BASE, LEVEL_WORDS, NUM_GATES, NUM_TRACKS, READ_ONLY,
                        SHADOW, WRITABLE, R, RegsBench, legal_value)

ALL_READABLE = ["ID", "VERSION", "CTRL", "STATUS", "IRQ_STATUS", "RING_HEAD"] + READ_ONLY \
    + list(WRITABLE)


@cocotb.test()
async def test_reset_values(dut):
    """Every register and output holds its reset value."""
    bench = RegsBench(dut, 21)
    await bench.start()
    bench.check_outputs()
    for name in dict.fromkeys(ALL_READABLE):
        await bench.read(name)
    for n in range(NUM_GATES):
        await bench.read(R["GATE_BASE"] + 4 * n)
    dut._log.info("%d registers and %d gates read", len(set(ALL_READABLE)), NUM_GATES)


@cocotb.test()
async def test_read_write(dut):
    """Random legal values to every writable register, read back, seen at the outputs."""
    bench = RegsBench(dut, 22)
    await bench.start()
    rng = bench.rng
    names = list(WRITABLE)
    for round_no in range(4):
        rng.shuffle(names)
        for name in names:
            assert await bench.write(name, legal_value(rng, name, bench.model)) == 0, name
        for name in names:
            await bench.read(name)
        for n in rng.sample(range(NUM_GATES), 16):
            assert await bench.write(R["GATE_BASE"] + 4 * n, rng.getrandbits(32)) == 0
            await bench.read(R["GATE_BASE"] + 4 * n)
        dut._log.info("round %d done", round_no)
    await bench.write("CTRL", 1)
    await bench.read("CTRL")
    await bench.write("CTRL", 0)
    await bench.read("CTRL")


@cocotb.test()
async def test_refusals(dut):
    """Unmapped addresses, read-only registers, partial strobes, refused values, ring
    changes while enabled and the holes of the template range: pslverr and no effect."""
    bench = RegsBench(dut, 23)
    await bench.start()
    rng = bench.rng
    unmapped = [0x0018, 0x003C, 0x00B4, 0x00BC, 0x00D0, 0x0158, 0x015C, 0x017C, 0x01DC,
                0x020C, 0x0210, 0x027C, 0x03FC, 0x0500, 0x07FC, 0x0C00, 0x0FFC, 0x2000, 0xFFFC,
                0x0041, 0x0402, 0x0103, 0x0182, 0x0191, 0x01BD, 0x01C2, 0x01D1, 0x0802, 0x0BFD]
    for addr in unmapped:
        assert (await bench.read(addr))[0] == 1, f"read {addr:#x}"
        assert await bench.write(addr, rng.getrandbits(32)) == 1, f"write {addr:#x}"
    for name in READ_ONLY:
        assert await bench.write(name, rng.getrandbits(32)) == 1, name
    for name in ("SH_PSF", "CAL_GAIN", "IRQ_ENABLE", "CTRL"):
        for strb in (0x0, 0x1, 0x7, 0xE):
            assert await bench.write(name, rng.getrandbits(32), strb=strb) == 1, name
    dut._log.info("template range holes (row or column 9 and up)")
    holes = [R["TMPL_END"] - 3, R["TMPL_BASE"] + 0x24, R["TMPL_BASE"] + 0x240]
    for _ in range(8):
        species, row, col = rng.randrange(4), rng.randrange(16), rng.randrange(16)
        if row < 9 and col < 9:
            col = 9 + rng.randrange(7)
        holes.append(R["TMPL_BASE"] + species * 0x400 + row * 0x40 + col * 4)
    for addr in holes:
        assert (await bench.read(addr))[0] == 1, f"read {addr:#x}"
        assert await bench.write(addr, rng.getrandbits(32)) == 1, f"write {addr:#x}"

    dut._log.info("refused values")
    bad = {
        "SH_MODE": [0x01010000, 0x01014100, 0x01000100, 0x01050100, 0x00010100, 0x05010100,
                    0x01017F00, 0x07070101, 0x01010103, 0x010101FF],
        "SH_TMPL": [0x00009998, 0x00006999, 0x00000000, 0x00009B99, 0x00003555],
        "SH_WIN_SIZE": [0x0040000F, 0x00400201, 0x00070080, 0x00810080, 0x00000000],
        "DET_BOX": [0, 1, 2, 4, 14, 0x10],
        "RING_BASE": [0x00000400, 0x12345001, 0x80000004],
        "RING_SLOTS": [0, 1, 0x00010001],
        "RING_TAIL": [2, 3, 0xFFFF],
        "STATE_APERTURE": [0x00005550, 0x0000B555, 0x00005545, 0x00000000, 0x00002555,
                           0x0000F999],
        "STATE_BAND0": [0x00000001, 0x3E803E81, 0x0000FFFF],
        "STATE_BAND3": [0x7FFF8000, 0xFFFEFFFF],
        "MOTION_CTRL": [0x00000003, 0x00000F03, 0xFFFFFFFF, 0x80000003],
        "MOTION_RATE": [0x00000008, 0x00008000, 0x00003339, 0x0000F777, 0x0000FFFF],
        "ROT_MIN": [0x00000000, 0x00000041, 0x0000007F, 0x00000080, 0xFFFFFF80, 0x12345600],
        "ROT_COAST": [0x00000000, 0x00000010, 0xFFFFFFF0],
    }
    for name, values in bad.items():
        for value in values:
            assert await bench.write(name, value) == 1, f"{name} {value:#x} taken"
            await bench.read(name)
    for value in (0x01014001, 0x04030102, 0x04040100, 0x010101FE):
        assert await bench.write("SH_MODE", value) == 0, f"SH_MODE {value:#x} refused"
    assert await bench.write("SH_WIN_SIZE", 0x00800200) == 0
    assert await bench.write("SH_WIN_SIZE", 0x00080010) == 0
    for value in (0xFFFF1111, 0x00009999, 0x00001379):
        assert await bench.write("STATE_APERTURE", value) == 0, f"STATE_APERTURE {value:#x} refused"
    for value in (0x00000000, 0x12341234, 0xFFFFFFFF, 0x00010000):
        assert await bench.write("STATE_BAND1", value) == 0, f"STATE_BAND1 {value:#x} refused"
    for name in ("STATE_APERTURE", "STATE_BAND1"):
        await bench.read(name)
    for value in (0x00000002, 0x00000F01, 0xFFFFF0FC):
        assert await bench.write("MOTION_CTRL", value) == 0, f"MOTION_CTRL {value:#x} refused"
    for value in (0x00007777, 0x00000000, 0xFFFF0707):
        assert await bench.write("MOTION_RATE", value) == 0, f"MOTION_RATE {value:#x} refused"
    for name in ("MOTION_CTRL", "MOTION_RATE"):
        await bench.read(name)
    for value in (0x00000001, 0x00000040, 0xFFFFFF81, 0x00000003):
        assert await bench.write("ROT_MIN", value) == 0, f"ROT_MIN {value:#x} refused"
        await bench.read("ROT_MIN")
    for value in (0x00000001, 0x0000000F, 0xFFFFFFF1, 0x00000003):
        assert await bench.write("ROT_COAST", value) == 0, f"ROT_COAST {value:#x} refused"
        await bench.read("ROT_COAST")

    dut._log.info("ring registers while enabled")
    assert await bench.write("RING_BASE", 0x80001800) == 0
    assert await bench.write("RING_SLOTS", 7) == 0
    assert await bench.write("RING_TAIL", 6) == 0
    assert await bench.write("CTRL", 1) == 0
    assert await bench.write("RING_BASE", 0x00002000) == 1
    assert await bench.write("RING_SLOTS", 9) == 1
    assert await bench.write("RING_TAIL", 3) == 0
    assert await bench.write("RING_TAIL", 7) == 1
    assert await bench.write("CTRL", 0) == 0
    assert await bench.write("RING_SLOTS", 65535) == 0
    assert await bench.write("RING_TAIL", 65534) == 0
    for name in ("RING_BASE", "RING_SLOTS", "RING_TAIL"):
        await bench.read(name)


@cocotb.test()
async def test_ring(dut):
    """A slot count write empties the ring: clear pulse to the writer, tail to 0."""
    bench = RegsBench(dut, 24)
    await bench.start()
    await bench.write("RING_SLOTS", 10)
    await bench.write("RING_TAIL", 5)
    for head in (0, 3, 9):
        dut.ring_head.value = head
        bench.model.head = head
        await bench.read("RING_HEAD")
    # Setup, access, then the pulse in the cycle after the write
    dut.psel.value, dut.penable.value, dut.pwrite.value = 1, 0, 1
    dut.paddr.value, dut.pwdata.value, dut.pstrb.value = R["RING_SLOTS"], 12, 0xF
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    dut.psel.value = dut.penable.value = 0
    await Timer(1, unit="ns")
    assert int(dut.ring_clear.value) == 1, "no clear pulse"
    assert int(dut.ring_tail.value) == 0 and int(dut.ring_slots.value) == 12
    await FallingEdge(dut.clk)
    assert int(dut.ring_clear.value) == 0, "clear pulse longer than a cycle"
    bench.model.write(R["RING_SLOTS"], 12)
    await bench.read("RING_TAIL")
    await bench.read("RING_SLOTS")


@cocotb.test()
async def test_irq(dut):
    """Each source sets its bit, enables gate irq, W1C, and a set beats a clear."""
    bench = RegsBench(dut, 25)
    await bench.start()
    rng = bench.rng
    sources = [("record_written", 1), ("abort_cause", 1), ("abort_cause", 16),
               ("record_overflow", 1), ("write_error", 1), ("ion_lost", 1), ("reorder", 1),
               ("order_acquired", 1), ("cal_error", 1), ("cand_overflow", 1),
               ("event_dropped", 1), ("frame_seen", 1), ("frame_accepted", 1),
               ("flagged_pixel", 1), ("ion_overflow", 1), ("state_dropped", 1)]
    for name, value in sources:
        await bench.cycle({name: value})
        await bench.read("IRQ_STATUS")
        await bench.write("IRQ_STATUS", 0x7FF)
        await bench.read("IRQ_STATUS")
    dut._log.info("enables")
    for _ in range(40):
        await bench.write("IRQ_ENABLE", rng.getrandbits(11))
        name, value = rng.choice(sources)
        await bench.cycle({name: value})
        await bench.read("IRQ_STATUS")
        await bench.write("IRQ_STATUS", rng.getrandbits(11))
    dut._log.info("set and clear in one cycle")
    await bench.write("IRQ_STATUS", 0x7FF)
    await bench.write("IRQ_ENABLE", 0x7FF)
    await bench.cycle({"ion_lost": 1, "write_error": 1})
    await bench.write("IRQ_STATUS", R["IRQ_ION_LOST"] | R["IRQ_WRITE_ERROR"],
                      inc={"ion_lost": 1})
    err, status = await bench.read("IRQ_STATUS")
    assert status == R["IRQ_ION_LOST"], f"status {status:#x}"
    assert int(dut.irq.value) == 1
    await bench.write("IRQ_STATUS", 0x7FF)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def test_counters(dut):
    """Random increments on every input, reads in the cycle of an increment, and wrap."""
    bench = RegsBench(dut, 26)
    await bench.start()
    rng = bench.rng
    names = [n for n in bench.inc_fields if n != "order_acquired"]
    for step in range(300):
        inc = {n: int(rng.random() < 0.3) for n in names}
        inc["abort_cause"] = rng.getrandbits(5)
        if step % 10 == 0:
            await bench.read(rng.choice(COUNTERS), inc=inc)
        else:
            await bench.cycle(inc)
    for name in COUNTERS:
        await bench.read(name)
    dut._log.info("counts: %s", {n: bench.model.counters[n] for n in COUNTERS[:4]})

    dut._log.info("wrap")
    counters = dut.u_regs.u_counters.count_q
    dut.checks_paused.value = 1
    near = [(0xFFFFFFFF - (i % 3)) << (32 * i) for i in range(len(COUNTERS))]
    counters.value = sum(near)
    for i, name in enumerate(COUNTERS):
        bench.model.counters[name] = 0xFFFFFFFF - (i % 3)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.checks_paused.value = 0
    for _ in range(4):
        inc = {n: 1 for n in names}
        inc["abort_cause"] = 0x1F
        await bench.cycle(inc)
    for name in COUNTERS:
        await bench.read(name)


@cocotb.test()
async def test_commit(dut):
    """Commit pending until a capture; same-cycle shadow write and commit write."""
    bench = RegsBench(dut, 27)
    await bench.start()
    rng = bench.rng

    async def write_shadow():
        for name in SHADOW:
            await bench.write(name, legal_value(rng, name, bench.model))

    async def read_all():
        for name in ["STATUS", "CTRL"] + SHADOW + ["ACT_" + n[3:] for n in SHADOW]:
            await bench.read(name)

    await write_shadow()
    await read_all()
    await bench.write("CTRL", 2)
    await read_all()
    for _ in range(5):
        await bench.cycle()
    await bench.cycle(capture=True)
    await read_all()

    dut._log.info("capture without a commit still copies")
    await write_shadow()
    await bench.cycle(capture=True)
    await read_all()

    dut._log.info("shadow write in the capture cycle")
    await write_shadow()
    await bench.write("CTRL", 3)
    await bench.write("SH_MODE", legal_value(rng, "SH_MODE", bench.model), capture=True)
    await read_all()

    dut._log.info("commit write in the capture cycle")
    await write_shadow()
    await bench.write("CTRL", 2, capture=True)
    await read_all()
    await bench.cycle(capture=True)
    await read_all()
    await bench.write("CTRL", 0)
    await read_all()

    dut._log.info("commit read in the capture cycle")
    await bench.write("CTRL", 2)
    await bench.read("STATUS", capture=True)
    await read_all()


@cocotb.test()
async def test_reset_apb(dut):
    """A transfer in mid-reset gets no pready and has no effect; a transfer whose setup
    phase is the first cycle after reset completes."""
    bench = RegsBench(dut, 28)
    await bench.start()
    await bench.write("CAL_OFFSET", 0x1234)
    await bench.write("IRQ_ENABLE", 0x7FF)
    await bench.cycle({"ion_lost": 1})
    assert int(dut.irq.value) == 1
    dut.rst_n.value = 0
    dut.psel.value, dut.pwrite.value = 1, 1
    dut.paddr.value, dut.pwdata.value, dut.pstrb.value = R["CAL_GAIN"], 0x7777, 0xF
    for cycle in range(4):
        await Timer(1, unit="ns")
        assert int(dut.pready.value) == 0, f"pready in reset, cycle {cycle}"
        assert int(dut.pslverr.value) == 0
        assert int(dut.irq.value) == 0
        await FallingEdge(dut.clk)
        dut.penable.value = 1
    dut.psel.value = dut.penable.value = 0
    bench.model = type(bench.model)()
    dut.rst_n.value = 1
    await bench.write("CAL_GAIN", 0x2345)
    await bench.read("CAL_GAIN")
    await bench.read("CAL_OFFSET")
    await bench.read("IRQ_ENABLE")
    dut._log.info("transfer started in the setup phase of the first cycle after reset")


@cocotb.test()
async def test_ring_busy(dut):
    """STATUS.RING_BUSY from the accepted pulse until the record or overflow that settles it"""
    bench = RegsBench(dut, 28)
    await bench.start()
    busy = R["STATUS_RING_BUSY"]

    async def status(inc=None):
        _, value = await bench.read("STATUS", inc=inc)
        return value & busy

    # Set in the cycle of the accepted pulse, held until the record counts it
    assert not await status()
    assert await status({"frame_accepted": 1})
    assert await status()
    await bench.cycle({"record_written": 1})
    assert not await status()

    # An accepted frame and an overflow of the one before in one cycle
    await bench.cycle({"frame_accepted": 1})
    await bench.cycle({"frame_accepted": 1, "record_overflow": 1})
    assert await status()
    await bench.cycle({"record_overflow": 1, "record_written": 1})
    assert not await status()

    # Saturation at 15 and at 0
    for _ in range(17):
        await bench.cycle({"frame_accepted": 1})
    assert bench.model.owed == 15
    for _ in range(15):
        assert await status()
        await bench.cycle({"record_written": 1})
    assert not await status()
    await bench.cycle({"record_written": 1})
    assert not await status()

    # Random pulses with reads in the cycle of a pulse
    rng = bench.rng
    for _ in range(300):
        inc = {name: int(rng.random() < 0.3) for name in ("frame_accepted", "record_written", "record_overflow")}
        if rng.random() < 0.3:
            await bench.read("STATUS", inc=inc)
        else:
            await bench.cycle(inc)
    dut._log.info("records owed at the end: %d", bench.model.owed)


@cocotb.test()
async def test_ring_move_while_busy(dut):
    """RING_BASE and RING_SLOTS refused with ENABLE clear while RING_BUSY is set, taken once it falls"""
    bench = RegsBench(dut, 29)
    await bench.start()
    busy = R["STATUS_RING_BUSY"]
    assert await bench.write("RING_BASE", 0x4000_0800) == 0
    assert await bench.write("RING_SLOTS", 6) == 0
    assert await bench.write("RING_TAIL", 4) == 0

    async def try_move(label, want_error):
        _, status = await bench.read("STATUS")
        assert bool(status & busy) == want_error, f"{label}: STATUS {status:#x}"
        base = 0x5000_0000 + 0x800 * bench.rng.randrange(1, 64)
        slots = bench.rng.randrange(7, 200)
        assert await bench.write("RING_BASE", base) == want_error, f"{label}: RING_BASE {base:#x}"
        assert await bench.write("RING_SLOTS", slots) == want_error, f"{label}: RING_SLOTS {slots}"
        for name in ("RING_BASE", "RING_SLOTS", "RING_TAIL"):
            await bench.read(name)
        dut._log.info("%s: move %s", label, "refused" if want_error else "taken")

    # A record owed: refused until it is published
    await bench.cycle({"frame_accepted": 1})
    await try_move("record owed", True)
    assert await bench.write("RING_TAIL", 3) == 0
    await bench.cycle({"record_written": 1})
    await try_move("record published", False)

    # Two owed, settled by an overflow and a record
    await bench.cycle({"frame_accepted": 1})
    await bench.cycle({"frame_accepted": 1})
    await bench.cycle({"record_overflow": 1})
    await try_move("one of two records settled", True)
    await bench.cycle({"record_written": 1})
    await try_move("both settled", False)

    # A frame being received, then a start pixel held
    for active, held in ((1, 0), (0, 1), (1, 1)):
        bench.set_frame(active, held)
        await try_move(f"frame active {active}, start held {held}", True)
    bench.set_frame(0, 0)
    await try_move("ingest idle", False)

    # Enabled and busy, then enabled alone
    assert await bench.write("CTRL", 1) == 0
    await bench.cycle({"frame_accepted": 1})
    await try_move("enabled with a record owed", True)
    await bench.cycle({"record_written": 1})
    assert await bench.write("RING_BASE", 0x6000_0000) == 1
    assert await bench.write("CTRL", 0) == 0
    await try_move("disabled and idle", False)


async def table_access(bench, addr, write, data=0):
    """A template table transfer, which takes wait states. Returns (pslverr, prdata, wait states)."""
    dut = bench.dut
    dut.psel.value, dut.penable.value, dut.pwrite.value = 1, 0, int(write)
    dut.paddr.value, dut.pwdata.value, dut.pstrb.value = addr, data, 0xF if write else 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    waits = 0
    while True:
        await Timer(1, unit="ns")
        if int(dut.pready.value):
            break
        waits += 1
        assert waits < 50, f"no pready at {addr:#x}"
        await FallingEdge(dut.clk)
    err, rdata = int(dut.pslverr.value), dut.prdata.value
    await FallingEdge(dut.clk)
    dut.psel.value = dut.penable.value = 0
    await FallingEdge(dut.clk)
    return err, rdata, waits


@cocotb.test()
async def test_tmpl_unwritten_known(dut):
    """Template coefficients never written read 0, known, in front of a table that holds unknowns"""
    bench = RegsBench(dut, 30)
    await bench.start()
    base = R["TMPL_BASE"]
    for species, row, col in ((0, 0, 0), (3, 8, 8), (2, 4, 6)):
        addr = base + 0x400 * species + 0x40 * row + 4 * col
        err, rdata, waits = await table_access(bench, addr, False)
        assert err == 0 and rdata.is_resolvable and int(rdata) == 0, \
            f"unwritten coefficient at {addr:#x}: pslverr {err}, prdata {rdata}"
        dut._log.info("unwritten coefficient at %#x reads 0 after %d wait states", addr, waits)

    # One write fills its row: the written column reads back, the others 0
    addr = base + 0x400 + 0x40 * 2 + 4 * 5
    err, _, waits = await table_access(bench, addr, True, 0xFFFF8123)
    assert err == 0 and waits >= 9, f"first write to a row: pslverr {err}, {waits} wait states"
    for col in range(9):
        err, rdata, _ = await table_access(bench, base + 0x400 + 0x40 * 2 + 4 * col, False)
        want = 0xFFFF8123 if col == 5 else 0
        assert err == 0 and rdata.is_resolvable and int(rdata) == want, f"column {col}: {rdata}"
    err, _, waits = await table_access(bench, addr + 4, True, 0x55)
    assert err == 0 and waits == 1, f"second write to a row: pslverr {err}, {waits} wait states"
    dut._log.info("row filled on its first write")


@cocotb.test()
async def test_level_window(dut):
    """Level window reads wait for the discriminator and return its word; writes are
    refused at once, reach nothing and count nothing."""
    bench = RegsBench(dut, 31)
    await bench.start()
    rng = bench.rng
    levels = bench.levels
    for delay in (0, 1, 4, 9):
        levels.max_delay = delay
        for _ in range(12):
            track, word = rng.randrange(NUM_TRACKS), rng.randrange(LEVEL_WORDS)
            addr = R["TRACK_LEVEL_BASE"] + 16 * track + 4 * word
            asked = len(levels.requests)
            err, rdata, waits = await table_access(bench, addr, False)
            assert err == 0, f"level read at {addr:#x}: pslverr"
            assert levels.requests[asked:] == [(track << 2) | word], \
                f"level read at {addr:#x}: requests {levels.requests[asked:]}"
            want = levels.word(track, word)
            assert rdata.is_resolvable and int(rdata) == want, f"level read at {addr:#x}: {rdata}, want {want:#x}"
            assert 1 <= waits <= delay + 1, f"level read at {addr:#x}: {waits} wait states, delay up to {delay}"
        dut._log.info("twelve level reads with responder delays up to %d", delay)

    # Corners of the window
    levels.max_delay = 2
    for track, word in ((0, 0), (NUM_TRACKS - 1, LEVEL_WORDS - 1), (NUM_TRACKS - 1, 0), (0, LEVEL_WORDS - 1)):
        addr = LEVEL_BASE + 16 * track + 4 * word
        err, rdata, _ = await table_access(bench, addr, False)
        assert err == 0 and int(rdata) == levels.word(track, word), f"corner {addr:#x}: {rdata}"

    # Writes and partial strobes are refused in the access phase with no request
    asked = len(levels.requests)
    for _ in range(16):
        addr = LEVEL_BASE + 4 * rng.randrange(NUM_TRACKS * LEVEL_WORDS)
        assert await bench.write(addr, rng.getrandbits(32), strb=rng.choice((0xF, 0x3, 0x0))) == 1, \
            f"level write at {addr:#x} taken"
    assert len(levels.requests) == asked, "a refused level write reached the discriminator"
    for name in COUNTERS:
        await bench.read(name)
    assert await bench.read("IRQ_STATUS") == (0, 0)
    dut._log.info("level writes refused, no request, no count")

    # Ordinary accesses right after a level read see no stale data
    levels.max_delay = 3
    addr = LEVEL_BASE + 16 * 5 + 4 * 2
    await table_access(bench, addr, False)
    await bench.read("MOTION_RATE")
    await bench.write("MOTION_LIMIT2", 0x1234)
    await bench.read("MOTION_LIMIT2")


@cocotb.test()
async def test_rotation_registers(dut):
    """Rotating mode: MODE 2 through the commit, the rotation centre and step held in the
    shadow set until a capture, the live ROT_* fields, and ROT_ANGLE and ROT_RATE read
    from the track table with the rate sign-extended."""
    bench = RegsBench(dut, 31)
    await bench.start()
    rng = bench.rng
    rot_shadow = ["SH_ROT_CENTER_X", "SH_ROT_CENTER_Y", "SH_ROT_STEP"]
    rot_active = ["ACT_" + n[3:] for n in rot_shadow]

    dut._log.info("reset values")
    for name in ["SH_MODE", "ACT_MODE"] + rot_shadow + rot_active + ["ROT_GAIN", "ROT_MIN",
                                                                    "ROT_LIMIT", "ROT_RESIDUAL",
                                                                    "ROT_COAST", "ROT_ANGLE",
                                                                    "ROT_RATE"]:
        await bench.read(name)

    dut._log.info("mode 2 and the rotation set wait for a capture")
    assert await bench.write("SH_MODE", 0x01010802) == 0
    assert await bench.write("SH_ROT_CENTER_X", 0xFF123456) == 0
    assert await bench.write("SH_ROT_CENTER_Y", 0x00ABCDEF) == 0
    assert await bench.write("SH_ROT_STEP", 0x00F00001) == 0
    for name in rot_active + ["ACT_MODE"]:
        err, data = await bench.read(name)
        assert data == 0 or name == "ACT_MODE", f"{name} {data:#x} before the capture"
    assert await bench.write("CTRL", 2) == 0
    for _ in range(3):
        await bench.cycle()
    await bench.cycle(capture=True)
    assert int(dut.cfg_mode.value) == 2, "MODE 2 not committed"
    assert int(dut.cfg_rot_step.value) == 0xF00001, "ROT_STEP not committed"
    for name in rot_shadow + rot_active + ["ACT_MODE"]:
        await bench.read(name)

    dut._log.info("a rotation write in the capture cycle stays in the shadow set")
    assert await bench.write("CTRL", 2) == 0
    assert await bench.write("SH_ROT_STEP", 0x00000400, capture=True) == 0
    for name in ["SH_ROT_STEP", "ACT_ROT_STEP"]:
        await bench.read(name)
    assert int(dut.cfg_rot_step.value) == 0xF00001
    await bench.cycle(capture=True)
    await bench.read("ACT_ROT_STEP")

    dut._log.info("random rotation sets through several captures")
    for _ in range(6):
        for name in rot_shadow:
            assert await bench.write(name, rng.getrandbits(32)) == 0, name
        await bench.cycle(capture=rng.random() < 0.7)
        for name in rot_shadow + rot_active:
            await bench.read(name)

    dut._log.info("live fields")
    for _ in range(4):
        for name in ("ROT_GAIN", "ROT_MIN", "ROT_LIMIT", "ROT_RESIDUAL", "ROT_COAST"):
            assert await bench.write(name, legal_value(rng, name, bench.model)) == 0, name
            await bench.read(name)

    dut._log.info("ROT_ANGLE and ROT_RATE follow the track table")
    for angle, rate in [(0xFFFFFF, 0x7FFFFF), (0x000001, 0x800000), (0x123456, 0xFFFFFF),
                        (0, 0)] + [(rng.getrandbits(24), rng.getrandbits(24)) for _ in range(8)]:
        bench.set_rotation(angle, rate)
        await bench.cycle()
        _, got_angle = await bench.read("ROT_ANGLE")
        _, got_rate = await bench.read("ROT_RATE")
        dut._log.info("angle %#08x rate %#08x read %#010x %#010x", angle, rate, got_angle, got_rate)
    for name in ("ROT_ANGLE", "ROT_RATE") + tuple(rot_active):
        assert await bench.write(name, rng.getrandbits(32)) == 1, f"{name} write taken"
