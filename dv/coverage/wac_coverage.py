#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

GOAL = 90.0
ARMS = {"line": {"block", "if", "else", "elsif", "case"},
        "branch": {"if", "else", "cond_then", "cond_else"}}
ROOT = Path(os.environ.get("WAC_ROOT", Path(__file__).resolve().parents[2]))

# Units by file name prefix, first match wins
UNITS = [
    ("wac_top", "top"), ("wac_rst_sync", "top"),
    ("wac_config", "config"),
    ("wac_ingest", "ingest"), ("wac_event_timer", "ingest"),
    ("wac_edge_former", "edge_former"),
    ("wac_hit", "hit_store"), ("wac_bin_index", "hit_store"), ("wac_fifo", "hit_store"),
    ("wac_seed", "seed_gen"),
    ("wac_rphi", "rphi"), ("wac_cand_fifo", "rphi"),
    ("wac_rz", "rz"),
    ("wac_dedupe", "dedupe"),
    ("wac_fit", "fit"),
    ("wac_select", "select"),
    ("wac_out_sched", "out_sched"),
    ("wac_ram", "ram_wrappers"),
]


def unit_of(file):
    stem = Path(file).stem
    return next((unit for prefix, unit in UNITS if stem.startswith(prefix)), stem)


def rtl_key(path):
    # Builds of a copy of the tree count too, so files are matched by their
    # last two path parts. This leaves out rtl/macros and the testbenches.
    parts = path.split("/")
    if len(parts) >= 2 and parts[-2] == "rtl" and parts[-1].endswith((".sv", ".svh")):
        return "rtl/" + parts[-1]
    return None


def span(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def known_failures():
    path = ROOT / "dv/tests/known_failures.txt"
    return {line.split()[0] for line in path.read_text().splitlines()
            if line.strip()} if path.exists() else set()


def expected_files(build):
    # A known-failing test can stop at an assertion before it writes its
    # file, so its coverage is not counted.
    names = [line.split()[0] for line in (ROOT / "dv/tests/tests.list").read_text().splitlines()
             if line.strip() and not line.lstrip().startswith("#")]
    files = [build / "tb/coverage" / f"{name}.dat" for name in names
             if name not in known_failures()]
    for runner in sorted((ROOT / "dv/unit").glob("*/run.sh")):
        unit = runner.parent.name
        tests = runner.parent / "tests.txt"
        if tests.exists():
            names = [line.split()[0] for line in tests.read_text().splitlines()
                     if line.strip() and not line.lstrip().startswith("#")]
        else:
            names = [unit]
        files += [build / "unit" / unit / "coverage" / f"{name}.dat" for name in names]
    return files


def read_points(path, points):
    lines = path.read_text(encoding="utf-8").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a Verilator coverage file")
    for number, text in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '\x01(.*)' (\d+)", text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01"))
        if not {"f", "l", "t"} <= fields.keys() or fields["t"] != "user" \
                and fields.get("o") not in ARMS.get(fields["t"], ()):
            raise ValueError(f"{path}:{number}: unknown coverage point")
        file = rtl_key(fields["f"])
        if file:
            key = (file, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
                   fields.get("S", ""))
            points[key] += int(match.group(2))


