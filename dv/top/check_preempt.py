#!/usr/bin/env python3
# =============================================================================
# check_preempt.py : preemption loss and real-time occupancy of a run
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))
import saw_model as sm  # noqa: E402

# Last MAC cycle to the record handoff (specification, section 10.1)
DRAIN_STAGES = 45


class Pulse:
    def __init__(self, site, words, offer):
        fields = sm.record_fields(words)
        self.site = site
        self.ctx = fields["CTX"]
        self.tag = fields["TAG"]
        self.index = fields["INDEX"]
        self.mode = fields["MODE"]
        self.timestamp = fields["TS_LO"] | fields["TS_HI"] << 32
        self.offer = offer

    def name(self):
        return "site %d ctx %d tag %08x index %d" % (self.site, self.ctx,
                                                     self.tag, self.index)


def read_rows(path, width):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != width:
                raise ValueError("%s:%d: expected %d fields" % (path, number,
                                                               width))
            rows.append(fields)
    return rows


def read_settings(path):
    settings = {"pre": {}}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "build" and len(fields) == 5:
                settings["build"] = sm.Build(*(int(f) for f in fields[1:]))
            elif fields[0] == "pre" and len(fields) == 3:
                settings["pre"][int(fields[1])] = int(fields[2])
            elif fields[0] == "least" and len(fields) == 2:
                settings["least"] = int(fields[1])
            else:
                raise ValueError("%s:%d: unknown line" % (path, number))
    if "build" not in settings or "least" not in settings:
        raise ValueError("%s: build or least missing" % path)
    return settings


