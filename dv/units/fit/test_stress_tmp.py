import cocotb, numpy as np
from test_fit import run_scenes
import test_fit_review as tr
import fit_frames as ff
@cocotb.test()
async def test_stress(dut):
    rng = np.random.default_rng(7103)
    ring8 = [(0, 0), (2, 0), (4, 0), (0, 2), (4, 2), (0, 4), (2, 4), (4, 4)]
    scenes=[tr.cluster_scene(rng, 8, ring8, 2.0, 4, 11, 4), tr.loop_scene(rng, 4), tr.mixed_scene(rng, 4)]
    for sp, sig in ((2.0,1.2),(2.0,1.3),(1.5,1.6),(1.0,2.0)):
        scenes.append(ff.chain(rng, 32, sp, sig, 2500, 10))
    _, _, check = await run_scenes(dut, 5, scenes, p_valid=0.8, p_ready=0.7, strict=False)
    dut._log.info("%d ions, %d problems, %d positions, %d flags and %d ions not compared", check.ions, len(check.failures), len(check.position_failures), check.flags_skipped, check.ions_skipped)
    for line in (check.failures + check.position_failures)[:30]:
        dut._log.info("  %s", line)
