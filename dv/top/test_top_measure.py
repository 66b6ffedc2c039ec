"""Latency with 32 fitted ions in a line, a dense chain and two rows, and 2D throughput with 64 ions, on 512x64 frames"""

import time

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from env.camera import frame_beats
from env.flow import bring_up, drain, finish, watch_head
from env.regs import REGS
from env.scene import frames, species_psf_word
from env.tb import find_signal, seed_from_env

import fit_model
import rotate_util

WIDTH, HEIGHT = 512, 64
LATENCY_LIMIT = 20_000
WIDTH_ROUNDS = 2
ALL_SPECIES = 0xF


def motion_registers(rounds=WIDTH_ROUNDS, enable=ALL_SPECIES):
    """MOTION_CTRL with the width rounds after the position rounds and the estimator on for the given species."""
    word = rounds << REGS.MOTION_CTRL_ROUNDS_SHIFT | enable << REGS.MOTION_CTRL_ENABLE_SHIFT
    return ((REGS.MOTION_CTRL, word),)


def measure_registers(species):
    """Registers of every measurement: the species' PSF widths and the estimator on for all of them."""
    return ((REGS.SH_PSF, species_psf_word(species)),) + motion_registers()


def render_frames(x, y, count, rng):
    """Frames of ions of random species placed at x, y, each frame with fresh jitter and noise."""
    species = rng.integers(0, 4, x.size)
    sigmas = np.array([frames.SPECIES_SIGMA[k] for k in species])
    photons = rng.uniform(500.0, 5000.0, x.size)
    background = float(rng.uniform(2.0, 20.0))
    images = []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.1, x.size), y=y + rng.normal(0.0, 0.1, x.size),
                             photons=photons, sigma=sigmas, background=background)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
    return images


def chain_frames(count, seed, widths, sigma, row):
    """Frames of 32 ions of one species along x at a spacing of widths PSF widths, with their truths."""
    rng = np.random.default_rng(seed)
    pitch = widths * sigma
    x = WIDTH / 2 - pitch * 31 / 2 + pitch * np.arange(32) + rng.uniform(0.0, 1.0)
    y = np.full(32, row)
    photons = rng.uniform(2000.0, 5000.0, 32)
    background = float(rng.uniform(2.0, 20.0))
    images, truths = [], []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.05, 32), y=y + rng.normal(0.0, 0.05, 32),
                             photons=photons, sigma=sigma, background=background)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
        truths.append(truth)
    return images, truths


def crystal_frames(columns, rows, count, seed, widths, sigma):
    """Frames of a compact triangular crystal of one species at a spacing of widths PSF widths."""
    rng = np.random.default_rng(seed)
    pitch = widths * sigma
    x = np.array([pitch * (c + 0.5 * (r % 2)) for r in range(rows) for c in range(columns)])
    y = np.array([pitch * np.sqrt(3.0) / 2.0 * r for r in range(rows) for _ in range(columns)])
    x += WIDTH / 2 - x.mean() + rng.uniform(0.0, 1.0)
    y += HEIGHT / 2 - y.mean() + rng.uniform(0.0, 1.0)
    photons = rng.uniform(500.0, 5000.0, x.size)
    background = float(rng.uniform(2.0, 20.0))
    images = []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.05, x.size), y=y + rng.normal(0.0, 0.05, x.size),
                             photons=photons, sigma=sigma, background=background)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
    return images


def truth_neighbour_counts(truth, sigma):
    """Neighbour count of every ion by the fitter's rule, from its rounded true position."""
    ions = [fit_model.FitIon(species=0, x=int(np.floor(x + 0.5)), y=int(np.floor(y + 0.5)), amplitude=0,
                             background=0) for x, y in zip(truth.x, truth.y)]
    config = fit_model.FitConfig(psf_code=(frames.psf_code(sigma),) * 4, win_width=WIDTH, win_height=HEIGHT)
    return sorted(len(found) for found in fit_model.find_neighbours(ions, config))


def fitted_neighbour_counts(tb):
    """Neighbour counts of the ions that the float64 model fitted, frame by frame."""
    return [sorted(len(ion.fit.neighbours) for ion in entry["fitted"]) for entry in tb.model.frame_log]


