"""Merges the upset lists of a fault-injection run and prints its misses and totals."""

import argparse
import collections
import sys

TARGET = 99.5
VERDICTS = ("unchanged", "detected", "missed")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("lists", nargs="+")
    args = parser.parse_args()

    rows = {}
    for name in args.lists:
        with open(name) as file:
            for number, line in enumerate(file, 1):
                fields = line.rstrip("\n").split("\t")
                if len(fields) != 10 or fields[6] not in VERDICTS:
                    print(f"FAIL: {name}:{number}: cannot parse '{line.strip()}'")
                    return 1
                index = int(fields[0])
                if index in rows:
                    print(f"FAIL: upset {index} listed twice")
                    return 1
                rows[index] = fields

    by_unit = collections.defaultdict(collections.Counter)
    by_job = collections.defaultdict(collections.Counter)
    misses = []
    for index in sorted(rows):
        _, job, unit, path, bit, cycle, verdict, code, cause, reason = rows[index]
        by_unit[unit][verdict] += 1
        by_job[job][verdict] += 1
        if verdict == "missed":
            misses.append(f"  {job:18} {path} bit {bit} at t0 + {cycle}: {code}, alarm cause {cause}, {reason}")

    print(f"misses ({len(misses)}):")
    for line in misses:
        print(line)
    for title, table in (("unit", by_unit), ("job", by_job)):
        print(f"\n{title:26} {'upsets':>7} {'unchanged':>9} {'detected':>8} {'missed':>6}")
        for key in sorted(table):
            counts = table[key]
            total = sum(counts.values())
            print(f"{key:26} {total:7} {counts['unchanged']:9} {counts['detected']:8} {counts['missed']:6}")

    total = collections.Counter(row[6] for row in rows.values())
    changed = total["detected"] + total["missed"]
    print(f"\nseed {args.seed}: {len(rows)} upsets, {total['unchanged']} unchanged, "
          f"{total['detected']} detected, {total['missed']} missed")
    status = 0
    if len(rows) != args.count or set(rows) != set(range(args.count)):
        print(f"FAIL: {len(rows)} upsets classified of {args.count}")
        status = 1
    if changed == 0:
        print("FAIL: no upset changed the result")
        return 1
    figure = 100.0 * total["detected"] / changed
    verdict = "met" if figure >= TARGET else "missed"
    print(f"detected {total['detected']} of {changed} upsets that changed the result: {figure:.2f}% "
          f"(target {TARGET}%, {verdict})")
    if figure < TARGET:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
