#!/usr/bin/env python3
"""Runs the mutation table: every row's fault on its own copy of the tree, against its test."""

import argparse
import concurrent.futures
import fnmatch
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COPIED = ("rtl", "dv", "tools")
KINDS = ("control", "data")
WAIVER_LIMIT = 2

# Shares of the table by unit: control rows, data rows and the unit's files
SHARES = (
    ("acc", 3, 3, ("rtl/acc/*.v",)),
    ("seq", 1, 1, ("rtl/seq/hb_seq.v", "rtl/seq/hb_seq_lanes.v")),
    ("agen", 0, 1, ("rtl/lane/hb_agen.v", "rtl/lane/hb_addr_map.v",
                    "rtl/lane/hb_addr_scramble.v")),
    ("dgen", 0, 0, ("rtl/lane/hb_dgen.v",)),
    ("port", 0, 1, ("rtl/lane/hb_port.v",)),
    ("cmp", 1, 0, ("rtl/cmp/hb_log.v", "rtl/lane/hb_cmp_lane.v")),
    ("bira", 2, 3, ("rtl/bira/*.v",)),
    ("fuse", 1, 1, ("rtl/repair/hb_fuse.v",)),
    ("rchain", 1, 0, ("rtl/repair/hb_rchain.v",)),
    ("sched", 2, 1, ("rtl/sched/*.v",)),
    ("safe", 2, 1, ("rtl/safe/hb_safe.v", "rtl/lane/hb_safe_lane.v")),
    ("lane", 1, 1, ("rtl/lane/hb_lane.v", "rtl/lane/hb_lane_port.v")),
    ("top", 1, 2, ("rtl/hb_top.v", "rtl/hb_engine.v", "rtl/repair/hb_repair.v")),
    ("lib", 0, 0, ("rtl/lib/*.v",)),
)

# Shares of the rows drawn from one feature's changes: control and data rows
FEATURE_SHARES = (
    ("two-port", 3, 3),
    ("defer", 2, 2),
)
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class Mutant:
    def __init__(self, line_number, fields):
        if len(fields) != 5:
            raise ValueError(f"line {line_number}: name, place, kind, file and test expected")
        self.name, self.place, self.kind, self.path, self.test = fields
        if self.kind not in KINDS:
            raise ValueError(f"line {line_number}: kind must be control or data")
        self.line_number = line_number
        self.old = self.new = self.waiver = self.equivalent = self.returned = None
        self.feature = None


def read_table(path):
    mutants = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            field = re.match(r"^(old|new|waived|equivalent|returned|feature): (.*)$", line)
            if field:
                key = {"waived": "waiver"}.get(field.group(1), field.group(1))
                if not mutants or getattr(mutants[-1], key) is not None:
                    raise ValueError(f"line {number}: {field.group(1)} without a row, or twice")
                setattr(mutants[-1], key, field.group(2))
                continue
            mutants.append(Mutant(number, line.split()))
    for mutant in mutants:
        if mutant.old is None or mutant.new is None or mutant.old == mutant.new:
            raise ValueError(f"line {mutant.line_number}: {mutant.name} needs a different old and new")
        if mutant.waiver is not None and not mutant.waiver.strip():
            raise ValueError(f"line {mutant.line_number}: {mutant.name} is waived without a reason")
        if mutant.returned is not None and not mutant.returned.strip():
            raise ValueError(f"line {mutant.line_number}: {mutant.name} is returned without a reason")
        if mutant.returned is not None and mutant.feature is not None:
            raise ValueError(f"line {mutant.line_number}: {mutant.name} is both returned and "
                             "drawn from a feature")
        if mutant.waiver is not None and mutant.equivalent is not None:
            raise ValueError(f"line {mutant.line_number}: {mutant.name} is both waived and "
                             "claimed equivalent")
    names = [mutant.name for mutant in mutants]
    if len(set(names)) != len(names):
        raise ValueError("row names repeat")
    if sum(1 for mutant in mutants if mutant.waiver) > WAIVER_LIMIT:
        raise ValueError(f"more than {WAIVER_LIMIT} rows are waived")
    return mutants


