#!/usr/bin/env python3
# =============================================================================
# gen_top.py : stimulus and expected records for top-level tests
# =============================================================================

import argparse
import glob
import importlib
import math
import os
import re
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))
import saw_model as sm  # noqa: E402

MASK32 = 0xFFFFFFFF
DQ_REGION = 0x01_0000_0000
CQ_REGION = 0x00_2000_0000
TMPL_REGION = 0x00_4000_0000
TMPL_HIGH_REGION = 0x80_0000_0000
RING_STRIDE = 0x1_0000
TMPL_STRIDE = 0x4000
RESP_SLVERR = 2
RESP_DECERR = 3

OPTIONAL = 0
REQUIRED = 1
FORBIDDEN = 2


# =============================================================================
# Scenario state
# =============================================================================

class Job:
    def __init__(self, site, ctx, words, build):
        self.site = site
        self.ctx = words[0] & 0x1F
        self.words = words
        self.pulses = words[1] & 0xFFFF
        self.rt_requested = bool(words[0] >> 8 & 1)
        self.pulse_records = bool(words[0] >> 9 & 1)
        self.tag = words[3]
        self.bad = sm.descriptor_is_bad(build, words)
        self.status = sm.JOB_BAD_DESCRIPTOR if self.bad else sm.JOB_OK
        self.pulse_expect = REQUIRED
        self.job_expect = REQUIRED
        self.mask_seq = False

    def optional(self, job_record=OPTIONAL):
        self.pulse_expect = OPTIONAL
        self.job_expect = job_record


class Context:
    def __init__(self, site, ctx):
        self.site = site
        self.ctx = ctx
        self.template = None
        self.template_id = None
        self.base = None
        self.mode = sm.MODE_EXHAUSTIVE
        self.span = 4
        self.main_min = 0
        self.side_max = sm.RHO_ONE
        self.gen = 0
        self.jobs = []
        self.first_window = 0
        self.stats = sm.ContextStats()


