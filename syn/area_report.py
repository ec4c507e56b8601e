"""Area per unit and per macro from the flow's synthesis statistics."""
import collections
import os
import pathlib
import re
import sys


def main():
    work = pathlib.Path(sys.argv[1])
    design = sys.argv[2] if len(sys.argv) > 2 else "wac_top"
    stats = sorted(work.glob(f"reports/asap7/{design}/*/synth_stat.txt"))
    if not stats:
        sys.exit("area_report: no synth_stat.txt under " + str(work))
    module = None
    total = None
    areas = {}
    macros = collections.defaultdict(collections.Counter)
    leaves = collections.Counter()
    text = stats[-1].read_text()
    modules = set(re.findall(r"^=== (.+) ===", text, re.M))
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===", line)
        if header:
            module = header.group(1)
            continue
        top = re.match(r"^\s*Chip area for top module '\\?([^']+)':\s*([0-9.]+)", line)
        if top:
            total = float(top.group(2))
            continue
        area = re.match(r"^\s*Chip area for module '\\?([^']+)':\s*([0-9.]+)", line)
        if area:
            areas[area.group(1)] = float(area.group(2))
            continue
        cell = re.match(r"^\s+(\d+)\s+([0-9.]+(?:E[+-]?\d+)?)\s+(\S+)$", line)
        if cell and module != "design hierarchy" and cell.group(3) not in modules \
                and cell.group(3) != "cells":
            leaves[module] += int(cell.group(1))
            if cell.group(3).startswith("fake"):
                macros[module][cell.group(3)] += int(cell.group(1))
    # A unit without sub-modules prints no total line of its own.
    if total is None and design in areas:
        total = areas[design]
    if not areas or total is None:
        sys.exit("area_report: no 'Chip area' lines found; the report format is not understood")

    # Hierarchical synthesis names every module instance TYPE$DESIGN.PATH, so a
    # module belongs to the unit whose instance path is a prefix of its own.
    paths = {name: name.split(f"${design}.", 1)[1] for name in areas if f"${design}." in name}
    units = {path for path in paths.values()
             if not any(path.startswith(other + ".") for other in paths.values())}
    unit_area = collections.Counter()
    unit_cells = collections.Counter()
    unit_macros = collections.defaultdict(collections.Counter)
    for name, area in areas.items():
        path = paths.get(name)
        unit = next((u for u in units if path == u or path.startswith(u + ".")), design) \
            if path else design
        unit_area[unit] += area
        unit_cells[unit] += leaves.get(name, 0)
        unit_macros[unit].update(macros.get(name, {}))

    if not any(leaves.values()):
        sys.exit("area_report: no cell lines found; the report format is not understood")
    print(f"{'unit':40s} {'area um2':>12s} {'cells':>9s}  macros")
    for unit, area in unit_area.most_common():
        kinds = ", ".join(f"{count} {macro}" for macro, count in sorted(unit_macros[unit].items()))
        print(f"{unit:40s} {area:12.1f} {unit_cells[unit]:9d}  {kinds}")
    print(f"{'total':40s} {total:12.1f} {sum(unit_cells.values()):9d}")
    # The statistics print a macro's area to two digits, so it is read from its liberty file.
    lib = pathlib.Path(os.environ["FLOW_HOME"], "platforms/asap7/lib/NLDM")
    for macro, count in sorted(sum(unit_macros.values(), collections.Counter()).items()):
        area = float(re.search(r"^\s*area\s*:\s*([0-9.]+)", (lib / f"{macro}.lib").read_text(),
                               re.M).group(1))
        print(f"{macro:40s} {count * area:12.1f}  {count} x {area:.1f}")


if __name__ == "__main__":
    main()
