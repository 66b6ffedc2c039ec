"""pxt_perm against the brute-force search"""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import perm_model
from perm_bench import PermBench, pack_job, pack_site
from perm_brute import (DOUBLE_EXCHANGE, DOUBLE_SWAP, EV_ORDER_ACQUIRED, EV_ORDER_REPORT,
                        EV_REORDER, EXCHANGE, LINEAR, LOSS, MODE_2D, ROTATE_LEFT, ROTATE_RIGHT,
                        SWAP, Job, Site, code_fields, make_code)
from perm_stimulus import Crystal, readout, scored

SEED = int(os.environ.get("PXT_SEED", "1"))


def settings(**options):
    base = dict(acquire_margin=2000, acquire_frames=2, reorder_margin=3000, reorder_frames=2)
    base.update(options)
    return base


class Frames:
    """Frame numbers and job fields for one test."""

    def __init__(self, bench, mode=LINEAR, **options):
        self.bench = bench
        self.mode = mode
        self.number = 0x100
        self.options = settings(**options)

    async def send(self, beats, clear=0, **options):
        fields = dict(self.options)
        fields.update(options)
        job = Job(frame_num=self.number, mode=self.mode, clear=clear, sites=len(beats), **fields)
        self.number += 1
        return await self.bench.frame(job, beats)


def expect(bench, condition, text):
    if not condition:
        bench.error(text)


def clean_read(species, rng):
    return readout(species, rng, spread=200)


async def acquire(frames, crystal, count=3):
    outcomes = []
    for _ in range(count):
        outcomes.append(await frames.send(crystal.beats(read=clean_read)))
    return outcomes


# Random sequences, every frame against the brute force
async def random_run(dut, mode, frames_total, max_sites, seed, p_valid, p_ready):
    rng = random.Random(seed)
    bench = PermBench(dut, dut._log, seed=seed, p_valid=p_valid, p_ready=p_ready)
    await bench.start()
    frames = Frames(bench, mode)
    crystal = Crystal(rng, [rng.randrange(2) for _ in range(rng.randint(2, max_sites))])
    clear = 1
    for n in range(frames_total):
        if n % 40 == 0:
            frames.options = settings(acquire_margin=rng.choice([0, 1500, 4000]),
                                      acquire_frames=rng.choice([0, 1, 2, 3]),
                                      reorder_margin=rng.choice([0, 2000, 6000]),
                                      reorder_frames=rng.choice([0, 1, 2, 3]))
            dut._log.info("frame %d: %s", n, frames.options)
        if rng.random() < 0.02:
            crystal = Crystal(rng, [rng.randrange(rng.choice([2, 4])) for _ in
                                    range(rng.randint(0, max_sites))])
            clear = 1
        roll = rng.random()
        count = len(crystal.species)
        if roll < 0.05 and count > 0:
            crystal.remove(rng.randrange(count))
        elif roll < 0.10 and count < max_sites:
            crystal.insert(rng.randint(0, count), rng.randrange(2))
        elif roll < 0.16 and count >= 2:
            crystal.swap(rng.randrange(count - 1))
        elif roll < 0.19 and count >= 3:
            a = rng.randrange(count - 2)
            crystal.swap(a)
            crystal.swap(a + 1)
        elif roll < 0.22 and count >= 2 and mode == MODE_2D:
            a, b = rng.sample(range(count), 2)
            crystal.swap(a, b)
        if rng.random() < 0.05 and crystal.species:
            crystal.dark ^= {rng.randrange(len(crystal.species))}
        if rng.random() < 0.2:
            def read(species, r):
                return scored([r.randint(-32768, 32767) for _ in range(4)])
        else:
            noise = rng.choice([2000, 6000, 12000])

            def read(species, r, noise=noise):
                return readout(species, r, spread=noise)
        beats = crystal.beats(read=read)
        if clear:
            for beat in beats:
                beat.fresh, beat.origin = 1, 0
        await frames.send(beats, clear=clear)
        clear = int(rng.random() < 0.01)
    await bench.drain(200)
    bench.finish()


