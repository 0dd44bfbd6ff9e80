#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# =============================================================================

import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

TOP = pathlib.Path(__file__).resolve().parents[2]
TABLE = TOP / "dv" / "mutants" / "mutants.csv"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "target", "waiver"]

SKIP_START = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|"
    r"parameter|typedef|input|output|inout|module|endmodule|import|package|endpackage|"
    r"function|endfunction|task|endtask|for\b|foreach\b|always|initial|generate|"
    r"endgenerate|begin|end\b|endcase|case\b|unique\b|priority\b|default\s*:|"
    r"return\b|\$|`|\)|\}|[A-Za-z_]\w*\s+[ui]_\w+\s*\(|\.[A-Za-z_]\w*\s*\()"
)
TYPE_DECL = re.compile(r"^\s*[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(;|,|=)")
CONTROL_NAME = re.compile(
    r"(valid|ready|state|_en\b|_en_|enable|cnt|count|ptr|busy|done|req|ack|grant|"
    r"stall|full|empty|pending|wait|flush|abort|abandon|fire|push|pop|timer|credit|"
    r"deficit)",
    re.I,
)
CONTROL_TYPE = re.compile(r"(_e$|state|slot|ptr|cnt|count)", re.I)
DECL = re.compile(
    r"^\s*(logic|bit|reg|wire|[A-Za-z_]\w*_[et])\s+(signed\s+)?((\[[^\]]*\]\s*)*)"
    r"([A-Za-z_]\w*(\s*\[[^\]]*\])*(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*)\s*;"
)

# Fixed fault list: name, pattern, replacement
FAULTS = [
    ("eq", r"(?<![=!<>])==(?!=)", "!="),
    ("ne", r"!=(?!=)", "=="),
    ("lt", r"(?<![<])<(?![<=])", "<="),
    ("le", r"(?<![<])<=", "<"),
    ("gt", r"(?<![\->=>])>(?![>=])", ">="),
    ("ge", r"(?<![>])>=", ">"),
    ("land", r"&&", "||"),
    ("lor", r"\|\|", "&&"),
    ("and", r"(?<![&])&(?![&=])", "|"),
    ("or", r"(?<![|])\|(?![|=])", "&"),
    ("xor", r"\^(?!~)", "|"),
    ("add", r"(?<![+])\+(?![+:=])", "-"),
    ("sub", r"(?<=[\w\)\]])\s*-(?![\-:>=])", " +"),
    ("not", r"!(?!=)", ""),
    ("const", None, None),
    ("cond", None, None),
    ("reset", None, None),
]
CONST = re.compile(r"(?<![\w'$.])(\d+)?'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'$.])'([01])\b|(?<![\w'$.])(\d+)\b(?!')")


# -----------------------------------------------------------------------------
# Parsing
# -----------------------------------------------------------------------------
def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def logic_lines(path):
    """Yield (line number, text, reset flag) for lines that hold logic."""
    lines = path.read_text().splitlines()
    in_header = False
    in_assert = 0
    in_block_comment = False
    in_reset = 0
    for number, raw in enumerate(lines, 1):
        text = raw
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
                text = text.split("*/", 1)[1]
            else:
                continue
        if "/*" in text:
            in_block_comment = "*/" not in text
            text = text.split("/*", 1)[0]
        code = strip_comment(text)
        stripped = code.strip()
        if re.match(r"`ifndef\s+SYNTHESIS", stripped) or re.match(r"`ifdef\s+(FORMAL|SIM)", stripped):
            in_assert += 1
            continue
        if in_assert:
            if stripped.startswith("`if"):
                in_assert += 1
            elif stripped.startswith("`endif"):
                in_assert -= 1
            continue
        if re.match(r"module\b", stripped):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;", stripped):
                in_header = False
            continue
        if re.search(r"if\s*\(\s*!\s*i_rst_n\s*\)", stripped):
            in_reset = 1
            continue
        # A reset branch ends at the end that closes its own begin, not at the
        # end of a loop inside it
        if in_reset:
            opens = len(re.findall(r"\bbegin\b", stripped))
            closes = len(re.findall(r"\bend\b", stripped))
            if closes and in_reset - closes <= 0:
                in_reset = 0
                continue
            in_reset += opens - closes
            yield number, code, True
            continue
        yield number, code, False


def reset_values(path):
    values = {}
    for _, code, in_reset in logic_lines(path):
        found = re.match(r"\s*([A-Za-z_]\w*)\s*<=\s*([^;]+);", code)
        if in_reset and found:
            values[found.group(1)] = found.group(2).strip()
    return values


