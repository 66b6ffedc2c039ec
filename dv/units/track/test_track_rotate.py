"""Track table in rotating mode against the model"""

import math
import random

import cocotb

from rotate_bench import Crystal, RotBench, binary_angle, lattice, rot_frame
from track_model import (EV_ROTATION, ROT_ACCEPTED, ROT_ACQUIRED, ROT_COASTED,
                         ROT_LOCKED, ROT_LOST, ROT_REJECTED, Frame, Live, SearchStub)

PRESENT, NEW = 0x1, 0x4


def live_for(**kwargs):
    base = dict(alpha=0x80, beta=0x40, coast_limit=255, skip_site=0x100, skip_ion=0x100)
    base.update(kwargs)
    return Live(**base)


def entry_flags(record, count):
    """Flags of every entry of a record taken from the design."""
    return [(record[5 + 2 * n][0] >> 40) & 0x3F for n in range(count)]


async def turn_through(bench, crystal, frames, step_rad, step_reg, live, first=0, count=None,
                       label="", dark=(), keep=None, x0=0, y0=0, width=320, height=128):
    """Frames of a crystal turning by step_rad, numbered from first; returns the next number."""
    count = count if count is not None else len(crystal.sites)
    for n in range(frames):
        ions = crystal.ions(x0=x0, y0=y0, dark=dark, keep=keep)
        frame = rot_frame(first + n, ions, crystal, count, step_reg, x0=x0, y0=y0,
                          width=width, height=height)
        await bench.frame(frame, live, f"{label} {first + n}")
        crystal.angle += step_rad
    return first + frames


async def steady(dut, seed, step_rad, count=12, frames=12):
    bench = RotBench(dut, seed)
    await bench.start()
    rng = random.Random(seed)
    crystal = Crystal(rng, count, spacing=7.0)
    live = live_for()
    await turn_through(bench, crystal, frames, step_rad, binary_angle(step_rad), live,
                       first=40, label=f"step {step_rad}")
    events = [e for e in bench.events if e[0] == EV_ROTATION]
    assert events == [(EV_ROTATION, 0, 1, 41)], f"rotation events {events}"
    accepted = bench.seen_status(ROT_ACCEPTED)
    assert accepted == frames - 1, f"{accepted} of {frames - 1} frames accepted"
    return bench


@cocotb.test()
async def test_step_still(dut):
    """A crystal at step 0: acquired, locked on the second frame, every frame accepted."""
    await steady(dut, 101, 0.0)


@cocotb.test()
async def test_step_slow(dut):
    """A crystal turning 0.05 rad a frame."""
    await steady(dut, 102, 0.05)


@cocotb.test()
async def test_step_half(dut):
    """A crystal turning 0.5 rad a frame."""
    await steady(dut, 103, 0.5)


@cocotb.test()
async def test_step_two(dut):
    """A crystal turning 2.0 rad a frame, past a quarter turn each frame."""
    await steady(dut, 104, 2.0, count=10)


@cocotb.test()
async def test_step_off(dut):
    """ROT_STEP 1% plus 0.002 rad off the true step, high then low: omega is pulled in."""
    bench = RotBench(dut, 105)
    await bench.start()
    rng = random.Random(105)
    live = live_for(rot_gain=0x40)
    first = 10
    for sign in (1, -1):
        crystal = Crystal(rng, 12, spacing=7.0)
        true = 0.5
        step = binary_angle(true * (1 + sign * 0.01) + sign * 0.002)
        first = await turn_through(bench, crystal, 20, true, step, live, first=first,
                                   count=12 if sign > 0 else 11, label=f"off {sign:+d}")
        error = ((bench.model.omega - binary_angle(true)) + (1 << 23)) % (1 << 24) - (1 << 23)
        start_error = ((step - binary_angle(true)) + (1 << 23)) % (1 << 24) - (1 << 23)
        dut._log.info("rate error %d of %d at the start", error, start_error)
        assert abs(error) * 4 < abs(start_error), f"rate error {error}, {start_error} at the start"
        first += 5
    assert bench.seen_status(ROT_ACCEPTED) >= 36


