#!/usr/bin/env python3
# ============================================================================
# synth_summary.py : figures of the gatesyn runs of both builds
# ============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

UNITS = [
    ("u_frontend", "dld_frontend"),
    ("u_acq", "dld_acq"),
    ("u_fring", "dld_fring"),
    ("u_chest", "dld_chest"),
    ("u_hdrrm", "dld_hdrrm"),
    ("u_xform", "dld_xform"),
    ("u_eq", "dld_eq"),
    ("u_fdi", "dld_fdi"),
    ("u_tdi", "dld_tdi"),
    ("u_demap", "dld_demap"),
    ("u_ldpc", "dld_ldpc"),
    ("u_outer", "dld_outer"),
    ("u_ctrl", "dld_ctrl"),
]
RAM_MODULES = ("dld_ram_sp", "dld_ram_1r1w", "dld_ram_1r1w_mask")
MACRO_CELL = re.compile(r"(fakeram7|fakeregfile)_([0-9]+)x([0-9]+)")
FLOP_CELL = re.compile(r"DFF|DHLx|DLLx|SDF")
TILE_NAME = re.compile(r"(.+)\.g_macros\.u_tiles\.g_bank\[([0-9]+)\]\.g_slice\[([0-9]+)\]\.g_\w+\.u_macro")
SECTIONS = ("results", "area", "cells", "worst_core", "worst_adc", "endpoints", "end")
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
SRAM_LIMIT_BITS = 1_500_000
FLOP_MAX_BITS = 4096
ENDPOINT_LIMIT = 100000
AREA_RATIO_LIMIT = 0.75
BUDGET_TITLE = "Area budget"
GLUE = "dld_top (glue)"


class SummaryError(Exception):
    pass


def need(match, what):
    if match is None:
        raise SummaryError(f"no {what} found")
    return match


# ============================================================================
# Log sections
# ============================================================================
def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        marker = re.fullmatch(r"#### section (\w+)", line)
        if marker:
            name = marker.group(1)
            if name in sections:
                raise SummaryError(f"section {name} appears twice")
            sections[name] = []
        elif line.startswith("Note: [BASE-010]"):
            # A progress note of a long run can land inside any section
            continue
        elif name is not None:
            sections[name].append(line)
    for name in SECTIONS:
        if name not in sections:
            raise SummaryError(f"section {name} is missing")
    return sections


def parse_results(lines):
    patterns = {
        "cells": rf"cells {NUMBER}",
        "registers": rf"registers {NUMBER}",
        "area": rf"area {NUMBER}",
        "worst_slack": rf"worst slack {NUMBER}",
        "total_negative_slack": rf"total negative slack {NUMBER}",
    }
    figures = {}
    for key, pattern in patterns.items():
        found = [re.fullmatch(pattern, line.strip()) for line in lines]
        found = [match for match in found if match]
        if len(found) != 1:
            raise SummaryError(f"results: expected one '{key}' line, found {len(found)}")
        figures[key] = float(found[0].group(1))
    return figures


def parse_module_areas(lines):
    """Cells, area, standard-cell area, flops and macros of every module, from
    its own cells alone."""
    modules = {}
    module = None
    for line in lines:
        header = re.fullmatch(r"=== (.+) ===", line.strip())
        if header:
            module = header.group(1)
            if module in modules:
                raise SummaryError(f"cells: module {module} appears twice")
            modules[module] = None
            continue
        if module is None:
            continue
        total = re.fullmatch(rf"\s*([0-9]+)\s+{NUMBER} cells", line)
        if total:
            if modules[module] is not None:
                raise SummaryError(f"cells: module {module} has two totals")
            modules[module] = {"cells": int(total.group(1)), "area": float(total.group(2)),
                               "macro_area": 0.0, "flops": 0, "macros": 0}
            continue
        row = re.fullmatch(rf"\s*([0-9]+)\s+{NUMBER}\s+(\S+)", line)
        if row and modules[module] is not None:
            count, area, cell = int(row.group(1)), float(row.group(2)), row.group(3)
            if MACRO_CELL.fullmatch(cell):
                modules[module]["macro_area"] += area
                modules[module]["macros"] += count
            elif FLOP_CELL.match(cell):
                modules[module]["flops"] += count
    for module, figures in modules.items():
        if figures is None:
            raise SummaryError(f"cells: no total for module {module}")
        figures["std_area"] = figures["area"] - figures["macro_area"]
    return modules


