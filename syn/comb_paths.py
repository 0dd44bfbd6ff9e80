#!/usr/bin/env python3
# =============================================================================
# comb_paths.py : compare unit input-to-output paths with the listed ones
# =============================================================================
"""Usage: comb_paths.py <microarchitecture.rst> <implementation.rst> <saw_top.sv> <result>...

Each result is the output of comb_paths.tcl for one unit. A row of the paths
table allows every listed input to reach every listed output. Where saw_top
joins the output of one found path to the input of another unit's found path,
the pair is a chain and must be listed in the chains table. The check fails
on a path or chain that the tables do not allow, an allowed path or chain
that is gone, a budget beyond the port budgets, or any line it cannot read.
"""

import re
import sys

TABLE_TITLE = "Combinational Paths"
PATH_COLUMNS = ["Unit", "Outputs", "Inputs", "Budget", "Reason"]
CHAIN_COLUMNS = ["First", "Output", "Second", "Input", "Reason"]


def fail(message):
    print(f"comb-paths: FAIL: {message}")
    sys.exit(1)


def figure(text, label, unit="ps"):
    match = re.search(rf"^{re.escape(label)}\s+([\d,]+(?:\.\d+)?) {unit}\b", text, re.M)
    if not match:
        fail(f"no '{label}' in the constraints of the implementation document")
    return float(match.group(1).replace(",", ""))


def path_limit(implementation):
    text = open(implementation, encoding="utf-8").read()
    period = figure(text, "Clock period")
    uncertainty = figure(text, "Clock uncertainty")
    return int(period - uncertainty - figure(text, "Input delay, maximum")
               - figure(text, "Output delay, maximum"))


def section(lines, title):
    for index, line in enumerate(lines):
        if line.strip().endswith(title) and set(lines[index + 1].strip()) == {"-"}:
            end = len(lines)
            for later in range(index + 2, len(lines) - 1):
                if lines[later].strip() and set(lines[later + 1].strip()) <= {"-", "="} \
                        and len(lines[later + 1].strip()) >= len(lines[later].strip()) \
                        and not re.fullmatch(r"=+( +=+)+", lines[later + 1]):
                    end = later
                    break
            return lines[index + 2:end]
    fail(f"no section '{title}' in the microarchitecture document")


def tables(body):
    """Simple tables of the section, each as a header and its rows. A line
    with an empty first cell continues the row above it."""
    rules = [i for i, line in enumerate(body) if re.fullmatch(r"=+( +=+)+", line)]
    if len(rules) % 3:
        fail(f"unreadable table in section '{TABLE_TITLE}'")
    found = []
    for first, second, third in zip(rules[0::3], rules[1::3], rules[2::3]):
        starts = [m.start() for m in re.finditer(r"=+", body[first])]

        def cells(line):
            return [line[a:b].strip() for a, b in zip(starts, starts[1:] + [len(line)])]

        header = [" ".join(cells(line)[k] for line in body[first + 1:second]).strip()
                  for k in range(len(starts))]
        rows = []
        for line in body[second + 1:third]:
            if not line.strip():
                continue
            row = cells(line)
            if row[0]:
                rows.append(row)
            elif rows:
                rows[-1] = [f"{a} {b}".strip() for a, b in zip(rows[-1], row)]
            else:
                fail(f"unreadable table row: {line.strip()}")
        found.append((header, rows))
    return found


def table(found, columns):
    for header, rows in found:
        if header == columns:
            return rows
    fail(f"no table with columns {', '.join(columns)} in section '{TABLE_TITLE}'")


def names(text, pattern):
    result = [name for name in re.split(r"[,\s]+", text) if name]
    if not result or not all(re.fullmatch(pattern, n) for n in result):
        return None
    return result


def listed_paths(rows, limit):
    paths = {}
    for unit, sinks, sources, budget, _ in rows:
        outputs = names(sinks, r"o_\w+")
        inputs = names(sources, r"i_\w+")
        if not re.fullmatch(r"saw_\w+", unit) or not outputs or not inputs \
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


