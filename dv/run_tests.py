#!/usr/bin/env python3
"""Builds and runs the tests of dv/testlist.txt."""

import argparse
import concurrent.futures
import contextlib
import fcntl
import fnmatch
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_DIR = os.path.join(ROOT, "dv", "tb")
MODEL_DIR = os.path.join(ROOT, "dv", "model")
SVA_DIR = os.path.join(ROOT, "dv", "sva")
CASES_DIR = os.path.join(ROOT, "dv", "tests", "cases")
COVERAGE_DIR = os.path.join(ROOT, "dv", "coverage")
BUILD_DEFINES = {"large": "HB_BUILD_LARGE", "large8": "HB_BUILD_LARGE8", "small": "HB_BUILD_SMALL"}
print_lock = threading.Lock()

# CPU seconds of every build and run of this call, printed at the end
cpu_total = {"seconds": 0.0}
cpu_lock = threading.Lock()

# Coverage runs add counters to every build and keep one data file per test
coverage = {"sources": [], "on": False, "options": {}}

# The counters make the generated C++ several times larger, and compiling it takes most of a
# coverage run. Set-up code runs once and is left unoptimized, the rest gets -O1. A unit test
# that runs for a second or less can ask for -O0 in the coverage test names, and one whose
# conversion is slow for -fno-gate, which changes neither its points nor its counts.
COVERAGE_OPT = {"fast": "-O1", "slow": "-O0", "global": "-O1"}
COVERAGE_TEST_OPTIONS = ("-O0", "-O1", "-O2", "-fno-gate")


def coverage_make(name=None):
    if not coverage["on"]:
        return []
    options = coverage["options"].get(name, [])
    fast = ([option for option in options if option.startswith("-O")] or [COVERAGE_OPT["fast"]])[0]
    return [option for option in options if option.startswith("-f")] + [
        "-MAKEFLAGS", "OPT_FAST=" + fast, "-MAKEFLAGS", "OPT_SLOW=" + COVERAGE_OPT["slow"],
        "-MAKEFLAGS", "OPT_GLOBAL=" + COVERAGE_OPT["global"]]


def coverage_args(run_dir):
    if not coverage["on"]:
        return []
    return ["+verilator+coverage+file+" + os.path.join(run_dir, "coverage.dat")]


def coverage_missing(outcome, run_dir):
    return (coverage["on"] and outcome[0] == "pass"
            and not os.path.exists(os.path.join(run_dir, "coverage.dat")))


# Coverage figures are kept per memory table. The large8 build takes the large build's
# lanes, so its tests count with the large one. A unit test that includes no table counts
# with both.
COVERAGE_CONFIGURATIONS = {"large": "large", "large8": "large", "small": "small"}


def coverage_configuration(test):
    if test.kind == "top":
        return [COVERAGE_CONFIGURATIONS[test.target]]
    with open(os.path.join(ROOT, test.target)) as handle:
        tables = re.findall(r"\+incdir\+rtl/cfg/(\w+)", handle.read())
    found = {COVERAGE_CONFIGURATIONS[table] for table in tables if table in COVERAGE_CONFIGURATIONS}
    return sorted(found or set(COVERAGE_CONFIGURATIONS.values()))


def coverage_mark(test, outcome, run_dir):
    if coverage["on"] and outcome[0] == "pass":
        with open(os.path.join(run_dir, "configuration"), "w") as handle:
            handle.write(" ".join(coverage_configuration(test)) + "\n")


def say(text):
    with print_lock:
        print(text, flush=True)


def seed_number(text):
    """Same hash as the testbench's hash_seed, so +verilator+seed follows +seed."""
    if text.isdigit():
        return int(text)
    value = 1469598103934665603
    for byte in text.encode():
        value ^= byte
        value = (value * 1099511628211) & 0xFFFFFFFFFFFFFFFF
    return value & 0x7FFFFFFF


class Test:
    def __init__(self, line_number, fields):
        if len(fields) < 3:
            raise ValueError(f"testlist line {line_number}: name, kind and target expected")
        self.name, self.kind, self.target = fields[0], fields[1], fields[2]
        self.args = fields[3:]
        if self.kind not in ("top", "unit", "cpp", "harness"):
            raise ValueError(f"testlist line {line_number}: kind must be top, unit, cpp or harness")
        if self.kind in ("unit", "harness") and not self.args:
            raise ValueError(f"testlist line {line_number}: a {self.kind} test names its top module")
        if self.kind == "harness" and not any(arg[6:] in BUILD_DEFINES for arg in self.args
                                              if arg.startswith("build=")):
            raise ValueError(f"testlist line {line_number}: a harness test names its build=")

    def seed_text(self):
        for arg in self.args:
            if arg.startswith("+seed="):
                return arg[len("+seed="):]
        return self.name


