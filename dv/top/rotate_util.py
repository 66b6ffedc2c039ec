"""Rotating crystals, rotation words and registers for the top-level rotating-mode tests"""

import math
from dataclasses import dataclass, field

import numpy as np
from cocotb.handle import HierarchyObject

from env.flow import finish
from env.regs import REGS
from env.scene import SCENE_REGISTERS, SCENE_SETUP, frames, species_psf_word
from env.scoreboard import RingHost, describe_event
from env.tb import PxtTb
from state_track_util import commit_between_frames

TURN = 1 << 24
MODE_LINEAR, MODE_2D, MODE_ROTATE = 0, 1, 2
KIND_ROTATION = 8
KIND_REORDER = 2
KIND_ORDER_ACQUIRED = 1
PAYLOAD_LOCKED, PAYLOAD_LOST = 1, 2
STATUS_TRACKS_CLEARED = 1 << 4
FLAG_PRESENT, FLAG_COASTING, FLAG_NEW = 1, 2, 4
ROTATION_STATUS = ("accepted", "coasted", "rejected", "lost", "acquired", "locked")
ACQUIRE = 0x00030400
REORDER = 0x00020400
NEVER_LOST = 0xFFFFFFFF

# Addresses of the rotating-mode registers as the Interface specification gives them
ROT_REGISTERS = {
    "SH_ROT_CENTER_X": 0x054,
    "SH_ROT_CENTER_Y": 0x058,
    "SH_ROT_STEP": 0x05C,
    "ACT_ROT_CENTER_X": 0x074,
    "ACT_ROT_CENTER_Y": 0x078,
    "ACT_ROT_STEP": 0x07C,
    "CNT_ROT_COASTED": 0x14C,
    "CNT_ROT_REJECTED": 0x150,
    "CNT_ROT_LOST": 0x154,
    "ROT_GAIN": 0x1F0,
    "ROT_MIN": 0x1F4,
    "ROT_LIMIT": 0x1F8,
    "ROT_RESIDUAL": 0x1FC,
    "ROT_COAST": 0x200,
    "ROT_ANGLE": 0x204,
    "ROT_RATE": 0x208,
}


class R:
    """Rotating-mode addresses as attributes."""


for _name, _addr in ROT_REGISTERS.items():
    setattr(R, _name, _addr)
ROT_READ_BACK = ("ROT_ANGLE", "ROT_RATE", "CNT_ROT_COASTED", "CNT_ROT_REJECTED", "CNT_ROT_LOST")


def header_problems():
    """Rotating-mode names that the register header lacks or places elsewhere than the specification."""
    problems = []
    for name, addr in ROT_REGISTERS.items():
        try:
            value = getattr(REGS, name)
        except AttributeError:
            problems.append(f"PXT_{name} missing from the register header")
            continue
        if value != addr:
            problems.append(f"PXT_{name} is {value:#x} in the header, {addr:#x} in the specification")
    return problems


# Angles
def angle_of(radians):
    """Binary angle (2^24 a turn) nearest to radians, wrapped."""
    return int(round(radians / (2.0 * math.pi) * TURN)) % TURN


def radians_of(angle, signed=True):
    angle %= TURN
    if signed and angle >= TURN // 2:
        angle -= TURN
    return angle * 2.0 * math.pi / TURN


def signed24(value):
    value &= TURN - 1
    return value - TURN if value & (TURN >> 1) else value


def step_word(radians):
    """SH_ROT_STEP for a turn of radians a frame."""
    return angle_of(radians)


def centre_words(x, y):
    """SH_ROT_CENTER_X and SH_ROT_CENTER_Y writes for a centre at sensor pixel (x, y)."""
    return ((R.SH_ROT_CENTER_X, int(round(x * 256))), (R.SH_ROT_CENTER_Y, int(round(y * 256))))


def rot_live(gain=None, minimum=None, limit=None, residual=None, coast=None):
    """Writes of the live ROT_* registers that are given."""
    writes = []
    for addr, value in ((R.ROT_GAIN, gain), (R.ROT_MIN, minimum), (R.ROT_LIMIT, limit),
                        (R.ROT_RESIDUAL, residual), (R.ROT_COAST, coast)):
        if value is not None:
            writes.append((addr, value))
    return tuple(writes)


