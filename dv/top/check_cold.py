#!/usr/bin/env python3
# =============================================================================
# check_cold.py : real-time claims and latency after a cold start
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))
import saw_model as sm  # noqa: E402

RHO_LIMIT = 2.0 ** -12
MASK32 = 0xFFFFFFFF
PULSE_MASKS = [MASK32] * 7 + [0x7FFFFFFF]
JOB_MASKS = [MASK32] * 4 + [0, 0, MASK32, 0x7FFFFFFF]
SETTINGS = ("site", "ctx", "gen", "mode", "span", "main_min", "side_max",
            "work", "slack", "least")


def differs(words, expected, masks):
    return [n for n in range(8) if (words[n] ^ expected[n]) & masks[n]]


def float_failure(fields, reference, name):
    """The record against the float64 model, or None when it agrees."""
    if reference is None or not fields["VALID"]:
        if (reference is None) != (not fields["VALID"]):
            return "%s VALID %d against float64" % (name, fields["VALID"])
        return None
    rho, lag, phase = reference
    if abs(fields["RHO"] / sm.RHO_ONE - rho) > RHO_LIMIT:
        return "%s RHO %.6f, float64 %.6f" % (name, fields["RHO"] / sm.RHO_ONE,
                                              rho)
    if (sm.to_signed(fields["LAG"], 8), fields["PHASE"]) != (lag, phase):
        return "%s lag %d phase %d, float64 lag %d phase %d" % (
            name, sm.to_signed(fields["LAG"], 8), fields["PHASE"], lag, phase)
    return None


