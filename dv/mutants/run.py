#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
"""Each row of mutants.tsv is a deliberate test bug. It is applied to a copy of
the repository, never to the product, and the row's test is run there. A row is
killed when that test fails, by its own checks, its cycle watchdog or an error
line of the simulator, and the run stops there. A copy that does not build is
never a kill, and neither is the wall-clock limit, though a test that failed
before the limit is one. Rows marked equiv or waived are named and not run.

With --find, rows without a test are run against every test of their unit's
suites and the first test that kills them is printed.

Other work moves RTL lines. A row whose old text is no longer at its line is
applied where that exact text occurs once in the file, and the run says so.
Text that occurs nowhere or more than once makes the row "line-gone", which is
neither a kill nor a survivor. --relocate rewrites only the line column of
the rows whose text moved. With --base, the line numbers of the table are
taken to hold in that commit, and each row follows its own line through the
changes since then, which also moves rows whose text occurs more than once.
A line that those changes removed or rewrote is gone."""

import argparse
import concurrent.futures
import difflib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import report  # noqa: E402

TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
PROOFS = pathlib.Path(__file__).resolve().parent / "equiv" / "proofs.tsv"


def read_table(table=TABLE):
    lines = table.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line]


def locate(row, root=ROOT):
    """Line number of the row's old text, or None when it is gone."""
    path = root / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    found = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def follow(row, base):
    """Line number in the work tree of the row's line in commit base, or None
    when the changes since then removed or rewrote it."""
    old = subprocess.run(["git", "show", f"{base}:{row['file']}"], cwd=ROOT,
                         capture_output=True, text=True)
    path = ROOT / row["file"]
    if old.returncode or not path.exists():
        return None
    old_lines = old.stdout.splitlines()
    new_lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    if index >= len(old_lines) or old_lines[index].strip() != row["old"]:
        return None
    matcher = difflib.SequenceMatcher(None, old_lines, new_lines, autojunk=False)
    for start, target, size in matcher.get_matching_blocks():
        if start <= index < start + size:
            return target + index - start + 1
    return None


def apply(row, copy):
    number = locate(row, copy)
    if number is None:
        return None
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number


def relocate(base=None):
    """Rewrite the line column of moved rows; every other byte is kept."""
    lines = TABLE.read_text().splitlines(keepends=True)
    keys = lines[0].rstrip("\n").split("\t")
    column = keys.index("line")
    moved = gone = 0
    for index, line in enumerate(lines[1:], 1):
        fields = line.rstrip("\n").split("\t")
        if len(fields) != len(keys):
            continue
        row = dict(zip(keys, fields))
        number = follow(row, base) if base else locate(row)
        if number is None:
            print(f"{row['id']} line-gone, left at line {row['line']}")
            gone += 1
        elif number != int(row["line"]):
            print(f"{row['id']} moved from line {row['line']} to {number}")
            fields[column] = str(number)
            lines[index] = "\t".join(fields) + "\n"
            moved += 1
    TABLE.write_text("".join(lines))
    print(f"{moved} moved, {gone} gone")
    return 1 if gone else 0


SETTING = re.compile(r"^(\w+?)_(FILES|TIMEOUT|PERIOD_PS|IMAGE)\s*:?=\s*(\S+)")


def suite_settings():
    """File list, time limit and image of each unit suite, read from its
    suite.mk."""
    settings = {}
    for mk in sorted((ROOT / "dv" / "unit").glob("*/suite.mk")):
        for line in mk.read_text().splitlines():
            match = SETTING.match(line)
            if match:
                settings.setdefault(match.group(1), {})[match.group(2)] = match.group(3)
    return settings


SUITES = suite_settings()


LOG_TIME = re.compile(r"^\s*(\d+(?:\.\d+)?)(fs|ps|ns|us|ms|s) ")


def log_cycles(path, suite):
    """Clock cycles of the suite's period up to the last time in a sim.log."""
    if not path.exists():
        return 0
    last = 0.0
    for line in path.read_text(errors="replace").splitlines():
        match = LOG_TIME.match(line)
        if match:
            last = float(match.group(1)) * report.UNIT_NS[match.group(2)]
    period = int(SUITES.get(suite, {}).get("PERIOD_PS", 2000))
    return round(last * 1000 / period)


