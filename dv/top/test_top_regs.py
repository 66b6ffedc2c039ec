"""Register map: reset values, refusals, W1C and the interrupt"""

import random

import cocotb

from env.camera import malformed_beats
from env.regs import REGS
from env.scene import chain_frames
from env.tb import PxtTb, seed_from_env
from pxt_model import template_location

REGISTERS = (
    "ID", "VERSION", "CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE",
    "SH_MODE", "SH_TMPL", "SH_PSF", "SH_WIN_ORIGIN", "SH_WIN_SIZE",
    "ACT_MODE", "ACT_TMPL", "ACT_PSF", "ACT_WIN_ORIGIN", "ACT_WIN_SIZE",
    "CAL_CTRL", "CAL_OFFSET", "CAL_GAIN", "DET_BOX", "DET_TAPS", "DET_THRESHOLD", "MATCH_THRESHOLD",
    "TRACK_GAIN", "TRACK_COAST", "ASSIGN_SKIP", "ACQUIRE", "REORDER", "FIT_CONVERGE",
    "RING_BASE", "RING_SLOTS", "RING_HEAD", "RING_TAIL",
)
STATE_REGISTERS = ("STATE_ENABLE", "STATE_APERTURE", "STATE_WEIGHT", "STATE_RATE")


def all_addresses():
    addresses = {name: getattr(REGS, name) for name in REGISTERS}
    # The state and rotation counters stand with their own registers, so the
    # random accesses below keep their order
    addresses.update(name_address for name_address in REGS.counters()
                     if name_address[0] != "CNT_STATE_DROPPED" and not name_address[0].startswith("CNT_ROT_"))
    for site in (0, 1, 31, 63):
        addresses[f"GATE{site}"] = REGS.GATE(site)
    for offset, name in ((0x018, "HOLE_A"), (0x0D0, "HOLE_B"), (0x158, "HOLE_C"), (0x500, "HOLE_D")):
        addresses[name] = offset
    addresses["TMPL_FIRST"] = REGS.TMPL_BASE
    addresses["TMPL_LAST"] = REGS.TMPL_END & ~3
    addresses["ABOVE_TMPL"] = REGS.TMPL_END + 1
    return addresses


def state_addresses():
    """The state discriminator's registers and counter, and the holes around them."""
    addresses = {name: getattr(REGS, name) for name in STATE_REGISTERS}
    addresses["CNT_STATE_DROPPED"] = REGS.CNT_STATE_DROPPED
    for species in range(REGS.STATE_SPECIES):
        addresses[f"STATE_DARK{species}"] = REGS.STATE_DARK(species)
        addresses[f"STATE_BRIGHT{species}"] = REGS.STATE_BRIGHT(species)
        addresses[f"STATE_BAND{species}"] = REGS.STATE_BAND(species)
    addresses["HOLE_E"] = 0x17C
    addresses["HOLE_F"] = 0x20C
    return addresses


def motion_resets():
    """Every micromotion register and STATE_RATE with the reset value the header gives."""
    resets = {"STATE_RATE": (REGS.STATE_RATE, REGS.STATE_RATE_RESET),
              "MOTION_CTRL": (REGS.MOTION_CTRL, REGS.MOTION_CTRL_RESET),
              "MOTION_RATE": (REGS.MOTION_RATE, REGS.MOTION_RATE_RESET),
              "MOTION_CONVERGE": (REGS.MOTION_CONVERGE, REGS.MOTION_CONVERGE_RESET)}
    for species in range(REGS.STATE_SPECIES):
        resets[f"MOTION_BASE{species}"] = (REGS.MOTION_BASE(species), REGS.MOTION_BASE_RESET)
        resets[f"MOTION_LIMIT{species}"] = (REGS.MOTION_LIMIT(species), REGS.MOTION_LIMIT_RESET)
    return resets


def template_defined(model, addr):
    """A template coefficient holds a value only once it was written (the table is not reset)."""
    if not REGS.TMPL_BASE <= addr <= REGS.TMPL_END:
        return True
    where = template_location(addr)
    if where is None:
        return True
    species, row, col = where
    return bool(model.template_written[model.tmpl_set ^ 1, species, row, col])


