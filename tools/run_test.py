#!/usr/bin/env python3
"""Run one cocotb test module on poppy in its own build folder.

  run_test.py ID      run the row ID of dv/units/tests.list or dv/top/tests.list
  run_test.py --ids [ci|long]
                      print every test id, one a line, or only the rows
                      that make test runs (ci) or only those marked long,
                      those with the longest time limit first
  run_test.py --list LIST [--flist F] ID
                      run the row ID of a list outside CI, with the file
                      list F where its sources are made at run time (the
                      gate-level netlist of dv/top/gate.list)

The row's columns: id, directory, toplevel, file list, test module, then any
extra words. An extra word timeout=S sets the wall-clock limit in seconds
(default PXT_TEST_TIMEOUT or 1800); random_start=N starts every flop of the
top from a random two-state value drawn with seed N; no_specify turns the
specify blocks of cell models off; tests=REGEX runs only the tests of the
module whose names match REGEX (cocotb's test filter), so that a long
module can be split over several rows; long leaves the row out of make
test (CI) for make test-long; every other extra word
goes to poppy (+define+NAME=V, -GName=V, plusargs).

Outputs in build/tests/ID/: files.f (the flat file list), sim.log,
results.xml. When the simulator exits non-zero (a failed assertion or
$error in a checker, a compile error) or the run times out, a failing
testcase named "simulator" or "timeout" is added to results.xml (made if
missing). A missing results.xml then means the runner itself broke.
The seed is PXT_SEED (default 1) for both poppy and cocotb. PXT_BUILD moves
the build folder (default build/ in the repository), so that two people can
run the same test from one tree.
Exit status: 0 when the run was made, whatever its results; the results
checker (dv/check_results.py) judges them.
"""

import os
import shlex
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LISTS = ["dv/units/tests.list", "dv/top/tests.list"]
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import filelist  # noqa: E402


