"""Draws and runs one-line RTL mutants.

draw: picks lines with shuf from the given units' RTL, or from the given
files, and applies the first operator of a fixed list that fits the line,
appending rows to the table.
run:  applies each row to a copy of the repository and runs the row's test
there. A row is killed when its test reports a failure (a FAIL line, the
cycle watchdog or an assertion), not when the copy fails to build or times
out. An equiv row is proved when its equivalence proof passes.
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
import time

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
    """Shell command for a table test entry: unit:NAME, top:TEST+TEST or equiv:PROOF."""
    kind, _, name = test.partition(":")
    if kind == "unit":
        return f"bash dv/unit/{name}/run.sh build/mutant"
    if kind == "top":
        return f'ONLY="{name.replace("+", " ")}" bash dv/run_tests.sh build/mutant'
    if kind == "equiv":
        return f"bash dv/equiv/run.sh {name} build/equiv"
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
        paths = [ROOT / name for name in args.files.split(",")] if args.files \
            else sorted((ROOT / "rtl").glob(f"wac_{unit}*.sv"))
        for path in paths:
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
    # A file without lines of one kind takes its whole count from the other.
    kinds = {entry.rsplit("\t", 1)[1] for entry in shuffled}
    if len(kinds) == 1:
        want = {kind: args.count if kind in kinds else 0 for kind in want}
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
    for row in rows:
        if row["id"] in args.skip.split(","):
            print(f"mutant {row['id']}: skipped in this run, not killed or proved")
    rows = [row for row in rows if row["id"] not in args.skip.split(",")]
    if not rows:
        sys.exit("mutants: no row matches the selection")
    began = time.monotonic()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    env = build_env(build)

    # The original design first, built the way the rows are, so that the cache
    # holds every unchanged module and a test that fails without a mutant is known.
    top = [row for row in rows if row["test"].startswith("top:")]
    failing = set()
    if top:
        names = list(dict.fromkeys(name for row in top for name in row["test"][4:].split("+")))
        failing = baseline(names, build, env, args)
        if failing is None:
            sys.exit("mutants: the original design does not build, see "
                     f"{build / 'original/build/mutant/build.log'}")

    # One row per job, since most of a row is Verilator on one thread. Rows
    # take turns by testbench, so that the first build of each fills the cache
    # before the next row of that testbench starts.
    groups = {}
    for row in rows:
        kind = row["test"].partition(":")[0]
        groups.setdefault(row["test"] if kind == "unit" else kind, []).append(row)
    order = [group[i] for i in range(max(map(len, groups.values()))) for group in groups.values()
             if i < len(group)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.workers or args.jobs)) as pool:
        verdicts = dict(zip((row["id"] for row in order),
                            pool.map(lambda row: run_row(row, build, env, args.timeout, failing), order)))

    passed = ("killed", "waived", "proved")
    survivors = [row["id"] for row in rows if verdicts[row["id"]] not in passed]
    counts = ", ".join(f"{sum(v == kind for v in verdicts.values())} {kind}" for kind in passed)
    print(f"{counts}, {len(survivors)} not killed" + (f" ({', '.join(survivors)})" if survivors else "")
          + f", {time.monotonic() - began:.0f} s in all")
    sys.exit(1 if survivors else 0)


def build_env(build):
    """Environment of every copy. Verilator reads the sources by relative path
    and, with module inlining, DFG and file grouping off, writes the same C++
    for every module that a row leaves alone, so ccache compiles only the
    mutated module. Coverage is off in the top-level copies. The cache is the
    one that make sets for the whole build folder, if any, so that the unit
    rows start from the objects of make test."""
    if not shutil.which("ccache"):
        sys.exit("mutants: ccache not found")
    env = {key: value for key, value in os.environ.items() if key != "CCACHE_DISABLE"}
    cache = os.environ.get("CCACHE_DIR") or str(build / "ccache")
    env.update({"WAC_ROOT": ".", "WAC_GOLD": str(ROOT), "JOBS": "1", "OBJCACHE": "ccache",
                "COVERAGE": "0", "CCACHE_DIR": cache, "CCACHE_BASEDIR": str(build),
                "CCACHE_NOHASHDIR": "1", "CCACHE_MAXSIZE": os.environ.get("CCACHE_MAXSIZE", "4G"),
                "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"})
    return env


def copy_tree(target):
    """Copies the repository. The top-level testbench of the copy compiles at -O1, which
    takes about two thirds of the compile time of -Os. At -O0 the top-level
    tests ran about ten times slower, which cost more than it saved.
    X assignments are zero in the top-level copies. With unique values
    Verilator numbers its random temporaries across the design, so an edit in
    one module renames members of others, the precompiled header changes and
    no file hits the cache. The unit testbenches keep every flag of make test,
    coverage included, because with the top-level copies' flags row 40
    survives in the seed generator's testbench, and because the same flags let
    them reuse the objects that make test left in the cache."""
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns("build", ".git"))
    with (target / "dv/tb/tb.f").open("a") as handle:
        handle.write("-fno-inline\n-fno-dfg\n--output-groups\n0\n--x-assign\n0\n-CFLAGS\n-O1\n")


def test_results(output):
    """Result of each test in a run_tests.sh output. A test without a verdict
    ran into the time limit or crashed, which is no kill."""
    results = {}
    for name, reason in re.findall(r"^FAIL ([^\s:]+):? ?(.*)$", output, re.M):
        if reason.endswith("(known failure)"):
            results[name] = "known failure"
        elif re.fullmatch(r"no verdict:\s*", reason):
            results[name] = "no verdict"
        else:
            results[name] = "failed"
    results.update({name: "passed" for name in re.findall(r"^PASS (\S+)$", output, re.M)})
    return results


def baseline(names, build, env, args):
    """Runs the named tests on the original design and returns those that fail."""
    copy = build / "original"
    copy_tree(copy)
    began = time.monotonic()
    result = subprocess.run(["bash", "-c", command_of("top:" + "+".join(names))], cwd=copy,
                            capture_output=True, text=True, env={**env, "JOBS": str(args.jobs)})
    results = test_results(result.stdout)
    if any(name in results for name in ("build", "tables", "select")):
        return None
    failing = {name for name in names if results.get(name) != "passed"}
    print(f"original design: {len(names) - len(failing)} of {len(names)} tests pass in "
          f"{time.monotonic() - began:.0f} s" + (f", failing: {' '.join(sorted(failing))}" if failing else ""),
          flush=True)
    return failing


def apply(lines, row):
    """Index of the row's line after putting the mutated text in its place."""
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is not None:
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
    return index


