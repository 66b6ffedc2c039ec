"""pxt_matcher internal FIFO levels under long fit-stream holds."""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from match_env import MatchEnv, MatchFrame
from match_scenes import gaussian_set, spot_codes

ACCEPT_ALL = -32768
RESULT_DEPTH = 4
STORE_LATENCY = 4
HOLD_CYCLES = 1500


class Levels:
    """Highest level of the tag and result FIFOs, and the cycles the result FIFO was full."""

    def __init__(self, dut):
        self.dut = dut
        self.tag = 0
        self.result = 0
        self.full_cycles = 0
        self.running = True

    async def watch(self):
        load = self.dut.u_load.u_tag_fifo
        out = self.dut.u_out.u_result_fifo
        while self.running:
            await RisingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                continue
            self.tag = max(self.tag, int(load.count.value))
            self.result = max(self.result, int(out.count.value))
            if not int(out.in_ready.value):
                self.full_cycles += 1


def spread_frame(np_rng, species_count, size, label):
    """Eight separate ions on two rows, every row present from the start."""
    places = [(8 + 14 * k, 8) for k in range(4)] + [(8 + 14 * k, 34) for k in range(4)]
    spots = [(x, y, 1.5, 4000.0) for x, y in places]
    codes = spot_codes(44, 64, spots, np_rng, sky=10)
    candidates = sorted(((x, y, 900, 160) for x, y in places), key=lambda c: (c[1], c[0]))
    return MatchFrame(codes, candidates, species_count=species_count, tmpl_size=(size,) * 4,
                      tmpl_set=0, threshold=ACCEPT_ALL, label=label)


async def held_frame(env, levels, frame):
    """Send a frame with the fit stream held until four results wait, then let it through."""
    dut = env.dut
    env.fit_ready_prob = 0.0
    before = levels.full_cycles
    env.send(frame)
    dut._log.info("frame %s: fit stream held for %d cycles", frame.label, HOLD_CYCLES)
    await env.run(cycles=HOLD_CYCLES)
    held = levels.full_cycles - before
    dut._log.info("frame %s: result FIFO full for %d cycles of the hold, %d results at most",
                  frame.label, held, levels.result)
    env.fit_ready_prob = 0.5
    await env.run()
    return held


@cocotb.test()
async def test_result_fifo_full(dut):
    """Results of four windows wait while the fit SOF beat is held, and none is lost."""
    env = MatchEnv(dut, 51)
    await env.start()
    levels = Levels(dut)
    watcher = cocotb.start_soon(levels.watch())

    # Load the templates with the fit stream open
    env.load_templates(0, gaussian_set((9, 9, 9, 9)))
    env.load_templates(1, gaussian_set((7, 7, 7, 7)))
    await env.run()

    # Hold two frames at their SOF beat, then a frame under light backpressure
    np_rng = np.random.default_rng(51)
    full = []
    for species_count, size in ((1, 7), (4, 9)):
        frame = spread_frame(np_rng, species_count, size, f"held S={species_count} k={size}")
        full.append(await held_frame(env, levels, frame))
    env.fit_ready_prob = 0.3
    env.send(spread_frame(np_rng, 2, 5, "light backpressure"))
    await env.run()
    levels.running = False
    await RisingEdge(dut.clk)
    watcher.cancel()

    bad = env.check()
    dut._log.info("highest levels: %d read tags, %d results; full cycles per held frame %s",
                  levels.tag, levels.result, full)
    assert bad == 0, f"held frames: {bad} frames or protocol errors, first: {env.problems[0]}"
    assert all(len(frame.ions) == 8 for frame in env.frames), \
        f"ions per frame {[len(frame.ions) for frame in env.frames]}"
    assert levels.tag <= STORE_LATENCY, f"{levels.tag} read tags waited"
    assert all(cycles > 0 for cycles in full), f"result FIFO not full in a hold: {full}"
    assert levels.result == RESULT_DEPTH, f"{levels.result} results waited"
