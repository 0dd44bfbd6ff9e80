#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

TOP = pathlib.Path(__file__).resolve().parents[2]
TABLE = TOP / "dv" / "mutants" / "mutants.csv"
EQY_DIR = TOP / "dv" / "mutants" / "eqy"
SKIPPED = {"build", ".git"}
MAX_WAIVERS = 0
PROOF_PREFIX = "eqy:"
RESET_PREFIX = "reset:"
PROOFS = (PROOF_PREFIX, RESET_PREFIX)

# The Verilator runtime is the same for every unit test, so it is compiled by
# the baselines and linked from one place into every mutant build.
RUNTIME = ["verilated.o", "verilated_timing.o", "verilated_threads.o"]


class StaleRow(Exception):
    pass


class BadReduction(Exception):
    pass


# -----------------------------------------------------------------------------
# Copies
# -----------------------------------------------------------------------------
def copy_sources(root):
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for source in TOP.iterdir():
        if source.name in SKIPPED or source.name.startswith("."):
            continue
        if source.is_dir():
            shutil.copytree(source, root / source.name)
        else:
            shutil.copy2(source, root / source.name)


def prepare(row, root):
    """Copy the sources into root and apply the row's one-line change."""
    copy_sources(root)
    path = root / row["file"]
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        raise StaleRow(f"{row['id']}: '{row['old']}' is no longer on {row['file']}:{number}")
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))


def built(root, target):
    if target.startswith("test-unit-"):
        name = target.removeprefix("test-unit-")
        return (root / "build" / "unit" / name / "obj" / "Vtb").exists()
    return any(p.is_file() and os.access(p, os.X_OK) for p in (root / "build").rglob("V*"))


def relocate(rows):
    """Follow rows whose line moved. A row whose old text is gone leaves the table."""
    kept = []
    for row in rows:
        lines = (TOP / row["file"]).read_text().split("\n")
        number = int(row["line"])
        if number <= len(lines) and row["old"] in lines[number - 1]:
            kept.append(row)
            continue
        hits = [i + 1 for i, line in enumerate(lines) if row["old"] in line]
        if len(hits) == 1:
            print(f"run_mutants: {row['id']} moved from line {number} to {hits[0]}")
            row["line"] = str(hits[0])
            kept.append(row)
        elif hits:
            print(f"run_mutants: {row['id']} old text is on lines {hits}, fix the row by hand")
            kept.append(row)
        else:
            print(f"run_mutants: {row['id']} line is gone, the row leaves the table")
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=list(rows[0].keys()), lineterminator="\n")
        writer.writeheader()
        writer.writerows(kept)


# -----------------------------------------------------------------------------
# Simulation rows
# -----------------------------------------------------------------------------
def run_group(command, timeout):
    """Run a command in its own process group, which a time-out ends whole."""
    with subprocess.Popen(
        command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, start_new_session=True
    ) as process:
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            raise
    return process.returncode, output.strip().splitlines()


def run_target(root, target, timeout, jobs, runtime=None):
    command = ["make", "-C", str(root), target, "BUILD=build", f"JOBS={jobs}"]
    if runtime and target.startswith("test-unit-"):
        objects = " ".join(str(runtime / name) for name in RUNTIME)
        command += ["VM_GLOBAL_FAST=", "VM_GLOBAL_SLOW=", f"LOADLIBES={objects}"]
    code, output = run_group(command, timeout)
    verdicts = [line for line in output if re.search(r"passed|failed|%Fatal|%Error|Error \d", line)]
    summary = verdicts[-1] if verdicts else (output[-1] if output else "")
    return code, summary.strip()


def keep_runtime(root, target, runtime):
    """Save the runtime objects of a passing unit-test baseline."""
    if not target.startswith("test-unit-") or all((runtime / name).exists() for name in RUNTIME):
        return
    obj = root / "build" / "unit" / target.removeprefix("test-unit-") / "obj"
    if all((obj / name).exists() for name in RUNTIME):
        runtime.mkdir(parents=True, exist_ok=True)
        for name in RUNTIME:
            shutil.copy2(obj / name, runtime / (name + ".part"))
            os.replace(runtime / (name + ".part"), runtime / name)


def run_baseline(target, build, timeout, jobs, runtime):
    """The unchanged sources must pass a target before its mutants count."""
    root = build / ("base-" + target)
    copy_sources(root)
    try:
        code, tail = run_target(root, target, timeout, jobs)
    except subprocess.TimeoutExpired:
        return target, False, "wall-clock limit reached"
    if code == 0:
        keep_runtime(root, target, runtime)
        shutil.rmtree(root, ignore_errors=True)
    return target, code == 0, tail


def run_row(row, build, timeout, jobs, runtime):
    root = build / row["id"]
    started = time.monotonic()
    try:
        prepare(row, root)
    except StaleRow as error:
        return row, "stale", str(error), 0.0
    if row["target"].startswith(PROOF_PREFIX):
        return prove_row(row, root, timeout, jobs, started)
    if row["target"].startswith(RESET_PREFIX):
        return prove_from_reset(row, root, timeout, started)
    try:
        code, tail = run_target(root, row["target"], timeout, jobs, runtime)
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock limit reached", time.monotonic() - started
    elapsed = time.monotonic() - started
    if not built(root, row["target"]):
        return row, "no-build", tail, elapsed
    if code != 0:
        return row, "killed", tail, elapsed
    return row, "survived", tail, elapsed


