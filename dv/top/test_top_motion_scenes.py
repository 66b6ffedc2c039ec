"""Micromotion scenes at the top level"""

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import frames, psf_word
from env.tb import seed_from_env

import fit_model

WIDTH, HEIGHT = 128, 32
ROUNDS = 4
WIDTH_ROUNDS = 2
SIZE = 9
FIT_CONVERGE = 0x10
MOTION_CONVERGE = 0x40
DEFAULT_RATE = 3
LIMIT = 0x40
FLOAT_TOLERANCE = 1 / 64
PIXEL_VARIANCE = 1 / 12

# Record motion word and entry flags
Q9 = 512
BASE_SCALE = 4096
SATURATED, SINGULAR, CLIPPED, CONVERGED, ESTIMATED = (1 << bit for bit in range(5))
SPOILED = SATURATED | SINGULAR | CLIPPED
ENTRY_PRESENT = 1 << 0
ENTRY_NEW = 1 << 2
KIND_MOTION = 7
ALARM_RISE = 1 << 6

# Still ions of true width 2.03 behind a programmed 2.0. The photon count
# is far above the usual 5,000 because at 5,000 the reading of one frame
# scatters by about 0.3 px², which the 0.125 px² limit cannot tell from a
# wrong baseline.
STILL_SIGMA = 2.03
STILL_PROGRAMMED = 2.0
STILL_PHOTONS = 45_000.0
STILL_BACKGROUND = 2.0
STILL_IONS = 4
STILL_PITCH = 26.0

# A chain of five ions of width 1.2 whose middle ion moves
MOVING_SIGMA = 1.2
MOVING_IONS = 5
MOVING_INDEX = 2
MOVING_AMPLITUDE = 1.0
MOVING_DIRECTION = np.pi / 6
MOVING_RATE = 2
MOVING_PHOTONS = (4000.0, 5000.0)
MOVING_BACKGROUND = 2.0


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def motion_ctrl(enable):
    return (WIDTH_ROUNDS << REGS.MOTION_CTRL_ROUNDS_SHIFT) | (enable << REGS.MOTION_CTRL_ENABLE_SHIFT)


def rate_word(rate):
    return sum(rate << (4 * species) for species in range(4))


# Scenes

def chain_sites(count, pitch, rng):
    """Ion sites along the middle row, shifted by one sub-pixel offset so every ion has the same phase."""
    x = WIDTH / 2 - pitch * (count - 1) / 2 + pitch * np.arange(count) + rng.uniform(0.0, 1.0)
    y = np.full(count, HEIGHT / 2) + rng.uniform(0.0, 1.0)
    return x, y


def render_frames(x, y, sigma, photons, background, count, rng, motion=None, direction=None):
    """Frames of ions at fixed sites with a little jitter."""
    images = []
    for _ in range(count):
        truth = frames.Truth(x=x + rng.normal(0.0, 0.02, x.size), y=y + rng.normal(0.0, 0.02, x.size),
                             photons=photons, sigma=sigma, background=background, motion=motion,
                             direction=direction)
        images.append(frames.render(truth, HEIGHT, WIDTH, rng))
    return images


def still_scene(seed, counts):
    """Frames of still ions of width 2.03 for each phase of counts, drawn in order."""
    rng = np.random.default_rng(seed)
    x, y = chain_sites(STILL_IONS, STILL_PITCH, rng)
    photons = np.full(STILL_IONS, STILL_PHOTONS)
    return [render_frames(x, y, STILL_SIGMA, photons, STILL_BACKGROUND, count, rng) for count in counts]


def moving_scene(seed, still_count, moving_count):
    """Frames of the chain with every ion still, then with the middle ion moving."""
    rng = np.random.default_rng(seed)
    pitch = (WIDTH - 24.0) / (MOVING_IONS - 1)
    x, y = chain_sites(MOVING_IONS, pitch, rng)
    photons = rng.uniform(*MOVING_PHOTONS, MOVING_IONS)
    motion = np.zeros(MOVING_IONS)
    motion[MOVING_INDEX] = MOVING_AMPLITUDE
    direction = np.full(MOVING_IONS, MOVING_DIRECTION)
    still = render_frames(x, y, MOVING_SIGMA, photons, MOVING_BACKGROUND, still_count, rng)
    moving = render_frames(x, y, MOVING_SIGMA, photons, MOVING_BACKGROUND, moving_count, rng, motion, direction)
    return still, moving


# Records and the track table's averages

def motion_fields(word):
    return {
        "average_x": signed(word, 14),
        "average_y": signed(word >> 14, 14),
        "vx": signed(word >> 28, 14),
        "vy": signed(word >> 42, 14),
        "flags": (word >> 56) & 0x1F,
        "alarm": (word >> 61) & 1,
    }