def lattice_frames(columns, rows, count, seed, top):
    """Frames of a rows x columns lattice of four species whose last row lies at y = top."""
    rng = np.random.default_rng(seed)
    x = np.tile(12.0 + (WIDTH - 24.0) / max(columns - 1, 1) * np.arange(columns), rows)
    y = np.repeat(top - 12.0 * np.arange(rows)[::-1], columns)
    return render_frames(x, y, count, rng)


def zigzag_frames(count, seed, pitch, bottom):
    """Frames of 32 ions of four species in two staggered rows, the lower one at y = bottom."""
    rng = np.random.default_rng(seed)
    index = np.arange(32)
    x = WIDTH / 2 - pitch * 31 / 4 + pitch * (index // 2) + pitch / 2 * (index % 2)
    y = bottom - pitch * (index % 2)
    return render_frames(x, y, count, rng)


class BankReleaseProbe:
    """Bank status of the frame store, read through the hierarchy.

    Neither the ports nor the registers show when a bank is released, so
    this probe reads the frame store's own status (store_ingest_bank_free
    and store_ingest_bank) and, as a cross-check, the three release pulses
    inside the design. It runs as an agent of the cycle loop, so its cycles
    count as the camera's do."""

    READERS = ("det", "match", "state")

    def __init__(self, tb):
        self.tb = tb
        names = ["store_ingest_bank_free", "store_ingest_bank"]
        for reader in self.READERS:
            names += [f"{reader}_store_release", f"{reader}_store_release_bank"]
        self.signals = {name: find_signal(tb.dut, name) for name in names}
        self.missing = [name for name, signal in self.signals.items() if signal is None]
        self.status = []
        self.releases = []
        tb.checker.expect(not self.missing, tb.cycle,
                          f"frame store signals not found in the hierarchy: {', '.join(self.missing)}")
        if not self.missing:
            tb.agents = tb.agents + (self,)

    def idle(self):
        pass

    def drive(self, cycle):
        pass

    def value(self, name):
        value = self.signals[name].value
        return int(value) if value.is_resolvable else None

    def sample(self, cycle, in_reset):
        if in_reset:
            return
        state = (self.value("store_ingest_bank_free"), self.value("store_ingest_bank"))
        if not self.status or self.status[-1][1] != state:
            self.status.append((cycle, state))
        for reader in self.READERS:
            if self.value(f"{reader}_store_release") == 1:
                self.releases.append((cycle, reader, self.value(f"{reader}_store_release_bank")))

    def offered_free(self, bank, after):
        """First cycle after cycle after in which the frame store offers bank as free, or None."""
        for index, (cycle, (free, offered)) in enumerate(self.status):
            if free != 1 or offered != bank:
                continue
            first = max(cycle, after + 1)
            if index + 1 == len(self.status) or first < self.status[index + 1][0]:
                return first
        return None

    def released(self, bank, after):
        """Cycle after the last of the three releases of bank that follow cycle after, or None."""
        taken = {}
        for cycle, reader, released in self.releases:
            if cycle > after and released == bank and reader not in taken:
                taken[reader] = cycle
        if len(taken) < len(self.READERS):
            return None
        return max(taken.values()) + 1


def bank_margins(dut, tb, probe, frame_pixels, label):
    """Log and return how long before frame n + 2 takes its first pixel the bank of frame n was free.

    Banks are handed out 0, 1, 0, 1 from reset, and the frames of a test are
    the only ones since its reset."""
    if probe.missing:
        return []
    taken = tb.camera.taken_cycles
    frames_sent = len(taken) // frame_pixels
    margins = []
    for number in range(frames_sent - 2):
        bank = number % 2
        next_first = taken[(number + 1) * frame_pixels]
        needed = taken[(number + 2) * frame_pixels]
        last_pixel = taken[(number + 1) * frame_pixels - 1]
        offered = probe.offered_free(bank, next_first)
        released = probe.released(bank, taken[number * frame_pixels])
        if offered is None or released is None:
            tb.checker.error(tb.cycle, f"{label}: bank {bank} of frame {number} never offered free "
                                       f"(status {offered}, releases {released})")
            continue
        margins.append(needed - offered)
        dut._log.info("%s frame %d: bank %d offered free at cycle %d (last release %d), %d cycles after the "
                      "frame's last pixel; frame %d takes its first pixel at cycle %d, a margin of %d cycles",
                      label, number, bank, offered, released - 1, offered - last_pixel, number + 2, needed,
                      needed - offered)
        tb.checker.expect(offered >= released, tb.cycle,
                          f"{label}: bank {bank} offered free at {offered}, before its last release at {released - 1}")
        tb.checker.expect(needed >= offered, tb.cycle,
                          f"{label}: bank {bank} of frame {number} free at {offered}, after frame {number + 2} "
                          f"took its first pixel at {needed}")
    tb.checker.expect(len(margins) == max(frames_sent - 2, 0) and margins, tb.cycle,
                      f"{label}: {len(margins)} bank margins measured for {frames_sent} frames")
    if margins:
        dut._log.info("%s: the bank of frame n was free at least %d cycles before frame n + 2 took its first pixel "
                      "(frame store bank status, hierarchical read)", label, min(margins))
    return margins


def check_estimated(tb, label):
    """Check that every ion on the ion stream carries an estimate, so the width rounds really ran."""
    ions = [ion for frame in tb.ions.frames.values() for ion in frame.ions]
    estimated = sum(1 for ion in ions if ion["motion"]["estimated"])
    tb.log.info("%s: %d of %d ions on the ion stream estimated", label, estimated, len(ions))
    tb.checker.expect(ions and estimated == len(ions), tb.cycle,
                      f"{label}: {estimated} of {len(ions)} ions estimated, every species has the estimator on")


async def record_latencies(dut, tb, images):
    """Send each frame alone and measure its last pixel to its published record"""
    changes, stop = [], []
    cocotb.start_soon(watch_head(tb, changes, stop))
    latencies = []
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        while tb.camera.pending():
            await tb.wait_cycles(64)
        last_pixel = tb.camera.taken_cycles[-1]
        while len(changes) <= number:
            await tb.wait_cycles(16)
        latency = changes[number][0] - last_pixel
        latencies.append(latency)
        dut._log.info("frame %d: last pixel at cycle %d, record published by cycle %d: %d cycles",
                      number, last_pixel, changes[number][0], latency)
    stop.append(True)
    return latencies


async def send_back_to_back(dut, tb, images, label):
    """Send the frames with no gap and check that tready never went low."""
    beats = []
    for image in images:
        beats += frame_beats(image)
    tb.camera.send(beats)
    await tb.wait_cycles(1)
    tb.camera.measure = True
    while tb.camera.pending():
        await tb.wait_cycles(256)
    tb.camera.measure = False
    cycles = tb.camera.taken_cycles[-1] - tb.camera.taken_cycles[0] + 1
    dut._log.info("%s: %d pixels in %d cycles, tready low for %d cycles (first at %s)", label, len(beats),
                  cycles, tb.camera.ready_low_cycles, tb.camera.ready_low_first)
    tb.checker.expect(tb.camera.ready_low_cycles == 0, tb.cycle,
                      f"tready low for {tb.camera.ready_low_cycles} cycles, first at {tb.camera.ready_low_first}")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def latency_32_ions_linear(dut):
    """32 ions on the last rows, four 9x9 species, 4 + 2 rounds: record within 20,000 cycles of the last pixel"""
    seed = seed_from_env(1601)
    started = time.time()
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 32, species=4, fit_iters=4, poll_cycles=5000,
                              watchdog_cycles=600_000, extra=measure_registers(4))
    latencies = await record_latencies(dut, tb, lattice_frames(32, 1, 2, seed, HEIGHT - 6.0))
    dut._log.info("32-ion record latency on 512x64 with %d width rounds: worst %d cycles, limit %d (RING_HEAD "
                  "read back to back); %.0f s of wall time", WIDTH_ROUNDS, max(latencies), LATENCY_LIMIT,
                  time.time() - started)
    tb.checker.expect(max(latencies) <= LATENCY_LIMIT, tb.cycle,
                      f"record latency {max(latencies)} cycles, the specification's limit is {LATENCY_LIMIT}")
    await drain(tb, host, limit=100_000)
    check_estimated(tb, "32 ions in a line")
    await finish(tb, host)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def throughput_64_ions_2d(dut):
    """Back-to-back 512x64 frames of a 4x16 crystal in 2D mode, four species, 4 + 2 rounds: tready stays high"""
    seed = seed_from_env(1602)
    started = time.time()
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 64, mode=1, species=4, fit_iters=4, poll_cycles=2000,
                              watchdog_cycles=1_000_000, extra=measure_registers(4))
    probe = BankReleaseProbe(tb)
    await send_back_to_back(dut, tb, lattice_frames(16, 4, 4, seed, HEIGHT - 8.0), "64 ions in 2D")
    await drain(tb, host, limit=200_000)
    bank_margins(dut, tb, probe, WIDTH * HEIGHT, "64 ions in 2D")
    check_estimated(tb, "64 ions in 2D")
    dut._log.info("64 ions in 2D: %.0f s of wall time", time.time() - started)
    await finish(tb, host)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def throughput_compact_crystal_2d(dut):
    """Back-to-back 512x64 frames of a compact 64-ion crystal at two widths, width 1.2, 9x9, 4 + 2 rounds"""
    seed = seed_from_env(1604)
    started = time.time()
    sigma = frames.SPECIES_SIGMA[0]
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 64, mode=1, species=1, fit_iters=4, poll_cycles=2000,
                              watchdog_cycles=800_000, extra=measure_registers(1))
    probe = BankReleaseProbe(tb)
    await send_back_to_back(dut, tb, crystal_frames(8, 8, 3, seed, 2.0, sigma), "compact crystal in 2D")
    await drain(tb, host, limit=200_000)
    bank_margins(dut, tb, probe, WIDTH * HEIGHT, "compact crystal in 2D")
    check_estimated(tb, "compact crystal in 2D")

    # Report how many ions the detector resolved and how heavy their fit was
    for number, counts in enumerate(fitted_neighbour_counts(tb)):
        dut._log.info("compact crystal frame %d: %d of 64 ions fitted, neighbours per ion %s", number,
                      len(counts), counts)
    dut._log.info("compact crystal: %.0f s of wall time", time.time() - started)
    await finish(tb, host)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def latency_32_ions_dense(dut):
    """32 ions of width 1.2 in a chain at five widths, 9x9, 4 + 2 rounds: all fitted, record within 20,000 cycles"""
    seed = seed_from_env(1605)
    started = time.time()
    sigma = frames.SPECIES_SIGMA[0]
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 32, species=1, fit_iters=4, poll_cycles=5000,
                              watchdog_cycles=600_000, extra=measure_registers(1))
    images, truths = chain_frames(2, seed, 5.0, sigma, HEIGHT - 6.0)
    latencies = await record_latencies(dut, tb, images)
    dut._log.info("32-ion dense chain record latency on 512x64: worst %d cycles, limit %d; %.0f s of wall time",
                  max(latencies), LATENCY_LIMIT, time.time() - started)
    tb.checker.expect(max(latencies) <= LATENCY_LIMIT, tb.cycle,
                      f"record latency {max(latencies)} cycles, the specification's limit is {LATENCY_LIMIT}")
    await drain(tb, host, limit=100_000)

    # Check that the detector resolved every ion and every ion had all of its neighbours
    fitted = fitted_neighbour_counts(tb)
    for number, (counts, truth) in enumerate(zip(fitted, truths)):
        full = truth_neighbour_counts(truth, sigma)
        dut._log.info("dense chain frame %d: %d ions fitted, neighbours per ion %s, from the truth %s", number,
                      len(counts), counts, full)
        tb.checker.expect(counts == full, tb.cycle,
                          f"frame {number}: neighbour counts {counts}, the full chain gives {full}")
    tb.checker.expect(len(fitted) == len(truths), tb.cycle, f"{len(fitted)} frames fitted, {len(truths)} sent")
    check_estimated(tb, "dense chain")
    await finish(tb, host)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def latency_32_ions_rows(dut):
    """32 ions in two staggered rows 7 pixels apart, four 9x9 species, 4 + 2 rounds: record within 20,000 cycles"""
    seed = seed_from_env(1603)
    started = time.time()
    tb, host = await bring_up(dut, seed, WIDTH, HEIGHT, 32, species=4, fit_iters=4, poll_cycles=5000,
                              watchdog_cycles=600_000, extra=measure_registers(4))
    latencies = await record_latencies(dut, tb, zigzag_frames(2, seed, 7.0, HEIGHT - 6.0))
    dut._log.info("32-ion two-row record latency on 512x64: worst %d cycles, limit %d; %.0f s of wall time",
                  max(latencies), LATENCY_LIMIT, time.time() - started)
    tb.checker.expect(max(latencies) <= LATENCY_LIMIT, tb.cycle,
                      f"record latency {max(latencies)} cycles, the specification's limit is {LATENCY_LIMIT}")
    await drain(tb, host, limit=100_000)
    for number, counts in enumerate(fitted_neighbour_counts(tb)):
        dut._log.info("two rows frame %d: %d ions fitted, neighbours per ion %s", number, len(counts), counts)
    check_estimated(tb, "two rows")
    await finish(tb, host)