class Run:
    """Pulse records in completion order, job records, fills and streams."""

    def __init__(self, rundir):
        self.settings = read_settings(os.path.join(rundir, "preempt.txt"))
        self.build = self.settings["build"]
        self.pulses = []
        self.jobs = {}
        offsets = []
        for fields in read_rows(os.path.join(rundir, "record_cycles.txt"), 12):
            site = int(fields[0])
            words = [int(f, 16) for f in fields[1:9]]
            offer = int(fields[9])
            if offer == 0:
                raise ValueError("record without a write address cycle")
            if words[0] & 0xFF == sm.REC_PULSE:
                self.pulses.append(Pulse(site, words, offer))
            elif words[0] & 0xFF == sm.REC_JOB:
                fields_of = sm.record_fields(words)
                self.jobs[site, fields_of["TAG"]] = fields_of
                offsets.append(offer - fields_of["DONE_CYCLE"])
        self.pulses.sort(key=lambda pulse: pulse.offer)
        # Job cycles count from the block's reset, the testbench's from its own
        self.job_offset = min(offsets) if offsets else 0
        self.fills = [int(fields[0]) for fields in
                      read_rows(os.path.join(rundir, "template_reads.txt"), 2)]
        self.loads = {}
        for fields in read_rows(os.path.join(rundir, "sources.txt"), 4):
            port, first, cycle, gaps = (int(f) for f in fields)
            self.loads.setdefault(port, []).append((first, cycle, gaps))

    def real_time(self, pulse):
        job = self.jobs.get((pulse.site, pulse.tag))
        return job is not None and job["RT"] and not job["RT_OVERRUN"]

    def overrun_spans(self):
        """Spans of the real-time jobs that were abandoned or demoted."""
        spans = []
        for job in self.jobs.values():
            if job["RT"] and job["RT_OVERRUN"]:
                spans.append((job["READY_CYCLE"] + self.job_offset,
                              job["DONE_CYCLE"] + self.job_offset))
        return spans

    def arrival(self, pulse):
        """Cycle the last sample of the pulse's window reached its port."""
        win = self.build.win
        pre = min(self.settings["pre"].get(pulse.site, win // 2), win - 1)
        beat = (pulse.timestamp - pre + win - 1) // sm.LANES
        chosen = None
        for first, cycle, gaps in self.loads.get(pulse.site, []):
            if first <= beat:
                chosen = (first, cycle, gaps)
        if chosen is None or chosen[2] != 0:
            return None
        return chosen[1] + beat - chosen[0]


class Preemption:
    def __init__(self, before, gap_low, gap_high, by):
        self.before = before
        self.segments = [(gap_low, gap_high)]
        self.by = [by]


def judge(run, open_event, resumed):
    """Remaining work of the resumed pulse and the reason not to judge it."""
    build = run.build
    work = build.w_pulse(resumed.mode)
    start_low = start_high = 0
    done_low = done_high = 0
    for gap_low, gap_high in open_event.segments:
        done_low = start_low + gap_low
        done_high = start_high + gap_high
        start_low = work - sm.resume_work(build, resumed.mode, done_low)
        start_high = work - sm.resume_work(build, resumed.mode, done_high)
    most = work - start_low
    least = work - start_high

    before = open_event.before
    earliest = before.offer - build.w_exh - sm.DRAIN_MAX
    reason = None
    arrival = run.arrival(resumed)
    if done_low >= work:
        reason = "the gap was longer than a pulse, an idle correlator"
    elif arrival is None or arrival + build.w_exh + sm.DRAIN_MAX > before.offer:
        reason = "the correlator may have been idle"
    elif any(earliest <= cycle <= resumed.offer for cycle in run.fills):
        reason = "a template fill may have stalled it"
    elif any(low <= resumed.offer and high >= earliest
             for low, high in run.overrun_spans()):
        reason = "a real-time pulse may have been abandoned"
    return most, least, done_low, done_high, reason


def check(rundir):
    name = os.path.basename(os.path.normpath(rundir))
    try:
        run = Run(rundir)
    except (OSError, ValueError, KeyError, AssertionError) as error:
        return ["check_preempt %s: FAIL cannot read the run: %s" % (name,
                                                                    error)], 1
    build = run.build
    switch = sm.SWITCH_MAX
    lines = []
    failures = 0
    judged = 0
    resumed = 0
    skipped = {}
    worst = None
    redone = 0
    open_event = None
    for previous, pulse in zip(run.pulses, run.pulses[1:]):
        took = pulse.offer - previous.offer
        if run.real_time(pulse):
            nominal = build.w_pulse(pulse.mode)
            shortest = nominal - (sm.T_CF if pulse.mode else 0)
            gap_high = took - shortest
            gap_low = max(0, took - nominal - 2 * switch)
            if took - nominal <= build.group_cycles // 2:
                continue
            if open_event is None:
                open_event = Preemption(previous, gap_low, gap_high, pulse)
            else:
                open_event.segments.append((gap_low, gap_high))
                open_event.by.append(pulse)
            continue
        if open_event is None:
            continue

        # The first background record after the real-time pulses
        most, least, done_low, done_high, reason = judge(run, open_event,
                                                         pulse)
        event = open_event
        open_event = None
        if reason is not None:
            skipped[reason] = skipped.get(reason, 0) + 1
            continue
        judged += len(event.segments)
        resumed += 1
        extra = took - least
        if worst is None or extra > worst[0]:
            worst = (extra, pulse, took, least)
        work = build.w_pulse(pulse.mode)
        redone = max(redone, took - (work - min(done_high, work)))
        if took > most + switch:
            failures += 1
            lines.append(
                "check_preempt %s: FAIL %s preempted after %d to %d cycles by "
                "%s took %d cycles after the real-time pulse, remaining work "
                "%d to %d, limit %d" % (
                    name, pulse.name(), done_low, done_high,
                    ", ".join("site %d tag %08x index %d" % (
                        by.site, by.tag, by.index) for by in event.by),
                    took, least, most, most + switch))
    if open_event is not None:
        skipped["no background record after it"] = 1
    least_count = run.settings["least"]
    if judged < least_count:
        failures += 1
        lines.append("check_preempt %s: FAIL %d preemptions judged, at least "
                     "%d expected" % (name, judged, least_count))
    reasons = ", ".join("%d where %s" % (count, reason)
                        for reason, count in sorted(skipped.items()))
    lines.append(
        "check_preempt %s: %d preemptions of %d resumed pulses judged%s, "
        "worst resume %s cycles beyond the remaining work (limit %d), at most "
        "%d cycles of work done twice, %d failed" % (
            name, judged, resumed,
            " (not judged: %s)" % reasons if reasons else "",
            "%d" % worst[0] if worst else "-", switch, redone, failures))
    return lines, 1 if failures else 0


def occupancy(rundir):
    """Correlator occupancy of the listed real-time jobs against Q.

    The pulses of a job occupy the correlator between its READY_CYCLE and
    its last MAC cycle, and the job record is offered DRAIN_STAGES cycles
    after that MAC, so the span of the record less the drain bounds the
    occupancy from above and the margin against Q from below.
    """
    name = os.path.basename(os.path.normpath(rundir))
    try:
        wanted = [(int(fields[1]), int(fields[2], 16)) for fields in
                  read_rows(os.path.join(rundir, "occupancy.txt"), 3)]
        jobs = {}
        for fields in read_rows(os.path.join(rundir, "record_cycles.txt"),
                                12):
            words = [int(f, 16) for f in fields[1:9]]
            if words[0] & 0xFF == sm.REC_JOB:
                record = sm.record_fields(words)
                jobs[int(fields[0]), record["TAG"]] = record
    except (OSError, ValueError, KeyError) as error:
        return ["check_occupancy %s: FAIL cannot read the run: %s" % (
            name, error)], 1
    lines = []
    failures = 0
    least = None
    if not wanted:
        failures += 1
        lines.append("check_occupancy %s: FAIL no job listed" % name)
    for site, tag in wanted:
        record = jobs.get((site, tag))
        if record is None:
            failures += 1
            lines.append("check_occupancy %s: FAIL no job record of site %d "
                         "tag %08x" % (name, site, tag))
            continue
        if not record["RT"] or record["RT_OVERRUN"]:
            failures += 1
            lines.append("check_occupancy %s: FAIL site %d tag %08x ran as "
                         "background" % (name, site, tag))
            continue
        span = (record["DONE_CYCLE"] - record["READY_CYCLE"]) & 0xFFFFFFFF
        most = span - DRAIN_STAGES
        margin = sm.QUANTUM - most
        least = margin if least is None else min(least, margin)
        lines.append("check_occupancy %s: site %d tag %08x ready to job "
                     "record %d cycles, occupancy at most %d, margin at "
                     "least %d cycles against Q" % (name, site, tag, span,
                                                   most, margin))
    lines.append("check_occupancy %s: %d real-time jobs, least margin %s "
                 "cycles against Q, %d failed" % (
                     name, len(wanted), "-" if least is None else least,
                     failures))
    return lines, 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rundir")
    args = parser.parse_args()
    lines, status = check(args.rundir)
    print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())
