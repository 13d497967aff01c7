#!/usr/bin/env python3
# ============================================================================
# equiv.py : prove surviving mutants equal to the RTL
# ============================================================================
"""Each row of equiv/proofs.tsv names a mutant of mutants.tsv that no test can
see, the module in which it is proved equal to the unchanged RTL, and the
method. The original module (gold) and a copy with the mutant applied (gate)
are read and flattened.

eqy matches the registers of both copies by name and proves the logic between
them equal. induct places both copies in a miter that drives them with the
same inputs, holds reset in the first cycle, starts every register without
reset at the same value in both, and asserts that every output and every
register is the same in every cycle, except under the conditions the row
gives. sby proves the miter by k-induction, which holds for all time.
Anything but a proof (a counterexample, a failed induction, a time-out or a
tool error) fails the row.

Control rows (equiv/controls.tsv, deliberate test bugs of their own) are
visible faults in the same modules. Their miter must fail, which shows that
each miter can see a difference. The command exits nonzero unless every
proof row was proved and every control row failed."""

import argparse
import concurrent.futures
import json
import pathlib
import re
import shutil
import subprocess
import sys
import threading

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

import run  # noqa: E402

PROOFS = HERE / "equiv" / "proofs.tsv"
CONTROLS = HERE / "equiv" / "controls.tsv"


def read_proofs():
    lines = [line for line in PROOFS.read_text().splitlines() if line and not line.startswith("#")]
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:]]


def file_list(lists, swap=None, cut=()):
    """Source files of the given .f lists, with one file swapped for a copy
    and the cut RAM wrappers swapped for their empty stubs."""
    files = []
    for name in lists.split(","):
        for line in (ROOT / name).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith(("//", "#", "-", "+")):
                files.append(str(ROOT / line))
            elif line.startswith("-f "):
                files.extend(file_list(line[3:].strip()))
    if swap:
        original, copy = swap
        files = [copy if pathlib.Path(f) == original else f for f in files]
    stubs = {f"{name}.sv": str(HERE / "equiv" / f"{name}_stub.sv") for name in cut}
    return [stubs.get(pathlib.Path(f).name, f) for f in files]


def yosys(work, script, log):
    result = subprocess.run(["yosys", "-m", "slang", "-q", "-l", log, "-p", script],
                            cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"yosys failed, see {work / log}")


# RAM wrappers that a proof may cut out. The RAM's read data becomes an input
# shared by both copies, and its other pins become outputs, each compared
# under the condition below (over the same instance of the gold copy). Both
# RAMs then see the same operations in every cycle, so they return the same
# data, whatever data that is.
RAM_PINS = {
    "dld_ram_sp": {"clk": "", "en": "", "we": "{en}", "addr": "{en}", "wdata": "{en} && {we}"},
    "dld_ram_1r1w": {"clk": "", "wr_en": "", "wr_addr": "{wr_en}", "wr_data": "{wr_en}",
                     "rd_en": "", "rd_addr": "{rd_en}"},
    "dld_ram_1r1w_pack": {"clk": "", "wr_en": "", "wr_addr": "{wr_en}", "wr_data": "{wr_en}",
                          "rd_en": "", "rd_addr": "{rd_en}"},
}

FF_UNRESET = {"$dff", "$dffe", "$ff"}


def read_design(work, proof, files, name):
    """Flattened design as RTLIL, its module renamed to NAME. Returns the
    ports, the register outputs made ports for the induction method, and
    the masks of the output bits without reset and with a driver."""
    top = proof["top"]
    script = [
        f"read_slang {' '.join(files)} --top {top}",
        f"hierarchy -top {top}",
        "proc",
        "flatten",
        *[command for name in cut_list(proof) for command in cut_commands(name)],
        "opt_clean",
        "memory_map",
        "opt_clean",
        # A read past the end of a RAM whose size is not a power of two is
        # undriven; both copies read zero there.
        "setundef -undriven -zero",
        f"rename {top} {name}",
        f"write_json {name}_ports.json",
    ]
    if proof["method"] == "induct":
        script += ["expose -dff"]
    script += [f"write_rtlil {name}.il", f"write_json {name}.json"]
    yosys(work, "; ".join(script), f"{name}.log")
    ports = json.loads((work / f"{name}_ports.json").read_text())["modules"][name]["ports"]
    module = json.loads((work / f"{name}.json").read_text())["modules"][name]
    unreset_bits = set()
    for cell in module["cells"].values():
        if cell["type"] in FF_UNRESET:
            unreset_bits.update(cell["connections"]["Q"])
    registers = {port: info for port, info in module["ports"].items() if port not in ports}
    # Masks, least significant bit first, of the bits of each output that
    # come straight from a register without reset, and of those that have a
    # driver at all. A register that nothing reads is removed, which leaves
    # its bits of an exposed vector undriven, so these are not compared.
    driven = {"0", "1"}
    for cell in module["cells"].values():
        for pin, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                driven.update(cell["connections"][pin])
    for info in module["ports"].values():
        if info["direction"] == "input":
            driven.update(info["bits"])
    unreset, compared = {}, {}
    for port, info in module["ports"].items():
        if info["direction"] != "output":
            continue
        bits = list(enumerate(info["bits"]))
        unreset[port] = sum(1 << i for i, bit in bits if bit in unreset_bits)
        compared[port] = sum(1 << i for i, bit in bits if bit in driven)
    return ports, registers, (unreset, compared)


