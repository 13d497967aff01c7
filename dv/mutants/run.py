#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
"""Each row of mutants.tsv is a deliberate test bug. It is applied to a copy of
the repository, never to the product, and the row's test is run there. A row is
killed when that test fails. A copy that does not build, or a run that hits
the wall-clock limit, is reported as such and never counts as a kill.

With --find, rows without a test are run against every test of their unit's
suites and the first test that kills them is printed."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import tempfile
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import report  # noqa: E402

TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"


def read_table():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line]


def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_test(copy, suite, test, timeout):
    build = copy / "build"
    env = dict(os.environ)
    # A test column of a suite alone runs the whole suite
    if test:
        env["COCOTB_TEST_FILTER"] = rf"(^|\.){test}$"
    try:
        subprocess.run(["make", "-s", f"BUILD={build}", f"{build}/sim/{suite}/results.xml"],
                       cwd=copy, env=env, capture_output=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    results = build / "sim" / suite / "results.xml"
    if not results.exists():
        log = build / "sim" / suite / "sim.log"
        started = log.exists() and "cocotb.regression" in log.read_text(errors="replace")
        return "timeout" if started else "no-build"
    cases = list(ET.parse(results).getroot().iter("testcase"))
    if not cases:
        return "no-test"
    return "killed" if report.failed_tests(results) else "survived"


def unit_suites(unit):
    """Suites whose file list names the unit's RTL folder."""
    suites = []
    for files in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        if f"rtl/{unit}/" in files.read_text():
            suites.append(files.parent.name)
    return suites


def first_failure(copy, suite):
    failed = report.failed_tests(copy / "build" / "sim" / suite / "results.xml")
    return f"{suite}.{failed[0]}" if failed else None


def one(row, timeout, find):
    with tempfile.TemporaryDirectory(prefix="dld-mutant-") as tmp:
        copy = pathlib.Path(tmp) / "repo"
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        if not apply(row, copy):
            return row["id"], "line-gone", row["test"]
        if find:
            verdict = "no-suite"
            for suite in unit_suites(row["unit"]):
                verdict = run_test(copy, suite, "", timeout)
                if verdict == "killed":
                    return row["id"], verdict, first_failure(copy, suite)
            return row["id"], verdict, "-"
        suite, _, test = row["test"].partition(".")
        return row["id"], run_test(copy, suite, test, timeout), row["test"]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--units", nargs="*", help="run only the rows of these units")
    ap.add_argument("--ids", nargs="*", help="run only these rows")
    ap.add_argument("--jobs", type=int, default=os.cpu_count())
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--find", action="store_true",
                    help="run the unit's whole suites and name the first killing test")
    args = ap.parse_args()

    rows = [r for r in read_table() if not args.units or r["unit"] in args.units]
    rows = [r for r in rows if not args.ids or r["id"] in args.ids]
    if not rows:
        print("no mutant rows selected")
        return 1
    if not args.find:
        # A row that no test has killed yet is open and listed in the known
        # issues; it is named here and not run.
        for row in rows:
            if row["test"] == "-":
                print(f"{row['id']} open, no catching test yet")
        rows = [r for r in rows if r["test"] != "-"]

    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for ident, verdict, test in pool.map(lambda r: one(r, args.timeout, args.find), rows):
            print(f"{ident} {verdict} {test}")
            if verdict == "killed":
                killed += 1
            else:
                failed += 1
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