# -----------------------------------------------------------------------------
# Equivalence rows
# -----------------------------------------------------------------------------
# A row whose target is eqy:<module> names a mutant that cannot change what
# the unit does. eqy compares that module in the copy with and without the
# mutant, with the sources and defines of the unit test's file list. A row
# whose target is reset:<module> is compared the same way, but as one miter
# started from the reset state, for a mutant that differs only in states that
# cannot be reached from reset.
def proof_sources(row, root):
    unit = row["unit"].removeprefix("saw_")
    listing = root / "dv" / "unit" / unit / "files.f"
    original = root / "eqy" / pathlib.Path(row["file"]).name
    lines = (root / row["file"]).read_text().split("\n")
    number = int(row["line"])
    lines[number - 1] = lines[number - 1].replace(row["new"], row["old"], 1)
    original.write_text("\n".join(lines))
    defines = {}
    gold = []
    gate = []
    for line in listing.read_text().split():
        if line.startswith("+define+"):
            name, _, value = line.removeprefix("+define+").partition("=")
            defines[name] = value
        elif line.startswith("rtl/"):
            gold.append(str(original if line == row["file"] else root / line))
            gate.append(str(root / line))
    reduce(row, root, defines, gold, gate)
    return " ".join(f"-D {k}={v}" for k, v in defines.items()), gold, gate


def reduce(row, root, defines, gold, gate):
    """Apply the row's reduced configuration, dv/mutants/eqy/<id>.reduce, to
    both sides. Each line is either 'define NAME VALUE' or
    'localparam FILE NAME VALUE', and a localparam must be found exactly once."""
    spec = EQY_DIR / (row["id"] + ".reduce")
    if not spec.exists():
        return
    for text in spec.read_text().splitlines():
        words = text.split("#", 1)[0].split()
        if not words:
            continue
        if words[0] == "define" and len(words) == 3:
            defines[words[1]] = words[2]
            continue
        if words[0] != "localparam" or len(words) != 4:
            raise BadReduction(f"{spec.name}: cannot read '{text}'")
        file, name, value = words[1:]
        pattern = re.compile(rf"(localparam\s+int\s+unsigned\s+{name}\s*=\s*)[^;]+;")
        for side, listing in (("gold", gold), ("gate", gate)):
            wanted = [str(root / file), str(root / "eqy" / side / pathlib.Path(file).name)]
            if file == row["file"]:
                wanted.append(str(root / "eqy" / pathlib.Path(file).name))
            hits = [i for i, path in enumerate(listing) if path in wanted]
            if len(hits) != 1:
                raise BadReduction(f"{spec.name}: {file} is not read by the {side} design")
            path = pathlib.Path(listing[hits[0]])
            text_in = path.read_text()
            if len(pattern.findall(text_in)) != 1:
                raise BadReduction(f"{spec.name}: {name} is not declared once in {file}")
            copy = root / "eqy" / side / path.name
            copy.parent.mkdir(parents=True, exist_ok=True)
            copy.write_text(pattern.sub(lambda m: m.group(1) + value + ";", text_in))
            listing[hits[0]] = str(copy)


def proof_config(row, root):
    module = row["target"].removeprefix(PROOF_PREFIX)
    (root / "eqy").mkdir(parents=True, exist_ok=True)
    defines, gold, gate = proof_sources(row, root)
    sections = []
    for side, files in (("gold", gold), ("gate", gate)):
        sections.append(
            f"[{side}]\n"
            f"read_slang -D SYNTHESIS {defines} {' '.join(files)} --top {module}\n"
            f"prep -top {module}\n"
        )
    extra = EQY_DIR / (row["id"] + ".eqy")
    sections.append(extra.read_text() if extra.exists() else "[strategy sat]\nuse sat\ndepth 5\n")
    config = root / "eqy" / (row["id"] + ".eqy")
    config.write_text("\n".join(sections))
    return config


