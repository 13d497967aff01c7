#!/usr/bin/env python3
# ============================================================================
# top_summary.py : slacks of dld_top from the routed units
# ============================================================================

import argparse
import os
import re
import sys

from summary import read_figures, write_summary

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
KEYS = [f"{check}_{kind}_{corner}" for corner in CORNERS
        for check in CHECKS for kind in ("wns", "tns")]
END_LINE = re.compile(r"^(\S+) \([^)]*\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \((?:VIOLATED|MET)\)$")


def read_boundary(path):
    """Endpoints and slacks of the end-format part of a boundary report."""
    rows = []
    with open(path) as handle:
        for line in handle:
            match = END_LINE.match(line.strip())
            if match:
                rows.append((match.group(1), float(match.group(4))))
    if not rows:
        raise ValueError(f"{path}: no endpoint found")
    return sorted(rows, key=lambda row: row[1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    lines = []
    faults = []
    try:
        figures = {}
        for corner in CORNERS:
            figures.update(read_figures(
                os.path.join(args.dir, f"figures_{corner}.txt"),
                [key for key in KEYS if key.endswith(f"_{corner}")]))
        lines.append(f"{'corner':<8}{'setup WNS':>12}{'setup TNS':>12}{'hold WNS':>12}{'hold TNS':>12}")
        for corner in CORNERS:
            lines.append(f"{corner:<8}" + "".join(
                f"{figures[f'{check}_{kind}_{corner}']:>12.1f}"
                for check in CHECKS for kind in ("wns", "tns")))
            for check in CHECKS:
                slack = figures[f"{check}_wns_{corner}"]
                if slack < 0:
                    faults.append(f"{check} {corner} {slack:.1f} ps")
        lines.append("")
        lines.append("Worst paths that cross a unit boundary (endpoint, slack in ps)")
        for corner in CORNERS:
            for check in CHECKS:
                rows = read_boundary(os.path.join(args.dir, f"boundary_{check}_{corner}.rpt"))
                lines.append(f"{check} {corner}")
                lines.extend(f"  {slack:9.1f}  {endpoint}" for endpoint, slack in rows[:5])
    except (OSError, ValueError) as error:
        faults.append(str(error))

    lines.append("FAIL: " + ", ".join(faults) if faults else "pass")
    text = "\n".join(lines) + "\n"
    return write_summary(args.out, text, bool(faults), "timing of dld_top failed")


if __name__ == "__main__":
    sys.exit(main())