def rotating_crystal_scene(count, seed, pitch, step):
    """A 64-ion disc of one species at pitch pixels, turning by step radians a frame about the window centre.

    Every ion has 5,000 photons, as in the dense crystal, so that the
    detector resolves the whole disc."""
    rng = np.random.default_rng(seed)
    points = rotate_util.hex_disc(64, pitch, rng)
    centre = (WIDTH / 2 + rng.uniform(-0.5, 0.5), HEIGHT / 2 + rng.uniform(-0.3, 0.3))
    photons = np.full((count, 64), 5000.0)
    angles = [0.2 + step * number for number in range(count)]
    images, truths = rotate_util.rotating_frames(points, angles, [centre] * count, [(0, 0)] * count, photons,
                                     [frames.SPECIES_SIGMA[0]] * 64, WIDTH, HEIGHT, seed,
                                     background=float(rng.uniform(2.0, 20.0)), jitter=0.05)
    setup = dict(width=WIDTH, height=HEIGHT, ions=64, species=1, fit_iters=4, centre=centre, step=step,
                 extra=motion_registers())
    return rotate_util.Scene(images, setup, truths=truths)


def rotating_crystal_plan(check, scene, records, events):
    """The model locks on the disc and tracks all 64 ions, so every frame after the first runs the angle estimate."""
    accepted = rotate_util.frames_with(records, "accepted")
    tracked = [rotate_util.held(words) for _, _, words in records]
    used = [rotate_util.rotation(words)["used"] for _, _, words in records]
    check(accepted == list(range(1, len(scene.images))) and min(used[1:], default=0) == 64,
          f"accepted frames {accepted}, tracks held {tracked}, tracks used {used}")


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def throughput_64_ions_rotating(dut):
    """Back-to-back 512x64 frames of a 64-ion disc at 6.5 px turning 0.3 rad a frame, 4 + 2 rounds: tready stays high"""
    seed = seed_from_env(1606)
    started = time.time()
    scene = rotating_crystal_scene(4, seed, 6.5, 0.3)
    tb, host = await rotate_util.bring_up(dut, seed, poll_cycles=2000, watchdog_cycles=1_200_000, **scene.setup)
    images = scene.images
    probe = BankReleaseProbe(tb)
    await send_back_to_back(dut, tb, images, "64 ions rotating")
    await drain(tb, host, limit=200_000)
    bank_margins(dut, tb, probe, WIDTH * HEIGHT, "64 ions rotating")
    check_estimated(tb, "64 ions rotating")

    # Require the model to lock on the disc, so that every frame after the first runs the whole angle estimate
    tb.sync_model()
    records = tb.model.records()
    rotate_util.log_rotation(tb, records)
    rotating_crystal_plan(lambda condition, message: rotate_util.plan(tb, condition, message), scene, records,
                          tb.model.events())
    tracked = [rotate_util.held(words) for _, _, words in records]
    dut._log.info("64 ions rotating: tracks held %s, %.0f s of wall time", tracked, time.time() - started)
    await rotate_util.finish_rotating(tb, host)
