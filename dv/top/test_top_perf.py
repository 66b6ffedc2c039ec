"""Record latency and pixel throughput"""

import time

import cocotb

from env.camera import frame_beats
from env.flow import bring_up, drain, finish, watch_head
from env.scene import chain_frames
from env.tb import seed_from_env


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def record_latency_128x32(dut):
    """Cycles from a frame's last pixel to RING_HEAD moving, one frame at a time"""
    seed = seed_from_env(901)
    width, height, ions, frames = 128, 32, 8, 6
    tb, host = await bring_up(dut, seed, width, height, ions, poll_cycles=2000)
    changes, stop = [], []
    cocotb.start_soon(watch_head(tb, changes, stop))
    latencies = []
    for number, image in enumerate(chain_frames(ions, frames, width, height, seed)):
        tb.camera.send(frame_beats(image))
        while tb.camera.pending():
            await tb.wait_cycles(16)
        last_pixel = tb.camera.taken_cycles[-1]
        while len(changes) <= number:
            await tb.wait_cycles(4)
        published = changes[number][0]
        latencies.append(published - last_pixel)
        dut._log.info("frame %d: last pixel at cycle %d, RING_HEAD %d seen at cycle %d: %d cycles",
                      number, last_pixel, changes[number][1], published, published - last_pixel)
        await tb.wait_cycles(100)
    stop.append(True)
    dut._log.info("record latency on %dx%d with %d ions: min %d, max %d, mean %.1f cycles "
                  "(RING_HEAD polled every 2 to 3 cycles)", width, height, ions, min(latencies),
                  max(latencies), sum(latencies) / len(latencies))
    await drain(tb, host)
    await finish(tb, host)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def throughput_512x64(dut):
    """Back-to-back 512x64 frames without blanking: tready stays high"""
    seed = seed_from_env(902)
    width, height, ions, frames = 512, 64, 8, 4
    tb, host = await bring_up(dut, seed, width, height, ions, poll_cycles=1000, watchdog_cycles=400_000)
    started = time.time()
    beats = []
    for image in chain_frames(ions, frames, width, height, seed):
        beats += frame_beats(image)
    tb.camera.send(beats)
    await tb.wait_cycles(1)
    tb.camera.measure = True
    first = tb.cycle
    while tb.camera.pending():
        await tb.wait_cycles(256)
    tb.camera.measure = False
    cycles = tb.camera.taken_cycles[-1] - tb.camera.taken_cycles[0] + 1
    dut._log.info("%d pixels in %d cycles from cycle %d; tready low for %d cycles (first at %s); %.1f s",
                  len(beats), cycles, first, tb.camera.ready_low_cycles, tb.camera.ready_low_first,
                  time.time() - started)
    tb.checker.expect(tb.camera.ready_low_cycles == 0, tb.cycle,
                      f"tready dropped for {tb.camera.ready_low_cycles} cycles, first at {tb.camera.ready_low_first}")
    await drain(tb, host, limit=200_000)
    dut._log.info("run took %.1f s of wall time", time.time() - started)
    await finish(tb, host)
