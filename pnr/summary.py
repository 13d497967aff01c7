#!/usr/bin/env python3
# ============================================================================
# summary.py : table of the routed units and their checks
# ============================================================================

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
KEYS = (
    ["cells", "cell_area", "macros", "macro_area", "core_area", "utilization",
     "nets", "unrouted_nets", "drc_violations"]
    + [f"{check}_{kind}_{corner}" for corner in CORNERS
       for check in ("setup", "hold") for kind in ("wns", "tns")]
)
COLUMNS = (
    ("unit", 9), ("cells", 8), ("area", 9), ("macros", 7), ("util", 6),
    ("setup WC", 14), ("hold WC", 12), ("setup BC", 14), ("hold BC", 12),
    ("unrouted", 9), ("DRC", 5), ("run s", 7), ("peak GB", 8),
    ("eq", 6), ("golden x", 10), ("eq s", 6), ("eq GB", 6), ("result", 0),
)


def read_figures(path, keys=KEYS):
    """Name and value of each line of a figures file, which must give every
    one of keys."""
    figures = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != 2:
                raise ValueError(f"{path}:{number}: unparsed line {line.strip()!r}")
            figures[words[0]] = float(words[1])
    missing = [key for key in keys if key not in figures]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return figures


def write_summary(out, text, failed, message):
    """Writes the table to out, or, when a check failed, to its .failed twin
    with out removed, and returns the exit code."""
    if failed:
        failed_out = os.path.splitext(out)[0] + ".failed"
        if os.path.exists(out):
            os.remove(out)
        out = failed_out
    with open(out, "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    if failed:
        print(f"{message}, table left in {out}")
        return 1
    return 0


def partial_figures(folder, unit):
    """Router violations and global-route slack of a run without a final report."""
    notes = []
    reports = os.path.join(folder, "reports", "asap7", unit, "base")
    drc_path = os.path.join(reports, "5_route_drc.rpt")
    route_log = os.path.join(folder, "logs", "asap7", unit, "base", "5_2_route.log")
    if os.path.exists(route_log) and os.path.exists(drc_path):
        with open(drc_path) as handle:
            count = len(re.findall(r"^\s*violation type:", handle.read(), re.M))
        notes.append(f"router left {count} violations")
    route_path = os.path.join(reports, "5_global_route.rpt")
    if os.path.exists(route_path):
        with open(route_path) as handle:
            match = re.search(r"^worst slack max (-?[0-9.]+)", handle.read(), re.M)
        if match:
            notes.append(f"setup WNS {float(match.group(1)):.1f} ps after global route")
    return notes


def read_number(path):
    with open(path) as handle:
        return int(handle.read().strip())


def read_gigabytes(path):
    """Peak memory in GB from the last line of a file of kilobytes, after the
    line that time adds for a nonzero exit, or '-' where it is missing."""
    try:
        with open(path) as handle:
            lines = handle.read().split()
        return f"{int(lines[-1]) / 1e6:.1f}"
    except (OSError, ValueError, IndexError):
        return "-"


def read_proof(folder):
    """Result, run time and peak memory of one unit's equivalence proof."""
    try:
        with open(os.path.join(folder, "status")) as handle:
            status = handle.read().strip()
    except OSError:
        return "-", "-", "-", "-", "no proof run"
    try:
        with open(os.path.join(folder, "golden_x")) as handle:
            golden_x = handle.read().strip()
    except OSError:
        golden_x = "-"
    runtime = "-"
    try:
        runtime = str(read_number(os.path.join(folder, "runtime")))
    except (OSError, ValueError):
        pass
    peak = read_gigabytes(os.path.join(folder, "peak_kb"))
    if status == "0":
        return "pass", golden_x, runtime, peak, None
    if status == "none":
        return "none", golden_x, runtime, peak, "no routed netlist to prove"
    return status, golden_x, runtime, peak, f"proof exit {status}"


def verdict(figures):
    faults = []
    if figures["unrouted_nets"] != 0:
        faults.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["drc_violations"] != 0:
        faults.append(f"{figures['drc_violations']:.0f} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{check}_wns_{corner}"]
            if slack < 0:
                faults.append(f"{check} {corner} {slack:.1f} ps")
    return faults


def row(values):
    return "  ".join(f"{value:<{width}}" if width else str(value)
                     for value, (_, width) in zip(values, COLUMNS)).rstrip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--run", nargs="+", required=True)
    parser.add_argument("--eq-build",
                        help="folder of the equivalence proofs, whose results join the table")
    args = parser.parse_args()

    lines = [row([name for name, _ in COLUMNS])]
    failed = False
    for unit in args.units:
        if unit not in args.run:
            failed = True
            lines.append(row([unit] + ["-"] * 16 + ["FAIL: not run"]))
            continue
        folder = os.path.join(args.build, unit)
        proof = ["-", "-", "-", "-"]
        faults = []
        if args.eq_build:
            *proof, fault = read_proof(os.path.join(args.eq_build, unit))
            if fault:
                faults.append(fault)
        else:
            faults.append("no proof run")
        runtime = "-"
        peak = read_gigabytes(os.path.join(folder, "peak_kb"))
        try:
            status = read_number(os.path.join(folder, "status"))
            runtime = read_number(os.path.join(folder, "runtime"))
            if status != 0:
                raise ValueError(f"flow exit {status}")
            figures = read_figures(os.path.join(
                folder, "reports", "asap7", unit, "base", "figures.txt"))
        except (OSError, ValueError) as error:
            failed = True
            notes = "; ".join([str(error)] + partial_figures(folder, unit) + faults)
            lines.append(row([unit] + ["-"] * 10 + [str(runtime), peak] + proof
                             + [f"FAIL: {notes}"]))
            continue

        faults = verdict(figures) + faults
        failed |= bool(faults)
        timing = [
            f"{figures[f'{check}_wns_{corner}']:.1f}/{figures[f'{check}_tns_{corner}']:.0f}"
            for corner in CORNERS for check in ("setup", "hold")
        ]
        lines.append(row(
            [unit, f"{figures['cells']:.0f}", f"{figures['cell_area']:.0f}",
             f"{figures['macros']:.0f}", f"{figures['utilization']:.3f}"]
            + timing
            + [f"{figures['unrouted_nets']:.0f}", f"{figures['drc_violations']:.0f}",
               str(runtime), peak] + proof
            + ["FAIL: " + ", ".join(faults) if faults else "pass"]))

    text = "\n".join(lines) + "\n"
    return write_summary(args.out, text, failed, "layout or proof checks failed")


if __name__ == "__main__":
    sys.exit(main())
