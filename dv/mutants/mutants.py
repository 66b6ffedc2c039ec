#!/usr/bin/env python3
"""Mutation testing of the unit RTL.

  mutants.py draw [NAME]        draw the mutants of DRAWS[NAME] (default main)
                                once and add them to mutants.tsv
  mutants.py list               print mutants.tsv
  mutants.py run [-j N] [--baseline DIR] [ID..]
                                run each mutant (default: all), update status;
                                exits 1 unless every row is killed, equivalent
                                or waived, with at most two waived
  mutants.py drop ID..          take out rows that do not build or are stale
  mutants.py prove ID           prove a row equivalent to the product with eqy

draw: a candidate is a line of logic in the draw's files (not a comment, a
declaration, a loop header or an assertion) and one operator of OPERATORS
that applies to it. Each candidate is control (an if or case condition, a
ternary select, or a statement that drives a handshake, state, flag,
enable or counter) or data (everything else). `shuf` with a fixed
--random-source (a byte stream made from SEED) orders the lines of each
kind once, and a second shuf picks the operator of each drawn line, until
the draw has its count of control and of data lines. Rows are only ever
added: a draw whose files already have rows is refused. The catching test
is the unit's row of dv/units/tests.list or dv/top/tests.list (TESTS).
Draws after the main one leave reset branches out of the pool (the
`if (!rst_n)` line and the statements under it), because every test catches
a fault there. A draw with a base commit (since) takes only the lines added
or changed after it, and is refused when a row already lies in a file that
it adds or on one of those lines; its rows take the draw's catching test.
A draw with lines takes its candidates only from those line ranges of its
files (the lines that a change touched), and it is refused when a row
already lies on one of them.

mutants.tsv: a comment line, then the columns id, kind, file, line, op,
old, new, test, status, note. status is pending, killed, survived,
equivalent (proved equal to the product, note gives the proof), waived
(not caught and not proved, note gives the reason; at most two), build_error,
timeout, baseline_fail or
stale (the line no longer holds the old text).

run: each distinct catching test first runs on an unmutated copy (the
baseline), or, with --baseline DIR, its passing results in DIR/tests/ are
read instead (make check passes the test run it has just made); a test
whose results there are missing, failed, ran at another PXT_SEED or are
older than a file it reads runs its baseline as usual. The mutants of a test
start as soon as its baseline has passed, longest test first. Each mutant
is applied to its own copy of the tree in
build/mutants/<id>/ (never to the product) and its test runs there through
tools/run_test.py, with the time limit MUTANT_TIMEOUT seconds (default four
times the baseline, at least 120 s). Any failing cocotb testcase, a failed
checker assertion or a testbench cycle watchdog among them, is a kill,
except a testcase that doc/known_issues.rst lists as failing. A mutant run
stops at its first failing testcase (cocotb's COCOTB_MAX_FAILURES=1), so
the verdict does not depend on how fast the machine gets through the
testcases after it; a run that stopped on a listed failure alone is made
again in full. A compile error (no cocotb testcase ran) is build_error and
a run over the limit is timeout; neither is a kill, except that a run over
the limit whose log shows a bound checker assertion that fired is killed.
An equivalent or waived row that still survives keeps its status.

prove: a survivor that cannot be caught is marked equivalent only when eqy proves the
module that holds its line equal with and without the fault (every
partition proved; an unproved or undecided partition fails). The job is
written to build/mutants/<id>-eqy/.
"""

import concurrent.futures
import csv
import functools
import os
import random
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
from check_results import known_issues  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TSV = os.path.join(HERE, "mutants.tsv")
BUILD = os.path.join(ROOT, "build", "mutants")
MAX_WAIVED = 2
SEED = 20261220
COLUMNS = ["id", "kind", "file", "line", "op", "old", "new", "test", "status", "note"]
HEADER = ("# Deliberate test bugs for mutation testing: each row is a fault that "
          "mutants.py applies to a copy of the RTL, never to the product.")