@cocotb.test()
async def random_linear(dut):
    """Linear mode, up to 8 sites, every frame compared"""
    await random_run(dut, LINEAR, 500, 8, SEED * 101 + 1, p_valid=1.0, p_ready=1.0)


@cocotb.test()
async def random_linear_stalls(dut):
    """Linear mode with gaps in the beats and a slow answer taker"""
    await random_run(dut, LINEAR, 250, 8, SEED * 101 + 2, p_valid=0.6, p_ready=0.5)


@cocotb.test()
async def random_2d(dut):
    """2D mode, up to 12 tracks so that more than eight can be candidates"""
    await random_run(dut, MODE_2D, 400, 12, SEED * 101 + 3, p_valid=0.8, p_ready=1.0)


@cocotb.test()
async def empty_job(dut):
    """A job of no sites answers within 4 cycles"""
    rng = random.Random(SEED * 7 + 11)
    bench = PermBench(dut, dut._log)
    bench.check_empty = True
    await bench.start()
    frames = Frames(bench, acquire_frames=1)
    crystal = Crystal(rng, [0, 1, 1])
    await frames.send(crystal.beats(read=clean_read), clear=1)
    for mode in (LINEAR, MODE_2D, LINEAR):
        frames.mode = mode
        o = await frames.send([])
        dut._log.info("mode %d, no sites: answer after %d cycles", mode, o.cycles)
    frames.mode = LINEAR
    crystal.fresh = [1, 1, 1]
    await frames.send(crystal.beats(read=clean_read))
    await bench.drain(50)
    bench.finish()


@cocotb.test()
async def acquire_after_clear(dut):
    """A cleared chain acquires with order-acquired events and never a reorder"""
    rng = random.Random(SEED * 7 + 1)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, acquire_frames=3, acquire_margin=4000)
    crystal = Crystal(rng, [0, 1, 0, 1, 1, 0])
    outcomes = []
    for n in range(6):
        beats = crystal.beats(read=lambda s, r: readout(s, r, spread=500))
        outcomes.append(await frames.send(beats, clear=int(n == 0)))
    expect(bench, [o.acquired for o in outcomes] == [0, 0, 6, 0, 0, 0],
           f"acquisitions per frame {[o.acquired for o in outcomes]}, expected all six in frame 2")
    expect(bench, not any(o.declared for o in outcomes), "reorder during acquisition")
    crystal = Crystal(rng, [1, 1, 0])
    for n in range(4):
        beats = crystal.beats(read=lambda s, r: readout(s, r, spread=500))
        outcomes.append(await frames.send(beats, clear=int(n == 0), acquire_frames=0))
    expect(bench, [o.acquired for o in outcomes[-4:]] == [3, 0, 0, 0],
           "ACQUIRE frames of 0 acts as 1")
    await bench.drain()
    bench.finish()
    assert not [e for e in bench.events if e["kind"] == EV_REORDER]


@cocotb.test()
async def single_site_insert(dut):
    """A site inserted into a confirmed chain acquires alone"""
    rng = random.Random(SEED * 7 + 2)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=0, reorder_frames=1)
    crystal = Crystal(rng, [0, 1, 0, 1])
    clean = dict(read=lambda s, r: readout(s, r, spread=300))
    await acquire(frames, crystal)
    crystal.insert(2, 1)
    outcomes = []
    for _ in range(4):
        outcomes.append(await frames.send(crystal.beats(**clean)))
    expect(bench, [o.acquired for o in outcomes] == [0, 1, 0, 0],
           f"inserted site acquisitions {[o.acquired for o in outcomes]}")
    expect(bench, outcomes[-1].entries == [(1, 0), (1, 1), (1, 1), (1, 0), (1, 1)],
           f"order after the insert {outcomes[-1].entries}")
    expect(bench, not any(o.declared for o in outcomes), "reorder on a single insert")
    await bench.drain()
    bench.finish()
    acquired = [e for e in bench.events if e["kind"] == EV_ORDER_ACQUIRED]
    assert len(acquired) == 2 and acquired[-1]["payload"] == (1 | 5 << 8 | 5 << 16)
    assert not [e for e in bench.events if e["kind"] == EV_REORDER]


