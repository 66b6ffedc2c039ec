#!/usr/bin/env python3
"""Planted level faults of the state discriminator, run against a test row on a copy of the tree.

  level_faults.py list
  level_faults.py run FAULT ROW [--tests REGEX]

Each fault is applied to a copy of the tree under build/faults/FAULT/, never
to the product, and ROW runs there through tools/run_test.py. The copy is
judged by dv/check_results.py: a failing row catches the fault.
"""

import argparse
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
LEVEL = "rtl/state/pxt_state_level.sv"

# name: (file, [(old, new)], description)
FAULTS = {
    "clamp_late": (LEVEL, [
        ("      wide_s5   = other_s5 < target_high_s5;",
         "      wide_s5   = other_s5 < target_high_s5 - LevelW'(16);"),
        ("      wide_s5   = other_s5 > target_high_s5;",
         "      wide_s5   = other_s5 > target_high_s5 + LevelW'(16);"),
    ], "the upper band end clamps only once the separation passes HI by one photoelectron"),
    "upper_moves_class": (LEVEL, [
        ("      moved_s6 <= moved_s5;\n      class_s6 <= class_s5;\n      if (!hold_s5 && wide_s5) begin\n"
         "        other_s6 <= target_high_s5;",
         "      moved_s6 <= moved_s5;\n      class_s6 <= class_s5;\n      if (!hold_s5 && wide_s5) begin\n"
         "        moved_s6 <= other_s5 + moved_s5 - target_high_s5;\n        other_s6 <= other_s5;"),
    ], "at the upper band end the level of the class is pulled back in place of the other level"),
}


def copy_tree(name):
    copy = os.path.join(ROOT, "build", "faults", name)
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns(
        ".git", "build", "__pycache__", ".pytest_cache", "sim_build"))
    return copy


def edit(copy, name, path, edits):
    target = os.path.join(copy, path)
    with open(target, encoding="utf-8") as handle:
        text = handle.read()
    for old, new in edits:
        if text.count(old) != 1:
            raise SystemExit(f"{name}: the text to change is not in {path} exactly once: {old.strip()}")
        text = text.replace(old, new)
    with open(target, "w", encoding="utf-8") as handle:
        handle.write(text)


def make_copy(name):
    path, edits, _ = FAULTS[name]
    copy = copy_tree(name)
    edit(copy, name, path, edits)
    return copy


def run(name, row, tests):
    copy = make_copy(name)
    return run_row(copy, name, FAULTS[name][2], row, tests)


def run_row(copy, name, description, row, tests):
    """Run ROW in the faulty copy and judge it; 0 when the row caught the fault."""
    print(f"fault {name} ({description}) applied in {os.path.relpath(copy, ROOT)}", flush=True)
    env = {k: v for k, v in os.environ.items() if k != "PXT_BUILD"}
    if tests:
        env["COCOTB_TEST_FILTER"] = tests
    subprocess.run([sys.executable, "tools/run_test.py", row], cwd=copy, env=env, check=False,
                   stdin=subprocess.DEVNULL)
    judged = subprocess.run([sys.executable, "dv/check_results.py", row], cwd=copy, check=False,
                            stdin=subprocess.DEVNULL, capture_output=True, text=True)
    print(judged.stdout, end="", flush=True)
    verdict = "caught" if judged.returncode else "not caught"
    print(f"fault {name} on {row}: {verdict}", flush=True)
    return 0 if judged.returncode else 1


def parse_command(argv, description, faults):
    """The list or run command of a fault script."""
    parser = argparse.ArgumentParser(description=description, formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("list")
    runner = sub.add_parser("run")
    runner.add_argument("fault", choices=sorted(faults))
    runner.add_argument("row")
    runner.add_argument("--tests", help="run only the testcases matching this pattern")
    return parser.parse_args(argv)


def main(argv):
    args = parse_command(argv, __doc__, FAULTS)
    if args.command == "list":
        for name, (path, _, text) in FAULTS.items():
            print(f"{name}: {path}: {text}")
        return 0
    return run(args.fault, args.row, args.tests)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