class Scenario:
    def __init__(self, build, name, seed):
        self.build = build
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.memory = {}
        self.expected = []
        self.streams = {}
        self.contexts = {}
        self.jobs = []
        self.templates = []
        self.post = []
        self.cycles = 0
        self.pre = {}
        self.preempt_least = None
        self.occupancy = []
        self.claims = {}
        self.stat_checks = []

    # -------------------------------------------------------------------------
    # Script
    # -------------------------------------------------------------------------
    def cmd(self, *parts):
        self.lines.append(" ".join(str(p) for p in parts))

    def note(self, text):
        self.lines.append("# " + text)

    def write(self, addr, value, resp=None):
        if resp is None:
            self.cmd("W", "%x" % addr, "%x" % (value & MASK32))
        else:
            self.cmd("WR", "%x" % addr, "%x" % (value & MASK32), resp)

    def read(self, addr, value, mask=MASK32):
        self.cmd("R", "%x" % addr, "%x" % (value & MASK32), "%x" % mask)

    def poll(self, addr, value, mask, limit=20000):
        self.cmd("POLL", "%x" % addr, "%x" % value, "%x" % mask, limit)

    # -------------------------------------------------------------------------
    # Host memory
    # -------------------------------------------------------------------------
    def mem32(self, addr, word):
        """The image is loaded once, so an address may hold only one value."""
        beat = addr & ~0xF
        shift = (addr & 0xC) * 8
        old = self.memory.get(beat)
        if old is not None and (old >> shift) & MASK32 not in (0, word):
            raise AssertionError("memory image rewrites %x" % addr)
        value = (old or 0) & ~(MASK32 << shift)
        self.memory[beat] = value | ((word & MASK32) << shift)

    def put_template(self, base, template):
        for index, word in enumerate(sm.template_words(*template)):
            self.mem32(base + 4 * index, word)

    # -------------------------------------------------------------------------
    # Setup
    # -------------------------------------------------------------------------
    def context(self, site, ctx):
        key = (site, ctx)
        if key not in self.contexts:
            self.contexts[key] = Context(site, ctx)
        return self.contexts[key]

    def setup_site(self, site, threshold=None, holdoff=None, pre=None,
                   dq_entries=8, cq_entries=16, ring_offset=0):
        dq = DQ_REGION + site * RING_STRIDE + ring_offset
        cq = CQ_REGION + site * RING_STRIDE + ring_offset
        self.cmd("RING", site, "%x" % dq, dq_entries, "%x" % cq, cq_entries)
        self.write(sm.reg_site(site, "IRQ_ENABLE"), 3)
        if threshold is not None:
            self.write(sm.reg_site(site, "CAP_THRESHOLD"), threshold)
        if holdoff is not None:
            self.write(sm.reg_site(site, "CAP_HOLDOFF"), holdoff)
        if pre is not None:
            self.write(sm.reg_site(site, "CAP_PRE"), pre)
            self.pre[site] = pre
        self.write(sm.reg_site(site, "SITE_CTRL"), 1)

    def setup_context(self, site, ctx, template, mode=sm.MODE_EXHAUSTIVE,
                      span=4, main_min=0, side_max=sm.RHO_ONE, high=False,
                      base=None):
        state = self.context(site, ctx)
        if base is None:
            base = self.template_base(site, ctx, high)
        self.put_template(base, template)
        state.template = template
        state.template_id = len(self.templates)
        self.templates.append(template)
        state.base = base
        state.mode = mode
        state.span = span
        state.main_min = main_min
        state.side_max = side_max
        self.write(sm.reg_ctx(site, ctx, "CTX_CFG"), mode | (span << 8))
        self.write(sm.reg_ctx(site, ctx, "MAIN_MIN"), main_min)
        self.write(sm.reg_ctx(site, ctx, "SIDE_MAX"), side_max)
        self.write(sm.reg_ctx(site, ctx, "TMPL_BASE_HI"), base >> 32)
        self.write(sm.reg_ctx(site, ctx, "TMPL_BASE_LO"), base & 0xFFFFFFC0)
        state.gen += 1
        self.poll(sm.reg_ctx(site, ctx, "CTX_STATUS"), state.gen << 8, 0xFF01)
        return state

    def template_base(self, site, ctx, high=False):
        region = TMPL_HIGH_REGION if high else TMPL_REGION
        return region + (site * self.build.ctx_per_site + ctx) * TMPL_STRIDE

    def add_job(self, site, ctx, pulses, rt=False, pulse_records=True,
                watchdog=0, tag=None, reserved=0):
        if tag is None:
            tag = 0x5A000000 | (site << 16) | (len(self.jobs) << 4) | \
                (ctx & 0xF)
        words = sm.encode_descriptor(ctx, pulses, rt, pulse_records, watchdog,
                                     tag, reserved)
        job = Job(site, ctx, words, self.build)
        self.cmd("DESC", site, *["%x" % w for w in words])
        self.jobs.append(job)
        if not job.bad:
            self.context(site, job.ctx).jobs.append(job)
        return job

    def check_preemptions(self, least):
        """Time every preempted pulse from the record writes, after the run.

        check_preempt.py reads the settings, and fails with fewer than least
        preemptions judged.
        """
        self.preempt_least = least

    def check_occupancy(self, job):
        """Bound the correlator occupancy of a real-time job against Q
        from its job record, after the run. The bound holds for any job,
        but it is close only for one whose pulses run back to back."""
        self.occupancy.append((job.site, job.tag))

    def check_claims(self, site, ctx, jobs, windows, least):
        """Match the pulse records of jobs whose windows only the run decides
        to the windows that their SEQ names, after the run.

        check_records.py compares each record with the model and float64,
        and fails when a job leaves fewer pulse records than its entry in
        least. Returns the prefix of the context's entries.
        """
        state = self.context(site, ctx)
        prefix = "s%dc%d_" % (site, ctx)
        self.claims.update({
            prefix + "setting": np.array(
                (site, ctx, state.gen, state.mode, state.span,
                 state.main_min, state.side_max), np.int64),
            prefix + "seq": np.array([c.seq for c in windows], np.int64),
            prefix + "timestamp": np.array([c.timestamp for c in windows],
                                           np.int64),
            prefix + "window": np.array([(c.x_re, c.x_im) for c in windows],
                                        np.int64),
            prefix + "template": np.array(state.template, np.int64),
            prefix + "tag": np.array([job.tag for job in jobs], np.int64),
            prefix + "pulses": np.array([job.pulses for job in jobs],
                                        np.int64),
            prefix + "least": np.array(least, np.int64)})
        return prefix

    def kick(self, site):
        self.cmd("KICK", site)

    def wait_accepted(self, site):
        """Poll until every context of the site holds its first jobs."""
        for (s, ctx), state in sorted(self.contexts.items()):
            if s != site or not state.jobs:
                continue
            waiting = [j for j in state.jobs if not j.bad]
            value = (2 if waiting else 0) | (4 if len(waiting) > 1 else 0)
            self.poll(sm.reg_ctx(site, ctx, "CTX_STATUS"), value, 0x6)

    # -------------------------------------------------------------------------
    # Streams
    # -------------------------------------------------------------------------
    def stream_file(self, port, stream, suffix="", first_beat=0,
                    end_beat=None):
        name = "stream%d%s.txt" % (port, suffix)
        if end_beat is None:
            end_beat = stream.length // sm.LANES
        self.streams[name] = (stream, first_beat, end_beat)
        return name

    def noise_sigma(self):
        return 4.0 * math.sqrt(64.0 / self.build.win)

    def add_pulse(self, stream, centre, snr_db, shape, frac=0.0, rotation=0.0,
                  distortion=0.0, before=64, after=160):
        """A pulse with noise around it, centre in samples."""
        sigma = self.noise_sigma()
        energy = np.sum(np.abs(sm.gaussian_pulse(np.arange(-30, 31), **shape))
                        ** 2)
        amplitude = math.sqrt(10 ** (snr_db / 10) * self.build.win *
                              sigma ** 2 / energy)
        low = max(0, centre - before)
        high = min(stream.length, centre + after)
        k = np.arange(low, high)
        warped = dict(shape)
        warped["sigma"] = shape.get("sigma", 1.6) * (1.0 + distortion)
        signal = amplitude * np.exp(1j * rotation) * \
            sm.gaussian_pulse(k - centre - frac, **warped)
        noise = self.rng.normal(0, sigma / math.sqrt(2), (2, len(k)))
        re_part, im_part = sm.quantize(signal + noise[0] + 1j * noise[1])
        stream.add(low, re_part, im_part)
        return amplitude

    def random_pulse(self, stream, centre, shape, snr_range=(20, 40)):
        return self.add_pulse(
            stream, centre, self.rng.uniform(*snr_range), shape,
            frac=self.rng.uniform(0, 1),
            rotation=self.rng.uniform(0, 2 * np.pi),
            distortion=self.rng.uniform(-0.06, 0.06))

    def detect(self, site, stream, threshold, holdoff, pre, centres=None):
        captures = sm.detect(stream, threshold, holdoff, pre, self.build.win)
        if centres is not None:
            found = [c.timestamp for c in captures]
            assert len(found) == len(centres), (found, centres)
            for sample, centre in zip(found, centres):
                assert centre - 12 <= sample <= centre + 2, (sample, centre)
        return [c for c in captures if c.complete]

    def work_cycles(self, line_cycles=40):
        """Correlator cycles of every job, each pulse with a whole template
        fetched at line_cycles a line."""
        fill = self.build.tmpl_bytes // 64 * line_cycles
        return sum(job.pulses * (self.build.w_pulse(self.context(
            job.site, job.ctx).mode) + fill) for job in self.jobs
            if not job.bad)

    def threshold_for(self, shape):
        """Far above the noise E8 and below the weakest pulse at 10 dB."""
        return int(2000 + 48 * self.noise_sigma() ** 2)

    # -------------------------------------------------------------------------
    # Expected records
    # -------------------------------------------------------------------------
    def expect(self, site, words, masks, required=REQUIRED):
        self.expected.append((site, required, words, masks))

    def expect_job_record(self, job, done=0, passed=0, failed=0, invalid=0,
                          status=None):
        admitted = job.rt_requested and not job.bad and sm.rt_admitted(
            self.build, job.pulses, self.context(job.site, job.ctx).mode)
        words = sm.encode_job_record(
            job.ctx, job.tag, job.status if status is None else status,
            rt_overrun=job.rt_requested and not admitted and not job.bad,
            rt=admitted, done=done, passed=passed, failed=failed,
            invalid=invalid)
        masks = [MASK32] * 4 + [0, 0, MASK32, 0x7FFFFFFF]
        self.expect(job.site, words, masks, job.job_expect)

    def resolve(self, site, windows):
        """Assign committed windows to jobs and expect their records."""
        for (s, ctx), state in sorted(self.contexts.items()):
            if s != site:
                continue
            cursor = state.first_window
            for job in state.jobs:
                if job.status != sm.JOB_OK:
                    self.expect_job_record(job)
                    continue
                claimed = windows[cursor:cursor + job.pulses]
                cursor += job.pulses
                assert len(claimed) == job.pulses, \
                    "site %d context %d job %x has %d of %d windows" % (
                        site, ctx, job.tag, len(claimed), job.pulses)
                counts = [0, 0, 0, 0]
                for index, capture in enumerate(claimed):
                    result = sm.measure(capture.x_re, capture.x_im,
                                        *state.template, state.mode,
                                        state.span, state.main_min,
                                        state.side_max)
                    state.stats.update(result)
                    counts[0] += 1
                    counts[1] += int(result.passed)
                    counts[2] += int(result.valid and not result.passed)
                    counts[3] += int(not result.valid)
                    if job.pulse_records:
                        words = sm.encode_pulse_record(
                            ctx, state.gen, result, job.tag,
                            capture.timestamp, index, capture.seq)
                        seq_mask = 0 if job.mask_seq else 0x7FFFFFFF
                        self.expect(site, words, [MASK32] * 7 + [seq_mask],
                                    job.pulse_expect)
                        self.post.append((site, ctx, job.tag, index,
                                          capture.x_re, capture.x_im,
                                          state.template_id, state.mode,
                                          int(job.pulse_expect == REQUIRED)))
                self.expect_job_record(job, *counts)

    def expect_bad(self, job):
        self.expect_job_record(job)

    def check_stats(self, site):
        for (s, ctx), state in sorted(self.contexts.items()):
            if s != site:
                continue
            values, hist = state.stats.registers()
            for name, value in values.items():
                mask = 0xFFFF if name in ("STAT_RHO_MIN", "STAT_RHO_MAX") \
                    else MASK32
                self.read(sm.reg_stat(site, ctx, name), value, mask)
            for k, value in enumerate(hist):
                self.read(sm.reg_stat(site, ctx, "STAT_HIST", k), value)

    def check_capture(self, site, triggers, committed):
        self.read(sm.reg_site(site, "CAP_TRIGGERS"), triggers)
        self.read(sm.reg_site(site, "CAP_COMMITTED"), committed)
        self.read(sm.reg_site(site, "CAP_DROP_NOSEG"), 0)
        self.read(sm.reg_site(site, "CAP_DROP_DRAIN"), 0)

    def check_idle(self, sites, error_sites=()):
        for site in sites:
            for (s, ctx), state in sorted(self.contexts.items()):
                if s == site and state.jobs:
                    self.read(sm.reg_ctx(site, ctx, "CTX_STATUS"), 0, 0x6)
            if site not in error_sites:
                self.read(sm.reg_site(site, "ERR_CAUSE"), 0)
            self.read(sm.reg_global("SEG_USED", site), 0, 0x1FF)
        self.read(sm.reg_global("SEG_FREE"), sm.NUM_SEGMENTS, 0x1FF)

    # -------------------------------------------------------------------------
    # Output
    # -------------------------------------------------------------------------
    def write_files(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "cmds.txt"), "w") as handle:
            handle.write("# %s on %r\n" % (self.name, self.build))
            handle.write("TIMEOUT %d\n" % (2 * self.cycles + 200000))
            handle.write("\n".join(self.lines) + "\nEND\n")
        with open(os.path.join(out, "mem.txt"), "w") as handle:
            for addr in sorted(self.memory):
                handle.write("%x %032x\n" % (addr, self.memory[addr]))
        with open(os.path.join(out, "expect.txt"), "w") as handle:
            handle.write("%d\n" % len(self.expected))
            for site, required, words, masks in self.expected:
                handle.write("%d %d %s %s\n" % (
                    site, int(required), " ".join("%08x" % w for w in words),
                    " ".join("%08x" % m for m in masks)))
        for name, (stream, first_beat, end_beat) in self.streams.items():
            beats = {b: v for b, v in stream.beats().items()
                     if first_beat <= b < end_beat}
            with open(os.path.join(out, name), "w") as handle:
                handle.write("%d %d %d\n" % (first_beat, end_beat,
                                             len(beats)))
                for beat in sorted(beats):
                    handle.write("%x %048x\n" % (beat, beats[beat]))
        if self.preempt_least is not None:
            build = self.build
            with open(os.path.join(out, "preempt.txt"), "w") as handle:
                handle.write("build %d %d %d %d\n" % (
                    build.ports, build.contexts, build.win, build.phases))
                for site, pre in sorted(self.pre.items()):
                    handle.write("pre %d %d\n" % (site, pre))
                handle.write("least %d\n" % self.preempt_least)
        if self.occupancy:
            with open(os.path.join(out, "occupancy.txt"), "w") as handle:
                for site, tag in self.occupancy:
                    handle.write("job %d %08x\n" % (site, tag))
        if self.claims:
            np.savez(os.path.join(out, "claims.npz"), **self.claims)
        if self.stat_checks:
            with open(os.path.join(out, "stats.txt"), "w") as handle:
                for line in self.stat_checks:
                    handle.write(" ".join(str(v) for v in line) + "\n")
        win = self.build.win
        count = len(self.post)
        keys = np.zeros((count, 5), dtype=np.int64)
        windows = np.zeros((count, 2, win), dtype=np.int64)
        for n, (site, ctx, tag, index, x_re, x_im, tid, mode, required) in \
                enumerate(self.post):
            keys[n] = (site, ctx, tag, index, required)
            windows[n, 0] = x_re
            windows[n, 1] = x_im
        templates = np.array([np.stack(t) for t in self.templates]) \
            if self.templates else np.zeros((0, 2, 1, win), dtype=np.int64)
        np.savez(os.path.join(out, "postcheck.npz"), keys=keys,
                 windows=windows,
                 template_ids=np.array([p[6] for p in self.post], np.int64),
                 modes=np.array([p[7] for p in self.post], np.int64),
                 templates=templates)


