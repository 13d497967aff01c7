#!/usr/bin/env python3
# ============================================================================
# report.py : merge coverage data, report lines, branches and cover points
# ============================================================================
"""Merges the coverage data of the named suites with verilator_coverage,
counts the line and branch points of the RTL under rtl/, takes out the points
of exclusions.tsv, and lists every cover point of cover_points.tsv with the
suites that hit it. The cover points are taken from the covergroups of the
coverage data and from the count files that the top-level streams write
(--counts). It fails when a suite left no data or no count file, when a count
file names a point that the test plan does not hold, when a test named for a
suite by --tests is missing from its results, when either figure is below its
target, when an exclusion matches no point, or when a cover point was not hit
and is not listed as open in cover_points.tsv."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TARGET = 90.0

# Decision arms among the line points
ARMS = {"if", "else", "elsif", "case"}


def read_points(path):
    """Points of a coverage file, summed over instances."""
    points = collections.Counter()
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
               fields.get("t", ""), fields.get("o", ""), fields.get("h", ""))
        points[key] += int(count)
    return points


def rtl_file(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return None
    return str(path) if path.parts and path.parts[0] == "rtl" else None


def build_files():
    """RTL files named by the file lists of both builds."""
    files = set()

    def read_list(path):
        for line in (ROOT / path).read_text().splitlines():
            line = line.strip()
            if line.startswith("-f "):
                read_list(line[3:].strip())
            elif line.endswith(".sv") and line.startswith("rtl/"):
                files.add(line)

    read_list("rtl/dld_large.f")
    read_list("rtl/dld_small.f")
    return files


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:]]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", required=True)
    ap.add_argument("--tests", action="append", default=[], metavar="SUITE=TEST,...")
    ap.add_argument("--counts", action="append", default=[], metavar="SUITE=FILE",
                    help="cover point counts written by a top-level stream")
    ap.add_argument("suites", nargs="+")
    args = ap.parse_args()
    build = pathlib.Path(args.build)
    failures = []

    # Named tests of the suites that run a list
    for item in args.tests:
        suite, _, names = item.partition("=")
        results = build / "sim" / suite / "results.xml"
        ran = set()
        if results.exists():
            ran = {case.get("name") for case in ElementTree.parse(results).getroot().iter("testcase")}
        for name in names.split(","):
            if name not in ran:
                failures.append(f"test {suite}.{name} did not run")

    # Merge
    files = []
    suites_with_data = []
    for suite in args.suites:
        data = build / "sim" / suite / "coverage.dat"
        if data.exists() and data.stat().st_size:
            files.append(str(data))
            suites_with_data.append(suite)
        else:
            failures.append(f"suite {suite} left no coverage data")
    if not files:
        print("coverage: no data")
        return 1
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *files], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, capture_output=True)
    points = read_points(merged)

    # Line and branch points of the RTL, per source location
    lines = collections.Counter()
    kinds = {}
    for (name, line, column, kind, comment, _), count in points.items():
        path = rtl_file(name)
        if path is None or kind not in ("line", "branch"):
            continue
        key = (path, line, column, comment)
        lines[key] += count
        kinds[key] = "branch" if kind == "branch" or comment in ARMS else "line"

    # Every RTL file of both builds with procedural code must have points,
    # or the suites never built it and the figures would leave it out
    # A package has points only where a function runs in simulation, so only
    # modules are checked. Whole-file exclusions (lines "-") are not.
    exclusions = read_table(HERE / "exclusions.tsv")
    whole = {row["file"] for row in exclusions if row["lines"] == "-"}
    unmeasured = []
    lines_files = {key[0] for key in lines}
    for name in sorted(build_files() - whole):
        text = (ROOT / name).read_text()
        has_code = (re.search(r"^\s*module\b", text, re.MULTILINE) and
                    re.search(r"\b(always(_ff|_comb|_latch)?|function)\b", text))
        if has_code and name not in lines_files:
            unmeasured.append(name)
    for name in unmeasured:
        failures.append(f"{name} has procedural code and no points in the data")

    # Exclusions by file and line range
    excluded = set()
    for row in exclusions:
        if row["lines"] == "-":
            continue
        first, _, last = row["lines"].partition("-")
        span = range(int(first), int(last or first) + 1)
        hits = {key for key in lines if key[0] == row["file"] and key[1] in span}
        if not hits:
            failures.append(f"exclusion {row['file']}:{row['lines']} matches no point")
        excluded |= hits

    # Figures
    measured = {key[0] for key in lines}
    report = [f"coverage over {len(measured)} RTL files with points, "
              f"{len(unmeasured)} files with code and no points"]
    for label, wanted in (("line", {"line", "branch"}), ("branch", {"branch"})):
        keys = [k for k in lines if kinds[k] in wanted and k not in excluded]
        hit = sum(1 for k in keys if lines[k])
        percent = 100.0 * hit / len(keys) if keys else 0.0
        report.append(f"coverage {label:<7} {hit:6d} of {len(keys):6d} points  {percent:5.1f}%"
                      f"  (target {TARGET:.0f}%)")
        if percent < TARGET:
            failures.append(f"{label} coverage {percent:.1f}% is below {TARGET:.0f}%")

    # Per file, the least covered first
    per_file = collections.defaultdict(lambda: [0, 0])
    for key, count in lines.items():
        if key not in excluded:
            per_file[key[0]][0] += bool(count)
            per_file[key[0]][1] += 1
    table = sorted(per_file.items(), key=lambda item: item[1][0] / item[1][1])
    with open(build / "files.txt", "w") as out:
        for path, (hit, total) in table:
            out.write(f"{100.0 * hit / total:5.1f}%  {hit:5d}/{total:<5d}  {path}\n")
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    for key, count in lines.items():
        if key in excluded:
            continue
        unit = per_unit[pathlib.Path(key[0]).parts[1]]
        unit[0] += bool(count)
        unit[1] += 1
        if kinds[key] == "branch":
            unit[2] += bool(count)
            unit[3] += 1
    with open(build / "units.txt", "w") as out:
        out.write(f"{'unit':<10} {'line':>13} {'':>6} {'branch':>13}\n")
        for unit, (hit, total, arm_hit, arms) in sorted(per_unit.items()):
            out.write(f"{unit:<10} {hit:5d}/{total:<5d} {100.0 * hit / total:5.1f}%"
                      f" {arm_hit:5d}/{arms:<5d} {100.0 * arm_hit / max(arms, 1):5.1f}%\n")
    with open(build / "missed.txt", "w") as out:
        for key in sorted(k for k in lines if not lines[k] and k not in excluded):
            out.write(f"{key[0]}:{key[1]}  {kinds[key]}  {key[3]}\n")

    # Cover points of the test plan: covergroup bins, named by covergroup,
    # coverpoint and bin, with the suites that hit each
    hits = collections.defaultdict(set)
    for suite, data in zip(suites_with_data, files):
        for (name, line, column, kind, comment, hier), count in read_points(pathlib.Path(data)).items():
            if kind == "covergroup" and count:
                hits[hier].add(suite)
    bins = {key[5] for key in points if key[3] == "covergroup"}
    plan = read_table(HERE / "cover_points.tsv")
    planned = {row["point"] for row in plan}
    counted = []
    for item in args.counts:
        suite, _, name = item.partition("=")
        path = pathlib.Path(name)
        if not path.exists():
            failures.append(f"suite {suite} left no cover point counts")
            continue
        rows = path.read_text().splitlines()
        if not rows or rows[0] != "point\tcount":
            failures.append(f"cover point counts of {suite} have no header")
            continue
        counted.append(suite)
        for row in rows[1:]:
            point, _, count = row.partition("\t")
            if point not in planned or not count.isdigit():
                failures.append(f"cover point counts of {suite}: line {row!r} not understood")
                continue
            bins.add(point)
            if int(count):
                hits[point].add(suite)
    if args.counts:
        report.append(f"cover point counts of {len(counted)} of {len(args.counts)} top-level suites")
    with open(build / "cover_points.txt", "w") as out:
        for row in plan:
            point = row["point"]
            matches = [h for h in bins if h == point or h.startswith(point + ".")]
            suites = sorted(set().union(*(hits[h] for h in matches))) if matches else []
            if not matches:
                state = "not built"
                failures.append(f"cover point {point} is in no suite's data")
            elif suites:
                state = "hit"
            elif row["open"] != "-":
                state = "open"
            else:
                state = "missed"
                failures.append(f"cover point {point} was not hit")
            report.append(f"cover {point:<40} {state:<9} {' '.join(suites)}")
            out.write(f"{point}\t{state}\t{' '.join(suites)}\n")

    print("\n".join(report))
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    print(f"coverage: {'FAIL' if failures else 'PASS'}, per-file figures in {build / 'files.txt'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
