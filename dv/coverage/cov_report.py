#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict

LINE_TYPES = ("line", "branch")
LINE_TARGET = 90.0
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().split("\n")
    if not lines or lines[0] != "# SystemC::Coverage-3":
        sys.exit(f"coverage: {path} is not a coverage data file")
    for number, text in enumerate(lines[1:], start=2):
        if text == "":
            continue
        match = POINT.match(text)
        if not match:
            sys.exit(f"coverage: {path}:{number}: line not parsed")
        keys = {}
        for field in match.group(1).split("\x01")[1:]:
            key, value = field.split("\x02", 1)
            keys[key] = value
        if "t" not in keys or "f" not in keys or "l" not in keys:
            sys.exit(f"coverage: {path}:{number}: point without type, file or line")
        points.append((keys, int(match.group(2))))
    return points


def unit_of(filename):
    match = re.search(r"(?:^|/)rtl/([a-z]+)/", filename)
    return match.group(1) if match else None


def read_waivers(path):
    waived = {}
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            key, _, reason = text.partition(" ")
            if not reason.strip():
                sys.exit(f"coverage: waiver {key} has no reason")
            waived[key] = reason.strip()
    return waived


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    points = read_points(args.data)
    waived = read_waivers(args.waivers)

    # line and branch points summed over instances, keyed by source position
    lines = defaultdict(int)
    toggles = defaultdict(lambda: [0, 0])
    bins = {}
    for keys, count in points:
        unit = unit_of(keys["f"])
        kind = keys["t"]
        if kind in LINE_TYPES and unit:
            where = (unit, keys["f"], int(keys["l"]), keys.get("n", ""), keys.get("o", ""))
            lines[where] += count
        elif kind == "toggle" and unit:
            toggles[unit][0] += count > 0
            toggles[unit][1] += 1
        elif kind == "covergroup":
            name = keys.get("h") or keys["page"] + "." + keys.get("bin", "")
            bins[name] = bins.get(name, 0) + count

    per_unit = defaultdict(lambda: [0, 0])
    missed = []
    for (unit, filename, line, column, comment), count in sorted(lines.items()):
        per_unit[unit][1] += 1
        if count:
            per_unit[unit][0] += 1
        else:
            missed.append(f"{filename}:{line} {comment}")

    with open(args.known, encoding="utf-8") as listing:
        known = {text.split()[0] for text in listing if text.strip() and not text.startswith("#")}

    status = 0
    print(f"{'unit':<8}{'lines':>16}{'':>9}{'toggles':>18}{'':>9}  target")
    for unit in sorted(set(per_unit) | set(toggles)):
        hit, total = per_unit[unit]
        line_pct = 100.0 * hit / total if total else 0.0
        tog_hit, tog_total = toggles[unit]
        tog_pct = 100.0 * tog_hit / tog_total if tog_total else 0.0
        if not total:
            verdict = "no line points"
        elif line_pct >= LINE_TARGET:
            verdict = "met"
        else:
            verdict = "below"
        if verdict == "below":
            if f"coverage/{unit}" in known:
                verdict += " (known issue)"
            else:
                status = 1
        print(f"{unit:<8}{hit:>8}/{total:<7}{line_pct:>7.1f}%{tog_hit:>10}/{tog_total:<7}{tog_pct:>7.1f}%  {verdict}")

    open_bins = sorted(name for name, count in bins.items() if count == 0)
    print(f"functional bins: {len(bins) - len(open_bins)} of {len(bins)} hit")
    for name in open_bins:
        reason = waived.get(name)
        if reason:
            print(f"  open bin {name} (listed: {reason})")
        else:
            print(f"  open bin {name}")
            status = 1
    if not bins:
        print("coverage: no functional coverage bins in the data")
        status = 1

    with open(args.uncovered, "w", encoding="utf-8") as listing:
        for entry in missed:
            key = entry.split(" ", 1)[0]
            reason = waived.get(key, "")
            listing.write(f"{entry}{' (listed: ' + reason + ')' if reason else ''}\n")
    print(f"{len(missed)} uncovered line and branch points in {args.uncovered}")
    return status


if __name__ == "__main__":
    sys.exit(main())
