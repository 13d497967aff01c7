#!/usr/bin/env python3
# ============================================================================
# report.py : summary of cocotb results over all suites
# ============================================================================
"""Reads each suite's results.xml and prints one line per failure and a
closing 'N passed, N failed' line. A suite without results is a failure.
Tests listed in the known-failures file are reported but do not fail the run;
a listed test that passes is reported so that its entry can be removed.

The simulator reports a failed assertion or $error only in its log, and the
cocotb result of that test can still be a pass, so every line of sim.log that
starts with "ERROR:" (interpreted) or "%Error" (compiled, after an optional
time in brackets) fails the test that was running when it was printed."""

import argparse
import pathlib
import re
import sys
import xml.etree.ElementTree as ET


def load_known(path):
    known = {}
    p = pathlib.Path(path)
    if not p.exists():
        return known
    for line in p.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


RUNNING = re.compile(r"\bcocotb\.regression\s+running\s+\S+?\.(\w+)\s+\(")
# Error lines of the interpreted mode, and of compiled images after their time
ERROR_LINE = re.compile(r"^(ERROR:|(\[\d+\] )?%Error)")


def log_errors(log):
    """Names of tests during which the simulator printed an error line."""
    failed = {}
    if not log.exists():
        return failed
    current = "(before the first test)"
    for line in log.read_text(errors="replace").splitlines():
        match = RUNNING.search(line)
        if match:
            current = match.group(1)
        elif ERROR_LINE.match(line):
            failed.setdefault(current, line.strip())
    return failed


def case_failed(case):
    return case.find("failure") is not None or case.find("error") is not None


def failed_tests(results):
    """Names of the tests of one suite that failed, by result or by log."""
    errors = log_errors(results.parent / "sim.log")
    cases = list(ET.parse(results).getroot().iter("testcase"))
    names = [case.get("name") for case in cases]
    failed = [case.get("name") for case in cases if case_failed(case) or case.get("name") in errors]
    return failed + [name for name in errors if name not in names]


UNIT_NS = {"fs": 1e-6, "ps": 1e-3, "ns": 1.0, "us": 1e3, "ms": 1e6, "s": 1e9}


def sim_time_ns(case):
    props = {p.get("name"): p.get("value") for p in case.iter("property")}
    if "sim_time_duration" not in props:
        raise SystemExit(f"{case.get('name')}: results hold no simulated time")
    return float(props["sim_time_duration"]) * UNIT_NS[props.get("sim_time_unit", "ns")]


def step_times(path):
    """Wall, user and system seconds summed over the lines of a time file,
    or None when the file is missing or holds no figure."""
    if not path.exists():
        return None
    total = [0.0, 0.0, 0.0]
    found = False
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3:
            continue
        try:
            figures = [float(f) for f in fields]
        except ValueError:
            continue
        total = [a + b for a, b in zip(total, figures)]
        found = True
    return total if found else None


def image_form(build, image):
    """Program form of a compiled image, from its build log."""
    log = pathlib.Path(build) / "image" / image / "build.log"
    if not log.exists():
        return "no log"
    return "slower" if "stepped down" in log.read_text(errors="replace") else "fast"


def speed(build, suites):
    """One row per suite: tests, simulated core cycles, wall and CPU seconds
    of the run and the simulator form, then one row per compiled image with
    the CPU seconds of its build, and the totals. A suite entry is
    NAME=PERIOD_PS or NAME=PERIOD_PS:IMAGE. A missing results or time file
    fails the table."""
    rule = f"{'=' * 22}  {'=' * 5}  {'=' * 12}  {'=' * 7}  {'=' * 7}  {'=' * 16}"
    print(rule)
    print(f"{'Suite':<22}  {'Tests':>5}  {'Cycles':>12}  {'Wall s':>7}  {'CPU s':>7}  Form")
    print(rule)
    missing = 0
    images = {}
    total_cpu = 0.0
    for entry in suites:
        suite, _, rest = entry.partition("=")
        period, _, image = rest.partition(":")
        folder = pathlib.Path(build) / suite
        res = folder / "results.xml"
        times = step_times(folder / "time.txt")
        if not res.exists() or times is None:
            print(f"{suite:<22}  no {'results' if not res.exists() else 'time file'}")
            missing += 1
            continue
        cases = list(ET.parse(res).getroot().iter("testcase"))
        cycles = sum(sim_time_ns(case) for case in cases) * 1000 / float(period)
        cpu = times[1] + times[2]
        total_cpu += cpu
        if image:
            images.setdefault(image, image_form(build, image))
            form = f"compiled, {images[image]}"
        else:
            form = "interpreted"
        print(f"{suite:<22}  {len(cases):>5}  {cycles:>12,.0f}  {times[0]:>7.0f}  {cpu:>7.0f}  {form}")
    for image in sorted(images):
        times = step_times(pathlib.Path(build) / "image" / image / "time.txt")
        if times is None:
            print(f"{'image ' + image:<22}  no time file")
            missing += 1
            continue
        total_cpu += times[1] + times[2]
        print(f"{'image ' + image:<22}  {'':>5}  {'':>12}  {times[0]:>7.0f}  {times[1] + times[2]:>7.0f}  build")
    print(rule)
    print(f"CPU seconds in all: {total_cpu:,.0f}")
    return 1 if missing else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", required=True)
    ap.add_argument("--known")
    ap.add_argument("--speed", action="store_true",
                    help="print the cycles and CPU time of each suite instead")
    ap.add_argument("suites", nargs="+")
    args = ap.parse_args()
    if args.speed:
        return speed(args.build, args.suites)
    if not args.known:
        ap.error("--known is required")

    known = load_known(args.known)
    passed = failed = known_failed = 0
    problems = []

    for suite in args.suites:
        res = pathlib.Path(args.build) / suite / "results.xml"
        if not res.exists():
            failed += 1
            problems.append(f"FAIL {suite}: no results (simulator did not run to the end)")
            continue
        cases = list(ET.parse(res).getroot().iter("testcase"))
        if not cases:
            failed += 1
            problems.append(f"FAIL {suite}: results hold no test")
            continue
        errors = log_errors(res.parent / "sim.log")
        names = {case.get("name") for case in cases}
        for test, line in errors.items():
            if test not in names:
                failed += 1
                problems.append(f"FAIL {suite}: simulator error outside a test: {line}")
        for case in cases:
            name = f"{suite}.{case.get('name')}"
            bad = case_failed(case)
            if case.get("name") in errors:
                bad = True
                problems.append(f"ERROR {name}: {errors[case.get('name')]}")
            skipped = case.find("skipped") is not None
            if skipped:
                failed += 1
                problems.append(f"FAIL {name}: skipped")
            elif bad and name in known:
                known_failed += 1
                problems.append(f"KNOWN {name}: {known[name]}")
            elif bad:
                failed += 1
                problems.append(f"FAIL {name}")
            else:
                passed += 1
                if name in known:
                    problems.append(f"NOTE {name} passes but is listed as a known failure")

    for line in problems:
        print(line)
    if known_failed:
        print(f"{known_failed} known failures, listed in {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
