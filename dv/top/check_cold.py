#!/usr/bin/env python3
# =============================================================================
# check_cold.py : real-time claims and latency after a cold start
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))
import saw_model as sm  # noqa: E402
import check_records  # noqa: E402

MASK32 = 0xFFFFFFFF
JOB_MASKS = [MASK32] * 4 + [0, 0, MASK32, 0x7FFFFFFF]
LATENCY = ("work", "slack", "least")


def check_site(context):
    """Job order, job records and latency of a context matched by SEQ."""
    s = context.setting
    limits = dict(zip(LATENCY, (int(v) for v in
                                context.data[context.prefix + "latency"])))
    bursts = [int(v) for v in context.data[context.prefix + "burst"]]
    counts = [int(v) for v in context.data[context.prefix + "pulses"]]
    seqs = context.seqs
    failures = []

    # Jobs in ring order
    last = -1
    unfinished = None
    claimed_total = 0
    judged = 0
    across = 0
    complete = 0
    worst = (0, 0)
    for tag, count in zip(context.tags, counts):
        name = "job %08x" % tag
        own = context.pulses.get(tag, [])
        if unfinished is not None and (own or tag in context.jobs):
            failures.append("%s has records after unfinished job %08x" % (
                name, unfinished))
        claimed = [match.window for match in own if match.window is not None]
        results = [match.result for match in own if match.result is not None]
        passed = sum(int(r.passed) for r in results)
        failed = sum(int(r.valid and not r.passed) for r in results)
        invalid = sum(int(not r.valid) for r in results)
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
            if tag in context.jobs:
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
        if tag not in context.jobs:
            failures.append("%s has no job record" % name)
            continue
        complete += 1
        words = context.jobs[tag]
        expected = sm.encode_job_record(s["ctx"], tag, sm.JOB_OK, rt=True,
                                        done=count, passed=passed,
                                        failed=failed, invalid=invalid)
        wrong = [n for n in range(8)
                 if (words[n] ^ expected[n]) & JOB_MASKS[n]]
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
        extra = max(0, took - count * limits["work"])
        if extra >= worst[0]:
            worst = (extra, tag)
        if extra > limits["slack"]:
            failures.append("%s took %d cycles for %d pulses, %d over its "
                            "work, limit %d" % (name, took, count, extra,
                                                limits["slack"]))

    if judged < limits["least"]:
        failures.append("%d real-time jobs judged, at least %d expected" % (
            judged, limits["least"]))
    summary = ("site %d: %d of %d real-time jobs complete, %d windows "
               "claimed by none, worst %d cycles over own work (job %08x) "
               "of %d judged, limit %d, margin %d, %d across bursts not "
               "judged" % (s["site"], complete, len(context.tags),
                           len(seqs) - claimed_total, worst[0], worst[1],
                           judged, limits["slack"],
                           limits["slack"] - worst[0], across))
    return summary, failures


def check(rundir, contexts):
    """Lines to print and the exit status of the latency check."""
    name = os.path.basename(os.path.normpath(rundir))
    cold = [c for c in contexts if c.prefix + "latency" in c.data.files]
    if not cold:
        return [], 0
    lines = []
    failures = []
    try:
        for context in cold:
            summary, found = check_site(context)
            lines.append("check_cold %s: %s" % (name, summary))
            failures += found
    except (OSError, ValueError, KeyError) as error:
        return ["check_cold %s: cannot read the run: %s" % (name, error)], 1
    lines += ["check_cold %s: FAIL %s" % (name, f) for f in failures[:50]]
    lines.append("check_cold %s: %d failed" % (name, len(failures)))
    return lines, int(bool(failures))