def mode_word(ion_count, mode=MODE_ROTATE, species=1, fit_iters=1):
    """SH_MODE with the two-bit MODE field."""
    return ((mode & 3) | ion_count << REGS.MODE_ION_COUNT_SHIFT | species << REGS.MODE_SPECIES_SHIFT
            | fit_iters << REGS.MODE_FIT_ITERS_SHIFT)


# Records
def held(words):
    return (words[0] >> 40) & 0xFF


def mode_of(words):
    return (words[0] >> 56) & 3


def rotation_words(words):
    ions = (words[0] >> 32) & 0xFF
    return words[4 + 3 * ions], words[5 + 3 * ions]


def rotation(words):
    """Fields of the two rotation words of a record."""
    first, second = rotation_words(words)
    status = (second >> 48) & 0x3F
    return {
        "theta": first & 0xFFFFFF,
        "omega": signed24(first >> 24),
        "k": (first >> 48) & 0xFF,
        "used": (first >> 56) & 0x7F,
        "delta": signed24(second),
        "residual": (second >> 24) & 0xFFFFFF,
        "status": status,
        "names": [name for bit, name in enumerate(ROTATION_STATUS) if status >> bit & 1],
        "words": (first, second),
    }


def describe_rotation(words):
    fields = rotation(words)
    return (f"theta {radians_of(fields['theta'], False):.4f} rad omega {radians_of(fields['omega']):.4f} rad "
            f"k {fields['k']} used {fields['used']} delta {radians_of(fields['delta']):.5f} rad residual "
            f"{fields['residual'] / 256:.3f} px2 {'+'.join(fields['names']) or 'none'}")


def entry_flags(words, site):
    return (words[5 + 2 * site] >> 40) & 0xFF


def discriminated(words, site):
    return (words[4 + 2 * site] >> 51) & 1


def statuses(records):
    """{frame: status names} of the rotation words of records (slot, frame, words)."""
    return {frame: rotation(words)["names"] for _, frame, words in records}


def frames_with(records, name):
    return [frame for _, frame, words in records if name in rotation(words)["names"]]


def cleared_frames(records):
    return [frame for _, frame, words in records if words[1] & STATUS_TRACKS_CLEARED]


def events_of(events, kind):
    return [event for event in events if event >> 60 == kind]


def rotation_events(events):
    """(frame, payload) of each rotation event."""
    return [(event & 0xFFFFFFFF, (event >> 32) & 0xFFFFFF) for event in events_of(events, KIND_ROTATION)]


class RotRingHost(RingHost):
    """Ring host that also logs the rotation words of each rotating-mode record it copies."""

    async def collect(self):
        first = len(self.records)
        await super().collect()
        for _, frame, words in self.records[first:]:
            if mode_of(words) == MODE_ROTATE:
                self.tb.log.info("cycle %d: frame %d rotation: %s", self.tb.cycle, frame, describe_rotation(words))


# Bring-up and finish
async def configure(tb, width, height, ions, mode=MODE_ROTATE, species=1, fit_iters=2, centre=None, step=0.0,
                    origin=(0, 0), extra=(), ring_slots=64, sizes=None):
    """Program a rotating-mode run: the shadow set with centre, step and origin, then the live registers.

    centre is the rotation centre in sensor pixels and step the ROT_STEP in
    radians a frame."""
    shadow = ((REGS.SH_MODE, mode_word(ions, mode, species, fit_iters)),
              (REGS.SH_WIN_ORIGIN, origin[0] | origin[1] << 16),
              (REGS.SH_PSF, species_psf_word(species)), (R.SH_ROT_STEP, step_word(step)))
    if centre is not None:
        shadow += centre_words(*centre)
    await tb.configure(width, height, ions, mode=0, ring_slots=ring_slots, cal_offset=SCENE_SETUP["cal_offset"],
                       extra=SCENE_REGISTERS + shadow + tuple(extra), species=species, sizes=sizes,
                       fit_iters=fit_iters)
    tb.log.info("rotating set-up: mode %d, centre %s, step %.4f rad (%#08x), origin %s", mode, centre, step,
                step_word(step), origin)