def prove_row(row, root, timeout, jobs, started):
    try:
        config = proof_config(row, root)
    except BadReduction as error:
        return row, "survived", str(error), time.monotonic() - started
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(root / "eqy" / "work"), str(config)]
    try:
        code, output = run_group(command, timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", "eqy wall-clock limit reached", time.monotonic() - started
    elapsed = time.monotonic() - started
    tail = output[-1].strip() if output else ""
    if code == 0 and any("Successfully proved designs equivalent" in x for x in output):
        return row, "equivalent", tail, elapsed
    return row, "survived", tail, elapsed


# Both sides are flattened into one miter, simulated through two reset
# cycles, and that state becomes the initial state of a PDR proof that every
# output pair stays equal for any inputs, later resets included.
def prove_from_reset(row, root, timeout, started):
    module = row["target"].removeprefix(RESET_PREFIX)
    work = root / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    try:
        defines, gold, gate = proof_sources(row, root)
    except BadReduction as error:
        return row, "survived", str(error), time.monotonic() - started
    script = []
    for side, files in (("gold", gold), ("gate", gate)):
        script += [
            f"read_slang -D SYNTHESIS {defines} {' '.join(files)} --top {module}",
            f"prep -top {module}",
            "flatten",
            f"rename {module} {side}",
            f"design -stash {side}",
        ]
    script += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "miter -equiv -flatten -make_assert gold gate miter",
        "hierarchy -top miter",
        "sim -clock in_i_clk -resetn in_i_rst_n -rstlen 2 -n 2 -w miter",
    ]
    config = work / (row["id"] + ".sby")
    config.write_text(
        "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n" + "\n".join(script) + "\n"
    )
    command = ["sby", "-f", "-d", str(work / "sby"), str(config)]
    try:
        code, output = run_group(command, timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", "sby wall-clock limit reached", time.monotonic() - started
    elapsed = time.monotonic() - started
    tail = output[-1].strip() if output else ""
    if code == 0 and any("DONE (PASS" in x for x in output):
        return row, "equivalent", tail, elapsed
    return row, "survived", tail, elapsed


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Run the mutant table against its tests.")
    parser.add_argument("--build", default=str(TOP / "build" / "mutants"))
    parser.add_argument("--units", nargs="*", help="only rows of these units")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--skip", nargs="*", help="all rows but these")
    parser.add_argument(
        "--jobs", "--parallel", type=int, default=4, help="mutants run at once (default 4)"
    )
    parser.add_argument(
        "--threads", type=int, help="processor threads per mutant (default: the usable cores shared out)"
    )
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per mutant")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument(
        "--relocate", action="store_true", help="update moved lines, drop gone ones, and stop"
    )
    args = parser.parse_args()

    with TABLE.open(newline="") as handle:
        rows = list(csv.DictReader(handle))
    if args.relocate:
        relocate(rows)
        return
    waived = [row for row in rows if row.get("waiver", "").strip()]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"run_mutants: {len(waived)} rows carry a waiver, at most {MAX_WAIVERS} may")
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.skip:
        rows = [row for row in rows if row["id"] not in args.skip]

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    runtime = build / "runtime"
    shutil.rmtree(runtime, ignore_errors=True)
    threads = args.threads or max(1, len(os.sched_getaffinity(0)) // args.jobs)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        targets = sorted(
            {row["target"] for row in rows if not row["target"].startswith(PROOFS)}
        )
        broken = set()
        for target, passed, tail in pool.map(
            lambda t: run_baseline(t, build, args.timeout, threads, runtime), targets
        ):
            print(f"baseline {target}: {'passes' if passed else 'fails'}  {tail}", flush=True)
            if not passed:
                broken.add(target)
        for row in rows:
            if row["target"] in broken:
                results.append((row, "no-baseline", "its test fails without the mutant", 0.0))
        rows = [row for row in rows if row["target"] not in broken]
        usable = runtime if all((runtime / name).exists() for name in RUNTIME) else None
        futures = [pool.submit(run_row, row, build, args.timeout, threads, usable) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, status, detail, elapsed = future.result()
            results.append((row, status, detail, elapsed))
            print(f"{row['id']} {row['unit']:10s} {status:10s} {elapsed:6.0f} s  {detail}", flush=True)
            if status in ("killed", "no-build", "equivalent") and not args.keep:
                shutil.rmtree(build / row["id"], ignore_errors=True)

    results.sort(key=lambda item: int(item[0]["id"][1:]))
    with (build / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "class", "target", "status", "seconds", "detail"])
        for row, status, detail, elapsed in results:
            writer.writerow([row["id"], row["unit"], row["class"], row["target"], status, f"{elapsed:.0f}", detail])

    killed = sum(status == "killed" for _, status, _, _ in results)
    proven = sum(status == "equivalent" for _, status, _, _ in results)
    survived = [row for row, status, _, _ in results if status in ("survived", "timeout")]
    unwaived = [row for row in survived if not row.get("waiver", "").strip()]
    not_built = sum(status == "no-build" for _, status, _, _ in results)
    stale = [row for row, status, _, _ in results if status == "stale"]
    print(
        f"mutants: {killed} killed, {len(unwaived)} survived, {not_built} not built, "
        f"{proven} proven equivalent, {len(survived) - len(unwaived)} waived"
    )
    for row, status, _, _ in results:
        if status == "no-baseline":
            print(f"run_mutants: {row['id']} not run, {row['target']} fails on the unchanged design")
    for row in stale:
        print(f"run_mutants: {row['id']} old text is not on its line, see --relocate")
    for row in unwaived:
        print(f"run_mutants: {row['id']} survived {row['target']}: {row['old']} -> {row['new']}")
    unrun = any(status == "no-baseline" for _, status, _, _ in results)
    sys.exit(1 if unwaived or stale or unrun or not_built else 0)


if __name__ == "__main__":
    main()
