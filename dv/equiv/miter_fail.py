#!/usr/bin/env python3
"""Runs each miter of the mutation table on a copy that differs observably and expects FAIL."""

import argparse
import concurrent.futures
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants.txt")
WORK = os.path.join(ROOT, "build", "miter_fail")

# Each case takes the row's fault into the faulty copy and a context change into both copies.
# The context change lets the faulty register's value reach a compared output, so the copies
# differ by the row's text alone and the job must find that difference.
CASES = (
    ("m09", "rtl/acc/hb_tap.v",
     "else if (tap_in_reset) tap_ir_q <= HB_IR_IDCODE;",
     "else if (tap_in_reset) tap_ir_q <= tap_ir_q;"),
    ("m106", "rtl/seq/hb_seq.v",
     "seq_win_param_s1 <= 1'b0;",
     "seq_win_param_s1 <= 1'b1;"),
    ("m117", "rtl/sched/hb_sched_pack.v",
     "valid_s2 <= 1'b0;",
     "valid_s2 <= 1'b1;"),
    ("m122", "rtl/lane/hb_lane.v",
     "lane_bc_iter_s0 <= seq_bc_iter;",
     "lane_bc_iter_s0 <= seq_bc_iter ^ lane_bc_iter_s0;"),
    ("m12", "rtl/repair/hb_fuse.v",
     "fuse_readback_q <= fuse_rdata;",
     "fuse_readback_q <= fuse_readback_q;"),
    ("m62", "rtl/repair/hb_fuse.v",
     "fuse_word1_q <= fuse_rdata;",
     "fuse_word1_q <= fuse_word1_q;"),
    ("m126", "rtl/lane/hb_agen.v",
     "sweep_here_q <= sweep_here;",
     "sweep_here_q <= sweep_here_q;"),
    ("m129", "rtl/lane/hb_agen.v",
     "stepped_q <= addr_step;",
     "stepped_q <= stepped_q;"),
    ("m127", "rtl/seq/hb_seq.v",
     "wire seq_run_ok = (seq_state_q == SEQ_ST_RUN) & ~sched_seq_abort & seq_el_valid_s2;",
     "wire seq_run_ok = (seq_state_q == SEQ_ST_RUN) & ~sched_seq_abort;"),
    ("m134", "rtl/lane/hb_dgen.v",
     "assign subgroup_value = 4'd0;",
     "assign subgroup_value = 4'hF;"),
    ("m135", "rtl/sched/hb_sched_tally.v",
     "tally_clean_q <= lane_act & ~lane_bira_fail & mem_entry_q;",
     "tally_clean_q <= tally_clean_q;"),
)

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def load_rows():
    """Rows of the table that name a job after equivalent:, by name."""
    rows = {}
    current = None
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            field = re.match(r"^(old|new|equivalent): (.*)$", line)
            if field:
                current[field.group(1)] = field.group(2)
            elif not re.match(r"^\w+: ", line):
                name, _, _, path, _ = line.split()
                current = {"path": path}
                rows[name] = current
    return {name: row for name, row in rows.items() if "equivalent" in row}


def replace_once(root, path, old, new):
    full = os.path.join(root, path)
    with open(full) as handle:
        text = handle.read()
    count = text.count(old)
    if count != 1:
        raise ValueError(f"{path}: text found {count} times: {old}")
    with open(full, "w") as handle:
        handle.write(text.replace(old, new))


def make_copy(destination):
    if os.path.isdir(destination):
        shutil.rmtree(destination)
    os.makedirs(os.path.join(destination, "dv"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(destination, "rtl"))
    shutil.copytree(os.path.join(ROOT, "dv", "equiv"), os.path.join(destination, "dv", "equiv"),
                    ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def engine_count(job_text):
    section = re.search(r"^\[engines\]\n(.*?)(^\[|\Z)", job_text, re.M | re.S)
    if not section:
        return 0
    return sum(1 for line in section.group(1).splitlines()
               if line.strip() and not line.startswith("#"))


def run_case(runner, case, rows, timeout):
    name, path, old, new = case
    row = rows[name]
    job = row["equivalent"]
    job_name = os.path.splitext(os.path.basename(job))[0]
    folder = os.path.join(WORK, f"{job_name}_{name}")
    gold = os.path.join(folder, "gold")
    gate = os.path.join(folder, "gate")
    try:
        for root in (gold, gate):
            make_copy(root)
            replace_once(root, path, old, new)
        replace_once(gate, row["path"], row["old"], row["new"])
    except (OSError, ValueError) as failure:
        return name, job_name, False, f"cannot make the copies: {failure}"

    with open(os.path.join(ROOT, job)) as handle:
        text = handle.read()
    engines = engine_count(text)
    config = os.path.join(folder, job_name + ".sby")
    with open(config, "w") as handle:
        handle.write(text.replace("{gold}", gold).replace("{gate}", gate))
    log = os.path.join(folder, "sby.log")
    start = time.time()
    with runner.run_slot(), open(log, "w") as handle:
        try:
            code = subprocess.run(["sby", "-f", "-d", os.path.join(folder, "work"), config],
                                  cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return name, job_name, False, f"time-out after {timeout} s [{log}]"
    seconds = time.time() - start
    with open(log) as handle:
        output = handle.read()

    # Every engine must have returned FAIL, and the job must end FAIL
    failed_engines = len(re.findall(r"engine_\d+ \([^)]*\) returned FAIL", output))
    step = re.search(r"(?:failed|counterexample)[^\n]*?step (\d+)", output)
    where = f", step {step.group(1)}" if step else ""
    if code == 2 and "DONE (FAIL" in output and engines > 0 and failed_engines == engines:
        return name, job_name, True, f"FAIL from {engines} engine(s) in {seconds:.0f} s{where}"
    status = re.search(r"DONE \((\w+)", output)
    return name, job_name, False, (f"ended {status.group(1) if status else 'without a status'} "
                                   f"(exit {code}, {failed_engines} of {engines} engines FAIL) "
                                   f"in {seconds:.0f} s [{log}]")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", dest="names", help="rows to run, separated by commas")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per job")
    options = parser.parse_args()

    if shutil.which("sby") is None:
        print("sby is not installed")
        print("0 passed, 1 failed")
        return 1
    rows = load_rows()
    cases = [case for case in CASES if not options.names or case[0] in options.names.split(",")]
    missing = sorted(set(rows) - {case[0] for case in CASES})
    if missing and not options.names:
        print("rows with a job and no case here: " + " ".join(missing))
        print("0 passed, 1 failed")
        return 1
    if not cases:
        print("no case matches")
        print("0 passed, 1 failed")
        return 1

    spec = importlib.util.spec_from_file_location("run_tests", os.path.join(ROOT, "dv", "run_tests.py"))
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)

    os.makedirs(WORK, exist_ok=True)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_case, runner, case, rows, options.timeout) for case in cases]
        for future in concurrent.futures.as_completed(futures):
            name, job_name, ok, detail = future.result()
            say(f"{'PASS' if ok else 'FAIL'} {job_name} {name}: {detail}")
            passed += ok
            failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
