"""Scenes from the model's frame generator, and the registers that suit them"""

import sys

from .regs import REGS, REPO_ROOT

_MODEL = str(REPO_ROOT / "dv" / "model")
if _MODEL not in sys.path:
    sys.path.insert(0, _MODEL)

import frames

SCENE_SETUP = frames.SCENE_SETUP
SCENE_REGISTERS = (
    (REGS.CAL_GAIN, SCENE_SETUP["cal_gain"]),
    (REGS.DET_BOX, SCENE_SETUP["det_box"]),
    (REGS.DET_TAPS, SCENE_SETUP["det_taps"]),
    (REGS.DET_THRESHOLD, SCENE_SETUP["det_threshold"]),
)


def chain_frames(ions, count, width, height, seed, drift=0.05):
    images, _ = frames.linear_chain(n_ions=ions, n_frames=count, height=height, width=width, seed=seed,
                                    drift=drift)
    return images


def dark_ion_frames(ions, count, width, height, seed, dark_index, dark_frames):
    images, _ = frames.dark_ion(n_ions=ions, n_frames=count, dark_ion_index=dark_index,
                                     dark_frames=dark_frames, height=height, width=width, seed=seed)
    return images


def saturated_frames(ions, count, width, height, seed, bright=(1,)):
    images, _ = frames.saturated(n_ions=ions, bright=bright, n_frames=count, height=height, width=width, seed=seed)
    return images


def scene(name, **options):
    """Frames and ground truth of a named scene of the frame generator."""
    return frames.make_scene(name, **options)


def psf_word(sigmas):
    """SH_PSF with the nearest Q4.4 code of each species' width."""
    word = 0
    for species, sigma in enumerate(sigmas):
        word |= frames.psf_code(sigma) << REGS.PSF_WIDTH_SHIFT(species)
    return word


def species_psf_word(count):
    """SH_PSF for the widths of the synthetic species."""
    return psf_word(frames.SPECIES_SIGMA[:count] + (1.5,) * (4 - count))


def truth_species(truth):
    return list(truth.notes.get("species", []))