async def bring_up(dut, seed, width, height, ions, poll_cycles=64, watchdog_cycles=300_000, ring_slots=64,
                   mode=MODE_ROTATE, species=1, fit_iters=2, centre=None, step=0.0, origin=(0, 0), extra=(),
                   sizes=None, **options):
    """Clock, reset, ID and VERSION, a rotating-mode configuration and a host that reads whole records."""
    tb = PxtTb(dut, seed, watchdog_cycles=watchdog_cycles, **options)
    dut._log.info("seed %d", seed)
    for problem in header_problems():
        tb.checker.error(0, problem)
    await tb.start()
    ident = await tb.read_ok(REGS.ID)
    tb.checker.expect(ident == REGS.ID_VALUE, tb.cycle, f"ID {ident}, expected {REGS.ID_VALUE:#x}")
    version = await tb.read_ok(REGS.VERSION)
    tb.checker.expect(version == 0x00010003, tb.cycle, f"VERSION {version}, the specification gives 0x00010003")
    await configure(tb, width, height, ions, mode=mode, species=species, fit_iters=fit_iters, centre=centre,
                    step=step, origin=origin, extra=extra, ring_slots=ring_slots, sizes=sizes)
    host = RotRingHost(tb, poll_cycles=poll_cycles)
    host.start()
    return tb, host


async def compare_rotation_registers(tb, label=""):
    """ROT_ANGLE, ROT_RATE and the three rotation counters against the model."""
    tb.require_model()
    tb.sync_model()
    tb.model.records()
    seen = {}
    for name in ROT_READ_BACK:
        addr = ROT_REGISTERS[name]
        value = await tb.read_ok(addr)
        want, error = tb.model.read(addr)
        seen[name] = value
        tb.checker.expect(not error, tb.cycle, f"{label}model refuses a read of {name}")
        tb.checker.expect(value == want, tb.cycle, f"{label}{name} = {value}, model {want}")
    tb.log.info("%srotation registers: %s", label, ", ".join(f"{name}={value:#x}" if value is not None
                                                             else f"{name}=None" for name, value in seen.items()))
    return seen


def check_register_follows_record(tb, seen, words, label):
    """ROT_ANGLE and ROT_RATE read after a record equal that record's theta and omega."""
    fields = rotation(words)
    tb.checker.expect(seen["ROT_ANGLE"] == fields["theta"], tb.cycle,
                      f"{label}: ROT_ANGLE {seen['ROT_ANGLE']}, the record's theta {fields['theta']:#x}")
    rate = None if seen["ROT_RATE"] is None else seen["ROT_RATE"]
    want = fields["omega"] & 0xFFFFFFFF
    tb.checker.expect(rate == want, tb.cycle, f"{label}: ROT_RATE {rate}, the record's omega sign-extended {want:#x}")


async def watch_angle(tb, values, stop):
    """Read ROT_ANGLE back to back until stop is not empty, keeping (cycle, value)."""
    while not stop:
        value = await tb.read_ok(R.ROT_ANGLE)
        if value is not None:
            values.append((tb.cycle, value))


def check_angle_sequence(tb, values, records):
    """Every ROT_ANGLE read shows the theta after reset or after a frame, never going back to an earlier frame."""
    thetas = [0] + [rotation(words)["theta"] for _, _, words in records if mode_of(words) == MODE_ROTATE]
    position = 0
    for cycle, value in values:
        while position < len(thetas) and thetas[position] != value:
            position += 1
        if position == len(thetas):
            tb.checker.error(cycle, f"ROT_ANGLE read {value:#x}, which is no theta after reset or a later frame "
                                    f"than the last one read (thetas {[hex(theta) for theta in thetas]})")
            return
    tb.log.info("%d ROT_ANGLE reads follow the %d thetas of the run in order", len(values), len(thetas))


def log_rotation(tb, records, label="model"):
    for _, frame, words in records:
        if mode_of(words) == MODE_ROTATE:
            tb.log.info("%s frame %d: %d held, %s", label, frame, held(words), describe_rotation(words))
        else:
            first, second = rotation_words(words)
            tb.log.info("%s frame %d: mode %d, rotation words %#x %#x", label, frame, mode_of(words), first, second)


def log_events(tb, events, label="event"):
    for event in events:
        if event >> 60:
            tb.log.info("%s %s", label, describe_event(event))


def check_outside_rotation(tb, records, label="block"):
    """Rotation words of linear and 2D records are 0."""
    for _, frame, words in records:
        if mode_of(words) != MODE_ROTATE:
            first, second = rotation_words(words)
            tb.checker.expect(first == 0 and second == 0, tb.cycle,
                              f"{label} frame {frame} in mode {mode_of(words)}: rotation words {first:#x} {second:#x}")


