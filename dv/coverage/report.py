#!/usr/bin/env python3
"""Merges the coverage data of a coverage run per configuration and prints line, branch and cover
property figures."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def read_exclusions(path):
    """Each line: file, * or the quoted text of a line with an optional to "last line", reason."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            match = re.match(r'^(\S+)\s+(\*|"[^"]*")(?:\s+to\s+("[^"]*"))?\s+(\S.*)$',
                             line.rstrip("\n"))
            if not match:
                raise ValueError(f"{path} line {number}: file, * or \"line text\" [to \"line text\"] "
                                 "and a reason expected")
            name, text, last, reason = match.groups()
            exclusions.append((number, name, None if text == "*" else text[1:-1],
                               last[1:-1] if last else None, reason))
    return exclusions


def excluded_lines(exclusions):
    """Returns {file: set of line numbers or None for the whole file}, or raises on a stale line."""
    result = {}
    for number, name, text, last, _ in exclusions:
        path = os.path.join(ROOT, name)
        if not os.path.exists(path):
            raise ValueError(f"exclusion line {number}: {name} does not exist")
        if text is None:
            result[name] = None
            continue
        with open(path) as handle:
            lines = [line.strip() for line in handle]
        found = [index + 1 for index, line in enumerate(lines) if line == text.strip()]
        if len(found) != 1:
            raise ValueError(f"exclusion line {number}: the text is on {len(found)} lines of {name}")
        end = found[0]
        if last is not None:
            ends = [index + 1 for index in range(found[0], len(lines)) if lines[index] == last.strip()]
            if not ends:
                raise ValueError(f"exclusion line {number}: no \"{last}\" after the first line")
            end = ends[0]
        if result.get(name, set()) is not None:
            result.setdefault(name, set()).update(range(found[0], end + 1))
    return result


def points(path):
    """Yields (fields, count) of every point of a coverage data file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                if line.startswith("#") or not line.strip():
                    continue
                raise ValueError(f"{path}: unparsed line {line[:80]!r}")
            fields = {}
            for pair in match.group(1).split("\x01"):
                if "\x02" in pair:
                    key, value = pair.split("\x02", 1)
                    fields[key] = value
            yield fields, int(match.group(2))


def span(fields):
    """The source lines of a point (S holds ranges such as 4-5,7)."""
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        bounds = part.split("-")
        if bounds[0].isdigit():
            lines.update(range(int(bounds[0]), int(bounds[-1]) + 1))
    if not lines and fields.get("l", "").isdigit():
        lines.add(int(fields["l"]))
    return lines


def relative(name):
    if os.path.isabs(name):
        name = os.path.relpath(name, ROOT)
    return os.path.normpath(name)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# The small build has its own memory table, and the large and large8 builds share the
# large one, so their tests are counted together
CONFIGURATIONS = ("small", "large")


def merge(files, out_dir):
    """Merges coverage files and writes annotated sources; returns the merged file or raises."""
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise ValueError("verilator_coverage is not installed")
    os.makedirs(out_dir, exist_ok=True)
    merged = os.path.join(out_dir, "merged.dat")
    for command in ([tool, "--write", merged] + files,
                    [tool, "--annotate", os.path.join(out_dir, "annotated"),
                     "--annotate-min", "1", merged]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            raise ValueError(f"{' '.join(command[:2])} failed\n{result.stdout}{result.stderr}")
    return merged


def rtl_point(fields, skip):
    """Returns (source lines, branch key or None) of a counted RTL point, "excluded" for one that
    an exclusion covers, or None for a point outside the RTL's lines and branches."""
    name = relative(fields.get("f", ""))
    kind = fields.get("t")
    if not name.startswith("rtl" + os.sep) or kind not in ("line", "branch"):
        return None
    excluded = skip.get(name, set())
    lines = span(fields)
    if excluded is None or (lines and lines <= excluded) or int(fields.get("l", 0)) in excluded:
        return "excluded"
    branch = None
    if kind == "branch" or fields.get("o") == "case":
        branch = (name, fields.get("l"), fields.get("n"), fields.get("o"))
    return [(name, line) for line in lines], branch


