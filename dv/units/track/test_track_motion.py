"""pxt_track with pxt_assign: micromotion averages, alarms, motion events and the record's motion section."""

import random

import cocotb

from test_track import Bench
from track_model import (EST_CLIPPED, EST_CONVERGED, EST_ESTIMATED, EST_SATURATED, EST_SINGULAR,
                         EV_MOTION, Frame, Ion, Live, SearchStub, swap_code)

GOOD = EST_ESTIMATED | EST_CONVERGED


def crystal(motion, species=None, spacing=8, x0=12, y=20, est=GOOD):
    """A still chain along x with one (vx, vy) estimate per ion, or None for a dark ion."""
    ions = []
    for k, estimate in enumerate(motion):
        if estimate is None:
            continue
        vx, vy = estimate[:2]
        flags = estimate[2] if len(estimate) > 2 else est
        ions.append(Ion(x=(x0 + spacing * k) * 256, y=y * 256,
                        species=0 if species is None else species[k], flags=0x4,
                        vx=vx, vy=vy, est=flags))
    return ions


def motion_events(bench, start=0):
    """(frame, site, rising) of the motion events seen since event number start."""
    return [(frame, payload & 0x3F, bool(payload >> 6 & 1))
            for kind, _, payload, frame in bench.events[start:] if kind == EV_MOTION]


def motion_word(bench, site, record=-1):
    """Motion word of a site in a record, decoded into averages, frame fields, flags and alarm."""
    words = bench.records[record]
    count = (words[0][0] >> 32) & 0xFF
    word = words[4 + 2 * count + site][0]

    def signed(value):
        return value - (1 << 14) if value & (1 << 13) else value

    return {"avg": (signed(word & 0x3FFF), signed(word >> 14 & 0x3FFF)),
            "frame": (signed(word >> 28 & 0x3FFF), signed(word >> 42 & 0x3FFF)),
            "flags": word >> 56 & 0x1F, "alarm": word >> 61 & 1}


class Run:
    """Frames of one test, numbered in order."""

    def __init__(self, bench, live, ion_count, mode=0):
        self.bench = bench
        self.live = live
        self.ion_count = ion_count
        self.mode = mode
        self.number = 0

    async def frame(self, ions, label, **fields):
        fields.setdefault("ion_count", self.ion_count)
        fields.setdefault("mode", self.mode)
        number = self.number
        self.number += 1
        await self.bench.frame(Frame(number, ions, width=128, height=40, **fields), self.live,
                               label)


@cocotb.test()
async def test_rise_and_fall(dut):
    """One ion of a still chain moves: its alarm rises after 2^k estimates and falls again."""
    bench = Bench(dut, 51)
    await bench.start()
    live = Live(rounds=1, enable=0x1, rate=2, limit=256)
    run = Run(bench, live, 4)
    for n in range(8):
        await run.frame(crystal([(10, 5), (200, 100), (12, 4), (8, 6)]), f"moving {n}")
    rises = motion_events(bench)
    dut._log.info("after the motion: events %s, word %s", rises, motion_word(bench, 1))
    assert rises == [(3, 1, True)], f"rise events {rises}"
    for n in range(10):
        await run.frame(crystal([(10, 5), (20, 10), (12, 4), (8, 6)]), f"still {n}")
    changes = motion_events(bench)
    dut._log.info("after the ion settles: events %s, word %s", changes, motion_word(bench, 1))
    assert [rising for _, site, rising in changes] == [True, False], f"events {changes}"
    assert motion_word(bench, 1)["alarm"] == 0


