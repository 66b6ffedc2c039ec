"""Template table under traffic and species configuration committed in flight"""

import cocotb

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import frames, scene, species_psf_word
from env.tb import mode_word, seed_from_env, template_address, tmpl_word


def templates_of(sizes, sigmas):
    return {k: frames.template_coefficients(size, sigma) for k, (size, sigma) in enumerate(zip(sizes, sigmas))}


async def wait_capture(tb):
    """Poll STATUS until the pending commit is captured; the cycle it was seen."""
    while True:
        status = await tb.read_ok(REGS.STATUS)
        if status is not None and not status & REGS.STATUS_COMMIT_PENDING:
            return tb.cycle


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def template_writes_during_traffic(dut):
    """Writes to the free set while frames run are taken; writes to the set a frame still uses are refused"""
    seed = seed_from_env(1501)
    width, height = 64, 16
    images, _ = scene("chain", n_ions=4, n_frames=8, height=height, width=width, seed=seed)
    tb, host = await bring_up(dut, seed, width, height, 4)
    for image in images[:4]:
        tb.camera.send(frame_beats(image))

    # Load a wider template into the free set while the frames run
    wider = templates_of((9,), (1.6,))
    while len(tb.camera.taken) < width * height // 2:
        await tb.wait_cycles(8)
    await tb.load_templates(wider)
    accepted = await tb.read_ok(REGS.CNT_TMPL_REFUSED)
    tb.checker.expect(accepted == 0, tb.cycle, f"CNT_TMPL_REFUSED {accepted} after writes to the free set")
    for row, col in ((4, 4), (0, 8), (8, 0)):
        got = await tb.read_table(template_address(0, row, col))
        want, _ = tb.model.read(template_address(0, row, col))
        tb.checker.expect(got == want, tb.cycle, f"template ({row}, {col}) reads {got:#x}, model {want:#x}")

    # Commit in the middle of a frame, then write as soon as the capture is seen
    tb.camera.send(frame_beats(images[4]))
    while len(tb.camera.taken) < 4 * width * height + width * height // 2:
        await tb.wait_cycles(1)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    captured = await wait_capture(tb)
    tb.sync_model()
    old_set = tb.model.tmpl_set ^ 1
    tb.model.sets_in_flight = {old_set}
    transfer = await tb.write(template_address(0, 4, 4), 0x1234, expect_error=True)
    tb.model.sets_in_flight = set()
    dut._log.info("capture seen at cycle %d, write to set %d ended at cycle %d with pslverr %d",
                  captured, old_set, tb.cycle, transfer.slverr)
    refused = await tb.read_ok(REGS.CNT_TMPL_REFUSED)
    status = await tb.read_ok(REGS.IRQ_STATUS)
    tb.checker.expect(refused == 1, tb.cycle, f"CNT_TMPL_REFUSED {refused} after one refused write")
    tb.checker.expect(status & REGS.IRQ_TMPL_REFUSED, tb.cycle, f"IRQ_STATUS {status:#x} without TMPL_REFUSED")
    got = await tb.read_table(template_address(0, 4, 4))
    tb.checker.expect(got != 0x1234, tb.cycle, "the refused write changed the coefficient")

    # Once every frame is done, the same set takes writes again
    await drain(tb, host)
    await tb.load_templates(templates_of((9,), (1.2,)))
    for image in images[5:]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def species_and_sizes_committed_in_flight(dut):
    """One 9x9 species to two species of 7x7 and 5x5, committed half way through a frame"""
    seed = seed_from_env(1502)
    species = (0, 1, 0, 1)
    images, truths = scene("species", species=species, n_frames=7, height=32, width=96, seed=seed)
    width, height = 96, 32
    tb, host = await bring_up(dut, seed, width, height, 4, extra=((REGS.ACQUIRE, 0x00030400),))
    for image in images[:2]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)

    # New set in the free half, then the commit while frame 2 is half in
    sizes = (7, 5, 9, 9)
    await tb.load_templates(templates_of(sizes[:2], frames.SPECIES_SIGMA[:2]))
    tb.camera.send(frame_beats(images[2]))
    while len(tb.camera.taken) < 2 * width * height + width * height // 2:
        await tb.wait_cycles(1)
    await tb.write(REGS.SH_MODE, mode_word(4, 0, 2, 1), expect_error=False)
    await tb.write(REGS.SH_TMPL, tmpl_word(sizes), expect_error=False)
    await tb.write(REGS.SH_PSF, species_psf_word(2), expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    for image in images[3:]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)

    configs = {number: frame.ctx["cfg"] for number, frame in tb.ions.frames.items()}
    for number in sorted(configs):
        cfg = configs[number]
        dut._log.info("frame %d: %d species, sizes %s, set %d", number, cfg["species_count"],
                      cfg["tmpl_size"], cfg["tmpl_set"])
    tb.checker.expect(configs[2]["species_count"] == 1 and configs[3]["species_count"] == 2, tb.cycle,
                      "the frame in flight did not keep its species count, or the next did not take the new one")
    tb.checker.expect(configs[3]["tmpl_size"][:2] == [7, 5], tb.cycle, f"sizes {configs[3]['tmpl_size']}")
    seen = [[(words[5 + 2 * site] >> 38) & 3 for site in range(4)] for _, _, words in host.records]
    dut._log.info("species by record %s", seen)
    tb.checker.expect(all(row == [0, 0, 0, 0] for row in seen[:3]), tb.cycle, "a one-species frame reported species 1")
    tb.checker.expect(seen[-1] == list(species), tb.cycle, f"last record species {seen[-1]}, chain {list(species)}")
    await finish(tb, host)
