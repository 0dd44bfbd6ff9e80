#!/usr/bin/env python3
# =============================================================================
# check_stats.py : statistics registers against the completion records
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))
import saw_model as sm  # noqa: E402
import check_records  # noqa: E402

STAT_NAMES = ("STAT_PULSES", "STAT_PASSED", "STAT_FAILED", "STAT_INVALID",
              "STAT_EDGE", "STAT_RHO_SUM", "STAT_RHO_MIN", "STAT_RHO_MAX")
HIST_BINS = 8
STATUS_NAMES = {sm.JOB_OK: "OK", sm.JOB_BAD_DESCRIPTOR: "BAD_DESCRIPTOR",
                sm.JOB_TIMEOUT: "TIMEOUT", sm.JOB_POISONED: "POISONED"}


def stat_addresses(site, ctx):
    names = [(name, sm.reg_stat(site, ctx, name)) for name in STAT_NAMES]
    names += [("STAT_HIST_%d" % k, sm.reg_stat(site, ctx, "STAT_HIST", k))
              for k in range(HIST_BINS)]
    return names


def load(rundir):
    records = check_records.load_records(os.path.join(rundir, "records.txt"))
    registers = {}
    path = os.path.join(rundir, "regs.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if len(fields) != 3:
                    raise ValueError("regs.txt:%d: expected 3 fields" % number)
                registers[(int(fields[0]), int(fields[1], 16))] = \
                    int(fields[2], 16)
    settings = []
    with open(os.path.join(rundir, "stats.txt")) as handle:
        for line in handle:
            if line.strip():
                settings.append(line.split())
    return records, registers, settings


def expected_stats(pulses):
    """Register values from the pulse records of one context."""
    stats = sm.ContextStats()
    for fields in pulses:
        stats.pulses += 1
        if not fields["VALID"]:
            stats.invalid += 1
            continue
        stats.passed += fields["PASS"]
        stats.failed += 1 - fields["PASS"]
        stats.edge += fields["EDGE"]
        stats.rho_sum = (stats.rho_sum + fields["RHO"]) & 0xFFFFFFFF
        stats.rho_min = min(stats.rho_min, fields["RHO"])
        stats.rho_max = max(stats.rho_max, fields["RHO"])
        lag = sm.to_signed(fields["LAG"], 8)
        stats.hist[(lag - sm.LAG_MIN) // 8] += 1
    values, hist = stats.registers()
    for k, count in enumerate(hist):
        values["STAT_HIST_%d" % k] = count
    return values


def job_counts(pulses):
    done = len(pulses)
    passed = sum(f["PASS"] for f in pulses)
    failed = sum(f["VALID"] and not f["PASS"] for f in pulses)
    invalid = sum(not f["VALID"] for f in pulses)
    return done, passed, failed, invalid


def check(rundir):
    """Lines to print and a status, 1 on any disagreement."""
    name = os.path.basename(os.path.normpath(rundir))
    try:
        records, registers, settings = load(rundir)
    except (OSError, ValueError) as error:
        return ["check_stats %s: FAIL cannot read the run: %s" % (name, error)
                ], 1

    pulses = {}
    jobs = {}
    for site, words in records:
        fields = sm.record_fields(words)
        key = (site, fields["CTX"], fields["TAG"])
        if words[0] & 0xFF == sm.REC_PULSE:
            pulses.setdefault(key, []).append(fields)
        elif words[0] & 0xFF == sm.REC_JOB:
            jobs.setdefault(key, []).append(fields)

    failures = []
    notes = []
    counted = {}
    points = 0
    for setting in settings:
        kind = setting[0]
        if kind == "point":
            # Statistics read once every listed job had its record
            label, site, ctx = (int(v) for v in setting[1:4])
            tags = [int(v, 16) for v in setting[5:5 + int(setting[4])]]
            context_pulses = []
            for tag in tags:
                key = (site, ctx, tag)
                job_pulses = pulses.get(key, [])
                context_pulses += job_pulses
                records_of_job = jobs.get(key, [])
                if len(records_of_job) != 1:
                    failures.append("job %x has %d job records" % (
                        tag, len(records_of_job)))
                    continue
                job = records_of_job[0]
                seen = (job["DONE"], job["PASSED"], job["FAILED"],
                        job["INVALID"])
                if seen != job_counts(job_pulses):
                    failures.append(
                        "job %x %s counts %s, its pulse records give %s" % (
                            tag, STATUS_NAMES.get(job["STATUS"], "?"), seen,
                            job_counts(job_pulses)))
                counted[key] = job
            expected = expected_stats(context_pulses)
            wrong = []
            for stat, addr in stat_addresses(site, ctx):
                if (label, addr) not in registers:
                    wrong.append("%s not read" % stat)
                elif registers[(label, addr)] != expected[stat]:
                    wrong.append("%s %d, records give %d" % (
                        stat, registers[(label, addr)], expected[stat]))
            if wrong:
                failures.append("point %d, site %d context %d after %d jobs: "
                                "%s" % (label, site, ctx, len(tags),
                                        ", ".join(wrong)))
            points += 1
        elif kind == "straddle":
            # A sweep must reach both sides of the race it is placed on
            mask, value = int(setting[1], 16), int(setting[2], 16)
            status = int(setting[3])
            chosen = [job[0] for (site, ctx, tag), job in jobs.items()
                      if tag & mask == value]
            finished = sum(j["STATUS"] == sm.JOB_OK for j in chosen)
            aborted = sum(j["STATUS"] == status for j in chosen)
            lines = "%d jobs under %x/%x: %d OK, %d %s" % (
                len(chosen), value, mask, finished, aborted,
                STATUS_NAMES.get(status, "?"))
            if not finished or not aborted:
                failures.append("sweep does not straddle its race, " + lines)
            else:
                notes.append("check_stats %s: %s" % (name, lines))
        elif kind == "jobs":
            # Job records of a sweep, some of whose jobs end without one
            mask, value = int(setting[1], 16), int(setting[2], 16)
            least, most = int(setting[3]), int(setting[4])
            seen = sum(len(found) for (site, ctx, tag), found in jobs.items()
                       if tag & mask == value)
            lines = "%d job records under %x/%x, %d to %d expected" % (
                seen, value, mask, least, most)
            if not least <= seen <= most:
                failures.append(lines)
            else:
                notes.append("check_stats %s: %s" % (name, lines))
        elif kind == "count":
            # Records of one stretch of a site, both kinds
            site, mask, value, least = int(setting[1]), \
                int(setting[2], 16), int(setting[3], 16), int(setting[4])
            seen = sum(1 for s, words in records
                       if s == site and words[1] & mask == value)
            if seen != least:
                failures.append("site %d: %d records under %x/%x, %d "
                                "expected" % (site, seen, value, mask, least))
        else:
            failures.append("unknown setting %s" % kind)

    lines = notes + ["check_stats %s: FAIL %s" % (name, f)
                     for f in failures[:40]]
    lines.append("check_stats %s: %d statistics points, %d job records "
                 "checked, %d failed" % (name, points, len(counted),
                                         len(failures)))
    return lines, 1 if failures or not settings else 0


def main():
    if len(sys.argv) != 2:
        print("usage: check_stats.py RUNDIR")
        return 2
    lines, status = check(sys.argv[1])
    print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())
