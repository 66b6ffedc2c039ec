"""Malformed frames of every kind under gaps and backpressure"""

import random

import cocotb

from env.camera import CAUSE, COUNTER, MALFORMED_KINDS, frame_beats, malformed_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import chain_frames
from env.scoreboard import KIND_ERROR, describe_event
from env.tb import seed_from_env

WIDTH, HEIGHT, IONS = 64, 16, 3


async def run_malformed(dut, seed, kinds, **options):
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS, **options)
    rng = random.Random(seed)
    images = iter(chain_frames(IONS, 2 * len(kinds) + 2, WIDTH, HEIGHT, seed))

    # Send one clean frame, then each fault followed by a clean frame
    tb.camera.send(frame_beats(next(images)))
    for kind in kinds:
        beats, where = malformed_beats(next(images), kind, rng)
        dut._log.info("cycle %d: queue %s at line %d pixel %d, then a clean frame", tb.cycle, kind, *where)
        tb.camera.send(beats)
        tb.camera.send(frame_beats(next(images)))
        while tb.camera.pending() > 2 * WIDTH * HEIGHT:
            await tb.wait_cycles(128)
    accepted, records, overflow = await drain(tb, host)
    dut._log.info("cycle %d: %d accepted, %d records, %d overflows", tb.cycle, accepted, records, overflow)

    # Count the faults and error causes directly, apart from the model
    expected_accepted = 1 + len(kinds) + kinds.count("extra_line")
    tb.checker.expect(accepted == expected_accepted, tb.cycle,
                      f"{accepted} frames accepted, {expected_accepted} expected")
    for counter in sorted(set(COUNTER.values())):
        want = sum(1 for kind in kinds if COUNTER[kind] == counter)
        value = await tb.read_ok(getattr(REGS, counter))
        tb.checker.expect(value == want, tb.cycle, f"{counter} = {value}, {want} injected")
    causes = [(event >> 32) & 0xF for event in tb.sink.events if event >> 60 == KIND_ERROR]
    tb.checker.expect(causes == [CAUSE[kind] for kind in kinds], tb.cycle,
                      f"error causes {causes}, injected {[CAUSE[kind] for kind in kinds]}")
    status = await tb.read_ok(REGS.IRQ_STATUS)
    tb.checker.expect(bool(status & REGS.IRQ_MALFORMED), tb.cycle, f"IRQ_STATUS {status:#x} without MALFORMED")
    for event in tb.sink.events:
        dut._log.info("event %s", describe_event(event))
    await finish(tb, host)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def malformed_every_kind(dut):
    """Each fault once, with camera gaps and AXI and result backpressure"""
    await run_malformed(dut, seed_from_env(201), list(MALFORMED_KINDS), camera_gap=0.1, awready=0.5,
                        wready=0.6, b_latency=(2, 20), result_ready=0.5)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def malformed_random_mix(dut):
    """A seeded mix of faults, back to back with no camera gaps"""
    rng = random.Random(202)
    kinds = [rng.choice(MALFORMED_KINDS) for _ in range(10)]
    await run_malformed(dut, seed_from_env(202), kinds, result_ready=0.8)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def disabled_frames_discarded(dut):
    """With ENABLE clear, frames are taken and discarded without a count"""
    seed = seed_from_env(203)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS)
    images = chain_frames(IONS, 4, WIDTH, HEIGHT, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)
    await tb.write(REGS.CTRL, 0, expect_error=False)
    tb.camera.measure = True
    tb.camera.send(frame_beats(images[1]))
    tb.camera.send(malformed_beats(images[2], "missing_start", random.Random(seed))[0])
    while tb.camera.pending():
        await tb.wait_cycles(32)
    tb.camera.measure = False
    tb.checker.expect(tb.camera.ready_low_cycles == 0, tb.cycle,
                      f"tready low for {tb.camera.ready_low_cycles} cycles while disabled")
    seen = await tb.read_ok(REGS.CNT_FRAMES_SEEN)
    tb.checker.expect(seen == 1, tb.cycle, f"CNT_FRAMES_SEEN {seen} after disabled frames")
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE, expect_error=False)
    tb.camera.send(frame_beats(images[3]))
    await drain(tb, host)
    await finish(tb, host)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def enable_in_mid_frame(dut):
    """ENABLE set while a discarded frame is still arriving: its remaining pixels carry no tuser"""
    seed = seed_from_env(204)
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, IONS)
    images = chain_frames(IONS, 3, WIDTH, HEIGHT, seed)
    tb.camera.send(frame_beats(images[0]))
    await drain(tb, host)
    await tb.write(REGS.CTRL, 0, expect_error=False)
    start = len(tb.camera.taken)
    tb.camera.send(frame_beats(images[1]))
    tb.camera.send(frame_beats(images[2]))
    while len(tb.camera.taken) < start + WIDTH * HEIGHT // 2:
        await tb.wait_cycles(1)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE, expect_error=False)
    dut._log.info("cycle %d: ENABLE set %d pixels into a discarded frame", tb.cycle, len(tb.camera.taken) - start)
    await drain(tb, host)
    await finish(tb, host)
