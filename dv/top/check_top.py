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
import check_cold  # noqa: E402
import check_preempt  # noqa: E402
import check_records  # noqa: E402
import check_stats  # noqa: E402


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
        records = check_records.load_records(os.path.join(args.rundir,
                                                          "records.txt"))
        data = np.load(os.path.join(args.rundir, "postcheck.npz"))
        keys = data["keys"]
        windows = data["windows"]
        template_ids = data["template_ids"]
        modes = data["modes"]
        templates = data["templates"]
    except (OSError, ValueError, KeyError) as error:
        print("check_top %s: cannot read the run: %s" % (name, error))
        return 1

    # Contexts whose windows only the run decides are matched by SEQ
    claim_lines = []
    claim_status = 0
    contexts = []
    if os.path.exists(os.path.join(args.rundir, "claims.npz")):
        claim_lines, claim_status, contexts = check_records.check_claims(
            args.rundir, records)
    claimed = {(c.setting["site"], c.setting["ctx"]) for c in contexts}

    index = {tuple(int(v) for v in key[:4]): n for n, key in enumerate(keys)}
    # A pulse that may use either of two templates lists both windows
    choices = {}
    for n, key in enumerate(keys):
        choices.setdefault(tuple(int(v) for v in key[:4]), []).append(n)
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
        found, error = check_records.float_check(fields, reference,
                                                 "record %s" % (key,))
        failures += found
        if error is not None:
            worst = max(worst, error)
            checked += 1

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

    # Checks of runs that leave their settings beside the records
    checks = (
        ("preempt.txt", lambda: check_preempt.check(args.rundir)),
        ("occupancy.txt", lambda: check_preempt.occupancy(args.rundir)),
        ("claims.npz", lambda: check_cold.check(args.rundir, contexts)),
        ("stats.txt", lambda: check_stats.check(args.rundir)))
    for trigger, check in checks:
        if os.path.exists(os.path.join(args.rundir, trigger)):
            lines, found = check()
            if lines:
                print("\n".join(lines))
            status |= found
    return status


if __name__ == "__main__":
    sys.exit(main())