# Draws: the files (folders or single files) and how many control and data lines
DRAWS = {
    "main": {
        "files": ["rtl/ingest", "rtl/store", "rtl/detect", "rtl/track", "rtl/assign",
                  "rtl/result", "rtl/regs"],
        "control": 8,
        "data": 7,
    },
    "match": {"files": ["rtl/match"], "control": 2, "data": 2, "skip_reset": True},
    "fit": {"files": ["rtl/fit"], "control": 2, "data": 2, "skip_reset": True},
    "perm": {"files": ["rtl/perm"], "control": 2, "data": 1, "skip_reset": True},
    "km": {"files": ["rtl/assign/pxt_assign_km.sv", "rtl/assign/pxt_assign_argmin.sv"],
           "control": 1, "data": 1, "skip_reset": True},
    "cal": {"files": ["rtl/ingest/pxt_cal_fetch.sv", "rtl/ingest/pxt_cal_list.sv",
                      "rtl/ingest/pxt_cal_read.sv", "rtl/ingest/pxt_ingest_replace.sv"],
            "control": 2, "data": 1, "skip_reset": True},
    "solver": {"files": ["rtl/fit/pxt_fit_solve.sv", "rtl/fit/pxt_fit_ldl.sv",
                         "rtl/fit/pxt_fit_update.sv", "rtl/fit/pxt_fit_mac.sv",
                         "rtl/fit/pxt_fit_hold.sv"],
               "control": 1, "data": 2, "skip_reset": True},
    "ring": {"files": ["rtl/regs/pxt_regs_counters.sv"], "control": 1, "data": 0,
             "skip_reset": True},
    "lanes": {"files": ["rtl/fit/pxt_fit_nbr.sv", "rtl/fit/pxt_fit_prep.sv",
                        "rtl/fit/pxt_fit_lane.sv"],
              "control": 2, "data": 2, "skip_reset": True},
    "state": {"files": ["rtl/state"], "control": 2, "data": 2, "skip_reset": True},
    "micromotion": {"files": ["rtl/fit/pxt_fit_motion.sv", "rtl/fit/pxt_fit_rsqrt.sv",
                              "rtl/fit/pxt_fit_out.sv", "rtl/track/pxt_track_motion.sv"],
                    "control": 4, "data": 4, "skip_reset": True},
    # Lines of the track table added or changed for rotating mode since the
    # tree before it (since), caught by the rotating-mode test (test)
    "rotate": {"files": ["rtl/track/pxt_track_rotate.sv", "rtl/track/pxt_track_rot_pass.sv",
                         "rtl/track/pxt_track_rot_sums.sv", "rtl/track/pxt_track_cordic.sv",
                         "rtl/track/pxt_track_turn.sv", "rtl/track/pxt_track.sv",
                         "rtl/track/pxt_track_cost.sv", "rtl/track/pxt_track_update.sv",
                         "rtl/track/pxt_track_merge.sv", "rtl/track/pxt_track_record.sv",
                         "rtl/track/pxt_track_state_job.sv"],
               "since": "4c8f4aa7f860", "test": "track.rotate",
               "control": 4, "data": 4, "skip_reset": True},
    # The rotation sums after their products and sums were split into stages
    "rotate_sums": {"files": ["rtl/track/pxt_track_rot_sums.sv"], "since": "899b62ed78a5",
                    "test": "track.rotate", "control": 1, "data": 1, "skip_reset": True},
    # The CORDIC at two cycles an iteration, lines changed for timing
    "rotate_timing": {"files": ["rtl/track/pxt_track_cordic.sv"],
                      "since": "16009e6eeed5", "test": "track.rotate",
                      "control": 1, "data": 1, "skip_reset": True},
    # The rate product of the rotation controller split into two halves
    "rotate_rate": {"files": ["rtl/track/pxt_track_rotate.sv"], "since": "8f08fd2a42da",
                    "test": "track.rotate", "control": 0, "data": 1, "skip_reset": True},
    # Lines of the fitter changed for the width-table access, the reset of the
    # estimate mask and the registered operands of the solver's multiply units
    "fit_mends": {
        "lines": {
            "rtl/fit/pxt_fit_ldl.sv": [
                (18, 19), (557, 561), (568, 577), (587, 587), (589, 589), (591, 591), (593, 593),
                (595, 595), (601, 601), (603, 603), (605, 605), (607, 607), (609, 609),
                (611, 611), (618, 619), (621, 621), (623, 623), (629, 630), (636, 636),
                (638, 638), (640, 640), (644, 644), (649, 649), (651, 651), (653, 653),
                (655, 659), (668, 668), (670, 670), (673, 674), (678, 678), (680, 680),
                (682, 682), (688, 688), (690, 690), (693, 694), (698, 698), (706, 707),
                (711, 711), (716, 717), (719, 720), (724, 725), (846, 857), (860, 862),
                (879, 880), (890, 890), (896, 897), (903, 903)],
            "rtl/fit/pxt_fit_mac.sv": [(17, 19), (21, 21), (25, 25), (39, 43), (48, 48), (51, 52),
                                       (58, 90), (96, 97), (102, 105), (107, 107), (110, 117)],
            "rtl/fit/pxt_fit_motion.sv": [(103, 103), (111, 111), (125, 135), (155, 155),
                                          (157, 157), (216, 217), (240, 300), (311, 311),
                                          (349, 349), (373, 375), (379, 383), (388, 391),
                                          (395, 396)],
            "rtl/fit/pxt_fit_out.sv": [(40, 40), (61, 61), (99, 100)],
            "rtl/fit/pxt_fit_rsqrt.sv": [(20, 20), (78, 78), (102, 102), (155, 155), (163, 163),
                                         (196, 200)],
            "rtl/fit/pxt_fit_solve.sv": [(165, 166), (246, 247), (351, 351)],
            "rtl/fit/pxt_fitter.sv": [(619, 622)],
        },
        "control": 5,
        "data": 5,
        "skip_reset": True,
    },
}

