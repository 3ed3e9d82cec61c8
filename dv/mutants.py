#!/usr/bin/env python3
"""Runs the mutation table: every row's fault on its own copy of the tree, against its test."""

import argparse
import concurrent.futures
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import threading

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COPIED = ("rtl", "dv", "tools")
KINDS = ("control", "data")
WAIVER_LIMIT = 2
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
        self.old = self.new = self.waiver = self.equivalent = None


def read_table(path):
    mutants = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            field = re.match(r"^(old|new|waived|equivalent): (.*)$", line)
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


def prove_equivalent(mutant, clean_root, copy_root, timeout):
    """Runs the row's eqy or SymbiYosys job on the clean copy against the faulty one."""
    job = mutant.equivalent
    tool = {".eqy": "eqy", ".sby": "sby"}.get(os.path.splitext(job)[1])
    if tool is None:
        return False, f"{job} is neither an eqy nor a SymbiYosys job"
    if shutil.which(tool) is None:
        return False, f"{tool} is not installed"
    try:
        with open(os.path.join(ROOT, job)) as handle:
            text = handle.read()
    except OSError as failure:
        return False, f"cannot read {job}: {failure}"
    config = os.path.join(copy_root, "equivalence" + os.path.splitext(job)[1])
    with open(config, "w") as handle:
        handle.write(text.replace("{gold}", clean_root).replace("{gate}", copy_root))
    log = os.path.join(copy_root, "equivalence.log")
    work = os.path.join(copy_root, "equivalence")
    command = [tool, "-f", "-d", work, config]
    if tool == "eqy":
        command[1:1] = ["-j", "2"]
    with open(log, "w") as handle:
        try:
            code = subprocess.run(command, cwd=copy_root, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return False, f"{tool} time-out after {timeout} s [{log}]"
    if code != 0:
        return False, f"{tool} did not prove the designs equivalent [{log}]"
    return True, f"proved equivalent by {job}"


def run_test(runner, copy_root, name, timeout):
    """Returns (verdict, detail): pass, fail (the test caught a fault) or error."""
    tests = {test.name: test for test in
             runner.read_testlist(os.path.join(copy_root, "dv", "testlist.txt"))}
    test = tests.get(name)
    if test is None:
        return "error", f"{name} is not in the test list"
    commands = {}
    for key in ("SIM_VERILATE", "SIM_RUN", "SIM_RUN_RANDOM_INIT"):
        commands[key] = os.environ.get(key) or runner.tool_default(key)
        if not commands[key]:
            return "error", f"{key} is neither set nor in tools/tools.mk"
    out_root = os.path.join(copy_root, "build", "tb", "sim")
    run_dir = os.path.join(out_root, "run", name)
    if test.kind == "top":
        binary, log = runner.build_top(test.target, "sim", commands["SIM_VERILATE"],
                                       os.path.join(out_root, test.target), 2)
        if binary is None:
            return "error", f"build failed, see {log}"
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants.txt"))
    parser.add_argument("-k", dest="names", help="run only these rows (names separated by commas)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    parser.add_argument("--test", help="run the chosen rows against this test instead of their own")
    options = parser.parse_args()

    try:
        mutants = read_table(options.table)
    except (OSError, ValueError) as failure:
        print(f"mutation table: {failure}")
        print("0 passed, 1 failed")
        return 1
    if options.names:
        wanted = options.names.split(",")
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

    # Every test first passes on a clean copy, or a failure under a fault means nothing
    base_root = os.path.join(work, "clean")
    make_copy(base_root)
    base_runner = load_runner(base_root, "clean")
    base_tests = sorted({mutant.test for mutant in mutants})
    base = {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = {name: pool.submit(run_test, base_runner, base_root, name, options.timeout)
                   for name in base_tests}
        for name, future in futures.items():
            base[name] = future.result()
            verdict, detail = base[name]
            say(f"clean {name}: {verdict} {detail}".rstrip())

    copies = {}
    for mutant in mutants:
        copy_root = os.path.join(work, mutant.name)
        make_copy(copy_root)
        problem = apply(mutant, copy_root)
        copies[mutant.name] = (copy_root, problem,
                               None if problem else load_runner(copy_root, mutant.name))

    def one(mutant):
        copy_root, problem, runner = copies[mutant.name]
        if problem:
            return mutant, "error", problem
        if base[mutant.test][0] != "pass":
            return mutant, "error", f"{mutant.test} does not pass without the fault"
        verdict, detail = run_test(runner, copy_root, mutant.test, options.timeout)
        if verdict == "fail":
            if mutant.equivalent:
                return mutant, "error", f"caught although the row claims equivalence: {detail}"
            return mutant, "killed", detail
        if verdict != "pass":
            return mutant, "error", detail
        if mutant.equivalent:
            proved, detail = prove_equivalent(mutant, base_root, copy_root, options.timeout * 2)
            return mutant, "equivalent" if proved else "survived", detail
        return mutant, "survived", ""

    counts = {"killed": 0, "equivalent": 0, "survived": 0, "waived": 0, "error": 0}
    kinds = {kind: [0, 0] for kind in KINDS}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for mutant, verdict, detail in pool.map(one, mutants):
            if verdict == "survived" and mutant.waiver:
                verdict = "waived"
                detail = mutant.waiver
            counts[verdict] += 1
            kinds[mutant.kind][1] += 1
            if verdict == "killed":
                kinds[mutant.kind][0] += 1
            say(f"{verdict.upper()} {mutant.name} ({mutant.kind}, {mutant.path}, {mutant.test})"
                + (f": {detail}" if detail and verdict != "killed" else ""))

    for kind in KINDS:
        print(f"{kind}: {kinds[kind][0]} of {kinds[kind][1]} killed")
    print(f"{counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['survived']} survived, {counts['waived']} waived, {counts['error']} errors")
    print(f"{counts['killed'] + counts['equivalent'] + counts['waived']} passed, "
          f"{counts['survived'] + counts['error']} failed")
    return 1 if counts["survived"] or counts["error"] else 0


if __name__ == "__main__":
    sys.exit(main())
