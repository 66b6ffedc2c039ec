"""Rotating-mode arithmetic units against the model"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import rot_arith

CLK_NS = 3
CORDIC_LIMIT = 80
TURN_LATENCY = 5
SUMS_LATENCY = 8
RESID_LATENCY = 4
TURN = 1 << 24
QUARTER = 1 << 22

INPUTS = ("cordic_start", "cordic_vector", "cordic_angle", "cordic_x", "cordic_y",
          "turn_in_valid", "turn_in_back", "turn_in_sin", "turn_in_cos", "turn_in_x",
          "turn_in_y", "turn_in_off_x", "turn_in_off_y", "turn_in_tag", "sums_clear",
          "sums_valid", "sums_qx", "sums_qy", "sums_mx", "sums_my", "resid_start",
          "resid_mag", "resid_limit")


def put(signal, value):
    """Drive a signed or unsigned value as its two's complement bits."""
    signal.value = value & ((1 << len(signal)) - 1)


def signed(signal):
    return signal.value.to_signed()


def unsigned(signal):
    return signal.value.to_unsigned()


def seed_rng(salt):
    return random.Random((cocotb.RANDOM_SEED + salt) & 0xFFFFFFFF)


async def start(dut):
    """Clock, inputs at 0, a reset of a few cycles."""
    for name in INPUTS:
        getattr(dut, name).value = 0
    Clock(dut.clk, CLK_NS, unit="ns").start()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def cordic_run(dut, vector, angle=0, x=0, y=0):
    """One CORDIC run from a falling edge: the cycles to done and the outputs."""
    assert int(dut.cordic_busy.value) == 0, "CORDIC busy before its start"
    dut.cordic_start.value = 1
    dut.cordic_vector.value = int(vector)
    put(dut.cordic_angle, angle)
    put(dut.cordic_x, x)
    put(dut.cordic_y, y)
    await FallingEdge(dut.clk)
    dut.cordic_start.value = 0
    cycles = 1
    while not int(dut.cordic_done.value):
        assert int(dut.cordic_busy.value) == 1, f"CORDIC idle after {cycles} cycles with no done"
        assert cycles < CORDIC_LIMIT, f"no done within {CORDIC_LIMIT} cycles"
        await FallingEdge(dut.clk)
        cycles += 1
    result = {"sin": signed(dut.cordic_sin), "cos": signed(dut.cordic_cos),
              "delta": signed(dut.cordic_delta), "mag": unsigned(dut.cordic_mag)}
    return cycles, result


async def check_sincos(dut, angles, label):
    cycles_seen = set()
    for angle in angles:
        cycles, got = await cordic_run(dut, False, angle=angle)
        cycles_seen.add(cycles)
        want = rot_arith.sincos(angle)
        assert (got["sin"], got["cos"]) == want, \
            f"{label}: sincos({angle:#x}) gave {got['sin']}, {got['cos']}, model {want}"
    dut._log.info("%s: %d angles match, %s cycles to done", label, len(angles), sorted(cycles_seen))
    return cycles_seen


async def check_vector(dut, pairs, label):
    cycles_seen = set()
    for x, y in pairs:
        cycles, got = await cordic_run(dut, True, x=x, y=y)
        cycles_seen.add(cycles)
        want = rot_arith.vector(x, y)
        assert (got["delta"], got["mag"]) == want, \
            f"{label}: vector({x}, {y}) gave {got['delta']}, {got['mag']}, model {want}"
    dut._log.info("%s: %d vectors match, %s cycles to done", label, len(pairs), sorted(cycles_seen))
    return cycles_seen