def ion_flags(motion):
    """Motion flags of an ion beat in the record's order."""
    return (motion["saturated"] * SATURATED | motion["singular"] * SINGULAR | motion["clipped"] * CLIPPED
            | motion["converged"] * CONVERGED | motion["estimated"] * ESTIMATED)


class Phase:
    """Frames sent under one setting of the estimator, and the registers written before them."""

    def __init__(self, name, images, enable=1, base=0, rate=DEFAULT_RATE, limit=LIMIT):
        self.name = name
        self.images = images
        self.enable = enable
        self.base = base
        self.rate = rate
        self.limit = limit
        self.frames = []

    def registers(self):
        return ((REGS.MOTION_CTRL, motion_ctrl(self.enable)), (REGS.MOTION_BASE(0), self.base),
                (REGS.MOTION_RATE, rate_word(self.rate)), (REGS.MOTION_LIMIT(0), self.limit))


async def run_phase(tb, host, phase):
    """Write the phase's registers while no frame is in flight, send its frames back to back and drain."""
    for addr, value in phase.registers():
        await tb.write(addr, value, expect_error=False)
    first = len(tb.camera.taken) // (WIDTH * HEIGHT)
    for image in phase.images:
        tb.camera.send(frame_beats(image))
    await drain(tb, host, limit=200_000)
    phase.frames = list(range(first, first + len(phase.images)))
    tb.log.info("cycle %d: phase %s, frames %d to %d, estimator %s, base %#06x, rate %d, limit %#06x", tb.cycle,
                phase.name, phase.frames[0], phase.frames[-1], "on" if phase.enable else "off", phase.base,
                phase.rate, phase.limit)


def read_records(tb, host, ions):
    """Every published record with its motion section, read from the ring by frame number."""
    records = {}
    for slot, frame_num, _ in host.records:
        base = tb.ring_base + slot * REGS.RING_SLOT_BYTES
        records[frame_num] = tb.memory.read_words(base, 4 + 3 * ions)
    return records


def entry_of(words, site, ions):
    first, second = words[4 + 2 * site], words[5 + 2 * site]
    return {
        "x": (first & 0x3FFFF) / 256,
        "y": ((first >> 32) & 0x3FFFF) / 256,
        "flags": (second >> 40) & 0xFF,
        "motion": words[4 + 2 * ions + site],
    }


def check_frame_fields(tb, records, phases, ions):
    """Check that each entry's frame fields are its ion's estimate as the fitter sent it."""
    compared = 0
    for phase in phases:
        for frame_num in phase.frames:
            words = records.get(frame_num)
            stream = tb.ions.take(frame_num)
            if words is None or stream is None:
                tb.checker.error(tb.cycle, f"frame {frame_num}: record {words is not None}, ion stream "
                                           f"{stream is not None}")
                continue
            held = (words[0] >> 40) & 0xFF
            tb.checker.expect(held == ions, tb.cycle, f"frame {frame_num}: {held} tracks held, {ions} ions sent")
            for site in range(held):
                entry = entry_of(words, site, ions)
                fields = motion_fields(entry["motion"])
                nearest = min(stream.ions, key=lambda ion: abs(ion["x"] / 256 - entry["x"]) +
                              abs(ion["y"] / 256 - entry["y"]), default=None)
                if not phase.enable:
                    tb.checker.expect(entry["motion"] == 0, tb.cycle,
                                      f"frame {frame_num} site {site}: motion word {entry['motion']:#018x} with "
                                      "the estimator off")
                    continue
                if nearest is None or not entry["flags"] & ENTRY_PRESENT:
                    tb.checker.error(tb.cycle, f"frame {frame_num} site {site}: no ion for a still scene")
                    continue
                motion = nearest["motion"]
                seen = (fields["vx"], fields["vy"], fields["flags"])
                sent = (signed(motion["vx"], 14), signed(motion["vy"], 14), ion_flags(motion))
                tb.checker.expect(seen == sent, tb.cycle,
                                  f"frame {frame_num} site {site}: record frame fields {seen}, ion beat {sent}")
                compared += 1
    tb.log.info("%d entries compared with the ion beats", compared)


