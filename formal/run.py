#!/usr/bin/env python3
# ============================================================================
# run.py : run every SymbiYosys task and judge its status
# ============================================================================
"""Each task of formal/tasks.tsv runs in a work folder of its own under the
build folder. A task passes only when SymbiYosys ends with PASS. A failure, an
error, an unknown result or the wall-clock limit fails it, and the run exits
nonzero. One line is printed per task, with its wall and CPU time."""

import argparse
import concurrent.futures
import os
import pathlib
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
TASKS = pathlib.Path(__file__).resolve().parent / "tasks.tsv"


def read_tasks():
    lines = [line for line in TASKS.read_text().splitlines() if line and not line.startswith("#")]
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:]]


def run_task(task, build, timeout):
    """Runs one task under the limit. Returns its status, wall and CPU time."""
    sby = ROOT / task["file"]
    work = build / f"{sby.stem}_{task['task']}"
    work.parent.mkdir(parents=True, exist_ok=True)
    log = open(build / f"{sby.stem}_{task['task']}.log", "w")
    start = time.monotonic()
    proc = subprocess.Popen(["sby", "-f", "-d", str(work), sby.name, task["task"]],
                            cwd=sby.parent, stdout=log, stderr=subprocess.STDOUT,
                            start_new_session=True)
    status = None
    deadline = start + timeout
    while True:
        pid, code, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            pid, code, usage = os.wait4(proc.pid, 0)
            status = "TIMEOUT"
            break
        time.sleep(0.5)
    wall = time.monotonic() - start
    log.close()

    # Engines killed with the group are not in the usage of sby
    cpu = usage.ru_utime + usage.ru_stime
    if status is None:
        status_file = work / "status"
        words = status_file.read_text().split() if status_file.exists() else []
        status = words[0] if words else "ERROR"
        if status == "PASS" and code != 0:
            status = "ERROR"
    return status, wall, cpu


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default=str(ROOT / "build" / "formal"))
    ap.add_argument("--timeout", type=float, default=300, help="wall-clock limit of one task")
    ap.add_argument("--jobs", type=int, default=8)
    ap.add_argument("names", nargs="*", help="run only these tasks (file stem_task)")
    args = ap.parse_args()

    build = pathlib.Path(args.build).resolve()
    tasks = read_tasks()
    if args.names:
        tasks = [t for t in tasks if f"{pathlib.Path(t['file']).stem}_{t['task']}" in args.names]
    if not tasks:
        print("formal: no task selected")
        return 1

    passed = 0
    total_cpu = 0.0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = pool.map(lambda t: run_task(t, build, args.timeout), tasks)
        for task, (status, wall, cpu) in zip(tasks, results):
            name = f"{pathlib.Path(task['file']).stem}_{task['task']}"
            print(f"formal {name:<24} {status:<8} {task['scope']:<28} "
                  f"{wall:6.0f} s wall {cpu:6.0f} s CPU", flush=True)
            passed += status == "PASS"
            total_cpu += cpu
    print(f"formal: {passed} of {len(tasks)} tasks passed, "
          f"{time.monotonic() - start:.0f} s wall, {total_cpu:.0f} s CPU")
    return 0 if passed == len(tasks) else 1


if __name__ == "__main__":
    sys.exit(main())
