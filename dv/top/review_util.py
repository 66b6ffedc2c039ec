"""Helpers for the random and design-review tests"""

import sys

import numpy as np
from cocotb.triggers import RisingEdge, Timer

from env.regs import REGS, REPO_ROOT
from env.scoreboard import compare_events_exact, compare_records, describe_event, event_source

_MODEL = str(REPO_ROOT / "dv" / "model")
if _MODEL not in sys.path:
    sys.path.insert(0, _MODEL)

import frames
import pxt_model  # noqa: F401  (the tests take the model from here, after the path is set)


def as_tuples(beats):
    """Beats from dv/model/frames.py as plain (tdata, tuser, tlast) tuples."""
    return [tuple(int(value) for value in row) for row in beats]


def model_frame_beats(image):
    return as_tuples(frames.frame_beats(image))


def model_malformed_beats(image, cause, line=1, column=5):
    return as_tuples(frames.malformed_beats(image, cause, line, column))


def vanishing_chain(n_ions, n_frames, width, height, seed, vanish):
    """A still chain in which ion i emits nothing from frame vanish[i] on."""
    rng = np.random.default_rng(seed)
    margin = 12.0
    spacing = (width - 2 * margin) / max(n_ions - 1, 1)
    base_x = margin + spacing * np.arange(n_ions)
    base_y = np.full(n_ions, height / 2)
    photons = rng.uniform(1500.0, 5000.0, n_ions)
    sigma = float(rng.uniform(1.2, 2.0))
    background = float(rng.uniform(2.0, 20.0))
    images = []
    for number in range(n_frames):
        x = base_x + rng.normal(0.0, 0.08, n_ions)
        y = base_y + rng.normal(0.0, 0.08, n_ions)
        emitted = photons * rng.uniform(0.9, 1.1, n_ions)
        for ion, first in vanish.items():
            if number >= first:
                emitted[ion] = 0.0
        truth = frames.Truth(x=x, y=y, photons=emitted, sigma=sigma, background=background)
        images.append(frames.render(truth, height, width, rng))
    return images


def check_before_reset(tb, host, old_model):
    """Records and events that left before a reset begin the old model's lists.

    A reset drops queued events and unpublished records, so only a prefix is
    required, per source of events."""
    seen = list(host.records)
    compare_records(tb, seen, old_model.records()[: len(seen)], label="records before reset")
    host.records.clear()
    for source in ("ingest", "track", "writer"):
        mine = [event for event in tb.sink.events if event_source(event) == source]
        model = [event for event in old_model.events() if event_source(event) == source][: len(mine)]
        compare_events_exact(tb, mine, model)
    tb.sink.events.clear()


def log_events(tb, events, label="event"):
    for number, event in enumerate(events):
        tb.log.info("%s %d: %s", label, number, describe_event(event))


def stall_cycles(tb, first_beat, last_beat=None):
    """Cycles in which a waiting beat was not taken, from beat first_beat on.

    Valid only for a camera without gaps, which offers a beat every cycle."""
    cycles = tb.camera.taken_cycles
    if last_beat is None:
        last_beat = len(cycles) - 1
    span = cycles[last_beat] - cycles[first_beat] + 1
    return span - (last_beat - first_beat + 1)


def start_cycles(tb, first_beat=0):
    """Cycles at which the beats carrying tuser were taken, from first_beat on."""
    taken = tb.camera.taken
    cycles = tb.camera.taken_cycles
    return [cycles[index] for index in range(first_beat, len(taken)) if taken[index][1]]


async def fail_one_burst(tb, low, high, response):
    """Answer the first burst whose address lies in [low, high) with response.

    The range is dropped as soon as that burst's address is taken, so a
    later record in the same slot is answered OKAY."""
    memory = tb.memory
    seen = len(memory.bursts)
    memory.error_ranges.append((low, high, response))
    while True:
        for burst in memory.bursts[seen:]:
            if low <= burst.addr < high:
                memory.error_ranges.remove((low, high, response))
                tb.log.info("cycle %d: burst %d at %#x answered %d", tb.cycle, burst.index, burst.addr, burst.resp)
                return burst
        seen = len(memory.bursts)
        await tb.wait_cycles(1)


async def pulse_reset_edges(tb, low_edges):
    """Pull rst_n low just after a rising edge and release it after low_edges more edges.

    Returns the cycle number of the last edge that saw rst_n low."""
    await RisingEdge(tb.dut.clk)
    await tb.assert_reset(offset_ns=0.5)
    for _ in range(low_edges):
        await RisingEdge(tb.dut.clk)
    await Timer(0.5, unit="ns")
    tb.rst_n.set(1)
    tb.log.info("cycle %d: rst_n released", tb.cycle)
    return tb.cycle


async def trace_ports(tb, names, cycles):
    """Log the named ports as sampled by each of the next rising edges."""
    handles = [getattr(tb.dut, name) for name in names]
    first = tb.cycle + 1
    for edge in range(cycles):
        await RisingEdge(tb.dut.clk)
        values = " ".join(f"{name}={handle.value}" for name, handle in zip(names, handles))
        tb.log.info("edge of cycle %d: %s", first + edge, values)


async def read_registers(tb, names):
    values = {}
    for name in names:
        values[name] = await tb.read_ok(getattr(REGS, name))
    return values
