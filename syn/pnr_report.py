#!/usr/bin/env python3
"""Layout figures of one flow run"""

import glob
import os
import re
import sys

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?"

CORNER_KEYS = (
    "die_area_um2", "die_size_um", "core_area_um2", "cells", "macros", "physical_cells", "unrouted_nets",
    "unconstrained_items",
    "setup_wns_ps_WC", "setup_tns_ps_WC", "setup_failing_endpoints_WC",
    "hold_wns_ps_BC", "hold_tns_ps_BC", "hold_failing_endpoints_BC",
    "hold_wns_ps_WC", "setup_wns_ps_BC",
    "recovery_wns_ps_WC", "recovery_failing_endpoints_WC",
    "removal_wns_ps_BC", "removal_failing_endpoints_BC",
)


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


def corner_figures(path):
    figures = {}
    for number, line in enumerate(read(path), 1):
        if not line.strip():
            continue
        match = re.fullmatch(rf"(\w+)((?: {NUMBER})+)", line.strip())
        if not match or match.group(1) not in CORNER_KEYS:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        figures[match.group(1)] = match.group(2).split()
    missing = [key for key in CORNER_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def design_area(path):
    found = None
    for line in read(path):
        match = re.fullmatch(rf"Design area ({NUMBER}) um\^2 ({NUMBER})% utilization\.", line.strip())
        if match:
            found = (float(match.group(1)), float(match.group(2)))
        elif line.startswith("Design area"):
            raise ReportError(f"{path}: cannot parse '{line}'")
    if found is None:
        raise ReportError(f"{path}: no design area line")
    return found


def power(path):
    """Total power of each corner from the report_power section."""
    lines = read(path)
    starts = [i for i, line in enumerate(lines) if line.strip() == "finish report_power"]
    if not starts:
        raise ReportError(f"{path}: no report_power section")
    totals = {}
    corner = None
    for line in lines[starts[0] + 2:]:
        text = line.strip()
        if text.startswith("=====") or not text:
            break
        match = re.fullmatch(r"Corner: (\w+)", text)
        if match:
            corner = match.group(1)
            continue
        if re.fullmatch(r"-+", text) or text.startswith("Group") or text.startswith("Power (Watts)") \
                or re.fullmatch(r"Power\s+Power\s+Power\s+Power \(Watts\)", text) \
                or re.fullmatch(rf"(?:{NUMBER}%\s*)+", text):
            continue
        match = re.fullmatch(rf"(\w+)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})%", text)
        if not match or corner is None:
            raise ReportError(f"{path}: cannot parse '{line}' in report_power")
        if match.group(1) == "Total":
            totals[corner] = float(match.group(5))
    for corner in ("WC", "BC"):
        if corner not in totals:
            raise ReportError(f"{path}: no total power for corner {corner}")
    return totals


def drc_count(report, log):
    """Faults in the router's DRC report, checked against the count in its log."""
    faults = 0
    for line in read(report):
        if re.match(r"\s*violation type:", line):
            faults += 1
    logged = None
    for line in read(log):
        match = re.search(r"Number of violations = (\d+)", line)
        if match:
            logged = int(match.group(1))
    if logged is None:
        raise ReportError(f"{log}: no count of violations")
    if logged != faults:
        raise ReportError(f"{report} lists {faults} faults, {log} counts {logged}")
    return faults


def run_time(logs):
    """Wall time in seconds and peak memory in MB over every step's log."""
    seconds = 0.0
    peak = 0
    steps = 0
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        for line in read(path):
            match = re.search(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", line)
            if match:
                parts = [float(part) for part in match.group(1).split(":")]
                value = 0.0
                for part in parts:
                    value = value * 60 + part
                seconds += value
                peak = max(peak, int(match.group(2)))
                steps += 1
    if steps == 0:
        raise ReportError(f"{logs}: no step log with a time")
    return seconds, peak / 1024, steps


def main(argv):
    if len(argv) != 3:
        print("usage: pnr_report.py WORK_DIR TOP", file=sys.stderr)
        return 2
    work, top = argv[1], argv[2]
    reports = os.path.join(work, "reports", "asap7", top, "base")
    logs = os.path.join(work, "logs", "asap7", top, "base")
    print(f"reading the reports of {top} in {reports}", file=sys.stderr)
    try:
        corners = corner_figures(os.path.join(reports, "6_corners.rpt"))
        area, utilization = design_area(os.path.join(logs, "6_report.log"))
        watts = power(os.path.join(reports, "6_finish.rpt"))
        faults = drc_count(os.path.join(reports, "5_route_drc.rpt"), os.path.join(logs, "5_2_route.log"))
        seconds, peak_mb, steps = run_time(logs)
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 1

    def one(key):
        return corners[key][0]

    unrouted = int(one("unrouted_nets"))
    unconstrained = int(one("unconstrained_items"))
    setup_ok = float(one("setup_wns_ps_WC")) >= 0
    hold_ok = float(one("hold_wns_ps_BC")) >= 0
    recovery_ok = float(one("recovery_wns_ps_WC")) >= 0
    removal_ok = float(one("removal_wns_ps_BC")) >= 0
    rows = [
        ("top", top),
        ("die_area_um2", f"{float(one('die_area_um2')):.1f}"),
        ("die_size_um", " x ".join(corners["die_size_um"])),
        ("core_area_um2", f"{float(one('core_area_um2')):.1f}"),
        ("cell_area_um2", f"{area:.0f}"),
        ("utilization_pct", f"{utilization:.0f}"),
        ("cells", one("cells")),
        ("macros", one("macros")),
        ("setup_wns_ps_WC", one("setup_wns_ps_WC")),
        ("setup_tns_ps_WC", one("setup_tns_ps_WC")),
        ("setup_failing_WC", one("setup_failing_endpoints_WC")),
        ("hold_wns_ps_BC", one("hold_wns_ps_BC")),
        ("hold_failing_BC", one("hold_failing_endpoints_BC")),
        ("recovery_wns_ps_WC", one("recovery_wns_ps_WC")),
        ("recovery_failing_WC", one("recovery_failing_endpoints_WC")),
        ("removal_wns_ps_BC", one("removal_wns_ps_BC")),
        ("removal_failing_BC", one("removal_failing_endpoints_BC")),
        ("drc_faults", str(faults)),
        ("unrouted_nets", str(unrouted)),
        ("unconstrained", str(unconstrained)),
        ("power_mw_WC", f"{watts['WC'] * 1e3:.2f}"),
        ("power_mw_BC", f"{watts['BC'] * 1e3:.2f}"),
        ("flow_time_s", f"{seconds:.0f} ({steps} steps)"),
        ("flow_peak_mb", f"{peak_mb:.0f}"),
        ("setup", "met" if setup_ok else "missed"),
        ("hold", "met" if hold_ok else "missed"),
        ("recovery", "met" if recovery_ok else "missed"),
        ("removal", "met" if removal_ok else "missed"),
        ("drc", "clean" if faults == 0 else "faults"),
        ("routing", "complete" if unrouted == 0 else "unrouted nets"),
        ("constraints", "complete" if unconstrained == 0 else "unconstrained ports or endpoints"),
    ]
    for key, value in rows:
        print(f"{key:18s} {value}")
    return 0 if setup_ok and hold_ok and recovery_ok and removal_ok and faults == 0 and unrouted == 0 and unconstrained == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