def split_assignment(code):
    """Return (index where the expression starts, target name or None)."""
    stripped = code.lstrip()
    lead = len(code) - len(stripped)
    if re.match(r"(end\s+)?(else\s+)?if\s*\(", stripped):
        return lead + stripped.index("("), None
    body = re.sub(r"^\s*(assign\s+)?([A-Z_][A-Z0-9_]*\s*(,\s*[A-Z_][A-Z0-9_]*\s*)*:\s*)?", "", code)
    start = len(code) - len(body)
    depth = 0
    for i in range(start, len(code)):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and ch == "<" and code[i + 1 : i + 2] == "=":
            return i + 2, code[start:i].strip()
        elif depth == 0 and ch == "=" and code[i - 1] not in "=!<>" and code[i + 1 : i + 2] != "=":
            return i + 1, code[start:i].strip()
    return 0, None


def range_mask(code):
    """Positions inside a range select or a width cast, which are left alone."""
    mask = [False] * len(code)
    stack = []
    for i, ch in enumerate(code):
        if ch in "[(":
            stack.append(i)
        elif ch in "])" and stack:
            open_at = stack.pop()
            inner = code[open_at + 1 : i]
            is_range = ch == "]" and ":" in inner
            is_cast = ch == ")" and code[i + 1 : i + 2] == "'"
            if is_range or is_cast:
                for k in range(open_at, i + 1):
                    mask[k] = True
    return mask


def mutations(code, resets):
    """All single faults of a line, each as (fault name, new text)."""
    start, target = split_assignment(code)
    mask = range_mask(code)
    found = []
    for name, pattern, repl in FAULTS:
        if pattern is None:
            continue
        for match in re.finditer(pattern, code):
            if match.start() < start or mask[match.start()]:
                continue
            found.append((name, code[: match.start()] + repl + code[match.end() :]))
    for match in CONST.finditer(code):
        if match.start() < start or mask[match.start()]:
            continue
        if match.group(3) is not None:
            digits = match.group(3).replace("_", "")
            base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
            value = int(digits, base) ^ 1
            text = {"b": f"{value:b}", "d": f"{value}", "h": f"{value:x}"}[match.group(2)]
            new = (match.group(1) or "") + "'" + match.group(2) + text
        elif match.group(4) is not None:
            new = "'" + str(int(match.group(4)) ^ 1)
        else:
            new = str(int(match.group(5)) ^ 1)
        found.append(("const", code[: match.start()] + new + code[match.end() :]))
    stripped = code.lstrip()
    cond = re.match(r"((end\s+)?(else\s+)?if\s*)\(", stripped)
    if cond:
        lead = len(code) - len(stripped) + len(cond.group(1))
        depth = 0
        for i in range(lead, len(code)):
            depth += {"(": 1, ")": -1}.get(code[i], 0)
            if depth == 0:
                inner = code[lead + 1 : i]
                found.append(("cond", code[: lead + 1] + "!(" + inner + ")" + code[i:]))
                break
    if target:
        base = re.match(r"[A-Za-z_]\w*", target)
        name = base.group(0) if base else ""
        reg = re.sub(r"_nxt$", "_r", name)
        rhs = code[start:].strip().rstrip(";").strip()
        value = resets.get(reg)
        if value is not None and rhs != value and code.rstrip().endswith(";"):
            found.append(("reset", code[:start] + " " + value + ";"))
    return found


def control_signals(path):
    """Names of single-bit flags, enum states, slot indices and counters."""
    names = set()
    for line in path.read_text().splitlines():
        found = DECL.match(strip_comment(line))
        if not found:
            continue
        kind, packed = found.group(1), found.group(3).strip()
        single = kind in ("logic", "bit", "reg", "wire") and not packed
        for item in found.group(5).split(","):
            name = re.match(r"\s*([A-Za-z_]\w*)", item).group(1)
            if single or CONTROL_TYPE.search(kind) or CONTROL_NAME.search(name):
                names.add(name)
    return names


def classify(code, controls):
    """Conditions and updates of flags, states and counters are control."""
    start, target = split_assignment(code)
    stripped = code.strip()
    if re.match(r"(end\s+)?(else\s+)?if\s*\(", stripped):
        return "control"
    if target is None:
        return "data"
    name = re.match(r"[A-Za-z_]\w*", target.split(".")[0])
    name = name.group(0) if name else ""
    if name in controls or CONTROL_NAME.search(name):
        return "control"
    return "data"


def unit_files(unit, pattern=None):
    if pattern:
        return sorted(TOP.glob(pattern))
    files = sorted((TOP / "rtl" / "units").glob(unit + "*.sv"))
    return [f for f in files if re.fullmatch(re.escape(unit) + r"(_\w+)?\.sv", f.name)]


def candidates(unit, pattern=None):
    files = unit_files(unit, pattern)
    rows = []
    for path in files:
        resets = reset_values(path)
        controls = control_signals(path)
        for number, code, in_reset in logic_lines(path):
            stripped = code.strip()
            if in_reset or not stripped or SKIP_START.match(stripped) or TYPE_DECL.match(stripped):
                continue
            faults = mutations(code, resets)
            if faults:
                kind = classify(code, controls)
                rows.append((path.relative_to(TOP).as_posix(), number, code, kind, faults))
    return rows


# -----------------------------------------------------------------------------
# Drawing
# -----------------------------------------------------------------------------
def seed_stream(label, size=1 << 16):
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{label}:{counter}".encode()).digest()
        counter += 1
    return bytes(out)


