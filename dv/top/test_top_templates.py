"""Template table over APB: read-back, and writes while frames are in flight"""

import random

import cocotb

from cal_setup import attach_flight
from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import chain_frames
from env.tb import default_templates, seed_from_env, template_address

WIDTH, HEIGHT, IONS = 64, 16, 3


def signed32(value):
    value &= 0xFFFF
    return (value - 0x10000 if value & 0x8000 else value) & 0xFFFFFFFF


async def active_set(tb):
    status = await tb.read_ok(REGS.STATUS)
    tb.checker.expect(not status & REGS.STATUS_COMMIT_PENDING, tb.cycle, "template access with a commit pending")
    return int(bool(status & REGS.STATUS_TMPL_SET))


async def table_write(tb, flight, target, addr, value, strobe=0xF):
    """One template write, judged by the frames in flight for its set in its setup cycle."""
    transfer = await tb.apb.transfer(addr, True, value, strobe)
    setup_cycle = transfer.start_cycle + 1
    busy = flight.busy(setup_cycle)
    row, col = (addr - REGS.TMPL_BASE) % 0x400 // 0x40, (addr - REGS.TMPL_BASE) % 0x40 // 4
    mapped = row < 9 and col < 9 and strobe == 0xF
    refused = mapped and target in busy
    want = int(refused or not mapped)
    tb.checker.expect(transfer.slverr == want, tb.cycle,
                      f"template write {value:#x} at {addr:#x}, setup in cycle {setup_cycle} with sets {sorted(busy)} "
                      f"in flight: pslverr {transfer.slverr}, expected {want}")
    if mapped and not refused:
        tb.checker.expect(transfer.wait_states >= 1, tb.cycle, f"template write at {addr:#x} without a wait state")
    elif transfer.wait_states:
        tb.checker.expect(False, tb.cycle, f"refused template write at {addr:#x} took {transfer.wait_states} wait states")

    # Mirror into the model with the later units' frames made known to it
    tb.sync_model()
    tb.model.sets_in_flight = set(busy)
    model_error = tb.model.write(addr, value, strobe) if strobe == 0xF else True
    tb.model.sets_in_flight = set()
    tb.checker.expect(int(bool(model_error)) == want, tb.cycle,
                      f"model pslverr {int(bool(model_error))} for the template write at {addr:#x}")
    return transfer.slverr == 0, refused