def listed_chains(rows):
    chains = set()
    for first, output, second, source, _ in rows:
        if not re.fullmatch(r"saw_\w+", first) or not re.fullmatch(r"saw_\w+", second) \
                or not re.fullmatch(r"o_\w+", output) or not re.fullmatch(r"i_\w+", source):
            fail(f"unreadable chain row: {first} {output} {second} {source}")
        if (first, output, second, source) in chains:
            fail(f"chain {first} {output} -> {second} {source} listed twice")
        chains.add((first, output, second, source))
    return chains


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


def top_nets(top):
    """Unit ports of saw_top by the nets that join them. A net is named by
    each identifier of the connected expression, apart from genvars, and a
    continuous assignment joins its right-hand nets to its left-hand net."""
    try:
        text = open(top, encoding="utf-8").read()
    except OSError as error:
        fail(f"no top {top}: {error.strerror}")
    text = re.sub(r"//[^\n]*", "", text)
    genvars = set(re.findall(r"\bgenvar\s+(\w+)", text))
    drivers, readers = {}, {}
    instances = re.findall(
        r"^\s*(saw_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?u_\w+\s*\((.*?)\);",
        text, re.S | re.M)
    if not instances:
        fail(f"no unit instances in {top}")
    for unit, body in instances:
        ports = re.findall(r"\.(\w+)\s*\(([^()]*)\)", body)
        if not ports:
            fail(f"unparsed instance of {unit} in {top}")
        for port, expression in ports:
            side = drivers if port.startswith("o_") else readers
            for net in set(re.findall(r"\b[A-Za-z_]\w*\b", expression)) - genvars:
                side.setdefault(net, set()).add((unit, port))
    aliases = {}
    for target, expression in re.findall(r"\bassign\s+(\w+)[^=]*=([^;]*);", text):
        for net in set(re.findall(r"\b[A-Za-z_]\w*\b", expression)) - genvars:
            aliases.setdefault(net, set()).add(target)
    return drivers, readers, aliases


def chains_of(paths, top):
    drivers, readers, aliases = top_nets(top)

    def reached(net, seen):
        ends = set(readers.get(net, ()))
        for target in aliases.get(net, ()):
            if target not in seen:
                seen.add(target)
                ends |= reached(target, seen)
        return ends

    driven = {}
    for net, ends in drivers.items():
        for end in ends:
            driven.setdefault(end, set()).update(reached(net, {net}))
    through = {}
    for unit, source, sink in paths:
        through.setdefault((unit, source), set()).add(sink)
    chains = set()
    for unit, _, sink in paths:
        for second, source in driven.get((unit, sink), ()):
            if second != unit and (second, source) in through:
                chains.add((unit, sink, second, source))
    return chains


def main():
    if len(sys.argv) < 5:
        fail(__doc__.splitlines()[0])
    limit = path_limit(sys.argv[2])
    lines = open(sys.argv[1], encoding="utf-8").read().splitlines()
    found_tables = tables(section(lines, TABLE_TITLE))
    allowed = listed_paths(table(found_tables, PATH_COLUMNS), limit)
    allowed_chains = listed_chains(table(found_tables, CHAIN_COLUMNS))
    errors = []
    units = set()
    every = set()
    for result in sys.argv[4:]:
        unit, paths = found_paths(result)
        units.add(unit)
        every |= paths
        for path in sorted(paths - set(allowed)):
            errors.append(f"unlisted path {path[0]} {path[1]} -> {path[2]}")
        for path in sorted(p for p in allowed if p[0] == unit and p not in paths):
            errors.append(f"listed path {path[0]} {path[1]} -> {path[2]} not found")
    for path in sorted(p for p in allowed if p[0] not in units):
        errors.append(f"listed path of unit {path[0]} not checked")
    chains = chains_of(every, sys.argv[3])
    for chain in sorted(chains - allowed_chains):
        errors.append(f"unlisted chain {chain[0]} {chain[1]} -> {chain[2]} {chain[3]}")
    for chain in sorted(allowed_chains - chains):
        errors.append(f"listed chain {chain[0]} {chain[1]} -> {chain[2]} {chain[3]} not found")
    for error in errors:
        print(f"comb-paths: {error}")
    if errors:
        fail(f"{len(errors)} mismatches")
    print(f"comb-paths: {len(units)} units, {len(every)} paths within {limit} ps "
          f"and {len(chains)} chains, all listed")


if __name__ == "__main__":
    main()
