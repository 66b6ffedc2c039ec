#!/usr/bin/env python3
"""Formal proof runner"""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent


def read_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name:
            sections[name].append(line)
    return sections


def task_lines(lines, task):
    # Keep the lines of every task and those prefixed with this one
    kept = []
    for line in lines:
        match = re.match(r"(\w+):\s*(.*)", line)
        if match and " " not in match.group(1):
            if match.group(1) == task:
                kept.append(match.group(2))
        else:
            kept.append(line)
    return kept


def proofs(sby):
    sections = read_sections(sby.read_text())
    tasks = sections.get("tasks") or [None]
    for task in tasks:
        options = dict(
            line.split(None, 1)
            for line in task_lines(sections.get("options", []), task)
        )
        engine = " ".join(task_lines(sections.get("engines", []), task))
        yield task, options, engine


def kind(options, engine):
    mode = options.get("mode", "bmc")
    depth = options.get("depth", "20")
    if mode == "prove" and engine.startswith("abc pdr"):
        return "full (pdr)"
    if mode == "prove":
        return f"full (k-induction, depth {depth})"
    if mode == "cover":
        return f"cover, depth {depth}"
    return f"bounded, depth {depth}"


def run(sby, task, options, engine, out, timeout):
    name = sby.stem + (f"_{task}" if task else "")
    work = out / name
    command = ["sby", "-f", sby.name] + ([task] if task else []) + ["-d", str(work)]
    start = time.monotonic()

    # Own process group, so that a timeout also stops the solvers
    process = subprocess.Popen(
        command,
        cwd=HERE,
        stdout=subprocess.DEVNULL,
        stderr=subprocess.DEVNULL,
        start_new_session=True,
    )
    try:
        process.wait(timeout=timeout)
        status_file = work / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait()
        status = "TIMEOUT"
    seconds = time.monotonic() - start
    print(
        f"formal {name:28s} {status:8s} {kind(options, engine):34s} {seconds:6.1f} s",
        flush=True,
    )
    return name, status


def main():
    parser = argparse.ArgumentParser(description="Run every .sby file in dv/formal")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds a proof")
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    runs = [
        (sby, task, options, engine)
        for sby in sorted(HERE.glob("*.sby"))
        for task, options, engine in proofs(sby)
    ]
    print(f"formal: {len(runs)} proofs, {args.jobs} at a time, work folders in {out}")

    # Run the proofs, each line printed as its proof ends
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda r: run(*r, out, args.timeout), runs))

    failed = [name for name, status in results if status != "PASS"]
    print(f"formal: {len(results) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
