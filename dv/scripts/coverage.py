#!/usr/bin/env python3
"""Line and branch coverage on Verilator"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
LISTS = ["dv/units/tests.list", "dv/top/tests.list"]
UNITS = ["ingest", "store", "detect", "match", "fit", "track", "assign", "perm", "state", "result",
         "regs", "common", "top"]
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import filelist  # noqa: E402

# Build options on top of those of the cocotb runner. Keep -fno-life-post:
# without it Verilator 5.052 drops the shadow copy of a non-blocking write
# to an element of a public packed array (the runner makes every signal
# public), so the insertion sorter of pxt_track_sort ripples one ion into
# every place and the track and top tests fail.
VERILATOR_OPTIONS = [
    "--coverage-line",
    "--coverage-user",
    "--assert",
    "-fno-life-post",
]

# The bound checkers compare narrow fields with 32-bit parameters, which
# Verilator's default warnings make fatal. Waive that in the checkers only.
# The line counters inside the constant loops of pxt_fit_sum stop Verilator
# from folding their conditions, so it reports latches that the lint build
# (no counters) does not see. Waive LATCH in that file only.
WAIVERS = """`verilator_config
lint_off -rule WIDTHEXPAND -file "*/dv/checkers/*"
lint_off -rule LATCH -file "*/rtl/fit/pxt_fit_sum.sv"
"""

# Rows that cannot run on Verilator, with the reason (none at present)
CANNOT_RUN = {}

# A random_start row runs from a zero start. Verilator's random initial
# values give a reset net that starts low no falling edge, so the flops
# behind the reset synchronizer keep their random state up to the first
# clock edge and the reset checkers fail.
ZERO_START_NOTE = "from a zero start"

# Coverage arms of the RTL
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

# Functions that run only at elaboration (macro choice, constant tables of
# localparams), per file, None for every function of the file
ELABORATION_ONLY = {
    "rtl/common/pxt_ram_sp.sv": None,
    "rtl/common/pxt_ram_1r1w.sv": None,
    "rtl/perm/pxt_perm_exchange.sv": ["pair_table", "double_table"],
}

# Cover points that no row can reach, with the proof of the bound. They are
# listed but do not fail the target.
UNREACHABLE_COVERS = {
    "c_full_match_tag": "proved by pxt_cover_match_tag (k-induction, depth 4): the frame store "
                        "answers every read exactly four cycles after it is accepted (proved by "
                        "pxt_frame_store), so at most four of the eight tag places are used",
    "c_full_fit_queue": "proved by pxt_cover_fit_rows and pxt_cover_fit_queue (k-induction, "
                        "depths 30 and 8): the row pipeline sends no two systems within five "
                        "cycles while every window has five rows or more (the registers allow "
                        "5, 7 and 9), and the solver takes one on the first cycle of every five, "
                        "so at most one of the queue's two places is used",
}

# Least total line and branch coverage, in percent
THRESHOLD = 90.0

# Scale each row's time-out by three. With coverage counters on eight shared
# cores, top.random took 1,454 s here against 508 s in make test, and
# top.order ran out of its 1,200 s while still making progress.
TIMEOUT_SCALE = 3

# The pxt_top build took 10 minutes on a quiet machine and over 30 on eight
# cores shared with other work, so a build gets two hours.
BUILD_TIMEOUT = 7200
LOG_LOCK = threading.Lock()


def log_line(text):
    with LOG_LOCK:
        sys.stdout.write(f"[{time.strftime('%H:%M:%S')}] {text}\n")
        sys.stdout.flush()


def read_rows():
    rows = []
    for name in LISTS:
        with open(os.path.join(ROOT, name), encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                words = line.split("#", 1)[0].split()
                if not words:
                    continue
                if len(words) < 5:
                    raise SystemExit(f"{name}:{number}: needs id, dir, toplevel, file list, module")
                rows.append({"id": words[0], "dir": words[1], "top": words[2], "flist": words[3],
                             "module": words[4], "extra": words[5:]})
    return rows


def split_extra(row):
    """Sort a row's extra words into build words, plusargs, timeout and start seed."""
    build, plusargs, timeout, start = [], [], 1800.0, None
    for word in row["extra"]:
        if word.startswith("timeout="):
            timeout = float(word.split("=", 1)[1])
        elif word.startswith("random_start="):
            start = word.split("=", 1)[1]
        elif word.startswith(("-G", "+define+")):
            build.append(word)
        elif word.startswith("+"):
            plusargs.append(word)
        elif word.startswith("tests=") or word == "long":
            continue
        else:
            raise SystemExit(f"{row['id']}: extra word {word} has no Verilator meaning")
    return build, plusargs, timeout, start


def test_filter(row):
    """The row's tests= pattern, None when it runs every testcase of its module."""
    for word in row["extra"]:
        if word.startswith("tests="):
            return word.split("=", 1)[1]
    return None


def build_key(row):
    words = split_extra(row)[0]
    digest = hashlib.sha1(" ".join([row["flist"], *words]).encode()).hexdigest()[:8]
    return f"{row['top']}.{digest}", words


def design_size(flist):
    return sum(1 for kind, _, _ in filelist.walk(flist) if kind == "file")


# Child steps, each in a process of its own so that a hang can be timed out

def child_build(spec):
    from cocotb_tools.runner import get_runner

    flat = os.path.join(spec["dir"], "files.f")
    if filelist.main(["filelist", "flatten", spec["flist"], flat]) != 0:
        return 1
    waivers = os.path.join(spec["dir"], "waivers.vlt")
    with open(waivers, "w", encoding="utf-8") as handle:
        handle.write(WAIVERS)

    parameters, defines = {}, {}
    for word in spec["words"]:
        if word.startswith("-G"):
            name, value = word[2:].split("=", 1)
            parameters[name] = value
        else:
            for item in word[len("+define+"):].split("+"):
                name, _, value = item.partition("=")
                defines[name] = value or 1

    get_runner("verilator").build(
        hdl_toplevel=spec["top"],
        build_args=VERILATOR_OPTIONS + [waivers, "-f", flat],
        parameters=parameters,
        defines=defines,
        build_dir=os.path.join(spec["dir"], "obj"),
        timescale=("1ns", "1ps"),
    )
    return 0


def child_run(spec):
    from cocotb_tools.runner import get_runner

    plusargs = spec["plusargs"] + ["+verilator+coverage+file+" + os.path.join(spec["dir"], "coverage.dat")]
    extra_env = {"PXT_ROOT": ROOT, "PXT_BUILD_DIR": spec["dir"]}
    if spec.get("filter"):
        extra_env["COCOTB_TEST_FILTER"] = spec["filter"]
    get_runner("verilator").test(
        test_module=spec["module"],
        hdl_toplevel=spec["top"],
        hdl_toplevel_lang="verilog",
        build_dir=spec["build"],
        test_dir=spec["dir"],
        results_xml=os.path.join(spec["dir"], "results.xml"),
        seed=spec["seed"],
        plusargs=plusargs,
        extra_env=extra_env,
    )
    return 0


def spawn(step, spec, log, timeout, pythonpath=None):
    """Run one child step with its output in log: exit code, seconds, timed out."""
    spec_path = os.path.join(os.path.dirname(log), step + ".json")
    with open(spec_path, "w", encoding="utf-8") as handle:
        json.dump(spec, handle, indent=1)
    env = dict(os.environ)
    if pythonpath:
        env["PYTHONPATH"] = os.pathsep.join(pythonpath + [env.get("PYTHONPATH", "")]).rstrip(os.pathsep)
    start = time.time()
    with open(log, "w", encoding="utf-8") as handle:
        proc = subprocess.Popen([sys.executable, os.path.abspath(__file__), "_" + step, spec_path],
                                cwd=os.path.dirname(log), env=env, stdout=handle,
                                stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, 9)
            proc.wait()
            code, timed_out = -9, True
    return code, time.time() - start, timed_out


def log_errors(log, limit=5):
    found = []
    with open(log, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if re.search(r"%Error|Error:|error:|ERROR|FATAL", line):
                found.append(line.strip()[:160])
    return found[:limit]


def results_counts(path):
    """Testcases passed and failed in a results.xml, or None when it is missing."""
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError):
        return None
    passed, failed = 0, []
    for case in root.iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
        elif case.find("skipped") is None:
            passed += 1
    return passed, failed


# Build and run

def build_design(name, design, out):
    bdir = os.path.join(out, "builds", name)
    shutil.rmtree(bdir, ignore_errors=True)
    os.makedirs(bdir)
    log = os.path.join(bdir, "build.log")
    spec = {"top": design["top"], "flist": design["flist"], "words": design["words"], "dir": bdir}
    log_line(f"build {name}: {design['top']} from {design['flist']} {' '.join(design['words'])}".rstrip())
    code, took, timed_out = spawn("build", spec, log, BUILD_TIMEOUT)
    ok = code == 0 and os.path.isfile(os.path.join(bdir, "obj", design["top"]))
    verdict = "built" if ok else ("build timed out" if timed_out else "build failed")
    log_line(f"build {name}: {verdict} in {took:.0f} s")
    return {"ok": ok, "verdict": verdict, "log": log, "errors": [] if ok else log_errors(log)}


def run_row(row, build, out, seed):
    rdir = os.path.join(out, "tests", row["id"])
    shutil.rmtree(rdir, ignore_errors=True)
    os.makedirs(rdir)
    _, plusargs, timeout, start = split_extra(row)
    timeout *= TIMEOUT_SCALE
    spec = {"top": row["top"], "module": row["module"], "dir": rdir, "seed": seed,
            "build": os.path.join(out, "builds", build, "obj"), "plusargs": plusargs,
            "filter": test_filter(row)}
    pythonpath = [os.path.join(ROOT, row["dir"]), os.path.join(ROOT, "dv"), os.path.join(ROOT, "dv", "model")]
    log = os.path.join(rdir, "sim.log")
    log_line(f"run {row['id']}: {row['module']} on {build}")
    code, took, timed_out = spawn("run", spec, log, timeout, pythonpath)

    counts = results_counts(os.path.join(rdir, "results.xml"))
    has_data = os.path.isfile(os.path.join(rdir, "coverage.dat"))
    result = {"id": row["id"], "build": build, "code": code, "seconds": round(took, 1), "log": log}
    if timed_out:
        result["ran"], result["verdict"] = False, f"timed out after {timeout:.0f} s"
    elif not has_data or counts is None:
        result["ran"], result["verdict"] = False, f"did not run (exit {code})"
    elif counts[1]:
        names = ", ".join(counts[1][:3]) + (" ..." if len(counts[1]) > 3 else "")
        total = counts[0] + len(counts[1])
        result["ran"] = True
        result["verdict"] = f"ran, {len(counts[1])} of {total} testcases failed ({names})"
        if code != 0:
            result["verdict"] += f", simulator exit {code}"
    else:
        result["ran"], result["verdict"] = True, f"ran, {counts[0]} testcases passed"
        if code != 0:
            result["verdict"] += f", simulator exit {code}"
    result["failed_cases"] = len(counts[1]) if counts else 0
    result["clean"] = result["ran"] and code == 0 and not counts[1]
    if start is not None:
        result["verdict"] += f", {ZERO_START_NOTE}"
    result["errors"] = [] if result["clean"] else log_errors(log)
    log_line(f"run {row['id']}: {result['verdict']} in {took:.0f} s")
    return result


# Coverage data

def read_points(paths):
    """Sum the points of Verilator coverage files by their key."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = pattern.match(line.rstrip("\n"))
                if match:
                    points[match.group(1)] = points.get(match.group(1), 0) + int(match.group(2))
    return points


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def span_lines(fields):
    lines = {int(fields["l"])}
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def rtl_file(path):
    """Path of an RTL source relative to the repository root, or None."""
    full = os.path.normpath(path if os.path.isabs(path) else os.path.join(ROOT, path))
    relative = os.path.relpath(full, ROOT)
    return relative if relative.startswith("rtl" + os.sep) else None


def checker_file(path):
    """Path of a bound checker source relative to the repository root, or None."""
    full = os.path.normpath(path if os.path.isabs(path) else os.path.join(ROOT, path))
    relative = os.path.relpath(full, ROOT)
    return relative if relative.startswith(os.path.join("dv", "checkers") + os.sep) else None


def cover_points(out, rows):
    """Each cover point of the checkers: file, line, total count and the rows that hit it."""
    found = {}
    for row in rows:
        path = os.path.join(out, "tests", row["id"], "coverage.dat")
        if not os.path.isfile(path):
            continue
        for key, count in read_points([path]).items():
            fields = parse_key(key)
            source = checker_file(fields.get("f", ""))
            if source is None or fields.get("t") != "user":
                continue
            name = fields.get("o", "")
            point = found.setdefault(name, {"file": source, "line": int(fields["l"]), "count": 0, "rows": []})
            point["count"] += count
            if count and row["id"] not in point["rows"]:
                point["rows"].append(row["id"])
    return found


def functions(source):
    """Name, first line, last line and number of returns of each function."""
    found, current = [], None
    with open(os.path.join(ROOT, source), encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            code = line.split("//", 1)[0]
            if current is None:
                match = re.search(r"\bfunction\b.*?(\w+)\s*\(", code)
                if match:
                    current = [match.group(1), number, number, 0]
            if current is not None:
                current[3] += len(re.findall(r"\breturn\b", code))
                if re.search(r"\bendfunction\b", code):
                    current[2] = number
                    found.append(tuple(current))
                    current = None
    return found


def unmeasured_lines(source):
    """Lines whose counts mean nothing, with the reason."""
    lines = {}
    for name, first, last, returns in functions(source):
        chosen = ELABORATION_ONLY.get(source, [])
        if chosen is None or name in chosen:
            reason = "elaboration only"
        elif returns > 1:
            reason = "early return"
        else:
            continue
        for number in range(first, last + 1):
            lines[number] = (name, reason)
    return lines


def measure(points):
    """Per RTL file: count of each line and each arm, over every instance and build."""
    lines, arms, skipped, cache = {}, {}, {}, {}
    for key, count in points.items():
        fields = parse_key(key)
        source = rtl_file(fields.get("f", ""))
        if source is None or fields.get("t") not in ("line", "branch"):
            continue
        if source not in cache:
            cache[source] = unmeasured_lines(source)
        covered = span_lines(fields)
        if int(fields["l"]) in cache[source]:
            name, reason = cache[source][int(fields["l"])]
            skipped.setdefault(source, {}).setdefault((name, reason), set()).update(covered)
            continue
        file_lines = lines.setdefault(source, {})
        for number in covered:
            file_lines[number] = max(file_lines.get(number, 0), count)
        if fields.get("o") in ARM_KINDS:
            arm = (int(fields["l"]), fields.get("n", ""), fields.get("o"))
            arms.setdefault(source, {})[arm] = arms.get(source, {}).get(arm, 0) + count
    return lines, arms, skipped


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}%" if total else "n/a"


def below(hit, total):
    return total > 0 and 100.0 * hit < THRESHOLD * total


def shipped_rtl():
    """RTL sources of the shipped file list."""
    found = []
    for kind, value, _ in filelist.walk("rtl/pxt.f"):
        if kind == "file" and rtl_file(value) is not None:
            found.append(rtl_file(value))
    return found


def merge(out, rows):
    """Merged data of every row, the RTL's lcov file and its annotated sources."""
    data = [os.path.join(out, "tests", r["id"], "coverage.dat") for r in rows]
    data = [path for path in data if os.path.isfile(path)]
    if not data:
        raise SystemExit("coverage: no row left coverage data")
    subprocess.run(["verilator_coverage", "--write", os.path.join(out, "merged.dat"), *data],
                   check=True, cwd=ROOT)
    points = read_points(data)

    # Annotate the RTL only
    rtl_data = os.path.join(out, "rtl.dat")
    with open(rtl_data, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in sorted(points.items()):
            if rtl_file(parse_key(key).get("f", "")) is not None:
                handle.write(f"C '{key}' {count}\n")
    annotated = os.path.join(out, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    info = os.path.join(out, "rtl.info")
    for command in (["--write-info", info], ["--annotate", annotated, "--annotate-all"]):
        subprocess.run(["verilator_coverage", *command, rtl_data], check=True, cwd=ROOT,
                       stdout=subprocess.DEVNULL)
    return points


def report(out, rows, results, verdict_lines):
    points = merge(out, rows)
    lines, arms, skipped = measure(points)

    table, totals = [], [0, 0, 0, 0]
    for unit in UNITS:
        prefix = os.path.join("rtl", unit) + os.sep
        unit_lines = [c for f, counts in lines.items() if f.startswith(prefix) for c in counts.values()]
        unit_arms = [c for f, counts in arms.items() if f.startswith(prefix) for c in counts.values()]
        counts = [sum(1 for c in unit_lines if c), len(unit_lines),
                  sum(1 for c in unit_arms if c), len(unit_arms)]
        totals = [a + b for a, b in zip(totals, counts)]
        table.append((f"rtl/{unit}", counts))
    table.append(("total", totals))

    text = ["Line and branch coverage of the RTL on Verilator", ""]
    text.append(f"{'unit':<14}{'lines':>7}{'hit':>7}{'line %':>9}{'arms':>7}{'hit':>7}{'branch %':>10}")
    for name, (line_hit, line_all, arm_hit, arm_all) in table:
        if name == "total":
            text.append("-" * 63)
        low = below(line_hit, line_all) or below(arm_hit, arm_all)
        text.append(f"{name:<14}{line_all:>7}{line_hit:>7}{percent(line_hit, line_all):>9}"
                    f"{arm_all:>7}{arm_hit:>7}{percent(arm_hit, arm_all):>10}{'  <' if low else ''}")
    figures = len(text)
    line_ok = not below(totals[0], totals[1]) and totals[1] > 0
    arm_ok = not below(totals[2], totals[3]) and totals[3] > 0
    threshold_line = (f"Threshold {THRESHOLD:.0f}% of lines and branches in total: "
                      f"lines {percent(totals[0], totals[1])} {'met' if line_ok else 'MISSED'}, "
                      f"branches {percent(totals[2], totals[3])} {'met' if arm_ok else 'MISSED'}")
    low_units = [name for name, (lh, la, ah, aa) in table[:-1] if below(lh, la) or below(ah, aa)]
    unit_line = (f"Threshold {THRESHOLD:.0f}% in every unit: "
                 f"{'met' if not low_units else 'MISSED in ' + ' '.join(low_units)}")

    # Cover points of the bound checkers
    covers = cover_points(out, rows)
    missed_covers = sorted(name for name, point in covers.items()
                           if point["count"] == 0 and name not in UNREACHABLE_COVERS)
    excluded = sorted(name for name in covers if name in UNREACHABLE_COVERS)
    hit = sum(1 for point in covers.values() if point["count"])
    cover_line = (f"Cover points: {len(covers)}, hit {hit}, never hit {len(missed_covers)}, "
                  f"unreachable {len(excluded)}")
    if not covers:
        cover_line = "Cover points: none in the coverage data"
    text += ["", threshold_line, unit_line, cover_line, "",
             "Lines are the source lines that carry a coverage point, and arms are the",
             "arms of every if (an implicit else included), case item and ?: operator.",
             "Each counts as hit when any instance in any row reached it. Macro models,",
             "bound checkers and testbench wrappers are not counted. A unit marked <",
             "is below the threshold on its own, which fails the target as well.", ""]

    text.append("Cover points (name, place, times hit, rows that hit it)")
    for name, point in sorted(covers.items(), key=lambda item: (item[1]["file"], item[1]["line"])):
        mark = "" if point["count"] else ("  unreachable" if name in UNREACHABLE_COVERS else "  NEVER HIT")
        text.append(f"  {name:<32}{point['file']}:{point['line']:<6}{point['count']:>10}  "
                    f"{' '.join(point['rows']) or '-'}{mark}")
    for name in excluded:
        text.append(f"  {name} is unreachable: {UNREACHABLE_COVERS[name]}")
    text.append("")

    # Test rows, a row whose every failure is a listed known issue marked as such
    known = set()
    results_txt = os.path.join(out, "results.txt")
    if os.path.isfile(results_txt):
        with open(results_txt, encoding="utf-8") as handle:
            known = {line.split()[1] for line in handle if line.startswith("XFAIL ")}
    not_run = [r for r in rows if not results[r["id"]]["ran"]]
    text.append(f"Test rows: {len(rows)}, ran {len(rows) - len(not_run)}, could not run {len(not_run)}")
    for row in rows:
        result = results[row["id"]]
        counts = results_counts(os.path.join(out, "tests", row["id"], "results.xml"))
        names = counts[1] if counts and result["ran"] else []
        listed = bool(names) and all(f"{row['id']}::{name}" in known for name in names)
        if result.get("clean"):
            mark = "ok"
        elif listed:
            mark = "known"
        else:
            mark = "FAIL" if result["ran"] else "NOT RUN"
        text.append(f"  {mark:<8}{row['id']:<22}{result['verdict']}")
        for error in result.get("errors", []):
            text.append(f"            {error}")
    text += [""] + verdict_lines + [""]

    # Not measured
    text.append("Not measured (function bodies left out of the figures)")
    for source in sorted(skipped):
        for (name, reason), numbers in sorted(skipped[source].items(), key=lambda item: min(item[1])):
            text.append(f"  {source}:{ranges(numbers)}  {name}, {reason}")
    silent = sorted(set(shipped_rtl()) - set(lines) - set(skipped))
    if silent:
        text.append("Shipped RTL files with no coverage point in any row")
        text += [f"  {source}" for source in silent]
    text.append("")

    # Uncovered lines and arms per file
    text.append("Uncovered lines and arms (arms as line:kind)")
    for unit in UNITS:
        prefix = os.path.join("rtl", unit) + os.sep
        text.append(f"rtl/{unit}")
        for source in sorted(f for f in lines if f.startswith(prefix)):
            missed = [n for n, c in lines[source].items() if c == 0]
            missed_arms = sorted((l, o) for (l, _, o), c in arms.get(source, {}).items() if c == 0)
            if not missed and not missed_arms:
                continue
            text.append(f"  {source}")
            if missed:
                text.append(f"    lines {ranges(missed)}")
            if missed_arms:
                text.append(f"    arms  {', '.join(f'{l}:{o}' for l, o in missed_arms)}")
    text.append("")
    text.append(f"Annotated sources: {os.path.relpath(os.path.join(out, 'annotated'), ROOT)}/ "
                "(%000000 marks a point never reached)")

    with open(os.path.join(out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    with open(os.path.join(out, "summary.json"), "w", encoding="utf-8") as handle:
        json.dump({"units": dict(table), "threshold": THRESHOLD, "rows": results, "covers": covers},
                  handle, indent=1)
    print("\n".join(text[:figures + 4]), flush=True)
    return len(not_run), line_ok and arm_ok and not low_units, bool(covers) and not missed_covers


def judge(out, rows):
    """Closing lines of the results checker on the rows that ran."""
    ids = [r["id"] for r in rows if os.path.isfile(os.path.join(out, "tests", r["id"], "results.xml"))]
    if not ids:
        return 1, ["Results: no row left results"]
    checker = os.path.join(ROOT, "dv", "check_results.py")
    proc = subprocess.run([sys.executable, checker, "--build", out, *ids],
                          cwd=ROOT, capture_output=True, text=True, check=False)
    with open(os.path.join(out, "results.txt"), "w", encoding="utf-8") as handle:
        handle.write(proc.stdout + proc.stderr)
    closing = [line for line in proc.stdout.splitlines() if re.search(r"\d+ passed, \d+ failed", line)]
    closing = closing[-1] if closing else "no closing line"
    return proc.returncode, [f"Results checker on the rows that ran: {closing}"]


def main(argv):
    if len(argv) == 3 and argv[1] in ("_build", "_run"):
        with open(argv[2], encoding="utf-8") as handle:
            spec = json.load(handle)
        return child_build(spec) if argv[1] == "_build" else child_run(spec)

    parser = argparse.ArgumentParser(description="Line and branch coverage of the test rows on Verilator")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2, help="parallel builds and runs")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"), help="output folder")
    parser.add_argument("--report-only", action="store_true", help="report the runs already in the output folder")
    parser.add_argument("ids", nargs="*", help="rows to run (default: every row)")
    args = parser.parse_args(argv[1:])

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    seed = os.environ.get("PXT_SEED", "1")
    rows = read_rows()
    if args.ids:
        unknown = set(args.ids) - {r["id"] for r in rows}
        if unknown:
            raise SystemExit(f"coverage: no row {' '.join(sorted(unknown))}")
        rows = [r for r in rows if r["id"] in args.ids]

    # Group the rows by design: toplevel, file list, parameters and defines
    designs = {}
    for row in rows:
        if row["id"] not in CANNOT_RUN:
            name, words = build_key(row)
            design = designs.setdefault(name, {"top": row["top"], "flist": row["flist"], "words": words})
            design.setdefault("rows", []).append(row["id"])

    results = {}
    if args.report_only:
        with open(os.path.join(out, "summary.json"), encoding="utf-8") as handle:
            results = json.load(handle)["rows"]
    else:
        log_line(f"coverage: {len(rows)} rows on {len(designs)} designs, {args.jobs} jobs")
        # Queue every build, the largest first, and queue the rows of a design,
        # the longest first, once it is built. The pool takes its work in
        # order, so rows start while the last large builds still run.
        builds = {}
        order = sorted(designs, key=lambda n: -design_size(designs[n]["flist"]))
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            pending = {pool.submit(build_design, n, designs[n], out): n for n in order}
            runs = {}
            for future in concurrent.futures.as_completed(pending):
                name = pending[future]
                builds[name] = future.result()
                todo = sorted((r for r in rows if r["id"] in designs[name]["rows"]),
                              key=lambda r: -split_extra(r)[2])
                for row in todo:
                    if builds[name]["ok"]:
                        runs[pool.submit(run_row, row, name, out, seed)] = row["id"]
                    else:
                        results[row["id"]] = {"id": row["id"], "build": name, "ran": False, "clean": False,
                                              "verdict": f"{builds[name]['verdict']}, see builds/{name}/build.log",
                                              "errors": builds[name]["errors"]}
            for future in concurrent.futures.as_completed(runs):
                results[runs[future]] = future.result()
        for row in rows:
            if row["id"] in CANNOT_RUN:
                results[row["id"]] = {"id": row["id"], "ran": False, "clean": False,
                                      "verdict": f"cannot run on Verilator: {CANNOT_RUN[row['id']]}"}

    # Catch a simulator that exits with an error after every testcase passed
    stray = [r["id"] for r in rows if results[r["id"]].get("ran") and results[r["id"]].get("code", 0) != 0
             and not results[r["id"]].get("failed_cases")]

    status, verdict_lines = judge(out, rows)
    not_run, figures_met, covers_met = report(out, rows, results, verdict_lines)
    log_line(verdict_lines[0])
    log_line(f"coverage: summary in {os.path.relpath(os.path.join(out, 'summary.txt'), ROOT)}")
    if not_run:
        log_line(f"coverage: FAIL, {not_run} rows could not run on Verilator")
    if stray:
        log_line(f"coverage: FAIL, the simulator exited with an error in {' '.join(stray)}")
    if status:
        log_line("coverage: FAIL, the results checker found failing testcases")
    if not figures_met:
        log_line(f"coverage: FAIL, line or branch coverage is below {THRESHOLD:.0f}% in total or in a unit")
    if not covers_met:
        log_line("coverage: FAIL, a cover point was never hit or none was collected")
    failed = not_run or stray or status or not figures_met or not covers_met
    log_line(f"coverage: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