@cocotb.test()
async def test_lost_and_merged(dut):
    """A moving ion keeps its alarm while a neighbour with an alarm is lost and new ions merge in."""
    bench = Bench(dut, 52)
    await bench.start()
    live = Live(rounds=2, enable=0xF, rate=1, limit=200, coast_limit=1)
    run = Run(bench, live, 6)
    moving = [None, (180, 90), (150, 150), (10, 10), None, None]
    for n in range(4):
        await run.frame(crystal(moving), f"two moving {n}")
    assert len(motion_events(bench)) == 2, f"events {motion_events(bench)}"
    start = len(bench.events)

    # Site 1 goes dark with its alarm set and is lost; an ion appears on the left
    dark = [(30, 20), (180, 90), None, (10, 10), None, None]
    for n in range(3):
        await run.frame(crystal(dark), f"neighbour dark {n}")
    kinds = [(kind, payload) for kind, _, payload, _ in bench.events[start:]]
    dut._log.info("loss and merge: events %s", kinds)
    assert (3, 2) in kinds, "the moving neighbour was not lost"
    assert not motion_events(bench, start), f"motion events {motion_events(bench, start)}"
    assert motion_word(bench, 1)["alarm"] == 1, "alarm did not move with its track"

    # New ions on both sides move the moving track from site 1 to site 2
    left = Ion(x=6 * 256, y=20 * 256, flags=0x4, vx=5, vy=5, est=GOOD)
    await run.frame([left] + crystal([(30, 20), (180, 90), None, (10, 10), (5, 5), (6, 6)]),
                    "ions merged in")
    assert motion_word(bench, 2)["alarm"] == 1, "alarm did not move with its track"
    for n in range(4):
        await run.frame([left] + crystal([(30, 20), (0, 0), None, (10, 10), (5, 5), (6, 6)]),
                        f"settled {n}")
    falls = [event for event in motion_events(bench, start) if not event[2]]
    dut._log.info("after the merge: motion events %s", motion_events(bench, start))
    assert falls and falls[0][1] == 2, f"fall events {falls}"


@cocotb.test()
async def test_reorder(dut):
    """Two ions trade species and a track crosses its neighbour: averages stay with the tracks."""
    bench = Bench(dut, 53)
    await bench.start()
    live = Live(rounds=1, enable=0x3, rate=(1, 3, 3, 3), limit=(150, 300, 0x40, 0x40))
    run = Run(bench, live, 3)
    species = [0, 1, 0]
    for n in range(6):
        await run.frame(crystal([(100, 90), (40, 30), (0, 0)], species=species), f"seed {n}")
    swapped = [1, 0, 0]
    for n in range(6):
        await run.frame(crystal([(100, 90), (40, 30), (0, 0)], species=swapped), f"swapped {n}")
    words = [motion_word(bench, site) for site in range(3)]
    dut._log.info("after the swap: events %s, words %s", motion_events(bench), words)

    # Move ion 0 up to and past ion 1: the surviving tracks keep their site order
    ions = crystal([(100, 90), (40, 30), (0, 0)], species=swapped)
    for step in range(1, 6):
        ions[0].x += 3 * 256
        await run.frame(ions, f"crossing {step}")
    assert len(motion_events(bench)) >= 2, f"events {motion_events(bench)}"


def confirmed(bench, record=-1):
    """(confirmed, confirmed species, species) of every held entry of a record."""
    words = bench.records[record]
    held = (words[0][0] >> 40) & 0xFF
    return [((words[5 + 2 * n][0] >> 47) & 1, (words[5 + 2 * n][0] >> 56) & 0x3,
             (words[5 + 2 * n][0] >> 38) & 0x3) for n in range(held)]