@cocotb.test()
async def remove_and_insert(dut):
    """Removals and insertions carry the confirmed entries and leave the chain unreordered"""
    rng = random.Random(SEED * 7 + 3)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=0, reorder_frames=1)
    crystal = Crystal(rng, [0, 1, 1, 0, 1, 0, 0])
    clean = dict(read=lambda s, r: readout(s, r, spread=300))
    await acquire(frames, crystal)
    outcomes = []
    for step in range(6):
        if step == 0:
            crystal.remove(1)
        elif step == 1:
            crystal.insert(1, 1)
        elif step == 3:
            crystal.remove(6)
            crystal.insert(0, 0)
        outcomes.append(await frames.send(crystal.beats(**clean)))
    expect(bench, not any(o.declared for o in outcomes), "reorder on removals and insertions")
    truth = [(1, s) for s in crystal.species]
    expect(bench, outcomes[-1].entries == truth, f"order {outcomes[-1].entries} for {truth}")
    await bench.drain()
    bench.finish()
    assert not [e for e in bench.events if e["kind"] == EV_REORDER]


def reading(rng, reads, origins=None):
    """Site beats from one species read per site, None for a coasting site."""
    beats = []
    for i, species in enumerate(reads):
        origin = i if origins is None else origins[i]
        beat = Site(site=i, origin=origin, present=int(species is not None))
        if species is not None:
            beat.scores, beat.species, beat.margin = readout(species, rng, spread=300)
        beats.append(beat)
    return beats


@cocotb.test()
async def dark_beside_lost(dut):
    """A dark coasting ion beside a lost one is never declared as a swap"""
    rng = random.Random(SEED * 7 + 4)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=0, reorder_frames=1)
    a, b = 0, 1
    await frames.send(reading(rng, [a, b, a, b, a]), clear=1)
    for _ in range(2):
        await frames.send(reading(rng, [a, b, a, b, a]))
    outcomes = []

    # Ion 1 lost and ion 2 dark, both tracks coasting, survivors on shifted sites
    patterns = [
        [None, a, None, b, a],
        [a, None, None, b, a],
        [a, None, b, None, a],
        [None, a, None, a, b],
    ]
    for reads in patterns:
        for _ in range(3):
            outcomes.append(await frames.send(reading(rng, reads)))

    # The lost track removed, the dark one still coasting
    patterns = [
        ([a, None, b, a], [0, 2, 3, 4]),
        ([None, a, b, a], None),
        ([a, b, None, a], None),
    ]
    for reads, origins in patterns:
        outcomes.append(await frames.send(reading(rng, reads, origins)))
        for _ in range(2):
            outcomes.append(await frames.send(reading(rng, reads)))
    for n, o in enumerate(outcomes):
        if o.declared:
            bench.error(f"frame {n}: declared {code_fields(o.best.code)} beside a dark site")
    await bench.drain()
    bench.finish()
    assert not [e for e in bench.events if e["kind"] == EV_REORDER]


