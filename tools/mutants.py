"""Draws and runs one-line RTL mutants.

draw: picks lines with shuf from the given units' RTL and applies the first
operator of a fixed list that fits the line, appending rows to the table.
run:  applies each row to a copy of the repository and runs the row's test
there. A row is killed when its test reports a failure (a FAIL line or the
cycle watchdog), not when the copy fails to build or times out.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
NOTE = ("# Deliberate test bugs: one-line RTL faults that tools/mutants.py applies to "
        "copies of the repository, never to the product.\n")

# fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:=])(?!\s*\d+\s*:)", "-"),
    (r"(?<![-])-(?![-:>=])(?!\s*\d+\s*:)", "+"),
    (r"!\s*(?=[A-Za-z_(])", ""),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|enable|last|end|full|empty|ptr|count|busy|free|start)\w*")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|"
                  r"function|for \(genvar|end|begin|else\s*$|\)|;)"
                  r"|^\s*\w+(\s*\[[^]]*\])*\s+\w+(\s*\[[^]]*\])*\s*;")


def command_of(test):
    """Shell command for a table test entry: unit:NAME or top:TEST+TEST."""
    kind, _, name = test.partition(":")
    if kind == "unit":
        return f"bash dv/unit/{name}/run.sh build/mutant"
    if kind == "top":
        return f'ONLY="{name.replace("+", " ")}" JOBS=4 bash dv/run_tests.sh build/mutant'
    sys.exit(f"mutants: unknown test entry {test!r}")


def read_table(path):
    if not path.exists():
        return []
    with path.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(path, rows):
    with path.open("w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def locate(lines, index, old):
    """Index of the row's line: as drawn, or the nearest line with the same text
    once edits above it have moved it."""
    if index < len(lines) and lines[index].strip() == old:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == old]
    return min(matches, key=lambda number: abs(number - index)) if matches else None


def draw(args):
    table = pathlib.Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for unit in args.units.split(","):
        for path in sorted((ROOT / "rtl").glob(f"wac_{unit}*.sv")):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or not mutate(text):
                    continue
                rel = str(path.relative_to(ROOT))
                if (rel, str(number)) in taken:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                candidates.append(f"{unit}\t{rel}\t{number}\t{kind}")
    # shuf reads its randomness from a file made by repeating the named seed
    source = (args.seed + "\n").encode() * ((1 << 20) // (len(args.seed) + 1) + 1)
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source[:1 << 20])
        random_source.flush()
        shuffled = subprocess.run(["shuf", f"--random-source={random_source.name}"],
                                  input="\n".join(candidates), capture_output=True,
                                  text=True, check=True).stdout.splitlines()
    tests = dict(item.split("=", 1) for item in args.test)
    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for entry in shuffled:
        unit, rel, number, kind = entry.split("\t")
        if want[kind] == 0:
            continue
        old = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        rows.append({"id": next_id, "unit": unit, "file": rel, "line": number, "kind": kind,
                     "old": old.strip(), "new": mutate(old).strip(), "test": tests.get(unit, "")})
        next_id += 1
        want[kind] -= 1
    write_table(table, rows)
    print(f"table has {len(rows)} rows")


def run(args):
    rows = read_table(pathlib.Path(args.table))
    if not rows:
        sys.exit("mutants: the table is empty")
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    if not rows:
        sys.exit("mutants: no row matches the selection")
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_row(row, build, args.timeout), rows))
    survivors = [row["id"] for row, verdict in zip(rows, verdicts)
                 if verdict not in ("killed", "waived")]
    killed = verdicts.count("killed")
    print(f"{killed} killed, {verdicts.count('waived')} waived, {len(survivors)} not killed")
    sys.exit(1 if survivors else 0)


def run_row(row, build, timeout):
    """Applies one row to its own copy, runs its test there and returns the verdict."""
    if row["test"] == "" or row["test"].startswith("waived"):
        print(f"mutant {row['id']}: {row['test'] or 'no test'}: not run", flush=True)
        return "waived" if row["test"] else "no test"
    copy = build / f"mutant_{row['id']}"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        verdict = "line gone"
    else:
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        try:
            result = subprocess.run(["bash", "-c", command_of(row["test"])], cwd=copy,
                                    capture_output=True, text=True, timeout=timeout,
                                    env={**os.environ, "WAC_ROOT": str(copy)})
            output = result.stdout + result.stderr
            if re.search(r"^FAIL (build|tables|select|\w+_build)\b", output, re.M):
                verdict = "no build"
            elif re.search(r"^FAIL ", output, re.M):
                verdict = "killed"
            else:
                verdict = "survived"
        except subprocess.TimeoutExpired:
            verdict = "timed out"
    print(f"mutant {row['id']} {row['file']}:{row['line']}: {verdict}", flush=True)
    shutil.rmtree(copy, ignore_errors=True)
    return verdict


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--table", required=True)
    drawing.add_argument("--units", required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--seed", required=True)
    drawing.add_argument("--test", action="append", default=[],
                         help="UNIT=TEST, with TEST unit:NAME or top:TEST+TEST")
    running = sub.add_parser("run")
    running.add_argument("--table", required=True)
    running.add_argument("--build", required=True)
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--only", default="", help="comma-separated row ids")
    running.add_argument("--units", default="", help="comma-separated units")
    running.add_argument("--jobs", type=int, default=1, help="rows run at once")
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