def read_testlist(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                tests.append(Test(number, line.split()))
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip() or "no reason given"
    return known


class Seconds(float):
    """Wall-clock seconds of a run that also carry its CPU seconds, for shared machines."""

    def __new__(cls, wall, cpu=None):
        value = super().__new__(cls, wall)
        value.cpu = cpu
        return value


def timing(seconds):
    cpu = getattr(seconds, "cpu", None)
    if cpu is None:
        return f"{seconds:.1f} s"
    return f"{seconds:.1f} s, {cpu:.1f} s cpu"


@contextlib.contextmanager
def run_slot():
    """Holds one run slot of the pool that HB_RUN_SLOTS names (FOLDER:COUNT), if it is set.

    Under make ci every step's runs share one pool with a slot per core, so that a run's
    time-out counts the run and not the wait for a free core behind the other steps.
    """
    spec = os.environ.get("HB_RUN_SLOTS", "")
    if not spec:
        yield
        return
    folder, _, count = spec.rpartition(":")
    os.makedirs(folder, exist_ok=True)
    while True:
        for index in range(max(1, int(count))):
            with open(os.path.join(folder, f"slot{index}"), "a") as handle:
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                except OSError:
                    continue
                yield
                return
        time.sleep(0.2)


def add_cpu(usage):
    with cpu_lock:
        cpu_total["seconds"] += usage.ru_utime + usage.ru_stime


def run_logged(command, log_path, cwd, timeout, env=None):
    """Runs a command into a log; returns (exit code or None on time-out, seconds)."""
    with run_slot():
        return run_in_slot(command, log_path, cwd, timeout, env)


def run_in_slot(command, log_path, cwd, timeout, env):
    start = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(part) for part in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=env, start_new_session=True)
        except OSError as failure:
            log.write(f"cannot start: {failure}\n")
            return 127, Seconds(time.time() - start)

        # wait4 gives the child's own CPU time, which a loaded machine leaves intact
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.time() - start > timeout:
                os.killpg(process.pid, 9)
                _, _, usage = os.wait4(process.pid, 0)
                add_cpu(usage)
                process.returncode = -9
                log.write(f"\nkilled after {timeout} s\n")
                return None, Seconds(time.time() - start)
            time.sleep(0.1)
        code = os.waitstatus_to_exitcode(status)
        process.returncode = code
    add_cpu(usage)
    return code, Seconds(time.time() - start, usage.ru_utime + usage.ru_stime)


def build_environment():
    """Environment of a build, with ccache where it is installed.

    The cache lives in the build folder because CI runs with an empty HOME. It keys on the
    preprocessed source alone (no direct mode), so a header that appears earlier in the
    include path can never give a stale hit. Paths under CCACHE_BASEDIR are hashed relative
    to the object folder, so a mutant copy of the tree shares the objects of its clean build.
    """
    env = dict(os.environ)
    if "OBJCACHE" not in env and shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    env.setdefault("CCACHE_BASEDIR", ROOT)
    env.setdefault("CCACHE_NODIRECT", "1")
    return env


def tb_sources():
    sources = sorted(os.path.join(TB_DIR, name) for name in os.listdir(TB_DIR)
                     if name.endswith(".cpp"))
    sources += sorted(os.path.join(MODEL_DIR, name) for name in os.listdir(MODEL_DIR)
                      if name.endswith(".cpp") and not name.startswith("test_"))
    return sources


def sva_sources():
    if not os.path.isdir(SVA_DIR):
        return []
    return sorted(os.path.join(SVA_DIR, name) for name in os.listdir(SVA_DIR)
                  if name.endswith(".sv"))