def check_rotation_merges(tb, raised):
    """Check each merged rotation event against the OR of the payloads it stands for.

    A rotation pending register keeps the OR of its payloads, which the shared
    held-stream rules check too. Rotation events are never dropped, so the
    n-th message takes the next max(merged, 1) events raised."""
    mask = 0xFFFFFF << 32
    raised = events_of(raised, KIND_ROTATION)
    cursor = 0
    for event in tb.sink.events:
        if event >> 60 != KIND_ROTATION:
            continue
        count = max((event >> 56) & 0xF, 1)
        group = raised[cursor:cursor + count]
        cursor += count
        if len(group) < count:
            tb.checker.error(tb.cycle, f"{describe_event(event)} stands for more rotation events than were raised")
            return
        payload = 0
        for item in group:
            payload |= item & mask
        tb.checker.expect(event & mask == payload, tb.cycle,
                          f"{describe_event(event)}: payload is not the OR {payload >> 32:#x} of the events it merged")
        if count > 1:
            tb.log.info("%s stands for %s", describe_event(event), [describe_event(item) for item in group])


async def finish_rotating(tb, host, events="sourced"):
    """Rotation registers and words, then every record, event, counter and irq against the model."""
    host.stop()
    await host.collect()
    await compare_rotation_registers(tb, "end: ")
    check_outside_rotation(tb, host.records)
    if events == "held":
        tb.sync_model()
        check_rotation_merges(tb, tb.model.events())
    await finish(tb, host, events=events)


def plan(tb, condition, message):
    """A scene that no longer meets its plan under the model fails, instead of passing unseen."""
    return tb.checker.expect(condition, tb.cycle, f"plan: {message}")


# Scenes
def hex_disc(count, pitch, rng, offset=(0.31, 0.17)):
    """The count points of a triangular lattice nearest to an offset point, centred on their mean."""
    span = int(math.ceil(math.sqrt(count))) + 3
    points = []
    for row in range(-span, span + 1):
        for column in range(-span, span + 1):
            points.append((pitch * (column + 0.5 * (row % 2)), pitch * math.sqrt(3.0) / 2.0 * row))
    points = np.array(points)
    centre = np.array(offset) * pitch
    order = np.argsort(np.hypot(*(points - centre).T), kind="stable")
    chosen = points[order[:count]]
    chosen = chosen - chosen.mean(axis=0)
    turn = rng.uniform(0.0, 2.0 * math.pi)
    c, s = math.cos(turn), math.sin(turn)
    return np.stack([c * chosen[:, 0] - s * chosen[:, 1], s * chosen[:, 0] + c * chosen[:, 1]], axis=1)


def rotating_frames(points, angles, centres, origins, photons, sigmas, width, height, seed, background=4.0,
                    jitter=0.03):
    """Frames of a crystal at points (rotating frame, pixels about the centre) turned by each frame's angle.

    angles, centres (sensor pixels) and origins (window origins) are given
    per frame, photons as frames x ions. Returns the frames and their truths
    in window coordinates."""
    rng = np.random.default_rng(seed)
    images, truths = [], []
    for angle, (cx, cy), (x0, y0), emitted in zip(angles, centres, origins, np.asarray(photons, float)):
        c, s = math.cos(angle), math.sin(angle)
        x = cx + c * points[:, 0] - s * points[:, 1] - x0
        y = cy + s * points[:, 0] + c * points[:, 1] - y0
        truth = frames.Truth(x=x + rng.normal(0.0, jitter, x.size), y=y + rng.normal(0.0, jitter, y.size),
                             photons=emitted, sigma=np.asarray(sigmas, dtype=float), background=background)
        images.append(frames.render(truth, height, width, rng))
        truths.append(truth)
    return images, truths


def species_sigmas(species):
    return [frames.SPECIES_SIGMA[k] for k in species]


def constant(value, count):
    return [value] * count


