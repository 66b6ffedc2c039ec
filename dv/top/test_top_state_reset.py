"""Reset in mid-frame with discrimination on, and an access in the first cycle after it"""

import cocotb

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import SCENE_REGISTERS, SCENE_SETUP
from env.state import NEVER_LOST, chain_positions, expected_levels, gate_registers, readout_frames, state_registers
from state_track_util import reset_then_read, run_seed

WIDTH, HEIGHT, IONS = 64, 16, 3


def scene(seed, count):
    x, y = chain_positions(IONS, WIDTH, HEIGHT)
    images, _, background = readout_frames(x, y, count, WIDTH, HEIGHT, seed, sigma=1.2, readout=(80.0, 200.0),
                                           background=(2.0, 5.0))
    dark, bright = expected_levels(140.0, background, 1.2, 5, error=(0.3, 0.3))
    registers = state_registers(aperture=5, rate=1, dark=dark, bright=bright, band=(16 * 20, 16 * 300))
    return images, ((REGS.TRACK_COAST, NEVER_LOST),) + gate_registers(IONS) + registers


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def reset_mid_frame_then_access(dut):
    """Reset half way through a frame whose aperture rows are being read; STATE_APERTURE read and a pixel in cycle 1"""
    seed = run_seed(2401)
    images, extra = scene(seed, 11)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, extra=extra, camera_gap=0.03)
    for image in images[:5]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    tb.camera.send(frame_beats(images[5]))
    first = 6 * WIDTH * HEIGHT
    while len(tb.camera.taken) < first - WIDTH * HEIGHT // 3:
        await tb.wait_cycles(1)

    # Reset with the frame's last third still to come
    read = await reset_then_read(tb, host, REGS.STATE_APERTURE, "STATE_APERTURE", images[6])
    want, _ = tb.model.read(REGS.STATE_APERTURE)
    tb.checker.expect(read.rdata == want and read.slverr == 0, tb.cycle,
                      f"STATE_APERTURE after reset: {read.rdata} slverr {read.slverr}, reset value {want:#x}")
    while tb.camera.pending():
        await tb.wait_cycles(16)

    # Every state register and the counter at reset, then the same scene again
    for addr in (REGS.STATE_ENABLE, REGS.STATE_WEIGHT, REGS.STATE_RATE, REGS.STATE_DARK(0), REGS.STATE_BRIGHT(3),
                 REGS.STATE_BAND(1), REGS.CNT_STATE_DROPPED):
        value = await tb.read_ok(addr)
        want, _ = tb.model.read(addr)
        tb.checker.expect(value == want, tb.cycle, f"register {addr:#x} = {value} after reset, reset value {want:#x}")

    # Refused writes change nothing, in the block as in the model
    for addr, value in ((REGS.STATE_APERTURE, 0x5554), (REGS.STATE_APERTURE, 0xB555), (REGS.STATE_BAND(2), 0x00100020)):
        await tb.write(addr, value, expect_error=True)
    await tb.write(REGS.STATE_ENABLE, 0x1, strobe=0x1, expect_error=True)
    for addr in (REGS.STATE_APERTURE, REGS.STATE_BAND(2), REGS.STATE_ENABLE):
        value = await tb.read_ok(addr)
        want, _ = tb.model.read(addr)
        tb.checker.expect(value == want, tb.cycle, f"register {addr:#x} = {value} after a refused write, model {want:#x}")
    host.start()
    await tb.configure(WIDTH, HEIGHT, IONS, ring_slots=tb.ring_slots, cal_offset=SCENE_SETUP["cal_offset"],
                       extra=SCENE_REGISTERS + extra)
    for image in images[7:]:
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    await finish(tb, host)