def build_top(build, tool, verilate, out_dir, jobs):
    """Verilates hb_top with the C++ testbench; returns (binary or None, log)."""
    os.makedirs(out_dir, exist_ok=True)
    obj = os.path.join(out_dir, "obj")
    log = os.path.join(out_dir, "build.log")
    filelist = os.path.join(ROOT, "rtl", build + ".f")
    optimize = [] if coverage["on"] else ["-O2"]
    cflags = " ".join(optimize + ["-std=c++17", "-I" + TB_DIR, "-I" + MODEL_DIR,
                                  "-D" + BUILD_DEFINES[build]])
    command = shlex.split(verilate) + [
        "--cc", "--exe", "--build", "--assert", "-j", str(jobs),
        "--x-initial", "unique", "--top-module", "hb_top",
        "-Wno-fatal", "-Mdir", obj, "-o", "hb_tb",
        "-CFLAGS", cflags, "-f", filelist,
    ] + coverage_make() + sva_sources() + tb_sources() + coverage["sources"]
    if shutil.which(command[0]) is None:
        with open(log, "w") as handle:
            handle.write(f"{command[0]} is not installed\n")
        return None, log
    code, seconds = run_logged(command, log, ROOT, 3600, build_environment())
    say(f"BUILT {build} ({timing(seconds)})")
    binary = os.path.join(obj, "hb_tb")
    if code != 0 or not os.path.exists(binary):
        return None, log
    return binary, log


def first_error(log_path):
    try:
        with open(log_path, errors="replace") as handle:
            for line in handle:
                if re.search(r"\bERROR\b|%Error|error:|FAIL|Assertion", line):
                    return line.strip()[:200]
    except OSError:
        pass
    return ""


def top_args(test):
    args = list(test.args)
    if not any(arg.startswith("+seed=") for arg in args):
        args.append("+seed=" + test.name)
    return args + ["+verilator+rand+reset+2",
                   f"+verilator+seed+{seed_number(test.seed_text()) or 1}", "+cases=" + CASES_DIR]


def run_top(test, binary, run_dir, timeout):
    os.makedirs(run_dir, exist_ok=True)
    log = os.path.join(run_dir, "test.log")
    args = top_args(test) + coverage_args(run_dir)
    code, seconds = run_logged([binary] + args, log, run_dir, timeout)
    if code is None:
        return "crash", f"time-out after {timeout} s", seconds, log
    with open(log, errors="replace") as handle:
        text = handle.read()
    verdict_pass = re.search(r"^PASS \S+$", text, re.M) is not None
    verdict_fail = re.search(r"^FAIL ", text, re.M) is not None
    if code == 0 and verdict_pass and not verdict_fail:
        return "pass", "", seconds, log
    if code in (0, 1) and (verdict_fail or verdict_pass):
        return "fail", first_error(log), seconds, log
    return "crash", f"exit code {code}, no verdict: {first_error(log)}", seconds, log


def run_unit(test, tool, sim_run, verilate, run_dir, timeout, jobs, random_init):
    os.makedirs(run_dir, exist_ok=True)
    log = os.path.join(run_dir, "test.log")
    filelist = os.path.join(ROOT, test.target)
    top = test.args[0]
    extra = [arg for arg in test.args[1:] if not arg.startswith("dut=")]
    duts = [arg[4:] for arg in test.args[1:] if arg.startswith("dut=")]
    seed = str(seed_number(test.seed_text()) or 1)
    if not os.path.exists(filelist):
        with open(log, "w") as handle:
            handle.write(f"file list {test.target} does not exist\n")
        return "crash", "missing file list", 0.0, log
    if tool == "verilator":
        obj = os.path.join(run_dir, "obj")
        build_log = os.path.join(run_dir, "build.log")
        command = shlex.split(verilate) + [
            "--binary", "--timing", "--assert", "-j", str(jobs), "-Wno-fatal",
            "--x-initial", "unique", "--top-module", top, "-Mdir", obj, "-o", top,
            "-f", filelist] + coverage_make(test.name)
        if shutil.which(command[0]) is None:
            return "crash", f"{command[0]} is not installed", 0.0, log
        code, seconds = run_logged(command, build_log, ROOT, 1800, build_environment())
        say(f"BUILT {test.name} ({timing(seconds)})")
        if code != 0:
            return "crash", "build failed, see " + build_log, 0.0, build_log
        command = [os.path.join(obj, top), "+verilator+rand+reset+2",
                   "+verilator+seed+" + seed] + extra + coverage_args(run_dir)
        code, seconds = run_logged(command, log, ROOT, timeout)
    else:
        command = shlex.split(sim_run) + ["-f", filelist, "--top", top, "--seed", seed]
        for dut in duts:
            command += shlex.split(random_init.replace("%SEED%", seed).replace("%DUT%", dut))
        command += extra
        if shutil.which(command[0]) is None:
            return "crash", f"{command[0]} is not installed", 0.0, log
        code, seconds = run_logged(command, log, ROOT, timeout)
    if code is None:
        return "crash", f"time-out after {timeout} s", seconds, log
    with open(log, errors="replace") as handle:
        text = handle.read()
    summary = re.findall(r"^\s*" + re.escape(top) + r": (\d+) passed, (\d+) failed\s*$", text, re.M)
    if not summary:
        if code == 0:
            return "crash", "no summary line", seconds, log
        return "fail", first_error(log) or f"exit code {code}", seconds, log
    passed, failed = (int(value) for value in summary[-1])
    if code == 0 and failed == 0 and passed > 0:
        return "pass", "", seconds, log
    return "fail", f"{passed} passed, {failed} failed: {first_error(log)}", seconds, log


