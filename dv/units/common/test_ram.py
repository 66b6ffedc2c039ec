"""pxt_ram_sp and pxt_ram_1r1w against a Python model, at the size given by
the test row (-G). Plusargs +expect_macro=NAME and +expect_tiles=N check the
macro mapping ('flops' for a flop array)."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from pxt_common_tb import seed_rng, start


def params(dut):
    return int(dut.Depth.value), int(dut.Width.value)


def _child(handle, index):
    try:
        return handle[index]
    except (IndexError, KeyError, AttributeError, TypeError):
        return None


def macros_of(dut):
    """Definition names of the macro instances under g_macros, or None."""
    if not hasattr(dut, "g_macros"):
        return None
    names = []
    r = 0
    while (row := _child(dut.g_macros.g_row, r)) is not None:
        c = 0
        while (col := _child(row.g_col, c)) is not None:
            names.append(col.g_m.u_macro._def_name)
            c += 1
        r += 1
    return names


def check_mapping(dut):
    want = cocotb.plusargs.get("expect_macro")
    if not want:
        return
    got = macros_of(dut)
    if want == "flops":
        assert got is None, f"expected flops, found macros {got}"
        return
    assert got, "expected macros, found flops"
    assert set(got) == {want}, f"macros {set(got)}, expected {want}"
    tiles = int(cocotb.plusargs.get("expect_tiles", len(got)))
    assert len(got) == tiles, f"{len(got)} macros, expected {tiles}"
    dut._log.info("mapped on %d x %s", len(got), want)


@cocotb.test()
async def test_mapping(dut):
    """The wrapper picks the expected macro and tile count."""
    check_mapping(dut)
    await Timer(1, unit="ns")


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes against a dict model."""
    await start(dut, reset=False, zero=())
    rng = seed_rng(dut)
    depth, width = params(dut)
    mask = (1 << width) - 1
    model = {}
    two_port = hasattr(dut, "rd_en")
    if two_port:
        dut.wr_en.value = 0
        dut.rd_en.value = 0
    else:
        dut.en.value = 0
        dut.we.value = 0
    await FallingEdge(dut.clk)
    # Write every address once so that reads are defined, then mix
    addrs = list(range(depth))
    rng.shuffle(addrs)
    pending = None  # (addr) read whose data shows after the next edge
    ops = [("w", a) for a in addrs] + [
        (rng.choice("rwb"), rng.randrange(depth)) for _ in range(6 * depth + 200)]
    for op, a in ops:
        wdata = rng.getrandbits(width) & mask
        if two_port:
            wr = op in "wb"
            rd = op in "rb"
            ra = rng.randrange(depth) if op == "b" else a
            if wr and rd and ra == a:
                rd = False  # same address in one cycle is undefined
            dut.wr_en.value = int(wr)
            dut.wr_addr.value = a
            dut.wr_data.value = wdata
            dut.rd_en.value = int(rd)
            dut.rd_addr.value = ra
            read_addr = ra if rd else None
        else:
            wr = op == "w"
            dut.en.value = 1
            dut.we.value = int(wr)
            dut.addr.value = a
            dut.wdata.value = wdata
            read_addr = None if wr else a
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if read_addr is not None:
            got = dut.rd_data.value if two_port else dut.rdata.value
            exp = model[read_addr]
            assert got.is_resolvable, f"read {read_addr}: X in {got}"
            assert int(got) == exp, f"read {read_addr}: got {int(got):#x}, expected {exp:#x}"
            pending = (read_addr, exp)
        if wr:
            model[a] = wdata
            if not two_port:
                pending = None  # a write leaves rdata undefined
        if two_port:
            dut.wr_en.value = 0
            dut.rd_en.value = 0
        else:
            dut.en.value = 0
    # Idle cycles: read data holds
    if pending is not None:
        for _ in range(3):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            got = dut.rd_data.value if two_port else dut.rdata.value
            assert int(got) == pending[1], "read data did not hold while idle"
