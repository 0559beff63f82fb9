#!/usr/bin/env python3
"""Summarize the synthesis and timing results of the sfh_top builds.

A missing file, module or report section is an error, so that a broken step
never shows up as an empty or zero figure.
"""

import argparse
import gzip
import json
import pathlib
import re
import sys

UNITS = ["u_ing_a", "u_ing_b", "u_ing_r", "u_arb", "u_msx", "u_sym", "u_spc", "u_fv", "u_out"]
OPTIONAL_UNITS = {"no_lineb": {"u_ing_b"}}
MACRO_PATTERN = re.compile(r"^fake(ram7?|regfile)_\d+x\d+$")


class SummaryError(Exception):
    pass


def module_key(name):
    return name[1:] if name.startswith("\\") else name


def read_stat(path):
    text = path.read_text()
    start = text.find("\n{")
    if not text.startswith("{") and start < 0:
        raise SummaryError(f"{path} holds no JSON statistics")
    return json.loads(text if text.startswith("{") else text[start + 1:])


def design_totals(path):
    design = read_stat(path).get("design")
    if not design or "num_cells" not in design or "area" not in design:
        raise SummaryError(f"{path} has no design totals")
    return design


def load_stat(path):
    if not path.is_file():
        raise SummaryError(f"missing statistics {path}")
    data = read_stat(path)
    modules = {module_key(k): v for k, v in data.get("modules", {}).items()}
    if "sfh_top" not in modules:
        raise SummaryError(f"{path} has no sfh_top module")
    return modules


def totals(modules, areas, name, cache):
    """Cells, area and macros of a module and everything below it."""
    if name in cache:
        return cache[name]
    cells = 0
    area = 0.0
    macros = {}
    for cell_type, count in modules[name].get("num_cells_by_type", {}).items():
        cell_type = module_key(cell_type)
        if cell_type in modules:
            sub_cells, sub_area, sub_macros = totals(modules, areas, cell_type, cache)
            cells += count * sub_cells
            area += count * sub_area
            for macro, number in sub_macros.items():
                macros[macro] = macros.get(macro, 0) + count * number
        elif cell_type in areas:
            cells += count
            area += count * areas[cell_type]
            if MACRO_PATTERN.match(cell_type):
                macros[cell_type] = macros.get(cell_type, 0) + count
        else:
            raise SummaryError(f"no area for cell type {cell_type} in module {name}")
    cache[name] = (cells, area, macros)
    return cache[name]


def cell_areas(libs_file):
    """Area of each library cell, read from the Liberty files of the build."""
    if not libs_file.is_file():
        raise SummaryError(f"missing liberty list {libs_file}")
    areas = {}
    for lib in libs_file.read_text().split():
        opener = gzip.open if lib.endswith(".gz") else open
        cell = None
        with opener(lib, "rt") as handle:
            for line in handle:
                found = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if found:
                    cell = found.group(1)
                    continue
                found = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if found and cell and cell not in areas:
                    areas[cell] = float(found.group(1))
    if not areas:
        raise SummaryError(f"no cell areas in the files of {libs_file}")
    return areas