# =============================================================================
# Shared pieces
# =============================================================================

SHAPES = (
    {"sigma": 1.6, "chirp": 0.08, "tilt": 0.25},
    {"sigma": 1.9, "chirp": -0.05, "tilt": 0.6},
    {"sigma": 1.4, "chirp": 0.12, "tilt": -0.3},
    {"sigma": 2.2, "chirp": 0.02, "tilt": 0.9},
)


def template_for(build, centre, shape):
    return sm.make_template(build, centre, **shape)


def pulse_centres(count, spacing_beats, first_beat=64, offset_beats=0):
    return [(first_beat + offset_beats + k * spacing_beats) * sm.LANES + 3
            for k in range(count)]


def limits_between(sc, windows, state_template, mode, span):
    """MAIN_MIN and SIDE_MAX that split the pulses of a context."""
    results = [sm.measure(c.x_re, c.x_im, *state_template, mode, span)
               for c in windows]
    rhos = sorted(r.rho for r in results if r.valid)
    sides = sorted(r.rho_side for r in results if r.valid)
    main_min = rhos[len(rhos) // 3] if rhos else 0
    side_max = sides[(2 * len(sides)) // 3] if sides else sm.RHO_ONE
    return main_min, side_max


def start_streams(sc, ports, gaps=0, suffix=""):
    for port in ports:
        sc.write(sm.reg_site(port, "CAP_CTRL"), 1)
    for port in ports:
        sc.cmd("SRC", port, "stream%d%s.txt" % (port, suffix), gaps)
    sc.cmd("WAIT", 8)
    for port in ports:
        sc.cmd("SRCCHK", port)


def global_setup(sc):
    sc.read(sm.reg_global("ID"), sm.ID_VALUE)
    sc.read(sm.reg_global("BUILD"), sc.build.build_register(), 0x7FFFFF)
    sc.write(sm.reg_global("CTRL"), 1)


# =============================================================================
# Tests
# =============================================================================

def test_one_port(sc, with_stats=False):
    """Port 0 end to end in both modes, with job records and interrupts."""
    build = sc.build
    spacing = 2400
    centres = pulse_centres(7, spacing)
    length = (centres[-1] // 8 + 400) * 8
    stream = sm.SampleStream(length)
    for centre in centres:
        sc.random_pulse(stream, centre, SHAPES[0])
    threshold = sc.threshold_for(SHAPES[0])
    holdoff, pre = 2 * build.win, build.win // 2
    windows = sc.detect(0, stream, threshold, holdoff, pre, centres)

    templates = [template_for(build, 30, SHAPES[0]),
                 template_for(build, 26, SHAPES[0]),
                 template_for(build, 40, SHAPES[1]),
                 template_for(build, 33, SHAPES[0])]
    modes = [sm.MODE_EXHAUSTIVE, sm.MODE_COARSE_FINE, sm.MODE_EXHAUSTIVE,
             sm.MODE_EXHAUSTIVE]
    spans = [3, 2, 5, 4]

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 40, 0, 0)
    global_setup(sc)
    sc.read(sm.reg_site(0, "IRQ_STATUS"), 0)
    sc.setup_site(0, threshold, holdoff, pre, dq_entries=8, cq_entries=16)
    for ctx in range(4):
        main_min, side_max = limits_between(sc, windows, templates[ctx],
                                            modes[ctx], spans[ctx])
        sc.setup_context(0, ctx, templates[ctx], modes[ctx], spans[ctx],
                         main_min, side_max, high=(ctx == 1))

    sc.note("jobs")
    sc.add_job(0, 0, 4)
    sc.add_job(0, 0, 3, rt=True)
    sc.add_job(0, 1, 7)
    sc.add_job(0, 2, 7, pulse_records=False)
    # One pulse above the real-time limit, where the seven windows allow it
    sc.add_job(0, 3, min(sm.rt_limit(build, sm.MODE_EXHAUSTIVE) + 1,
                         len(windows)), rt=True)
    sc.kick(0)
    sc.wait_accepted(0)

    sc.note("traffic")
    sc.stream_file(0, stream)
    start_streams(sc, [0])
    sc.cycles = length // 8 + 40000
    sc.cmd("WAITREC", sc.cycles)
    sc.resolve(0, windows)

    sc.note("final state")
    sc.check_capture(0, 7, 7)
    sc.read(sm.reg_site(0, "DQ_CONS"), 5)
    sc.check_idle([0])
    if with_stats:
        sc.check_stats(0)


def test_stats(sc):
    """Statistics registers from reset and after one_port traffic."""
    for site in range(sc.build.ports):
        for ctx in range(sc.build.ctx_per_site):
            sc.context(site, ctx)
    for site in range(sc.build.ports):
        sc.check_stats(site)
    sc.contexts.clear()
    test_one_port(sc, with_stats=True)


def templates_fit(build, owners):
    """Whether the templates of (context, base) pairs leave no cache set
    with more lines than ways, so that none is evicted once touched."""
    lines = build.tmpl_bytes // 64
    load = {}
    for owner, base in owners:
        for line in range(lines):
            index = sm.cache_set(base // 64 + line, owner, build.contexts)
            load[index] = load.get(index, 0) + 1
    return max(load.values()) <= sm.CACHE_WAYS


def test_four_ports(sc):
    """Every port at once with backpressure, gaps and ring wraps."""
    build = sc.build
    ports = list(range(build.ports))
    spacing = 3000
    count = 6
    real_time_jobs = {1: (3, sm.MODE_EXHAUSTIVE, 6),
                      2: (count, sm.MODE_COARSE_FINE, 1)}
    real_time_jobs = {site: job for site, job in real_time_jobs.items()
                      if site in ports}

    # Where the templates outgrow the cache, the pulses of other contexts
    # evict lines. The windows of each admitted real-time job then come
    # first, in one burst, and the first window of every other port comes
    # after the burst, so that only the background contexts of the job's
    # own site can run between its touch and its last pulse.
    owners = [(site, 0, bool(site & 1)) for site in ports] + \
        [(site, 1, False) for site in ports] + \
        [(site, 2, False) for site in real_time_jobs] + \
        ([(3, 3, False)] if 3 in ports else [])
    resident = templates_fit(build, [
        (site * build.ctx_per_site + ctx, sc.template_base(site, ctx, high))
        for site, ctx, high in owners])
    bursts = set() if resident else {
        site for site, (pulses, mode, _) in real_time_jobs.items()
        if sm.rt_admitted(build, pulses, mode)}
    burst_gap = 5 * (build.win // sm.LANES)
    lead = count * burst_gap if bursts else 0

    sc.note("setup")
    sc.cmd("MEMCFG", 20, 150, 25, 1)
    global_setup(sc)
    all_windows = {}
    real_time = []
    for site in ports:
        shape = SHAPES[site % len(SHAPES)]
        if site in bursts:
            centres = pulse_centres(count, burst_gap)
        else:
            centres = pulse_centres(count, spacing,
                                    offset_beats=750 * site + lead)
        length = (centres[-1] // 8 + 400) * 8
        stream = sm.SampleStream(length)
        for centre in centres:
            sc.random_pulse(stream, centre, shape, (12, 40))
        threshold = sc.threshold_for(shape)
        holdoff, pre = build.win + 16 * site, build.win // 2 - 4 * site
        windows = sc.detect(site, stream, threshold, holdoff, pre, centres)
        all_windows[site] = windows
        sc.stream_file(site, stream)
        sc.cycles = max(sc.cycles, length // 8 + 60000)

        # A burst site's completion ring holds all of its records, so that
        # no real-time pulse waits for room and the job's pulses run back
        # to back once its second window has committed
        sc.setup_site(site, threshold, holdoff, pre, dq_entries=4,
                      cq_entries=32 if site in bursts else 8)
        exh = template_for(build, 24 + 5 * site, shape)
        cf = template_for(build, 36 - 3 * site, shape)
        limits = limits_between(sc, windows, exh, sm.MODE_EXHAUSTIVE, 3)
        sc.setup_context(site, 0, exh, sm.MODE_EXHAUSTIVE, 3, *limits,
                         high=bool(site & 1))
        limits = limits_between(sc, windows, cf, sm.MODE_COARSE_FINE, 2)
        sc.setup_context(site, 1, cf, sm.MODE_COARSE_FINE, 2, *limits)
        sc.add_job(site, 0, count)
        sc.add_job(site, 1, count)
        if site in real_time_jobs:
            pulses, mode, span = real_time_jobs[site]
            template = cf if mode == sm.MODE_COARSE_FINE else exh
            sc.setup_context(site, 2, template, mode, span)
            real_time.append((site, 2, pulses))
        if site == 3:
            sc.setup_context(site, 3, exh, sm.MODE_EXHAUSTIVE, 4)
            sc.add_job(site, 3, count, pulse_records=False)
        sc.kick(site)
    for site in ports:
        sc.wait_accepted(site)

    # A touch that ended earlier may lose lines to the touches after it, so
    # the real-time jobs are accepted after every other touch has been
    # answered, which leaves their copies the youngest lines of their sets
    sc.note("every other template touched before the real-time jobs come")
    fill_wait_all(sc, [state for state in sc.contexts.values()
                       if state.jobs])
    for site, ctx, pulses in real_time:
        job = sc.add_job(site, ctx, pulses, rt=True)
        if site in bursts:
            sc.check_occupancy(job)
    for site in sorted({site for site, _, _ in real_time}):
        sc.kick(site)
        sc.wait_accepted(site)
    sc.note("real-time templates touched last")
    fill_wait_all(sc, [sc.context(site, ctx) for site, ctx, _ in real_time])
    # The templates of eight ports outgrow the cache, so fills set the pace
    sc.cycles += sc.work_cycles()

    sc.note("traffic")
    start_streams(sc, ports, gaps=20)
    sc.cmd("WAITREC", sc.cycles)
    for site in ports:
        sc.resolve(site, all_windows[site])

    sc.note("admitted real-time templates filled by their touch alone")
    for site, ctx, pulses in real_time:
        state = sc.context(site, ctx)
        if not sm.rt_admitted(build, pulses, state.mode):
            continue
        expected = resident_fills(build, site * build.ctx_per_site + ctx,
                                  state.base, pulses)
        sc.cmd("FILLEXP", "%x" % state.base,
               "%x" % (state.base + build.tmpl_bytes), len(expected),
               *["%x" % addr for addr in expected])

    sc.note("final state")
    for site in ports:
        sc.check_capture(site, count, count)
    sc.check_idle(ports)


def resident_fills(build, ctx, base, pulses):
    """Fills of a real-time context whose template stays resident: its
    acceptance touch, then pulses that hit."""
    cache = sm.WarmCache(build)
    cache.write_base(ctx, base)
    misses, outcome = cache.activate(ctx, rt=True)
    assert outcome == "warm"
    for _ in range(pulses):
        misses += cache.run(ctx, cache.dispatch(ctx))
    return misses


def touch_bound(build, queued, latency_max=40):
    """Cycles from acceptance to the end of the touch of the last of queued
    contexts of one site, each within TMPL_LINES x NUM_PORTS x (T_FILL + 8).

    T_FILL is the longest first-beat latency of the memory model, 16 cycles
    of beats and 12 to the install, which gives 68 at the default latency.
    """
    lines = build.tmpl_bytes // 64
    fill = latency_max + 16 + 12
    return queued * lines * build.ports * (fill + 8)


def fill_wait_all(sc, states, limit=None):
    """Every line of each context's template filled once, then time for
    the last installs. Contexts on one base each fill their own copy. The
    default limit allows each line a fill of its own at the longest memory
    latency."""
    lines = sc.build.tmpl_bytes // 64
    if limit is None:
        limit = len(states) * lines * 160
    copies = {}
    for state in states:
        copies[state.base] = copies.get(state.base, 0) + 1
    for base, count in copies.items():
        sc.cmd("FILLWAIT", "%x" % base, "%x" % (base + sc.build.tmpl_bytes),
               count * lines, limit)
    sc.cmd("WAIT", 400)
    sc.cycles += limit


def test_zero(sc):
    """All-zero windows and zero template phases give invalid results."""
    build = sc.build
    holdoff = 512
    pre = build.win // 2
    windows_total = 7
    stream = sm.SampleStream(windows_total * holdoff)
    for k in (2, 5):
        sc.add_pulse(stream, k * holdoff + 2, 30, SHAPES[0], frac=0.4,
                     rotation=1.0, before=pre, after=build.win - pre - 1)
    captures = sm.detect(stream, 0, holdoff, pre, build.win)
    windows = [c for c in captures if c.complete]
    assert len(windows) == windows_total

    normal = template_for(build, pre + 2, SHAPES[0])
    zero = (np.zeros_like(normal[0]), np.zeros_like(normal[1]))
    phase0_zero = (normal[0].copy(), normal[1].copy())
    phase0_zero[0][0] = 0
    phase0_zero[1][0] = 0
    even_zero = (normal[0].copy(), normal[1].copy())
    even_zero[0][::2] = 0
    even_zero[1][::2] = 0

    sc.note("setup")
    global_setup(sc)
    sc.setup_site(0, 0, holdoff, pre, cq_entries=16)
    sc.setup_context(0, 0, normal, sm.MODE_EXHAUSTIVE, 4, 0x4000)
    sc.setup_context(0, 1, zero, sm.MODE_EXHAUSTIVE, 4)
    sc.setup_context(0, 2, phase0_zero, sm.MODE_COARSE_FINE, 4)
    sc.setup_context(0, 3, even_zero, sm.MODE_EXHAUSTIVE, 4, 0x4000)
    for ctx in range(4):
        sc.add_job(0, ctx, windows_total - 1)
    sc.kick(0)
    sc.wait_accepted(0)

    sc.note("zero stream, triggered by a threshold of zero")
    sc.stream_file(0, stream)
    start_streams(sc, [0])
    sc.cycles = 60000
    sc.cmd("WAITREC", sc.cycles)
    sc.resolve(0, windows)
    sc.check_capture(0, windows_total, windows_total)
    sc.check_idle([0])

    invalid = [r for r in sc.expected if r[2][0] & 0xFF == 1 and
               not r[2][0] >> 24 & 1]
    assert len(invalid) >= 4 * 4 + 2, "zero test lost its invalid cases"


def tune_centre(sc, windows, shape, mode, target, strong):
    """Template centre that puts the chosen pulses' peak at the target lag."""
    build = sc.build
    for centre in np.arange(2.0, build.win - 2.0, 0.25):
        template = template_for(build, centre, shape)
        lags = [sm.measure(c.x_re, c.x_im, *template, mode).lag
                for c in windows]
        chosen = [lag for lag, s in zip(lags, strong) if s == (target > 0)]
        others = [lag for lag, s in zip(lags, strong) if s != (target > 0)]
        if all(lag == target for lag in chosen) and \
                all(lag != target for lag in others):
            return template
    raise AssertionError("no template centre gives lag %d" % target)


def test_edge(sc):
    """Peaks at lags -32 and +31 are flagged and fail."""
    build = sc.build
    assert build.ports >= 2, "the edge test needs two sites"
    count = 8
    spacing = 1600
    strong = [k % 2 == 0 for k in range(count)]
    cases = ((0, 6, sm.LAG_MIN), (1, build.win - 12, sm.LAG_MAX))
    sc.note("setup")
    global_setup(sc)
    all_windows = {}
    for site, pre, target in cases:
        centres = pulse_centres(count, spacing, offset_beats=800 * site)
        length = (centres[-1] // 8 + 400) * 8
        stream = sm.SampleStream(length)
        for centre, is_strong in zip(centres, strong):
            sc.add_pulse(stream, centre, 40 if is_strong else 14, SHAPES[0],
                         frac=0.3, rotation=0.5)
        threshold = sc.threshold_for(SHAPES[0])
        windows = sc.detect(site, stream, threshold, build.win, pre, centres)
        all_windows[site] = windows
        sc.stream_file(site, stream)
        sc.cycles = max(sc.cycles, length // 8 + 40000)
        sc.setup_site(site, threshold, build.win, pre)
        for ctx, mode in enumerate((sm.MODE_EXHAUSTIVE, sm.MODE_COARSE_FINE)):
            template = tune_centre(sc, windows, SHAPES[0], mode, target,
                                   strong)
            sc.setup_context(site, ctx, template, mode, 2, 0x1000,
                             sm.RHO_ONE)
            sc.add_job(site, ctx, count)
        sc.kick(site)
    for site, _, _ in cases:
        sc.wait_accepted(site)

    sc.note("traffic")
    start_streams(sc, [0, 1])
    sc.cmd("WAITREC", sc.cycles)
    for site, _, _ in cases:
        sc.resolve(site, all_windows[site])
        sc.check_capture(site, count, count)
    sc.check_idle([0, 1])

    edges = [r for r in sc.expected if r[2][0] & 0xFF == 1 and
             r[2][0] >> 25 & 1]
    assert len(edges) == 2 * count and \
        all(not r[2][0] >> 26 & 1 for r in edges)


def test_errors(sc):
    """Bad descriptors, poisoned fills and a watchdog stay in their site."""
    build = sc.build
    ports = list(range(build.ports))
    assert len(ports) >= 4, "the error test needs four sites"
    count = 3
    spacing = 2400
    sc.note("setup")
    sc.cmd("MEMCFG", 8, 60, 10, 1)
    global_setup(sc)
    all_windows = {}
    for site in ports:
        shape = SHAPES[site % len(SHAPES)]
        threshold = sc.threshold_for(shape)
        holdoff, pre = build.win, build.win // 2
        centres = pulse_centres(count, spacing, offset_beats=600 * site)
        length = (centres[-1] // 8 + 400) * 8
        stream = sm.SampleStream(length)
        if site != 2:
            for centre in centres:
                sc.random_pulse(stream, centre, shape)
            all_windows[site] = sc.detect(site, stream, threshold, holdoff,
                                          pre, centres)
            sc.stream_file(site, stream)
        sc.setup_site(site, threshold, holdoff, pre)
        if site != 1:
            template = template_for(build, 30, shape)
            sc.setup_context(site, 0, template, sm.MODE_EXHAUSTIVE, 4)
        sc.cycles = max(sc.cycles, length // 8 + 40000)

    sc.note("site 0: bad descriptors ahead of a good job")
    for job in (sc.add_job(0, build.ctx_per_site, 2),
                sc.add_job(0, 1, 0),
                sc.add_job(0, 0, 2, reserved=1 << 12)):
        assert job.bad
    sc.add_job(0, 0, count)
    sc.cmd("ERRALLOW", 0)

    sc.note("site 1: touch fills answered SLVERR and DECERR")
    template = template_for(build, 30, SHAPES[1])
    poisoned = []
    for ctx, resp in ((0, RESP_SLVERR), (2, RESP_DECERR)):
        base = TMPL_REGION + (build.ctx_per_site + ctx) * TMPL_STRIDE
        sc.cmd("MEMERR", "%x" % base, "%x" % (base + build.tmpl_bytes), resp)
        sc.setup_context(1, ctx, template, sm.MODE_EXHAUSTIVE, 4, base=base)
        job = sc.add_job(1, ctx, 2 if ctx == 0 else 1)
        job.status = sm.JOB_POISONED
        poisoned.append(job)
    sc.setup_context(1, 1, template, sm.MODE_EXHAUSTIVE, 4)
    sc.add_job(1, 1, count)
    sc.cmd("ERRALLOW", 1)

    sc.note("site 2: watchdog with no pulses")
    job = sc.add_job(2, 0, 4, watchdog=2, tag=0x7D000002)
    job.status = sm.JOB_TIMEOUT
    sc.cmd("ERRALLOW", 2)

    sc.note("site 3: untouched")
    sc.add_job(3, 0, count)

    for site in ports:
        sc.kick(site)

    # The watchdog counts from the end of the touch, so the last touch fill
    # marks the start of its window
    base = sc.context(2, 0).base
    sc.cmd("FILLWAIT", "%x" % base, "%x" % (base + build.tmpl_bytes),
           build.tmpl_bytes // 64, 40000)
    sc.cmd("TMARK", 0)
    for site in (0, 3):
        sc.wait_accepted(site)

    sc.note("the touches of site 1 poison their jobs before any window")
    for job in poisoned:
        sc.cmd("WAITTAG", "%x" % MASK32, "%x" % job.tag, 40000)
    sc.poll(sm.reg_ctx(1, 1, "CTX_STATUS"), 2, 0x6)
    for job in poisoned:
        sc.read(sm.reg_ctx(1, job.ctx, "CTX_STATUS"), 0, 0x6)

    sc.note("traffic")
    streaming = [s for s in ports if s != 2]
    start_streams(sc, streaming)
    sc.cmd("WAITREC", sc.cycles)
    for job in sc.jobs:
        if job.bad:
            sc.expect_bad(job)
    for site in streaming:
        sc.resolve(site, all_windows[site])
    sc.resolve(2, [])

    sc.note("final state")
    sc.note("expiry 2,048 warm cycles after the touch, record soon after")
    # The context turns warm once the last touch fill is installed, and
    # memory stalls can stretch its beats to twice their time
    last_fill = 60 + 2 * 16 + 12
    earliest = sm.watchdog_expiry(0, 2, [(0, 0)])
    latest = sm.watchdog_expiry(0, 2, [(0, last_fill)]) + 128
    sc.cmd("SPANFROM", "ffffffff", "7d000002", 0, earliest, latest, 0)
    causes = {0: sm.ERR_BAD_DESC, 1: sm.ERR_POISON, 2: sm.ERR_TIMEOUT, 3: 0}
    for site in ports:
        sc.read(sm.reg_site(site, "ERR_CAUSE"), causes.get(site, 0))
    sc.read(sm.reg_global("FAULT"), 0x7, (1 << build.ports) - 1)
    sc.read(sm.reg_site(0, "DQ_CONS"), 4)
    sc.check_capture(3, count, count)
    sc.check_idle(ports, error_sites=(0, 1, 2))


def test_reset(sc):
    """Global reset in mid-traffic, then an access in its first cycle."""
    build = sc.build
    ports = list(range(min(2, build.ports)))
    spacing = 2400
    sc.note("traffic before the reset")
    sc.cmd("MEMCFG", 10, 80, 20, 1)
    global_setup(sc)
    for site in ports:
        shape = SHAPES[site]
        threshold = sc.threshold_for(shape)
        centres = pulse_centres(8, spacing, offset_beats=1200 * site)
        stream = sm.SampleStream((centres[-1] // 8 + 400) * 8)
        for centre in centres:
            sc.random_pulse(stream, centre, shape)
        windows = sc.detect(site, stream, threshold, build.win,
                            build.win // 2, centres)
        sc.stream_file(site, stream, "_a")
        sc.setup_site(site, threshold, build.win, build.win // 2)
        sc.setup_context(site, 0, template_for(build, 30, shape))
        job = sc.add_job(site, 0, 8)
        job.optional()
        sc.kick(site)
        sc.wait_accepted(site)
        sc.resolve(site, windows)
    start_streams(sc, ports, suffix="_a")
    sc.cmd("WAITCOUNT", 3)
    sc.cmd("WAIT", 37)
    sc.cmd("RESET", 16)

    sc.note("first cycle after the reset: a beat, a write and a read")
    sc.contexts.clear()
    shape = SHAPES[2]
    threshold = sc.threshold_for(shape)
    centres = [4] + pulse_centres(4, spacing, first_beat=1000)
    stream = sm.SampleStream((centres[-1] // 8 + 400) * 8)
    for centre in centres:
        sc.random_pulse(stream, centre, shape, (30, 36))
    windows = sc.detect(0, stream, threshold, build.win, build.win // 2,
                        None)
    assert [c.timestamp <= 8 for c in windows][0]
    sc.stream_file(0, stream, "_b")
    sc.cmd("SRC", 0, "stream0_b.txt", 0)
    sc.cmd("FIRST", "%x" % sm.reg_site(0, "CAP_THRESHOLD"), "%x" % threshold,
           "%x" % sm.reg_global("ID"), "%x" % sm.ID_VALUE)

    sc.note("setup again on fresh rings, capture left at its reset values")
    sc.read(sm.reg_site(0, "CAP_HOLDOFF"), build.win)
    sc.read(sm.reg_site(0, "CAP_PRE"), build.win // 2)
    sc.read(sm.reg_site(0, "CAP_TRIGGERS"), 0)
    sc.write(sm.reg_global("CTRL"), 1)
    sc.setup_site(0, ring_offset=0x8000)
    sc.setup_context(0, 0, template_for(build, 30, shape), span=3,
                     high=True)
    sc.add_job(0, 0, len(windows))
    sc.kick(0)
    sc.wait_accepted(0)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    sc.cmd("WAIT", 8)
    sc.cmd("SRCCHK", 0)
    sc.cycles = stream.length // 8 + 40000
    sc.cmd("WAITREC", sc.cycles)
    sc.resolve(0, windows)
    sc.check_capture(0, len(windows), len(windows))
    sc.check_idle([0])


def test_throughput(sc):
    """Warm-cache utilization and the target rate with no dropped window."""
    build = sc.build
    ports = list(range(build.ports))
    warm, target, burst = 2, 40, 40
    target_spacing = 2400
    burst_spacing = 1800
    sc.note("setup")
    sc.cmd("MEMCFG", 30, 90, 0, 1)
    global_setup(sc)
    all_windows = {}
    for site in ports:
        shape = SHAPES[site % len(SHAPES)]
        threshold = sc.threshold_for(shape)
        offset = 600 * site
        centres = pulse_centres(warm + target, target_spacing,
                                offset_beats=offset)
        burst_start = 64 + (warm + target + 2) * target_spacing
        centres += pulse_centres(burst, burst_spacing, first_beat=burst_start,
                                 offset_beats=burst_spacing // 4 * site)
        stream = sm.SampleStream((centres[-1] // 8 + 400) * 8)
        for centre in centres:
            sc.random_pulse(stream, centre, shape, (25, 35))
        windows = sc.detect(site, stream, sc.threshold_for(shape), build.win,
                            build.win // 2, centres)
        all_windows[site] = windows
        sc.stream_file(site, stream)
        sc.cycles = max(sc.cycles, stream.length // 8 + 20000)

        sc.setup_site(site, threshold, build.win, build.win // 2,
                      dq_entries=4, cq_entries=64)
        sc.setup_context(site, 0, template_for(build, 30, shape))
        sc.add_job(site, 0, warm, tag=0x70000000 | site)
        sc.add_job(site, 0, target, tag=0x71000000 | site)
        sc.add_job(site, 0, burst, tag=0x72000000 | site)
        sc.kick(site)
    for site in ports:
        sc.wait_accepted(site)

    sc.note("continuous streams, no gaps")
    start_streams(sc, ports)
    sc.cmd("WAITREC", sc.cycles)
    for site in ports:
        sc.resolve(site, all_windows[site])

    sc.note("measurements")
    sc.cmd("DEADLINE", "ff000000", "71000000", 0,
           (target - 1) * target_spacing + 2 * target_spacing)
    sc.cmd("UTIL", "ff000000", "72000000", 850)
    for site in ports:
        total = warm + target + burst
        sc.check_capture(site, total, total)
        sc.read(sm.reg_ctx(site, 0, "CTX_OVERRUN"), 0)
    sc.check_idle(ports)


def test_accuracy(sc, total=2000):
    """Random pulses at 10 to 40 dB against the float64 model."""
    build = sc.build
    ports = list(range(build.ports))
    per_port = -(-total // len(ports))
    spacing = max(int(len(ports) * build.w_exh / 0.8533 / 8) * 8, 96)
    sc.note("setup")
    sc.cmd("MEMCFG", 10, 60, 5, 1)
    global_setup(sc)
    all_windows = {}
    for site in ports:
        shape = SHAPES[site % len(SHAPES)]
        threshold = sc.threshold_for(shape)
        pre = build.win // 2 - 2 * (site % 4)
        centres = pulse_centres(per_port, spacing,
                                offset_beats=(spacing // len(ports)) * site)
        stream = sm.SampleStream((centres[-1] // 8 + 400) * 8)
        for centre in centres:
            sc.random_pulse(stream, centre, shape, (10, 40))
        all_windows[site] = sc.detect(site, stream, threshold, build.win,
                                      pre, centres)
        sc.stream_file(site, stream)
        sc.cycles = max(sc.cycles, stream.length // 8 + 40000)
        centre = (18, 30, 38, 46)[site % 4] * build.win / 64
        sc.setup_site(site, threshold, build.win, pre, dq_entries=4,
                      cq_entries=64)
        sc.setup_context(site, 0, template_for(build, centre, shape),
                         sm.MODE_EXHAUSTIVE, 3, 0x6000, 0x4000)
        sc.add_job(site, 0, per_port)
        sc.kick(site)
    for site in ports:
        sc.wait_accepted(site)

    sc.note("traffic")
    start_streams(sc, ports)
    sc.cmd("WAITREC", sc.cycles)
    for site in ports:
        sc.resolve(site, all_windows[site])
    sc.check_idle(ports)


def test_registers(sc):
    """Reset values, field widths and the access rules of the registers."""
    build = sc.build
    ports = build.ports
    per_site = build.ctx_per_site
    global_setup(sc)

    sc.note("global window reset values")
    sc.read(sm.reg_global("FAULT"), 0)
    sc.read(sm.reg_global("SEG_FREE"), sm.NUM_SEGMENTS)
    sc.read(sm.reg_global("CYCLE_HI"), 0)
    for site in range(ports):
        sc.read(sm.reg_global("WEIGHT", site), min(255, 256 // ports))
        sc.read(sm.reg_global("RESERVE", site), 256 // (4 * ports))
        sc.read(sm.reg_global("QUOTA", site), 256 // ports)
        sc.read(sm.reg_global("SEG_USED", site), 0)

    sc.note("site and context reset values")
    site_resets = {
        "SITE_CTRL": 0, "SITE_STATUS": 0, "IRQ_STATUS": 0, "IRQ_ENABLE": 0,
        "ERR_CAUSE": 0, "DQ_BASE_LO": 0, "DQ_BASE_HI": 0, "DQ_SIZE": 0,
        "DQ_PROD": 0, "DQ_CONS": 0, "CQ_BASE_LO": 0, "CQ_BASE_HI": 0,
        "CQ_SIZE": 0, "CQ_PROD": 0, "CQ_CONS": 0, "CAP_CTRL": 0,
        "CAP_THRESHOLD": 0x7FFFFFF, "CAP_HOLDOFF": build.win,
        "CAP_PRE": build.win // 2, "CAP_TRIGGERS": 0, "CAP_DROP_NOSEG": 0,
        "CAP_DROP_DRAIN": 0, "CAP_COMMITTED": 0,
    }
    ctx_resets = {
        "TMPL_BASE_LO": 0, "TMPL_BASE_HI": 0, "CTX_CFG": 0, "MAIN_MIN": 0,
        "SIDE_MAX": sm.RHO_ONE, "CTX_STATUS": 0, "CTX_OVERRUN": 0,
    }
    for site in range(ports):
        for name, value in site_resets.items():
            sc.read(sm.reg_site(site, name), value)
        for ctx in range(per_site):
            for name, value in ctx_resets.items():
                sc.read(sm.reg_ctx(site, ctx, name), value)

    sc.note("read-write fields")
    fields = [
        (sm.reg_global("WEIGHT", ports - 1), 0xFF),
        (sm.reg_global("RESERVE", 0), 0x1FF),
        (sm.reg_global("QUOTA", ports - 1), 0x1FF),
        (sm.reg_site(0, "IRQ_ENABLE"), 0x3),
        (sm.reg_site(ports - 1, "DQ_BASE_LO"), 0xFFFFFFE0),
        (sm.reg_site(0, "DQ_BASE_HI"), 0xFF),
        (sm.reg_site(0, "DQ_SIZE"), 0xFFFF),
        (sm.reg_site(0, "CQ_BASE_LO"), 0xFFFFFFE0),
        (sm.reg_site(0, "CQ_SIZE"), 0xFFFF),
        (sm.reg_site(0, "CAP_THRESHOLD"), 0x7FFFFFF),
        (sm.reg_site(0, "CAP_HOLDOFF"), 0xFFFF),
        (sm.reg_site(0, "CAP_PRE"), 0x7F),
        (sm.reg_ctx(0, per_site - 1, "CTX_CFG"), 0x1F01),
        (sm.reg_ctx(0, 0, "MAIN_MIN"), 0xFFFF),
        (sm.reg_ctx(ports - 1, 0, "SIDE_MAX"), 0xFFFF),
    ]
    for addr, mask in fields:
        for value in (0xFFFFFFFF, 0xA5A5A5A5, 0):
            sc.write(addr, value)
            sc.read(addr, value & mask, mask)

    sc.note("responses that change nothing")
    weight = sm.reg_global("WEIGHT", 0)
    sc.write(weight, 0x21)
    sc.cmd("WS", "%x" % weight, "55", "3", RESP_SLVERR)
    sc.read(weight, 0x21)
    sc.write(sm.reg_global("ID"), 0)
    sc.read(sm.reg_global("ID"), sm.ID_VALUE)
    sc.write(sm.reg_site(0, "CQ_PROD"), 5)
    sc.read(sm.reg_site(0, "CQ_PROD"), 0)
    for addr in (0x0F0, sm.reg_site(0, "SITE_CTRL") + 0x0FC,
                 sm.reg_ctx(0, per_site, "CTX_CFG"),
                 0x1000 * (ports + 1)):
        sc.cmd("RR", "%x" % addr, RESP_SLVERR)
        sc.write(addr, 1, RESP_SLVERR)

    sc.note("template base halves and generation")
    ctx_hi = sm.reg_ctx(0, 1, "TMPL_BASE_HI")
    ctx_lo = sm.reg_ctx(0, 1, "TMPL_BASE_LO")
    sc.write(ctx_hi, 0x12)
    sc.write(ctx_lo, 0x00345640)
    sc.poll(sm.reg_ctx(0, 1, "CTX_STATUS"), 0x100, 0xFF01)
    sc.read(ctx_hi, 0x12)
    sc.read(ctx_lo, 0x00345640, 0xFFFFFFC0)
    sc.cycles = 50000


def test_site_reset(sc):
    """A site reset in mid-traffic leaves the other sites untouched."""
    build = sc.build
    assert build.ports >= 3, "the site reset test needs three sites"
    victim = 1
    others = [0, 2]
    sc.note("setup")
    sc.cmd("MEMCFG", 10, 80, 10, 1)
    global_setup(sc)
    windows = {}
    for site in others:
        shape = SHAPES[site]
        threshold = sc.threshold_for(shape)
        centres = pulse_centres(12, 2400, offset_beats=800 * site)
        stream = sm.SampleStream((centres[-1] // 8 + 400) * 8)
        for centre in centres:
            sc.random_pulse(stream, centre, shape)
        windows[site] = sc.detect(site, stream, threshold, build.win,
                                  build.win // 2, centres)
        sc.stream_file(site, stream)
        sc.cycles = max(sc.cycles, stream.length // 8 + 40000)
        sc.setup_site(site, threshold, build.win, build.win // 2)
        sc.setup_context(site, 0, template_for(build, 30, shape))
        sc.add_job(site, 0, 12)
        sc.kick(site)

    # Dense pulses on the victim so that its work queues up
    shape = SHAPES[1]
    threshold = sc.threshold_for(shape)
    before = pulse_centres(8, 500, first_beat=400)
    after = pulse_centres(3, 2400, first_beat=before[-1] // 8 + 8000)
    stream = sm.SampleStream((after[-1] // 8 + 400) * 8)
    for centre in before + after:
        sc.random_pulse(stream, centre, shape)
    captures = sc.detect(victim, stream, threshold, build.win,
                         build.win // 2, before + after)
    split = before[-1] // 8 + 1000
    sc.stream_file(victim, stream, "_a", end_beat=split)
    sc.stream_file(victim, stream, "_b", first_beat=split)
    sc.setup_site(victim, threshold, build.win, build.win // 2)
    for ctx in (0, 1):
        sc.setup_context(victim, ctx, template_for(build, 30 + 4 * ctx,
                                                   shape))
        sc.add_job(victim, ctx, len(before)).optional(FORBIDDEN)
    sc.kick(victim)
    for site in others + [victim]:
        sc.wait_accepted(site)
    sc.resolve(victim, captures[:len(before)])

    sc.note("traffic, then the victim's reset while its pulses queue")
    start_streams(sc, others)
    sc.write(sm.reg_site(victim, "CAP_CTRL"), 1)
    sc.cmd("SRC", victim, "stream%d_a.txt" % victim, 0)
    sc.cmd("SRCWAIT", victim)
    sc.cmd("WAIT", 300)
    sc.cmd("SITERESET", victim, 100000)

    sc.note("registers back at reset values, statistics cleared")
    sc.write(sm.reg_site(victim, "CAP_HOLDOFF"), build.win)
    sc.read(sm.reg_site(victim, "CAP_HOLDOFF"), build.win)
    sc.read(sm.reg_site(victim, "CAP_THRESHOLD"), 0x7FFFFFF)
    sc.read(sm.reg_site(victim, "DQ_BASE_LO"), 0)
    sc.read(sm.reg_site(victim, "CQ_SIZE"), 0)
    sc.read(sm.reg_site(victim, "ERR_CAUSE"), 0)
    sc.read(sm.reg_site(victim, "CAP_TRIGGERS"), 0)
    sc.read(sm.reg_ctx(victim, 0, "CTX_CFG"), 0)
    sc.read(sm.reg_ctx(victim, 1, "SIDE_MAX"), sm.RHO_ONE)
    sc.read(sm.reg_ctx(victim, 0, "CTX_STATUS"), 0)
    sc.read(sm.reg_stat(victim, 0, "STAT_PULSES"), 0)
    sc.read(sm.reg_stat(victim, 1, "STAT_RHO_MIN"), 0xFFFF, 0xFFFF)
    sc.read(sm.reg_global("SEG_USED", victim), 0)

    sc.note("the victim runs again on fresh rings")
    for key in [k for k in sc.contexts if k[0] == victim]:
        del sc.contexts[key]
    sc.setup_site(victim, threshold, build.win, build.win // 2,
                  ring_offset=0x8000)
    sc.setup_context(victim, 0, template_for(build, 30, shape), high=True)
    sc.add_job(victim, 0, len(after))
    sc.kick(victim)
    sc.wait_accepted(victim)
    sc.write(sm.reg_site(victim, "CAP_CTRL"), 1)
    sc.cmd("SRC", victim, "stream%d_b.txt" % victim, 0)
    sc.cmd("WAIT", 8)
    sc.cmd("SRCCHK", victim)
    sc.cycles = max(sc.cycles, stream.length // 8 + 40000)
    sc.cmd("WAITREC", sc.cycles)
    for site in others:
        sc.resolve(site, windows[site])
    # The site reset restarts the sequence numbers of its port
    renumbered = captures[len(before):]
    for seq, capture in enumerate(renumbered):
        capture.seq = seq
    sc.resolve(victim, renumbered)
    sc.check_capture(victim, len(after), len(after))
    sc.check_idle(others + [victim])
    for site in others:
        sc.check_capture(site, 12, 12)


TESTS = {
    "one_port": test_one_port,
    "stats": test_stats,
    "four_ports": test_four_ports,
    "zero": test_zero,
    "edge": test_edge,
    "errors": test_errors,
    "reset": test_reset,
    "throughput": test_throughput,
    "accuracy": test_accuracy,
    "registers": test_registers,
    "site_reset": test_site_reset,
}


# The 2,000 pulses of a build can also run as parts in parallel, eight of 250
# unless --parts gives another count
ACCURACY_PULSES = 2000
MAX_PARTS = 32
for _part in range(1, MAX_PARTS + 1):
    TESTS["accuracy%d" % _part] = lambda sc: test_accuracy(sc, 250)


def load_test_modules():
    """Add the tests of every tests_*.py module beside this file."""
    sys.modules.setdefault("gen_top", sys.modules[__name__])
    here = os.path.dirname(os.path.abspath(__file__))
    sys.path.insert(0, here)
    for path in sorted(glob.glob(os.path.join(here, "tests_*.py"))):
        name = os.path.splitext(os.path.basename(path))[0]
        TESTS.update(importlib.import_module(name).TESTS)


def main():
    load_test_modules()
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--build", default="default",
                        help="build name or file list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pulses", type=int, default=None,
                        help="pulse count of the accuracy test")
    parser.add_argument("--parts", type=int, default=8,
                        help="parts that share the accuracy pulses")
    args = parser.parse_args()
    part = re.fullmatch(r"accuracy(\d+)", args.test)
    if part and not 1 <= int(part.group(1)) <= args.parts <= MAX_PARTS:
        parser.error("%s is not one of %d parts" % (args.test, args.parts))

    if os.path.isfile(args.build):
        build = sm.Build.from_filelist(args.build)
    else:
        build = sm.Build.named(args.build)
    seed = args.seed * 1000 + zlib.crc32(args.test.encode()) % 1000
    scenario = Scenario(build, args.test, seed)
    if args.test == "accuracy" and args.pulses:
        test_accuracy(scenario, args.pulses)
    elif part:
        test_accuracy(scenario, -(-ACCURACY_PULSES // args.parts))
    else:
        TESTS[args.test](scenario)
    scenario.write_files(args.out)
    print("gen_top %s: %d expected records, about %d cycles" % (
        args.test, len(scenario.expected), scenario.cycles))
    return 0


if __name__ == "__main__":
    sys.exit(main())
