#!/usr/bin/env python3
"""Read the results of every listed test and judge the run.

  check_results.py [--build DIR] [--long | ID..]

For each test id (default: every row of dv/units/tests.list and
dv/top/tests.list that make test runs, with --long the rows marked long,
which only make test-long runs) it reads DIR/tests/<id>/results.xml (DIR defaults to
PXT_BUILD, else build/) and prints one line per testcase:

  PASS  <id>::<testcase>
  FAIL  <id>::<testcase>  <message>
  SKIP  <id>::<testcase>
  XFAIL <id>::<testcase>  known issue, counted as skipped
  XPASS <id>::<testcase>  known issue passed: remove its row

then a closing line "N passed, N failed, N skipped". A missing or
unparsable results file counts as one failure of <id>::results. It exits
1 on any failure or when no testcase ran at all, else 0.

Run without ids or --long, it also fails each test module dv/units/**/test_*.py or
dv/top/**/test_*.py that no row runs (<path>::unlisted), so that no test is
forgotten.

Known failures are the rows of the table in doc/known_issues.rst: its first
column is a test id, either a whole row id of a tests.list or
<id>::<testcase> for one testcase (or <path>::unlisted).
"""

import os
import re
import sys
import xml.etree.ElementTree as ET

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "tools"))


def known_issues(path):
    """First column of each row of the list-table in known_issues.rst."""
    ids = set()
    if not os.path.isfile(path):
        return ids
    in_table = False
    first_row = True
    with open(path, encoding="utf-8") as fh:
        for line in fh:
            if line.startswith(".. list-table::"):
                in_table = True
                first_row = True
                continue
            if not in_table:
                continue
            m = re.match(r"^\s+\*\s+-\s+(.*\S)\s*$", line)
            if m:
                if first_row:  # header row
                    first_row = False
                    continue
                ids.add(m.group(1).strip("`"))
            elif line.strip() and not line.startswith(" "):
                in_table = False
    return ids


# Runs that are not cocotb rows: the reference model's own checks under pytest
PYTEST_IDS = ["model"]


def list_rows():
    import run_test  # noqa: E402  (tools/run_test.py)
    return run_test.read_rows()


def unlisted(rows):
    """Test modules (test_*.py) under dv/units/ and dv/top/ that no row runs."""
    listed = {os.path.normpath(os.path.join(r["dir"], r["module"] + ".py")) for r in rows}
    found = []
    for top in ("dv/units", "dv/top"):
        for dirpath, dirnames, filenames in os.walk(os.path.join(ROOT, top)):
            dirnames[:] = [d for d in dirnames if d != "__pycache__"]
            for name in filenames:
                if name.startswith("test_") and name.endswith(".py"):
                    rel = os.path.relpath(os.path.join(dirpath, name), ROOT)
                    if os.path.normpath(rel) not in listed:
                        found.append(rel)
    return sorted(found)


def main(argv):
    build = os.path.abspath(os.environ.get("PXT_BUILD", os.path.join(ROOT, "build")))
    args = argv[1:]
    if len(args) >= 2 and args[0] == "--build":
        build = os.path.abspath(args[1])
        args = args[2:]
    long_rows = args == ["--long"]
    if long_rows:
        args = []
    rows = [] if args else list_rows()
    if long_rows:
        ids = [r["id"] for r in rows if "long" in r["extra"]]
    else:
        ids = args or [r["id"] for r in rows if "long" not in r["extra"]] + PYTEST_IDS
    known = known_issues(os.path.join(ROOT, "doc", "known_issues.rst"))
    passed = failed = skipped = 0
    for tid in ids:
        path = os.path.join(build, "tests", tid, "results.xml")
        cases = []
        try:
            root = ET.parse(path).getroot()
            for case in root.iter("testcase"):
                name = f"{tid}::{case.get('name')}"
                fail = case.find("failure")
                if fail is None:
                    fail = case.find("error")
                if fail is not None:
                    msg = (fail.get("message") or "").splitlines()
                    cases.append(("FAIL", name, msg[0] if msg else ""))
                elif case.find("skipped") is not None:
                    cases.append(("SKIP", name, ""))
                else:
                    cases.append(("PASS", name, ""))
            if not cases:
                cases.append(("FAIL", f"{tid}::results", "no testcase in results.xml"))
        except FileNotFoundError:
            cases.append(("FAIL", f"{tid}::results", f"missing {os.path.relpath(path, ROOT)}"))
        except ET.ParseError as exc:
            cases.append(("FAIL", f"{tid}::results", f"unparsable results.xml: {exc}"))
        module_known = tid in known
        for status, name, msg in cases:
            if status == "FAIL" and (module_known or name in known):
                status, msg = "XFAIL", "known issue, counted as skipped"
            elif status == "PASS" and name in known:
                status, msg = "XPASS", "known issue passed: remove its row"
            print(f"{status:5} {name}  {msg}".rstrip())
            if status in ("PASS", "XPASS"):
                passed += 1
            elif status == "FAIL":
                failed += 1
            else:
                skipped += 1
        if module_known and not any(c[0] == "FAIL" for c in cases):
            print(f"XPASS {tid}  known issue passed: remove its row")
    if not args and not long_rows:
        for rel in unlisted(rows):
            name = f"{rel}::unlisted"
            if name in known:
                print(f"XFAIL {name}  known issue, counted as skipped")
                skipped += 1
            else:
                print(f"FAIL  {name}  no row of a tests.list runs this test module")
                failed += 1
    if passed + failed == 0:
        print("no test ran", file=sys.stderr)
    print(f"{passed} passed, {failed} failed, {skipped} skipped")
    return 1 if failed or passed + failed == 0 else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