# Catching test of each folder or file (a file entry wins over its folder)
TESTS = {
    "rtl/ingest": "ingest.ingest",
    "rtl/store": "store",
    "rtl/detect": "detect.unit",
    "rtl/track": "track.table",
    "rtl/assign": "assign.dp",
    "rtl/result": "result",
    "rtl/regs": "regs",
    "rtl/match": "match.unit",
    "rtl/fit": "fit.unit",
    "rtl/perm": "perm.unit",
    "rtl/assign/pxt_assign_km.sv": "assign.km",
    "rtl/assign/pxt_assign_argmin.sv": "assign.km",
    "rtl/ingest/pxt_cal_fetch.sv": "top.cal",
    "rtl/ingest/pxt_cal_list.sv": "top.cal",
    "rtl/ingest/pxt_cal_read.sv": "top.cal",
    "rtl/ingest/pxt_ingest_replace.sv": "top.cal",
    "rtl/state": "state.unit",
    "rtl/state/pxt_state_level.sv": "state.level",
    "rtl/fit/pxt_fit_motion.sv": "fit.motion",
    "rtl/fit/pxt_fit_rsqrt.sv": "fit.motion",
    "rtl/fit/pxt_fit_out.sv": "fit.motion",
    "rtl/fit/pxt_fit_mac.sv": "fit.mac",
    "rtl/track/pxt_track_motion.sv": "track.motion",
}
TEST_LISTS = ["dv/units/tests.list", "dv/top/tests.list"]
# Highest id of a row that has left the table, so that no id is used twice
LAST_DROPPED = 31
RESET_IF = re.compile(r"^\s*if \(!rst_n\) begin")
CHECKER_ERROR = re.compile(r"^ERROR: \S+/dv/checkers/pxt_\w+_chk\.sv:\d+: ")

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

SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule|package\b|endpackage|input\b|"
    r"output\b|inout\b|localparam\b|parameter\b|typedef\b|function\b|for\b|"
    r"assert\b|assume\b|cover\b|property\b|sequence\b|a_\w+\s*:)|"
    r"\$(error|display|fatal|warning|info)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\b")
CONTROL_WORDS = set("""
    valid ready tvalid tready tlast awvalid wvalid arvalid bready rready state st phase
    mode linear cnt count rows coast ptr idx first last end final start sof eof eol header
    sub done busy active issue issuing pending pend take fire accept load write read
    reading release released alloc kill abort aborted err error pslverr access full empty
    en enable we req ack grant sel run hold held guard open setup mapped refused irq
    status used free lost drop dropped retire limit wrap complete alive overflow ovf kept
    blocked raise decide ok clear capture accepted shift init inc hit seen flagged push
    pop drain drained fill here written needs window room short lowest mask bursts
    """.split())
DATA_WORDS = {"cost", "sum", "value", "acc", "total", "prod", "pos", "vel", "step", "data",
              "flags"}
CONTINUES = re.compile(r"(&&|\|\||[(?:=+\-&|^,{])\s*$")