def read_exclusions(path):
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 3)
        match = re.fullmatch(r"([\d-]+)(?::(\w+))?", fields[1]) if len(fields) == 4 else None
        if not match or fields[2] not in ("simulation", "unreachable", "tool"):
            raise ValueError(f"{path}:{number}: unparsed line")
        entries.append((number, fields[0], span(match.group(1)), match.group(2), fields[2]))
    return entries


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage of rtl/.")
    parser.add_argument("build", type=Path, help="build folder of make test")
    parser.add_argument("--fresh", action="store_true",
                        help="only check that every coverage file exists and is newer than rtl/")
    parser.add_argument("--missed", action="store_true", help="list every missed line and branch")
    args = parser.parse_args()
    build = args.build.resolve()
    files = expected_files(build)

    # FRESHNESS
    if args.fresh:
        newest = max(path.stat().st_mtime for path in (ROOT / "rtl").rglob("*") if path.is_file())
        stale = [path for path in files if not path.exists() or path.stat().st_mtime < newest]
        if stale:
            print(f"coverage: {len(stale)} of {len(files)} coverage files missing or older than rtl/")
        return 1 if stale else 0

    # MERGE
    errors = []  # never waived
    misses = []  # waived when listed in known_failures.txt
    points = defaultdict(int)
    for path in files:
        try:
            read_points(path, points)
        except (OSError, UnicodeError, ValueError) as error:
            errors.append(str(error))
    if not points:
        errors.append("no coverage point in rtl/")

    # EXCLUSIONS
    excluded = set()
    excluded_lines = defaultdict(set)
    try:
        entries = read_exclusions(Path(__file__).with_name("exclusions.txt"))
    except (OSError, ValueError) as error:
        entries = []
        errors.append(str(error))
    for number, file, lines, arm, kind in entries:
        matched = [key for key in points if key[0] == file and key[3] != "user"
                   and key[1] in lines and arm in (None, key[4])]
        source = (ROOT / file).read_text().splitlines() if (ROOT / file).exists() else []
        if not matched:
            errors.append(f"exclusions.txt:{number}: matches no coverage point")
        elif kind == "simulation" and (len(source) < max(lines)
                                       or source[min(lines) - 1].strip() != "`ifndef SYNTHESIS"
                                       or source[max(lines) - 1].strip() != "`endif"):
            errors.append(f"exclusions.txt:{number}: not an `ifndef SYNTHESIS block")
        elif kind != "simulation" and any(points[key] for key in matched):
            errors.append(f"exclusions.txt:{number}: an excluded {kind} point was hit")
        excluded.update(matched)
        if arm is None:
            excluded_lines[file] |= lines

    # LINES AND BRANCHES
    line_hits = defaultdict(int)
    branches = defaultdict(list)
    for key, count in points.items():
        file, line, _, kind, comment, lines = key
        if kind == "user" or key in excluded:
            continue
        for covered in (span(lines) if lines else {line}) - excluded_lines[file]:
            line_hits[file, covered] = max(line_hits[file, covered], count)
        if comment != "block":
            branches[unit_of(file)].append((file, line, key[2], comment, count))
    line_units = defaultdict(list)
    for (file, line), count in sorted(line_hits.items()):
        line_units[unit_of(file)].append((file, line, count))

    print(f"{'unit':14} {'lines':>18} {'branches':>18}")
    for unit in sorted(set(line_units) | set(branches)) + ["total"]:
        row = [f"{unit:14}"]
        for metric, plural, table in (("line", "lines", line_units),
                                      ("branch", "branches", branches)):
            items = [item for items in table.values() for item in items] if unit == "total" \
                else table.get(unit, [])
            if not items:
                row.append(f"{'-':>18}")
                continue
            hit = sum(1 for item in items if item[-1])
            percent = 100.0 * hit / len(items)
            row.append(f"{hit:6}/{len(items):<5} {percent:5.1f}%")
            if percent < GOAL:
                misses.append((f"coverage_{metric}_{unit}",
                               f"{percent:.1f} % of {plural}, below {GOAL:.0f} %"))
        print(" ".join(row))

    # COVER POINTS
    declared = {}
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        for name in re.findall(r"`WAC_COVER\(\s*(\w+)", path.read_text()):
            declared[name] = "rtl/" + path.name
    hits = {name: 0 for name in declared}
    for (file, _, _, kind, comment, _), count in points.items():
        if kind == "user":
            name = comment.split(".")[-1]
            hits[name] = hits.get(name, 0) + count
            declared.setdefault(name, file)
    print(f"\n{'cover point':24} {'file':26} {'hits':>10}")
    for name in sorted(hits, key=lambda name: (declared[name], name)):
        print(f"{name:24} {declared[name]:26} {hits[name]:10}")
        if not hits[name]:
            misses.append((f"cover_{name}", "cover point not hit"))

    # MISSED LINES AND BRANCHES
    if args.missed:
        print()
        missed = defaultdict(list)
        for (file, line), count in sorted(line_hits.items()):
            if not count:
                if missed[file] and missed[file][-1][1] == line - 1:
                    missed[file][-1][1] = line
                else:
                    missed[file].append([line, line])
        for file, ranges in missed.items():
            text = ",".join(f"{first}-{last}" if last > first else f"{first}" for first, last in ranges)
            print(f"missed lines {file}:{text}")
        for unit in sorted(branches):
            for file, line, column, comment, count in sorted(branches[unit]):
                if not count:
                    print(f"missed branch {file}:{line}:{column} {comment}")

    # VERDICT
    known = known_failures()
    listed = {line.split()[0] for line in (ROOT / "dv/tests/tests.list").read_text().splitlines()
              if line.strip() and not line.lstrip().startswith("#")}
    print()
    for name in sorted(known & listed):
        print(f"not counted: {name} (known failure)")
    for error in errors:
        print(f"FAIL coverage: {error}")
    for name, reason in misses:
        print(f"FAIL {name}: {reason}{' (known failure)' if name in known else ''}")
    unexpected = len(errors) + sum(1 for name, _ in misses if name not in known)
    print(f"coverage: {len(errors) + len(misses) - unexpected} known misses, {unexpected} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
