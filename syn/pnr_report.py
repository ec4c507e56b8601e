import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"no {path.name}")
    return path.read_text(errors="replace")


def number(text, pattern, what, last=False):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise ReportError(f"no {what}")
    return found[-1] if last else found[0]


def elapsed(logs):
    total = 0.0
    for log in logs:
        match = re.search(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec", read(log), re.M)
        if not match:
            raise ReportError(f"no elapsed time in {log.name}")
        seconds = 0.0
        for part in match.group(1).split(":"):
            seconds = seconds * 60 + float(part)
        total += seconds
    return total


def unit_figures(work):
    designs = sorted(work.glob("logs/asap7/*/base"))
    if len(designs) != 1:
        raise ReportError(f"{len(designs)} design folders under logs/asap7")
    design = designs[0].parent.name
    logs = designs[0]
    reports = work / "reports/asap7" / design / "base"
    figures = {"design": design}

    corners = read(reports / "7_corners.rpt")
    if (reports / "7_corners.rpt").stat().st_mtime < (logs / "6_report.log").stat().st_mtime:
        raise ReportError("7_corners.rpt is older than the final report")
    figures["routed"] = int(number(corners, r"^nets routed (\d+)$", "routed net count"))
    figures["unrouted"] = int(number(corners, r"^nets unrouted (\d+)$", "unrouted net count"))
    for corner in CORNERS:
        for check in CHECKS:
            value = number(corners, rf"^slack {corner} {check} (-?[0-9.]+)$",
                           f"{check} slack at {corner}")
            figures[corner, check] = float(value)

    # The router prints the count after every iteration, so the last one holds.
    route = read(logs / "5_2_route.log")
    figures["drc"] = int(number(route, r"Number of violations = (\d+)", "router violation count",
                                last=True))

    final = json.loads(read(logs / "6_report.json"))
    for key, name in (("cells", "finish__design__instance__count__stdcell"),
                      ("macros", "finish__design__instance__count__macros")):
        if not isinstance(final.get(name), int):
            raise ReportError(f"no {name} in 6_report.json")
        figures[key] = final[name]

    steps = [log for log in logs.glob("[1-6]_*.log") if not log.name.endswith(".tmp.log")]
    figures["runtime"] = elapsed(steps)
    return figures


def main():
    works = [pathlib.Path(arg) for arg in sys.argv[1:]]
    if not works:
        sys.exit("usage: pnr_report.py WORK_FOLDER...")
    heads = ["unit", "top", "cells", "macros", "routed", "unrouted", "DRC",
             "WC setup", "WC hold", "BC setup", "BC hold", "runtime"]
    rows = []
    problems = []
    for work in works:
        unit = work.name.removeprefix("pnr_")
        try:
            figures = unit_figures(work)
        except (ReportError, OSError, ValueError) as error:
            problems.append(f"{unit}: {error}")
            rows.append([unit] + ["-"] * (len(heads) - 1))
            continue
        if figures["unrouted"]:
            problems.append(f"{unit}: {figures['unrouted']} unrouted nets")
        if figures["drc"]:
            problems.append(f"{unit}: {figures['drc']} router DRC violations")
        for corner in CORNERS:
            for check in CHECKS:
                if figures[corner, check] < 0:
                    problems.append(f"{unit}: negative {check} slack at {corner}")
        minutes, seconds = divmod(round(figures["runtime"]), 60)
        rows.append([unit, figures["design"], str(figures["cells"]), str(figures["macros"]),
                     str(figures["routed"]), str(figures["unrouted"]), str(figures["drc"])]
                    + [f"{figures[corner, check]:.1f}" for corner in CORNERS for check in CHECKS]
                    + [f"{minutes}:{seconds:02d}"])

    widths = [max(len(row[column]) for row in [heads] + rows) for column in range(len(heads))]
    for row in [heads] + rows:
        print("  ".join(cell.ljust(width) if column < 2 else cell.rjust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    print("slack in ps at the WC and BC corners, runtime in min:s of flow steps")
    for problem in problems:
        print("FAIL " + problem, file=sys.stderr)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
