"""Shadow commit while a frame is in flight"""

import cocotb

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import chain_frames
from env.tb import mode_word, seed_from_env


def window(width, height):
    return (width << REGS.WIN_WIDTH_SHIFT) | (height << REGS.WIN_HEIGHT_SHIFT)


async def commit_in_flight(dut, seed, before, after):
    """Send a frame of the old set, commit the new set halfway through it, then frames of the new set.

    before and after are (width, height, ions)."""
    width, height, ions = before
    new_width, new_height, new_ions = after
    tb, host = await bring_up(dut, seed, width, height, ions, camera_gap=0.02)
    old_images = chain_frames(ions, 2, width, height, seed)
    new_images = chain_frames(new_ions, 3, new_width, new_height, seed + 1)
    tb.camera.send(frame_beats(old_images[0]))
    await drain(tb, host)

    # Commit halfway through the second frame of the old set
    tb.camera.measure = True
    tb.camera.send(frame_beats(old_images[1]))
    for image in new_images:
        tb.camera.send(frame_beats(image))
    while len(tb.camera.taken) < width * height + width * height // 2:
        await tb.wait_cycles(1)
    await tb.write(REGS.SH_WIN_SIZE, window(new_width, new_height), expect_error=False)
    await tb.write(REGS.SH_MODE, mode_word(new_ions), expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    dut._log.info("cycle %d: commit written with %d beats of the frame taken", tb.cycle,
                  len(tb.camera.taken) - width * height)
    status = await tb.read_ok(REGS.STATUS)
    active = await tb.read_ok(REGS.ACT_WIN_SIZE)
    in_flight = len(tb.camera.taken) < 2 * width * height
    tb.checker.expect(in_flight, tb.cycle, "the frame ended before the commit could be checked")
    tb.checker.expect(status & REGS.STATUS_COMMIT_PENDING and status & REGS.STATUS_FRAME_ACTIVE, tb.cycle,
                      f"STATUS {status:#x} while a commit waits on a frame in flight")
    tb.checker.expect(active == window(width, height), tb.cycle,
                      f"ACT_WIN_SIZE {active:#x} changed before the frame boundary")

    await drain(tb, host)
    tb.camera.measure = False
    dut._log.info("tready low for %d cycles around the capture (first at cycle %s)",
                  tb.camera.ready_low_cycles, tb.camera.ready_low_first)
    tb.checker.expect(tb.camera.ready_low_cycles >= 1, tb.cycle, "no tready low cycle for the capture")
    active = await tb.read_ok(REGS.ACT_WIN_SIZE)
    mode = await tb.read_ok(REGS.ACT_MODE)
    tb.checker.expect(active == window(new_width, new_height) and mode == mode_word(new_ions), tb.cycle,
                      f"active set {active:#x} {mode:#x} after the boundary")
    ion_counts = [(words[0] >> 32) & 0xFF for _, _, words in host.records]
    dut._log.info("ION_COUNT of the records: %s", ion_counts)
    tb.checker.expect(ion_counts == [ions, ions] + [new_ions] * len(new_images), tb.cycle,
                      f"record ION_COUNT {ion_counts}")
    await finish(tb, host)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def commit_ion_count_in_flight(dut):
    """ION_COUNT 6 to 4 and a smaller window, committed mid-frame"""
    await commit_in_flight(dut, seed_from_env(501), (128, 32, 6), (96, 24, 4))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def commit_width_in_flight(dut):
    """WIDTH 128 to 80 with the same ION_COUNT, committed mid-frame"""
    await commit_in_flight(dut, seed_from_env(502), (128, 32, 5), (80, 32, 5))