def top_instances(netlist):
    """Instance name to module name for the cells of sfh_top."""
    if not netlist.is_file():
        raise SummaryError(f"missing netlist {netlist}")
    text = netlist.read_text()
    match = re.search(r"^module sfh_top\s*\(.*?^endmodule", text, re.M | re.S)
    if not match:
        raise SummaryError(f"{netlist} has no sfh_top module")
    instances = []
    for line in match.group(0).splitlines():
        found = re.match(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($", line)
        if found:
            module, instance = (module_key(x) for x in found.groups())
            instances.append((instance, module))
    return instances


def unit_of(instance):
    """Unit of a cell of sfh_top, also for cells of a flattened unit."""
    return re.split(r"[./]", instance)[0] if instance.startswith("u_") else None


def load_timing(path):
    if not path.is_file():
        raise SummaryError(f"missing timing report {path}")
    report = {"paths": [], "failing_units": {}, "unit_worst": []}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        key = fields[0]
        if key == "worst_setup_slack":
            report["wns"] = float(fields[1])
        elif key == "worst_hold_slack":
            report["hold"] = float(fields[1])
        elif key == "failing_endpoints":
            report["failing"] = int(fields[1])
        elif key == "failing_unit":
            report["failing_units"][fields[1]] = int(fields[2])
        elif key == "path":
            report["paths"].append(fields[2:])
        elif key == "unit_worst":
            report["unit_worst"].append(fields[1:])
        elif key == "loop":
            report["loop"] = fields[1:]
        else:
            raise SummaryError(f"{path}: unparsed line: {line}")
    for section in ("wns", "failing", "loop"):
        if section not in report:
            raise SummaryError(f"{path}: section {section} missing")
    if not report["paths"]:
        raise SummaryError(f"{path}: no worst paths")
    return report


def table(rows, header):
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip()]
    lines.append("  ".join("-" * w for w in widths))
    for row in rows:
        lines.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
    return lines


def summarize(build, folder):
    modules = load_stat(folder / "stat.json")
    instances = top_instances(folder / "sfh_top.v")
    timing = load_timing(folder / "timing.txt")
    areas = cell_areas(folder / "libs.txt")
    cache = {}
    cells, area, macros = totals(modules, areas, "sfh_top", cache)
    if cells == 0 or area <= 0.0:
        raise SummaryError(f"{build}: empty netlist")
    design = design_totals(folder / "stat.json")
    if design["num_cells"] != cells or abs(design["area"] - area) > 1e-3 * area:
        raise SummaryError(f"{build}: {cells} cells, {area:.1f} um2 disagree with Yosys "
                           f"({design['num_cells']} cells, {design['area']:.1f} um2)")

    out = [f"build {build}", ""]
    out.append(f"total cells {cells}, area {area:.1f} um2, macros {sum(macros.values())}")
    for macro in sorted(macros):
        out.append(f"  {macro} x{macros[macro]}")
    out.append("")

    per_unit = {}
    for instance, module in instances:
        unit = unit_of(instance) or "top"
        entry = per_unit.setdefault(unit, [0, 0.0, 0, set()])
        if module in modules:
            unit_cells, unit_area, unit_macros = totals(modules, areas, module, cache)
            entry[3].add(module.split("$")[0])
        else:
            if module not in areas:
                raise SummaryError(f"{build}: no area for cell type {module}")
            unit_cells, unit_area = 1, areas[module]
            unit_macros = {module: 1} if MACRO_PATTERN.match(module) else {}
        entry[0] += unit_cells
        entry[1] += unit_area
        entry[2] += sum(unit_macros.values())

    rows = []
    for unit in UNITS + ["top"]:
        if unit not in per_unit:
            if unit in OPTIONAL_UNITS.get(build, set()) or unit == "top":
                rows.append([unit, "(no cells)", "-", "-", "-"])
                continue
            raise SummaryError(f"{build}: unit instance {unit} not found in sfh_top")
        unit_cells, unit_area, unit_macros, kept = per_unit.pop(unit)
        rows.append([unit, " ".join(sorted(kept)) or "(flattened)", unit_cells,
                     f"{unit_area:.1f}", unit_macros])
    for unit in sorted(per_unit):
        unit_cells, unit_area, unit_macros, kept = per_unit[unit]
        rows.append([unit, " ".join(sorted(kept)) or "(flattened)", unit_cells,
                     f"{unit_area:.1f}", unit_macros])
    if sum(r[2] for r in rows if r[2] != "-") != cells:
        raise SummaryError(f"{build}: unit cells do not add up to {cells}")
    out += table(rows, ["instance", "kept modules", "cells", "area um2", "macros"])
    out.append("")

    out.append(f"worst setup slack {timing['wns']:.1f} ps, "
               f"{timing['failing']} failing endpoints")
    if "hold" in timing:
        out.append(f"worst hold slack {timing['hold']:.1f} ps (before clock tree, information only)")
    loop = timing["loop"]
    out.append(f"fv update loop slack {loop[0]} ps, depth {loop[1]}, {loop[3]} -> {loop[4]}")
    out.append("")

    rows = [[i + 1] + p for i, p in enumerate(timing["paths"])]
    out += table(rows, ["rank", "slack ps", "depth", "units", "startpoint", "endpoint"])
    out.append("")

    if timing["unit_worst"]:
        rows = [[u[0], timing["failing_units"].get(u[0], 0)] + u[1:] for u in timing["unit_worst"]]
        out += table(rows, ["end unit", "failing", "slack ps", "depth", "units", "startpoint",
                            "endpoint"])
        out.append("")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("builds", nargs="+", help="name=folder")
    args = parser.parse_args()

    lines = []
    try:
        for spec in args.builds:
            build, folder = spec.split("=", 1)
            lines += summarize(build, pathlib.Path(folder))
    except SummaryError as error:
        print(f"summary: {error}", file=sys.stderr)
        return 1
    args.output.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