class TrackAverages:
    """The track table's micromotion averages of the tracking chapter, run on the record's own frame fields."""

    def __init__(self):
        self.tracks = {}

    def frame(self, words, ions, phase):
        """Expected motion words and motion event payloads of one record."""
        held = (words[0] >> 40) & 0xFF
        expected, events = [], []
        for site in range(ions):
            if site >= held:
                self.tracks.pop(site, None)
                expected.append(0)
                continue
            entry = entry_of(words, site, ions)
            if entry["flags"] & ENTRY_NEW or site not in self.tracks:
                self.tracks[site] = [0, 0, 0, 0]
            track = self.tracks[site]
            if not phase.enable:
                self.tracks[site] = [0, 0, 0, 0]
                expected.append(0)
                continue

            # Take a clean estimate into the average
            fields = motion_fields(entry["motion"])
            usable = fields["flags"] & ESTIMATED and not fields["flags"] & SPOILED
            if usable:
                targets = (fields["vx"] * 128, fields["vy"] * 128)
                shift = 0
                while shift < phase.rate and 1 << shift <= track[2]:
                    shift += 1
                for axis in (0, 1):
                    track[axis] += (targets[axis] - track[axis]) >> shift
                track[2] = min(track[2] + 1, 255)

            # Test the alarm on the exact sum of the reported averages
            average_x, average_y = track[0] >> 7, track[1] >> 7
            total = average_x + average_y
            if not track[3] and track[2] >= 1 << phase.rate and total >= phase.limit:
                track[3] = 1
                events.append(site | ALARM_RISE)
            elif track[3] and 4 * total < 3 * phase.limit:
                track[3] = 0
                events.append(site)
            frame_part = entry["motion"] & (((1 << 28) - 1) << 28 | 0x1F << 56)
            expected.append((average_x & 0x3FFF) | (average_y & 0x3FFF) << 14 | frame_part | track[3] << 61)
        return expected, events


def check_averages(tb, records, phases, ions):
    """Compare every motion word and motion event with the track table's rules."""
    averages = TrackAverages()
    expected_events = []
    words_compared = 0
    for phase in phases:
        for frame_num in phase.frames:
            words = records.get(frame_num)
            if words is None:
                continue
            expected, events = averages.frame(words, ions, phase)
            for site, want in enumerate(expected):
                got = words[4 + 2 * ions + site]
                tb.checker.expect(got == want, tb.cycle,
                                  f"frame {frame_num} site {site}: motion word {motion_fields(got)} alarm, "
                                  f"expected {motion_fields(want)}")
                words_compared += 1
            expected_events += [(frame_num, payload) for payload in events]
    seen_events = [(event & 0xFFFFFFFF, (event >> 32) & 0xFFFFFF) for event in tb.sink.events
                   if event >> 60 == KIND_MOTION]
    for event in tb.sink.events:
        if event >> 60 == KIND_MOTION:
            tb.checker.expect((event >> 56) & 0xF == 0, tb.cycle, f"motion event {event:#018x} was merged")
    tb.log.info("%d motion words compared, motion events %s, expected %s", words_compared, seen_events,
                expected_events)
    tb.checker.expect(seen_events == expected_events, tb.cycle,
                      f"motion events {seen_events}, the averages give {expected_events}")
    return expected_events


def window_of(ion):
    size = len(ion.rows)
    pix = np.zeros((size, size), dtype=np.int64)
    valid = np.zeros((size, size), dtype=bool)
    for row, (bits, values) in enumerate(ion.rows):
        pix[row] = values[:size]
        valid[row] = np.asarray(bits[:size], dtype=bool)
    return pix, valid


