"""Area per unit and per macro from the flow's synthesis statistics."""
import pathlib
import re
import sys


def main():
    work = pathlib.Path(sys.argv[1])
    stats = sorted(work.glob("reports/asap7/wac_top/*/synth_stat.txt"))
    if not stats:
        sys.exit("area_report: no synth_stat.txt under " + str(work))
    module = None
    areas = {}
    macros = {}
    for line in stats[-1].read_text().splitlines():
        header = re.match(r"^=== (\S+) ===", line)
        if header:
            module = header.group(1)
            continue
        area = re.match(r"^\s*Chip area for (?:top )?module '\\?([^']+)':\s*([0-9.]+)", line)
        if area:
            areas[area.group(1)] = float(area.group(2))
            continue
        cell = re.match(r"^\s+(\d+)\s+([0-9.]+)?\s*(fakeregfile_\w+)", line) or \
            re.match(r"^\s+(fakeregfile_\w+)\s+(\d+)", line)
        if cell and module:
            name = cell.group(3) if cell.lastindex == 3 else cell.group(1)
            count = int(cell.group(1) if cell.lastindex == 3 else cell.group(2))
            macros.setdefault(module, {})[name] = count
    if not areas:
        sys.exit("area_report: no 'Chip area' lines found; the report format is not understood")
    print(f"{'module':40s} {'area um2':>12s}")
    for name, value in sorted(areas.items(), key=lambda item: -item[1]):
        print(f"{name:40s} {value:12.1f}")
    for name, cells in sorted(macros.items()):
        for macro, count in sorted(cells.items()):
            print(f"{name:40s} {macro} x {count}")


if __name__ == "__main__":
    main()
