#!/usr/bin/env python3
"""Fitter position and motion accuracy over the full parameter grid"""

import argparse
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "tools"))
import run_test  # noqa: E402

CI_ROW = "fit.accuracy_ci"
RUN_ID = "fit.accuracy"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ions", type=int, default=6000,
                        help="ions to compare instead of the CI subset (default 6000)")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds (default 3600)")
    args = parser.parse_args()

    # Run the CI row with more ions, in a build folder of its own
    row = next(r for r in run_test.read_rows() if r["id"] == CI_ROW)
    row = dict(row, id=RUN_ID,
               extra=[w for w in row["extra"] if not w.startswith("timeout=")]
               + [f"timeout={args.timeout}"])
    os.environ["PXT_FIT_ACCURACY_IONS"] = str(args.ions)
    print(f"fit accuracy: {args.ions} ions, half with two width rounds and half with one, "
          f"row {CI_ROW} run as {RUN_ID}", flush=True)
    run_test.run(row)
    verdict = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "check_results.py"), RUN_ID],
                             cwd=ROOT)

    # Print the figures that the test wrote
    build = os.path.abspath(os.environ.get("PXT_BUILD", os.path.join(ROOT, "build")))
    figures = os.path.join(build, "tests", RUN_ID, "accuracy.json")
    if not os.path.isfile(figures):
        print(f"fit accuracy: no figures in {os.path.relpath(figures, ROOT)}")
        return 1
    with open(figures, encoding="utf-8") as fh:
        result = json.load(fh)
    print(f"ions                          {result['ions']}")
    print(f"within 1/64 pixel of model    {100 * result['within_fraction']:.3f}% "
          f"({result['outside']} outside)")
    print(f"largest difference x, y       {result['max_dx']:.5f}, {result['max_dy']:.5f} pixel")
    print(f"RMS against truth, fitter     {result['rms_fitter_x']:.4f}, "
          f"{result['rms_fitter_y']:.4f} pixel")
    print(f"RMS against truth, model      {result['rms_model_x']:.4f}, "
          f"{result['rms_model_y']:.4f} pixel")
    print(f"ratio x, y                    {result['rms_ratio_x']:.4f}, "
          f"{result['rms_ratio_y']:.4f}")
    for kind, part in result.get("kinds", {}).items():
        print(f"{kind:<14} {part['ions']:5d} ions, {100 * part['within_fraction']:.3f}% within "
              f"1/64 pixel, largest {max(part['max_dx'], part['max_dy']):.5f} pixel, RMS ratio "
              f"{part['rms_ratio_x']:.4f}, {part['rms_ratio_y']:.4f}")
    motion = result.get("motion")
    if motion is None:
        print("fit accuracy: no motion figures in the results")
        return 1
    print(f"motion estimates              {motion['estimates']} ({motion['not_compared']} "
          f"too close to a pivot limit to compare)")
    print(f"within 1/64 px^2 of model     {100 * motion['within_fraction']:.3f}% "
          f"({motion['outside']} outside)")
    print(f"largest difference vx, vy     {motion['max_dvx']:.5f}, {motion['max_dvy']:.5f} px^2")
    print(f"RMS difference vx, vy         {motion['rms_dvx']:.5f}, {motion['rms_dvy']:.5f} px^2")
    print(f"motion flag problems          {motion['flag_problems']}")
    for kind, part in motion.get("kinds", {}).items():
        print(f"{kind:<19} {part['estimates']:5d} estimates, {100 * part['within_fraction']:.3f}% "
              f"within 1/64 px^2, largest {max(part['max_dvx'], part['max_dvy']):.5f} px^2")
    if result["ions"] < 5000 and args.ions >= 5000:
        print("fit accuracy: fewer than 5,000 ions compared")
        return 1
    if motion["estimates"] < 5000 and args.ions >= 5000:
        print("fit accuracy: fewer than 5,000 motion estimates compared")
        return 1
    return verdict.returncode


if __name__ == "__main__":
    sys.exit(main())
