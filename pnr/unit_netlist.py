#!/usr/bin/env python3
# ============================================================================
# unit_netlist.py : modules of one unit cut from a netlist
# ============================================================================

import argparse
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|\w+)", re.M)
INSTANCE_RE = re.compile(r"^\s*(\\\S+|\w+)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|\w+)\s*\(", re.M)


def split_modules(text):
    modules = {}
    starts = [m for m in MODULE_RE.finditer(text)]
    for match in starts:
        end = text.find("endmodule", match.start())
        if end < 0:
            sys.exit(f"module {match.group(1)} has no endmodule")
        modules[match.group(1)] = text[match.start():end + len("endmodule")]
    return modules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--replace", nargs="*", default=[],
                        help="netlists whose modules take the place of those of the same name")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        modules = split_modules(handle.read())

    # Routed units put back into the whole design
    for path in args.replace:
        with open(path) as handle:
            for name, text in split_modules(handle.read()).items():
                if name not in modules:
                    sys.exit(f"{name} of {path} is not a module of {args.netlist}")
                modules[name] = text
                print(f"{name} taken from {path}")
    if args.top not in modules:
        sys.exit(f"{args.top} is not a module of {args.netlist}")

    # Modules below the unit top, deepest first
    order = []
    pending = [args.top]
    while pending:
        name = pending.pop()
        if name in order:
            continue
        order.append(name)
        for match in INSTANCE_RE.finditer(modules[name]):
            child = match.group(1)
            if child in modules and child not in order:
                pending.append(child)

    with open(args.out, "w") as handle:
        for name in reversed(order):
            handle.write(modules[name] + "\n\n")
    print(f"{args.top}: {len(order)} modules")


if __name__ == "__main__":
    main()