class LogWatch:
    """Reads a growing sim.log and names the first test that failed in it,
    by cocotb's verdict or by a simulator error line while it ran."""

    VERDICT = re.compile(r"\bcocotb\.regression\s+\S+?\.(\w+) failed\b")

    def __init__(self, path):
        self.path = path
        self.offset = 0
        self.current = None
        self.started = False
        self.failed = None

    def poll(self):
        if self.failed or not self.path.exists():
            return self.failed
        with self.path.open("rb") as log:
            log.seek(self.offset)
            chunk = log.read()
        # Only whole lines are read; a partial last line waits for the next poll
        end = chunk.rfind(b"\n") + 1
        self.offset += end
        for line in chunk[:end].decode(errors="replace").splitlines():
            running = report.RUNNING.search(line)
            verdict = self.VERDICT.search(line)
            if running:
                self.current = running.group(1)
                self.started = True
            elif verdict:
                self.failed = verdict.group(1)
            elif report.ERROR_LINE.match(line) and self.current:
                self.failed = self.current
            if self.failed:
                break
        return self.failed


def descendants(pid):
    """Process ids below pid, from /proc."""
    parents = {}
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        parents.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    found, queue = [], [pid]
    while queue:
        for child in parents.get(queue.pop(), []):
            found.append(child)
            queue.append(child)
    return found