harness_builds = {}
harness_lock = threading.Lock()


def harness_key(test):
    build = [arg[6:] for arg in test.args if arg.startswith("build=")][0]
    return (test.target, test.args[0], build)


def harness_waits(test):
    """True while another worker builds this test's harness, so it would only block."""
    with harness_lock:
        if harness_key(test) not in harness_builds:
            return False
        lock, result = harness_builds[harness_key(test)]
    return not result and lock.locked()


def build_harness(test, verilate, out_root, jobs):
    """Verilates a unit wrapper with its C++ harness once for every test that shares them."""
    top = test.args[0]
    build = [arg[6:] for arg in test.args if arg.startswith("build=")][0]
    key = harness_key(test)
    with harness_lock:
        if key not in harness_builds:
            harness_builds[key] = (threading.Lock(), [])
        lock, result = harness_builds[key]
    with lock:
        if result:
            return result[0]
        stem = os.path.splitext(os.path.basename(test.target))[0]
        out_dir = os.path.join(out_root, "harness", stem + "." + top)
        os.makedirs(out_dir, exist_ok=True)
        obj = os.path.join(out_dir, "obj")
        log = os.path.join(out_dir, "build.log")
        main_source = os.path.join(ROOT, os.path.dirname(test.target), top + ".cpp")
        model_sources = sorted(os.path.join(MODEL_DIR, name) for name in os.listdir(MODEL_DIR)
                               if name.endswith(".cpp") and not name.startswith("test_"))
        cflags = " ".join(["-O2", "-std=c++17", "-I" + TB_DIR, "-I" + MODEL_DIR,
                           "-D" + BUILD_DEFINES[build]])
        command = shlex.split(verilate) + [
            "--cc", "--exe", "--build", "--assert", "-j", str(jobs),
            "--x-initial", "unique", "--top-module", top,
            "-Wno-fatal", "-Mdir", obj, "-o", top,
            "-CFLAGS", cflags, "-f", os.path.join(ROOT, test.target),
            main_source] + model_sources
        binary = None
        if shutil.which(command[0]) is None:
            with open(log, "w") as handle:
                handle.write(f"{command[0]} is not installed\n")
        elif not os.path.exists(main_source):
            with open(log, "w") as handle:
                handle.write(f"harness source {main_source} does not exist\n")
        else:
            code, seconds = run_logged(command, log, ROOT, 3600, build_environment())
            say(f"BUILT {stem}.{top} ({timing(seconds)})")
            if code == 0 and os.path.exists(os.path.join(obj, top)):
                binary = os.path.join(obj, top)
        result.append((binary, log))
        return result[0]