async def compare_all(tb, label):
    tb.sync_model()
    for name, addr in {**all_addresses(), **state_addresses()}.items():
        # A coefficient never written reads as whatever the RAM holds, X in simulation
        if not template_defined(tb.model, addr):
            continue
        value, error = await tb.read(addr)
        want, want_error = tb.model.read(addr)
        tb.checker.expect(int(bool(want_error)) == error, tb.cycle, f"{label}: read {name}: pslverr {error}, model {want_error}")
        if not want_error:
            tb.checker.expect(value == want, tb.cycle, f"{label}: {name} = {value}, model {want}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def register_access(dut):
    """Reset values, random writes with refusals and partial strobes, W1C and irq"""
    seed = seed_from_env(1001)
    rng = random.Random(seed)
    tb = PxtTb(dut, seed)
    tb.require_model()
    await tb.start()
    await compare_all(tb, "reset")

    # Random writes everywhere, many of them refused
    addresses = list(all_addresses().items())
    for _ in range(300):
        name, addr = rng.choice(addresses)
        if name == "CTRL":
            continue
        value = rng.choice([rng.getrandbits(32), rng.getrandbits(8), rng.getrandbits(16) << 8, 0, 0xFFFFFFFF])
        strobe = 0xF if rng.random() < 0.85 else rng.randrange(0, 15)
        await tb.write(addr, value, strobe=strobe)
    await compare_all(tb, "after random writes")

    # The same on the state registers, whose aperture and band words have refused values
    addresses = list(state_addresses().items())
    for _ in range(150):
        name, addr = rng.choice(addresses)
        value = rng.choice([rng.getrandbits(32), rng.getrandbits(8), rng.getrandbits(16) << 8, 0, 0xFFFFFFFF,
                            0x00009999 & rng.getrandbits(16), rng.getrandbits(16) << 16 | rng.getrandbits(12)])
        strobe = 0xF if rng.random() < 0.85 else rng.randrange(0, 15)
        await tb.write(addr, value, strobe=strobe)
    await compare_all(tb, "after random state writes")

    # Ring registers are refused while enabled
    await tb.write(REGS.RING_SLOTS, 4, expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE, expect_error=False)
    await tb.write(REGS.RING_SLOTS, 8, expect_error=True)
    await tb.write(REGS.RING_BASE, 0x2000_0000, expect_error=True)
    await tb.write(REGS.RING_TAIL, 4, expect_error=True)
    await tb.write(REGS.RING_TAIL, 3, expect_error=False)
    await tb.write(REGS.CTRL, 0, expect_error=False)

    # A missing start sets MALFORMED: irq follows the enable, W1C clears it
    await tb.write(REGS.SH_WIN_SIZE, (16 << REGS.WIN_HEIGHT_SHIFT) | 64, expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_COMMIT | REGS.CTRL_ENABLE, expect_error=False)
    await tb.write(REGS.IRQ_STATUS, REGS.IRQ_ALL, expect_error=False)
    await tb.write(REGS.IRQ_ENABLE, 0, expect_error=False)
    image = chain_frames(2, 1, 64, 16, seed)[0]
    tb.camera.send(malformed_beats(image, "missing_start", rng)[0])
    while tb.camera.pending():
        await tb.wait_cycles(16)
    await tb.wait_cycles(20)
    status = await tb.read_ok(REGS.IRQ_STATUS)
    tb.checker.expect(status & REGS.IRQ_MALFORMED, tb.cycle, f"IRQ_STATUS {status:#x} after a missing start")
    tb.checker.expect(tb.irq.get() == 0, tb.cycle, "irq high with IRQ_ENABLE clear")
    await tb.write(REGS.IRQ_ENABLE, REGS.IRQ_MALFORMED, expect_error=False)
    await tb.wait_cycles(2)
    tb.checker.expect(tb.irq.get() == 1, tb.cycle, "irq low with MALFORMED set and enabled")
    await tb.write(REGS.IRQ_STATUS, REGS.IRQ_ALL & ~REGS.IRQ_MALFORMED, expect_error=False)
    await tb.wait_cycles(2)
    tb.checker.expect(tb.irq.get() == 1, tb.cycle, "W1C of other bits cleared MALFORMED")
    await tb.write(REGS.IRQ_STATUS, REGS.IRQ_MALFORMED, expect_error=False)
    await tb.wait_cycles(2)
    tb.checker.expect(tb.irq.get() == 0, tb.cycle, "irq still high after W1C")
    await compare_all(tb, "end")
    tb.report_errors()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def version_reads_release(dut):
    """VERSION reads release 1.3 (rotating-frame tracking) through the header's fields, and writes to it are refused"""
    tb = PxtTb(dut, seed_from_env(1102))
    await tb.start()
    release = (1, 3)
    value = await tb.read_ok(REGS.VERSION)
    major = REGS.field(value, REGS.VERSION_MAJOR_MASK)
    minor = REGS.field(value, REGS.VERSION_MINOR_MASK)
    dut._log.info("VERSION %#010x: release %d.%d", value, major, minor)
    tb.checker.expect((major, minor) == release, tb.cycle, f"VERSION {value:#x} reads release {major}.{minor}")
    tb.checker.expect(value == REGS.VERSION_VALUE, tb.cycle, f"VERSION {value:#x}, header {REGS.VERSION_VALUE:#x}")
    tb.checker.expect(REGS.VERSION_MAJOR_SHIFT == 16 and REGS.VERSION_MINOR_SHIFT == 0, tb.cycle,
                      "header field shifts differ from the interface chapter")
    transfer = await tb.write(REGS.VERSION, 0x00020001, mirror=False)
    again = await tb.read_ok(REGS.VERSION)
    tb.checker.expect(transfer.slverr == 1 and again == value, tb.cycle,
                      f"VERSION write: pslverr {transfer.slverr}, then reads {again:#x}")
    tb.report_errors()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def motion_reset_values(dut):
    """The micromotion registers and STATE_RATE read the header's reset values, the
    ROUNDS value 3 and a rate above 7 are refused, and a window write is refused"""
    tb = PxtTb(dut, seed_from_env(1103))
    await tb.start()
    for name, (addr, want) in motion_resets().items():
        value = await tb.read_ok(addr)
        dut._log.info("%s at %#05x reads %#010x after reset", name, addr, value)
        tb.checker.expect(value == want, tb.cycle, f"{name} {value:#x} after reset, header {want:#x}")
    checks = ((REGS.MOTION_CTRL, 3 << REGS.MOTION_CTRL_ROUNDS_SHIFT, REGS.MOTION_CTRL_RESET),
              (REGS.MOTION_RATE, (REGS.MOTION_RATE_MAX + 1) << REGS.MOTION_RATE_SHIFT(2),
               REGS.MOTION_RATE_RESET),
              (REGS.TRACK_LEVEL(5, REGS.TRACK_LEVEL_BRIGHT), 0x1234, None))
    for addr, value, keep in checks:
        transfer = await tb.write(addr, value, mirror=False)
        tb.checker.expect(transfer.slverr == 1, tb.cycle, f"write {value:#x} to {addr:#05x} taken")
        if keep is not None:
            again = await tb.read_ok(addr)
            tb.checker.expect(again == keep, tb.cycle, f"{addr:#05x} reads {again:#x} after a refused write")
    tb.report_errors()
