#!/usr/bin/env python3
"""Summarize layout runs of the stock flow from the reports that the flow and syn/pnr.tcl write."""

import argparse
import pathlib
import re
import sys

STEPS = ["1_2_yosys", "2_1_floorplan", "2_2_floorplan_macro", "2_4_floorplan_pdn", "3_3_place_gp",
         "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"]
DRC_LINE = re.compile(r"^(violation type:|\s+srcs:|\s+congestion information:|\s+bbox = |\s+comment:|\s*$)")


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    report = {"slack": {}, "paths": {}}
    for line in path.read_text().splitlines():
        fields = line.split()
        try:
            if fields[0] == "stage" and len(fields) == 2:
                report["stage"] = fields[1]
            elif fields[0] == "slack" and len(fields) == 6:
                report["slack"][fields[1], fields[2]] = (float(fields[3]), float(fields[4]), int(fields[5]))
            elif fields[0] == "path" and len(fields) == 8:
                paths = report["paths"].setdefault((fields[1], fields[2]), [])
                if int(fields[3]) != len(paths) + 1:
                    raise ValueError
                paths.append((float(fields[4]), int(fields[5]), fields[6], fields[7]))
            elif fields[0] == "design" and len(fields) == 5:
                report["design"] = (int(fields[1]), int(fields[2]), float(fields[3]), float(fields[4]))
            elif fields[0] == "unrouted" and len(fields) == 2:
                report["unrouted"] = int(fields[1])
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise ReportError(f"{path}: unparsed line: {line}") from None
    needed = ["stage", "design"] + (["unrouted"] if path.stem == "sfh_route" else [])
    for section in needed:
        if section not in report:
            raise ReportError(f"{path}: no {section} line")
    for check in [("WC", "max"), ("BC", "min")]:
        if check not in report["slack"] or len(report["paths"].get(check, [])) != 10:
            raise ReportError(f"{path}: slack or ten paths of {' '.join(check)} missing")
    return report


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}: unparsed line: {line}")
        count += line.startswith("violation type:")
    return count


def summarize(unit, folder):
    logs = list(folder.glob("logs/asap7/*/base"))
    if len(logs) != 1:
        raise ReportError(f"{folder}: {len(logs)} flow log folders, not one")
    done = []
    for step in STEPS:
        log = logs[0] / f"{step}.log"
        if log.is_file() and "Elapsed time:" in log.read_text():
            done.append(step)
    if not done:
        raise ReportError(f"{folder}: no flow step finished")
    reports = pathlib.Path(str(logs[0]).replace("/logs/", "/reports/"))
    routed = done[-1] == "6_report"
    report = read_report(reports / ("sfh_route.txt" if routed else "sfh_place.txt"))
    drc = drc_count(reports / "5_route_drc.rpt") if routed else None
    setup = report["slack"]["WC", "max"]
    hold = report["slack"]["BC", "min"]
    cells, macros, area, utilization = report["design"]
    problems = []
    if not routed:
        problems.append(f"not routed, last step {done[-1]}")
    else:
        if report["unrouted"]:
            problems.append(f"{report['unrouted']} nets unrouted")
        if drc:
            problems.append(f"{drc} DRC violations")
    if setup[0] < 0:
        problems.append(f"setup {setup[0]:.1f} ps at WC")
    if hold[0] < 0:
        problems.append(f"hold {hold[0]:.1f} ps at BC")
    row = [unit, done[-1], f"{setup[0]:.1f}", setup[2], f"{hold[0]:.1f}", hold[2],
           "-" if drc is None else drc, report.get("unrouted", "-"), cells, macros, f"{area:.1f}",
           f"{utilization:.1f}", "met" if not problems else "; ".join(problems)]

    lines = [f"unit {unit} in {folder}, timed after {report['stage']}"]
    for (corner, delay), (wns, tns, failing) in sorted(report["slack"].items()):
        kind = "setup" if delay == "max" else "hold"
        lines.append(f"  {kind} at {corner}: worst {wns:.1f} ps, total {tns:.1f} ps, {failing} failing endpoints")
    for (corner, delay), paths in report["paths"].items():
        kind = "setup" if delay == "max" else "hold"
        lines.append(f"  ten worst {kind} paths at {corner}")
        lines += table([[rank + 1, f"{p[0]:.1f}", p[1], p[2], p[3]] for rank, p in enumerate(paths)],
                       ["rank", "slack ps", "depth", "startpoint", "endpoint"], "    ")
    return row, lines, problems


def table(rows, header, indent=""):
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    return [indent + "  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip()
            for row in [header, ["-" * w for w in widths]] + rows]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("--release", action="store_true", help="every unit must be routed and clean")
    parser.add_argument("units", nargs="+", help="unit=folder")
    args = parser.parse_args()
    rows = []
    details = []
    met = True
    try:
        for spec in args.units:
            unit, folder = spec.split("=", 1)
            row, lines, problems = summarize(unit, pathlib.Path(folder))
            rows.append(row)
            details += [""] + lines
            routed = not any(p.startswith("not routed") for p in problems)
            met = met and not problems if args.release or routed else met
    except ReportError as error:
        print(f"pnr: {error}", file=sys.stderr)
        return 1
    text = table(rows, ["unit", "last step", "setup WC ps", "failing", "hold BC ps", "failing", "DRC",
                        "unrouted", "cells", "macros", "area um2", "util %", "release"]) + details
    args.output.write_text("\n".join(text) + "\n")
    print("\n".join(text))
    return 0 if met else 3


if __name__ == "__main__":
    sys.exit(main())
