#!/usr/bin/env python3
"""Mutation testing of the main-path unit RTL.

  mutants.py draw [--force]     draw the mutants once, write mutants.tsv
  mutants.py list               print mutants.tsv
  mutants.py run [ID..]         run each mutant (default: all), update status

draw: every line of the main-path unit files (rtl/ingest, rtl/store,
rtl/detect, rtl/track, rtl/assign, rtl/result, rtl/regs) where an operator
of OPERATORS applies is a candidate, once per operator; candidates are
split into control logic (conditions, handshakes, state, counters) and
data path. `shuf` with a fixed --random-source (a byte stream made from a
fixed seed) orders each group once; the first distinct lines give
NUM_CONTROL control and NUM_DATA data mutants. The catching test is the
first row of dv/units/tests.list whose folder is dv/units/<unit>/, else the
first row of dv/top/tests.list; edit the column by hand where another test
fits better.

mutants.tsv columns: id, file, line, old text, new text, catching test,
status (pending, killed, survived, build_error, timeout, baseline_fail,
stale: the line no longer holds the old text).

run: the catching test first runs once on an unmutated copy (baseline; a
failing baseline marks its mutants baseline_fail). Each mutant is applied
to its own copy of the tree in build/mutants/<id>/ (never to the product),
its test runs there (tools/run_test.py), and the results decide: any failing
cocotb testcase, or a checker's failed assertion while cocotb testcases ran,
is killed; a compile error (no cocotb testcase ran) is build_error; a run
over the time limit (MUTANT_TIMEOUT, default 1200 s) is timeout; else
survived. Neither a build error nor a time-out is a kill.
"""

import csv
import os
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TSV = os.path.join(HERE, "mutants.tsv")
UNITS = ["ingest", "store", "detect", "track", "assign", "result", "regs"]
NUM_CONTROL = 8
NUM_DATA = 7
SEED = 20261220
COLUMNS = ["id", "file", "line", "old", "new", "test", "status"]

# name, pattern (first match on the line is replaced), replacement
OPERATORS = [
    ("eq_ne", r" == ", " != "),
    ("ne_eq", r" != ", " == "),
    ("lt_le", r"(?<=\S) < (?=\S)", " <= "),
    ("gt_ge", r"(?<=\S) > (?=\S)", " >= "),
    ("plus_minus", r"(?<=\S) \+ (?=\S)", " - "),
    ("land_lor", r" && ", " || "),
    ("and_or", r"(?<=\S) & (?=\S)", " | "),
    ("one_zero", r"1'b1\b", "1'b0"),
    ("cond_invert", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|valid|ready|state|_st\b|cnt|count|last|sof|eof|eol|"
    r"full|empty|busy|done|start|abort|\ben\b|_en\b|we\b|req|ack|grant|sel\b")
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule|input\b|output\b|"
    r"localparam\b|parameter\b|typedef\b|assert\b|assume\b|cover\b|a_\w+\s*:)|"
    r"\$(error|display|fatal|warning|info)")


def repo_files(root):
    files = []
    for unit in UNITS:
        d = os.path.join(root, "rtl", unit)
        if os.path.isdir(d):
            for name in sorted(os.listdir(d)):
                if name.endswith(".sv") and not name.endswith("_pkg.sv"):
                    files.append(os.path.relpath(os.path.join(d, name), root))
    return files


def candidates(root):
    """(group, file, line, old, new) for every line and operator."""
    out = []
    for rel in repo_files(root):
        with open(os.path.join(root, rel), encoding="utf-8") as fh:
            lines = fh.read().split("\n")
        in_block_comment = False
        for n, text in enumerate(lines, 1):
            code = text.split("//", 1)[0]
            if "/*" in code:
                in_block_comment = "*/" not in code.split("/*", 1)[1]
                continue
            if in_block_comment:
                in_block_comment = "*/" not in code
                continue
            if not code.strip() or SKIP.search(text):
                continue
            for _name, pat, rep in OPERATORS:
                new_code, k = re.subn(pat, rep, code, count=1)
                if k:
                    group = "control" if CONTROL_WORDS.search(code) else "data"
                    out.append((group, rel, n, text, new_code + text[len(code):]))
    return out


def random_source(path):
    """A fixed byte stream for shuf, made from SEED (same on every machine)."""
    import random
    rng = random.Random(SEED)
    with open(path, "wb") as fh:
        fh.write(bytes(rng.getrandbits(8) for _ in range(1 << 16)))


def shuf_order(items, src):
    text = "".join(f"{i}\n" for i in range(len(items)))
    res = subprocess.run(["shuf", f"--random-source={src}"], input=text, text=True,
                         capture_output=True, check=True)
    return [items[int(x)] for x in res.stdout.split()]


def test_rows(root):
    sys.path.insert(0, os.path.join(root, "tools"))
    import run_test
    return run_test.read_rows()


