#!/usr/bin/env python3
"""Point the unit instances of the synthesized sfh_top at the buffered unit netlists."""

import argparse
import pathlib
import re
import sys

INSTANCE = re.compile(r"^(\s*)(\\?[\w$.]+)\s*(#\(.*?^\s*\))?\s*(\\?[\w$.]+)\s*\(", re.M | re.S)
MODULE = re.compile(r"^module\s+(\\?[\w$]+)\s*\(", re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("glue", type=pathlib.Path, help="sfh_top with every unit a black box")
    parser.add_argument("folder", type=pathlib.Path, help="where the stitched files are written")
    parser.add_argument("units", nargs="+", help="instance=netlist")
    args = parser.parse_args()

    netlists = dict(spec.split("=", 1) for spec in args.units)
    text = args.glue.read_text()

    # one module name per netlist, a second netlist of the same module is renamed after its instance
    modules = {}
    taken = {}
    for instance, netlist in netlists.items():
        if netlist in modules:
            continue
        path = pathlib.Path(netlist)
        found = MODULE.findall(path.read_text())
        if len(found) != 1:
            print(f"stitch: {netlist} holds {len(found)} modules, not one", file=sys.stderr)
            return 1
        module = found[0]
        if module in taken:
            module = f"{module}_{instance.removeprefix('u_')}"
        taken[module] = netlist
        modules[netlist] = module

    # unit instances lose their parameters, which OpenSTA does not read
    stitched = set()

    def retarget(match):
        indent, module, parameters, instance = match.groups()
        if instance not in netlists:
            if parameters:
                raise ValueError(f"instance {instance} of {module} has parameters and no netlist")
            return match.group(0)
        stitched.add(instance)
        return f"{indent}{modules[netlists[instance]]} {instance} ("

    try:
        text = INSTANCE.sub(retarget, text)
    except ValueError as error:
        print(f"stitch: {error}", file=sys.stderr)
        return 1
    missing = sorted(set(netlists) - stitched)
    if missing:
        print(f"stitch: no instance {' '.join(missing)} in {args.glue}", file=sys.stderr)
        return 1

    args.folder.mkdir(parents=True, exist_ok=True)
    (args.folder / "sfh_top.v").write_text(text)
    files = [(args.folder / "sfh_top.v").resolve()]
    for module, netlist in taken.items():
        path = pathlib.Path(netlist)
        original = MODULE.search(path.read_text()).group(1)
        if module == original:
            files.append(path.resolve())
            continue
        renamed = args.folder / f"{module}.v"
        renamed.write_text(MODULE.sub(f"module {module} (", path.read_text(), count=1))
        files.append(renamed.resolve())
    (args.folder / "netlists.txt").write_text(" ".join(str(f) for f in files) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