def unit_files(entries, root):
    files = []
    for entry in entries:
        path = os.path.join(root, entry)
        if os.path.isdir(path):
            files += [f"{entry}/{n}" for n in sorted(os.listdir(path)) if n.endswith(".sv")]
        elif os.path.isfile(path):
            files.append(entry)
    return files


def target(statement):
    """Assignment target of a statement, or '' for none."""
    text = re.sub(r"^\s*(assign\s+|default\s*:\s*|[\w']+\s*:\s*(?!=))", "", statement)
    m = re.match(r"\s*\.(\w+)\s*\(", text)
    if m:
        return m.group(1)
    m = re.match(r"\s*([\w.\[\]()+\-*' ]+?)\s*(<=|=)(?!=)", text)
    return m.group(1).strip() if m else ""


def name_words(lhs):
    """Words of a target, its last word (the meaning) first."""
    path = re.sub(r"\[[^\]]*\]", "", lhs)
    segments = [re.sub(r"_(q|d|s\d+|next)$", "", seg) for seg in path.split(".")]
    words = [w for seg in segments for w in seg.split("_") if w]
    return words[-1:] + words[:-1]


def kind(statement, offset, op):
    """control or data, for an operator at offset in the statement."""
    if op == "cond_invert" or CONDITION.match(statement):
        return "control"
    lhs = target(statement)
    lhs_end = statement.find(lhs) + len(lhs) if lhs else 0
    rhs_start = max(statement.find("=", lhs_end), lhs_end)
    question = statement.find("?", rhs_start)
    if question >= 0 and offset < question:
        return "control"

    # Name of the target: its last word, then any data word, then any control word
    words = name_words(lhs)
    if words and words[0] in CONTROL_WORDS:
        return "control"
    if any(w in DATA_WORDS for w in words):
        return "data"
    if any(w in CONTROL_WORDS for w in words):
        return "control"

    # Counter: the target updated from itself
    base = re.sub(r"(_q|_d|_s\d+|_next)?(\[.*)?$", "", lhs.split(".")[0])
    rhs = statement[rhs_start + 1:]
    if base and re.search(rf"\b{re.escape(base)}\w*(\[[^\]]*\])*\s*[+-]", rhs):
        return "control"
    return "data"


def candidates(files, root, skip_reset=False):
    """(kind, file, line, op, old, new) for every line of logic and operator."""
    out = []
    for rel in files:
        with open(os.path.join(root, rel), encoding="utf-8") as fh:
            lines = fh.read().split("\n")
        in_block_comment = False
        statement = ""
        depth = 0
        reset_depth = 0
        for n, text in enumerate(lines, 1):
            code = text.split("//", 1)[0]

            # Step over a reset branch up to the end that closes it
            if skip_reset and (reset_depth or RESET_IF.match(code)):
                for word in re.findall(r"\b(begin|end)\b", code):
                    reset_depth += 1 if word == "begin" else -1
                    if reset_depth == 0:
                        break
                continue
            if in_block_comment:
                in_block_comment = "*/" not in code
                continue
            if "/*" in code:
                in_block_comment = "*/" not in code.split("/*", 1)[1]
                continue
            if not code.strip():
                continue

            # Join a statement that runs over several lines
            if depth > 0 or CONTINUES.search(statement):
                prefix = statement + " "
            else:
                prefix = ""
            statement = prefix + code.strip()
            depth = sum(statement.count(c) for c in "([{") - sum(statement.count(c) for c in ")]}")

            if SKIP.search(text) or (prefix and SKIP.search(prefix)):
                continue
            for name, pat, rep in OPERATORS:
                m = re.search(pat, code)
                if not m:
                    continue
                new_code = code[:m.start()] + m.expand(rep) + code[m.end():]
                indent = len(code) - len(code.lstrip())
                if code.lstrip().startswith("."):
                    group = kind(code.strip(), m.start() - indent, name)
                else:
                    group = kind(statement, len(prefix) + m.start() - indent, name)
                out.append((group, rel, n, name, text,
                            new_code + text[len(code):]))
    return out


def changed_lines(files, since, root):
    """(file, line) of every line added or changed in files after the commit since."""
    lines = set()
    for rel in files:
        diff = subprocess.run(["git", "diff", "-U0", since, "--", rel], cwd=root, check=True,
                              capture_output=True, text=True).stdout
        for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
            start, count = int(m.group(1)), int(m.group(2) or 1)
            lines.update((rel, n) for n in range(start, start + count))
    return lines