def catching_test(rows, rel):
    unit = rel.split("/")[1]
    for r in rows:
        if r["dir"].rstrip("/") == f"dv/units/{unit}":
            return r["id"]
    for r in rows:
        if r["dir"].startswith("dv/top"):
            return r["id"]
    return "-"


def draw(force):
    if os.path.exists(TSV) and not force:
        raise SystemExit(f"{TSV} exists: the draw is made once (--force to redo)")
    cands = candidates(ROOT)
    if not cands:
        raise SystemExit("no candidate line: are the unit files in place?")
    tmp = os.path.join(ROOT, "build", "mutants")
    os.makedirs(tmp, exist_ok=True)
    src = os.path.join(tmp, "random_source.bin")
    random_source(src)
    rows = test_rows(ROOT)
    picked = []
    used = set()
    for group, count in (("control", NUM_CONTROL), ("data", NUM_DATA)):
        n = 0
        for c in shuf_order([c for c in cands if c[0] == group], src):
            if n == count:
                break
            if (c[1], c[2]) in used:
                continue
            used.add((c[1], c[2]))
            picked.append(c)
            n += 1
        if n < count:
            print(f"only {n} {group} candidates", file=sys.stderr)
    with open(TSV, "w", newline="", encoding="utf-8") as fh:
        w = csv.writer(fh, delimiter="\t", lineterminator="\n")
        w.writerow(COLUMNS)
        for i, (group, rel, n, old, new) in enumerate(picked, 1):
            w.writerow([f"m{i:02d}", rel, n, old.strip(), new.strip(),
                        catching_test(rows, rel), "pending"])
    print(f"wrote {os.path.relpath(TSV, ROOT)}: {len(picked)} mutants "
          f"from {len(cands)} candidates")


def read_tsv():
    with open(TSV, newline="", encoding="utf-8") as fh:
        return list(csv.DictReader(fh, delimiter="\t"))


def write_tsv(rows):
    with open(TSV, "w", newline="", encoding="utf-8") as fh:
        w = csv.DictWriter(fh, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        w.writeheader()
        w.writerows(rows)


def copy_tree(dst):
    if os.path.exists(dst):
        shutil.rmtree(dst)
    shutil.copytree(ROOT, dst, ignore=shutil.ignore_patterns(
        ".git", "build", "__pycache__", "work"))


def judge(copy, test, timeout):
    """Run test in copy; return killed/survived/build_error/timeout."""
    env = dict(os.environ, PXT_TEST_TIMEOUT=str(timeout))
    subprocess.run([sys.executable, "tools/run_test.py", test], cwd=copy, env=env,
                   check=False, stdout=subprocess.DEVNULL)
    path = os.path.join(copy, "build", "tests", test, "results.xml")
    try:
        cases = list(ET.parse(path).getroot().iter("testcase"))
    except (FileNotFoundError, ET.ParseError):
        return "build_error"
    names = {c.get("name") for c in cases}
    real = [c for c in cases if c.get("name") not in ("simulator", "timeout")]
    if "timeout" in names:
        return "timeout"
    if not real:
        return "build_error"
    failed = any(c.find("failure") is not None or c.find("error") is not None for c in cases)
    return "killed" if failed else "survived"


def run(ids):
    rows = read_tsv()
    timeout = int(os.environ.get("MUTANT_TIMEOUT", "1200"))
    base = os.path.join(ROOT, "build", "mutants")
    baseline = {}
    for row in rows:
        if ids and row["id"] not in ids:
            continue
        test = row["test"]
        if test not in baseline:
            copy = os.path.join(base, "baseline")
            copy_tree(copy)
            baseline[test] = judge(copy, test, timeout)
            verdict = "pass" if baseline[test] == "survived" else f"fail ({baseline[test]})"
            print(f"baseline {test}: {verdict}", flush=True)
        if baseline[test] != "survived":
            row["status"] = "baseline_fail"
        else:
            copy = os.path.join(base, row["id"])
            copy_tree(copy)
            path = os.path.join(copy, row["file"])
            with open(path, encoding="utf-8") as fh:
                lines = fh.read().split("\n")
            n = int(row["line"]) - 1
            if lines[n].strip() != row["old"]:
                row["status"] = "stale"  # the file changed since the draw
            else:
                lines[n] = lines[n].replace(row["old"], row["new"], 1)
                with open(path, "w", encoding="utf-8") as fh:
                    fh.write("\n".join(lines))
                row["status"] = judge(copy, test, timeout)
        print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {row['status']}",
              flush=True)
        write_tsv(rows)
    counts = {}
    for row in rows:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    print(", ".join(f"{v} {k}" for k, v in sorted(counts.items())))


def main(argv):
    if len(argv) >= 2 and argv[1] == "draw":
        draw("--force" in argv[2:])
    elif len(argv) == 2 and argv[1] == "list":
        with open(TSV, encoding="utf-8") as fh:
            sys.stdout.write(fh.read())
    elif len(argv) >= 2 and argv[1] == "run":
        run(argv[2:])
    else:
        print(__doc__)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
