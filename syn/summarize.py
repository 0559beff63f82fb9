#!/usr/bin/env python3
"""Summarize the unit runs and the stitched blocks from the reports of syn/repair.tcl and syn/top.tcl."""

import argparse
import json
import pathlib
import re
import sys

UNIT_STAGES = ("synthesized", "repair_design", "repair_timing")
TOP_STAGES = ("stitched", "repaired")
TOP_CHECKS = {"stitched": {"setup": "WC", "hold": "BC"},
              "repaired": {"setup": "WC", "hold": "BC", "recovery": "WC", "removal": "BC"}}
PATH = (float, int, str, str)

# first word of a report line, then the type of each further field; a first word of
# "slack" in a unit report and in a block report differ by their field count
LINES = {
    "cells": [(str, int, int, float), (str, str, int, int, float)],
    "slack": [(str, float, float, int), (str, str, float, int)],
    "path": [(str, int) + PATH],
    "loop": [(str,) + PATH],
    "design": [(str, float, float, int, int)],
    "runtime": [(str, int)],
    "crossing": [(str, str, int, str), (str, str, int) + PATH],
    "crossing_hold": [(str, str, int, str), (str, str, int) + PATH],
    "check": [(str, str, str, float, float, int, float)],
}


class SummaryError(Exception):
    pass


def read_lines(path):
    """Every line of a report as its first word and typed fields, in order."""
    if not path.is_file():
        raise SummaryError(f"missing report {path}")
    parsed = []
    for line in path.read_text().splitlines():
        words = line.split()
        for types in LINES.get(words[0] if words else "", []):
            if len(types) == len(words) - 1:
                try:
                    parsed.append((words[0], [kind(word) for kind, word in zip(types, words[1:])]))
                    break
                except ValueError:
                    pass
        else:
            raise SummaryError(f"{path}: unparsed line: {line}")
    return parsed


def select(parsed, key, path, count=None):
    found = [fields for word, fields in parsed if word == key]
    if not found or (count is not None and len(found) != count):
        raise SummaryError(f"{path}: {len(found)} {key} lines")
    return found


def run_time(path):
    """Minutes and peak GB of a GNU time -v report, or of the flow's own step logs."""
    if path.is_dir():
        minutes = 0.0
        peak = 0.0
        for log in ("1_1_yosys_canonicalize", "1_2_yosys"):
            text = (path / f"{log}.log").read_text() if (path / f"{log}.log").is_file() else ""
            found = re.search(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", text)
            if not found:
                raise SummaryError(f"{path}/{log}.log: no run time or peak memory")
            minutes += sum(float(part) * 60 ** index
                           for index, part in enumerate(reversed(found.group(1).split(":")))) / 60
            peak = max(peak, int(found.group(2)) / 2**20)
        return minutes, peak
    text = path.read_text() if path.is_file() else ""
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not peak or "Exit status: 0" not in text:
        raise SummaryError(f"{path}: no run time, no peak memory or a failed step")
    seconds = sum(float(part) * 60 ** index for index, part in enumerate(reversed(wall.group(1).split(":"))))
    return seconds / 60, int(peak.group(1)) / 2**20


def table(rows, header):
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    return ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
            for row in [header, ["-" * width for width in widths]] + rows]


def path_rows(paths):
    return table([[rank + 1, f"{p[0]:.1f}", p[1], p[2], p[3]] for rank, p in enumerate(paths)],
                 ["rank", "slack ps", "depth", "startpoint", "endpoint"])