def added_files(files, since, root):
    """Files that did not exist at the commit since."""
    return {rel for rel in files
            if subprocess.run(["git", "cat-file", "-e", f"{since}:{rel}"], cwd=root,
                              capture_output=True).returncode != 0}


def random_source(path):
    """A fixed byte stream for shuf, made from SEED (same on every machine)."""
    rng = random.Random(SEED)
    with open(path, "wb") as fh:
        fh.write(bytes(rng.getrandbits(8) for _ in range(1 << 16)))


def shuf_order(items, src):
    text = "".join(f"{i}\n" for i in range(len(items)))
    res = subprocess.run(["shuf", f"--random-source={src}"], input=text, text=True,
                         capture_output=True, check=True)
    return [items[int(x)] for x in res.stdout.split()]


def unit_test_ids(root):
    ids = set()
    for lst in TEST_LISTS:
        with open(os.path.join(root, lst), encoding="utf-8") as fh:
            for line in fh:
                cols = line.split("#", 1)[0].split()
                if cols:
                    ids.add(cols[0])
    return ids


def catching_test(rel):
    if rel in TESTS:
        return TESTS[rel]
    return TESTS[os.path.dirname(rel)]


def read_tsv():
    if not os.path.exists(TSV):
        return []
    with open(TSV, newline="", encoding="utf-8") as fh:
        body = [line for line in fh if not line.startswith("#")]
    return list(csv.DictReader(body, delimiter="\t"))


