#!/usr/bin/env python3
# =============================================================================
# cov_report.py : per-unit code coverage and cover item check
# =============================================================================

import argparse
import collections
import glob
import os
import re
import sys

LIMIT = 90.0
UNIT_RE = re.compile(r"rtl/(?:units/saw_([a-z]+)(?:_[a-z_]+)?\.sv|(common)/.*|saw_(top|pkg)\.sv)$")
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")


def fail(failures, text):
    failures.append(text)
    print("coverage: FAIL " + text)


def read_points(path, failures):
    points = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("#") or not line:
                continue
            match = POINT_RE.match(line)
            if not match:
                fail(failures, f"{path}:{number}: unparsed line")
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path, failures):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            parts = [part.strip() for part in line.split(" | ")]
            if len(parts) != 4 or parts[1] not in ("line", "branch", "cover") or not parts[3]:
                fail(failures, f"{path}:{number}: an exclusion needs file, type, source and reason")
                continue
            exclusions.append(parts + [0])
    return exclusions


def item_hits(steps):
    # Runs that hit each cover bin, read from each run's own data
    hits = collections.defaultdict(list)
    for step, data in steps:
        if not os.path.exists(data):
            continue
        with open(data, encoding="utf-8") as handle:
            for line in handle:
                if "\x01t\x02user" not in line and "\x01t\x02covergroup" not in line:
                    continue
                match = POINT_RE.match(line.rstrip("\n"))
                if not match or int(match.group(2)) == 0:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
                name = fields["o"] if fields.get("t") == "user" else fields["h"]
                hits[name].append(step.replace("test-top-", "").replace("test-unit-", "unit "))
    return hits


def documented_items(path):
    # Cover item names are the first column of the table under "Cover Items"
    text = open(path, encoding="utf-8").read()
    section = text.split("Cover Items", 1)[1].split("\n7. ", 1)[0]
    return set(re.findall(r"^``([a-z_]+)``", section, re.M))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument(
        "--benches",
        action="store_true",
        help="unit-bench data alone: figures and bins are printed but held to no target",
    )
    parser.add_argument("steps", nargs="+", help="step=coverage.dat pairs")
    args = parser.parse_args()
    failures = []

    # Runs
    known = set(open(args.known).read().split()) if os.path.exists(args.known) else set()
    for pair in args.steps:
        step, data = pair.split("=", 1)
        passed = os.path.exists(os.path.join(args.results, step + ".pass"))
        if step in known and not passed:
            print(f"coverage: {step} is a known failure, its coverage is not counted")
        elif not passed:
            fail(failures, f"{step} did not pass")
        elif not os.path.exists(data):
            fail(failures, f"{step} left no {data}")
    if not os.path.exists(args.merged):
        fail(failures, f"no merged data {args.merged}")
        print(f"coverage: 0 passed, {len(failures)} failed")
        return 1

    # Code points collapse over instances and builds, cover bins over instances
    code = collections.defaultdict(int)
    items = collections.defaultdict(int)
    for fields, count in read_points(args.merged, failures):
        kind = fields.get("t")
        if kind in ("user", "covergroup"):
            items[fields["o"] if kind == "user" else fields["h"]] += count
            continue
        match = UNIT_RE.search(fields.get("f", ""))
        if not match:
            continue
        unit = next(group for group in match.groups() if group)
        unit = "top" if unit == "pkg" else unit
        if kind == "toggle" and not re.match(r"[io]_", fields.get("o", "")):
            continue
        key = (unit, kind, fields["f"], int(fields["l"]), fields.get("n"), fields.get("o"))
        code[key] += count

    # Exclusions apply to points never hit, by file, type and source text
    sources = {}
    exclusions = read_exclusions(args.exclusions, failures)
    totals = collections.defaultdict(lambda: [0, 0, 0])
    uncovered = []
    for (unit, kind, name, line, column, comment), count in sorted(code.items()):
        total = totals[(unit, kind)]
        if count == 0 and kind in ("line", "branch"):
            if name not in sources:
                sources[name] = open(name, encoding="utf-8").read().split("\n")
            text = sources[name][line - 1].strip()
            match = [ex for ex in exclusions
                     if name.endswith("/" + ex[0]) and ex[1] == kind and ex[2] == text]
            if match:
                match[0][4] += 1
                total[2] += 1
                continue
            uncovered.append(f"{name}:{line}: {kind} {comment}: {text}")
        total[0] += count > 0
        total[1] += 1
    # A cover bin is excluded by its full name, and only while it is never hit
    for ex in exclusions:
        if ex[1] == "cover" and items.get(ex[2]) == 0:
            ex[4] += 1
    for ex in exclusions:
        if ex[4] == 0:
            fail(failures, f"exclusion matches no uncovered point: {ex[0]} | {ex[1]} | {ex[2]}")
    with open(args.uncovered, "w", encoding="utf-8") as handle:
        handle.write("\n".join(uncovered) + "\n")

    # Per-unit figures
    def figure(unit, kind):
        hit, total, excluded = totals.get((unit, kind), (0, 0, 0))
        return (100.0 * hit / total if total else None), hit, total, excluded

    units = {UNIT_RE.search(path).groups() for path in glob.glob("rtl/**/*.sv", recursive=True)}
    for unit in sorted({next(group for group in groups if group) for groups in units} - {"top", "pkg"}):
        if (unit, "line") not in totals:
            fail(failures, f"no coverage data for unit {unit}")

    print(f"{'unit':8} {'line':>19} {'branch':>19} {'expression':>19} {'port toggle':>19} excluded")
    for unit in sorted({unit for unit, _ in totals}):
        row = f"{unit:8}"
        for kind in ("line", "branch", "expr", "toggle"):
            percent, hit, total, _ = figure(unit, kind)
            row += f" {hit:>6}/{total:<6} " + (f"{percent:5.1f}" if percent is not None else "    -")
        row += f" {figure(unit, 'line')[3]:>4} {figure(unit, 'branch')[3]:>4}"
        print(row)
        for kind in ("line", "branch"):
            percent = figure(unit, kind)[0]
            if percent is not None and percent < LIMIT and not args.benches:
                fail(failures, f"{unit} {kind} coverage below {LIMIT:.0f} %")

    # Cover items
    documented = documented_items(args.plan)
    seen = {name.split(".")[0] for name in items}
    for name in sorted(documented - seen):
        fail(failures, f"cover item {name} is in the plan but in no coverage data")
    for name in sorted(seen - documented):
        fail(failures, f"cover item {name} is not in the plan")
    hits = item_hits([pair.split("=", 1) for pair in args.steps])
    for name, count in sorted(items.items()):
        runs = hits.get(name, [])
        shown = ", ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
        excluded = any(ex[1] == "cover" and ex[2] == name for ex in exclusions)
        print(f"cover {name:44} {count:>9}  {'excluded' if excluded and count == 0 else shown}")
        if count == 0 and not excluded and not args.benches:
            fail(failures, f"cover item {name} never hit")

    # Checks are the runs, the line and branch figure of every unit and every
    # cover bin, each counted once. The unit benches alone are held to their
    # runs, the exclusions and the presence of every unit and item.
    if args.benches:
        checks = len(args.steps) + len({unit for unit, _ in totals}) + len(exclusions)
    else:
        checks = len(args.steps) + 2 * len({unit for unit, _ in totals}) + len(items)
    print(f"coverage: uncovered points in {args.uncovered}")
    print(f"coverage: {max(checks - len(failures), 0)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
