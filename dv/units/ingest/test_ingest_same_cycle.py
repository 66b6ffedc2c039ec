"""Ingest: an ENABLE change in the cycle of a tuser pixel and in the cycle before it."""

import random

import cocotb

from ingest_env import IngestEnv
from ingest_model import frame_beats, random_cfg

SEED = 20261220
WIDTH, HEIGHT = 16, 8


async def enable_at_start(dut, salt, before, after, same_cycle):
    """Send frames A and B with ENABLE at before. ENABLE changes to after either in
    the cycle after A's tuser pixel is taken (a register write whose access phase
    is the pixel's cycle) or in that pixel's own cycle (a write one cycle earlier)."""
    rng = random.Random(SEED + salt)
    env = IngestEnv(dut, SEED + salt, random_cfg(rng, WIDTH, HEIGHT))
    await env.start()
    env.set_enable(before)
    for _ in range(4):
        await env.step()

    marks = {}

    def change(e):
        marks["cycle"] = e.cycle
        marks["taken"] = list(e.taken)
        e.set_enable(after)

    first = frame_beats(env.rng, WIDTH, HEIGHT)
    if same_cycle:
        env.send(first[:1] + [change] + first[1:])
    else:
        env.send([change] + first)
    env.send(frame_beats(env.rng, WIDTH, HEIGHT))
    await env.run()

    # Place the change against the tuser handshake
    if same_cycle:
        tuser_cycle = marks["taken"][-1]
        expected = tuser_cycle + 1
    else:
        tuser_cycle = env.taken[len(marks["taken"])]
        expected = tuser_cycle
    assert marks["cycle"] == expected, \
        f"ENABLE changed at {marks['cycle']}, tuser taken at {tuser_cycle}"
    dut._log.info("ENABLE %d -> %d at cycle %d, tuser of frame A taken at cycle %d",
                  before, after, marks["cycle"], tuser_cycle)
    env.check(f"enable {before} to {after}")
    return env


@cocotb.test()
async def test_set_in_tuser_cycle(dut):
    """The pixel sees ENABLE 0: frame A is dropped uncounted, frame B runs."""
    env = await enable_at_start(dut, 1, before=0, after=1, same_cycle=True)
    assert env.counts["seen"] == 1 and env.counts["accepted"] == 1, f"{env.counts}"
    assert not env.errors, f"errors {env.errors}"
    assert [c[0] for c in env.ctx] == [0], f"contexts {env.ctx}"


@cocotb.test()
async def test_set_before_tuser_cycle(dut):
    """The pixel sees ENABLE 1: frames A and B run."""
    env = await enable_at_start(dut, 2, before=0, after=1, same_cycle=False)
    assert env.counts["seen"] == 2 and env.counts["accepted"] == 2, f"{env.counts}"
    assert not env.errors, f"errors {env.errors}"


@cocotb.test()
async def test_clear_in_tuser_cycle(dut):
    """The pixel sees ENABLE 1: frame A starts and completes, frame B is dropped."""
    env = await enable_at_start(dut, 3, before=1, after=0, same_cycle=True)
    assert env.counts["seen"] == 1 and env.counts["accepted"] == 1, f"{env.counts}"
    assert not env.errors, f"errors {env.errors}"
    assert [c[0] for c in env.ctx] == [0], f"contexts {env.ctx}"


@cocotb.test()
async def test_clear_before_tuser_cycle(dut):
    """The pixel sees ENABLE 0: neither frame starts."""
    env = await enable_at_start(dut, 4, before=1, after=0, same_cycle=False)
    assert env.counts["seen"] == 0 and env.counts["accepted"] == 0, f"{env.counts}"
    assert not env.errors and not env.writes, f"errors {env.errors}"