def cut_list(proof):
    return [name for name in proof["cut"].split(",") if name]


# Multipliers are cut at their pins: each product becomes an input that both
# copies share, and each operand an output compared in every cycle. The
# operands and products are given public names first, because expose skips
# private wires and an operand left out would make the cut unsound.
MUL_CUT = [
    "select -set operands t:$mul %x:+$mul[A,B] t:$mul %d",
    "rename -enumerate -pattern mul_cut_%_operand @operands",
    "select -set products t:$mul %x:+$mul[Y] t:$mul %d",
    "rename -enumerate -pattern mul_cut_%_product @products",
    "select -set operands t:$mul %x:+$mul[A,B] t:$mul %d",
    "select -set products t:$mul %x:+$mul[Y] t:$mul %d",
    "expose @operands",
    "expose -cut @products",
    "delete t:$mul",
]


def cut_commands(name):
    """Yosys commands that cut out a RAM wrapper or, for $mul, the
    multipliers."""
    return MUL_CUT if name == "$mul" else [f"expose -evert t:{name}"]


def ram_conditions(registers, ports, proof):
    """Compare conditions of the pins of every cut RAM."""
    conditions = {}
    names = set(ports) | set(registers)
    for name in names:
        instance, _, pin = name.rpartition(".")
        for wrapper in [name for name in cut_list(proof) if name in RAM_PINS]:
            pins = {f"{instance}.{other}" for other in RAM_PINS[wrapper]}
            if instance and pin in RAM_PINS[wrapper] and pins <= names:
                condition = RAM_PINS[wrapper][pin]
                for other in RAM_PINS[wrapper]:
                    condition = condition.replace("{" + other + "}", "{" + f"{instance}.{other}" + "}")
                conditions[name] = condition
    return conditions


def escaped(name):
    return name if name.isidentifier() else f"\\{name} "


SIGNAL = re.compile(r"\{([A-Za-z_][\w.\[\]]*)\}")
RELEASED = re.compile(r"\{released:(\d)\}")
SINCE = re.compile(r"\{since:([^{}]*)\}")