def tree_cpu(pid):
    """CPU seconds of a live process tree, from /proc: the user and system
    time of each process and of its children that have ended."""
    total = 0
    for each in [pid] + descendants(pid):
        try:
            fields = pathlib.Path(f"/proc/{each}/stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        total += sum(int(f) for f in fields[11:15])
    return total / os.sysconf("SC_CLK_TCK")


def stop(proc):
    """Ends make and everything it started. The suite's time-out wrapper puts
    the simulator in a process group of its own, so the tree is walked
    rather than one group signalled."""
    for pid in [proc.pid] + descendants(proc.pid):
        try:
            os.kill(pid, signal.SIGTERM)
        except ProcessLookupError:
            pass
    proc.wait()


def compiled(suite):
    """A row runs in the form that make test gives its suite, on the suite's
    compiled image where it has one, because that is the form in which the
    unchanged design is known to pass. The deinterleaver testbench fails at
    time zero when interpreted, which had counted as a kill."""
    return bool(SUITES.get(suite, {}).get("IMAGE"))


def run_test(copy, suite, test, timeout, first_failure=False, image=False):
    """Runs one test, or the whole suite where test is empty, interpreted or
    on the suite's image. Returns the verdict, the failing test and the CPU
    seconds of the run. With first_failure the run stops at the first test
    that fails. The CPU seconds are given with the clock cycles that the log
    reached."""
    build = copy / "build"
    env = dict(os.environ)
    if test:
        env["COCOTB_TEST_FILTER"] = rf"(^|\.){test}$"
    # The suite's own limit stops the simulator first, so a run that hangs
    # is told apart from one that does not build by its log.
    scale = int(os.environ.get("SIM_TIMEOUT_SCALE", "1"))
    limit = max(int(SUITES.get(suite, {}).get("TIMEOUT", 600)) * scale + 120, timeout or 0)
    watch = LogWatch(build / "sim" / suite / "sim.log")
    form = [] if image else [f"{suite}_IMAGE="]
    proc = subprocess.Popen(["make", "-s", f"BUILD={build}", *form,
                             f"{build}/sim/{suite}/results.xml"],
                            cwd=copy, env=env, stdout=subprocess.DEVNULL,
                            stderr=subprocess.DEVNULL, start_new_session=True)
    deadline = time.monotonic() + limit
    timed_out = False
    cpu = 0.0
    # wait4 reaps make with the CPU time of everything it ran; a run that is
    # stopped early is measured from /proc just before it is stopped.
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
            break
        if first_failure and watch.poll():
            break
        if time.monotonic() > deadline:
            timed_out = True
            break
        time.sleep(1)
    if proc.returncode is None:
        cpu = tree_cpu(proc.pid)
        stop(proc)
    cpu = (cpu, log_cycles(build / "sim" / suite / "sim.log", suite))

    # A test that failed before the wall-clock limit is a kill; the limit
    # itself never is.
    failed = watch.poll()
    if failed and (first_failure or timed_out):
        return "killed", failed, cpu
    if timed_out:
        return "timeout", None, cpu
    results = build / "sim" / suite / "results.xml"
    if not results.exists():
        return ("timeout" if watch.started else "no-build"), None, cpu
    cases = list(ET.parse(results).getroot().iter("testcase"))
    if not cases:
        return "no-test", None, cpu
    failures = report.failed_tests(results)
    return ("killed", failures[0], cpu) if failures else ("survived", None, cpu)


def unit_suites(unit):
    """Suites whose file list names the unit's RTL folder, its own first."""
    names = []
    for name, setting in SUITES.items():
        files = ROOT / setting.get("FILES", "")
        if files.is_file() and f"rtl/{unit}/" in files.read_text():
            names.append(name)
    return sorted(names, key=lambda name: (name != unit, name.endswith("_small"), name))


def one(row, timeout, find):
    with tempfile.TemporaryDirectory(prefix="dld-mutant-") as tmp:
        copy = pathlib.Path(tmp) / "repo"
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        number = apply(row, copy)
        if number is None:
            return row["id"], "line-gone", row["test"], "", 0.0
        note = "" if number == int(row["line"]) else f"(applied at line {number}, not {row['line']})"
        if find:
            verdicts = []
            cpu = 0.0
            cycles = 0
            for suite in unit_suites(row["unit"]):
                verdict, failed, (used, ran) = run_test(copy, suite, "", timeout, first_failure=True,
                                                        image=compiled(suite))
                cpu += used
                cycles += ran
                cost = f"{note} cpu {cpu:.0f} s, {cycles:,} cycles".strip()
                if verdict == "killed":
                    return row["id"], verdict, f"{suite}.{failed}", cost, cpu
                verdicts.append(f"{suite}:{verdict}")
            # Survived only when every suite ran to its end and passed
            cost = f"{note} cpu {cpu:.0f} s, {cycles:,} cycles".strip()
            if verdicts and all(v.endswith(":survived") for v in verdicts):
                return row["id"], "survived", "-", cost, cpu
            return row["id"], ",".join(verdicts) or "no-suite", "-", cost, cpu
        suite, _, test = row["test"].partition(".")
        image = compiled(suite)
        verdict, failed, (cpu, cycles) = run_test(copy, suite, test, timeout, first_failure=True, image=image)
        form = "compiled" if image else "interpreted"
        # A row that names a whole suite also names the test that failed
        where = f"in {failed}" if failed and not test else ""
        return (row["id"], verdict, row["test"],
                " ".join(filter(None, (where, note, f"{form}, cpu {cpu:.0f} s, {cycles:,} cycles"))), cpu)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--units", nargs="*", help="run only the rows of these units")
    ap.add_argument("--ids", nargs="*", help="run only these rows")
    ap.add_argument("--jobs", type=int, default=4, help="rows run at once")
    ap.add_argument("--timeout", type=int, default=0,
                    help="wall-clock limit of one suite run in seconds, at least its own limit")
    ap.add_argument("--test", help="run the selected rows against this suite.test instead of their own")
    ap.add_argument("--find", action="store_true",
                    help="run the unit's whole suites and name the first killing test")
    ap.add_argument("--relocate", action="store_true",
                    help="rewrite the line column of rows whose old text moved")
    ap.add_argument("--base", help="with --relocate, the commit in which the table's lines hold")
    args = ap.parse_args()

    if args.relocate:
        return relocate(args.base)

    rows = [r for r in read_table() if not args.units or r["unit"] in args.units]
    rows = [r for r in rows if not args.ids or r["id"] in args.ids]
    if args.test:
        rows = [dict(r, test=args.test) for r in rows]
    if not rows:
        print("no mutant rows selected")
        return 1
    if not args.find:
        # Rows without a catching test are named and not run. An open row is
        # listed in the known issues, an equivalent one is proved by
        # equiv.py, and a waived one has its reason in the README.
        proofs = {line.split("\t")[0] for line in PROOFS.read_text().splitlines()[1:]}
        for row in rows:
            if row["test"] == "-":
                print(f"{row['id']} open, no catching test yet")
            elif row["test"] == "waived":
                print(f"{row['id']} waived, see dv/mutants/README.rst")
            elif row["test"] == "equiv":
                state = "checked by equiv.py" if row["id"] in proofs else "has no proof row"
                print(f"{row['id']} equivalent, {state}")
        missing = [r for r in rows if r["test"] == "equiv" and r["id"] not in proofs]
        rows = [r for r in rows if r["test"] not in ("-", "waived", "equiv")]

    counts = {"killed": 0, "line-gone": 0, "failed": 0}
    total = 0.0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for ident, verdict, test, note, cpu in pool.map(lambda r: one(r, args.timeout, args.find), rows):
            print(" ".join(filter(None, (ident, verdict, test, note))), flush=True)
            counts[verdict if verdict in counts else "failed"] += 1
            total += cpu
    # A row whose line is gone is no kill and no survivor, but it was not run
    # either, so it fails the target until the table is relocated.
    if not args.find:
        counts["failed"] += len(missing)
    # The CPU time of a run stopped after its verdict is read from /proc before
    # the stop, because GNU time of make mutants no longer sees those processes
    print(f"{counts['killed']} killed, {counts['failed']} failed, {counts['line-gone']} line-gone, "
          f"{total:.0f} CPU seconds in the test runs")
    return 1 if counts["failed"] or counts["line-gone"] else 0


if __name__ == "__main__":
    sys.exit(main())