@cocotb.test()
async def test_dark_rate_error(dut):
    """A dark ion coasts 20 frames under a rate error and is matched to its own track again."""
    bench = RotBench(dut, 106)
    await bench.start()
    rng = random.Random(106)
    crystal = Crystal(rng, 12, spacing=7.0)
    live = live_for(coast_limit=30, rot_gain=0)
    true = 0.5
    step = binary_angle(true * 1.01 + 0.002)
    outer = max(range(12), key=lambda k: math.hypot(*crystal.sites[k]))
    frame = await turn_through(bench, crystal, 6, true, step, live, first=0, label="lit")
    frame = await turn_through(bench, crystal, 20, true, step, live, first=frame, label="dark",
                               dark=(outer,))
    coasting = [flags for flags in entry_flags(bench.records[-1], 12) if not flags & PRESENT]
    assert len(coasting) == 1, f"entry flags {entry_flags(bench.records[-1], 12)}"
    frame = await turn_through(bench, crystal, 4, true, step, live, first=frame, label="back")
    for record in bench.records[-4:]:
        flags = entry_flags(record, 12)
        held = (record[0][0] >> 40) & 0xFF
        assert held == 12 and all(f & PRESENT and not f & NEW for f in flags), (
            f"dark ion not back on its track: {held} held, flags {flags}")


@cocotb.test()
async def test_too_few_tracks(dut):
    """Step 0 with most ions dark: the frames coast, count in CNT_ROT_COASTED and lose nothing;
    then ROT_COAST = 1 right after a clear."""
    bench = RotBench(dut, 107)
    await bench.start()
    rng = random.Random(107)
    crystal = Crystal(rng, 10, spacing=7.0)
    live = live_for(rot_coast=1)
    frame = await turn_through(bench, crystal, 3, 0.0, 0, live, first=0, label="lit")
    frame = await turn_through(bench, crystal, 8, 0.0, 0, live, first=frame, label="two lit",
                               dark=range(2, 10))
    frame = await turn_through(bench, crystal, 3, 0.0, 0, live, first=frame, label="four lit",
                               dark=range(4, 10))
    frame = await turn_through(bench, crystal, 3, 0.0, 0, live, first=frame, label="all lit")
    assert bench.counts["coasted"] == 11 and bench.counts["lost"] == 0, f"{bench.counts}"

    # Jump right after a clear, lost at once with ROT_COAST 1
    frame = await turn_through(bench, crystal, 1, 0.0, 0, live, first=frame, count=9,
                               label="cleared", keep=range(9))
    crystal.angle += 0.4
    frame = await turn_through(bench, crystal, 1, 0.0, 0, live, first=frame, count=9,
                               label="jump after clear", keep=range(9))
    assert bench.statuses[-2:] == [ROT_ACQUIRED, ROT_REJECTED | ROT_LOST], (
        f"statuses {[hex(s) for s in bench.statuses[-2:]]}")

    # Clear, send a dark frame, then jump
    frame = await turn_through(bench, crystal, 1, 0.0, 0, live, first=frame, count=11,
                               label="cleared")
    frame = await turn_through(bench, crystal, 1, 0.0, 0, live, first=frame, count=11,
                               label="dark after clear", dark=range(10))
    crystal.angle += 0.4
    frame = await turn_through(bench, crystal, 1, 0.0, 0, live, first=frame, count=11,
                               label="jump")
    assert bench.statuses[-1] == ROT_REJECTED | ROT_LOST, f"status {bench.statuses[-1]:#x}"
    frame = await turn_through(bench, crystal, 3, 0.0, 0, live, first=frame, count=11,
                               label="again")
    assert bench.statuses[-3:] == [ROT_ACQUIRED, ROT_ACCEPTED | ROT_LOCKED, ROT_ACCEPTED], (
        f"statuses {[hex(s) for s in bench.statuses[-3:]]}")


@cocotb.test()
async def test_rejected_frame(dut):
    """A frame turned past ROT_LIMIT is rejected: no track moves, starts or is lost, no search."""
    bench = RotBench(dut, 108)
    bench.search = SearchStub()
    await bench.start()
    rng = random.Random(108)
    crystal = Crystal(rng, 10, spacing=7.0)
    live = live_for(coast_limit=(0, 0, 0, 0))
    true = 0.5
    step = binary_angle(true)
    frame = await turn_through(bench, crystal, 5, true, step, live, first=0, label="locked")
    before = [(t.x, t.y, t.vx, t.vy, t.coast, t.species) for t in bench.model.tracks]
    n_perm = len(bench.perm_jobs)
    crystal.angle += 0.15
    frame_obj = rot_frame(frame, crystal.ions(), crystal, 10, step)
    crystal.angle -= 0.15
    await bench.frame(frame_obj, live, "turned too far")
    crystal.angle += true
    frame += 1
    after = [(t.x, t.y, t.vx, t.vy, t.coast, t.species) for t in bench.model.tracks]
    assert bench.statuses[-1] == ROT_REJECTED and before == after, "model moved a track"
    assert len(bench.perm_jobs) == n_perm
    flags = entry_flags(bench.records[-1], 10)
    assert all(f == 0x2 for f in flags), f"held entries {flags}"
    await turn_through(bench, crystal, 3, true, step, live, first=frame, label="back")
    assert bench.statuses[-3:] == [ROT_ACCEPTED] * 3