@cocotb.test()
async def coasting_swap_ineligible(dut):
    """A swap that would win with a coasting or empty site scores but is never declared"""
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=0, reorder_frames=1, acquire_frames=1)

    def beat(i, species, present=1, fresh=0, scores=None):
        if not present:
            return Site(site=i, origin=i, fresh=fresh)
        values = scores or tuple(20000 if s == species else 1000 for s in range(4))
        values, best, margin = scored(list(values))
        return Site(site=i, origin=i, fresh=fresh, present=1, species=best, margin=margin,
                    scores=values)

    await frames.send([beat(i, s, fresh=1) for i, s in enumerate([0, 1, 0])], clear=1)

    # Site 1 coasts, site 0 reads species 1 strongly
    outcomes = []
    for _ in range(3):
        beats = [beat(0, 0, scores=(0, 30000, 0, 0)), beat(1, 1, present=0), beat(2, 0)]
        outcomes.append(await frames.send(beats))
    for o in outcomes:
        expect(bench, o.best.code == make_code(SWAP, 0) and o.best.gain > 0
               and not o.best.eligible, f"best {o.best} should be the ineligible swap at 0")
        expect(bench, not o.declared, "ineligible swap declared")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def margin_and_streak(dut):
    """Margin is strict, frames count only while the same code qualifies"""
    bench = PermBench(dut, dut._log)
    await bench.start()
    margin = 5000
    frames = Frames(bench, reorder_margin=margin, reorder_frames=3, acquire_frames=1)

    def chain(gains, present=None):
        """Sites 0..5 confirmed A B A B A B, adjacent pairs given a swap gain."""
        beats = []
        for i in range(6):
            own = i % 2
            scores = [0, 0, 0, 0]
            scores[own] = 10000
            beats.append(Site(site=i, origin=i, present=1, species=own, margin=10000,
                              scores=tuple(scores)))
        for a, gain in gains.items():
            # Site a reads both species so the swap at a gains exactly gain
            left, right = beats[a], beats[a + 1]
            s_left, s_right = left.species, right.species
            values = list(left.scores)
            values[s_right] = 10000 + gain
            left.scores = tuple(values)
            values = list(right.scores)
            values[s_left] = 10000
            right.scores = tuple(values)
        return beats

    first = [Site(site=i, origin=0, fresh=1, present=1, species=i % 2, margin=10000,
                  scores=tuple(10000 if s == i % 2 else 0 for s in range(4))) for i in range(6)]
    await frames.send(first, clear=1)
    await frames.send(chain({}))
    plan = [
        ("gain equal to the margin never qualifies", [{1: margin}] * 4, [0, 0, 0, 0]),
        ("a best code that changes restarts the count", [{1: margin + 1}, {3: margin + 1},
                                                        {3: margin + 1}, {1: margin + 1}],
         [1, 1, 2, 1]),
        ("a frame without gain restarts the count", [{}], [0]),
        ("three frames above the margin declare", [{1: margin + 1}] * 3, [1, 2, 3]),
    ]
    for text, gains, streaks in plan:
        seen = []
        for g in gains:
            o = await frames.send(chain(g))
            seen.append(o.streak)
        expect(bench, seen == streaks, f"{text}: streaks {seen}, expected {streaks}")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def streak_breaks(dut):
    """A changed best code, a site edit or a quiet frame restarts the count"""
    rng = random.Random(SEED * 7 + 5)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=1000, reorder_frames=3)
    crystal = Crystal(rng, [0, 1, 0, 1, 0, 1])
    clean = dict(read=lambda s, r: readout(s, r, spread=200))
    await acquire(frames, crystal)
    streaks = []

    # Swap at 1, then at 3 for two frames: the best code changes
    crystal.swap(1)
    for _ in range(2):
        streaks.append((await frames.send(crystal.beats(**clean))).streak)
    crystal.swap(1)
    crystal.swap(3)
    for _ in range(2):
        streaks.append((await frames.send(crystal.beats(**clean))).streak)

    # A removal at the far end in the middle of the run
    crystal.insert(6, 0)
    streaks.append((await frames.send(crystal.beats(**clean))).streak)
    crystal.remove(6)
    streaks.append((await frames.send(crystal.beats(**clean))).streak)
    streaks.append((await frames.send(crystal.beats(**clean))).streak)
    expect(bench, streaks == [1, 2, 1, 2, 1, 1, 2], f"streaks {streaks}")

    # A frame with the swapped pair coasting, then three clean frames declare
    crystal.dark = {3}
    streaks = [(await frames.send(crystal.beats(**clean))).streak]
    crystal.dark = set()
    outcomes = [await frames.send(crystal.beats(**clean)) for _ in range(3)]
    streaks += [o.streak for o in outcomes]
    expect(bench, streaks == [0, 1, 2, 3] and outcomes[-1].declared
           and outcomes[-1].best.code == make_code(SWAP, 3),
           f"streaks {streaks} after a coasting frame, declared {outcomes[-1].declared}")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def linear_kinds(dut):
    """Each linear kind planted and declared, with a loss and rotations"""
    rng = random.Random(SEED * 7 + 6)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=2000, reorder_frames=2)
    clean = dict(read=lambda s, r: readout(s, r, spread=200))
    cases = [
        ("double swap", [0, 1, 0, 0, 1, 0, 1, 1], lambda c: (c.swap(0), c.swap(4)),
         make_code(DOUBLE_SWAP, 0, 4)),
        ("rotate left", [0, 1, 2, 3, 0, 1], lambda c: (c.swap(1), c.swap(2)),
         make_code(ROTATE_LEFT, 1)),
        ("rotate right", [0, 1, 2, 3, 0, 1], lambda c: (c.swap(3), c.swap(2)),
         make_code(ROTATE_RIGHT, 2)),
    ]
    for name, species, plant, code in cases:
        crystal = Crystal(rng, species)
        first = crystal.beats(**clean)
        await frames.send(first, clear=1)
        await acquire(frames, crystal, 2)
        plant(crystal)
        outcomes = [await frames.send(crystal.beats(**clean)) for _ in range(2)]
        expect(bench, outcomes[-1].declared and outcomes[-1].best.code == code,
               f"{name}: declared {outcomes[-1].declared} best {outcomes[-1].best.code:07x}, "
               f"expected {code:07x}")

    # Loss: ion 1 leaves, the rest move down one site and the last site coasts
    crystal = Crystal(rng, [0, 1, 2, 0, 1, 2])
    await frames.send(crystal.beats(**clean), clear=1)
    await acquire(frames, crystal, 2)
    crystal.species = [0, 2, 0, 1, 2, 0]
    crystal.dark = {5}
    outcomes = [await frames.send(crystal.beats(**clean)) for _ in range(2)]
    expect(bench, outcomes[-1].declared and outcomes[-1].best.code == make_code(LOSS, 1),
           f"loss: declared {outcomes[-1].declared} best {outcomes[-1].best.code:07x}")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def exchanges_2d(dut):
    """2D single and paired exchanges among isolated misreads"""
    rng = random.Random(SEED * 7 + 7)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, MODE_2D, reorder_margin=4000, reorder_frames=2)
    species = [0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1]
    crystal = Crystal(rng, species)
    clean = dict(read=lambda s, r: readout(s, r, spread=300))
    await frames.send(crystal.beats(**clean), clear=1)
    await acquire(frames, crystal, 2)
    misread = {}

    def read(site_species, r):
        return readout(site_species, r, spread=300)

    def misreading(beats):
        for i, wrong in misread.items():
            beats[i].scores, beats[i].species, beats[i].margin = readout(wrong, rng, spread=300)
        return beats

    declared = []

    async def frames_of(count):
        for _ in range(count):
            o = await frames.send(misreading(crystal.beats(read=read)))
            if o.declared:
                declared.append(code_fields(o.best.code))

    # Isolated misreads, one frame each, at different tracks
    for site in (2, 5, 9):
        misread = {site: 1 - species[site]}
        await frames_of(1)
    misread = {}
    await frames_of(1)

    # Single exchange of tracks 1 and 6, with a misread at 10 in one frame
    crystal.swap(1, 6)
    misread = {10: 1 - species[10]}
    await frames_of(1)
    misread = {}
    await frames_of(2)

    # Paired exchanges 0-3 and 7-8
    crystal.swap(0, 3)
    crystal.swap(7, 8)
    await frames_of(3)
    expect(bench, declared == [(EXCHANGE, 1, 6, 0, 0), (DOUBLE_EXCHANGE, 0, 3, 7, 8)],
           f"declared {declared}")
    await bench.drain()
    bench.finish()
    counts = [sum(1 for conf, s in bench.brute.entries[:12] if conf and s == k) for k in (0, 1)]
    assert counts == [6, 6], f"species counts {counts}"