def shuf(items, count, label):
    with tempfile.NamedTemporaryFile() as source:
        source.write(seed_stream(label))
        source.flush()
        picked = subprocess.run(
            ["shuf", "-n", str(count), "--random-source=" + source.name],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout.split()
    return picked


def weighted_shuf(pool, count, weight, label):
    """Control lines go into shuf weight times, so the first distinct lines of
    its permutation are a draw weighted to control."""
    items = [f"{c[0]}:{c[1]}" for c in pool for _ in range(weight if c[3] == "control" else 1)]
    picked = []
    for key in shuf(items, len(items), label):
        if key not in picked:
            picked.append(key)
    return picked[:count]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def default_target(unit):
    name = unit.removeprefix("saw_")
    if (TOP / "dv" / "unit" / name / "files.f").exists():
        return "test-unit-" + name
    return "test-top"


def logic_size(unit):
    return len(candidates(unit))


def cmd_shares(args):
    sizes = {unit: logic_size(unit) for unit in args.units}
    total_size = sum(sizes.values())
    exact = {u: args.total * s / total_size for u, s in sizes.items()}
    shares = {u: max(1, int(v)) for u, v in exact.items()}
    order = sorted(exact, key=lambda u: exact[u] - int(exact[u]), reverse=True)
    index = 0
    while sum(shares.values()) < args.total:
        shares[order[index % len(order)]] += 1
        index += 1
    while sum(shares.values()) > args.total:
        largest = max(shares, key=lambda u: shares[u])
        shares[largest] -= 1
    for unit in args.units:
        print(f"{unit:10s} {sizes[unit]:5d} candidate lines  share {shares[unit]}")


def cmd_list(args):
    for path, number, code, kind, faults in candidates(args.unit, args.files):
        print(f"{path}:{number} [{kind}] {code.strip()}  ({', '.join(f for f, _ in faults)})")


def cmd_draw(args):
    table = read_table()
    taken = {(row["file"], int(row["line"])) for row in table}
    pool = [c for c in candidates(args.unit, args.files) if (c[0], c[1]) not in taken]
    control = args.control if args.control is not None else (args.count + 1) // 2
    wanted = {"control": control, "data": args.count - control}
    target = args.target or default_target(args.unit)
    next_id = 1 + max((int(row["id"][1:]) for row in table), default=0)
    seed = f":{args.seed}" if args.seed else ""
    draws = []
    if args.control_weight:
        label = f"{args.unit}:weighted:{len(table)}{seed}"
        draws.append((label, weighted_shuf(pool, args.count, args.control_weight, label)))
    for kind in () if args.control_weight else ("control", "data"):
        keys = [f"{c[0]}:{c[1]}" for c in pool if c[3] == kind]
        if len(keys) < wanted[kind]:
            sys.exit(f"draw_mutants: {args.unit} has only {len(keys)} {kind} lines")
        if wanted[kind]:
            label = f"{args.unit}:{kind}:{len(table)}{seed}"
            draws.append((label, shuf(keys, wanted[kind], label)))
    added = []
    for label, keys in draws:
        for key in keys:
            path, number = key.rsplit(":", 1)
            entry = next(c for c in pool if c[0] == path and c[1] == int(number))
            faults = entry[4]
            digest = hashlib.sha256(f"{label}:{key}".encode()).digest()
            fault, new = faults[int.from_bytes(digest[:4], "little") % len(faults)]
            added.append(
                {
                    "id": f"M{next_id:02d}",
                    "unit": args.unit,
                    "file": path,
                    "line": number,
                    "class": entry[3],
                    "old": entry[2].strip(),
                    "new": new.strip(),
                    "target": target,
                    "waiver": "",
                }
            )
            next_id += 1
    for row in added:
        print(f"{row['id']} {row['file']}:{row['line']} [{row['class']}] {row['old']}  ->  {row['new']}")
    if not args.dry_run:
        write_table(table + added)


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    sub = parser.add_subparsers(dest="command", required=True)
    shares = sub.add_parser("shares", help="split a mutant count over units by logic size")
    shares.add_argument("--total", type=int, required=True)
    shares.add_argument("units", nargs="+")
    listing = sub.add_parser("list", help="list the candidate lines of a unit")
    listing.add_argument("unit")
    listing.add_argument("--files")
    draw = sub.add_parser("draw", help="draw lines of a unit and add them to the table")
    draw.add_argument("unit")
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--control", type=int)
    draw.add_argument("--control-weight", type=int, help="draw control and data lines together, control lines this many times as likely")
    draw.add_argument("--seed", help="text mixed into the random source")
    draw.add_argument("--target")
    draw.add_argument("--files", help="file glob from the repository top, by default rtl/units/<unit>*.sv")
    draw.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()
    {"shares": cmd_shares, "list": cmd_list, "draw": cmd_draw}[args.command](args)


if __name__ == "__main__":
    main()