@cocotb.test()
async def test_jump_lost(dut):
    """A jump of 0.3 rad beyond the lock range: rejected ROT_COAST times, lost, acquired again."""
    bench = RotBench(dut, 109)
    await bench.start()
    rng = random.Random(109)
    crystal = Crystal(rng, 10, spacing=7.0)
    live = live_for()
    true = 0.5
    step = binary_angle(true)
    frame = await turn_through(bench, crystal, 4, true, step, live, first=0, label="locked")
    crystal.angle += 0.3
    frame = await turn_through(bench, crystal, 6, true, step, live, first=frame, label="jumped")
    assert bench.statuses[-6:] == [ROT_REJECTED, ROT_REJECTED, ROT_REJECTED | ROT_LOST,
                                   ROT_ACQUIRED, ROT_ACCEPTED | ROT_LOCKED, ROT_ACCEPTED], (
        f"statuses {[hex(s) for s in bench.statuses[-6:]]}")
    assert bench.counts == {"coasted": 0, "rejected": 3, "lost": 1}, f"{bench.counts}"
    lost = [e for e in bench.events if e[0] == EV_ROTATION and e[2] == 2]
    assert len(lost) == 1 and lost[0][3] == 6, f"lost events {lost}"


@cocotb.test()
async def test_frame_gaps(dut):
    """Frame-number gaps: k of 2, 3, over an aborted frame, 300, 2^24 + 3 and over the wrap of
    the frame number."""
    bench = RotBench(dut, 110)
    await bench.start()
    rng = random.Random(110)
    crystal = Crystal(rng, 10, spacing=7.0)
    live = live_for(rot_gain=0)
    step = binary_angle(0.5)
    exact = step * 2 * math.pi / (1 << 24)
    plan = [100, 101, 103, 106, ("abort", 107), 108, 408, 409, 409 + (1 << 24) + 3,
            (1 << 32) - 2, 1, 2, 4]
    last = None
    for item in plan:
        aborted = isinstance(item, tuple)
        number = item[1] if aborted else item
        if last is not None:
            crystal.angle += exact * ((number - last) % (1 << 32))
        ions = crystal.ions()
        frame = rot_frame(number, ions, crystal, 10, step, status=int(aborted))
        await bench.frame(frame, live, f"gap to {number}")
        last = number
    ks = [(word0 >> 48) & 0xFF for word0, _ in bench.words1]
    assert ks == [0, 1, 2, 3, 2, 255, 1, 255, 255, 3, 1, 2], f"k fields {ks}"
    assert bench.seen_status(ROT_ACCEPTED) == 11


@cocotb.test()
async def test_sums_widest(dut):
    """64 tracks about 2,000 px from the centre on both axes, both signs: sums at their widest."""
    bench = RotBench(dut, 111)
    bench.p_job_ready = bench.p_state_site_ready = 1.0
    await bench.start()
    rng = random.Random(111)
    live = live_for(rot_residual=0xFFFF)
    step_rad = 0.0002
    step = binary_angle(step_rad)
    first = 0
    for sign, count in ((1, 64), (-1, 63)):
        sites = lattice_cluster(count, sign)
        if sign > 0:
            x0, y0 = 3000, 2100
            centre = (3000 + 220.0 - 2005.0, 2100 + 64.0 - 2005.0)
        else:
            x0, y0 = 0, 0
            centre = (220.0 + 2005.0, 64.0 + 2005.0)
        crystal = Crystal(rng, count, sites=sites, centre=centre)
        first = await turn_through(bench, crystal, 6, step_rad, step, live, first=first,
                                   label=f"wide {sign:+d}", x0=x0, y0=y0, width=448, height=128)
    assert bench.seen_status(ROT_ACCEPTED) == 10, [hex(s) for s in bench.statuses]


def lattice_cluster(count, sign):
    """A triangular cluster of count sites, about 2,005 px from the centre on both axes."""
    return [(sign * 2005.0 + x, sign * 2005.0 + y) for x, y in lattice(count, 6.5)]