def summarize_unit(name, folder):
    """Figures of one unit synthesized as its own design, and its row of the unit table."""
    build, unit = name.split(":", 1)
    report = folder / "timing.txt"
    parsed = read_lines(report)
    cells = {fields[0]: fields[1:] for fields in select(parsed, "cells", report, 2)}
    slack = {fields[0]: fields[1:] for fields in select(parsed, "slack", report, 3)}
    if set(cells) != {"synthesized", "repaired"} or set(slack) != set(UNIT_STAGES):
        raise SummaryError(f"{report}: cells or slack lines of the wrong stages")
    paths = {stage: [f[2:] for f in select(parsed, "path", report) if f[0] == stage] for stage in UNIT_STAGES}
    if any(len(stage_paths) != 10 for stage_paths in paths.values()):
        raise SummaryError(f"{report}: not ten paths after every stage")
    loops = [fields for word, fields in parsed if word == "loop"]
    if len(loops) != (3 if unit == "fv" else 0):
        raise SummaryError(f"{report}: {len(loops)} loop lines")

    stat = json.loads(re.sub(r"^[^{]*", "", (folder / "stat.json").read_text(), count=1)).get("design", {})
    synthesized = cells["synthesized"]
    if stat.get("num_cells") != synthesized[0] or abs(stat.get("area", 0) - synthesized[2]) > 1e-3 * synthesized[2]:
        raise SummaryError(f"{name}: OpenROAD reads {synthesized[0]} cells, {synthesized[2]:.1f} um2, Yosys "
                           f"counts {stat.get('num_cells')} cells, {stat.get('area')} um2")

    synth_minutes, synth_peak = run_time(next(folder.glob("logs/asap7/*/base"), folder / "logs"))
    repair_minutes, repair_peak = run_time(folder / "repair.time")
    repaired = cells["repaired"]
    lines = [f"unit {unit} ({build})", "",
             f"flow synthesis {synth_minutes:.1f} min, peak {synth_peak:.1f} GB; "
             f"buffering and timing {repair_minutes:.1f} min, peak {repair_peak:.1f} GB",
             f"synthesized {synthesized[0]} cells, {synthesized[2]:.1f} um2, {synthesized[1]} macros",
             f"repaired {repaired[0]} cells, {repaired[2]:.1f} um2"]
    for stage in UNIT_STAGES:
        wns, tns, failing = slack[stage]
        lines.append(f"after {stage}: worst setup slack {wns:.1f} ps, total {tns:.1f} ps, {failing} failing")
    for stage, *loop in loops:
        lines.append(f"fv update loop after {stage}: slack {loop[0]:.1f} ps, depth {loop[1]}, {loop[2]} -> {loop[3]}")
    for stage in UNIT_STAGES[1:]:
        lines += ["", f"ten worst paths after {stage}"] + path_rows(paths[stage])
    final = slack["repair_timing"]
    row = [unit, build, synthesized[0], repaired[0], f"{repaired[2]:.1f}", repaired[1],
           f"{slack['repair_design'][0]:.1f}", f"{final[0]:.1f}", f"{final[1]:.1f}", final[2],
           paths["repair_timing"][0][1]]
    return lines + [""], row