@cocotb.test()
async def test_sincos_directed(dut):
    """Zero, quarter and half turns, one LSB either side, the top angle."""
    await start(dut)
    angles = []
    for base in (0, QUARTER, 2 * QUARTER, 3 * QUARTER):
        for step in (-2, -1, 0, 1, 2):
            angles.append((base + step) % TURN)
    angles += [TURN - 1, TURN // 8, 3 * TURN // 8, 5 * TURN // 8, 7 * TURN // 8]
    cycles = await check_sincos(dut, angles, "directed angles")
    assert len(cycles) == 1, f"run length varies: {sorted(cycles)}"


@cocotb.test()
async def test_sincos_random(dut):
    """Random angles, and results held until the next start."""
    await start(dut)
    rng = seed_rng(1)
    await check_sincos(dut, [rng.randrange(TURN) for _ in range(400)], "random angles")
    held = (signed(dut.cordic_sin), signed(dut.cordic_cos))
    await ClockCycles(dut.clk, 10)
    assert (signed(dut.cordic_sin), signed(dut.cordic_cos)) == held, "sine and cosine moved while idle"


def vector_cases(rng):
    """Vectors whose larger component has every bit length from 1 to 56."""
    top = 1 << 55
    pairs = [(0, 0), (-top, 0), (0, -top), (-top, -top), (top - 1, top - 1), (-top, top - 1),
             (1, 0), (0, 1), (-1, 0), (0, -1), (-1, -1), (1, -1)]
    for length in range(1, 57):
        high = min(1 << length, top + 1)
        low = 1 << (length - 1)
        for _ in range(6):
            big = rng.randrange(low, high)
            if big > top - 1:
                big = top
            small = rng.randrange(0, big + 1)
            sign_big = -1 if rng.random() < 0.5 or big == top else 1
            sign_small = -1 if rng.random() < 0.5 else 1
            value_big = sign_big * big
            value_small = max(-top, min(top - 1, sign_small * small))
            if rng.random() < 0.5:
                pairs.append((value_big, value_small))
            else:
                pairs.append((value_small, value_big))
        magnitude = min(low, top - 1)
        pairs += [(magnitude, 0), (0, magnitude), (-magnitude, 0), (0, -magnitude),
                  (-magnitude, 1), (-magnitude, -1)]
    return pairs


@cocotb.test()
async def test_vector_every_length(dut):
    """Angle and magnitude at every magnitude from 1 to 2^55, both half planes, zero axes."""
    await start(dut)
    rng = seed_rng(2)
    cycles = await check_vector(dut, vector_cases(rng), "vector lengths")
    assert len(cycles) == 1, f"run length varies: {sorted(cycles)}"
    dut._log.info("CORDIC cycles from start to done: %d", cycles.pop())


@cocotb.test()
async def test_vector_random(dut):
    """Random vectors over the whole input range, mixed with sine and cosine runs."""
    await start(dut)
    rng = seed_rng(3)
    top = 1 << 55
    for n in range(300):
        if n % 3 == 0:
            await check_sincos(dut, [rng.randrange(TURN)], "mixed angle")
        bits = rng.randrange(1, 57)
        x = max(-top, min(top - 1, rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1))))
        y = max(-top, min(top - 1, rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1))))
        await check_vector(dut, [(x, y)], "random vector")
    await ClockCycles(dut.clk, 1)


@cocotb.test()
async def test_back_to_back_runs(dut):
    """A start in the cycle of done is taken."""
    await start(dut)
    rng = seed_rng(4)
    for _ in range(20):
        angle = rng.randrange(TURN)
        await check_sincos(dut, [angle], "back to back")
        # check_sincos returns in the done cycle, so the next start goes in that cycle
    await check_vector(dut, [(123456789, -987654321)], "back to back")


def turn_model(vec):
    tx, ty = rot_arith.turn(vec["sin"], vec["cos"], vec["x"], vec["y"], back=vec["back"])
    return (rot_arith.round8(tx) + vec["off_x"], rot_arith.round8(ty) + vec["off_y"],
            rot_arith.round16(tx), rot_arith.round16(ty))