async def merged_series(dut, merge_delay):
    rng = random.Random(SEED * 7 + 8)
    bench = PermBench(dut, dut._log)
    bench.merge_delay = merge_delay
    await bench.start()
    frames = Frames(bench, reorder_margin=2000, reorder_frames=1)
    crystal = Crystal(rng, [0, 1, 0, 0, 1, 1, 0, 1])
    await frames.send(crystal.beats(read=clean_read), clear=1)
    await acquire(frames, crystal, 2)

    # Swap (1, 2) goes to a pending register, the reports are held back
    bench.merge_next = {frames.number}
    bench.report_hold = True
    crystal.swap(1)
    await frames.send(crystal.beats(read=clean_read))
    await frames.send(crystal.beats(read=clean_read))

    # Swaps (2, 3) and (5, 6) while the series waits: both held in the search
    crystal.swap(2)
    await frames.send(crystal.beats(read=clean_read))
    crystal.swap(5)
    await frames.send(crystal.beats(read=clean_read))
    await bench.drain(60)
    raised = [e["kind"] for e in bench.events].count(EV_REORDER)
    expect(bench, raised == 1, f"reorders raised while the series is owed: {raised}")
    bench.report_hold = False
    await bench.drain(200)

    # One reorder held behind a series, then taken slowly
    bench.report_hold = True
    bench.merge_next = {frames.number}
    crystal.swap(5)
    await frames.send(crystal.beats(read=clean_read))
    crystal.swap(2)
    await frames.send(crystal.beats(read=clean_read))
    await bench.drain(40)
    bench.report_hold = False
    bench.p_report = 0.2
    await bench.drain(300)
    bench.finish()
    reorders = [e for e in bench.events if e["kind"] == EV_REORDER]
    dut._log.info("reorder events (frame, merged): %s",
                  [(e["frame"], e["merged"]) for e in reorders])
    assert len(reorders) == 4 and reorders[1]["merged"] == 2


