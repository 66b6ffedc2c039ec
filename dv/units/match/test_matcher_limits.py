"""pxt_matcher amplitudes at the limits of the 16-bit field."""

import cocotb
import numpy as np

import match_model as mm
from match_env import MatchEnv, MatchFrame, decode_ion
from match_scenes import gaussian_set

ACCEPT_ALL = -32768


@cocotb.test()
async def test_amplitude_saturation(dut):
    """Centre minus background beyond +32767 and below -32768 saturates, as in the model."""
    env = MatchEnv(dut, 61, fit_ready=0.8)
    await env.start()
    env.load_templates(0, gaussian_set((9, 9, 9, 9)))
    env.load_templates(1, gaussian_set((5, 5, 5, 5)))
    await env.run()

    # Flat windows score 0 everywhere, so the first allowed placement is the centre
    cases = [("bright on a negative background", 32766, -8000, 32767),
             ("dark on a positive background", -30000, 8000, -32768),
             ("exactly +32767", 32766, -1, 32767),
             ("exactly -32768", -32767, 1, -32768),
             ("inside the field", 20000, -12000, 32000)]
    for tmpl_set, size in ((0, 9), (1, 5)):
        for label, level, background, _ in cases:
            codes = np.full((32, 32), level, dtype=np.int16)
            env.send(MatchFrame(codes, [(16, 16, 900, background)], species_count=1,
                                tmpl_size=(size,) * 4, tmpl_set=tmpl_set, threshold=ACCEPT_ALL,
                                label=f"{label}, k={size}"))
    await env.run()
    bad = env.check()
    assert bad == 0, f"amplitude limits: {bad} frames or protocol errors, first: {env.problems[0]}"

    for frame, (label, level, background, want) in zip(env.frames, cases * 2):
        assert len(frame.ions) == 1, f"{frame.label}: {len(frame.ions)} ions"
        ion = decode_ion(frame.ions[0]["ion"])
        model = mm.sat16(level - background)
        dut._log.info("frame %s: amplitude %d, model %d", frame.label, ion["amplitude"], model)
        assert model == want, f"{frame.label}: the model gives {model}, the case expects {want}"
        assert ion["amplitude"] == model, f"{frame.label}: amplitude {ion['amplitude']}"