def check_float64(tb, phases, psf_code):
    """Refit the model's ions with each phase's estimator settings and compare every ion's estimate in float64."""
    tb.sync_model()
    tb.model.flush(partial=True)
    log = {entry["frame_num"]: entry for entry in tb.model.frame_log}
    largest = 0.0
    compared = 0
    for phase in phases:
        config = fit_model.FitConfig(psf_code=(psf_code,) * 4, tmpl_size=(SIZE,) * 4, fit_iters=ROUNDS,
                                     converge_code=FIT_CONVERGE, win_width=WIDTH, win_height=HEIGHT,
                                     motion_rounds=WIDTH_ROUNDS, motion_enable=phase.enable,
                                     motion_base=(phase.base, 0, 0, 0), motion_converge=MOTION_CONVERGE)
        for frame_num in phase.frames:
            entry, stream = log.get(frame_num), tb.ions.take(frame_num)
            if entry is None or stream is None:
                tb.checker.error(tb.cycle, f"frame {frame_num}: not fitted by the model or not seen")
                continue
            matched = [fitted.match for fitted in entry["fitted"]]
            ions = [fit_model.FitIon(species=m.species, x=m.x, y=m.y, amplitude=m.amplitude,
                                     background=m.background) for m in matched]
            results = fit_model.fit_frame(ions, [window_of(m) for m in matched], config)
            tb.checker.expect(len(results) == len(stream.ions), tb.cycle,
                              f"frame {frame_num}: {len(stream.ions)} ions seen, model fitted {len(results)}")
            for number, (ion, result) in enumerate(zip(stream.ions, results)):
                motion = result.motion
                offset = max(abs(ion["x"] / 256 - result.x), abs(ion["y"] / 256 - result.y))
                if offset > 0.1:
                    tb.checker.error(tb.cycle, f"frame {frame_num} ion {number}: {offset:.3f} px from the model's")
                    continue
                got = ion["motion"]
                tb.checker.expect(got["estimated"] == int(motion.estimated), tb.cycle,
                                  f"frame {frame_num} ion {number}: estimated {got['estimated']}, "
                                  f"model {int(motion.estimated)}")
                if not motion.estimated:
                    continue
                for axis, value, want in (("vx", got["vx"], motion.vx), ("vy", got["vy"], motion.vy)):
                    difference = abs(signed(value, 14) / Q9 - want)
                    largest = max(largest, difference)
                    tb.checker.expect(difference <= FLOAT_TOLERANCE, tb.cycle,
                                      f"frame {frame_num} ion {number}: {axis} {signed(value, 14) / Q9:.4f}, "
                                      f"float64 {want:.4f} px²")
                tb.checker.expect(got["saturated"] == int(motion.saturated), tb.cycle,
                                  f"frame {frame_num} ion {number}: saturated {got['saturated']}, "
                                  f"model {int(motion.saturated)}")
                compared += 1
    tb.log.info("%d estimates compared with the float64 model, largest difference %.5f px² (limit %.5f)",
                compared, largest, FLOAT_TOLERANCE)
    tb.checker.expect(compared > 0, tb.cycle, "no estimate compared with the float64 model")


def phase_readings(records, phase, ions, sites=None):
    """Mean vx + vy of the phase's frame fields, in px², over the given sites."""
    sites = range(ions) if sites is None else sites
    totals = []
    for frame_num in phase.frames:
        for site in sites:
            fields = motion_fields(records[frame_num][4 + 2 * ions + site])
            totals.append((fields["vx"] + fields["vy"]) / Q9)
    return float(np.mean(totals))


def rises_in(events, phase):
    return [(frame_num, payload) for frame_num, payload in events
            if frame_num in phase.frames and payload & ALARM_RISE]


async def start_scene(dut, seed, ions, psf, templates, first):
    """Bring the block up with the first phase's estimator registers and a ring that the test never frees."""
    extra = ((REGS.SH_PSF, psf_word((psf, 1.5, 1.5, 1.5))),) + first.registers()
    return await bring_up(dut, seed, WIDTH, HEIGHT, ions, species=1, fit_iters=ROUNDS, templates=templates,
                          auto_free=False, poll_cycles=500, watchdog_cycles=1_500_000, extra=extra)


def calibrate(tb, host, phase, ions):
    """MOTION_BASE from the mean squared width of the still ions of a phase run with a baseline of 0."""
    records = read_records(tb, host, ions)
    values = []
    for frame_num in phase.frames:
        for site in range(ions):
            fields = motion_fields(records[frame_num][4 + 2 * ions + site])
            values += [fields["vx"] / Q9, fields["vy"] / Q9]
    base = int(np.floor(np.mean(values) * BASE_SCALE + 0.5))
    tb.log.info("baseline calibrated from %d readings of still ions: %.4f px² (MOTION_BASE %#06x)", len(values),
                base / BASE_SCALE, base)
    return base