def turn_vectors(rng, count):
    p_top = 1 << 19
    o_top = 1 << 25
    special = [0, 1, 2 * QUARTER, QUARTER, 3 * QUARTER, TURN - 1]
    vectors = []
    for n in range(count):
        angle = special[n] if n < len(special) else rng.randrange(TURN)
        sin, cos = rot_arith.sincos(angle)
        pick = rng.random()
        if pick < 0.15:
            x, y = rng.choice((-p_top, p_top - 1)), rng.choice((-p_top, p_top - 1))
        else:
            x, y = rng.randrange(-p_top, p_top), rng.randrange(-p_top, p_top)
        if rng.random() < 0.15:
            off_x, off_y = rng.choice((-o_top, o_top - 1)), rng.choice((-o_top, o_top - 1))
        else:
            off_x, off_y = rng.randrange(-o_top, o_top), rng.randrange(-o_top, o_top)
        vectors.append({"back": rng.random() < 0.5, "sin": sin, "cos": cos, "x": x, "y": y,
                        "off_x": off_x, "off_y": off_y, "tag": n & 0xFF})
    return vectors


@cocotb.test()
async def test_turn_stream(dut):
    """Turned and turned-back vectors, one a cycle and with gaps, at the fixed latency."""
    await start(dut)
    rng = seed_rng(5)
    vectors = turn_vectors(rng, 2000)
    sent_cycle = {}
    got = []
    cycle = 0

    async def watch():
        nonlocal cycle
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.turn_out_valid.value):
                got.append((cycle, unsigned(dut.turn_out_tag), signed(dut.turn_out_coarse_x),
                            signed(dut.turn_out_coarse_y), signed(dut.turn_out_fine_x),
                            signed(dut.turn_out_fine_y)))

    watcher = cocotb.start_soon(watch())
    p_valid = 1.0
    for n, vec in enumerate(vectors):
        if n == 1000:
            p_valid = 0.6
        while rng.random() >= p_valid:
            dut.turn_in_valid.value = 0
            await FallingEdge(dut.clk)
        dut.turn_in_valid.value = 1
        dut.turn_in_back.value = int(vec["back"])
        for field in ("sin", "cos", "x", "y", "off_x", "off_y", "tag"):
            put(getattr(dut, f"turn_in_{field}"), vec[field])
        sent_cycle[n] = cycle
        await FallingEdge(dut.clk)
    dut.turn_in_valid.value = 0
    await ClockCycles(dut.clk, TURN_LATENCY + 2)
    watcher.cancel()
    assert len(got) == len(vectors), f"{len(got)} turned vectors out for {len(vectors)} in"
    for n, (vec, out) in enumerate(zip(vectors, got)):
        out_cycle, tag, *values = out
        assert tag == vec["tag"], f"vector {n}: tag {tag}, expected {vec['tag']}"
        assert out_cycle - sent_cycle[n] == TURN_LATENCY, \
            f"vector {n}: out {out_cycle - sent_cycle[n]} cycles after in"
        want = turn_model(vec)
        assert tuple(values) == want, f"vector {n} {vec}: got {values}, model {want}"
    dut._log.info("turn pipeline: %d vectors match at latency %d", len(vectors), TURN_LATENCY)


def exact_sums(sites):
    sums = {"n": len(sites), "sx": 0, "sd": 0, "q2": 0, "m2": 0}
    for qx, qy, mx, my in sites:
        sums["sx"] += qx * my - qy * mx
        sums["sd"] += qx * mx + qy * my
        sums["q2"] += qx * qx + qy * qy
        sums["m2"] += mx * mx + my * my
    return sums


def put_site(dut, site):
    """Drive one site's (qx, qy, mx, my) on the sums inputs."""
    for name, value in zip(("sums_qx", "sums_qy", "sums_mx", "sums_my"), site):
        put(getattr(dut, name), value)


def read_sums(dut):
    return {"n": unsigned(dut.sums_n), "sx": signed(dut.sums_sx), "sd": signed(dut.sums_sd),
            "q2": unsigned(dut.sums_q2), "m2": unsigned(dut.sums_m2)}


