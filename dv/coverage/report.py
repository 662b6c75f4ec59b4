#!/usr/bin/env python3
"""Merges the coverage data of the test runs and reports it against the target."""

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

TARGET_LINES = 90.0
TARGET_BRANCHES = 90.0


def read_table(path, columns):
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != columns:
                sys.exit(f"{path}:{number}: expected {columns} tab-separated fields")
            rows.append(fields)
    return rows[1:]


def unit_of(path, units):
    name = os.path.basename(path)
    for unit, pattern in units:
        if fnmatch.fnmatch(name, pattern):
            return unit
    return None


def parse_info(path):
    """lcov records: file -> ({line: count}, {(line, block, branch): count})"""
    files = {}
    current = None
    with open(path) as info:
        for text in info:
            text = text.strip()
            if text.startswith("SF:"):
                current = files.setdefault(text[3:], ({}, {}))
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                lines = current[0]
                lines[int(line)] = max(lines.get(int(line), 0), int(count))
            elif text.startswith("BRDA:"):
                line, block, branch, count = text[5:].split(",")
                key = (int(line), block, branch)
                count = 0 if count == "-" else int(count)
                current[1][key] = max(current[1].get(key, 0), count)
            elif text == "end_of_record":
                current = None
    return files


def parse_user_points(path):
    """cover points of the dv/coverage files: (module, name) -> hits"""
    points = collections.Counter()
    field = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
    with open(path, encoding="latin-1") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(field.findall(key))
            if not fields.get("page", "").startswith("v_user/"):
                continue
            if "dv/coverage/" not in fields.get("f", ""):
                continue
            module = fields["page"].split("/", 1)[1]
            points[(module, fields.get("o", "?"))] += int(count)
    return points