@cocotb.test()
async def merged_reorder_series(dut):
    """Order reports after a merged reorder, and reorders held while they wait"""
    await merged_series(dut, 1)


@cocotb.test()
async def merged_same_cycle(dut):
    """The same with the merge pulse in the cycle of the reorder event"""
    await merged_series(dut, 0)


@cocotb.test()
async def wide_chain(dut):
    """64 sites: the answer, a series of eleven reports and the cycle bound"""
    rng = random.Random(SEED * 7 + 9)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=2000, reorder_frames=1, acquire_frames=1)
    species = [rng.randrange(4) for _ in range(64)]
    species[63] = (species[62] + 1) % 4
    crystal = Crystal(rng, species)
    clean = dict(read=lambda s, r: readout(s, r, spread=200))
    await frames.send(crystal.beats(**clean), clear=1)
    bench.merge_next = {"all"}
    crystal.swap(62)
    for _ in range(2):
        await frames.send(crystal.beats(**clean))
    await bench.drain(300)
    bench.finish()
    reports = [e for e in bench.events if e["kind"] == EV_ORDER_REPORT]
    assert len(reports) == 11, f"{len(reports)} reports"


@cocotb.test()
async def reset_mid_frame(dut):
    """Reset between two site beats discards the job and clears every entry"""
    rng = random.Random(SEED * 7 + 10)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=0, reorder_frames=2)
    crystal = Crystal(rng, [0, 1, 0, 1, 1])
    clean = dict(read=lambda s, r: readout(s, r, spread=200))
    await frames.send(crystal.beats(**clean), clear=1)
    await acquire(frames, crystal, 2)
    crystal.swap(0)
    await frames.send(crystal.beats(**clean))

    # Half a frame, then reset
    beats = crystal.beats(**clean)
    job = Job(frame_num=0x999, sites=len(beats), **frames.options)
    await FallingEdge(dut.clk)
    dut.track_perm_job.value = pack_job(job)
    dut.track_perm_job_valid.value = 1
    await RisingEdge(dut.clk)
    while dut.track_perm_job_ready.value != 1:
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.track_perm_job_valid.value = 0
    sent = 0
    while sent < 2:
        dut.track_perm_site.value = pack_site(beats[sent], False)
        dut.track_perm_site_valid.value = 1
        await RisingEdge(dut.clk)
        if dut.track_perm_site_ready.value == 1:
            sent += 1
        await FallingEdge(dut.clk)
    dut.track_perm_site_valid.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    answer_seen = dut.perm_track_answer_valid.value == 1
    dut.rst_n.value = 1
    expect(bench, not answer_seen, "answer valid in reset")
    bench.brute.reset()

    # The same chain after reset acquires from nothing and never reorders
    for _ in range(3):
        o = await frames.send(crystal.beats(**clean))
        expect(bench, not o.declared, "reorder after reset")
    await bench.drain(100)
    bench.finish()