def miter(ports, registers, masks, proof):
    """Miter of the two copies. Every output and every register output is
    compared in every cycle, except where the proof row gives a condition.
    Conditions and helper assertions are written over the gold copy:

    {name}        a port or register of the gold copy
    {released:N}  rst_n is high now and was at each of the last N clock edges
    {since:EXPR}  EXPR has held at some clock edge since reset
    """
    qualify = dict(item.split(":", 1) for item in proof["qualify"].split(";") if item)
    exceptions = dict(item.split(":", 1) for item in proof["except"].split(";") if item)
    for name, condition in ram_conditions(registers, ports, proof).items():
        if condition:
            exceptions.setdefault(name, condition)
    helpers = [item for item in proof["helpers"].split(";") if item]
    signals = {name: info for name, info in list(ports.items()) + list(registers.items())}
    local = {name: f"s{index}" for index, name in enumerate(signals)}
    decl, gold_pins, gate_pins, wires = [], [], [], []
    for name, info in signals.items():
        width = len(info["bits"])
        vector = f"[{width - 1}:0] " if width > 1 else ""
        pin = escaped(name)
        if info["direction"] == "input":
            decl.append(f"  input wire {vector}{local[name]}")
            gold_pins.append(f".{pin}({local[name]})")
            gate_pins.append(f".{pin}({local[name]})")
        else:
            wires.append(f"  wire {vector}gold_{local[name]}, gate_{local[name]};")
            gold_pins.append(f".{pin}(gold_{local[name]})")
            gate_pins.append(f".{pin}(gate_{local[name]})")

    clk, rst_n = local["clk"], local["rst_n"]
    ghosts = []

    def gold(text):
        def signal(match):
            name = match.group(1)
            if name not in signals:
                raise RuntimeError(f"unknown signal {name} in {text}")
            if signals[name]["direction"] == "input":
                return local[name]
            return f"gold_{local[name]}"

        def since(match):
            if match.group(1) not in ghosts:
                ghosts.append(match.group(1))
            return f"since{ghosts.index(match.group(1))}"

        code = SIGNAL.sub(signal, text)
        code = RELEASED.sub(lambda m: f"({rst_n} && (&released[{int(m.group(1)) - 1}:0]))", code)
        code = SINCE.sub(since, code)
        if "{" in code:
            raise RuntimeError(f"cannot read condition {text}")
        return code

    unreset, compared = masks
    checks = []
    for name, info in signals.items():
        if info["direction"] == "input" or not compared[name]:
            continue
        width = len(info["bits"])
        if compared[name] == (1 << width) - 1:
            check = f"assert (gold_{local[name]} == gate_{local[name]});"
        else:
            check = (f"assert (((gold_{local[name]} ^ gate_{local[name]}) & "
                     f"{width}'h{compared[name]:x}) == 0);")
        if name in qualify:
            valid = local[qualify[name]]
            checks.append(f"    if (gold_{valid} && gate_{valid}) {check}")
        elif name in exceptions:
            checks.append(f"    if ({gold(exceptions[name])}) {check}")
        else:
            checks.append(f"    {check}")
    checks += [f"    assert ({gold(helper)});" for helper in helpers]

    body = wires + [
        "  reg started = 1'b0;",
        "  reg [7:0] released = 8'd0;",
        *[f"  reg since{index} = 1'b0;" for index in range(len(ghosts))],
        f"  always @(posedge {clk}) begin",
        "    started <= 1'b1;",
        f"    released <= {{released[6:0], {rst_n}}};",
        *[f"    since{index} <= {rst_n} && (since{index} || ({expr}));"
          for index, expr in enumerate(ghosts)],
        "  end",
        "  always @* begin",
        "    if (!started) begin",
        f"      assume (!{rst_n});",
    ]
    # Registers without reset start from the same value in both copies
    for name, mask in sorted(unreset.items()):
        width = len(signals[name]["bits"])
        if mask == (1 << width) - 1:
            body.append(f"      assume (gold_{local[name]} == gate_{local[name]});")
        elif mask:
            body.append(f"      assume (((gold_{local[name]} ^ gate_{local[name]}) & "
                        f"{width}'h{mask:x}) == 0);")
    body.append("    end")
    body += checks
    body.append("  end")
    return "\n".join([
        "`default_nettype none",
        "module equiv_miter (",
        ",\n".join(decl),
        ");",
        *body,
        "  equiv_gold u_gold (" + ", ".join(gold_pins) + ");",
        "  equiv_gate u_gate (" + ", ".join(gate_pins) + ");",
        "endmodule",
        "",
    ])


def sby_file(proof):
    depth = int(proof["depth"] or 0)
    options = [f"mode {proof['mode']}"] + ([f"depth {depth}"] if depth else [])
    return "\n".join([
        "[options]", *options, "",
        "[engines]", proof["engine"], "",
        "[script]",
        "read_rtlil equiv_gold.il",
        "read_rtlil equiv_gate.il",
        "read -formal equiv_miter.sv",
        "prep -top equiv_miter", "",
        "[files]",
        "equiv_gold.il", "equiv_gate.il", "equiv_miter.sv", "",
    ])


def eqy_file(proof, gold_files, gate_files):
    top = proof["top"]
    sections = []
    for name, files in (("gold", gold_files), ("gate", gate_files)):
        sections += [f"[{name}]", "plugin -i slang",
                     f"read_slang {' '.join(files)} --top {top}", f"prep -top {top}", ""]
    depth = proof["depth"] or "5"
    return "\n".join(sections + ["[strategy sat]", "use sat", f"depth {depth}", ""])


def run_eqy(work, proof, gold_files, gate_files, timeout):
    """Structural equivalence by eqy: registers are matched by name."""
    (work / "equiv.eqy").write_text(eqy_file(proof, gold_files, gate_files))
    output = bounded(["eqy", "-f", "equiv.eqy"], work, timeout)
    (work / "eqy.log").write_text(output)
    for status in ("PASS", "FAIL", "UNKNOWN", "ERROR"):
        if f"DONE ({status}" in output:
            return status
    return "ERROR"


