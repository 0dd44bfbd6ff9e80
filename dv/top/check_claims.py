#!/usr/bin/env python3
# =============================================================================
# check_claims.py : pulse records matched to their windows by SEQ
# =============================================================================

import os

import numpy as np

FIELD_MASKS = [0xFFFFFFFF] * 7 + [0x7FFFFFFF]
INDEX_SHIFT = 16


def check(rundir, records):
    """Check the records of jobs whose claims depend on timing.

    A job that skips windows while its claim FIFO is full claims a set of
    windows that only the run decides, so each of its pulse records is
    compared exactly with the model's record of the window that its SEQ
    names. Returns report lines, a status and the records left to the
    float64 check.
    """
    name = os.path.basename(os.path.normpath(rundir))
    try:
        data = np.load(os.path.join(rundir, "claims.npz"))
        jobs = data["jobs"]
        windows = data["windows"]
        expected = data["words"]
    except (OSError, ValueError, KeyError) as error:
        return ["check_claims %s: FAIL cannot read the claims: %s" %
                (name, error)], 1, records

    least = {(int(site), int(tag)): int(count)
             for site, tag, count in jobs}
    lookup = {(int(site), int(tag), int(seq)): n
              for n, (site, tag, seq) in enumerate(windows)}
    failures = []
    counts = {key: 0 for key in least}
    last_seq = {}
    remaining = []
    for site, words in records:
        key = (site, words[1])
        if words[0] & 0xFF != 0x01 or key not in least:
            remaining.append((site, words))
            continue
        index = words[6] >> INDEX_SHIFT
        seq = words[7] & 0x7FFFFFFF
        if index != counts[key]:
            failures.append("site %d tag %08x INDEX %d, expected %d" % (
                site, words[1], index, counts[key]))
        counts[key] = index + 1
        if key in last_seq and seq <= last_seq[key]:
            failures.append("site %d tag %08x SEQ %d after SEQ %d" % (
                site, words[1], seq, last_seq[key]))
        last_seq[key] = seq
        n = lookup.get((site, words[1], seq))
        if n is None:
            failures.append("site %d tag %08x SEQ %d names no window" % (
                site, words[1], seq))
            continue
        model = [int(w) for w in expected[n]]
        model[6] |= index << INDEX_SHIFT
        for word in range(8):
            if (model[word] ^ words[word]) & FIELD_MASKS[word]:
                failures.append("site %d tag %08x SEQ %d w%d %08x, model "
                                "%08x" % (site, words[1], seq, word,
                                          words[word], model[word]))

    for (site, tag), count in sorted(counts.items()):
        if count < least[site, tag]:
            failures.append("site %d tag %08x has %d pulse records, at "
                            "least %d expected" % (site, tag, count,
                                                   least[site, tag]))
    lines = ["check_claims %s: FAIL %s" % (name, f) for f in failures[:50]]
    lines.append("check_claims %s: %d pulse records matched by SEQ over %d "
                 "jobs, %d failed" % (name, sum(counts.values()),
                                      len(counts), len(failures)))
    return lines, int(bool(failures)), remaining
