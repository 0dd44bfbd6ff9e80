#!/usr/bin/env python3
# =============================================================================
# check_top.py : float64 accuracy, preemption and occupancy checks
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))
import saw_model as sm  # noqa: E402
import check_claims  # noqa: E402
import check_cold  # noqa: E402
import check_preempt  # noqa: E402
import check_stats  # noqa: E402

RHO_LIMIT = 2.0 ** -12


def load_records(path):
    """Pulse records of the dump as (site, words) pairs."""
    records = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 9:
                raise ValueError("%s:%d: expected 9 fields" % (path, number))
            site = int(fields[0])
            words = [int(f, 16) for f in fields[1:]]
            records.append((site, words))
    return records


def closest_choice(fields, candidates, windows, template_ids, modes,
                   templates):
    """The candidate whose float64 lag, phase and rho the record matches."""
    def distance(n):
        template = templates[template_ids[n]]
        reference = sm.measure_float(windows[n, 0], windows[n, 1],
                                     template[0], template[1], int(modes[n]))
        if reference is None:
            return 0.0 if not fields["VALID"] else 2.0
        rho, lag, phase = reference
        if (sm.to_signed(fields["LAG"], 8), fields["PHASE"]) != (lag, phase):
            return 1.0 + abs(fields["RHO"] / sm.RHO_ONE - rho)
        return abs(fields["RHO"] / sm.RHO_ONE - rho)
    return min(candidates, key=distance)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rundir")
    args = parser.parse_args()
    name = os.path.basename(os.path.normpath(args.rundir))

    try:
        records = load_records(os.path.join(args.rundir, "records.txt"))
        data = np.load(os.path.join(args.rundir, "postcheck.npz"))
        keys = data["keys"]
        windows = data["windows"]
        template_ids = data["template_ids"]
        modes = data["modes"]
        templates = data["templates"]
    except (OSError, ValueError, KeyError) as error:
        print("check_top %s: cannot read the run: %s" % (name, error))
        return 1

    # Jobs that skip windows are matched to their windows by SEQ
    claim_lines = []
    claim_status = 0
    if os.path.exists(os.path.join(args.rundir, "claims.npz")):
        claim_lines, claim_status, records = check_claims.check(args.rundir,
                                                                records)

    index = {tuple(int(v) for v in key[:4]): n for n, key in enumerate(keys)}
    # A pulse that may use either of two templates lists both windows
    choices = {}
    for n, key in enumerate(keys):
        choices.setdefault(tuple(int(v) for v in key[:4]), []).append(n)
    claimed = check_cold.contexts(args.rundir)
    failures = []
    seen = set()
    worst = 0.0
    checked = 0
    for site, words in records:
        if words[0] & 0xFF != sm.REC_PULSE:
            continue
        fields = sm.record_fields(words)
        key = (site, fields["CTX"], fields["TAG"], fields["INDEX"])
        if (site, fields["CTX"]) in claimed:
            continue
        if key not in index:
            failures.append("record %s has no window" % (key,))
            continue
        n = index[key]
        if len(choices[key]) > 1:
            n = closest_choice(fields, choices[key], windows, template_ids,
                               modes, templates)
        seen.update(choices[key])
        template = templates[template_ids[n]]
        reference = sm.measure_float(windows[n, 0], windows[n, 1],
                                     template[0], template[1], int(modes[n]))
        if reference is None or not fields["VALID"]:
            if (reference is None) != (not fields["VALID"]):
                failures.append("record %s VALID %d, float64 model %s" % (
                    key, fields["VALID"], "invalid" if reference is None
                    else "valid"))
            continue
        rho, lag, phase = reference
        error = abs(fields["RHO"] / sm.RHO_ONE - rho)
        worst = max(worst, error)
        checked += 1
        seen_lag = sm.to_signed(fields["LAG"], 8)
        if error > RHO_LIMIT:
            failures.append("record %s RHO %.6f, float64 %.6f" % (
                key, fields["RHO"] / sm.RHO_ONE, rho))
        if (seen_lag, fields["PHASE"]) != (lag, phase):
            failures.append("record %s lag %d phase %d, float64 lag %d "
                            "phase %d" % (key, seen_lag, fields["PHASE"], lag,
                                          phase))

    missing = [n for n in range(len(keys)) if keys[n, 4] and n not in seen]
    for n in missing[:20]:
        failures.append("no record for %s" % (tuple(int(v) for v in
                                                    keys[n, :4]),))
    if len(missing) > 20:
        failures.append("%d more records missing" % (len(missing) - 20))
    if checked == 0 and len(keys):
        failures.append("no valid pulse record to check")

    for failure in failures[:50]:
        print("check_top %s: FAIL %s" % (name, failure))
    bits = -math.log2(worst) if worst > 0 else float("inf")
    print("check_top %s: %d valid pulse records, worst |rho - float64| = "
          "%.3g (2^-%.1f), %d failed" % (name, checked, worst, bits,
                                         len(failures)))
    status = 1 if failures else 0
    if claim_lines:
        print("\n".join(claim_lines))
        status |= claim_status

    # Runs that time their preemptions leave the settings beside the records
    if os.path.exists(os.path.join(args.rundir, "preempt.txt")):
        lines, preempt_status = check_preempt.check(args.rundir)
        print("\n".join(lines))
        status |= preempt_status
    if os.path.exists(os.path.join(args.rundir, "occupancy.txt")):
        lines, occupancy_status = check_preempt.occupancy(args.rundir)
        print("\n".join(lines))
        status |= occupancy_status
    if os.path.exists(os.path.join(args.rundir, "cold_claims.npz")):
        lines, cold_status = check_cold.check(args.rundir, records)
        print("\n".join(lines))
        status |= cold_status
    if os.path.exists(os.path.join(args.rundir, "stats.txt")):
        lines, stats_status = check_stats.check(args.rundir)
        print("\n".join(lines))
        status |= stats_status
    return status


if __name__ == "__main__":
    sys.exit(main())