async def table_read(tb, addr):
    transfer = await tb.apb.transfer(addr, False)
    want, want_error = tb.model.read(addr)
    tb.checker.expect(transfer.slverr == int(bool(want_error)), tb.cycle,
                      f"template read at {addr:#x}: pslverr {transfer.slverr}, model {int(bool(want_error))}")
    if not want_error:
        tb.checker.expect(transfer.wait_states >= 1, tb.cycle, f"template read at {addr:#x} without a wait state")
    return transfer.rdata if not transfer.slverr else None, want


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def template_readback(dut):
    """Random coefficients in every species, unmapped cells and partial strobes, read back"""
    seed = seed_from_env(701)
    rng = random.Random(seed)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS)
    flight = attach_flight(tb)
    target = 1 - await active_set(tb)
    cells = [(species, row, col) for species in range(4) for row in range(9) for col in range(9)]
    chosen = rng.sample(cells, 80)
    for species, row, col in chosen:
        await table_write(tb, flight, target, template_address(species, row, col), rng.getrandbits(32))
    for species, row, col in rng.sample(chosen, len(chosen)):
        addr = template_address(species, row, col)
        value, want = await table_read(tb, addr)
        tb.checker.expect(value == want, tb.cycle, f"coefficient ({species}, {row}, {col}) reads {value}, "
                                                   f"model {want:#x}")
    dut._log.info("%d coefficients written and read back in set %d", len(chosen), target)

    # Unmapped cells and partial strobes answer pslverr and count nothing
    for species in range(4):
        for row, col in ((9, 0), (0, 9), (15, 15)):
            await table_write(tb, flight, target, REGS.TMPL(species, row, col), rng.getrandbits(32))
            await table_read(tb, REGS.TMPL(species, row, col))
    for strobe in (0x1, 0x3, 0xE):
        await table_write(tb, flight, target, REGS.TMPL(0, 0, 0), rng.getrandbits(32), strobe)
    value, _ = await table_read(tb, REGS.TMPL(0, 0, 0))
    refused = await tb.read_ok(REGS.CNT_TMPL_REFUSED)
    tb.checker.expect(refused == 0, tb.cycle, f"CNT_TMPL_REFUSED {refused} with nothing in flight")

    # Put the bring-up templates back, then run frames on them after a commit
    await tb.load_templates(default_templates())
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0)
    for image in chain_frames(IONS, 3, WIDTH, HEIGHT, seed):
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    await finish(tb, host)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def template_writes_during_traffic(dut):
    """Writes taken while the inactive set is free, refused while a frame of it is in flight"""
    seed = seed_from_env(702)
    rng = random.Random(seed)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, camera_gap=0.05, result_ready=0.8)
    flight = attach_flight(tb)
    templates = default_templates()[0]
    images = chain_frames(IONS, 10, WIDTH, HEIGHT, seed)

    # Give species 1, unused by the frames, known values in both sets
    for _ in range(2):
        target = 1 - await active_set(tb)
        for row in range(9):
            for col in range(9):
                await table_write(tb, flight, target, template_address(1, row, col), 0x7F00 + 9 * row + col)
        await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
        await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0)
    for image in images[:5]:
        tb.camera.send(frame_beats(image))

    # The inactive set is free while frames run on the active one
    target = 1 - await active_set(tb)
    accepted = 0
    for _ in range(40):
        row, col = rng.randrange(9), rng.randrange(9)
        taken, _ = await table_write(tb, flight, target, template_address(0, row, col), int(templates[row][col]))
        accepted += taken
        await tb.wait_cycles(rng.randrange(5, 60))
    tb.checker.expect(accepted == 40, tb.cycle, f"{40 - accepted} writes refused while their set was free")
    dut._log.info("cycle %d: 40 writes to the free set %d during traffic", tb.cycle, target)

    # Commit while a frame arrives: the old set is then inactive and still in use
    while len(tb.camera.taken) < 3 * WIDTH * HEIGHT + WIDTH * HEIGHT // 2:
        await tb.wait_cycles(8)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    await tb.wait_status(REGS.STATUS_COMMIT_PENDING, 0, poll=1)
    old_set = target ^ 1
    tb.checker.expect(1 - await active_set(tb) == old_set, tb.cycle, "commit did not flip the template set")
    for image in images[5:]:
        tb.camera.send(frame_beats(image))
    attempts = []
    first_taken = None
    cells = [(1, row, col) for row in range(9) for col in range(9)]
    for species, row, col in cells:
        value = rng.getrandbits(16)
        taken, refused = await table_write(tb, flight, old_set, template_address(species, row, col), value)
        attempts.append(((species, row, col), value, taken, tb.cycle))
        if taken and first_taken is None:
            first_taken = tb.cycle
        await tb.wait_cycles(rng.randrange(10, 120))
    refusals = sum(1 for _, _, taken, _ in attempts if not taken)
    dut._log.info("after the commit: %d writes refused, first taken in cycle %s", refusals, first_taken)
    tb.checker.expect(not attempts[0][2], tb.cycle, "write to the old set accepted right after the commit")
    tb.checker.expect(first_taken is not None, tb.cycle, "no write accepted once the old set was free")
    await drain(tb, host)

    # Refused writes left nothing behind, accepted ones hold their value
    for (species, row, col), value, taken, _ in attempts:
        read, want = await table_read(tb, template_address(species, row, col))
        tb.checker.expect(read == want, tb.cycle, f"coefficient ({species}, {row}, {col}) reads {read}, "
                                                  f"model {want}")
        if taken:
            tb.checker.expect(read == signed32(value), tb.cycle,
                              f"accepted write {value:#x} at ({species}, {row}, {col}) reads back {read}")
    status = await tb.read_ok(REGS.IRQ_STATUS)
    tb.checker.expect(bool(status & REGS.IRQ_TMPL_REFUSED) == bool(refusals), tb.cycle,
                      f"IRQ_STATUS {status:#x} after {refusals} refusals")
    await finish(tb, host)
