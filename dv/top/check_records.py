#!/usr/bin/env python3
# =============================================================================
# check_records.py : pulse records against the model and float64
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))
import saw_model as sm  # noqa: E402

RHO_LIMIT = 2.0 ** -12
MASK32 = 0xFFFFFFFF
SEQ_MASK = 0x7FFFFFFF
INDEX_SHIFT = 16
CTX_MASK = 0x1F
PULSE_MASKS = [MASK32] * 7 + [SEQ_MASK]
SETTINGS = ("site", "ctx", "gen", "mode", "span", "main_min", "side_max")


# =============================================================================
# Records and the float64 comparison
# =============================================================================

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


def float_check(fields, reference, name):
    """Failures of a pulse record against the float64 model, and its rho
    error, which is None unless both call the window valid."""
    if reference is None or not fields["VALID"]:
        if (reference is None) != (not fields["VALID"]):
            return ["%s VALID %d, float64 model %s" % (
                name, fields["VALID"],
                "invalid" if reference is None else "valid")], None
        return [], None
    rho, lag, phase = reference
    seen_rho = fields["RHO"] / sm.RHO_ONE
    seen_lag = sm.to_signed(fields["LAG"], 8)
    error = abs(seen_rho - rho)
    failures = []
    if error > RHO_LIMIT:
        failures.append("%s RHO %.6f, float64 %.6f" % (name, seen_rho, rho))
    if (seen_lag, fields["PHASE"]) != (lag, phase):
        failures.append("%s lag %d phase %d, float64 lag %d phase %d" % (
            name, seen_lag, fields["PHASE"], lag, phase))
    return failures, error


def word_check(words, expected, name):
    """Failures of a pulse record against the model's words."""
    return ["%s w%d %08x, model %08x" % (name, word, words[word],
                                          expected[word])
            for word in range(8)
            if (words[word] ^ expected[word]) & PULSE_MASKS[word]]


# =============================================================================
# Records matched to their windows by SEQ
# =============================================================================

class Match:
    """A pulse record and the window that its SEQ names."""

    def __init__(self, index, seq, window, result):
        self.index = index
        self.seq = seq
        self.window = window
        self.result = result


class Claims:
    """Records of a context whose jobs claim windows that only the run
    decides.

    Every window that the context may claim is listed with its samples, and
    each pulse record is compared exactly with the model's result for the
    window that its SEQ names and with float64. A job's records must count
    INDEX up from 0 and SEQ upwards, and a listed job must leave at least
    its least number of pulse records.
    """

    def __init__(self, data, prefix, records):
        self.data = data
        self.prefix = prefix
        self.setting = dict(zip(SETTINGS, (int(v) for v in
                                           data[prefix + "setting"])))
        self.seqs = [int(v) for v in data[prefix + "seq"]]
        self.tags = [int(v) for v in data[prefix + "tag"]]
        self.least = [int(v) for v in data[prefix + "least"]]
        self.pulses = {}
        self.jobs = {}
        self.failures = []
        self.worst = 0.0
        self.valid = 0
        stamps = [int(v) for v in data[prefix + "timestamp"]]
        windows = data[prefix + "window"]
        template = data[prefix + "template"]
        position = {seq: n for n, seq in enumerate(self.seqs)}
        s = self.setting

        for site, words in records:
            if site != s["site"] or (words[0] >> 8) & CTX_MASK != s["ctx"]:
                continue
            tag = words[1]
            if words[0] & 0xFF == sm.REC_JOB:
                if tag in self.jobs:
                    self.failures.append("job %08x has two job records" % tag)
                self.jobs[tag] = words
                continue
            if words[0] & 0xFF != sm.REC_PULSE:
                continue

            # Order within the job
            own = self.pulses.setdefault(tag, [])
            index = words[6] >> INDEX_SHIFT
            seq = words[7] & SEQ_MASK
            name = "site %d job %08x index %d SEQ %d" % (site, tag, index,
                                                         seq)
            if index != len(own):
                self.failures.append("%s, expected INDEX %d" % (name,
                                                                 len(own)))
            if own and seq <= own[-1].seq:
                self.failures.append("%s after SEQ %d" % (name, own[-1].seq))
            n = position.get(seq)
            if n is None:
                self.failures.append("%s names no window of the port" % name)
                own.append(Match(index, seq, None, None))
                continue

            # Exact model, then float64
            result = sm.measure(windows[n, 0], windows[n, 1], template[0],
                                template[1], s["mode"], s["span"],
                                s["main_min"], s["side_max"])
            own.append(Match(index, seq, n, result))
            expected = sm.encode_pulse_record(s["ctx"], s["gen"], result, tag,
                                              stamps[n], index, seq)
            self.failures += word_check(words, expected, name)
            reference = sm.measure_float(windows[n, 0], windows[n, 1],
                                         template[0], template[1], s["mode"])
            failures, error = float_check(sm.record_fields(words), reference,
                                          name)
            self.failures += failures
            if error is not None:
                self.worst = max(self.worst, error)
                self.valid += 1

        for tag in sorted((set(self.pulses) | set(self.jobs)) -
                          set(self.tags)):
            self.failures.append("records of job %08x, which is not "
                                 "listed" % tag)
        for tag, least in zip(self.tags, self.least):
            count = len(self.pulses.get(tag, []))
            if count < least:
                self.failures.append("job %08x has %d pulse records, at "
                                     "least %d expected" % (tag, count,
                                                            least))

    def records(self):
        return sum(len(own) for own in self.pulses.values())

    def summary(self):
        return ("site %d ctx %d: %d pulse records matched by SEQ over %d "
                "jobs, %d valid, worst |rho - float64| = %.3g, %d failed" % (
                    self.setting["site"], self.setting["ctx"],
                    self.records(), len(self.tags), self.valid, self.worst,
                    len(self.failures)))


def claim_prefixes(data):
    return sorted({key.split("_")[0] + "_" for key in data.files})


def check_claims(rundir, records):
    """Report lines, status and the matched contexts of claims.npz."""
    name = os.path.basename(os.path.normpath(rundir))
    try:
        data = np.load(os.path.join(rundir, "claims.npz"))
        contexts = [Claims(data, prefix, records)
                    for prefix in claim_prefixes(data)]
    except (OSError, ValueError, KeyError) as error:
        return ["check_records %s: FAIL cannot read the claims: %s" % (
            name, error)], 1, []
    if not contexts:
        return ["check_records %s: FAIL no context in the claims" % name], \
            1, []
    lines = []
    failed = 0
    for context in contexts:
        lines += ["check_records %s: FAIL %s" % (name, failure)
                  for failure in context.failures[:50]]
        lines.append("check_records %s: %s" % (name, context.summary()))
        failed += len(context.failures)
    return lines, int(bool(failed)), contexts
