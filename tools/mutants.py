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

    # Rows without a build
    verdicts = {}
    for row in rows:
        if row["test"] == "" or row["test"].startswith("waived"):
            print(f"mutant {row['id']}: {row['test'] or 'no test'}: not run", flush=True)
            verdicts[row["id"]] = "waived" if row["test"] else "no test"

    # Groups by testbench
    groups = {}
    proofs = []
    for row in rows:
        kind = row["test"].partition(":")[0]
        if kind == "equiv":
            proofs.append(row)
        elif kind in ("top", "unit"):
            groups.setdefault("top" if kind == "top" else row["test"], []).append(row)
        elif row["id"] not in verdicts:
            command_of(row["test"])
    plans = {key: plan_group(key, members) for key, members in groups.items()}
    for key, plan in plans.items():
        for row, reason in plan["alone"]:
            print(f"mutant {row['id']} runs alone in its own copy: {reason}", flush=True)

    # The top-level group goes first, because its build and its rows take longest.
    workers = max(1, args.workers or args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        extra = []
        futures = [pool.submit(run_group, key, plans[key], build, env, args, pool, extra)
                   for key in sorted(plans, key=lambda key: key != "top")]
        futures += [pool.submit(run_row, row, build, env, args.timeout, set()) for row in proofs]
        results = [future.result() for future in futures]
        while extra:
            results.append(extra.pop(0).result())
    for result in results:
        verdicts.update(result)

    passed = ("killed", "waived", "proved")
    survivors = [row["id"] for row in rows if verdicts[row["id"]] not in passed]
    counts = ", ".join(f"{sum(v == kind for v in verdicts.values())} {kind}" for kind in passed)
    print(f"{counts}, {len(survivors)} not killed" + (f" ({', '.join(survivors)})" if survivors else "")
          + f", {time.monotonic() - began:.0f} s in all")
    sys.exit(1 if survivors else 0)


def build_env(build):
    """Environment of every copy. Verilator reads the sources by relative path,
    and the cache is the one that make sets for the whole build folder, if any,
    so that a copy can start from the objects of make test."""
    if not shutil.which("ccache"):
        sys.exit("mutants: ccache not found")
    env = {key: value for key, value in os.environ.items()
           if key not in ("CCACHE_DISABLE", "WAC_MUTANT")}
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
    X assignments are zero in the top-level copies, and module inlining and
    DFG are off, the flags with which the table's verdicts were taken. A row
    that runs alone then recompiles only the file groups of its own module,
    because Verilator writes the same C++ for every module it leaves alone. The unit
    testbenches keep every flag of make test, coverage included, because with
    the top-level copies' flags row 40 survives in the seed generator's
    testbench."""
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns("build", ".git"))
    with (target / "dv/tb/tb.f").open("a") as handle:
        handle.write("-fno-inline\n-fno-dfg\n--x-assign\n0\n-CFLAGS\n-O1\n")


# MUTANT SCHEMATA
# Every row of one testbench is compiled into one copy, where each row's
# expression becomes a choice on the mutant number that WAC_MUTANT gives at
# run time.

SCHEMA_PACKAGE = """package wac_mutant_pkg;
  import "DPI-C" function int wac_mutant_from_env();
  int mutant_id = wac_mutant_from_env();
endpackage
"""

SCHEMA_SOURCE = """#include <cstdlib>

extern "C" int wac_mutant_from_env() {
  const char* value = std::getenv("WAC_MUTANT");
  return value ? std::atoi(value) : 0;
}
"""

RUNTIME_BLOCKS = {"AlwaysBlock", "AlwaysCombBlock", "AlwaysFFBlock", "AlwaysLatchBlock", "InitialBlock",
                  "FinalBlock", "ContinuousAssign", "FunctionDeclaration", "TaskDeclaration"}
CONSTANT_PLACES = {
    "DataDeclaration": "a declaration", "NetDeclaration": "a declaration",
    "LocalVariableDeclaration": "a declaration", "ForVariableDeclaration": "a declaration",
    "PortDeclaration": "a declaration", "TypedefDeclaration": "a declaration",
    "ParameterDeclaration": "a parameter", "ParameterDeclarationStatement": "a parameter",
    "TypeParameterDeclaration": "a parameter", "ParameterValueAssignment": "a parameter",
    "VariableDimension": "a range", "SimpleRangeSelect": "a range",
    "GenvarDeclaration": "a genvar loop header",
    "ConcurrentAssertionMember": "a concurrent assertion outside any procedural block",
}
CONSTANT_FUNCTIONS = []
ASSIGNMENTS = {"AssignmentExpression", "NonblockingAssignmentExpression", "AddAssignmentExpression",
               "SubtractAssignmentExpression", "MultiplyAssignmentExpression", "DivideAssignmentExpression",
               "ModAssignmentExpression", "AndAssignmentExpression", "OrAssignmentExpression",
               "XorAssignmentExpression", "LogicalLeftShiftAssignmentExpression",
               "LogicalRightShiftAssignmentExpression", "ArithmeticLeftShiftAssignmentExpression",
               "ArithmeticRightShiftAssignmentExpression"}


def parse(text, rel):
    """Syntax tree of one RTL file and its parse errors."""
    try:
        import pyslang
    except ImportError:
        sys.exit("mutants: pyslang not found (pip install pyslang)")
    manager = pyslang.SourceManager()
    manager.addUserDirectories(str(ROOT / "rtl"))
    tree = pyslang.syntax.SyntaxTree.fromText(text, manager, pathlib.Path(rel).name, str(ROOT / rel))
    errors = [diagnostic for diagnostic in tree.diagnostics if diagnostic.isError()]
    return tree, errors


def within(node, outer, manager):
    """True when node lies inside outer in the file's text."""
    if outer is None or not hasattr(outer, "sourceRange"):
        return False
    inner, outer = (manager.getFullyOriginalRange(item.sourceRange) for item in (node, outer))
    return inner.start.buffer == outer.start.buffer and \
        outer.start.offset <= inner.start.offset and inner.end.offset <= outer.end.offset


def smallest_expression(tree, path, start, end):
    """Smallest expression that covers start..end of the file's own text, with
    its span there. The argument of a macro counts as the file's text."""
    import pyslang
    manager = tree.sourceManager
    best = []

    def visit(node):
        if isinstance(node, pyslang.syntax.ExpressionSyntax):
            where = manager.getFullyOriginalRange(node.sourceRange)
            if where.start.buffer == where.end.buffer and str(manager.getFullPath(where.start.buffer)) == path:
                node_start, node_end = where.start.offset, where.end.offset
                if node_start <= start and end <= node_end and \
                        (not best or node_end - node_start < best[1] - best[0]):
                    best[:] = [node_start, node_end, node]
        return True

    tree.root.visit(visit)
    return (best[2], (best[0], best[1])) if best else (None, (None, None))


def constant_functions():
    """Names of the RTL functions that a parameter, a range or another such
    function calls, which elaboration evaluates once."""
    if CONSTANT_FUNCTIONS:
        return CONSTANT_FUNCTIONS[0]
    import pyslang
    calls, constant = {}, set()
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        tree, _ = parse(path.read_text(), str(path.relative_to(ROOT)))
        manager = tree.sourceManager

        def visit(node):
            if isinstance(node, pyslang.syntax.SyntaxNode) and node.kind.name == "InvocationExpression":
                name = str(node.left).strip().split("::")[-1]
                child, parent = node, node.parent
                while parent is not None:
                    kind = parent.kind.name
                    if kind == "FunctionDeclaration":
                        calls.setdefault(str(parent.prototype.name).strip(), set()).add(name)
                        break
                    if kind in RUNTIME_BLOCKS or kind == "ConcurrentAssertionMember":
                        break
                    if kind in CONSTANT_PLACES \
                            or kind in ("IfGenerate", "CaseGenerate") and within(child, parent.condition, manager) \
                            or kind == "LoopGenerate" and not within(child, parent.block, manager):
                        constant.add(name)
                        break
                    child, parent = parent, parent.parent
            return True

        tree.root.visit(visit)
    while True:
        reached = constant | {name for caller in constant for name in calls.get(caller, ())}
        if reached == constant:
            break
        constant = reached
    CONSTANT_FUNCTIONS.append(constant)
    return constant


def runtime_reason(node, manager):
    """Why the expression can't carry a run-time choice, or None when it can."""
    kind = node.kind.name
    if kind in ASSIGNMENTS or "Increment" in kind or "Decrement" in kind:
        return "the change is an assignment"
    child, index = node, False
    parent = node.parent
    while parent is not None:
        kind = parent.kind.name
        if kind == "FunctionDeclaration" and str(parent.prototype.name).strip() in constant_functions():
            return f"the expression is in {str(parent.prototype.name).strip()}(), which a parameter calls"
        if kind in RUNTIME_BLOCKS:
            return None
        if kind in CONSTANT_PLACES:
            return f"the expression is in {CONSTANT_PLACES[kind]}"
        if kind in ("AscendingRangeSelect", "DescendingRangeSelect") and within(child, parent.right, manager):
            return "the expression is a part-select width"
        if kind == "CastExpression" and within(child, parent.left, manager):
            return "the expression is a cast width"
        if kind == "MultipleConcatenationExpression" and within(child, parent.expression, manager):
            return "the expression is a replication count"
        if kind in ("IfGenerate", "CaseGenerate") and within(child, parent.condition, manager):
            return "the expression is a generate condition"
        if kind == "LoopGenerate" and not within(child, parent.block, manager):
            return "the expression is in a genvar loop header"
        if kind == "ElementSelectExpression" and within(child, parent.select, manager):
            index = True
        if kind in ASSIGNMENTS and within(child, parent.left, manager) and not index:
            return "the expression is an assignment target"
        child, parent = parent, parent.parent
    return "the expression is not in a procedural block, a continuous assignment or a function"


def schema_edit(text, tree, rel, row):
    """Rewrite of one row in the original text of its file, as the span of the
    expression, its replacement and the span of its lines, or None and the
    reason."""
    lines = text.splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return None, "its line is gone"
    line = lines[index]
    line_start = sum(len(earlier) for earlier in lines[:index])
    body = line.rstrip("\n")
    new_body = body[:len(body) - len(body.lstrip())] + row["new"]
    mutated = text[:line_start] + new_body + text[line_start + len(body):]
    delta = len(new_body) - len(body)
    prefix = len(os.path.commonprefix([body, new_body]))
    suffix = len(os.path.commonprefix([body[prefix:][::-1], new_body[prefix:][::-1]]))
    start, end = line_start + prefix, line_start + len(body) - suffix
    mutated_tree, errors = parse(mutated, rel)
    if errors:
        return None, "the mutated file does not parse"

    # Grow the span until the old and the new expression have the same ends.
    path = str(ROOT / rel)
    while True:
        old_node, (old_start, old_end) = smallest_expression(tree, path, start, end)
        new_node, (new_start, new_end) = smallest_expression(mutated_tree, path, start, end + delta)
        if old_node is None or new_node is None:
            return None, "no expression of the file holds the change"
        grown = min(old_start, new_start), max(old_end, new_end - delta)
        done = grown == (old_start, old_end) == (new_start, new_end - delta)
        start, end = grown
        if done:
            break
    reason = runtime_reason(old_node, tree.sourceManager) or runtime_reason(new_node, mutated_tree.sourceManager)
    if reason:
        return None, reason

    old_text, new_text = text[start:end], mutated[start:end + delta]
    schema = f"((wac_mutant_pkg::mutant_id == {int(row['id'])}) ? ({new_text}) : ({old_text}))"
    first = text.rfind("\n", 0, start) + 1
    last = text.find("\n", end)
    last = len(text) if last < 0 else last
    rewritten = text[first:start] + schema + text[end:last]
    if rewritten.replace(schema, old_text) != text[first:last] or \
            rewritten.replace(schema, new_text) != mutated[first:last + delta]:
        sys.exit(f"mutants: row {row['id']}: the rewritten line does not give back the original "
                 f"and the mutated line:\n  {rewritten}")
    return (start, end, schema, first, last), None


def plan_group(key, members):
    """Splits a group into rows whose change is chosen at run time, with the
    rewritten text of each file, and rows that run alone, with the reason."""
    plan = {"key": key, "schema": [], "alone": [], "files": {}}
    for rel in dict.fromkeys(row["file"] for row in members):
        text = (ROOT / rel).read_text()
        tree, errors = parse(text, rel)
        edits = []
        for row in (row for row in members if row["file"] == rel):
            if errors:
                plan["alone"].append((row, "the file does not parse"))
                continue
            edit, reason = schema_edit(text, tree, rel, row)
            if edit:
                shared = [other for other, taken in edits if taken[3] <= edit[4] and edit[3] <= taken[4]]
                if shared:
                    edit, reason = None, f"its lines overlap those of row {shared[0]['id']}"
            if edit:
                edits.append((row, edit))
                plan["schema"].append(row)
            else:
                plan["alone"].append((row, reason))
        if not edits:
            continue
        rewritten = text
        for row, (start, end, schema, _, _) in sorted(edits, key=lambda item: -item[1][0]):
            rewritten = rewritten[:start] + schema + rewritten[end:]
        _, errors = parse(rewritten, rel)
        if errors:
            sys.exit(f"mutants: {rel} does not parse once its rows are rewritten")
        plan["files"][rel] = rewritten
    return plan


def schema_copy(copy, plan):
    """Copies the repository for one group and compiles every row of the
    group into it, with the mutant number read from WAC_MUTANT."""
    copy_tree(copy)
    for rel, text in plan["files"].items():
        (copy / rel).write_text(text)
    extra = copy / "build/schema"
    extra.mkdir(parents=True, exist_ok=True)
    (extra / "wac_mutant_pkg.sv").write_text(SCHEMA_PACKAGE)
    (extra / "wac_mutant.cpp").write_text(SCHEMA_SOURCE)
    # The package goes ahead of the RTL that reads it, and the C++ file with the testbench.
    if plan["key"] == "top":
        first, last = copy / "rtl/wac.f", copy / "dv/tb/tb.f"
    else:
        name = plan["key"].partition(":")[2]
        first = last = copy / f"dv/unit/{name}/{name}.f"
    first.write_text("${WAC_ROOT}/build/schema/wac_mutant_pkg.sv\n" + first.read_text())
    last.write_text(last.read_text() + "${WAC_ROOT}/build/schema/wac_mutant.cpp\n")


def binaries(copy):
    """Modification times of the executables of a copy's build."""
    folder = copy / "build/mutant/obj"
    return {path.name: path.stat().st_mtime_ns for path in folder.glob("*")
            if path.is_file() and os.access(path, os.X_OK) and path.suffix not in (".sh", ".pl", ".py")}


def run_group(key, plan, build, env, args, pool, extra):
    """Builds the group's copy once with its original behaviour, then runs each
    row of the group there with its mutant number."""
    verdicts = {}
    if not plan["schema"] and not plan["alone"]:
        return verdicts
    copy = build / f"group_{key.replace(':', '_')}"
    schema_copy(copy, plan)
    members = plan["schema"] + [row for row, _ in plan["alone"]]
    names = list(dict.fromkeys(name for row in members for name in row["test"][4:].split("+"))) \
        if key == "top" else []
    test = "top:" + "+".join(names) if key == "top" else key
    group_env = {**env, "JOBS": str(args.jobs), "COVERAGE": "0" if key == "top" else "1"}

    # Original behaviour
    began = time.monotonic()
    try:
        result = subprocess.run(["bash", "-c", command_of(test)], cwd=copy, capture_output=True, text=True,
                                timeout=args.timeout, env={**group_env, "WAC_MUTANT": "0"})
        output = result.stdout + result.stderr
        built = not re.search(r"^FAIL (build|tables|select|\w+_build)\b", output, re.M)
        if key == "top":
            results = test_results(output)
            failing = {name for name in names if results.get(name) != "passed"}
        else:
            failing = set(re.findall(r"^FAIL (\S+?):? ", output, re.M))
            if result.returncode and not failing:
                failing = {f"{key} (exit {result.returncode})"}
    except subprocess.TimeoutExpired:
        built, failing = False, set()
    first = binaries(copy)
    state = f"failing: {' '.join(sorted(failing))}" if failing else "every test passes"
    if not built:
        state = f"does not build or ran out of time, see {copy / 'build/mutant'}"
    print(f"original design in {key}: {state}, {len(plan['schema'])} rows in the build, "
          f"{time.monotonic() - began:.0f} s", flush=True)
    if not built:
        for row in members:
            print(f"mutant {row['id']} {row['file']}:{row['line']}: no build", flush=True)
            verdicts[row["id"]] = "no build"
        return verdicts

    # A row that runs alone starts from a copy of the group's copy, whose
    # rewritten lines keep their original behaviour with no mutant number, so
    # that its build finds every module but its own in the cache.
    for row, _ in plan["alone"]:
        alone = build / f"mutant_{row['id']}"
        shutil.rmtree(alone, ignore_errors=True)
        shutil.copytree(copy, alone, ignore=lambda folder, names: ["mutant"] if folder == str(copy / "build") else [])
        extra.append(pool.submit(run_row, row, build, group_env, args.timeout, failing, alone))

    for row in plan["schema"]:
        verdicts[row["id"]] = verdict_of(row, copy, {**group_env, "WAC_MUTANT": row["id"]}, args.timeout,
                                         failing, reused=first)
    shutil.rmtree(copy, ignore_errors=True)
    return verdicts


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


def apply(lines, row):
    """Index of the row's line after putting the mutated text in its place."""
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is not None:
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
    return index


def run_row(row, build, env, timeout, failing, copy=None):
    """Applies one row to its own copy, runs its test there and returns the verdict."""
    if copy is None:
        copy = build / f"mutant_{row['id']}"
        copy_tree(copy)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    if apply(lines, row) is None:
        print(f"mutant {row['id']} {row['file']}:{row['line']}: line gone", flush=True)
        verdict = "line gone"
    else:
        target.write_text("".join(lines))
        verdict = verdict_of(row, copy, env, timeout, failing)
    shutil.rmtree(copy, ignore_errors=True)
    return {row["id"]: verdict}


def verdict_of(row, copy, env, timeout, failing, reused=None):
    """Runs the row's test in a copy that holds the row and judges it."""
    began = time.monotonic()
    results = {}
    try:
        result = subprocess.run(["bash", "-c", command_of(row["test"])], cwd=copy,
                                capture_output=True, text=True, timeout=timeout, env=env)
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
        elif failing:
            verdict = "original fails " + " ".join(sorted(failing))
        else:
            # A unit test without a result was stopped by an assertion or by the time limit.
            stopped = [(copy / log).read_text(errors="replace") if (copy / log).exists() else ""
                       for log in re.findall(r"^FAIL \S+: no result \(see (\S+)\)", output, re.M)]
            verdict = "killed" if re.search(r"^FAIL \S+: (?!no result)", output, re.M) \
                or any("%Error" in log for log in stopped) else "survived"
    except subprocess.TimeoutExpired:
        verdict = "timed out"
    killers = [name for name, result in (results.items() if verdict == "killed" else ()) if result == "failed"]
    rebuilt = reused is not None and binaries(copy) != reused
    print(f"mutant {row['id']} {row['file']}:{row['line']}: {verdict}"
          + (f" by {' '.join(killers)}" if killers else "") + f" in {time.monotonic() - began:.0f} s"
          + (" (the build was redone)" if rebuilt else ""), flush=True)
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