def bounded(command, work, timeout):
    """Runs a tool under a wall-clock limit and returns its output. At the
    limit the tool and everything it started are ended."""
    with open(work / "tool.log", "w+") as log:
        proc = subprocess.Popen(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            run.stop(proc)
            raise
        log.seek(0)
        return log.read()


# Gold copies already read, by module, files and cut, with the folder that
# holds them. Rows of one module share the read.
GOLD = {}
GOLD_LOCK = threading.Lock()
GOLD_KEY_LOCKS = {}


def read_gold(work, proof, files):
    key = (proof["top"], tuple(files), proof["cut"])
    with GOLD_LOCK:
        key_lock = GOLD_KEY_LOCKS.setdefault(key, threading.Lock())
    with key_lock:
        if key not in GOLD:
            GOLD[key] = (work, read_design(work, proof, files, "equiv_gold"))
        else:
            for name in ("equiv_gold.il", "equiv_gold.json", "equiv_gold_ports.json", "equiv_gold.log"):
                shutil.copy(GOLD[key][0] / name, work / name)
        return GOLD[key][1]


def run_miter(work, proof, gold_files, gate_files, timeout):
    """Sequential equivalence from reset by sby on a miter of both copies."""
    ports, registers, masks = read_gold(work, proof, gold_files)
    gate_ports, gate_registers, _ = read_design(work, proof, gate_files, "equiv_gate")
    if set(gate_ports) != set(ports) or set(gate_registers) != set(registers):
        raise RuntimeError("the copies do not have the same ports and registers")
    (work / "equiv_miter.sv").write_text(miter(ports, registers, masks, proof))
    (work / "equiv.sby").write_text(sby_file(proof))
    bounded(["sby", "-f", "equiv.sby"], work, timeout)
    status = work / "equiv" / "status"
    return status.read_text().split()[0] if status.exists() else "ERROR"


def prove(proof, rows, build, timeout):
    row = rows[proof["id"]]
    work = build / proof["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    source = ROOT / row["file"]
    if run.locate(row) is None:
        return proof["id"], "line-gone", ""
    mutant = work / "mutant" / row["file"]
    mutant.parent.mkdir(parents=True)
    shutil.copy(source, mutant)
    run.apply(row, work / "mutant")
    gold_files = file_list(proof["files"], cut=cut_list(proof))
    gate_files = file_list(proof["files"], (source, str(mutant)), cut=cut_list(proof))
    method = run_eqy if proof["method"] == "eqy" else run_miter
    try:
        verdict = method(work, proof, gold_files, gate_files, timeout)
    except subprocess.TimeoutExpired:
        verdict = "TIMEOUT"
    except RuntimeError as error:
        return proof["id"], "ERROR", str(error)
    if proof["method"] == "eqy":
        scope = "eqy, registers matched by name"
    elif proof["mode"] == "bmc":
        scope = f"{proof['method']}, bounded, {proof['depth']} cycles from reset"
    else:
        scope = f"{proof['method']}, unbounded from reset"
    return proof["id"], verdict, scope


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--ids", nargs="*", help="prove only these rows")
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one proof")
    ap.add_argument("--build", default=str(ROOT / "build" / "equiv"))
    args = ap.parse_args()

    rows = {row["id"]: row for row in run.read_table()}
    rows.update({row["id"]: row for row in run.read_table(CONTROLS)})
    proofs = [p for p in read_proofs() if not args.ids or p["id"] in args.ids]
    if not proofs:
        print("no proof rows selected")
        return 1
    build = pathlib.Path(args.build).resolve()
    expected = {"equal": "PASS", "differs": "FAIL"}
    good = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for proof, (ident, verdict, note) in zip(
                proofs, pool.map(lambda p: prove(p, rows, build, args.timeout), proofs)):
            ok = verdict == expected[proof["expect"]]
            label = {"PASS": "proved equal", "FAIL": "differs"}.get(verdict, verdict.lower())
            if verdict == "PASS" and proof.get("mode") == "bmc":
                label = "equal within the bound"
            print(f"{ident} {label} ({note}), expected {proof['expect']}: "
                  f"{'ok' if ok else 'FAILED'}", flush=True)
            good += ok
    print(f"{good} as expected, {len(proofs) - good} not")
    return 0 if good == len(proofs) else 1


if __name__ == "__main__":
    sys.exit(main())
