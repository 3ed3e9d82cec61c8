#!/usr/bin/env python3
"""Merges the coverage data of a coverage run and prints line, branch and cover point figures."""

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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="folder with one coverage.dat per test")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    options = parser.parse_args()

    failures = []
    files = sorted(glob.glob(os.path.join(options.runs, "*", "coverage.dat")))
    if not files:
        print(f"coverage: no coverage.dat under {options.runs}")
        return 1
    tool = shutil.which("verilator_coverage")
    if tool is None:
        print("coverage: verilator_coverage is not installed")
        return 1
    os.makedirs(options.out, exist_ok=True)
    merged = os.path.join(options.out, "merged.dat")
    for command in ([tool, "--write", merged] + files,
                    [tool, "--annotate", os.path.join(options.out, "annotated"),
                     "--annotate-min", "1", merged]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            print(f"coverage: {' '.join(command[:2])} failed\n{result.stdout}{result.stderr}")
            return 1

    try:
        skip = excluded_lines(read_exclusions(options.exclusions))
    except (OSError, ValueError) as failure:
        print(f"coverage: {failure}")
        return 1

    # Points of one source line or branch arm are added up over instances and tests
    line_hits, branch_hits, covers = {}, {}, {}
    dropped = 0
    try:
        for fields, count in points(merged):
            name = relative(fields.get("f", ""))
            kind = fields.get("t")
            if kind == "user":
                key = (name, fields.get("l"), fields.get("o"))
                covers[key] = covers.get(key, 0) + count
                continue
            if not name.startswith("rtl" + os.sep) or kind not in ("line", "branch"):
                continue
            excluded = skip.get(name, set())
            lines = span(fields)
            if excluded is None or (lines and lines <= excluded) or int(fields.get("l", 0)) in excluded:
                dropped += 1
                continue
            for line in lines:
                line_hits[(name, line)] = line_hits.get((name, line), 0) + count
            if kind == "branch" or fields.get("o") == "case":
                key = (name, fields.get("l"), fields.get("n"), fields.get("o"))
                branch_hits[key] = branch_hits.get(key, 0) + count
    except (OSError, ValueError) as failure:
        print(f"coverage: {failure}")
        return 1

    table = {}
    for (name, _), count in line_hits.items():
        entry = table.setdefault(name, [0, 0, 0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for (name, *_), count in branch_hits.items():
        entry = table.setdefault(name, [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1
    if not table:
        print("coverage: the data holds no RTL line")
        return 1

    width = max(len(name) for name in table)
    print(f"{'file':<{width}}  {'lines':>17}  {'branches':>17}")
    totals = [0, 0, 0, 0]
    for name in sorted(table):
        entry = table[name]
        totals = [total + value for total, value in zip(totals, entry)]
        print(f"{name:<{width}}  {entry[0]:>5}/{entry[1]:<5} {percent(entry[0], entry[1]):5.1f}%"
              f"  {entry[2]:>5}/{entry[3]:<5} {percent(entry[2], entry[3]):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':<{width}}  {totals[0]:>5}/{totals[1]:<5} {line_percent:5.1f}%"
          f"  {totals[2]:>5}/{totals[3]:<5} {branch_percent:5.1f}%")
    print(f"{len(files)} tests, {dropped} excluded points, target {options.target:.0f}%")

    missed = sorted(key for key, count in covers.items() if count == 0)
    print(f"cover properties: {len(covers) - len(missed)} of {len(covers)} reached")
    for name, line, label in missed:
        print(f"  never reached: {label} ({name}:{line})")

    if line_percent < options.target:
        failures.append(f"lines {line_percent:.1f}%")
    if branch_percent < options.target:
        failures.append(f"branches {branch_percent:.1f}%")
    if missed:
        failures.append(f"{len(missed)} cover properties never reached")
    print(f"annotated sources in {os.path.join(options.out, 'annotated')}")
    if failures:
        print("coverage: below target: " + ", ".join(failures))
        return 1
    print("coverage: target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