def run_row(row, build, env, timeout, failing):
    """Applies one row to its own copy, runs its test there and returns the verdict."""
    if row["test"] == "" or row["test"].startswith("waived"):
        print(f"mutant {row['id']}: {row['test'] or 'no test'}: not run", flush=True)
        return "waived" if row["test"] else "no test"
    copy = build / f"mutant_{row['id']}"
    copy_tree(copy)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    began = time.monotonic()
    if apply(lines, row) is None:
        verdict = "line gone"
    else:
        target.write_text("".join(lines))
        try:
            coverage = "1" if row["test"].startswith("unit:") else "0"
            result = subprocess.run(["bash", "-c", command_of(row["test"])], cwd=copy,
                                    capture_output=True, text=True, timeout=timeout,
                                    env={**env, "COVERAGE": coverage})
            output = result.stdout + result.stderr
            results = test_results(output)
            named = set(row["test"][4:].split("+"))
            if re.search(r"^FAIL (build|tables|select|\w+_build)\b", output, re.M):
                verdict = "no build"
            elif row["test"].startswith("equiv:"):
                verdict = "proved" if result.returncode == 0 and "passed" in results.values() \
                    else "not proved"
            elif row["test"].startswith("top:") and failing & named:
                verdict = "original fails " + " ".join(sorted(failing & named))
            elif row["test"].startswith("top:"):
                verdict = "killed" if "failed" in results.values() else \
                    "no verdict" if "no verdict" in results.values() else "survived"
            else:
                # A unit test without a result was stopped by an assertion or by the time limit.
                stopped = [(copy / log).read_text(errors="replace") if (copy / log).exists() else ""
                           for log in re.findall(r"^FAIL \S+: no result \(see (\S+)\)", output, re.M)]
                verdict = "killed" if re.search(r"^FAIL \S+: (?!no result)", output, re.M) \
                    or any("%Error" in log for log in stopped) else "survived"
        except subprocess.TimeoutExpired:
            verdict = "timed out"
    killers = [name for name, result in (results.items() if verdict == "killed" else ()) if result == "failed"]
    print(f"mutant {row['id']} {row['file']}:{row['line']}: {verdict}"
          + (f" by {' '.join(killers)}" if killers else "") + f" in {time.monotonic() - began:.0f} s",
          flush=True)
    shutil.rmtree(copy, ignore_errors=True)
    return verdict


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--table", required=True)
    drawing.add_argument("--units", required=True)
    drawing.add_argument("--files", default="",
                         help="comma-separated RTL files to draw from instead of the unit's files")
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--seed", required=True)
    drawing.add_argument("--test", action="append", default=[],
                         help="UNIT=TEST, with TEST unit:NAME or top:TEST+TEST")
    running = sub.add_parser("run")
    running.add_argument("--table", required=True)
    running.add_argument("--build", required=True)
    running.add_argument("--timeout", type=int, default=3600, help="seconds per row")
    running.add_argument("--only", default="", help="comma-separated row ids")
    running.add_argument("--units", default="", help="comma-separated units")
    running.add_argument("--skip", default="", help="comma-separated row ids left out of the run")
    running.add_argument("--jobs", type=int, default=2,
                         help="processes at once: the original design builds with this many jobs, "
                              "and as many rows run at once with one job each")
    running.add_argument("--workers", type=int, default=0, help="rows at once, if fewer than jobs")
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
