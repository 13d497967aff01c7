#!/usr/bin/env python3
# ============================================================================
# check.py : run the Murphi models and their planted faults
# ============================================================================

import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import time

MODELS = ["tdi_msg"]
TIME_LIMIT = 300

# ============================================================================
# Deliberate test bugs, each applied to a copy, never to the model itself
# ============================================================================
FAULTS = [
    {
        "name": "ring_shorter_than_depth",
        "model": "tdi_msg",
        "edits": [
            ("  RING       : 4;", "  RING       : 1;"),
        ],
        "expect": ["ring slot rewritten before its read"],
    },
    {
        "name": "newer_write_released_first",
        "model": "tdi_msg",
        "edits": [("    if s = bs.head then\n", "    if true then\n")],
        "expect": ["read of a ring slot before its write OKAY"],
    },
    {
        "name": "drain_ends_with_writes_open",
        "model": "tdi_msg",
        "edits": [("  & wr.outstanding = 0 & !wr.sel_valid & !wr.addr_valid\n"
                   "  & wr.pending.count = 0",
                   "  & !wr.sel_valid & !wr.addr_valid\n  & true")],
        "expect": ["write response for a slot not in flight"],
    },
    {
        "name": "drain_ends_with_reads_open",
        "model": "tdi_msg",
        "edits": [("  & rd.outstanding = 0 & !rd.sel_valid & !rd.addr_valid\n"
                   "  & rd.pending.count = 0",
                   "  & !rd.sel_valid & !rd.addr_valid\n  & true")],
        "expect": ["retry of a read that is not open"],
    },
    {
        "name": "responses_held_in_drain",
        "model": "tdi_msg",
        "edits": [('rule "write response"\n  ic_b.count > 0\n',
                   'rule "write response"\n  ic_b.count > 0 & phase = RUN\n')],
        "expect": ["deadlock"],
    },
    {
        "name": "write_without_credit",
        "model": "tdi_msg",
        "edits": [("  & wr.outstanding + wr.retry.count < MAX_OUT\n", "\n")],
        "expect": ["write credits"],
    },
    {
        "name": "read_into_fixed_slot",
        "model": "tdi_msg",
        "edits": [("    rd.sel.slot := bs.rb_next;\n", "    rd.sel.slot := 0;\n")],
        "expect": ["read data for a read slot already full", "deadlock"],
    },
    {
        "name": "input_stops_after_restart",
        "model": "tdi_msg",
        "edits": [('rule "visit"\n  phase = RUN\n', 'rule "visit"\n  phase = RUN & !epoch\n')],
        "options": ["--deadlock-detection", "off"],
        "expect": ["output keeps flowing"],
    },
]


# ============================================================================
# Build and run one checker
# ============================================================================
def build_and_run(source, work, name, options=()):
    work.mkdir(parents=True, exist_ok=True)
    model = work / f"{name}.m"
    model.write_text(source)
    c_file = work / f"{name}.c"
    binary = work / name

    steps = [
        ["rumur", *options, "--output", str(c_file), str(model)],
        ["cc", "-O2", "-mcx16", "-o", str(binary), str(c_file), "-lpthread"],
    ]
    for step in steps:
        result = subprocess.run(step, capture_output=True, text=True)
        if result.returncode != 0:
            lines = result.stderr.strip().splitlines() or ["no message"]
            return None, "build failed: " + lines[-1], 0.0

    start = time.monotonic()
    try:
        result = subprocess.run([str(binary)], capture_output=True, text=True,
                                timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return None, f"checker ran past {TIME_LIMIT} s", float(TIME_LIMIT)
    seconds = time.monotonic() - start
    log = result.stdout + result.stderr
    (work / "checker.log").write_text(log)
    return result.returncode, log, seconds


# ============================================================================
# Models: no error, every cover reached
# ============================================================================
def check_model(name, model_dir, build):
    source = (model_dir / f"{name}.m").read_text()
    code, log, seconds = build_and_run(source, build, name)
    if code is None:
        return False, log
    if code != 0 or "No error found" not in log:
        first = next((line.strip() for line in log.splitlines()
                      if "failed" in line or "deadlock" in line), "no message")
        return False, "error: " + first

    covers = re.findall(r'^cover "([^"]+)"', source, re.MULTILINE)
    for cover in covers:
        hits = re.findall(rf'cover "{re.escape(cover)}" hit (\d+) times', log)
        if not hits or int(hits[-1]) == 0:
            return False, f"cover not reached: {cover}"

    states = re.search(r"(\d+) states, (\d+) rules fired", log)
    if states is None:
        return False, "no state count in the checker output"
    return True, (f"no error, {len(covers)} covers reached, {states.group(1)} states, "
                  f"{states.group(2)} rules, {seconds:.1f} s")


# ============================================================================
# Planted faults: the checker must stop with the expected error
# ============================================================================
def check_fault(fault, model_dir, build):
    source = (model_dir / f"{fault['model']}.m").read_text()
    for old, new in fault["edits"]:
        if source.count(old) != 1:
            return False, "edit does not apply once"
        source = source.replace(old, new)

    code, log, _ = build_and_run(source, build / "faults" / fault["name"], fault["name"],
                                 fault.get("options", ()))
    if code is None:
        return False, log
    if code == 0 or "No error found" in log:
        return False, "not caught"
    caught = [message for message in fault["expect"] if message in log]
    if not caught:
        first = next((line.strip() for line in log.splitlines()
                      if "failed" in line or "deadlock" in line), "no message")
        return False, "caught by another check: " + first
    return True, "caught: " + caught[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/model")
    args = parser.parse_args()

    for tool in ["rumur", "cc"]:
        if shutil.which(tool) is None:
            print(f"model: {tool} not found", file=sys.stderr)
            return 1

    model_dir = pathlib.Path(__file__).resolve().parent
    build = pathlib.Path(args.build)
    failures = 0

    for name in MODELS:
        passed, outcome = check_model(name, model_dir, build)
        print(f"model {name:34} {outcome}")
        failures += not passed

    for fault in FAULTS:
        passed, outcome = check_fault(fault, model_dir, build)
        print(f"fault {fault['name']:34} {outcome}")
        failures += not passed

    print(f"{failures} failing checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
