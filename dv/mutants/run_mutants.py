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
import subprocess
import sys
import time

TOP = pathlib.Path(__file__).resolve().parents[2]
TABLE = TOP / "dv" / "mutants" / "mutants.csv"
COPIED = ["rtl", "dv", "syn", "Makefile"]
MAX_WAIVERS = 2


class StaleRow(Exception):
    pass


def copy_sources(root):
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for name in COPIED:
        source = TOP / name
        if source.is_dir():
            shutil.copytree(source, root / name)
        elif source.exists():
            shutil.copy2(source, root / name)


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


def run_target(root, target, timeout, jobs):
    command = ["make", "-C", str(root), target, "BUILD=build", f"JOBS={jobs}"]
    done = subprocess.run(
        command, capture_output=True, text=True, timeout=timeout, start_new_session=True
    )
    output = (done.stdout + done.stderr).strip().splitlines()
    verdicts = [line for line in output if re.search(r"passed|failed|%Fatal|%Error|Error \d", line)]
    summary = verdicts[-1] if verdicts else (output[-1] if output else "")
    return done.returncode, summary.strip()


def run_baseline(target, build, timeout, jobs):
    """The unchanged sources must pass a target before its mutants count."""
    root = build / ("base-" + target)
    copy_sources(root)
    try:
        code, tail = run_target(root, target, timeout, jobs)
    except subprocess.TimeoutExpired:
        return target, False, "wall-clock limit reached"
    shutil.rmtree(root, ignore_errors=True)
    return target, code == 0, tail


def run_row(row, build, timeout, jobs):
    root = build / row["id"]
    started = time.monotonic()
    try:
        prepare(row, root)
    except StaleRow as error:
        return row, "stale", str(error), 0.0
    try:
        code, tail = run_target(root, row["target"], timeout, jobs)
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock limit reached", time.monotonic() - started
    elapsed = time.monotonic() - started
    if not built(root, row["target"]):
        return row, "no-build", tail, elapsed
    if code != 0:
        return row, "killed", tail, elapsed
    return row, "survived", tail, elapsed


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table against its tests.")
    parser.add_argument("--build", default=str(TOP / "build" / "mutants"))
    parser.add_argument("--units", nargs="*", help="only rows of these units")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--parallel", type=int, default=4)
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
        sys.exit(f"run_mutants: {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = max(1, (os.cpu_count() or 4) // args.parallel)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        targets = sorted({row["target"] for row in rows})
        broken = set()
        for target, passed, tail in pool.map(
            lambda t: run_baseline(t, build, args.timeout, jobs), targets
        ):
            print(f"baseline {target}: {'passes' if passed else 'fails'}  {tail}", flush=True)
            if not passed:
                broken.add(target)
        for row in rows:
            if row["target"] in broken:
                results.append((row, "no-baseline", "its test fails without the mutant", 0.0))
        rows = [row for row in rows if row["target"] not in broken]
        futures = [pool.submit(run_row, row, build, args.timeout, jobs) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, status, detail, elapsed = future.result()
            results.append((row, status, detail, elapsed))
            print(f"{row['id']} {row['unit']:10s} {status:9s} {elapsed:6.0f} s  {detail}", flush=True)
            if status in ("killed", "no-build") and not args.keep:
                shutil.rmtree(build / row["id"], ignore_errors=True)

    results.sort(key=lambda item: int(item[0]["id"][1:]))
    with (build / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "class", "target", "status", "seconds", "detail"])
        for row, status, detail, elapsed in results:
            writer.writerow([row["id"], row["unit"], row["class"], row["target"], status, f"{elapsed:.0f}", detail])

    killed = sum(status == "killed" for _, status, _, _ in results)
    survived = [row for row, status, _, _ in results if status in ("survived", "timeout")]
    not_built = sum(status == "no-build" for _, status, _, _ in results)
    stale = [row for row, status, _, _ in results if status == "stale"]
    print(f"mutants: {killed} killed, {len(survived)} survived, {not_built} not built")
    for row, status, _, _ in results:
        if status == "no-baseline":
            print(f"run_mutants: {row['id']} not run, {row['target']} fails on the unchanged design")
    for row in stale:
        print(f"run_mutants: {row['id']} old text is not on its line, see --relocate")
    unwaived = [row for row in survived if not row.get("waiver", "").strip()]
    for row in unwaived:
        print(f"run_mutants: {row['id']} survived {row['target']}: {row['old']} -> {row['new']}")
    unrun = any(status == "no-baseline" for _, status, _, _ in results)
    sys.exit(1 if unwaived or stale or unrun else 0)


if __name__ == "__main__":
    main()