async def declared_reorder(dut, seed, mode, code, pair):
    """A mover with its alarm up and a track still counting its first estimates while the
    search declares that the species of sites pair[0] and pair[1] traded places.

    Every estimate series is constant until the mover settles, so M is v * 128 from the first
    estimate on and the values below hold with or without the warm-up of step 2."""
    bench = Bench(dut, seed)
    bench.search = SearchStub()
    await bench.start()
    live = Live(rounds=1, enable=0xF, rate=2, limit=256)
    run = Run(bench, live, 4, mode=mode)
    species = [0, 0, 1, 1]
    traded = list(species)
    traded[pair[0]], traded[pair[1]] = species[pair[1]], species[pair[0]]
    order = list(range(4))
    order[pair[0]], order[pair[1]] = pair[1], pair[0]

    def ions(frame, mover=(200, 100)):
        late = (150, 150) if frame >= 4 else (150, 150, 0)
        return crystal([(10, 10), mover, late, (20, 30)],
                       species=species if frame < 5 else traded)

    # Seed the averages: the mover rises at its fourth estimate, the late track starts at 4
    for n in range(5):
        await run.frame(ions(n), f"seed {n}")
    assert motion_events(bench) == [(3, 1, True)], f"events {motion_events(bench)}"

    # Measured species trade in frame 5, the search declares the reorder in frame 6
    await run.frame(ions(5), "species traded")
    assert [entry[1] for entry in confirmed(bench)] == species
    bench.search.declare(code, order, gain=0x1234, streak=2)
    await run.frame(ions(6), "reorder declared")
    word2 = bench.records[-1][2][0]
    entries = confirmed(bench)
    words = [motion_word(bench, site) for site in range(4)]
    dut._log.info("reorder declared: word 2 %#x, entries %s, motion %s", word2, entries, words)
    assert word2 >> 56 & 1 and word2 & 0x7FFFFFF == code, f"word 2 {word2:#x}"
    assert entries == [(1, s, s) for s in traded], f"entries {entries}"
    assert [word["avg"] for word in words] == [(10, 10), (200, 100), (150, 150), (20, 30)]
    assert [word["alarm"] for word in words] == [0, 1, 0, 0], f"alarms {words}"
    assert motion_events(bench) == [(3, 1, True)], f"events {motion_events(bench)}"

    # The late track counts on: its fourth estimate is in frame 7
    for n in range(7, 9):
        await run.frame(ions(n), f"after the reorder {n}")
    assert motion_events(bench) == [(3, 1, True), (7, 2, True)], f"events {motion_events(bench)}"

    # The mover settles: 200, 150, 112 and 100, 75, 56 per axis, below 3/4 of 256 in frame 10
    for n in range(9, 12):
        await run.frame(ions(n, mover=(0, 0)), f"mover settles {n}")
        dut._log.info("frame %d: mover %s", n, motion_word(bench, 1))
    assert motion_word(bench, 1, record=-2)["avg"] == (112, 56)
    events = motion_events(bench)
    dut._log.info("events %s", events)
    assert events == [(3, 1, True), (7, 2, True), (10, 1, False)], f"events {events}"


@cocotb.test()
async def test_declared_reorder_linear(dut):
    """A declared swap of the mover and its neighbour leaves averages, counts and alarms in place."""
    await declared_reorder(dut, 62, 0, swap_code(1, 1), (1, 2))


@cocotb.test()
async def test_declared_reorder_2d(dut):
    """A declared 2D exchange of the mover and a still track leaves averages, counts and alarms."""
    await declared_reorder(dut, 63, 1, swap_code(6, 1, 3), (1, 3))