def run_harness(test, verilate, out_root, run_dir, timeout, jobs):
    """A Verilated unit wrapper driven by a C++ harness with the unit test's summary line."""
    os.makedirs(run_dir, exist_ok=True)
    log = os.path.join(run_dir, "test.log")
    binary, build_log = build_harness(test, verilate, out_root, jobs)
    if binary is None:
        return "crash", "build failed, see " + build_log, 0.0, build_log
    top = test.args[0]
    args = [arg for arg in test.args[1:] if not arg.startswith("build=")]
    if not any(arg.startswith("+seed=") for arg in args):
        args.append("+seed=" + test.name)
    args += ["+verilator+rand+reset+2", f"+verilator+seed+{seed_number(test.seed_text()) or 1}"]
    code, seconds = run_logged([binary] + args, log, run_dir, timeout)
    if code is None:
        return "crash", f"time-out after {timeout} s", seconds, log
    with open(log, errors="replace") as handle:
        text = handle.read()
    summary = re.findall(r"^\s*" + re.escape(top) + r": (\d+) passed, (\d+) failed\s*$", text, re.M)
    if not summary:
        return "crash" if code == 0 else "fail", first_error(log) or "no summary line", seconds, log
    passed, failed = (int(value) for value in summary[-1])
    if code == 0 and failed == 0 and passed > 0:
        return "pass", "", seconds, log
    return "fail", f"{passed} passed, {failed} failed: {first_error(log)}", seconds, log


def repair_target_lines(results):
    """Sums the repair target of the seeded harness logs, per build and overall."""
    totals = {}
    for test, log in results:
        if test.kind != "harness" or any(arg.startswith("+directed=") for arg in test.args):
            continue
        build = [arg[6:] for arg in test.args if arg.startswith("build=")][0]
        try:
            with open(log, errors="replace") as handle:
                text = handle.read()
        except OSError:
            continue
        for hits, repairable in re.findall(
                r"^repair target: (\d+) of (\d+) repairable maps repaired", text, re.M):
            entry = totals.setdefault(build, [0, 0])
            entry[0] += int(hits)
            entry[1] += int(repairable)
    lines = []
    if not totals:
        return lines
    overall = [0, 0]
    for build in sorted(totals):
        hits, repairable = totals[build]
        overall[0] += hits
        overall[1] += repairable
        percent = 100.0 * hits / repairable if repairable else 100.0
        lines.append(f"repair target, {build} build: {hits} of {repairable} repairable maps "
                     f"repaired ({percent:.1f}%)")
    if len(totals) > 1:
        percent = 100.0 * overall[0] / overall[1] if overall[1] else 100.0
        lines.append(f"repair target, overall: {overall[0]} of {overall[1]} repairable maps "
                     f"repaired ({percent:.1f}%)")
    return lines


def run_cpp(test, run_dir, timeout):
    """A self-checking C++ program: target is a source glob, the first argument its name."""
    os.makedirs(run_dir, exist_ok=True)
    log = os.path.join(run_dir, "test.log")
    name = test.args[0]
    sources = sorted(glob.glob(os.path.join(ROOT, test.target)))
    if not sources:
        with open(log, "w") as handle:
            handle.write(f"no source matches {test.target}\n")
        return "crash", "no sources", 0.0, log
    binary = os.path.join(run_dir, name)
    build_log = os.path.join(run_dir, "build.log")
    command = ["g++", "-std=c++17", "-O2", "-Wall", "-Werror", "-I" + os.path.join(ROOT, "dv", "tb"),
               "-I" + os.path.join(ROOT, "dv", "model"), "-o", binary] + sources
    if shutil.which(command[0]) is None:
        return "crash", "g++ is not installed", 0.0, log
    code, _ = run_logged(command, build_log, ROOT, 900)
    if code != 0:
        return "crash", "build failed, see " + build_log, 0.0, build_log
    code, seconds = run_logged([binary] + test.args[1:], log, ROOT, timeout)
    if code is None:
        return "crash", f"time-out after {timeout} s", seconds, log
    with open(log, errors="replace") as handle:
        text = handle.read()
    summary = re.findall(r"^\s*" + re.escape(name) + r": (\d+) passed, (\d+) failed\s*$", text, re.M)
    if not summary:
        return "crash" if code == 0 else "fail", "no summary line", seconds, log
    passed, failed = (int(value) for value in summary[-1])
    if code == 0 and failed == 0 and passed > 0:
        return "pass", "", seconds, log
    return "fail", f"{passed} passed, {failed} failed: {first_error(log)}", seconds, log