@cocotb.test()
async def reset_with_series_owed(dut):
    """Reset while a series and a held reorder wait discards both"""
    rng = random.Random(SEED * 7 + 12)
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, reorder_margin=2000, reorder_frames=1)
    crystal = Crystal(rng, [0, 1, 0, 1, 1, 0, 0])
    await frames.send(crystal.beats(read=clean_read), clear=1)
    await acquire(frames, crystal, 2)
    bench.merge_next = {"all"}
    bench.report_hold = True
    crystal.swap(0)
    await frames.send(crystal.beats(read=clean_read))
    crystal.swap(3)
    await frames.send(crystal.beats(read=clean_read))
    await bench.drain(40)
    waiting = dut.perm_result_report_valid.value == 1
    expect(bench, waiting, "no order report waiting before the reset")
    raised = len([e for e in bench.events if e["kind"] == EV_REORDER])
    expect(bench, raised == 1, f"{raised} reorder events before the reset, expected 1")

    # Reset, then let the queue take anything the search still offers
    await bench.reset()
    bench.report_hold = False
    bench.merge_next = set()
    await bench.drain(100)
    expect(bench, not bench.events, f"events after the reset: {bench.events}")
    crystal.fresh = [1] * len(crystal.species)
    for _ in range(3):
        o = await frames.send(crystal.beats(read=clean_read))
        expect(bench, not o.declared, "reorder after the reset")
    await bench.drain(100)
    bench.finish()


@cocotb.test()
async def candidate_limit_2d(dut):
    """Only the eight candidates of highest gain form 2D hypotheses, lower track first on ties"""
    bench = PermBench(dut, dut._log)
    await bench.start()
    frames = Frames(bench, MODE_2D, reorder_margin=0, reorder_frames=1, acquire_frames=1)
    confirmed = [0] * 12 + [1] * 4

    def beat(i, species, gain=0, fresh=0):
        scores = [5000, 5000, 0, 0]
        scores[species] += gain if gain else 10000
        return Site(site=i, origin=0 if fresh else i, fresh=fresh, present=1, species=species,
                    margin=gain or 10000, scores=tuple(scores))

    await frames.send([beat(i, s, fresh=1) for i, s in enumerate(confirmed)], clear=1)

    def misread(gains):
        beats = [beat(i, s) for i, s in enumerate(confirmed)]
        for i, gain in gains.items():
            beats[i] = beat(i, 1 - confirmed[i], gain)
        return beats

    # Track 12 ranks ninth, then ties with the first ten
    ranked = {i: 20000 - 1000 * i for i in range(10)}
    ranked[12] = 12500
    tied = {i: 10000 for i in list(range(10)) + [12]}
    for name, gains in (("ninth", ranked), ("tied", tied)):
        o = await frames.send(misread(gains))
        expect(bench, not o.declared and o.best.gain == 0,
               f"{name}: best {o.best.code:07x} gain {o.best.gain}, declared {o.declared}")

    # Track 12 ranks seventh and pairs with track 0
    ranked[12] = 13500
    o = await frames.send(misread(ranked))
    expect(bench, o.declared and o.best.code == make_code(EXCHANGE, 0, 12),
           f"seventh: best {o.best.code:07x} gain {o.best.gain}, declared {o.declared}")
    await bench.drain()
    bench.finish()