def summarize_top(build, folder, units):
    """Figures of sfh_top stitched from the buffered unit netlists, before and after the block's own repair."""
    report = folder / "timing.txt"
    parsed = read_lines(report)
    cells = {stage: {} for stage in TOP_STAGES}
    for stage, unit, *entry in select(parsed, "cells", report):
        cells[stage][unit] = entry
    slack = {stage: {} for stage in TOP_STAGES}
    for stage, unit, *entry in select(parsed, "slack", report):
        slack[stage][unit] = entry
    design = {fields[0]: fields[1:] for fields in select(parsed, "design", report, 2)}
    labels = ["repaired"] + [f"{stage}-{check}" for stage, checks in TOP_CHECKS.items() for check in checks]
    paths = {label: [f[2:] for f in select(parsed, "path", report) if f[0] == label] for label in labels}
    if any(len(label_paths) != 10 for label_paths in paths.values()):
        raise SummaryError(f"{report}: not ten paths of every check")
    checks = {stage: {} for stage in TOP_CHECKS}
    for stage, check, *entry in select(parsed, "check", report):
        checks.setdefault(stage, {})[check] = entry
    if {stage: {check: entry[0] for check, entry in found.items()} for stage, found in checks.items()} != TOP_CHECKS:
        raise SummaryError(f"{report}: check lines of the wrong stages, checks or corners")
    crossings = select(parsed, "crossing", report)
    hold_crossings = select(parsed, "crossing_hold", report, len(crossings))
    runtime = select(parsed, "runtime", report, 1)[0][1]
    if set(design) != set(TOP_STAGES) or not all(cells.values()) or not all(slack.values()):
        raise SummaryError(f"{report}: a stage lacks its cells, slack or design lines")

    # each instance as stitched holds exactly the cells of its unit run
    for instance, unit_folder in units.items():
        unit_cells = [f for w, f in read_lines(unit_folder / "timing.txt") if w == "cells" and f[0] == "repaired"]
        stitched = cells["stitched"].get(instance)
        if not stitched or not unit_cells or stitched[0] != unit_cells[0][1]:
            raise SummaryError(f"{build}: {instance} holds {stitched and stitched[0]} cells, its unit run "
                               f"{unit_cells and unit_cells[0][1]}")
    extra = set(cells["stitched"]) - set(units) - {".", "u_rst_sync"}
    if extra:
        raise SummaryError(f"{build}: cells outside the units: {' '.join(sorted(extra))}")

    minutes, peak = run_time(folder / "top.time")
    lines = [f"block {build}, buffered unit netlists stitched, then repaired as a whole", "",
             f"load, repair and timing {minutes:.1f} min, peak {peak:.1f} GB, repair alone {runtime / 60:.1f} min"]
    for stage in TOP_STAGES:
        wns, tns, slew, capacitance = design[stage]
        failing = sum(entry[1] for entry in slack[stage].values())
        lines.append(f"{stage}: worst setup slack {wns:.1f} ps, total {tns:.1f} ps, {failing} failing, "
                     f"{slew} slew and {capacitance} capacitance violations")
    rows = []
    for instance in sorted(set(cells["stitched"]) | set(cells["repaired"])):
        before = cells["stitched"].get(instance, [0, 0, 0.0])
        after = cells["repaired"].get(instance, [0, 0, 0.0])
        row = [instance, before[0], after[0], after[1], f"{before[2]:.1f}", f"{after[2]:.1f}"]
        for stage in TOP_STAGES:
            wns, failing = slack[stage].get(instance, [None, 0])
            row += ["-" if wns is None else f"{wns:.1f}", failing]
        rows.append(row)
    totals = [sum(entry[i] for entry in cells[stage].values()) for stage in TOP_STAGES for i in range(3)]
    rows.append(["total", totals[0], totals[3], totals[4], f"{totals[2]:.1f}", f"{totals[5]:.1f}",
                 f"{design['stitched'][0]:.1f}", sum(e[1] for e in slack["stitched"].values()),
                 f"{design['repaired'][0]:.1f}", sum(e[1] for e in slack["repaired"].values())])
    lines += [""] + table(rows, ["instance", "cells stitched", "cells repaired", "macros", "area stitched um2",
                                 "area repaired um2", "wns stitched ps", "failing", "wns repaired ps", "failing"])
    lines += ["", "checks with the ideal clock, as stitched (data pins only) and after block repair"]
    lines += table([[stage, check, corner, f"{wns:.1f}", f"{tns:.1f}", failing, f"{arrival:.1f}"]
                    for stage, found in checks.items() for check, (corner, wns, tns, failing, arrival) in found.items()],
                   ["stage", "check", "corner", "worst slack ps", "total ps", "failing", "arrival on worst path ps"])
    for title, found in (("setup at WC", crossings), ("hold at BC", hold_crossings)):
        rows = [[c[0], c[1], c[2]] + (["-"] * 4 if len(c) == 4 else [f"{c[3]:.1f}", c[4], c[5], c[6]])
                for c in sorted(found, key=lambda c: 1e30 if len(c) == 4 else c[3])]
        lines += ["", f"worst path from one instance into another, {title}, after block repair"]
        lines += table(rows, ["from", "to", "nets", "slack ps", "depth", "startpoint", "endpoint"])
    lines += ["", "ten worst paths after block repair"] + path_rows(paths["repaired"])
    for label in labels[1:]:
        stage, check = label.split("-")
        lines += ["", f"ten worst {check} paths, {stage}"] + path_rows(paths[label])
    return lines + [""]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", action="store_true",
                        help="the first folder holds the stitched block, the others are instance=unit folder")
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("folders", nargs="+", help="build:unit=folder, or build=folder with --top")
    args = parser.parse_args()
    specs = [spec.split("=", 1) for spec in args.folders]
    try:
        if args.top:
            units = {instance: pathlib.Path(folder) for instance, folder in specs[1:]}
            lines = summarize_top(specs[0][0], pathlib.Path(specs[0][1]), units)
        else:
            rows = []
            details = []
            for name, folder in specs:
                if ":" not in name:
                    raise SummaryError(f"unit folder {name} is not named build:unit")
                unit_lines, row = summarize_unit(name, pathlib.Path(folder))
                details += unit_lines
                rows.append(row)
            lines = table(rows, ["unit", "build", "synth cells", "cells", "area um2", "macros",
                                 "wns design ps", "wns timing ps", "tns ps", "failing", "depth"]) + [""] + details
    except (SummaryError, OSError, json.JSONDecodeError) as error:
        print(f"summary: {error}", file=sys.stderr)
        return 1
    args.output.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