def parse_path(lines, label):
    endpoint = need(
        re.match(rf"Endpoint (\S+), slack {NUMBER}$", lines[0] if lines else ""),
        f"endpoint line in {label}",
    )
    startpoint = need(
        re.match(r"Startpoint (\S+), (rising|falling) edge of (\S+)", lines[1] if len(lines) > 1 else ""),
        f"startpoint line in {label}",
    )
    return {
        "endpoint": endpoint.group(1),
        "slack": float(endpoint.group(2)),
        "startpoint": startpoint.group(1),
        "launch_clock": startpoint.group(3),
    }


def parse_endpoints(lines, limit):
    endpoints = []
    # report_checks prints this one line when no endpoint fails
    if [line.strip() for line in lines if line.strip()] == ["no path is found"]:
        return endpoints
    for line in lines:
        if not line.strip():
            continue
        match = re.fullmatch(rf"Endpoint (\S+), slack {NUMBER}, from (\S+)", line.strip())
        if match is None:
            raise SummaryError(f"endpoints: unparsed line '{line.strip()}'")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    if len(endpoints) >= limit:
        raise SummaryError(f"endpoints: the list stops at its limit of {limit}")
    return endpoints


def parse_layout_estimate(text):
    match = need(
        re.search(r"\[FLOW-040\] .*?the clock of ([0-9]+) ps is (met with|missed by) ([0-9.]+) ps", text),
        "layout estimate (FLOW-040)",
    )
    margin = float(match.group(3))
    return margin if match.group(2) == "met with" else -margin


# ============================================================================
# Netlist: unit instances and RAM wrapper instances
# ============================================================================
def parse_netlist(path):
    module = None
    unit_instances = {}
    macros = []
    instance = re.compile(r"\s*(\w+)\s+(#\((.*)\))?\s*(\\\S+|\w+)\s*\(")
    for line in path.read_text().splitlines():
        header = re.match(r"module (\w+)\(", line)
        if header:
            module = header.group(1)
            continue
        match = instance.match(line)
        if match is None or module is None:
            continue
        cell, name = match.group(1), match.group(4).lstrip("\\")
        if cell in RAM_MODULES:
            raise SummaryError(f"RAM wrapper {name} in {module} was left as a black box")
        if MACRO_CELL.fullmatch(cell):
            tile = need(TILE_NAME.fullmatch(name), f"bank and slice in the macro instance name {name}")
            macros.append((module, tile.group(1), cell, int(tile.group(2)), int(tile.group(3))))
        elif module == "dld_top" and cell.startswith("dld_"):
            unit_instances.setdefault(cell, []).append(name)
    return unit_instances, macros


# ============================================================================
# Elaborated RTL: words and width of every RAM wrapper
# ============================================================================
def constant_value(text):
    match = need(re.fullmatch(r"32'd([0-9]+)", text or ""), f"parameter value '{text}'")
    return int(match.group(1))