class HeldReorders:
    """A chain of eight acquired in linear mode, whose reorders the tests declare
    one frame at a time while the order reports are held, with the model's events"""

    def __init__(self, bench, seed):
        self.bench = bench
        self.frames = Frames(bench, reorder_margin=2000, reorder_frames=1)
        self.crystal = Crystal(random.Random(seed), [0, 1, 0, 0, 1, 1, 0, 1])
        self.output = perm_model.ReorderOutput()

    async def acquire(self):
        await self.frames.send(self.crystal.beats(read=clean_read), clear=1)
        await acquire(self.frames, self.crystal, 2)

    async def declare(self, site, merge=False):
        bench, frames, output = self.bench, self.frames, self.output
        number = frames.number
        if merge:
            bench.merge_next.add(number)
        self.crystal.swap(site)
        outcome = await frames.send(self.crystal.beats(read=clean_read))
        expect(bench, outcome.declared, f"frame {number}: swap at {site} not declared")
        output.declare(number, outcome.events[0][1], outcome.entries)
        if merge and output.sent[-1][3] == number:
            output.merged()
        return number

    async def compare(self):
        """Drain the search and compare its reorder and report events with the model's"""
        bench = self.bench
        bench.report_hold = False
        await bench.drain(200)
        seen = [(e["kind"], e["merged"], e["payload"], e["frame"]) for e in bench.events
                if e["kind"] in (EV_REORDER, EV_ORDER_REPORT)]
        for event in seen:
            bench.dut._log.info("kind %d merged %d payload %06x frame %#x", *event)
        expect(bench, seen == self.output.sent, f"reorder and report events {format_events(seen)}, "
                                                f"model {format_events(self.output.sent)}")
        return seen


@cocotb.test()
async def held_reorder_counts(dut):
    """Merged counts and order-report series of reorders held in the search, against the model"""
    bench = PermBench(dut, dut._log)
    await bench.start()
    held_reorders = HeldReorders(bench, SEED * 7 + 13)
    await held_reorders.acquire()
    frames, crystal, output = held_reorders.frames, held_reorders.crystal, held_reorders.output
    declare = held_reorders.declare

    async def release(cycles=300):
        bench.report_hold = False
        await bench.drain(cycles)
        bench.report_hold = True

    # Two reorders held behind the series of a merged one
    bench.report_hold = True
    await declare(1, merge=True)
    await frames.send(crystal.beats(read=clean_read))
    await declare(2)
    await declare(5)
    await bench.drain(60)
    await release()
    output.series_done()
    output.series_done()

    # One reorder held alone
    await declare(5, merge=True)
    await declare(2)
    await bench.drain(40)
    await release()
    output.series_done()

    # One reorder held alone, which the queue merges when it leaves
    await declare(1, merge=True)
    held = await declare(1)
    bench.merge_next.add(held)
    await bench.drain(40)
    await release()
    output.series_done()
    output.merged()
    output.series_done()

    await held_reorders.compare()
    bench.finish()


def format_events(events):
    return "[" + ", ".join(f"({k}, {m}, {p:06x}, {f:#x})" for k, m, p, f in events) + "]"