def fits(sums):
    return (-(1 << 55) <= sums["sx"] < 1 << 55 and -(1 << 55) <= sums["sd"] < 1 << 55
            and sums["q2"] < 1 << 64 and sums["m2"] < 1 << 46)


async def feed_sums(dut, rng, sites, p_valid=1.0, clear=True):
    """Clear, send the sites, wait for busy to fall; the cycles from the last site to idle."""
    if clear:
        dut.sums_clear.value = 1
        await FallingEdge(dut.clk)
        dut.sums_clear.value = 0
    for site in sites:
        while rng.random() >= p_valid:
            dut.sums_valid.value = 0
            await FallingEdge(dut.clk)
        dut.sums_valid.value = 1
        put_site(dut, site)
        await FallingEdge(dut.clk)
    dut.sums_valid.value = 0
    cycles = 0
    while int(dut.sums_busy.value):
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles <= SUMS_LATENCY, "sums busy for too long"
    return cycles


async def residual(dut, mag, limit):
    dut.resid_start.value = 1
    put(dut.resid_mag, mag)
    put(dut.resid_limit, limit)
    await FallingEdge(dut.clk)
    dut.resid_start.value = 0
    cycles = 1
    while not int(dut.resid_done.value):
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles <= 2 * RESID_LATENCY, "no residual done"
    return cycles, unsigned(dut.resid_value), int(dut.resid_ok.value)


async def check_frame(dut, rng, sites, label, p_valid=1.0, limits=None, mag=None):
    """Sums of one frame, then the residual at the model's magnitude against several limits."""
    await feed_sums(dut, rng, sites, p_valid)
    want = exact_sums(sites)
    assert fits(want), f"{label}: the exact sums leave their widths: {want}"
    got = read_sums(dut)
    assert got == want, f"{label}: sums {got}, exact {want}"
    if mag is None:
        _, mag = rot_arith.vector(want["sd"], want["sx"])
    r_want = rot_arith.residual(want["q2"], want["m2"], mag)
    for limit in limits or (rng.randrange(1 << 16),):
        cycles, value, ok = await residual(dut, mag, limit)
        assert cycles == RESID_LATENCY, f"{label}: residual took {cycles} cycles"
        assert value == r_want, f"{label}: residual {value}, model {r_want}"
        assert ok == int(r_want <= limit * want["n"]), \
            f"{label}: ok {ok} for R {r_want}, limit {limit}, n {want['n']}"
    return r_want


def random_sites(rng, count, q_top=1 << 28, m_top=1 << 19):
    sites = []
    for _ in range(count):
        sites.append((rng.randrange(-q_top, q_top), rng.randrange(-q_top, q_top),
                      rng.randrange(-m_top, m_top), rng.randrange(-m_top, m_top)))
    return sites


def rotated_sites(rng, count):
    """Ions near the predictions turned by a small angle, as a frame gives them."""
    angle = rng.randrange(-(1 << 16), 1 << 16)
    sin, cos = rot_arith.sincos(angle)
    sites = []
    for _ in range(count):
        px, py = rng.randrange(-(1 << 17), 1 << 17), rng.randrange(-(1 << 17), 1 << 17)
        qx, qy = px << 8, py << 8
        tx, ty = rot_arith.turn(sin, cos, px, py)
        mx = rot_arith.sat20(rot_arith.round8(tx) + rng.randrange(-40, 41))
        my = rot_arith.sat20(rot_arith.round8(ty) + rng.randrange(-40, 41))
        sites.append((qx, qy, mx, my))
    return sites


@cocotb.test()
async def test_sums_random(dut):
    """Random frames of 1 to 64 sites, with gaps, and their residuals."""
    await start(dut)
    rng = seed_rng(6)
    for frame in range(60):
        count = rng.randrange(1, 65)
        sites = rotated_sites(rng, count) if frame % 2 else random_sites(rng, count)
        await check_frame(dut, rng, sites, f"frame {frame}", p_valid=rng.choice((1.0, 0.5)),
                          limits=(0, 1, rng.randrange(1 << 16), (1 << 16) - 1))
    dut._log.info("sums: 60 random frames match")