@cocotb.test()
async def test_angle_wrap(dut):
    """theta wraps through full turns both ways, and theta + k * omega runs past 2^24."""
    bench = RotBench(dut, 112)
    await bench.start()
    rng = random.Random(112)
    live = live_for(rot_gain=0)
    first = 0
    for rad in (2.0, -2.0, 3.1):
        crystal = Crystal(rng, 9, spacing=7.0)
        step = binary_angle(rad)
        exact = ((step + (1 << 23)) % (1 << 24) - (1 << 23)) * 2 * math.pi / (1 << 24)
        count = 9 if rad != -2.0 else 8
        first = await turn_through(bench, crystal, 8, exact, step, live, first=first,
                                   count=count, label=f"wrap {rad}")
        crystal.angle += 4 * exact
        ions = crystal.ions()
        await bench.frame(rot_frame(first + 4, ions, crystal, count, step), live, "k 5")
        first += 10
    thetas = [word0 & 0xFFFFFF for word0, _ in bench.words1]
    wraps = []
    for segment, sign in enumerate((1, -1, 1)):
        seen = thetas[9 * segment + 1:9 * segment + 8]
        wraps.append(sum(1 for a, b in zip(seen, seen[1:]) if (b - a) * sign < 0))
    assert all(count >= 2 for count in wraps), f"theta wraps {wraps}: {thetas}"
    assert bench.seen_status(ROT_ACCEPTED) == 24