def cut_last_line(image):
    """Beats of a frame whose last line is short, which ingest aborts."""
    from env.camera import frame_beats

    height, width = image.shape
    beats = frame_beats(image)
    start = (height - 1) * width
    cut = beats[start:start + width // 2]
    cut[-1] = (cut[-1][0], cut[-1][1], 1)
    return beats[:start] + cut


@dataclass
class Scene:
    """Frames of a test with its set-up, the commits before some frames and the frames cut short.

    setup holds the keywords of bring_up (width, height, ions and the
    rotating-mode set-up), commits maps a frame index to the shadow writes
    committed while the camera is idle before it, and cut lists the frames
    sent with a short last line."""
    images: list
    setup: dict
    commits: dict = field(default_factory=dict)
    cut: tuple = ()
    truths: list = None
    photons: object = None
    notes: dict = field(default_factory=dict)


def setup_writes(setup):
    """Every register write of configure() for a scene's set-up, in order, without templates."""
    ions = setup["ions"]
    species = setup.get("species", 1)
    fit_iters = setup.get("fit_iters", 2)
    origin = setup.get("origin", (0, 0))
    writes = [(REGS.SH_WIN_SIZE, setup["width"] << REGS.WIN_WIDTH_SHIFT | setup["height"] << REGS.WIN_HEIGHT_SHIFT),
              (REGS.SH_MODE, mode_word(ions, setup.get("mode", MODE_ROTATE), species, fit_iters)),
              (REGS.SH_TMPL, 0x9999), (REGS.CAL_OFFSET, SCENE_SETUP["cal_offset"])]
    writes += list(SCENE_REGISTERS)
    writes += [(REGS.SH_WIN_ORIGIN, origin[0] | origin[1] << 16), (REGS.SH_PSF, species_psf_word(species)),
               (R.SH_ROT_STEP, step_word(setup.get("step", 0.0)))]
    if setup.get("centre") is not None:
        writes += list(centre_words(*setup["centre"]))
    writes += list(setup.get("extra", ()))
    writes += [(REGS.RING_BASE, 0x1000_0000), (REGS.RING_SLOTS, 64)]
    return writes


def run_on_model(scene, model=None):
    """The scene on the reference model alone, with its own float64 fits; returns the model.

    Used to check a scene's plan before a simulation, so the fits may differ
    from the block's by the tolerances of the fitter chapter."""
    import pxt_model
    from env.camera import frame_beats
    from env.tb import default_templates

    model = model or pxt_model.PxtModel()
    species = scene.setup.get("species", 1)
    templates = default_templates(species, (9,) * 4)

    def load():
        for number, coefficients in sorted(templates.items()):
            for row in range(len(coefficients)):
                for col in range(len(coefficients)):
                    model.write(REGS.TMPL(number, row, col), int(coefficients[row][col]) & 0xFFFF)

    for addr, value in setup_writes(scene.setup):
        assert not model.write(addr, value), f"model refuses {value:#x} at {addr:#x}"
    load()
    model.write(REGS.CTRL, REGS.CTRL_COMMIT)
    load()
    model.write(REGS.CTRL, REGS.CTRL_ENABLE)
    for number, image in enumerate(scene.images):
        for addr, value in scene.commits.get(number, ()):
            model.write(addr, value)
        if number in scene.commits:
            model.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT)
        model.push_beats(cut_last_line(image) if number in scene.cut else frame_beats(image))
    model.records()
    return model


async def send_scene(tb, host, scene, drain_each=False, after_frame=None):
    """Send a scene's frames with its commits and cuts, at most two frames ahead of the block.

    drain_each waits for each frame's record, and after_frame(number) is
    awaited after each frame is queued or drained."""
    from env.camera import frame_beats
    from env.flow import drain

    width, height = scene.setup["width"], scene.setup["height"]
    for number, image in enumerate(scene.images):
        if number in scene.commits:
            await commit_between_frames(tb, scene.commits[number])
        if number in scene.cut:
            tb.camera.send(cut_last_line(image))
            tb.log.info("cycle %d: frame %d queued with a short last line", tb.cycle, number)
        else:
            tb.camera.send(frame_beats(image))
            tb.log.info("cycle %d: frame %d queued", tb.cycle, number)
        if drain_each:
            await drain(tb, host, settle_cycles=100)
        while tb.camera.pending() > 2 * width * height:
            await tb.wait_cycles(256)
        if after_frame is not None:
            await after_frame(number)


# Hierarchy
def find_instance(dut, names, depth=4):
    """The first instance, breadth first below dut, that holds every signal in names, or None."""
    level = [dut]
    for _ in range(depth):
        below = []
        for handle in level:
            try:
                if all(hasattr(handle, name) for name in names):
                    return handle
            except Exception:
                pass
            try:
                for child in handle:
                    if isinstance(child, HierarchyObject):
                        below.append(child)
            except Exception:
                continue
        level = below
    return None