@cocotb.test()
async def test_warm_up(dut):
    """k = 3: the shift grows 0, 1, 2, 2, 3, ... with the count and the alarm waits for 8 estimates.

    The expected averages are worked out by hand from step 2 of Micromotion averages."""
    bench = Bench(dut, 64)
    await bench.start()
    live = Live(rounds=1, enable=0x1, rate=3, limit=100)
    run = Run(bench, live, 2)
    first_vx = [64, 0, 0, 0, 0, 0, 0, 0, 0]
    second_vx = [-64, 0, 0, 0, 0, 0, 0, 0, 0]

    # M after each estimate and its avg = M >>> 7
    first_mean = [8192, 4096, 3072, 2304, 2016, 1764, 1543, 1350, 1181]
    first_avg = [64, 32, 24, 18, 15, 13, 12, 10, 9]
    second_mean = [-8192, -4096, -3072, -2304, -2016, -1764, -1544, -1351, -1183]
    second_avg = [-64, -32, -24, -18, -16, -14, -13, -11, -10]
    assert [mean >> 7 for mean in first_mean + second_mean] == first_avg + second_avg

    failures = []
    model_failure = None
    for n in range(9):
        try:
            await run.frame(crystal([(first_vx[n], 100), (second_vx[n], 0)]), f"warm-up {n}")
        except AssertionError as error:
            model_failure = model_failure or error
        got = [motion_word(bench, site)["avg"] for site in range(2)]
        alarms = [motion_word(bench, site)["alarm"] for site in range(2)]
        want = [(first_avg[n], 100), (second_avg[n], 0)]
        dut._log.info("estimate %d: averages %s, expected %s, alarms %s", n + 1, got, want, alarms)
        if got != want:
            failures.append(f"estimate {n + 1}: averages {got}, expected {want}")

    # The first track's sum is at least 100 throughout, so it rises at its eighth estimate
    events = motion_events(bench)
    dut._log.info("motion events %s", events)
    if events != [(7, 0, True)]:
        failures.append(f"events {events}, expected [(7, 0, True)]")
    assert not failures, "; ".join(failures)
    if model_failure is not None:
        raise model_failure


@cocotb.test()
async def test_rates(dut):
    """k = 0 follows every estimate, k = 3, 5 and 7 warm up on varying estimates and k = 7 waits
    for 128 estimates.

    Every track opens with an estimate far from the rest, so the shifts of the warm-up decide
    the alarms: only the k = 7 track rises, at its 128th estimate. With the first estimate at
    full weight the k = 7 track would stay below its limit and the k = 3 and k = 5 tracks would
    rise when their counts allow it."""
    bench = Bench(dut, 54)
    await bench.start()
    live = Live(rounds=1, enable=0xF, rate=(0, 7, 3, 5), limit=(300, 300, 400, 300))
    run = Run(bench, live, 4)
    rng = random.Random(54)
    for n in range(140):
        fast = (rng.randint(60, 250), rng.randint(60, 250))
        slow = (0, 0) if n == 0 else (rng.randint(160, 250), rng.randint(160, 250))
        third = (600, 600) if n == 0 else (rng.randint(60, 120), rng.randint(60, 120))
        fifth = (500, 400) if n < 2 else (rng.randint(40, 140), rng.randint(40, 140))
        await run.frame(crystal([fast, slow, third, fifth], species=[0, 1, 2, 3]), f"rates {n}")
        if n == 126:
            early = [event for event in motion_events(bench) if event[1] == 1]
            assert not early, f"k = 7 alarm before 128 estimates {early}"
    events = motion_events(bench)
    late = [event for event in events if event[1] != 0]
    dut._log.info("k = 0 events %d, k = 3, 5 and 7 events %s, averages %s",
                  len(events) - len(late), late, [motion_word(bench, site)["avg"] for site in range(4)])
    assert late == [(127, 1, True)], f"k = 3, 5 and 7 events {late}"
    assert len(events) - len(late) > 4, "k = 0 alarm did not follow the estimates"