def check_site(data, prefix, records):
    s = dict(zip(SETTINGS, (int(v) for v in data[prefix + "setting"])))
    seqs = [int(v) for v in data[prefix + "seq"]]
    stamps = [int(v) for v in data[prefix + "timestamp"]]
    bursts = [int(v) for v in data[prefix + "burst"]]
    windows = data[prefix + "window"]
    template = data[prefix + "template"]
    tags = [int(v) for v in data[prefix + "tag"]]
    counts = [int(v) for v in data[prefix + "pulses"]]
    position = {seq: n for n, seq in enumerate(seqs)}
    failures = []

    # Records of the context, by job
    pulses = {}
    jobs = {}
    for site, words in records:
        if site != s["site"] or (words[0] >> 8) & 0x1F != s["ctx"]:
            continue
        if words[0] & 0xFF == sm.REC_PULSE:
            pulses.setdefault(words[1], []).append(words)
        elif words[0] & 0xFF == sm.REC_JOB:
            if words[1] in jobs:
                failures.append("job %08x has two job records" % words[1])
            jobs[words[1]] = words
    for tag in sorted((set(pulses) | set(jobs)) - set(tags)):
        failures.append("records of job %08x, which is not listed" % tag)

    # Jobs in ring order
    last = -1
    unfinished = None
    claimed_total = 0
    judged = 0
    across = 0
    complete = 0
    worst = (0, 0)
    for tag, count in zip(tags, counts):
        name = "job %08x" % tag
        own = sorted(pulses.get(tag, []), key=lambda w: w[6] >> 16)
        if [w[6] >> 16 for w in own] != list(range(len(own))):
            failures.append("%s pulse indices %s" % (
                name, [w[6] >> 16 for w in own]))
        if unfinished is not None and (own or tag in jobs):
            failures.append("%s has records after unfinished job %08x" % (
                name, unfinished))
        claimed = []
        passed = failed = invalid = 0
        for words in own:
            index = words[6] >> 16
            seq = words[7] & 0x7FFFFFFF
            if seq not in position:
                failures.append("%s index %d names window %d, not one of "
                                "the port's" % (name, index, seq))
                continue
            n = position[seq]
            claimed.append(n)
            result = sm.measure(windows[n, 0], windows[n, 1], template[0],
                                template[1], s["mode"], s["span"],
                                s["main_min"], s["side_max"])
            expected = sm.encode_pulse_record(s["ctx"], s["gen"], result, tag,
                                              stamps[n], index, seq)
            wrong = differs(words, expected, PULSE_MASKS)
            if wrong:
                failures.append("%s index %d on window %d differs in words "
                                "%s" % (name, index, seq, wrong))
            passed += int(result.passed)
            failed += int(result.valid and not result.passed)
            invalid += int(not result.valid)
            reference = sm.measure_float(windows[n, 0], windows[n, 1],
                                         template[0], template[1], s["mode"])
            failure = float_failure(sm.record_fields(words), reference,
                                    "%s index %d" % (name, index))
            if failure:
                failures.append(failure)
        claimed_total += len(claimed)

        # A claiming job takes every window committed until it holds its
        # count, so its windows follow one another and come after the
        # previous job's
        if claimed and (claimed[0] <= last or claimed != list(
                range(claimed[0], claimed[0] + len(claimed)))):
            failures.append("%s claimed windows %s after window %d" % (
                name, [seqs[n] for n in claimed], last))
        if claimed:
            last = claimed[-1]

        # Only the job that claims when the stream ends may stay unfinished
        if len(own) < count:
            if tag in jobs:
                failures.append("%s record with %d of %d pulses" % (
                    name, len(own), count))
            elif claimed and claimed[-1] != len(seqs) - 1:
                failures.append("%s unfinished, though windows followed its "
                                "last" % name)
            unfinished = tag
            continue
        if len(own) > count:
            failures.append("%s has %d pulse records for %d pulses" % (
                name, len(own), count))
        if tag not in jobs:
            failures.append("%s has no job record" % name)
            continue
        complete += 1
        words = jobs[tag]
        expected = sm.encode_job_record(s["ctx"], tag, sm.JOB_OK, rt=True,
                                        done=count, passed=passed,
                                        failed=failed, invalid=invalid)
        wrong = differs(words, expected, JOB_MASKS)
        if wrong:
            failures.append("%s job record differs in words %s" % (name,
                                                                   wrong))

        # The bound assumes later windows committed before they are needed,
        # which a job whose windows span two bursts does not meet
        if len({bursts[n] for n in claimed}) > 1:
            across += 1
            continue
        judged += 1
        took = (words[5] - words[4]) & MASK32
        extra = max(0, took - count * s["work"])
        if extra >= worst[0]:
            worst = (extra, tag)
        if extra > s["slack"]:
            failures.append("%s took %d cycles for %d pulses, %d over its "
                            "work, limit %d" % (name, took, count, extra,
                                                s["slack"]))

    if judged < s["least"]:
        failures.append("%d real-time jobs judged, at least %d expected" % (
            judged, s["least"]))
    summary = ("site %d: %d of %d real-time jobs complete, %d windows "
               "claimed by none, worst %d cycles over own work (job %08x) "
               "of %d judged, limit %d, margin %d, %d across bursts not "
               "judged" % (s["site"], complete, len(tags),
                           len(seqs) - claimed_total, worst[0], worst[1],
                           judged, s["slack"], s["slack"] - worst[0], across))
    return summary, failures


def contexts(rundir):
    """Sites and contexts whose pulse records this check takes."""
    path = os.path.join(rundir, "cold_claims.npz")
    if not os.path.exists(path):
        return set()
    try:
        data = np.load(path)
        return {tuple(int(v) for v in data[key][:2]) for key in data.files
                if key.endswith("_setting")}
    except (OSError, ValueError):
        return set()


def check(rundir, records):
    """Lines to print and the exit status of the claims check."""
    name = os.path.basename(os.path.normpath(rundir))
    try:
        data = np.load(os.path.join(rundir, "cold_claims.npz"))
        prefixes = sorted({key.split("_")[0] + "_" for key in data.files})
        lines = []
        failures = []
        for prefix in prefixes:
            summary, found = check_site(data, prefix, records)
            lines.append("check_cold %s: %s" % (name, summary))
            failures += found
    except (OSError, ValueError, KeyError) as error:
        return ["check_cold %s: cannot read the run: %s" % (name, error)], 1
    lines += ["check_cold %s: FAIL %s" % (name, f) for f in failures[:50]]
    lines.append("check_cold %s: %d failed" % (name, len(failures)))
    return lines, int(bool(failures))
