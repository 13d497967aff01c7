#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults for the mutant table
# ============================================================================
"""Draws mutant sites from the RTL of the named units with shuf and appends
them to mutants.tsv. Half of the rows come from control lines (state, valid,
ready, enables, counters and pointers), half from datapath lines. Each row's
fault is the first operator of a fixed list, in a seeded order, that applies
to its line. Rows already in the table are kept: later draws only add rows."""

import argparse
import pathlib
import random
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("add-to-sub", r"(?<=\w|\)|\]) \+ (?=[\w(])", " - "),
    ("sub-to-add", r"(?<=\w|\)|\]) - (?=[\w(])", " + "),
    ("lt-to-ge", r"(?<=\w|\)|\]) < (?=[\w(])", " >= "),
    ("gt-to-le", r"(?<=\w|\)|\]) > (?=[\w(])", " <= "),
    ("ge-to-gt", r"(?<=\w|\)|\]) >= (?=[\w(])", " > "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("fill-to-ones", r"'0\b", "'1"),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|enable|_en\b|\ben\b|count|cnt|done|start|last|busy|"
    r"ptr|full|empty|grant|req|pend|stall|idle|flag|lock|abort|rst_n|step|"
    r"client|evt|event|restart|retry|timeout|sync_|credit|_busy|open_|first")

SKIP = re.compile(r"^\s*(//|localparam|parameter|import|input|output|typedef|"
                  r"module|endmodule|`|\*)")


def candidates(units):
    rows = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            rel = path.relative_to(ROOT).as_posix()
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//")[0]
                if not code.strip() or SKIP.match(text):
                    continue
                if not any(re.search(op[1], code) for op in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "datapath"
                rows.append((unit, rel, number, kind, text))
    return rows


def shuf(lines, count, seed):
    with tempfile.NamedTemporaryFile("wb") as source:
        source.write((f"dld-mutants-{seed}\n" * 4096).encode())
        source.flush()
        out = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(lines) + "\n", capture_output=True, text=True,
            check=True)
    return out.stdout.splitlines()


def mutate(text, rng):
    code, sep, comment = text.partition("//")
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, repl in order:
        if re.search(pattern, code):
            return name, re.sub(pattern, repl, code, count=1) + sep + comment
    raise ValueError(text)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--count", type=int, default=30)
    ap.add_argument("--seed", default="1")
    ap.add_argument("units", nargs="+")
    args = ap.parse_args()

    existing = []
    if TABLE.exists():
        existing = TABLE.read_text().splitlines()[1:]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing}

    pool = [c for c in candidates(args.units) if (c[1], str(c[2])) not in taken]
    keys = {f"{c[1]}:{c[2]}": c for c in pool}
    rows = []
    for kind in ("control", "datapath"):
        lines = [k for k, c in keys.items() if c[3] == kind]
        rows += [keys[k] for k in shuf(lines, args.count // 2, f"{args.seed}-{kind}")]

    rng = random.Random(args.seed)
    next_id = max((int(r.split("\t")[0][1:]) for r in existing), default=0) + 1
    with TABLE.open("a" if existing else "w") as table:
        if not existing:
            table.write(HEADER)
        for unit, rel, number, kind, text in rows:
            _, new = mutate(text, rng)
            table.write(f"M{next_id:02d}\t{unit}\t{rel}\t{number}\t{kind}\t"
                        f"{text.strip()}\t{new.strip()}\t-\n")
            next_id += 1


if __name__ == "__main__":
    main()
