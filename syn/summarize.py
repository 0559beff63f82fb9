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
FLOW_STEPS = ["1_1_yosys_canonicalize", "1_2_yosys", "1_synth"]
MACRO_PATTERN = re.compile(r"^fake(ram7?|regfile)_\d+x\d+$")
UNIT_MODULES = {"ing_r": "sfh_ing"}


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


def load_stat(path, top="sfh_top"):
    if not path.is_file():
        raise SummaryError(f"missing statistics {path}")
    data = read_stat(path)
    modules = {module_key(k): v for k, v in data.get("modules", {}).items()}
    if top not in modules:
        raise SummaryError(f"{path} has no {top} module")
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


def netlist_modules(netlist, known):
    """Child instances (instance, module) of each module of the netlist."""
    if not netlist.is_file():
        raise SummaryError(f"missing netlist {netlist}")
    children = {}
    for match in re.finditer(r"^module (\\\S+|[A-Za-z_][\w$]*)\s*\(.*?^endmodule", netlist.read_text(),
                             re.M | re.S):
        found = []
        for line in match.group(0).splitlines():
            cell = re.match(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($", line)
            if cell:
                module, instance = (module_key(x) for x in cell.groups())
                found.append((instance, module))
        children[module_key(match.group(1))] = found
    if "sfh_top" not in children:
        raise SummaryError(f"{netlist} has no sfh_top module")
    return children


def ram_wrappers(children, module="sfh_top", path=""):
    """Instance paths of the RAM wrappers below a module."""
    found = []
    for instance, child in children.get(module, []):
        child_path = f"{path}/{instance}" if path else instance
        if child.startswith(("sfh_ram_sp", "sfh_ram_1r1w")):
            found.append(child_path)
        elif child in children:
            found += ram_wrappers(children, child, child_path)
    return found


def unit_of(name, units):
    """Top-level instance that a cell or pin lies in, or top."""
    first = name.split("/")[0]
    return first if "/" in name and first in units else "top"


STAGES = ("repair_design", "repair_timing")


def load_timing(path, loop=True):
    if not path.is_file():
        raise SummaryError(f"missing timing report {path}")
    report = {"cells": {}, "slack": {s: {} for s in STAGES}, "paths": {s: [] for s in STAGES},
              "loop": {}}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        key = fields[0]
        try:
            if key == "synthesized" and len(fields) == 4:
                report["synthesized"] = (int(fields[1]), float(fields[2]), float(fields[3]))
            elif key in STAGES and len(fields) == 3:
                report[key] = (float(fields[1]), float(fields[2]))
            elif key == "repaired" and len(fields) == 3:
                report["repaired"] = (int(fields[1]), float(fields[2]))
            elif key == "cells" and len(fields) == 5:
                report["cells"][fields[1]] = (int(fields[2]), float(fields[3]), int(fields[4]))
            elif key == "slack" and len(fields) == 5 and fields[1] in STAGES:
                report["slack"][fields[1]][fields[2]] = (float(fields[3]), int(fields[4]))
            elif key == "path" and len(fields) == 7 and fields[1] in STAGES:
                if int(fields[2]) != len(report["paths"][fields[1]]) + 1:
                    raise ValueError
                report["paths"][fields[1]].append((float(fields[3]), int(fields[4]), fields[5], fields[6]))
            elif key == "loop" and loop and len(fields) == 6 and fields[1] in STAGES:
                report["loop"][fields[1]] = (float(fields[2]), int(fields[3]), fields[4], fields[5])
            else:
                raise ValueError
        except ValueError:
            raise SummaryError(f"{path}: unparsed line: {line}") from None
    for section in ("synthesized", "repaired") + STAGES:
        if section not in report:
            raise SummaryError(f"{path}: section {section} missing")
    if not report["cells"]:
        raise SummaryError(f"{path}: section cells missing")
    for stage in STAGES:
        if not report["slack"][stage]:
            raise SummaryError(f"{path}: section slack of {stage} missing")
        if len(report["paths"][stage]) != 10:
            raise SummaryError(f"{path}: {len(report['paths'][stage])} paths after {stage}, not 10")
        if loop and stage not in report["loop"]:
            raise SummaryError(f"{path}: section loop of {stage} missing")
    return report


def load_time(path):
    """Wall-clock time and peak memory from a GNU time -v report."""
    if not path.is_file():
        raise SummaryError(f"missing time report {path}")
    text = path.read_text()
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not wall or not peak or not status:
        raise SummaryError(f"{path}: no run time or peak memory")
    if status.group(1) != "0":
        raise SummaryError(f"{path}: step exited with status {status.group(1)}")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(peak.group(1)) / 1024 / 1024


def load_flow_logs(folder):
    """Wall-clock time and peak memory of the flow's synthesis steps, from their own logs."""
    seconds = 0.0
    peak = 0.0
    for step in FLOW_STEPS:
        path = folder / f"{step}.log"
        if not path.is_file():
            raise SummaryError(f"missing flow log {path}")
        found = re.search(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                          path.read_text())
        if not found:
            raise SummaryError(f"{path}: no run time or peak memory")
        step_seconds = 0.0
        for part in found.group(1).split(":"):
            step_seconds = step_seconds * 60 + float(part)
        seconds += step_seconds
        peak = max(peak, int(found.group(2)) / 1024 / 1024)
    return seconds, peak


def table(rows, header):
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip()]
    lines.append("  ".join("-" * w for w in widths))
    for row in rows:
        lines.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
    return lines


def slack_text(value):
    return "-" if value is None else f"{value:.1f}"


def checked_totals(label, folder, modules, areas, top, timing, cache):
    """Cells, area and macros below top, agreeing with the Yosys totals and OpenROAD's read."""
    cells, area, macros = totals(modules, areas, top, cache)
    if cells == 0 or area <= 0.0:
        raise SummaryError(f"{label}: empty netlist")
    design = design_totals(folder / "stat.json")
    if design["num_cells"] != cells or abs(design["area"] - area) > 1e-3 * area:
        raise SummaryError(f"{label}: {cells} cells, {area:.1f} um2 disagree with Yosys "
                           f"({design['num_cells']} cells, {design['area']:.1f} um2)")
    or_cells, or_area, or_wns = timing["synthesized"]
    if or_cells != cells or abs(or_area - area) > 1e-3 * area:
        raise SummaryError(f"{label}: OpenROAD reads {or_cells} cells, {or_area:.1f} um2, "
                           f"Yosys counts {cells} cells, {area:.1f} um2")
    return cells, area, macros, or_wns


def summarize(build, folder):
    modules = load_stat(folder / "stat.json")
    children = netlist_modules(folder / "sfh_top.v", modules)
    timing = load_timing(folder / "timing.txt")
    areas = cell_areas(folder / "libs.txt")
    cache = {}
    cells, area, macros, or_wns = checked_totals(build, folder, modules, areas, "sfh_top", timing,
                                                 cache)

    # synthesized cells of each top-level instance
    def new_entry():
        return {"synth": 0, "cells": 0, "area": 0.0, "macros": 0,
                "slack": {stage: None for stage in STAGES}, "failing": 0}

    per_unit = {}
    kept = {}
    for instance, module in children["sfh_top"]:
        unit = instance if instance.startswith("u_") else "top"
        entry = per_unit.setdefault(unit, new_entry())
        if module in modules:
            entry["synth"] += totals(modules, areas, module, cache)[0]
            kept.setdefault(unit, set()).add(module.split("$")[0])
        elif module in areas:
            entry["synth"] += 1
        else:
            raise SummaryError(f"{build}: no area for cell type {module}")
    units = {u for u in per_unit if u != "top"}
    per_unit.setdefault("top", new_entry())

    # repaired cells, worst slack and failing endpoints of each top-level instance
    for parent, (unit_cells, unit_area, unit_macros) in timing["cells"].items():
        entry = per_unit.setdefault(unit_of(parent + "/cell", units), new_entry())
        entry["cells"] += unit_cells
        entry["area"] += unit_area
        entry["macros"] += unit_macros
    for stage in STAGES:
        for parent, (slack, failing) in timing["slack"][stage].items():
            entry = per_unit.setdefault(unit_of(parent + "/cell", units), new_entry())
            worst = entry["slack"][stage]
            entry["slack"][stage] = slack if worst is None else min(worst, slack)
            if stage == STAGES[-1]:
                entry["failing"] += failing

    repaired_cells, repaired_area = timing["repaired"]
    if sum(e["cells"] for e in per_unit.values()) != repaired_cells:
        raise SummaryError(f"{build}: unit cells do not add up to {repaired_cells}")
    if sum(e["macros"] for e in per_unit.values()) != sum(macros.values()):
        raise SummaryError(f"{build}: unit macros do not add up to {sum(macros.values())}")

    out = [f"build {build}", ""]
    synth_time, synth_memory = load_flow_logs(folder / "logs" / "asap7" / f"sfh_{build}" / "base")
    repair_time, repair_memory = load_time(folder / "repair.time")
    out.append(f"flow synthesis {synth_time / 60:.1f} min, peak memory {synth_memory:.1f} GB")
    out.append(f"buffering and timing {repair_time / 60:.1f} min, peak memory {repair_memory:.1f} GB")
    out.append(f"synthesized {cells} cells, {area:.1f} um2, macros {sum(macros.values())}")
    for macro in sorted(macros):
        out.append(f"  {macro} x{macros[macro]}")
    out.append(f"repaired {repaired_cells} cells, {repaired_area:.1f} um2")
    out.append(f"worst setup slack {or_wns:.1f} ps unbuffered")
    for stage in STAGES:
        out.append(f"worst setup slack {timing[stage][0]:.1f} ps after {stage} "
                   f"(total negative slack {timing[stage][1]:.1f} ps)")
    for stage in STAGES:
        loop = timing["loop"][stage]
        out.append(f"fv update loop after {stage}: slack {loop[0]:.1f} ps, depth {loop[1]}, "
                   f"{loop[2]} -> {loop[3]}")
    out.append("")

    expected = UNITS + ["top"]
    rows = []
    for unit in expected + sorted(set(per_unit) - set(expected)):
        if unit not in per_unit or per_unit[unit]["cells"] == 0:
            if unit in OPTIONAL_UNITS.get(build, set()) or unit == "top":
                rows.append([unit, "(no cells)", "-", "-", "-", "-", "-", "-", "-"])
                continue
            raise SummaryError(f"{build}: unit instance {unit} not found")
        entry = per_unit[unit]
        for stage in STAGES:
            if entry["slack"][stage] is None and unit != "top":
                raise SummaryError(f"{build}: no timed endpoint in {unit} after {stage}")
        rows.append([unit, " ".join(sorted(kept.get(unit, []))) or "-", entry["synth"],
                     entry["cells"], f"{entry['area']:.1f}", entry["macros"]] +
                    [slack_text(entry["slack"][stage]) for stage in STAGES] + [entry["failing"]])
    out += table(rows, ["instance", "kept modules", "synth cells", "cells", "area um2", "macros",
                        "wns design ps", "wns timing ps", "failing"])
    out.append("")

    rows = []
    final = timing["slack"][STAGES[-1]]
    for wrapper in ram_wrappers(children):
        inside = [p for p in final if p == wrapper or p.startswith(wrapper + "/")]
        if not inside:
            raise SummaryError(f"{build}: no timed endpoint in RAM wrapper {wrapper}")
        wrapper_cells = sum(v[0] for p, v in timing["cells"].items()
                            if p == wrapper or p.startswith(wrapper + "/"))
        wrapper_macros = sum(v[2] for p, v in timing["cells"].items()
                             if p == wrapper or p.startswith(wrapper + "/"))
        rows.append([wrapper, wrapper_cells, wrapper_macros,
                     f"{min(final[p][0] for p in inside):.1f}", sum(final[p][1] for p in inside)])
    if not rows:
        raise SummaryError(f"{build}: no RAM wrapper found in the netlist")
    out += table(rows, ["RAM wrapper", "cells", "macros", "wns ps", "failing"])
    out.append("")

    for stage in STAGES:
        out.append(f"ten worst paths after {stage}")
        rows = [[i + 1, f"{p[0]:.1f}", p[1], unit_of(p[2], units), unit_of(p[3], units), p[2], p[3]]
                for i, p in enumerate(timing["paths"][stage])]
        out += table(rows, ["rank", "slack ps", "depth", "from", "to", "startpoint", "endpoint"])
        out.append("")
    return out


def summarize_unit(name, folder):
    """Figures of one unit synthesized as its own design, and its row of the unit table."""
    variant, unit = name.split(":", 1)
    top = UNIT_MODULES.get(unit, f"sfh_{unit}")
    modules = load_stat(folder / "stat.json", top)
    timing = load_timing(folder / "timing.txt", loop=unit == "fv")
    areas = cell_areas(folder / "libs.txt")
    cells, area, macros, or_wns = checked_totals(name, folder, modules, areas, top, timing, {})
    repaired_cells, repaired_area = timing["repaired"]
    if sum(v[0] for v in timing["cells"].values()) != repaired_cells:
        raise SummaryError(f"{name}: module cells do not add up to {repaired_cells}")
    if sum(v[2] for v in timing["cells"].values()) != sum(macros.values()):
        raise SummaryError(f"{name}: module macros do not add up to {sum(macros.values())}")
    final = STAGES[-1]
    failing = sum(v[1] for v in timing["slack"][final].values())
    worst = min(v[0] for v in timing["slack"][final].values())
    if abs(worst - timing[final][0]) > 0.1:
        raise SummaryError(f"{name}: worst endpoint {worst:.1f} ps, design {timing[final][0]:.1f} ps")

    synth_time, synth_memory = load_flow_logs(folder / "logs" / "asap7" / f"{top}_{variant.split('-')[-1]}" / "base")
    repair_time, repair_memory = load_time(folder / "repair.time")
    out = [f"unit {unit} ({variant})", ""]
    out.append(f"flow synthesis {synth_time / 60:.1f} min, peak memory {synth_memory:.1f} GB")
    out.append(f"buffering and timing {repair_time / 60:.1f} min, peak memory {repair_memory:.1f} GB")
    out.append(f"synthesized {cells} cells, {area:.1f} um2, macros {sum(macros.values())}")
    out.append(f"repaired {repaired_cells} cells, {repaired_area:.1f} um2")
    out.append(f"worst setup slack {or_wns:.1f} ps unbuffered")
    for stage in STAGES:
        out.append(f"worst setup slack {timing[stage][0]:.1f} ps after {stage} "
                   f"(total negative slack {timing[stage][1]:.1f} ps)")
    for stage in timing["loop"]:
        loop = timing["loop"][stage]
        out.append(f"fv update loop after {stage}: slack {loop[0]:.1f} ps, depth {loop[1]}, "
                   f"{loop[2]} -> {loop[3]}")
    out.append(f"failing endpoints {failing}")
    out.append("")
    for stage in STAGES:
        out.append(f"ten worst paths after {stage}")
        rows = [[i + 1, f"{p[0]:.1f}", p[1], p[2], p[3]] for i, p in enumerate(timing["paths"][stage])]
        out += table(rows, ["rank", "slack ps", "depth", "startpoint", "endpoint"])
        out.append("")
    row = [unit, variant, cells, repaired_cells, f"{repaired_area:.1f}", sum(macros.values()),
           f"{timing[STAGES[0]][0]:.1f}", f"{timing[final][0]:.1f}", f"{timing[final][1]:.1f}", failing,
           timing["paths"][final][0][1]]
    return out, row


TOP_STAGES = ("stitched", "repaired")


def load_top(path):
    """Figures of the hierarchical block, written by syn/top.tcl."""
    if not path.is_file():
        raise SummaryError(f"missing timing report {path}")
    report = {"cells": {s: {} for s in TOP_STAGES}, "slack": {s: {} for s in TOP_STAGES},
              "design": {}, "violations": {}, "crossing": [], "paths": []}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        key = fields[0]
        try:
            if key == "cells" and len(fields) == 6 and fields[1] in TOP_STAGES:
                report["cells"][fields[1]][fields[2]] = (int(fields[3]), float(fields[4]), int(fields[5]))
            elif key == "slack" and len(fields) == 5 and fields[1] in TOP_STAGES:
                report["slack"][fields[1]][fields[2]] = (float(fields[3]), int(fields[4]))
            elif key == "design" and len(fields) == 4 and fields[1] in TOP_STAGES:
                report["design"][fields[1]] = (float(fields[2]), float(fields[3]))
            elif key == "violations" and len(fields) == 4 and fields[1] in TOP_STAGES:
                report["violations"][fields[1]] = (int(fields[2]), int(fields[3]))
            elif key in STAGES and len(fields) == 3:
                report[key] = (float(fields[1]), float(fields[2]))
            elif key == "runtime" and len(fields) == 3 and fields[1] == "repair":
                report["runtime"] = int(fields[2])
            elif key == "crossing" and len(fields) == 5 and fields[4] == "none":
                report["crossing"].append((fields[1], fields[2], int(fields[3]), None))
            elif key == "crossing" and len(fields) == 8:
                report["crossing"].append((fields[1], fields[2], int(fields[3]),
                                           (float(fields[4]), int(fields[5]), fields[6], fields[7])))
            elif key == "path" and len(fields) == 6:
                if int(fields[1]) != len(report["paths"]) + 1:
                    raise ValueError
                report["paths"].append((float(fields[2]), int(fields[3]), fields[4], fields[5]))
            else:
                raise ValueError
        except ValueError:
            raise SummaryError(f"{path}: unparsed line: {line}") from None
    for section in STAGES + ("runtime",):
        if section not in report:
            raise SummaryError(f"{path}: section {section} missing")
    for stage in TOP_STAGES:
        for section in ("cells", "slack", "design", "violations"):
            if stage not in report[section] or not report[section][stage]:
                raise SummaryError(f"{path}: section {section} of {stage} missing")
    if not report["crossing"]:
        raise SummaryError(f"{path}: section crossing missing")
    if len(report["paths"]) != 10:
        raise SummaryError(f"{path}: {len(report['paths'])} worst paths, not 10")
    return report


def summarize_top(build, folder, units):
    """Figures of sfh_top stitched from the buffered unit netlists, before and after the block's own repair."""
    report = load_top(folder / "timing.txt")
    top_time, top_memory = load_time(folder / "top.time")
    stitched = report["cells"]["stitched"]
    for instance, unit_folder in units.items():
        if instance not in stitched:
            raise SummaryError(f"{build}: no cells of {instance} in the block")
        cells, area, _ = stitched[instance]
        repaired_cells, repaired_area = load_timing(unit_folder / "timing.txt",
                                                    loop=unit_folder.name == "fv")["repaired"]
        if cells != repaired_cells or abs(area - repaired_area) > 1e-3 * repaired_area:
            raise SummaryError(f"{build}: {instance} holds {cells} cells, {area:.1f} um2, its unit run "
                               f"{repaired_cells} cells, {repaired_area:.1f} um2")
    extra = set(stitched) - set(units) - {".", "u_rst_sync"}
    if extra:
        raise SummaryError(f"{build}: cells outside the units: {' '.join(sorted(extra))}")
    extra = set(report["cells"]["repaired"]) - set(stitched)
    if extra:
        raise SummaryError(f"{build}: repaired cells outside the stitched instances: {' '.join(sorted(extra))}")
    for stage in TOP_STAGES:
        worst = min(v[0] for v in report["slack"][stage].values())
        if abs(worst - report["design"][stage][0]) > 0.1:
            raise SummaryError(f"{build}: worst endpoint {worst:.1f} ps, design {report['design'][stage][0]:.1f} ps "
                               f"{stage}")

    out = [f"block {build}, buffered unit netlists stitched, then repaired as a whole", ""]
    out.append(f"load, repair and timing {top_time / 60:.1f} min, peak memory {top_memory:.1f} GB, "
               f"repair alone {report['runtime'] / 60:.1f} min")
    labels = {"stitched": "stitched, before block repair", "repaired": "after block repair"}
    for stage in TOP_STAGES:
        wns, tns = report["design"][stage]
        failing = sum(v[1] for v in report["slack"][stage].values())
        slew, capacitance = report["violations"][stage]
        out.append(f"{labels[stage]}: worst setup slack {wns:.1f} ps, total negative slack {tns:.1f} ps, "
                   f"failing endpoints {failing}, max slew violations {slew}, max capacitance violations "
                   f"{capacitance}")
    for stage in STAGES:
        out.append(f"worst setup slack {report[stage][0]:.1f} ps after block {stage} "
                   f"(total negative slack {report[stage][1]:.1f} ps)")
    out.append("")

    rows = []
    repaired = report["cells"]["repaired"]
    for instance in sorted(set(stitched) | set(repaired)):
        before = stitched.get(instance, (0, 0.0, 0))
        after = repaired.get(instance, (0, 0.0, 0))
        row = [instance, before[0], after[0], f"{before[1]:.1f}", f"{after[1]:.1f}", after[2]]
        for stage in TOP_STAGES:
            slack, failing = report["slack"][stage].get(instance, (None, 0))
            row += [slack_text(slack), failing]
        rows.append(row)
    total_before = [sum(v[i] for v in stitched.values()) for i in range(3)]
    total_after = [sum(v[i] for v in repaired.values()) for i in range(3)]
    row = ["total", total_before[0], total_after[0], f"{total_before[1]:.1f}", f"{total_after[1]:.1f}",
           total_after[2]]
    for stage in TOP_STAGES:
        row += [f"{report['design'][stage][0]:.1f}", sum(v[1] for v in report["slack"][stage].values())]
    rows.append(row)
    out += table(rows, ["instance", "cells stitched", "cells repaired", "area stitched um2", "area repaired um2",
                        "macros", "wns stitched ps", "failing", "wns repaired ps", "failing"])
    for stage in TOP_STAGES:
        if "port" in report["slack"][stage]:
            out.append(f"output ports, {labels[stage]}: worst slack {report['slack'][stage]['port'][0]:.1f} ps")
    out.append("")
    out.append("worst path from one instance into another, after block repair")
    rows = []
    for source, target, nets, path in sorted(report["crossing"], key=lambda c: 1e30 if c[3] is None else c[3][0]):
        if path is None:
            rows.append([source, target, nets, "-", "-", "-", "-"])
        else:
            rows.append([source, target, nets, f"{path[0]:.1f}", path[1], path[2], path[3]])
    out += table(rows, ["from", "to", "nets", "slack ps", "depth", "startpoint", "endpoint"])
    out.append("")
    out.append("ten worst paths after block repair")
    rows = [[i + 1, f"{p[0]:.1f}", p[1], p[2], p[3]] for i, p in enumerate(report["paths"])]
    out += table(rows, ["rank", "slack ps", "depth", "startpoint", "endpoint"])
    out.append("")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--units", action="store_true", help="folders hold units, named build:unit")
    parser.add_argument("--top", action="store_true",
                        help="the first folder holds the stitched block, the others instance=unit folder")
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("builds", nargs="+", help="name=folder")
    args = parser.parse_args()

    lines = []
    try:
        if args.top:
            build, folder = args.builds[0].split("=", 1)
            units = {i: pathlib.Path(f) for i, f in (spec.split("=", 1) for spec in args.builds[1:])}
            lines = summarize_top(build, pathlib.Path(folder), units)
        elif args.units:
            rows = []
            details = []
            for spec in args.builds:
                name, folder = spec.split("=", 1)
                if ":" not in name:
                    raise SummaryError(f"unit folder {spec} is not named build:unit")
                unit_lines, row = summarize_unit(name, pathlib.Path(folder))
                details += unit_lines
                rows.append(row)
            lines = table(rows, ["unit", "build", "synth cells", "cells", "area um2", "macros",
                                 "wns design ps", "wns timing ps", "tns ps", "failing", "depth"])
            lines += [""] + details
        else:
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