def parse_wrappers(path):
    wrappers = {}
    bodies = {}

    # Instances with the same parameters share one body, which the others
    # name by its address.
    def index_bodies(node):
        if isinstance(node, list):
            for item in node:
                index_bodies(item)
        elif isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[str(node["addr"])] = node
            for value in node.values():
                if isinstance(value, (list, dict)):
                    index_bodies(value)

    def walk(node, scope):
        if isinstance(node, list):
            for item in node:
                walk(item, scope)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if kind == "Instance":
            body = node.get("body", {})
            if isinstance(body, str):
                body = need(bodies.get(body.split()[0]), f"body {body} of instance {node.get('name')}")
            here = scope + [node["name"]]
            if body.get("name") in RAM_MODULES:
                values = {
                    member["name"]: member.get("value")
                    for member in body.get("members", [])
                    if member.get("kind") == "Parameter"
                }
                wrappers[".".join(here[1:])] = (
                    body["name"],
                    constant_value(values.get("WORDS")),
                    constant_value(values.get("WIDTH")),
                )
                return
            walk(body.get("members", []), here)
        elif kind == "GenerateBlockArray":
            for index, block in enumerate(
                member for member in node.get("members", []) if member.get("kind") == "GenerateBlock"
            ):
                walk(block.get("members", []), scope + [f"{node['name']}[{index}]"])
        elif kind == "GenerateBlock":
            if not node.get("isUninstantiated"):
                walk(node.get("members", []), scope + [node["name"]] if node.get("name") else scope)
        elif kind == "Root" or kind == "CompilationUnit":
            walk(node.get("members", []), scope)

    design = json.loads(path.read_text()).get("design", {})
    index_bodies(design)
    walk(design, [])
    if not wrappers:
        raise SummaryError("no RAM wrapper found in the elaborated RTL")
    return wrappers


def macro_sizes(lef_dir, cells):
    sizes = {}
    for cell in sorted(cells):
        path = lef_dir / f"{cell}.lef"
        match = need(re.search(rf"SIZE {NUMBER} BY {NUMBER}", path.read_text()), f"size of {cell} in {path}")
        sizes[cell] = (float(match.group(1)), float(match.group(2)))
    return sizes