@cocotb.test()
async def test_count_saturation(dut):
    """k = 7: after 256 varying estimates the count holds at 255, so a step of the estimate moves
    the average by 2^-7 of the step and does not restart the warm-up at the estimate.

    The expected averages are worked out in the test from step 2 of Micromotion averages. A count
    that wrapped to 0 would take the step whole, and the first estimate at full weight would
    still show in the average after 256 estimates."""
    bench = Bench(dut, 55)
    await bench.start()
    live = Live(rounds=1, enable=0x1, rate=7, limit=0x1000)
    run = Run(bench, live, 1)
    rng = random.Random(55)
    estimates = [(rng.randint(-200, 200), rng.randint(-200, 200)) for _ in range(256)]
    estimates += [(1000, -1000)] * 44

    # Work the averages with the warm-up, with the old rule and with a wrapping count
    def averages(rule):
        means = [0, 0]
        count = 0
        out = []
        for estimate in estimates:
            if rule == "old":
                shift = 7 if count else 0
            else:
                shift = min(7, count.bit_length())
            means = [mean + ((value * 128 - mean) >> shift) for mean, value in zip(means, estimate)]
            count = (count + 1) % 256 if rule == "wrap" else min(count + 1, 255)
            out.append((means[0] >> 7, means[1] >> 7))
        return out

    want = averages("warm")
    old = averages("old")
    wrapped = averages("wrap")
    dut._log.info("estimate 256: warm-up %s, old rule %s; step: warm-up %s, wrapping count %s",
                  want[255], old[255], want[256], wrapped[256])
    assert want[255] != old[255] and want[256] != wrapped[256], "the estimates do not tell the rules apart"

    failures = []
    for n, estimate in enumerate(estimates):
        await run.frame(crystal([estimate]), f"count {n}" if n < 256 else f"step {n - 256}")
        if n in (0, 1, 2, 63, 64, 255, 256, 257, 299):
            got = motion_word(bench, 0)["avg"]
            dut._log.info("estimate %d: average %s, expected %s", n + 1, got, want[n])
            if got != want[n]:
                failures.append(f"estimate {n + 1}: average {got}, expected {want[n]}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_switch_off_and_on(dut):
    """ENABLE and ROUNDS switched off clear the averages and alarms without events."""
    bench = Bench(dut, 56)
    await bench.start()
    live = Live(rounds=1, enable=0x3, rate=0, limit=100)
    run = Run(bench, live, 3)
    motion = [(200, 0), (0, 200), (10, 0)]
    await run.frame(crystal(motion, species=[0, 1, 1]), "both on")
    assert len(motion_events(bench)) == 2
    live.enable = 0x2
    await run.frame(crystal(motion, species=[0, 1, 1]), "species 0 off")
    assert motion_word(bench, 0) == {"avg": (0, 0), "frame": (0, 0), "flags": 0, "alarm": 0}
    live.enable = 0x3
    await run.frame(crystal([(0, 0), (0, 200), (10, 0)], species=[0, 1, 1]), "species 0 on")
    live.rounds = 0
    await run.frame(crystal(motion, species=[0, 1, 1]), "rounds 0")
    live.rounds = 2
    await run.frame(crystal(motion, species=[0, 1, 1]), "rounds 2")
    events = motion_events(bench)
    dut._log.info("events %s", events)
    assert events == [(0, 0, True), (0, 1, True), (4, 0, True), (4, 1, True)], f"events {events}"


@cocotb.test()
async def test_coasting(dut):
    """A dark track keeps its average, reports no frame fields and can still change its alarm."""
    bench = Bench(dut, 57)
    await bench.start()
    live = Live(rounds=1, enable=0x1, rate=1, limit=200, coast_limit=20)
    run = Run(bench, live, 3)
    for n in range(4):
        await run.frame(crystal([(10, 10), (150, 100), (10, 10)]), f"seed {n}")
    for n in range(3):
        await run.frame(crystal([(10, 10), None, (10, 10)]), f"dark {n}")
    word = motion_word(bench, 1)
    dut._log.info("coasting: %s", word)
    assert word["frame"] == (0, 0) and word["flags"] == 0 and word["alarm"] == 1
    live.limit = 400
    await run.frame(crystal([(10, 10), None, (10, 10)]), "limit raised")
    live.limit = 200
    await run.frame(crystal([(10, 10), None, (10, 10)]), "limit back")
    events = motion_events(bench)
    dut._log.info("events %s", events)
    assert events == [(1, 1, True), (7, 1, False), (8, 1, True)], f"events {events}"


@cocotb.test()
async def test_refused(dut):
    """Clipped, singular, saturated and unestimated ions leave the average; converged does not gate."""
    bench = Bench(dut, 58)
    await bench.start()
    live = Live(rounds=1, enable=0xF, rate=3, limit=0x800)
    run = Run(bench, live, 5)
    base = [(64, 32)] * 5

    # Seed four estimates, so that the next one is taken at the full rate with or without warm-up
    for n in range(4):
        await run.frame(crystal(base), f"seed {n}")
    refused = [(900, 900, EST_ESTIMATED | EST_CLIPPED),
               (900, 900, EST_ESTIMATED | EST_SINGULAR | EST_CONVERGED),
               (900, 900, EST_ESTIMATED | EST_SATURATED),
               (900, 900, 0),
               (900, 900, EST_ESTIMATED)]
    await run.frame(crystal(refused), "refused")
    words = [motion_word(bench, site) for site in range(5)]
    dut._log.info("words %s", words)
    assert [word["avg"] for word in words[:4]] == [(64, 32)] * 4
    assert words[4]["avg"] == (64 + (900 - 64) // 8, 32 + (900 - 32) // 8)
    assert words[1]["frame"] == (900, 900) and words[1]["flags"] == refused[1][2]


@cocotb.test()
async def test_mode_change(dut):
    """A mode change clears the table: alarms go without events and the new tracks start empty."""
    bench = Bench(dut, 59)
    await bench.start()
    live = Live(rounds=1, enable=0x1, rate=1, limit=100)
    run = Run(bench, live, 4)
    for n in range(3):
        await run.frame(crystal([(100, 100), (0, 0), (120, 60), (0, 0)]), f"linear {n}")
    start = len(bench.events)
    run.mode = 1
    await run.frame(crystal([(0, 0), (0, 0), (0, 0), (0, 0)]), "2D, cleared")
    await run.frame(crystal([(0, 0), (0, 0), (0, 0), (0, 0)]), "2D")
    dut._log.info("events after the clear %s", bench.events[start:])
    assert not bench.events[start:], f"events {bench.events[start:]}"
    assert all(motion_word(bench, site)["alarm"] == 0 for site in range(4))
    run.ion_count = 3
    await run.frame(crystal([(300, 300), (0, 0), (0, 0)]), "count 3, cleared")
    assert motion_events(bench, start) == [], "a new track rose on its first estimate with k = 1"


@cocotb.test()
async def test_random_motion(dut):
    """Random estimates, flags, parameters and ions in both modes, with losses, new tracks,
    window moves and aborted frames."""
    bench = Bench(dut, 60)
    bench.p_ready = 0.7
    await bench.start()
    rng = random.Random(60)
    flags = [GOOD, GOOD, EST_ESTIMATED, GOOD | EST_CLIPPED, GOOD | EST_SINGULAR,
             GOOD | EST_SATURATED, 0]
    run = Run(bench, Live(), 10)
    origin = [200, 100]
    for n in range(90):
        if n == 60:
            run.mode = 1
        if rng.random() < 0.1:
            origin[0] += rng.randint(-2, 2)
            origin[1] += rng.randint(-1, 1)
        run.live = Live(rounds=rng.choice([0, 1, 1, 2]), enable=rng.choice([0xF, 0xF, 0x7, 0x5]),
                        rate=tuple(rng.randint(0, 3) for _ in range(4)),
                        limit=tuple(rng.choice([64, 200, 400, 0x7FFF]) for _ in range(4)),
                        coast_limit=2)
        motion = []
        for k in range(10):
            if rng.random() < 0.15:
                motion.append(None)
            else:
                motion.append((rng.randint(-300, 600), rng.randint(-300, 600), rng.choice(flags)))
        species = [k % 4 for k in range(10)]
        ions = crystal(motion, species=species, spacing=6)
        for ion in ions:
            ion.x += rng.randint(-1, 1) * 128
        status = 0x1 if rng.random() < 0.05 else 0
        await run.frame(ions, f"random {n}", status=status, x0=origin[0], y0=origin[1])
    dut._log.info("motion events %d", len(motion_events(bench)))
    assert len(motion_events(bench)) > 5, "too few alarm changes to judge"