def check_scene(tb, host, phases, ions, psf):
    """Check the frame fields, the averages, alarms and events, and the float64 estimates of every phase."""
    records = read_records(tb, host, ions)
    check_frame_fields(tb, records, phases, ions)
    events = check_averages(tb, records, phases, ions)
    check_float64(tb, phases, frames.psf_code(psf))
    cases = tb.model.motion_cases
    tb.log.info("ion beats compared with the model: %d estimates with a singular last width round, %d of them "
                "clipped before", cases["singular last round"], cases["clip before a singular last round"])
    return records, events


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def baseline_calibrated_from_still_ions(dut):
    """Still ions of width 2.03 programmed as 2.0: alarms until the baseline is calibrated from them"""
    seed = seed_from_env(3102)
    squared, cleared, programmed, cleared_again, calibrated = still_scene(seed, (9, 1, 9, 1, 10))
    predicted = int(np.floor((STILL_PROGRAMMED ** 2 + PIXEL_VARIANCE) * BASE_SCALE + 0.5))
    templates = {0: frames.template_coefficients(SIZE, STILL_PROGRAMMED)}
    phases = [Phase("squared widths", squared, base=0), Phase("estimator off", cleared, enable=0),
              Phase("programmed width", programmed, base=predicted), Phase("estimator off", cleared_again, enable=0)]
    tb, host = await start_scene(dut, seed, STILL_IONS, STILL_PROGRAMMED, templates, phases[0])
    for phase in phases:
        await run_phase(tb, host, phase)

    # Calibrate as software would, then run with that baseline
    phases.append(Phase("calibrated", calibrated, base=calibrate(tb, host, phases[0], STILL_IONS)))
    await run_phase(tb, host, phases[-1])
    records, events = check_scene(tb, host, phases, STILL_IONS, STILL_PROGRAMMED)

    # Check that the scene shows what it was made for
    squared_phase, _, programmed_phase, _, calibrated_phase = phases
    true_squared = 2 * (STILL_SIGMA ** 2 + PIXEL_VARIANCE)
    true_excess = 2 * (STILL_SIGMA ** 2 - STILL_PROGRAMMED ** 2)
    for phase, truth in ((squared_phase, true_squared), (programmed_phase, true_excess), (calibrated_phase, 0.0)):
        reading = phase_readings(records, phase, STILL_IONS)
        tb.log.info("%s: vx + vy reads %.4f px² on average, %.4f px² from the truth; alarms rose %s", phase.name,
                    reading, truth, rises_in(events, phase))
    for phase in (squared_phase, programmed_phase):
        want = [(phase.frames[(1 << DEFAULT_RATE) - 1], site | ALARM_RISE) for site in range(STILL_IONS)]
        tb.checker.expect(rises_in(events, phase) == want, tb.cycle,
                          f"{phase.name}: alarms rose {rises_in(events, phase)}, expected {want}")
    tb.checker.expect(abs(phase_readings(records, squared_phase, STILL_IONS) - true_squared) < 0.25, tb.cycle,
                      "squared widths: vx + vy far from twice the true squared width with the pixel's own variance")
    tb.checker.expect(abs(phase_readings(records, programmed_phase, STILL_IONS) - true_excess) < 0.08, tb.cycle,
                      "programmed width: vx + vy far from the 0.24 px² of a width 2.03 programmed as 2.0")
    tb.checker.expect(not rises_in(events, calibrated_phase), tb.cycle,
                      f"calibrated: alarms rose {rises_in(events, calibrated_phase)}")
    await finish(tb, host)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def moving_ion_among_still_ions(dut):
    """A chain of five ions whose middle one moves at a = 1.0: its alarm alone rises, after 2^k estimates"""
    seed = seed_from_env(3203)
    still, moving = moving_scene(seed, 5, 6)
    phases = [Phase("still chain", still[:4], rate=MOVING_RATE),
              Phase("estimator off", still[4:], enable=0, rate=MOVING_RATE)]
    tb, host = await start_scene(dut, seed, MOVING_IONS, MOVING_SIGMA, None, phases[0])
    for phase in phases:
        await run_phase(tb, host, phase)
    phases.append(Phase("moving ion", moving, base=calibrate(tb, host, phases[0], MOVING_IONS), rate=MOVING_RATE))
    await run_phase(tb, host, phases[-1])
    records, events = check_scene(tb, host, phases, MOVING_IONS, MOVING_SIGMA)

    # Check that the moving ion alone raised its alarm, at its 2^k-th estimate
    moving_phase = phases[-1]
    others = [site for site in range(MOVING_IONS) if site != MOVING_INDEX]
    truth = sum(frames.motion_truth(MOVING_AMPLITUDE, MOVING_DIRECTION))
    moving_reading = phase_readings(records, moving_phase, MOVING_IONS, [MOVING_INDEX])
    still_reading = phase_readings(records, moving_phase, MOVING_IONS, others)
    tb.log.info("moving ion: vx + vy reads %.4f px², a^2 / 2 is %.4f px²; still ions read %.4f px²",
                moving_reading, truth, still_reading)
    want = [(moving_phase.frames[(1 << MOVING_RATE) - 1], MOVING_INDEX | ALARM_RISE)]
    tb.checker.expect(rises_in(events, moving_phase) == want, tb.cycle,
                      f"moving ion: alarms rose {rises_in(events, moving_phase)}, expected {want}")
    tb.checker.expect(abs(moving_reading - truth) < 0.15, tb.cycle,
                      f"moving ion reads {moving_reading:.4f} px², a^2 / 2 is {truth:.4f}")
    tb.checker.expect(abs(still_reading) < 0.06, tb.cycle, f"still ions read {still_reading:.4f} px²")
    await finish(tb, host)