def memory_table(build_name, macros, wrappers, instance_of):
    groups = {}
    for module, memory, cell, bank, slice_index in macros:
        owner = instance_of.get(module)
        if owner is None:
            raise SummaryError(f"{build_name}: macro of {memory} lies in {module}, which is no unit top")
        groups.setdefault(f"{owner}.{memory}", []).append((cell, bank, slice_index))

    rows = []
    flop_rows = []
    for path, (wrapper, words, width) in sorted(wrappers.items()):
        bits = words * width
        if bits <= FLOP_MAX_BITS:
            if path in groups:
                raise SummaryError(f"{build_name}: {path} of {bits} bits is built from macros")
            flop_rows.append((path, wrapper, words, width))
            continue
        tiles = groups.pop(path, None)
        if tiles is None:
            raise SummaryError(f"{build_name}: {path} ({words} x {width}) has no macro in the netlist")
        cells = {cell for cell, _, _ in tiles}
        if len(cells) != 1:
            raise SummaryError(f"{build_name}: {path} mixes macros {sorted(cells)}")
        cell = cells.pop()
        shape = MACRO_CELL.fullmatch(cell)
        depth, macro_width = int(shape.group(2)), int(shape.group(3))
        banks = -(-words // depth)
        slices = -(-width // macro_width)
        expected = {(bank, slice_index) for bank in range(banks) for slice_index in range(slices)}
        if {(bank, slice_index) for _, bank, slice_index in tiles} != expected or len(tiles) != len(expected):
            raise SummaryError(f"{build_name}: {path} has {len(tiles)} macros, {banks} x {slices} expected")
        rows.append({
            "unit": path.split(".", 1)[0],
            "path": path,
            "wrapper": wrapper,
            "words": words,
            "width": width,
            "macro": cell,
            "banks": banks,
            "slices": slices,
            "macro_bits": len(tiles) * depth * macro_width,
        })
    if groups:
        raise SummaryError(f"{build_name}: macros of no RAM wrapper: {sorted(groups)}")
    return rows, flop_rows


# ============================================================================
# One build
# ============================================================================
def summarize_build(folder):
    record = json.loads((folder / "run.json").read_text())
    if record.get("exit_code") != 0:
        raise SummaryError(f"{folder.name}: run record gives exit code {record.get('exit_code')}")

    text = (folder / "synth.log").read_text()
    # gatesyn only warns on a constraint line that it could not run (SDC-002)
    skipped = [line for line in text.splitlines()
               if re.search(r"\[SDC-002\] \S+\.sdc:", line)]
    if skipped:
        raise SummaryError(f"{folder.name}: constraints not read whole: {skipped[0]}")
    sections = split_sections(text)
    results = parse_results(sections["results"])
    area_line = need(re.fullmatch(rf"area {NUMBER}", "\n".join(sections["area"]).strip()), "design area")
    design_area = float(area_line.group(1))
    if abs(design_area - results["area"]) > 0.01:
        raise SummaryError(f"{folder.name}: design area {design_area} differs from results {results['area']}")

    module_areas = parse_module_areas(sections["cells"])
    unit_instances, macros = parse_netlist(folder / "dld_top.v")
    wrappers = parse_wrappers(folder / "rtl.json")
    units = {}
    for instance, module in UNITS:
        if unit_instances.get(module) != [instance]:
            raise SummaryError(f"{folder.name}: {module} is not instantiated once as {instance}")
        if module not in module_areas:
            raise SummaryError(f"{folder.name}: no cell count for {module}")
        units[instance] = module_areas[module]
    if "dld_top" not in module_areas:
        raise SummaryError(f"{folder.name}: no cell count for dld_top")
    units["dld_top (glue)"] = module_areas["dld_top"]
    unit_sum = sum(unit["area"] for unit in units.values())
    if abs(unit_sum - design_area) > 0.05 * len(units):
        raise SummaryError(f"{folder.name}: unit areas add to {unit_sum:.3f}, design area is {design_area:.3f}")
    unit_flops = sum(unit["flops"] for unit in units.values())
    if unit_flops != int(results["registers"]):
        raise SummaryError(f"{folder.name}: unit flops add to {unit_flops}, the results give "
                           f"{int(results['registers'])} registers")
    # Macros count in the design area since their Liberty models are read,
    # and the area figures and targets are of standard cells alone
    results["std_area"] = design_area - sum(unit["macro_area"] for unit in units.values())

    instance_of = {module: instance for instance, module in UNITS}
    memories, flop_memories = memory_table(folder.name, macros, wrappers, instance_of)

    return {
        "results": results,
        "units": units,
        "memories": memories,
        "flop_memories": flop_memories,
        "worst_core": parse_path(sections["worst_core"], "worst_core"),
        "worst_adc": parse_path(sections["worst_adc"], "worst_adc"),
        "endpoints": parse_endpoints(sections["endpoints"], ENDPOINT_LIMIT),
        "layout_estimate": parse_layout_estimate(text),
    }


def unit_of(name):
    return name.split("/", 1)[0] if "/" in name else "port"


# ============================================================================
# Area budget of each unit
# ============================================================================
def parse_budgets(path):
    """Large and small budget of every unit, from the one simple table of the
    document's area budget section."""
    lines = path.read_text().splitlines()
    starts = [i for i, line in enumerate(lines[:-1])
              if line.strip() == BUDGET_TITLE and set(lines[i + 1].strip()) <= set("=-~^")
              and lines[i + 1].strip()]
    if len(starts) != 1:
        raise SummaryError(f"{path}: expected one '{BUDGET_TITLE}' section, found {len(starts)}")
    borders = []
    for i in range(starts[0] + 2, len(lines)):
        if re.fullmatch(r"=+( +=+)+", lines[i].strip()):
            borders.append(i)
            if len(borders) == 3:
                break
        elif borders == [] and re.fullmatch(r"[=\-~^]+", lines[i].strip()) and i > starts[0] + 2:
            break
    if len(borders) != 3:
        raise SummaryError(f"{path}: no budget table in section '{BUDGET_TITLE}'")
    budgets = {}
    for line in lines[borders[1] + 1:borders[2]]:
        if not line.strip():
            continue
        cells = re.split(r"\s{2,}", line.strip())
        if len(cells) != 3:
            raise SummaryError(f"{path}: budget row '{line.strip()}' does not have three columns")
        name = cells[0]
        try:
            large, small = (float(cell.replace(",", "")) for cell in cells[1:])
        except ValueError:
            raise SummaryError(f"{path}: budget row '{line.strip()}' is not numeric") from None
        if name in budgets:
            raise SummaryError(f"{path}: unit {name} has two budget rows")
        budgets[name] = {"large": large, "small": small}
    expected = [instance for instance, _ in UNITS] + [GLUE, "total"]
    if sorted(budgets) != sorted(expected):
        raise SummaryError(f"{path}: budget rows {sorted(budgets)} do not name every unit and the total")
    for build in ("large", "small"):
        total = sum(budgets[name][build] for name in expected[:-1])
        if abs(total - budgets["total"][build]) > 0.5:
            raise SummaryError(f"{path}: {build} budgets add to {total}, the total row says "
                               f"{budgets['total'][build]}")
    if budgets["total"]["small"] > AREA_RATIO_LIMIT * budgets["total"]["large"]:
        raise SummaryError(f"{path}: small budget total is over {AREA_RATIO_LIMIT} of the large one")
    return budgets


def check_budgets(builds, budgets):
    """Lines of the budget table and the list of units over budget."""
    lines = ["unit               build     area (um2)   budget (um2)   use"]
    over = []
    for build_name, build in builds.items():
        for instance, unit in build["units"].items():
            area = unit["std_area"]
            budget = budgets[instance][build_name]
            mark = "" if area <= budget else "  OVER"
            lines.append(f"{instance:18s} {build_name:6s} {area:13.3f} {budget:14.0f} "
                         f"{100 * area / budget:6.1f}%{mark}")
            if area > budget:
                over.append(f"{build_name} {instance}")
    return lines, over


# ============================================================================
# Summary text
# ============================================================================
def write_summary(builds, out, lef_dir, halo, budgets=None):
    lines = []
    add = lines.append

    for name, build in builds.items():
        results = build["results"]
        add(f"==== build {name} ====")
        add(f"standard-cell area (um2)     {results['std_area']:12.3f}")
        add(f"area with macros (um2)       {results['area']:12.3f}")
        add(f"cells                        {int(results['cells']):12d}")
        add(f"flops                        {int(results['registers']):12d}")
        add(f"worst setup slack (ps)       {results['worst_slack']:12.1f}")
        add(f"total negative slack (ps)    {results['total_negative_slack']:12.1f}")
        add(f"layout estimate slack (ps)   {build['layout_estimate']:12.1f}")
        add("")

        add("unit                  cells     area (um2)   share     flops  macros")
        for instance, unit in build["units"].items():
            add(f"{instance:18s} {unit['cells']:8d} {unit['std_area']:14.3f} "
                f"{100 * unit['std_area'] / results['std_area']:6.1f}% {unit['flops']:9d} {unit['macros']:7d}")
        add("")

        for clock in ("core", "adc"):
            path = build[f"worst_{clock}"]
            add(f"worst {clock} path: slack {path['slack']:.1f} ps")
            add(f"  from {path['startpoint']} ({path['launch_clock']})")
            add(f"  to   {path['endpoint']}")
        add("")

        failing = build["endpoints"]
        add(f"failing endpoints            {len(failing):12d}")
        worst_by_unit = {}
        count_by_unit = {}
        for endpoint, slack, start in failing:
            unit = unit_of(endpoint)
            count_by_unit[unit] = count_by_unit.get(unit, 0) + 1
            if unit not in worst_by_unit or slack < worst_by_unit[unit][1]:
                worst_by_unit[unit] = (endpoint, slack, start)
        add("unit           endpoints  worst slack (ps)  worst path")
        for unit, (endpoint, slack, start) in sorted(worst_by_unit.items(), key=lambda item: item[1][1]):
            add(f"{unit:14s} {count_by_unit[unit]:9d} {slack:17.1f}  {start} -> {endpoint}")
        add("")

        memories = build["memories"]
        add("memory                                   port   words  width  macro               tiles  macro bits")
        for row in memories:
            tiles = f"{row['banks']}x{row['slices']}"
            port = "1rw" if row["wrapper"] == "dld_ram_sp" else "1r1w"
            add(f"{row['path']:40s} {port:5s} {row['words']:6d} {row['width']:6d}  {row['macro']:18s} "
                f"{tiles:>6s} {row['macro_bits']:11d}")
        macro_bits = sum(row["macro_bits"] for row in memories)
        macro_count = sum(row["banks"] * row["slices"] for row in memories)
        flop_bits = sum(words * width for _, _, words, width in build["flop_memories"])
        add(f"memories on macros           {len(memories):12d}")
        add(f"macro instances              {macro_count:12d}")
        by_macro = {}
        for row in memories:
            by_macro[row["macro"]] = by_macro.get(row["macro"], 0) + row["banks"] * row["slices"]
        for macro, count in sorted(by_macro.items(), key=lambda item: (-item[1], item[0])):
            add(f"  {macro:26s} {count:12d}")
        if lef_dir is not None:
            sizes = macro_sizes(lef_dir, by_macro)
            footprint = sum(count * sizes[macro][0] * sizes[macro][1] for macro, count in by_macro.items())
            with_halo = sum(count * (sizes[macro][0] + 2 * halo) * (sizes[macro][1] + 2 * halo)
                            for macro, count in by_macro.items())
            add(f"macro area (um2)             {footprint:12.1f}")
            add(f"macro area with {halo:g} um halo   {with_halo:12.1f}")
        add(f"on-chip SRAM (macro bits)    {macro_bits:12d}")
        add(f"memories in flops            {len(build['flop_memories']):12d}")
        add(f"bits of memories in flops    {flop_bits:12d}")
        if name == "large":
            add(f"SRAM within the 1.5 Mbit limit: {'yes' if macro_bits <= SRAM_LIMIT_BITS else 'no'}")
        else:
            add("SRAM limit: none for this build")
        add("")
        build["macro_bits"] = macro_bits

    if "large" in builds and "small" in builds:
        ratio = builds["small"]["results"]["std_area"] / builds["large"]["results"]["std_area"]
        add("==== builds compared ====")
        add(f"small / large standard-cell area  {ratio:8.4f}")
        add(f"target of at most 0.75 met: {'yes' if ratio <= AREA_RATIO_LIMIT else 'no'}")
        add("")

    over_budget = []
    if budgets is not None:
        add("==== area budget ====")
        budget_lines, over_budget = check_budgets(builds, budgets)
        lines.extend(budget_lines)
        add(f"units over budget            {len(over_budget):12d}")

    # Every miss is named, so that one run tells all of them
    misses = []
    if "large" in builds and builds["large"]["macro_bits"] > SRAM_LIMIT_BITS:
        misses.append(f"large build takes {builds['large']['macro_bits']} bits of SRAM, over the limit of "
                      f"{SRAM_LIMIT_BITS}")
    for name, build in builds.items():
        negative = [slack for _, slack, _ in build["endpoints"] if slack < 0]
        if build["results"]["worst_slack"] < 0 or negative:
            misses.append(f"{name} build misses timing: worst setup slack "
                          f"{build['results']['worst_slack']:.1f} ps at {len(negative)} endpoints")
    if "large" in builds and "small" in builds:
        ratio = builds["small"]["results"]["std_area"] / builds["large"]["results"]["std_area"]
        if ratio > AREA_RATIO_LIMIT:
            misses.append(f"small build is {ratio:.4f} of the large build's standard-cell area, "
                          f"over {AREA_RATIO_LIMIT}")
    if over_budget:
        misses.append(f"units over their area budget: {', '.join(over_budget)}")

    part = out.with_suffix(".part")
    part.write_text("\n".join(lines) + "\n")
    failed = out.with_suffix(".failed")
    failed.unlink(missing_ok=True)
    if misses:
        part.replace(failed)
        raise SummaryError(f"{'; '.join(misses)}; the summary is in {failed}")
    part.replace(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--budget", type=Path, help="document that holds the area budget table")
    parser.add_argument("--lef-dir", type=Path, help="folder of the macros' LEF files, for their area")
    parser.add_argument("--halo", type=float, default=2.0, help="keep-out around each macro (um)")
    parser.add_argument("builds", nargs="+")
    args = parser.parse_args()

    try:
        budgets = parse_budgets(args.budget) if args.budget else None
        builds = {name: summarize_build(args.dir / name) for name in args.builds}
        write_summary(builds, args.out, args.lef_dir, args.halo, budgets)
    except (SummaryError, OSError, ValueError) as error:
        args.out.unlink(missing_ok=True)
        print(f"synthesis summary failed: {error}", file=sys.stderr)
        return 1
    print(args.out.read_text(), end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
