#!/usr/bin/env python3
# =============================================================================
# comb_paths.py : compare unit input-to-output paths with the listed ones
# =============================================================================
"""Usage: comb_paths.py <microarchitecture.rst> <implementation.rst> <result>...

Each result is the output of comb_paths.tcl for one unit. A table row allows
every listed input to reach every listed output. The check fails on a path
that the table does not allow, an allowed path that is gone, a budget beyond
the port budgets, or any line it cannot read.
"""

import re
import sys

TABLE_TITLE = "Combinational Paths"


def fail(message):
    print(f"comb-paths: FAIL: {message}")
    sys.exit(1)


def figure(text, label, unit="ps"):
    match = re.search(rf"^{re.escape(label)}\s+([\d,]+) {unit}\b", text, re.M)
    if not match:
        fail(f"no '{label}' in the constraints of the implementation document")
    return int(match.group(1).replace(",", ""))


def path_limit(implementation):
    text = open(implementation, encoding="utf-8").read()
    period = figure(text, "Clock period")
    uncertainty = figure(text, "Clock uncertainty")
    return (period - uncertainty - figure(text, "Input delay, maximum")
            - figure(text, "Output delay, maximum"))


def section(lines, title):
    for index, line in enumerate(lines):
        if line.strip().endswith(title) and set(lines[index + 1].strip()) == {"-"}:
            return lines[index + 2:]
    fail(f"no section '{title}' in the microarchitecture document")


def listed_paths(microarchitecture, limit):
    lines = open(microarchitecture, encoding="utf-8").read().splitlines()
    body = section(lines, TABLE_TITLE)
    rules = [i for i, line in enumerate(body) if re.fullmatch(r"=+( +=+)+", line)]
    if len(rules) < 3:
        fail(f"no table in section '{TABLE_TITLE}'")
    starts = [m.start() for m in re.finditer(r"=+", body[rules[0]])]
    rows = []
    for line in body[rules[1] + 1:rules[2]]:
        if not line.strip():
            continue
        cells = [line[a:b].strip() for a, b in zip(starts, starts[1:] + [len(line)])]
        if cells[0]:
            rows.append(cells[:4])
        elif rows and not cells[3]:
            rows[-1][1] += " " + cells[1]
            rows[-1][2] += " " + cells[2]
        else:
            fail(f"unreadable table row: {line.strip()}")
    paths = {}
    for unit, sinks, sources, budget in rows:
        outputs = [name for name in re.split(r"[,\s]+", sinks) if name]
        inputs = [name for name in re.split(r"[,\s]+", sources) if name]
        if not re.fullmatch(r"saw_\w+", unit) or not outputs or not inputs \
                or not all(re.fullmatch(r"o_\w+", n) for n in outputs) \
                or not all(re.fullmatch(r"i_\w+", n) for n in inputs) \
                or not re.fullmatch(r"[\d,]+", budget):
            fail(f"unreadable table row: {unit} {sinks} {sources} {budget}")
        value = int(budget.replace(",", ""))
        if value > limit:
            fail(f"{unit} {sinks}: budget {value} ps exceeds {limit} ps")
        for sink in outputs:
            for source in inputs:
                if (unit, source, sink) in paths:
                    fail(f"{unit} {source} -> {sink} listed twice")
                paths[(unit, source, sink)] = value
    return paths


def found_paths(result):
    try:
        lines = open(result, encoding="utf-8").read().splitlines()
    except OSError as error:
        fail(f"no result {result}: {error.strerror}")
    if len(lines) < 2 or not lines[0].startswith("unit ") \
            or lines[-1] != "done " + lines[0][5:]:
        fail(f"{result} is incomplete")
    unit = lines[0][5:]
    paths = set()
    for line in lines[1:-1]:
        words = line.split()
        if len(words) != 3 or words[0] != "path":
            fail(f"unparsed line in {result}: {line}")
        paths.add((unit, words[1], words[2]))
    return unit, paths


def main():
    if len(sys.argv) < 4:
        fail(__doc__.splitlines()[0])
    limit = path_limit(sys.argv[2])
    allowed = listed_paths(sys.argv[1], limit)
    errors = []
    units = set()
    found = 0
    for result in sys.argv[3:]:
        unit, paths = found_paths(result)
        units.add(unit)
        found += len(paths)
        for path in sorted(paths - set(allowed)):
            errors.append(f"unlisted path {path[0]} {path[1]} -> {path[2]}")
        for path in sorted(p for p in allowed if p[0] == unit and p not in paths):
            errors.append(f"listed path {path[0]} {path[1]} -> {path[2]} not found")
    for path in sorted(p for p in allowed if p[0] not in units):
        errors.append(f"listed path of unit {path[0]} not checked")
    for error in errors:
        print(f"comb-paths: {error}")
    if errors:
        fail(f"{len(errors)} mismatches")
    print(f"comb-paths: {len(units)} units, {found} paths, all listed within {limit} ps")


if __name__ == "__main__":
    main()