def measure(merged, skip):
    """Returns ({file: [lines hit, lines, branches hit, branches]}, cover counts, excluded points)."""
    line_hits, branch_hits, covers = {}, {}, {}
    dropped = 0

    # Points of one source line or branch arm are added up over instances and tests
    for fields, count in points(merged):
        if fields.get("t") == "user":
            key = (relative(fields.get("f", "")), fields.get("l"), fields.get("o"))
            covers[key] = covers.get(key, 0) + count
            continue
        point = rtl_point(fields, skip)
        if point is None:
            continue
        if point == "excluded":
            dropped += 1
            continue
        lines, branch = point
        for key in lines:
            line_hits[key] = line_hits.get(key, 0) + count
        if branch is not None:
            branch_hits[branch] = branch_hits.get(branch, 0) + count

    table = {}
    for (name, _), count in line_hits.items():
        entry = table.setdefault(name, [0, 0, 0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for (name, *_), count in branch_hits.items():
        entry = table.setdefault(name, [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1
    return table, covers, dropped


def read_test_names(path):
    with open(path) as handle:
        fields = [line.split("#", 1)[0].split() for line in handle]
    return [names[0] for names in fields if names]


def hits(path, skip):
    """Returns the (file, line) pairs and branch keys that one data file reaches."""
    lines, branches = set(), set()
    for fields, count in points(path):
        point = rtl_point(fields, skip) if count else None
        if point is None or point == "excluded":
            continue
        lines.update(point[0])
        if point[1] is not None:
            branches.add(point[1])
    return lines, branches


def print_unique(name, paths, skip):
    """Prints the lines and branches of a configuration that exactly one of its tests reaches."""
    reached = {path: hits(path, skip) for path in paths}
    owners = {}
    for path, (lines, branches) in reached.items():
        for key in lines | branches:
            owners.setdefault(key, []).append(path)
    print(f"{name}: reached by one test alone")
    for path in paths:
        lines, branches = reached[path]
        alone_lines = sum(1 for key in lines if len(owners[key]) == 1)
        alone_branches = sum(1 for key in branches if len(owners[key]) == 1)
        if alone_lines or alone_branches:
            print(f"  {os.path.basename(os.path.dirname(path))}: {alone_lines} lines, "
                  f"{alone_branches} branches")


def figure(hit, total):
    return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True,
                        help="folder with one coverage.dat and one configuration file per test")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--tests",
                        help="the test names of the run, each of which must have left data")
    parser.add_argument("--unique", action="store_true",
                        help="also list what each test alone reaches in its configuration")
    options = parser.parse_args()

    # Runs by configuration
    groups = {name: [] for name in CONFIGURATIONS}
    if options.tests:
        try:
            names = read_test_names(options.tests)
        except OSError as failure:
            print(f"coverage: {failure}")
            return 1
        runs = [os.path.join(options.runs, name, "coverage.dat") for name in names]
        missing = [name for name, path in zip(names, runs) if not os.path.exists(path)]
        if missing or not runs:
            print("coverage: no coverage.dat from " + (" ".join(missing) or "any test"))
            return 1
    else:
        runs = sorted(glob.glob(os.path.join(options.runs, "*", "coverage.dat")))
    if not runs:
        print(f"coverage: no coverage.dat under {options.runs}")
        return 1
    for path in runs:
        try:
            with open(os.path.join(os.path.dirname(path), "configuration")) as handle:
                wanted = handle.read().split()
        except OSError:
            wanted = []
        if not wanted or any(name not in groups for name in wanted):
            print(f"coverage: {os.path.dirname(path)} names no configuration of "
                  + ", ".join(CONFIGURATIONS))
            return 1
        for name in wanted:
            groups[name].append(path)

    try:
        skip = excluded_lines(read_exclusions(options.exclusions))
    except (OSError, ValueError) as failure:
        print(f"coverage: {failure}")
        return 1

    results = {}
    for name in CONFIGURATIONS:
        if not groups[name]:
            print(f"coverage: no test of the {name} configuration wrote data")
            return 1
        try:
            merged = merge(groups[name], os.path.join(options.out, name))
            results[name] = measure(merged, skip)
        except (OSError, ValueError) as failure:
            print(f"coverage: {failure}")
            return 1
        if not results[name][0]:
            print(f"coverage: the data of the {name} configuration holds no RTL line")
            return 1

    # One row per RTL file, each configuration's lines and branches side by side
    names = sorted(set().union(*(results[name][0] for name in CONFIGURATIONS)))
    width = max(len(name) for name in names + ["total"])
    print(f"{'file':<{width}}" + "".join(f"  {name + ' lines':>17}  {name + ' branches':>17}"
                                     for name in CONFIGURATIONS))
    totals = {name: [0, 0, 0, 0] for name in CONFIGURATIONS}
    for file_name in names:
        row = f"{file_name:<{width}}"
        for name in CONFIGURATIONS:
            entry = results[name][0].get(file_name)
            if entry is None:
                row += f"  {'-':>17}  {'-':>17}"
                continue
            totals[name] = [total + value for total, value in zip(totals[name], entry)]
            row += f"  {figure(entry[0], entry[1])}  {figure(entry[2], entry[3])}"
        print(row)
    print(f"{'total':<{width}}" + "".join(
        f"  {figure(totals[name][0], totals[name][1])}  {figure(totals[name][2], totals[name][3])}"
        for name in CONFIGURATIONS))

    failures = []
    for name in CONFIGURATIONS:
        table, covers, dropped = results[name]
        line_percent = percent(totals[name][0], totals[name][1])
        branch_percent = percent(totals[name][2], totals[name][3])
        missed = sorted(key for key, count in covers.items() if count == 0)
        if not covers:
            failures.append(f"{name}: no cover property in the data")
        print(f"{name}: {len(groups[name])} tests, lines {line_percent:.1f}%, branches "
              f"{branch_percent:.1f}%, {dropped} excluded points, cover properties "
              f"{len(covers) - len(missed)} of {len(covers)} reached, target {options.target:.0f}%")
        for file_name, line, label in missed:
            print(f"  never reached: {label} ({file_name}:{line})")
        if line_percent < options.target:
            failures.append(f"{name} lines {line_percent:.1f}%")
        if branch_percent < options.target:
            failures.append(f"{name} branches {branch_percent:.1f}%")
        if missed:
            failures.append(f"{name}: {len(missed)} cover properties never reached")
        print(f"  annotated sources in {os.path.join(options.out, name, 'annotated')}")
        if options.unique:
            print_unique(name, groups[name], skip)

    if failures:
        print("coverage: below target: " + ", ".join(failures))
        return 1
    print("coverage: target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