def tool_default(name):
    """The simulator commands live in tools/tools.mk, which the Makefile includes."""
    path = os.path.join(ROOT, "tools", "tools.mk")
    try:
        with open(path) as handle:
            for line in handle:
                match = re.match(r"^\s*" + name + r"\s*[:?]?=\s*(.+?)\s*$", line)
                if match:
                    return match.group(1)
    except OSError:
        pass
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", dest="pattern", help="run tests whose name contains or matches PATTERN")
    parser.add_argument("--verilator", action="store_true",
                        help="build and run with Verilator instead of the default simulator")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--list", action="store_true", help="list the selected tests and stop")
    parser.add_argument("--coverage", metavar="NAMES",
                        help="run the tests named in the file NAMES with Verilator's line, branch "
                        "and cover property counters, one coverage.dat per test")
    parser.add_argument("--testlist", default=os.path.join(ROOT, "dv", "testlist.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.txt"))
    parser.add_argument("--gate-args", metavar="NAME",
                        help="print the run arguments of the top-level test NAME and stop, for a "
                        "testbench built on a netlist")
    options = parser.parse_args()

    if options.gate_args:
        match = [test for test in read_testlist(options.testlist)
                 if test.name == options.gate_args and test.kind == "top"]
        if not match:
            print(f"{options.gate_args} is not a top-level test of {options.testlist}", file=sys.stderr)
            return 1
        print(" ".join(top_args(match[0])))
        return 0

    if options.coverage:
        options.verilator = True
    tool = "verilator" if options.verilator else "sim"
    verilate = "verilator" if options.verilator else (
        os.environ.get("SIM_VERILATE") or tool_default("SIM_VERILATE"))
    sim_run = os.environ.get("SIM_RUN") or tool_default("SIM_RUN")
    if not verilate or not sim_run:
        print("the simulator commands are neither in SIM_VERILATE and SIM_RUN nor in tools/tools.mk")
        print("0 passed, 1 failed")
        return 1
    out_root = os.path.join(ROOT, "build", "tb", tool)
    if options.coverage:
        verilate += " --coverage-line --coverage-user"
        out_root = os.path.join(ROOT, "build", "tb", "coverage")
        coverage["on"] = True
        coverage["sources"] = [os.path.join(COVERAGE_DIR, "hb_cov_dump.sv"),
                               os.path.join(COVERAGE_DIR, "hb_cov_dump.cpp")]
    random_init = os.environ.get("SIM_RUN_RANDOM_INIT") or tool_default("SIM_RUN_RANDOM_INIT")
    if not random_init:
        print("the simulator's random initial state option is neither in SIM_RUN_RANDOM_INIT nor in tools/tools.mk")
        print("0 passed, 1 failed")
        return 1

    tests = read_testlist(options.testlist)
    known = read_known(options.known)
    if options.coverage:
        try:
            with open(options.coverage) as handle:
                lines = [line.split("#", 1)[0].split() for line in handle]
        except OSError as failure:
            print(f"cannot read the coverage test names: {failure}")
            print("0 passed, 1 failed")
            return 1
        lines = [fields for fields in lines if fields]
        names = [fields[0] for fields in lines]
        by_name = {test.name: test for test in tests}
        wrong = [name for name in names if name not in by_name
                 or by_name[name].kind not in ("top", "unit")]
        if wrong or not names:
            print("coverage names that are not top or unit tests of the list: "
                  + (" ".join(wrong) or "none given"))
            print("0 passed, 1 failed")
            return 1

        # A unit test may name options of its own build, the top-level tests share one
        wrong = [" ".join(fields) for fields in lines if len(fields) > 1 and (
            by_name[fields[0]].kind != "unit" or len(fields) > 3
            or any(option not in COVERAGE_TEST_OPTIONS for option in fields[1:])
            or len([option for option in fields[1:] if option.startswith("-O")]) > 1)]
        if wrong:
            print("coverage lines other than a name, or a unit test's name with at most one of "
                  "-O0, -O1 and -O2 and -fno-gate: " + ", ".join(wrong))
            print("0 passed, 1 failed")
            return 1
        coverage["options"] = {fields[0]: fields[1:] for fields in lines if len(fields) > 1}
        tests = [by_name[name] for name in names]
    if options.pattern:
        tests = [test for test in tests if options.pattern in test.name
                 or fnmatch.fnmatch(test.name, options.pattern)]
    if options.list:
        for test in tests:
            print(test.name, test.kind, test.target, " ".join(test.args))
        return 0
    if not tests:
        print("no test matches")
        print("0 passed, 0 failed")
        return 1

    # Top-level binaries, one per build. They build while the unit, model and harness tests
    # run, and the top-level tests start as soon as their build is done.
    builds = sorted({test.target for test in tests if test.kind == "top"})
    binaries = {}
    for build in builds:
        if build not in BUILD_DEFINES:
            binaries[build] = (None, f"unknown build {build}")
    wanted = [build for build in builds if build in BUILD_DEFINES]
    ready = threading.Condition()
    pending = list(tests)

    def build_one(build, jobs):
        binary, log = None, os.path.join(out_root, build, "build.log")
        try:
            binary, log = build_top(build, tool, verilate, os.path.join(out_root, build), jobs)
        except Exception as failure:  # a build that cannot run fails its tests
            log = f"build raised {failure!r}"
        if binary is None:
            say(f"BUILD-FAIL {build}: see {log}: {first_error(log)}")
        with ready:
            binaries[build] = (binary, log)
            ready.notify_all()

    builders = []
    if wanted:
        share = max(1, options.jobs // len(wanted))
        for build in wanted:
            builder = threading.Thread(target=build_one, args=(build, share))
            builder.start()
            builders.append(builder)

    def one(test):
        run_dir = os.path.join(out_root, "run", test.name)
        if os.path.isdir(run_dir):
            shutil.rmtree(run_dir)
        if test.kind == "top":
            binary, log = binaries[test.target]
            if binary is None:
                return test, "crash", f"build {test.target} failed", 0.0, log
            outcome = run_top(test, binary, run_dir, options.timeout)
            if coverage_missing(outcome, run_dir):
                return test, "crash", "no coverage data", outcome[2], outcome[3]
            coverage_mark(test, outcome, run_dir)
            return (test,) + outcome
        if test.kind == "cpp":
            return (test,) + run_cpp(test, run_dir, options.timeout)
        if test.kind == "harness":
            return (test,) + run_harness(test, verilate, out_root, run_dir, options.timeout, 2)
        outcome = run_unit(test, tool, sim_run, verilate, run_dir, options.timeout, 2, random_init)
        if coverage_missing(outcome, run_dir):
            return test, "crash", "no coverage data", outcome[2], outcome[3]
        coverage_mark(test, outcome, run_dir)
        return (test,) + outcome

    def startable(test):
        if test.kind == "top":
            return test.target in binaries
        if test.kind == "harness":
            return not harness_waits(test)
        return True

    # Tests start in the order of the test list, longest first, skipping any that still
    # waits for a build. A harness that another worker is building counts as waiting.
    def next_test():
        with ready:
            while pending:
                for index, test in enumerate(pending):
                    if startable(test):
                        return pending.pop(index)
                ready.wait(timeout=5)
        return None

    passed = failed = broken = 0
    known_failing = now_passing = 0
    logs = []

    def report(test, outcome, detail, seconds, log):
        nonlocal passed, failed, broken, known_failing, now_passing
        logs.append((test, log))
        in_known = test.name in known
        if outcome == "pass":
            if in_known:
                now_passing += 1
                say(f"NOW-PASSES {test.name} ({timing(seconds)}), known issue: {known[test.name]}")
            else:
                passed += 1
                say(f"PASS {test.name} ({timing(seconds)})")
            return
        if outcome == "crash":
            broken += 1
        if in_known and outcome == "fail":
            known_failing += 1
            say(f"KNOWN-FAIL {test.name} ({timing(seconds)}): {known[test.name]}")
            return
        if not in_known:
            failed += 1
        else:
            known_failing += 1
        say(f"FAIL {test.name} ({timing(seconds)}): {detail} [{log}]")

    def worker():
        while True:
            test = next_test()
            if test is None:
                return
            try:
                result = one(test)
            except Exception as failure:  # a test that cannot run is broken, never skipped
                result = (test, "crash", f"runner raised {failure!r}", 0.0, "")
            with ready:
                report(*result)
                ready.notify_all()

    workers = [threading.Thread(target=worker) for _ in range(max(1, options.jobs))]
    for thread in workers:
        thread.start()
    for thread in workers + builders:
        thread.join()

    for line in repair_target_lines(logs):
        print(line)
    print(f"total CPU seconds of the builds and runs: {cpu_total['seconds']:.0f}")
    print(f"{passed} passed, {failed} failed")
    print(f"{known_failing + now_passing} known issues: {known_failing} still fail, {now_passing} now pass")
    return 1 if failed or broken else 0


if __name__ == "__main__":
    sys.exit(main())