def compiled_sources(build, root):
    """sources read by the coverage builds, from the simulator's file lists"""
    sources = set()
    for entry in sorted(os.listdir(build)) if os.path.isdir(build) else []:
        # the mutant copies are built without coverage and hold trees of their own
        if entry == "mutants":
            continue
        pattern = os.path.join(build, entry, "**", "*__verFiles.dat")
        for listing in glob.glob(pattern, recursive=True):
            with open(listing) as lines:
                text = lines.read().split("\n")
            command = next((line for line in text if line.startswith("C ")), "")
            if "--coverage-line" not in command:
                continue
            for line in text:
                if not line.startswith("S "):
                    continue
                name = line.rsplit('"', 2)[-2]
                full = name if os.path.isabs(name) else os.path.join(root, name)
                sources.add(os.path.relpath(full, root))
    return sources


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    root = args.root
    here = os.path.join(root, "dv", "coverage")
    failures = []

    known = set()
    known_file = os.path.join(root, "dv", "known_failures.txt")
    if os.path.exists(known_file):
        known = {t.strip() for t in open(known_file) if t.strip()}

    # one data file or more per target
    if not args.targets:
        sys.exit("no test targets were named")
    files = []
    for target in args.targets:
        found = sorted(glob.glob(os.path.join(args.data, target, "*.dat")))
        if found:
            files += found
        elif target in known:
            print(f"NO-DATA {target} (a known failure)")
        else:
            print(f"NO-DATA {target}")
            failures.append(f"no coverage data from {target}")
    if not files:
        print("no coverage data at all")
        print("coverage: FAIL")
        return 1

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True,
                   stdout=subprocess.DEVNULL)

    units = read_table(os.path.join(here, "units.tsv"), 2)
    exclusions = read_table(os.path.join(here, "exclusions.tsv"), 4)
    used = collections.Counter()

    # shipped RTL only: rtl/*.v, the macro models are simulation stand-ins
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    holes = collections.defaultdict(list)
    for path, (lines, branches) in sorted(parse_info(info).items()):
        relative = os.path.relpath(os.path.join(root, path), root) if not os.path.isabs(path) \
            else os.path.relpath(path, root)
        if not re.fullmatch(r"rtl/[^/]+\.v", relative):
            continue
        unit = unit_of(relative, units)
        if unit is None:
            failures.append(f"{relative} belongs to no unit of units.tsv")
            continue
        source = open(os.path.join(root, relative)).read().split("\n")

        def excluded(line, kind):
            text = source[line - 1].strip() if 0 < line <= len(source) else None
            for index, (file, pattern, what, _) in enumerate(exclusions):
                if file == relative and pattern == text and what in (kind, "both"):
                    used[index] += 1
                    return True
            return False

        tally = per_unit[unit]
        for line, count in lines.items():
            if excluded(line, "line"):
                continue
            tally[0] += 1
            tally[1] += count > 0
            if count == 0:
                holes[unit].append(f"{relative}:{line} line")
        for (line, block, branch), count in branches.items():
            if excluded(line, "branch"):
                continue
            tally[2] += 1
            tally[3] += count > 0
            if count == 0:
                holes[unit].append(f"{relative}:{line} branch {branch}")

    # a shipped file that no coverage model compiles would drop out of the figures;
    # one that is compiled but holds continuous assignments alone has no line point
    seen_files = set()
    for path in parse_info(info):
        seen_files.add(os.path.relpath(os.path.join(root, path), root))
    compiled = compiled_sources(args.build, root)
    if not compiled:
        failures.append(f"no coverage model build found under {args.build}")
    for path in sorted(glob.glob(os.path.join(root, "rtl", "*.v"))):
        relative = os.path.relpath(path, root)
        if relative in seen_files:
            continue
        if relative in compiled:
            print(f"NO-POINTS {relative} (compiled by a coverage model, holds no line point)")
        else:
            failures.append(f"{relative} is compiled by no coverage model")

    for index, (file, pattern, _, _) in enumerate(exclusions):
        if used[index] == 0:
            failures.append(f"exclusion matches no coverage point: {file}: {pattern}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<12} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    total = [0, 0, 0, 0]
    for unit, _ in sorted({u: 0 for u, _ in units}.items()):
        lines_total, lines_hit, branches_total, branches_hit = per_unit[unit]
        if lines_total + branches_total == 0:
            continue
        for i in range(4):
            total[i] += per_unit[unit][i]
        print(f"{unit:<12} {lines_hit:>7}/{lines_total:<7} {percent(lines_hit, lines_total):6.1f} "
              f"{branches_hit:>7}/{branches_total:<7} {percent(branches_hit, branches_total):6.1f}")
    line_figure = percent(total[1], total[0])
    branch_figure = percent(total[3], total[2])
    print(f"{'total':<12} {total[1]:>7}/{total[0]:<7} {line_figure:6.1f} "
          f"{total[3]:>7}/{total[2]:<7} {branch_figure:6.1f}")
    print(f"{sum(used.values())} points excluded by {len(exclusions)} lines of exclusions.tsv")

    with open(os.path.join(args.out, "holes.txt"), "w") as out:
        for unit in sorted(holes):
            for hole in holes[unit]:
                print(f"{unit}\t{hole}", file=out)

    # cover points
    misses_file = os.path.join(here, "known_misses.tsv")
    known_misses = {row[0]: row[1] for row in read_table(misses_file, 2)} \
        if os.path.exists(misses_file) else {}
    points = parse_user_points(merged)
    declared = set()
    for source in glob.glob(os.path.join(here, "*_cov.sv")):
        declared |= set(re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", open(source).read(), re.M))
    seen = {name for _, name in points}
    for name in sorted(declared - seen):
        failures.append(f"cover point {name} is in no test model")
    hit = 0
    for (module, name), count in sorted(points.items(), key=lambda item: item[0][1]):
        if count:
            hit += 1
            print(f"HIT    {name} ({module}, {count})")
        elif name in known_misses:
            print(f"MISSED {name} ({module}), a known miss: {known_misses[name]}")
        else:
            print(f"MISSED {name} ({module})")
            failures.append(f"cover point {name} missed")
    print(f"{hit} of {len(points)} cover points hit")

    if line_figure < TARGET_LINES or branch_figure < TARGET_BRANCHES:
        failures.append(f"lines {line_figure:.1f}% and branches {branch_figure:.1f}% "
                        f"against the target of {TARGET_LINES:.0f}% each")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("coverage: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