@cocotb.test()
async def test_lock_tests_alone(dut):
    """Each test of the lock rule fails alone, at its boundary: ROT_MIN, the half rule,
    ROT_LIMIT and ROT_RESIDUAL."""
    bench = RotBench(dut, 113)
    await bench.start()
    rng = random.Random(113)
    crystal = Crystal(rng, 10, spacing=7.0)
    live = live_for(rot_residual=0xFFFF, rot_limit=0x7FFFFF, rot_min=3)
    true = 0.5
    step = binary_angle(true)
    frame = await turn_through(bench, crystal, 3, true, step, live, first=0, label="locked")

    async def one(label, want, dark=(), **changes):
        nonlocal frame
        for key, value in changes.items():
            setattr(live, key, value)
        await turn_through(bench, crystal, 1, true, step, live, first=frame, label=label,
                           dark=dark)
        frame += 1
        assert bench.statuses[-1] == want, f"{label}: status {bench.statuses[-1]:#x}"

    # Test ROT_MIN 11 and 10 with n of 10
    await one("min 11", ROT_COASTED, rot_min=11)
    await one("min 10", ROT_ACCEPTED, rot_min=10)

    # Test the half rule with 4 and 5 of 10 tracks
    live.rot_min = 3
    await one("four of ten", ROT_COASTED, dark=range(4, 10))
    await one("five of ten", ROT_ACCEPTED, dark=range(5, 10))
    await one("all", ROT_ACCEPTED)

    # Set ROT_LIMIT to |delta| and one below
    for accept in (True, False):
        peek_frame = rot_frame(frame, crystal.ions(), crystal, 10, step)
        rot = bench.peek(peek_frame, live)
        assert rot.status & (ROT_ACCEPTED | ROT_REJECTED) and rot.delta != 0, f"{rot}"
        live.rot_limit = abs(rot.delta) - (0 if accept else 1)
        await bench.frame(peek_frame, live, f"limit {live.rot_limit} delta {rot.delta}")
        crystal.angle += true
        frame += 1
        assert bench.statuses[-1] == (ROT_ACCEPTED if accept else ROT_REJECTED)
    live.rot_limit = 0x7FFFFF
    await one("limit open", ROT_ACCEPTED)

    # Set ROT_RESIDUAL to ceil(R / n) and one below
    for accept in (True, False):
        peek_frame = rot_frame(frame, crystal.ions(noise=0.08), crystal, 10, step)
        rot = bench.peek(peek_frame, live)
        assert rot.residual > 0 and rot.used == 10, f"{rot}"
        live.rot_residual = -(-rot.residual // rot.used) - (0 if accept else 1)
        await bench.frame(peek_frame, live, f"residual {live.rot_residual} R {rot.residual}")
        crystal.angle += true
        frame += 1
        assert bench.statuses[-1] == (ROT_ACCEPTED if accept else ROT_REJECTED)


@cocotb.test()
async def test_step_change(dut):
    """ROT_STEP changed mid-sequence, with the crystal, alone, over an aborted frame and on a
    rejected frame; a linear frame between keeps ROT_ANGLE and ROT_RATE."""
    bench = RotBench(dut, 114)
    await bench.start()
    rng = random.Random(114)
    crystal = Crystal(rng, 10, spacing=7.0)
    live = live_for()
    frame = await turn_through(bench, crystal, 5, 0.5, binary_angle(0.5), live, first=0,
                               label="0.5")
    frame = await turn_through(bench, crystal, 5, 0.3, binary_angle(0.3), live, first=frame,
                               label="0.3")
    frame = await turn_through(bench, crystal, 3, 0.3, binary_angle(0.31), live, first=frame,
                               label="register alone")
    ions = crystal.ions()
    await bench.frame(rot_frame(frame, ions, crystal, 10, binary_angle(0.2), status=1), live,
                      "aborted with 0.2")
    crystal.angle += 0.3
    frame = await turn_through(bench, crystal, 2, 0.3, binary_angle(0.3), live,
                               first=frame + 1, label="0.3 over abort")
    crystal.angle += 0.2
    frame = await turn_through(bench, crystal, 1, 0.3, binary_angle(0.25), live, first=frame,
                               label="changed on a rejected frame")
    assert bench.statuses[-1] == ROT_REJECTED, f"{bench.statuses[-1]:#x}"
    frame = await turn_through(bench, crystal, 1, 0.3, binary_angle(0.3), live, first=frame,
                               label="changed back")
    await bench.frame(Frame(frame, crystal.ions(), ion_count=10, width=320, height=128), live,
                      "linear")
    await bench.frame(Frame(frame + 1, crystal.ions(), mode=1, ion_count=10, width=320,
                            height=128), live, "2D")
    await turn_through(bench, crystal, 3, 0.3, binary_angle(0.3), live, first=frame + 2,
                       label="rotating again")
    assert bench.statuses[-3:] == [ROT_ACQUIRED, ROT_ACCEPTED | ROT_LOCKED, ROT_ACCEPTED]


@cocotb.test()
async def test_backpressure(dut):
    """Every output of the unit held back: records, state jobs and site beats, search site beats,
    and gaps in the ion beats, through locks, a dark ion, a rejection and a loss."""
    bench = RotBench(dut, 115)
    bench.p_ready = 0.3
    bench.p_valid = 0.5
    bench.p_site_ready = 0.25
    bench.p_job_ready = 0.1
    bench.p_state_site_ready = 0.15
    await bench.start()
    rng = random.Random(115)
    crystal = Crystal(rng, 20, spacing=6.5)
    live = live_for(coast_limit=(2, 3, 4, 255))
    true = 0.5
    step = binary_angle(true)
    frame = await turn_through(bench, crystal, 4, true, step, live, first=0, label="locked")
    frame = await turn_through(bench, crystal, 4, true, step, live, first=frame, label="dark",
                               dark=(3, 7))
    crystal.angle += 0.3
    frame = await turn_through(bench, crystal, 6, true, step, live, first=frame, label="jump")
    assert bench.counts["lost"] == 1 and bench.seen_status(ROT_LOCKED) == 2, (
        f"{bench.counts}, statuses {[hex(s) for s in bench.statuses]}")


@cocotb.test()
async def test_reject_runs(dut):
    """Rejected frames in a row: an accepted frame resets the run, a coasted frame neither
    counts nor resets it, and the loss comes on the ROT_COAST-th rejected frame."""
    bench = RotBench(dut, 116)
    await bench.start()
    rng = random.Random(116)
    crystal = Crystal(rng, 10, spacing=7.0)
    live = live_for()
    true = 0.5
    step = binary_angle(true)
    frame = await turn_through(bench, crystal, 3, true, step, live, first=0, label="locked")

    async def jumped(count, label, dark=()):
        nonlocal frame
        crystal.angle += 0.3
        frame = await turn_through(bench, crystal, count, true, step, live, first=frame,
                                   label=label, dark=dark)
        crystal.angle -= 0.3

    # End two runs of two rejected frames with an accepted frame
    await jumped(2, "run of two")
    frame = await turn_through(bench, crystal, 1, true, step, live, first=frame, label="back")
    await jumped(2, "second run of two")
    frame = await turn_through(bench, crystal, 1, true, step, live, first=frame, label="back")
    assert bench.statuses[-6:] == [ROT_REJECTED, ROT_REJECTED, ROT_ACCEPTED] * 2, (
        f"statuses {[hex(s) for s in bench.statuses[-6:]]}")

    # Coast a frame inside a run, lost on the third rejected frame
    await jumped(1, "first of run")
    await jumped(1, "coasted in run", dark=range(2, 10))
    await jumped(2, "rest of run")
    assert bench.statuses[-4:] == [ROT_REJECTED, ROT_COASTED, ROT_REJECTED,
                                   ROT_REJECTED | ROT_LOST], (
        f"statuses {[hex(s) for s in bench.statuses[-4:]]}")
    assert bench.counts == {"coasted": 1, "rejected": 7, "lost": 1}, f"{bench.counts}"