def read_rows(lists=LISTS):
    rows = []
    for lst in lists:
        path = os.path.join(ROOT, lst)
        if not os.path.isfile(path):
            continue
        with open(path, encoding="utf-8") as fh:
            for n, line in enumerate(fh, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                cols = line.split()
                if len(cols) < 5:
                    raise SystemExit(f"{lst}:{n}: needs id, dir, toplevel, file list, module")
                rows.append({
                    "id": cols[0], "dir": cols[1], "top": cols[2], "flist": cols[3],
                    "module": cols[4], "extra": cols[5:], "where": f"{lst}:{n}",
                })
    ids = [r["id"] for r in rows]
    dups = {i for i in ids if ids.count(i) > 1}
    if dups:
        raise SystemExit(f"duplicate test ids: {' '.join(sorted(dups))}")
    return rows


def build_root():
    return os.path.abspath(os.environ.get("PXT_BUILD", os.path.join(ROOT, "build")))


def cocotb_config(*args):
    return subprocess.run(["cocotb-config", *args], check=True, capture_output=True,
                          text=True).stdout.strip()


def add_failure(results, test_id, name, message, details):
    """Add a failing testcase to results.xml, making the file if needed."""
    if os.path.isfile(results):
        try:
            tree = ET.parse(results)
            root = tree.getroot()
        except ET.ParseError:
            root = ET.Element("testsuites", name="cocotb tests")
            tree = ET.ElementTree(root)
    else:
        root = ET.Element("testsuites", name="cocotb tests")
        tree = ET.ElementTree(root)
    suite = root.find("testsuite")
    if suite is None:
        suite = ET.SubElement(root, "testsuite", name=test_id)
    case = ET.SubElement(suite, "testcase", classname=test_id, name=name)
    fail = ET.SubElement(case, "failure", message=message)
    fail.text = details
    tree.write(results, encoding="utf-8", xml_declaration=True)


def run(row):
    tid = row["id"]
    bdir = os.path.join(build_root(), "tests", tid)
    subprocess.run(["rm", "-rf", bdir], check=True)
    os.makedirs(bdir)
    results = os.path.join(bdir, "results.xml")
    log = os.path.join(bdir, "sim.log")
    flat = os.path.join(bdir, "files.f")

    if filelist.main(["filelist", "flatten", row["flist"], flat]) != 0:
        add_failure(results, tid, "simulator", "missing source files",
                    f"a file named in {row['flist']} is missing (see above)")
        print(f"test {tid}: not run, missing files", flush=True)
        return 0

    timeout = float(os.environ.get("PXT_TEST_TIMEOUT", "1800"))
    extra = []
    test_filter = None
    for w in row["extra"]:
        if w.startswith("timeout="):
            timeout = float(w.split("=", 1)[1])
        elif w.startswith("random_start="):
            extra += [f"--two-state=random:{w.split('=', 1)[1]}", "--two-state-module", row["top"]]
        elif w == "no_specify":
            extra.append("-nospecify")
        elif w.startswith("tests="):
            test_filter = w.split("=", 1)[1]
        elif w == "long":
            continue
        else:
            extra.append(w)
    seed = os.environ.get("PXT_SEED", "1")

    env = dict(os.environ)
    pypath = [os.path.join(ROOT, row["dir"]), os.path.join(ROOT, "dv"),
              os.path.join(ROOT, "dv", "model")]
    if env.get("PYTHONPATH"):
        pypath.append(env["PYTHONPATH"])
    env.update({
        "COCOTB_TEST_MODULES": row["module"],
        "COCOTB_TOPLEVEL": row["top"],
        "COCOTB_RESULTS_FILE": results,
        "COCOTB_RANDOM_SEED": seed,
        "PYGPI_PYTHON_BIN": cocotb_config("--python-bin"),
        "GPI_USERS": cocotb_config("--libpython") + ";" + cocotb_config("--pygpi-entry-point"),
        "PYTHONPATH": os.pathsep.join(pypath),
        "PXT_ROOT": ROOT,
        "PXT_BUILD_DIR": bdir,
    })
    if test_filter:
        env.pop("COCOTB_TESTCASE", None)
        env["COCOTB_TEST_FILTER"] = test_filter
    cmd = ["poppy", "sim", "-f", flat, "--top", row["top"], "--timescale", "1ns/1ps",
           "--seed", seed, "-vpi", cocotb_config("--lib-name-path", "vpi", "icarus"), *extra]
    with open(log, "w", encoding="utf-8") as fh:
        fh.write("# " + shlex.join(cmd) + "\n")
        fh.flush()
        t0 = time.time()
        proc = subprocess.Popen(cmd, cwd=bdir, env=env, stdout=fh, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            rc = proc.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, 9)
            proc.wait()
            rc, timed_out = -9, True
        took = time.time() - t0

    if timed_out:
        add_failure(results, tid, "timeout", f"no end after {timeout:.0f} s",
                    f"see {os.path.relpath(log, ROOT)}")
    elif rc != 0:
        with open(log, encoding="utf-8", errors="replace") as fh:
            errs = [ln.rstrip() for ln in fh if "ERROR" in ln or "Error" in ln or "error:" in ln]
        add_failure(results, tid, "simulator", f"poppy exited {rc}",
                    "\n".join(errs[:20]) + f"\nsee {os.path.relpath(log, ROOT)}")
    print(f"test {tid}: ran in {took:.1f} s, simulator exit {rc}"
          f"{' (timed out)' if timed_out else ''}", flush=True)
    return 0


def main(argv):
    lists, flist = LISTS, None
    if len(argv) >= 4 and argv[1] == "--list":
        lists = [argv[2]]
        argv = [argv[0]] + argv[3:]
        if len(argv) == 4 and argv[1] == "--flist":
            flist = argv[2]
            argv = [argv[0], argv[3]]
    rows = read_rows(lists)
    if len(argv) in (2, 3) and argv[1] == "--ids":
        which = argv[2] if len(argv) == 3 else "all"
        if which not in ("all", "ci", "long"):
            print(__doc__)
            return 2
        # Longest limits first, so that make -j ends on the short rows
        def limit(row):
            words = [w for w in row["extra"] if w.startswith("timeout=")]
            return float(words[0].split("=", 1)[1]) if words else 0.0
        for r in sorted(rows, key=lambda row: -limit(row)):
            if which == "all" or (which == "long") == ("long" in r["extra"]):
                print(r["id"])
        return 0
    if len(argv) != 2:
        print(__doc__)
        return 2
    for r in rows:
        if r["id"] == argv[1]:
            if flist is not None:
                r["flist"] = flist
            return run(r)
    print(f"run_test: no test {argv[1]} in {' or '.join(lists)}", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