@cocotb.test()
async def test_sums_widest(dut):
    """64 sites at the extreme values that a turned Q.16 prediction reaches, on every sum."""
    await start(dut)
    rng = seed_rng(7)
    q_low, q_high = -(1 << 28), (1 << 28) - 1
    m_low, m_high = -(1 << 19), (1 << 19) - 1
    corners = {
        "sx high": (q_low, q_high, m_high, m_low),
        "sx low": (q_low, q_low, m_low, m_high),
        "sd high": (q_low, q_low, m_low, m_low),
        "sd low": (q_low, q_low, m_high, m_high),
        "q2 and m2 high": (q_low, q_low, m_low, m_low),
        "mixed": (q_high, q_low, m_low, m_high),
    }
    for label, site in corners.items():
        await check_frame(dut, rng, [site] * 64, label, limits=(0, (1 << 16) - 1))
    # Drive the full 30-bit range of q on one axis at a time, over as many sites as Q2 holds
    full = [(-(1 << 29), 0, m_low, m_low)] * 32
    await check_frame(dut, rng, full, "qx at -2^29", limits=(0,))
    full = [(0, (1 << 29) - 1, m_high, m_low)] * 32
    await check_frame(dut, rng, full, "qy at 2^29 - 1", limits=(0,))


@cocotb.test()
async def test_residual_clamp_and_equality(dut):
    """R clamps at 0, and the limit test passes at R = limit * n and fails one above."""
    await start(dut)
    rng = seed_rng(8)
    for frame in range(30):
        count = rng.randrange(1, 65)
        sites = rotated_sites(rng, count)
        want = exact_sums(sites)
        fit = want["q2"] + (want["m2"] << 16)
        # Clamp R at 0 with a magnitude beyond the fit
        over = min((fit >> 9) + rng.randrange(1, 1 << 20), (1 << 56) - 1)
        r = await check_frame(dut, rng, sites, f"clamp {frame}", limits=(0, 1), mag=over)
        assert r == 0
        # Leave R = limit * n exactly
        limit = rng.randrange(0, min(1 << 16, (fit >> 24) // count + 1))
        target = limit * count
        mag = (fit - (target << 24)) >> 9
        cycles, value, ok = await residual(dut, mag, limit)
        assert value == target == rot_arith.residual(want["q2"], want["m2"], mag)
        assert ok == 1, f"R {value} = limit {limit} * n {count} not accepted"
        if limit > 0:
            cycles, value, ok = await residual(dut, mag, limit - 1)
            assert ok == 0, f"R {value} above (limit - 1) * n accepted"
        # Step R one above the bound
        mag_up = (fit - ((target + 1) << 24)) >> 9
        if mag_up >= 0:
            cycles, value, ok = await residual(dut, mag_up, limit)
            assert value == target + 1 and ok == 0, f"R {value} above {target} accepted"
    dut._log.info("residual: clamp and equality hold on 30 frames")


@cocotb.test()
async def test_sums_clear_in_flight(dut):
    """A clear drops the terms in flight; a site with the clear is the first of the new sums."""
    await start(dut)
    rng = seed_rng(9)
    old = random_sites(rng, 3)
    await feed_sums(dut, rng, old)
    # Leave sites in flight as the clear comes
    for site in random_sites(rng, 3):
        dut.sums_valid.value = 1
        put_site(dut, site)
        await FallingEdge(dut.clk)
    new = random_sites(rng, 5)
    dut.sums_clear.value = 1
    put_site(dut, new[0])
    await FallingEdge(dut.clk)
    dut.sums_clear.value = 0
    dut.sums_valid.value = 0
    await feed_sums(dut, rng, new[1:], clear=False)
    assert read_sums(dut) == exact_sums(new), "sums after a clear in flight"
    dut._log.info("sums: clear with terms in flight holds")
