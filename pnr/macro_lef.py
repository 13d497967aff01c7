#!/usr/bin/env python3
# ============================================================================
# macro_lef.py : register-file LEF views with the M4 obstruction widened
# ============================================================================

import argparse
import pathlib
import re
import sys

SIZE_RE = re.compile(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)\s*;", re.M)
OBS_RE = re.compile(r"(^\s*OBS\b.*?^\s*END\b)", re.M | re.S)
M4_RECT_RE = re.compile(r"(LAYER\s+M4\s*;\s*RECT\s+)([0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+)(\s*;)")


def widen(text, name):
    size = SIZE_RE.search(text)
    obs = OBS_RE.search(text)
    if not size or not obs:
        sys.exit(f"{name}: no SIZE or OBS statement")
    width, height = size.groups()
    block, count = M4_RECT_RE.subn(rf"\g<1>0 0 {width} {height}\g<3>", obs.group(1))
    if count != 1:
        sys.exit(f"{name}: {count} M4 obstructions, one expected")
    return text[:obs.start()] + block + text[obs.end():]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lef-dir", required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("macros", nargs="+")
    args = parser.parse_args()

    out_dir = pathlib.Path(args.out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    for name in args.macros:
        source = pathlib.Path(args.lef_dir) / f"{name}.lef"
        (out_dir / f"{name}.lef").write_text(widen(source.read_text(), name))
        print(f"{name}: M4 obstruction over the whole macro")


if __name__ == "__main__":
    main()