def write_tsv(rows):
    with open(TSV, "w", newline="", encoding="utf-8") as fh:
        fh.write(HEADER + "\n")
        w = csv.DictWriter(fh, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        w.writeheader()
        w.writerows(rows)


def on_lines(lines, rel, n):
    return any(first <= n <= last for first, last in lines.get(rel, []))


def draw(name):
    if name not in DRAWS:
        raise SystemExit(f"no draw {name}: one of {' '.join(DRAWS)}")
    spec = DRAWS[name]
    ranges = spec.get("lines")
    files = unit_files(spec["files"] if ranges is None else sorted(ranges), ROOT)
    rows = read_tsv()
    since = spec.get("since")
    if since:
        lines = changed_lines(files, since, ROOT)
        new_files = added_files(files, since, ROOT)
        drawn = sorted(r["file"] for r in rows if r["file"] in new_files
                       or (r["file"], int(r["line"])) in lines)
    elif ranges is not None:
        drawn = sorted({r["file"] for r in rows if on_lines(ranges, r["file"], int(r["line"]))})
    else:
        drawn = sorted({r["file"] for r in rows} & set(files))
    if drawn:
        raise SystemExit(f"draw {name} was made already (rows for {drawn[0]}): "
                         "rows are only added, never drawn again")

    # Check the catching tests before drawing
    ids = unit_test_ids(ROOT)
    for rel in files:
        test = spec.get("test") or catching_test(rel)
        if test not in ids:
            raise SystemExit(f"{rel}: test {test} is not in {' or '.join(TEST_LISTS)}")

    cands = candidates(files, ROOT, spec.get("skip_reset", False))
    if since:
        cands = [c for c in cands if (c[1], c[2]) in lines]
    elif ranges is not None:
        cands = [c for c in cands if on_lines(ranges, c[1], c[2])]
    if not cands:
        raise SystemExit("no candidate line: are the unit files in place?")
    os.makedirs(BUILD, exist_ok=True)
    src = os.path.join(BUILD, "random_source.bin")
    random_source(src)

    # Draw the lines of each kind, then one operator a line
    picked = []
    for group in ("control", "data"):
        by_line = {}
        for c in cands:
            if c[0] == group:
                by_line.setdefault((c[1], c[2]), []).append(c)
        taken = 0
        for key in shuf_order(sorted(by_line), src):
            if taken == spec[group]:
                break
            if any((p[1], p[2]) == key for p in picked):
                continue
            picked.append(shuf_order(by_line[key], src)[0])
            taken += 1
        print(f"{group}: {taken} of {len(by_line)} lines", flush=True)
        if taken < spec[group]:
            print(f"only {taken} {group} lines", file=sys.stderr)

    first = 1 + max([int(r["id"][1:]) for r in rows] + [LAST_DROPPED], default=0)
    for i, (group, rel, n, op, old, new) in enumerate(picked, first):
        rows.append({"id": f"m{i:02d}", "kind": group, "file": rel, "line": n, "op": op,
                     "old": old.strip(), "new": new.strip(),
                     "test": spec.get("test") or catching_test(rel),
                     "status": "pending", "note": ""})
    write_tsv(rows)
    print(f"wrote {os.path.relpath(TSV, ROOT)}: {len(picked)} mutants added "
          f"from {len(cands)} candidates", flush=True)


def copy_tree(dst):
    if os.path.exists(dst):
        shutil.rmtree(dst)
    shutil.copytree(ROOT, dst, ignore=shutil.ignore_patterns(
        ".git", "build", "__pycache__", ".pytest_cache", "sim_build"))


def set_time_limit(copy, test, seconds):
    """Give the test's row in the copy a time limit of its own."""
    for lst in ("dv/units/tests.list", "dv/top/tests.list"):
        path = os.path.join(copy, lst)
        if not os.path.isfile(path):
            continue
        with open(path, encoding="utf-8") as fh:
            lines = fh.read().split("\n")
        for i, line in enumerate(lines):
            cols = line.split("#", 1)[0].split()
            if cols and cols[0] == test:
                cols = [c for c in cols if not c.startswith("timeout=")]
                lines[i] = " ".join(cols + [f"timeout={seconds}"])
        with open(path, "w", encoding="utf-8") as fh:
            fh.write("\n".join(lines))


def stopped(case):
    """A testcase that never ran because the run stopped at an earlier failure."""
    fail = case.find("failure")
    return fail is not None and "RegressionTerminated" in (fail.text or "")


def judge(copy, test, first_failure=True):
    """Run test in copy; return killed/survived/build_error/timeout."""
    env = {k: v for k, v in os.environ.items() if k != "PXT_BUILD"}
    env["COCOTB_MAX_FAILURES"] = "1" if first_failure else "0"
    subprocess.run([sys.executable, "tools/run_test.py", test], cwd=copy, check=False,
                   stdout=subprocess.DEVNULL, stdin=subprocess.DEVNULL, env=env)
    verdict = verdict_of(os.path.join(copy, "build"), test)
    if verdict == "stopped" and first_failure:
        # Stopped on a listed failure: the testcases after it did not run
        return judge(copy, test, first_failure=False)
    return verdict


def verdict_of(build, test):
    """Verdict of the results in build/tests/test: killed, survived, stopped,
    build_error or timeout."""
    path = os.path.join(build, "tests", test, "results.xml")
    try:
        cases = list(ET.parse(path).getroot().iter("testcase"))
    except (FileNotFoundError, ET.ParseError):
        return "build_error"
    names = {c.get("name") for c in cases}
    real = [c for c in cases if c.get("name") not in ("simulator", "timeout")]
    if "timeout" in names:
        # A checker assertion that fired before the time limit is still a kill
        log = os.path.join(build, "tests", test, "sim.log")
        if os.path.isfile(log):
            with open(log, encoding="utf-8", errors="replace") as fh:
                if any(CHECKER_ERROR.match(line) for line in fh):
                    return "killed"
        return "timeout"
    if not real:
        return "build_error"
    known = known_issues(os.path.join(ROOT, "doc", "known_issues.rst"))
    bad = [c for c in cases if (c.find("failure") is not None or c.find("error") is not None)
           and not stopped(c)]
    if any(f"{test}::{c.get('name')}" not in known for c in bad):
        return "killed"
    if any(stopped(c) for c in cases):
        return "stopped"
    return "survived"


def run_baseline(test):
    copy = os.path.join(BUILD, f"baseline-{test}")
    copy_tree(copy)
    start = time.time()
    verdict = judge(copy, test)
    return verdict, time.time() - start


@functools.cache
def newest_script():
    """Modification time of the newest test module, model or list under dv/ and tools/."""
    newest = 0.0
    for top in ("dv", "tools"):
        for dirpath, _, names in os.walk(os.path.join(ROOT, top)):
            for name in names:
                if name.endswith((".py", ".list")):
                    newest = max(newest, os.path.getmtime(os.path.join(dirpath, name)))
    return newest


def read_baseline(build, test):
    """The verdict and run time of a passing earlier run of test, None when there is
    none, it did not pass, it ran at another PXT_SEED or a file it reads is newer."""
    folder = os.path.join(build, "tests", test)
    flat = os.path.join(folder, "files.f")
    log = os.path.join(folder, "sim.log")
    try:
        # From the flat file list, written first, to the end of the log
        made = os.path.getmtime(flat)
        took = os.path.getmtime(log) - made
        with open(flat, encoding="utf-8") as fh:
            sources = [w for line in fh for w in line.split() if os.path.isfile(w)]
        with open(log, encoding="utf-8", errors="replace") as fh:
            command = fh.readline().split()
    except FileNotFoundError:
        return None
    seed = os.environ.get("PXT_SEED", "1")
    if "--seed" not in command or command[command.index("--seed") + 1] != seed:
        return None

    # Refuse results older than a source, test module, model or list
    if max(map(os.path.getmtime, sources), default=0.0) > made or newest_script() > made:
        return None
    verdict = verdict_of(build, test)
    return (verdict, took) if verdict == "survived" else None


def write_fault(row, source, target):
    """Write source with the row's fault to target; False when the line is gone."""
    if not os.path.isfile(source):
        return False
    with open(source, encoding="utf-8") as fh:
        lines = fh.read().split("\n")
    n = int(row["line"]) - 1
    if n >= len(lines) or lines[n].strip() != row["old"]:
        return False
    lines[n] = lines[n].replace(row["old"], row["new"], 1)
    with open(target, "w", encoding="utf-8") as fh:
        fh.write("\n".join(lines))
    return True


def run_mutant(row, limit):
    copy = os.path.join(BUILD, row["id"])
    copy_tree(copy)
    path = os.path.join(copy, row["file"])
    if not write_fault(row, path, path):
        return "stale"
    set_time_limit(copy, row["test"], limit)
    return judge(copy, row["test"])


def summary(rows):
    counts = {}
    for row in rows:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    print("status: " + ", ".join(f"{v} {k}" for k, v in sorted(counts.items())))
    good = sum(1 for r in rows if r["status"] in ("killed", "equivalent", "waived"))
    waived = sum(1 for r in rows if r["status"] == "waived")
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows waived, more than {MAX_WAIVED}", flush=True)
        return 1
    print(f"mutants: {good} passed, {len(rows) - good} failed", flush=True)
    return 0 if rows and good == len(rows) else 1


def run(args):
    jobs = int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2))
    earlier = None
    ids = []
    while args:
        word = args.pop(0)
        if word in ("-j", "--jobs"):
            jobs = int(args.pop(0))
        elif word == "--baseline":
            earlier = os.path.abspath(args.pop(0))
        else:
            ids.append(word)
    rows = read_tsv()
    if not rows:
        raise SystemExit(f"{os.path.relpath(TSV, ROOT)} has no rows: draw first")
    chosen = [r for r in rows if not ids or r["id"] in ids]
    os.makedirs(BUILD, exist_ok=True)
    limit_env = os.environ.get("MUTANT_TIMEOUT")
    tests = sorted({r["test"] for r in chosen})

    # Read the earlier baselines
    baseline = {}
    for test in tests:
        found = read_baseline(earlier, test) if earlier else None
        if found:
            baseline[test] = found
            print(f"baseline {test}: pass in {found[1]:.0f} s, read from "
                  f"{os.path.relpath(earlier, ROOT)}", flush=True)

    # Run the other baselines, then each test's mutants, longest test first
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(run_baseline, t): ("baseline", t)
                   for t in tests if t not in baseline}

        def submit_mutants(test):
            verdict, took = baseline[test]
            for row in chosen:
                if row["test"] != test:
                    continue
                if verdict != "survived":
                    row["status"] = "baseline_fail"
                    print(f"{row['id']} {row['test']}: baseline_fail", flush=True)
                    continue
                limit = int(limit_env) if limit_env else max(120, int(4 * took))
                pending[pool.submit(run_mutant, row, limit)] = ("mutant", row)

        for test in sorted(baseline, key=lambda t: -baseline[t][1]):
            submit_mutants(test)
        while pending:
            done, _ = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = pending.pop(future)
                if kind == "baseline":
                    baseline[item] = future.result()
                    verdict, took = baseline[item]
                    state = "pass" if verdict == "survived" else f"fail ({verdict})"
                    print(f"baseline {item}: {state} in {took:.0f} s", flush=True)
                    submit_mutants(item)
                    continue
                verdict = future.result()
                if not (item["status"] in ("equivalent", "waived") and verdict == "survived"):
                    item["status"] = verdict
                print(f"{item['id']} {item['file']}:{item['line']} {item['test']}: "
                      f"{item['status']}", flush=True)
                write_tsv(rows)
    write_tsv(rows)
    return summary(rows)