def make_copy(destination):
    if os.path.isdir(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for part in COPIED:
        shutil.copytree(os.path.join(ROOT, part), os.path.join(destination, part),
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def apply(mutant, destination):
    """Returns None, or why the old text cannot be replaced."""
    path = os.path.join(destination, mutant.path)
    try:
        with open(path) as handle:
            text = handle.read()
    except OSError as failure:
        return f"cannot read {mutant.path}: {failure}"
    count = text.count(mutant.old)
    if count != 1:
        return f"old text found {count} times in {mutant.path}"
    with open(path, "w") as handle:
        handle.write(text.replace(mutant.old, mutant.new))
    return None


def load_runner(copy_root, tag):
    """The copy's own test runner, so that every path it builds starts in the copy."""
    spec = importlib.util.spec_from_file_location("run_tests_" + tag,
                                                  os.path.join(copy_root, "dv", "run_tests.py"))
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    return runner


def prove_equivalent(runner, mutant, clean_root, copy_root, timeout, jobs):
    """Runs the row's eqy or SymbiYosys job on the clean copy against the faulty one.

    Returns (verdict, detail), the verdict being equivalent, survived or error.
    """
    job = mutant.equivalent
    tool = {".eqy": "eqy", ".sby": "sby"}.get(os.path.splitext(job)[1])
    if tool is None:
        return "error", f"{job} is neither an eqy nor a SymbiYosys job"
    if shutil.which(tool) is None:
        return "error", f"{tool} is not installed"
    try:
        with open(os.path.join(ROOT, job)) as handle:
            text = handle.read()
    except OSError as failure:
        return "error", f"cannot read {job}: {failure}"
    config = os.path.join(copy_root, "equivalence" + os.path.splitext(job)[1])
    with open(config, "w") as handle:
        handle.write(text.replace("{gold}", clean_root).replace("{gate}", copy_root))
    log = os.path.join(copy_root, "equivalence.log")
    work = os.path.join(copy_root, "equivalence")
    command = [tool, "-f", "-d", work, config]
    if tool == "eqy":
        command[1:1] = ["-j", str(jobs)]
    with runner.run_slot(), open(log, "w") as handle:
        try:
            code = subprocess.run(command, cwd=copy_root, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "error", f"{tool} time-out after {timeout} s [{log}]"
    if code != 0:
        return "survived", f"{tool} did not prove the designs equivalent [{log}]"
    return "equivalent", f"proved equivalent by {job}"


def test_commands(runner):
    commands = {}
    for key in ("SIM_VERILATE", "SIM_RUN", "SIM_RUN_RANDOM_INIT"):
        commands[key] = os.environ.get(key) or runner.tool_default(key)
        if not commands[key]:
            return None, f"{key} is neither set nor in tools/tools.mk"
    return commands, ""


def find_test(runner, copy_root, name):
    tests = {test.name: test for test in
             runner.read_testlist(os.path.join(copy_root, "dv", "testlist.txt"))}
    return tests.get(name)


def build_target(runner, copy_root, target):
    """Builds the top-level binary of one build in the copy. Returns (binary or None, detail)."""
    commands, problem = test_commands(runner)
    if commands is None:
        return None, problem
    out_root = os.path.join(copy_root, "build", "tb", "sim")
    binary, log = runner.build_top(target, "sim", commands["SIM_VERILATE"],
                                   os.path.join(out_root, target), 2)
    if binary is None:
        return None, f"build failed, see {log}"
    return binary, ""


def run_test(runner, copy_root, name, timeout, built=None):
    """Returns (verdict, detail): pass, fail (the test caught a fault) or error."""
    test = find_test(runner, copy_root, name)
    if test is None:
        return "error", f"{name} is not in the test list"
    commands, problem = test_commands(runner)
    if commands is None:
        return "error", problem
    out_root = os.path.join(copy_root, "build", "tb", "sim")
    run_dir = os.path.join(out_root, "run", name)
    if test.kind == "top":
        binary, detail = built if built else build_target(runner, copy_root, test.target)
        if binary is None:
            return "error", detail
        outcome, detail, _, log = runner.run_top(test, binary, run_dir, timeout)
        if outcome == "crash":
            return "error", f"{detail} [{log}]"
        return outcome, f"{detail} [{log}]"
    if test.kind == "unit":
        outcome, detail, _, log = runner.run_unit(
            test, "sim", commands["SIM_RUN"], commands["SIM_VERILATE"], run_dir, timeout, 2,
            commands["SIM_RUN_RANDOM_INIT"])
        if outcome == "pass":
            return "pass", ""
        # Only a run that reached the testbench's own summary has simulated the fault
        try:
            with open(log, errors="replace") as handle:
                text = handle.read()
        except OSError:
            text = ""
        top = test.args[0]
        if outcome == "fail" and re.search(
                r"^\s*" + re.escape(top) + r": \d+ passed, \d+ failed\s*$", text, re.M):
            return "fail", f"{detail} [{log}]"
        return "error", f"{detail} [{log}]"
    return "error", f"{name} is a {test.kind} test, and only top and unit tests can catch a fault"


def unit_of(path):
    for unit, _, _, patterns in SHARES:
        if any(fnmatch.fnmatch(path, pattern) for pattern in patterns):
            return unit
    return None


def check_shares(mutants):
    """Every row belongs to a unit, and each unit and feature has exactly its share of each kind.

    Returned rows count in no share, because they were not drawn with the others, and a
    feature's rows count in the feature's share instead of their unit's.
    """
    problems = []
    counts = {unit: {kind: 0 for kind in KINDS} for unit, _, _, _ in SHARES}
    features = {feature: {kind: 0 for kind in KINDS} for feature, _, _ in FEATURE_SHARES}
    for mutant in mutants:
        unit = unit_of(mutant.path)
        if unit is None:
            problems.append(f"{mutant.name}: {mutant.path} belongs to no unit")
            continue
        if mutant.feature is not None:
            if mutant.feature not in features:
                problems.append(f"{mutant.name}: no feature named {mutant.feature}")
            else:
                features[mutant.feature][mutant.kind] += 1
        elif mutant.returned is None:
            counts[unit][mutant.kind] += 1
    for unit, control, data, _ in SHARES:
        if (counts[unit]["control"], counts[unit]["data"]) != (control, data):
            problems.append(f"{unit} has {counts[unit]['control']} control and "
                            f"{counts[unit]['data']} data rows, its share is {control} and {data}")
    for feature, control, data in FEATURE_SHARES:
        found = features[feature]
        if (found["control"], found["data"]) != (control, data):
            problems.append(f"feature {feature} has {found['control']} control and "
                            f"{found['data']} data rows, its share is {control} and {data}")
    return problems


def summary_table(results):
    """Per-unit and per-kind counts of the verdicts, as printed lines."""
    columns = ("rows", "share", "returned", "killed", "equivalent", "waived", "survived",
               "error")
    lines = ["%-8s" % "unit" + "".join("%11s" % column for column in columns)]
    unit_rows = [r for r in results if r[0].feature is None]
    groups = [(unit, control + data, [r for r in unit_rows if unit_of(r[0].path) == unit])
              for unit, control, data, _ in SHARES]
    groups.append(("other", 0, [r for r in unit_rows if unit_of(r[0].path) is None]))
    groups += [(feature, control + data, [r for r in results if r[0].feature == feature])
               for feature, control, data in FEATURE_SHARES]
    shares = [(c, d) for _, c, d, _ in SHARES] + [(c, d) for _, c, d in FEATURE_SHARES]
    for kind in KINDS:
        groups.append((kind, sum(c if kind == "control" else d for c, d in shares),
                       [r for r in results if r[0].kind == kind]))
    groups.append(("all", sum(c + d for c, d in shares), results))
    for label, share, rows in groups:
        if label == "other" and not rows:
            continue
        if label == KINDS[0]:
            lines.append("")
        values = [len(rows), share, sum(1 for r in rows if r[0].returned is not None)]
        values += [sum(1 for r in rows if r[1] == verdict) for verdict in columns[3:]]
        lines.append("%-8s" % label + "".join("%11d" % value for value in values))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants.txt"))
    parser.add_argument("-k", dest="names", help="run only these rows (names separated by commas)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    parser.add_argument("--test", help="run the chosen rows against this test instead of their own")
    options = parser.parse_args()
    started = time.time()

    try:
        mutants = read_table(options.table)
    except (OSError, ValueError) as failure:
        print(f"mutation table: {failure}")
        print("0 passed, 1 failed")
        return 1
    problems = [] if options.names or options.test else check_shares(mutants)
    for problem in problems:
        print(f"mutation table: {problem}")
    if options.names:
        wanted = options.names.split(",")
        unknown = [name for name in wanted if name not in {mutant.name for mutant in mutants}]
        if unknown:
            print("no row named " + " ".join(unknown))
            print("0 passed, 1 failed")
            return 1
        mutants = [mutant for mutant in mutants if mutant.name in wanted]
    if options.test:
        for mutant in mutants:
            mutant.test = options.test
    if not mutants:
        print("no row matches")
        print("0 passed, 1 failed")
        return 1
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)

    # One compiler cache for the clean copy and every faulty one
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", ROOT)

    base_root = os.path.join(work, "clean")
    make_copy(base_root)
    base_runner = load_runner(base_root, "clean")
    base_tests = sorted({mutant.test for mutant in mutants})
    copies = {}
    for mutant in mutants:
        copy_root = os.path.join(work, mutant.name)
        make_copy(copy_root)
        problem = apply(mutant, copy_root)
        copies[mutant.name] = (copy_root, problem,
                               None if problem else load_runner(copy_root, mutant.name))

    # Every test first passes on a clean copy, or a failure under a fault means nothing.
    # The clean top-level binaries build in the same pass as the clean unit runs, and each
    # one is shared by its tests. The faulty binaries build after them, so that they take
    # the testbench objects from the compiler cache and compile only the changed design.
    def top_target(name):
        test = find_test(base_runner, base_root, name)
        return test.target if test is not None and test.kind == "top" else None

    # The proofs of the rows claimed equivalent need no build, and one of them takes longer
    # than the rest of the table, so they start first and run beside everything else
    proof_pool = concurrent.futures.ThreadPoolExecutor(max(1, options.jobs // 2))
    proofs = {mutant.name: proof_pool.submit(prove_equivalent, copies[mutant.name][2], mutant,
                                             base_root, copies[mutant.name][0],
                                             options.timeout * 2, max(2, options.jobs // 2))
              for mutant in mutants if mutant.equivalent and not copies[mutant.name][1]}

    base = {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        clean_builds = {target: pool.submit(build_target, base_runner, base_root, target)
                        for target in sorted({top_target(name) for name in base_tests} - {None})}
        clean = {name: pool.submit(run_test, base_runner, base_root, name, options.timeout)
                 for name in base_tests if not top_target(name)}
        clean_built = {target: future.result() for target, future in clean_builds.items()}
        builds = {}
        for mutant in mutants:
            copy_root, problem, runner = copies[mutant.name]
            if not problem and top_target(mutant.test):
                builds[mutant.name] = pool.submit(build_target, runner, copy_root,
                                                  top_target(mutant.test))
        clean.update({name: pool.submit(run_test, base_runner, base_root, name, options.timeout,
                                        clean_built[top_target(name)])
                      for name in base_tests if top_target(name)})
        for name in base_tests:
            base[name] = clean[name].result()
            verdict, detail = base[name]
            say(f"clean {name}: {verdict} {detail}".rstrip())
        built = {name: future.result() for name, future in builds.items()}

    def one(mutant):
        copy_root, problem, runner = copies[mutant.name]
        if problem:
            return mutant, "error", problem
        if base[mutant.test][0] != "pass":
            return mutant, "error", f"{mutant.test} does not pass without the fault"
        verdict, detail = run_test(runner, copy_root, mutant.test, options.timeout,
                                   built.get(mutant.name))
        if verdict == "fail":
            if mutant.equivalent:
                return mutant, "error", f"caught although the row claims equivalence: {detail}"
            return mutant, "killed", detail
        if verdict != "pass":
            return mutant, "error", detail
        if mutant.equivalent:
            return (mutant,) + proofs[mutant.name].result()
        if mutant.waiver:
            return mutant, "waived", mutant.waiver
        return mutant, "survived", ""

    results = []
    order = sorted(mutants, key=lambda mutant: mutant.name not in built)
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for mutant, verdict, detail in pool.map(one, order):
            results.append((mutant, verdict, detail))
            say(f"{verdict.upper()} {mutant.name} ({mutant.kind}, {mutant.path}, {mutant.test})"
                + (f": {detail}" if detail and verdict != "killed" else ""))
    proof_pool.shutdown(wait=True)

    print()
    for line in summary_table(results):
        print(line)
    counts = {verdict: sum(1 for result in results if result[1] == verdict)
              for verdict in ("killed", "equivalent", "waived", "survived", "error")}
    print()
    returned = sum(1 for result in results if result[0].returned is not None)
    print(f"{len(results)} rows ({returned} returned): {counts['killed']} killed, "
          f"{counts['equivalent']} proved equivalent, {counts['waived']} waived, "
          f"{counts['survived']} survived, "
          f"{counts['error']} errors ({time.time() - started:.0f} s on {options.jobs} workers)")
    failed = counts["survived"] + counts["error"] + len(problems)
    print(f"{len(results) - counts['survived'] - counts['error']} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