def module_of(path):
    with open(path, encoding="utf-8") as fh:
        for line in fh:
            m = re.match(r"^module\s+(\w+)", line)
            if m:
                return m.group(1)
    raise SystemExit(f"{path}: no module")


def prove(row_id):
    rows = {r["id"]: r for r in read_tsv()}
    if row_id not in rows:
        raise SystemExit(f"no row {row_id}")
    row = rows[row_id]
    work = os.path.join(BUILD, f"{row_id}-eqy")
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)

    # Mutated copy of the one file
    mutated = os.path.join(work, os.path.basename(row["file"]))
    if not write_fault(row, os.path.join(ROOT, row["file"]), mutated):
        raise SystemExit(f"{row_id}: line {row['line']} of {row['file']} no longer holds the old text")

    # Both designs from the shipped list, the macros from their models
    listed = subprocess.run([sys.executable, "dv/scripts/filelist.py", "files", "rtl/pxt.f"],
                            cwd=ROOT, check=True, capture_output=True, text=True).stdout.split()
    macros = subprocess.run([sys.executable, "dv/scripts/filelist.py", "files",
                             "dv/macros/macros.f"], cwd=ROOT, check=True, capture_output=True,
                            text=True).stdout.split()
    gold = [os.path.join(ROOT, f) for f in listed + macros]
    gate = [mutated if f == row["file"] else os.path.join(ROOT, f) for f in listed + macros]
    top = module_of(os.path.join(ROOT, row["file"]))

    job = os.path.join(work, "job.eqy")
    with open(job, "w", encoding="utf-8") as fh:
        for name, files in (("gold", gold), ("gate", gate)):
            fh.write(f"[{name}]\nread_slang --top {top} {' '.join(files)}\n"
                     f"prep -top {top}\nmemory_map\n\n")
        fh.write("[strategy sat]\nuse sat\ndepth 5\n")

    print(f"{row_id}: proving {top} with and without the fault, in "
          f"{os.path.relpath(work, ROOT)}", flush=True)
    jobs = os.environ.get("MUTANT_JOBS", str(os.cpu_count() or 2))
    proc = subprocess.run(["eqy", "-j", jobs, "-f", "job.eqy"], cwd=work, capture_output=True,
                          text=True, stdin=subprocess.DEVNULL)
    log = proc.stdout + proc.stderr
    with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as fh:
        fh.write(log)
    proved = len(re.findall(r"Proved equivalence of partition", log))
    failed = re.findall(r"(Could not prove|Failed to prove|[Uu]nproven|ERROR).*", log)
    if proc.returncode != 0 or failed or proved == 0 or "Successfully proved designs equivalent" \
            not in log:
        print(f"{row_id}: not proved (eqy exit {proc.returncode}, {proved} partitions proved)")
        for line in failed[:5]:
            print(f"  {line}")
        return 1
    print(f"{row_id}: equivalent, {proved} partitions proved")
    return 0


def drop(ids):
    rows = read_tsv()
    keep = []
    for row in rows:
        if row["id"] in ids:
            if row["status"] not in ("build_error", "stale"):
                raise SystemExit(f"{row['id']} is {row['status']}: only a row that does "
                                 "not build or whose line is gone leaves the table")
            print(f"dropped {row['id']} ({row['status']})")
        else:
            keep.append(row)
    write_tsv(keep)
    return 0


def main(argv):
    if len(argv) in (2, 3) and argv[1] == "draw":
        draw(argv[2] if len(argv) == 3 else "main")
        return 0
    if len(argv) == 2 and argv[1] == "list":
        with open(TSV, encoding="utf-8") as fh:
            sys.stdout.write(fh.read())
        return 0
    if len(argv) >= 2 and argv[1] == "run":
        return run(argv[2:])
    if len(argv) == 3 and argv[1] == "prove":
        return prove(argv[2])
    if len(argv) >= 3 and argv[1] == "drop":
        return drop(argv[2:])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
