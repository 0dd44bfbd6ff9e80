# =============================================================================
# tests_corner.py : cache, swap, admission and capture corner cases
# =============================================================================

import types

import numpy as np

import gen_top as g
import saw_model as sm

LINE_BYTES = 64
CORNER_REGION = 0x00_6000_0000
SET_SPAN = 128 * LINE_BYTES
ALTERNATE = 3
SLOW_FILL = 300


# =============================================================================
# Helpers
# =============================================================================

def template_lines(sc, base):
    return [base + LINE_BYTES * k for k in range(sc.build.tmpl_bytes //
                                                 LINE_BYTES)]


def global_ctx(sc, site, ctx):
    return site * sc.build.ctx_per_site + ctx


def trace_of(sc, site, ctx, base):
    """Line accesses of one pass over a template, in phase order."""
    return sm.template_trace(global_ctx(sc, site, ctx), base,
                             sc.build.tmpl_bytes)


def new_cache(sc):
    return sm.SelfishLru(contexts=sc.build.contexts)


def misses(sc, trace, low, high, cache=None):
    """Byte addresses in low to high that miss, in order, under the model."""
    cache = cache or new_cache(sc)
    return [line * LINE_BYTES for _, line in cache.fills(trace)
            if low <= line * LINE_BYTES < high]


def same_sets(sc, site, ctx, other, start):
    """First base from start, in 4 KiB steps, whose copy for the context
    takes exactly the sets of another context's copy of its template."""
    cache = new_cache(sc)
    wanted = {cache.set_of(c, line) for c, line in trace_of(sc, *other)}
    base = start
    while {cache.set_of(c, line) for c, line in
           trace_of(sc, site, ctx, base)} != wanted:
        base += 0x1000
        assert base < start + 2 * SET_SPAN, "no base shares the sets"
    return base


def expect_fills(sc, base, addrs, size=None):
    size = size or sc.build.tmpl_bytes
    sc.cmd("FILLEXP", "%x" % base, "%x" % (base + size), len(addrs),
           *["%x" % a for a in addrs])


def fill_wait(sc, base, count, limit=40000):
    sc.cmd("FILLWAIT", "%x" % base, "%x" % (base + sc.build.tmpl_bytes),
           count, limit)


def add_template(sc, base, template, memory=True):
    """Template id for the float64 check, and its image in host memory."""
    if memory:
        sc.put_template(base, template)
    sc.templates.append(template)
    return len(sc.templates) - 1


def extra_memory(sc, name, base, template):
    """A second memory image, loaded by the testbench in mid-run."""
    if not hasattr(sc, "extra_files"):
        sc.extra_files = {}
        original = sc.write_files

        def write_files(self, out):
            original(out)
            for file_name, text in self.extra_files.items():
                with open("%s/%s" % (out, file_name), "w") as handle:
                    handle.write(text)
        sc.write_files = types.MethodType(write_files, sc)
    beats = {}
    for index, word in enumerate(sm.template_words(*template)):
        addr = base + 4 * index
        beat = addr & ~0xF
        beats[beat] = beats.get(beat, 0) | (word << ((addr & 0xC) * 8))
    sc.extra_files[name] = "".join("%x %032x\n" % (a, beats[a])
                                   for a in sorted(beats))


def phase0_only(template):
    re_part, im_part = template[0].copy(), template[1].copy()
    re_part[1:] = 0
    im_part[1:] = 0
    return re_part, im_part


def stream_for(sc, site, centres, shape, snr=(25, 35)):
    build = sc.build
    stream = sm.SampleStream((centres[-1] // 8 + 400) * 8)
    for centre in centres:
        sc.random_pulse(stream, centre, shape, snr)
    threshold = sc.threshold_for(shape)
    windows = sc.detect(site, stream, threshold, build.win, build.win // 2,
                        centres)
    return stream, windows, threshold


def parts(sc, port, stream, splits):
    """Stream files cut at the given beats, named _0, _1 and so on."""
    edges = [0] + list(splits) + [stream.length // sm.LANES]
    return [sc.stream_file(port, stream, "_%d" % n, first_beat=a, end_beat=b)
            for n, (a, b) in enumerate(zip(edges, edges[1:]))]


def play(sc, port, name):
    """Start a stream part once the previous one has been sent whole."""
    sc.cmd("SRCWAIT", port)
    sc.cmd("SRC", port, name, 0)


class Expectation:
    """One context's measurement settings as latched by a job."""

    def __init__(self, mode=sm.MODE_EXHAUSTIVE, span=4, main_min=0,
                 side_max=sm.RHO_ONE):
        self.mode = mode
        self.span = span
        self.main_min = main_min
        self.side_max = side_max


def expect_job(sc, job, windows, choices, latched, rt=False,
               rt_overrun=False, skipped=False, overruns=0, seqs=None,
               any_overrun=False):
    """Pulse and job records, each pulse from one of its (template, id, gen).

    The first choice of a pulse is the expected record and the others are
    alternatives that the testbench picks by the GEN field.
    """
    counts = [0, 0, 0, 0]
    for index, capture in enumerate(windows):
        outcomes = []
        for choice, (template, template_id, gen) in \
                enumerate(choices[index]):
            result = sm.measure(capture.x_re, capture.x_im, *template,
                                latched.mode, latched.span, latched.main_min,
                                latched.side_max)
            outcomes.append((result.valid, result.passed))
            if not job.pulse_records:
                continue
            seq = capture.seq if seqs is None else seqs[index]
            words = sm.encode_pulse_record(job.ctx, gen, result, job.tag,
                                           capture.timestamp, index, seq)
            required = g.REQUIRED if choice == 0 else ALTERNATE
            sc.expect(job.site, words, [g.MASK32] * 7 + [0x7FFFFFFF],
                      required)
            sc.post.append((job.site, job.ctx, job.tag, index, capture.x_re,
                            capture.x_im, template_id, latched.mode, 1))
        assert len(set(outcomes)) == 1, \
            "pulse %d counts depend on the template" % index
        valid, passed = outcomes[0]
        counts[0] += 1
        counts[1] += int(passed)
        counts[2] += int(valid and not passed)
        counts[3] += int(not valid)
    words = sm.encode_job_record(job.ctx, job.tag, sm.JOB_OK,
                                 rt_overrun=rt_overrun, skipped=skipped,
                                 rt=rt, done=counts[0], passed=counts[1],
                                 failed=counts[2], invalid=counts[3],
                                 overruns=overruns)
    masks = [g.MASK32] * 4 + [0, 0, g.MASK32, 0x7FFFFFFF]
    if any_overrun:
        masks[0] &= ~(1 << 24)
    sc.expect(job.site, words, masks, g.REQUIRED)
    return counts


def configure(sc, site, ctx, base, mode=sm.MODE_EXHAUSTIVE, span=4,
              main_min=0, side_max=sm.RHO_ONE):
    """Context registers and a first template base, GEN 1 after it."""
    sc.write(sm.reg_ctx(site, ctx, "CTX_CFG"), mode | (span << 8))
    sc.write(sm.reg_ctx(site, ctx, "MAIN_MIN"), main_min)
    sc.write(sm.reg_ctx(site, ctx, "SIDE_MAX"), side_max)
    swap(sc, site, ctx, base, 1)
    return Expectation(mode, span, main_min, side_max)


def swap(sc, site, ctx, base, gen, wait=True):
    sc.write(sm.reg_ctx(site, ctx, "TMPL_BASE_HI"), base >> 32)
    sc.write(sm.reg_ctx(site, ctx, "TMPL_BASE_LO"), base & 0xFFFFFFC0)
    if wait:
        swap_done(sc, site, ctx, gen)


def swap_done(sc, site, ctx, gen, limit=60000):
    sc.poll(sm.reg_ctx(site, ctx, "CTX_STATUS"), gen << 8, 0xFF01, limit)


def job_idle(sc, site, ctx, limit=60000):
    sc.poll(sm.reg_ctx(site, ctx, "CTX_STATUS"), 0, 0x6, limit)


def job_active(sc, site, ctx, limit=20000):
    sc.poll(sm.reg_ctx(site, ctx, "CTX_STATUS"), 2, 0x2, limit)


def site_setup(sc, site, threshold, cq_entries=16):
    sc.setup_site(site, threshold, sc.build.win, sc.build.win // 2,
                  dq_entries=8, cq_entries=cq_entries)


def latency_limit(sc, pulses, mode, others=0):
    return sm.latency_bound(sc.build, pulses, mode, others)


def own_work(sc, pulses, mode):
    """MAC cycles of the pulses, with the turnaround that may be shorter."""
    work = sc.build.w_pulse(mode)
    if mode == sm.MODE_COARSE_FINE:
        work -= sm.T_CF
    return pulses * work


# =============================================================================
# Preemption in the middle of a fill
# =============================================================================

FILLER_CONTEXTS = ((1, 0), (1, 1), (1, 2), (1, 3), (2, 0), (2, 1), (2, 2),
                   (2, 3))
FILLER_REGION = CORNER_REGION + 8 * SET_SPAN


class Fillers:
    """Eight contexts of other sites, by default all of sites 1 and 2, on
    templates in the sets of one copy.

    Once the copy is the oldest line of each of its sets, their touches take
    the remaining ways and then evict it, so its context stays warm and its
    next pulse misses on every line.
    """

    def __init__(self, sc, victim, contexts=FILLER_CONTEXTS):
        build = sc.build
        self.contexts = contexts
        self.sites = sorted({site for site, _ in contexts})
        self.bases = [same_sets(sc, site, ctx, victim,
                                FILLER_REGION + SET_SPAN * k)
                      for k, (site, ctx) in enumerate(self.contexts)]
        self.streams = {}
        for site in self.sites:
            self.streams[site] = stream_for(
                sc, site, g.pulse_centres(1, 30, first_beat=40),
                g.SHAPES[site])
            sc.stream_file(site, self.streams[site][0])
        self.templates = [g.template_for(build, 26 + 2 * k,
                                         g.SHAPES[site])
                          for k, (site, _) in enumerate(self.contexts)]
        self.ids = [add_template(sc, base, template)
                    for base, template in zip(self.bases, self.templates)]
        self.cfgs = []
        self.jobs = []

    def setup(self, sc, ring_offset=0):
        for site in self.sites:
            sc.setup_site(site, self.streams[site][2], sc.build.win,
                          sc.build.win // 2, dq_entries=8, cq_entries=16,
                          ring_offset=ring_offset)
        self.cfgs = [configure(sc, site, ctx, base, span=3)
                     for (site, ctx), base in zip(self.contexts, self.bases)]

    def evict(self, sc):
        """Touch, then run, one pulse of each filler."""
        self.jobs = [sc.add_job(site, ctx, 1) for site, ctx in self.contexts]
        for site in self.sites:
            sc.kick(site)
        for site, ctx in self.contexts:
            job_active(sc, site, ctx)
        for base in self.bases:
            fill_wait(sc, base, sc.build.tmpl_bytes // LINE_BYTES)
        sc.cmd("WAIT", 400)
        g.start_streams(sc, self.sites)
        for site, ctx in self.contexts:
            job_idle(sc, site, ctx)

    def traces(self, sc):
        """Touches, then pulses, in the order the model replays them."""
        passes = [trace_of(sc, site, ctx, base)
                  for (site, ctx), base in zip(self.contexts, self.bases)]
        return sum(passes, []) + sum(passes, [])

    def expect(self, sc):
        for job, template, tid, cfg in zip(self.jobs, self.templates,
                                           self.ids, self.cfgs):
            expect_job(sc, job, self.streams[job.site][1],
                       [[(template, tid, 1)]], cfg)


def touched(sc, base, limit=40000):
    """All lines of a template filled, then time for the last installs."""
    fill_wait(sc, base, sc.build.tmpl_bytes // LINE_BYTES, limit)
    sc.cmd("WAIT", 400)


def evicted(sc, cache, site, ctx, base):
    assert all(cache.lookup(global_ctx(sc, site, ctx), line) is None
               for _, line in trace_of(sc, site, ctx, base)), \
        "the model kept a line of the preempted context"


def mid_fill(sc, mark, base, tag):
    """A refill of the preempted copy, after the touch that made it warm,
    outstanding over the 32 cycles after the real-time job is ready, in
    which the preemption or abandon lands."""
    sc.cmd("MIDFILL", mark, "%x" % base, "%x" % (base + sc.build.tmpl_bytes),
           sc.build.tmpl_bytes // LINE_BYTES, "%x" % tag, 32)


def test_preempt_fill(sc):
    """A background pulse waiting on slow fills meets a real-time job.

    The background context is warm when its window comes, and its lines have
    been evicted by eight contexts of other sites, so its pulse refills every
    line on slow fills while the real-time job arrives.
    """
    build = sc.build
    shape = g.SHAPES[0]
    base_bg = CORNER_REGION
    base_rt = CORNER_REGION + SET_SPAN
    centres = g.pulse_centres(1, 100, first_beat=40) + \
        g.pulse_centres(1, 100, first_beat=400 + 40) + \
        g.pulse_centres(1, 100, first_beat=800 + 40)
    stream, windows, threshold = stream_for(sc, 0, centres, shape)
    names = parts(sc, 0, stream, (400, 800))
    bg_template = g.template_for(build, 30, shape)
    rt_template = g.template_for(build, 34, shape)
    bg_id = add_template(sc, base_bg, bg_template)
    rt_id = add_template(sc, base_rt, rt_template)
    fillers = Fillers(sc, (0, 0, base_bg))

    sc.note("setup, site 0 alone with a large weight")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    sc.write(sm.reg_global("WEIGHT", 0), 255)
    site_setup(sc, 0, threshold)
    bg = configure(sc, 0, 0, base_bg, span=3)
    rt = configure(sc, 0, 1, base_rt, span=4)
    fillers.setup(sc)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)

    sc.note("real-time template touched and used once")
    warm = sc.add_job(0, 1, 1, tag=0x61000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    play(sc, 0, names[0])
    job_idle(sc, 0, 1)

    sc.note("background context touched, then its lines evicted")
    sc.cmd("ARMARK", 0)
    job_bg = sc.add_job(0, 0, 1, tag=0x60000000)
    sc.kick(0)
    job_active(sc, 0, 0)
    touched(sc, base_bg)
    fillers.evict(sc)

    sc.note("slow refills of the background pulse, a real-time job in them")
    sc.cmd("MTLAT", SLOW_FILL)
    play(sc, 0, names[1])
    fill_wait(sc, base_bg, 64 + 8)
    job_rt = sc.add_job(0, 1, 1, rt=True, tag=0x62000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    play(sc, 0, names[2])
    job_idle(sc, 0, 1)
    job_idle(sc, 0, 0, 100000)
    sc.cycles = 150000
    sc.cmd("WAITREC", 20000)

    expect_job(sc, warm, windows[0:1], [[(rt_template, rt_id, 1)]], rt)
    expect_job(sc, job_bg, windows[1:2], [[(bg_template, bg_id, 1)]], bg)
    expect_job(sc, job_rt, windows[2:3], [[(rt_template, rt_id, 1)]], rt,
               rt=True)
    fillers.expect(sc)

    sc.note("preemption order, a background fill open, latency and fills")
    sc.cmd("DONEORDER", "62000000", "60000000")
    mid_fill(sc, 0, base_bg, 0x62000000)
    sc.cmd("DEADLINE", "ffffffff", "62000000", own_work(sc, 1, rt.mode),
           latency_limit(sc, 1, rt.mode))
    lines_bg = trace_of(sc, 0, 0, base_bg)
    lines_rt = trace_of(sc, 0, 1, base_rt)
    before = lines_rt * 2 + lines_bg + fillers.traces(sc)
    cache = new_cache(sc)
    cache.run(before)
    evicted(sc, cache, 0, 0, base_bg)
    # The preemption point in the trace is not observable, so the expected
    # fills must come out the same for every point, an abandon included
    expected = None
    for split in (0, 4, 8, 32, 60):
        for resume in (split - split % 4, 0):
            trace = before + lines_bg[:split] + lines_rt + lines_rt + \
                lines_bg[resume:]
            got = (misses(sc, trace, base_bg, base_bg + build.tmpl_bytes),
                   misses(sc, trace, base_rt, base_rt + build.tmpl_bytes))
            assert expected is None or got == expected
            expected = got
    expect_fills(sc, base_bg, expected[0])
    expect_fills(sc, base_rt, expected[1])
    sc.check_idle([0, 1, 2])
    sc.check_capture(0, 3, 3)


def test_preempt_next(sc):
    """A real-time job arrives while a cold background pulse waits as next.

    Both background contexts are warm with their lines evicted, so the
    running pulse refills on slow fills and the next one misses in turn.
    """
    build = sc.build
    shape = g.SHAPES[1]
    bg_contexts = (0, 2)
    bg_bases = [CORNER_REGION + 0x1000 * k for k in (0, 2)]
    base_rt = CORNER_REGION + 0x1000 * 4
    centres = g.pulse_centres(1, 30, first_beat=40) + \
        g.pulse_centres(1, 30, first_beat=120 + 40) + \
        g.pulse_centres(1, 30, first_beat=240 + 40)
    stream, windows, threshold = stream_for(sc, 0, centres, shape)
    names = parts(sc, 0, stream, (120, 240))
    bg_templates = [g.template_for(build, 27 + 5 * k, shape)
                    for k in range(2)]
    bg_ids = [add_template(sc, base, template)
              for base, template in zip(bg_bases, bg_templates)]
    rt_template = g.template_for(build, 33, shape)
    rt_id = add_template(sc, base_rt, rt_template)
    fillers = Fillers(sc, (0, bg_contexts[0], bg_bases[0]))

    sc.note("setup, site 0 alone with a large weight")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    sc.write(sm.reg_global("WEIGHT", 0), 255)
    site_setup(sc, 0, threshold)
    bg = [configure(sc, 0, ctx, base, span=3)
          for ctx, base in zip(bg_contexts, bg_bases)]
    rt = configure(sc, 0, 1, base_rt, span=4)
    fillers.setup(sc)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    warm = sc.add_job(0, 1, 1, tag=0x76000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    play(sc, 0, names[0])
    job_idle(sc, 0, 1)

    sc.note("two background contexts touched, then their lines evicted")
    sc.cmd("ARMARK", 0)
    bg_jobs = [sc.add_job(0, ctx, 1, tag=0x77000000 | ctx)
               for ctx in bg_contexts]
    sc.kick(0)
    for ctx, base in zip(bg_contexts, bg_bases):
        job_active(sc, 0, ctx)
        touched(sc, base)
    fillers.evict(sc)

    sc.note("both background pulses on one window, slow refills")
    sc.cmd("MTLAT", SLOW_FILL)
    play(sc, 0, names[1])
    fill_wait(sc, bg_bases[0], 64 + 8)
    job_rt = sc.add_job(0, 1, 1, rt=True, tag=0x78000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    play(sc, 0, names[2])
    job_idle(sc, 0, 1)
    for ctx in bg_contexts:
        job_idle(sc, 0, ctx, 100000)
    sc.cycles = 150000
    sc.cmd("WAITREC", 20000)

    expect_job(sc, warm, windows[0:1], [[(rt_template, rt_id, 1)]], rt)
    for job, template, tid, cfg in zip(bg_jobs, bg_templates, bg_ids, bg):
        expect_job(sc, job, windows[1:2], [[(template, tid, 1)]], cfg)
    expect_job(sc, job_rt, windows[2:3], [[(rt_template, rt_id, 1)]], rt,
               rt=True)
    fillers.expect(sc)
    sc.cmd("DONEORDER", "78000000", "77000000")
    mid_fill(sc, 0, bg_bases[0], 0x78000000)
    sc.cmd("DEADLINE", "ffffffff", "78000000", own_work(sc, 1, rt.mode),
           latency_limit(sc, 1, rt.mode))

    sc.note("each background copy touched, evicted and refilled once")
    lines_bg = [trace_of(sc, 0, ctx, base)
                for ctx, base in zip(bg_contexts, bg_bases)]
    cache = new_cache(sc)
    cache.run(trace_of(sc, 0, 1, base_rt) * 2 + sum(lines_bg, []) +
              fillers.traces(sc))
    for ctx, base in zip(bg_contexts, bg_bases):
        evicted(sc, cache, 0, ctx, base)
    trace = trace_of(sc, 0, 1, base_rt) * 2 + sum(lines_bg, []) + \
        fillers.traces(sc) + lines_bg[0] + trace_of(sc, 0, 1, base_rt) * 2 + \
        lines_bg[1]
    for base in bg_bases + [base_rt]:
        expect_fills(sc, base, misses(sc, trace, base,
                                      base + build.tmpl_bytes))
    sc.check_idle([0, 1, 2])


def test_preempt_share(sc):
    """Two contexts of one site use one template that is still filling.

    The real-time copy is resident from an earlier job, and the background
    copy has been evicted after its touch, so the background pulse refills
    the template that the real-time job then runs on.
    """
    build = sc.build
    shape = g.SHAPES[3]
    base = CORNER_REGION + 0x5000
    centres = g.pulse_centres(1, 30, first_beat=40) + \
        g.pulse_centres(1, 30, first_beat=120 + 40) + \
        g.pulse_centres(1, 30, first_beat=240 + 40)
    stream, windows, threshold = stream_for(sc, 0, centres, shape)
    names = parts(sc, 0, stream, (120, 240))
    template = g.template_for(build, 31, shape)
    tid = add_template(sc, base, template)
    fillers = Fillers(sc, (0, 0, base))

    sc.note("setup, a coarse-then-fine and an exhaustive context")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    sc.write(sm.reg_global("WEIGHT", 0), 255)
    site_setup(sc, 0, threshold)
    bg = configure(sc, 0, 0, base, sm.MODE_COARSE_FINE, 2)
    rt = configure(sc, 0, 1, base, sm.MODE_EXHAUSTIVE, 4)
    fillers.setup(sc)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)

    sc.note("the real-time copy touched and used once")
    warm = sc.add_job(0, 1, 1, tag=0x70000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    play(sc, 0, names[0])
    job_idle(sc, 0, 1)

    sc.note("the background copy touched, then evicted")
    sc.cmd("ARMARK", 0)
    job_bg = sc.add_job(0, 0, 1, tag=0x71000000)
    sc.kick(0)
    job_active(sc, 0, 0)
    touched(sc, base)
    fills_so_far = 2 * build.tmpl_bytes // LINE_BYTES
    fillers.evict(sc)

    sc.note("the background pulse refills its copy, the real-time job meets it")
    sc.cmd("MTLAT", SLOW_FILL)
    play(sc, 0, names[1])
    fill_wait(sc, base, fills_so_far + 8)
    job_rt = sc.add_job(0, 1, 1, rt=True, tag=0x72000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    play(sc, 0, names[2])
    job_idle(sc, 0, 1)
    job_idle(sc, 0, 0, 100000)
    sc.cycles = 150000
    sc.cmd("WAITREC", 20000)

    expect_job(sc, warm, windows[0:1], [[(template, tid, 1)]], rt)
    expect_job(sc, job_bg, windows[1:2], [[(template, tid, 1)]], bg)
    expect_job(sc, job_rt, windows[2:3], [[(template, tid, 1)]], rt,
               rt=True)
    fillers.expect(sc)
    sc.cmd("DONEORDER", "72000000", "71000000")
    mid_fill(sc, 0, base, 0x72000000)
    sc.cmd("DEADLINE", "ffffffff", "72000000", own_work(sc, 1, rt.mode),
           latency_limit(sc, 1, rt.mode))
    lines = trace_of(sc, 0, 0, base)
    rt_lines = trace_of(sc, 0, 1, base)
    cache = new_cache(sc)
    before = rt_lines * 2 + lines + fillers.traces(sc)
    cache.run(before)
    evicted(sc, cache, 0, 0, base)
    trace = before + rt_lines + lines[:4] + rt_lines + lines
    expect_fills(sc, base, misses(sc, trace, base, base + build.tmpl_bytes))
    sc.check_idle([0, 1, 2])


def test_preempt_repeat(sc):
    """One slow background pulse preempted by each pulse of a real-time job.

    The background context is warm with its lines evicted, so its pulse
    refills every line on slow fills while the real-time windows come.
    """
    build = sc.build
    shape = g.SHAPES[0]
    rt_pulses = 3
    base_bg = CORNER_REGION
    base_rt = CORNER_REGION + SET_SPAN
    centres = g.pulse_centres(1, 30, first_beat=40) + \
        g.pulse_centres(1, 30, first_beat=400 + 40) + \
        g.pulse_centres(rt_pulses, 1000, first_beat=800 + 40)
    stream, windows, threshold = stream_for(sc, 0, centres, shape)
    names = parts(sc, 0, stream, (400, 800))
    bg_template = g.template_for(build, 27, shape)
    rt_template = g.template_for(build, 35, shape)
    bg_id = add_template(sc, base_bg, bg_template)
    rt_id = add_template(sc, base_rt, rt_template)
    fillers = Fillers(sc, (0, 0, base_bg))

    sc.note("setup, site 0 alone with a large weight")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    sc.write(sm.reg_global("WEIGHT", 0), 255)
    site_setup(sc, 0, threshold)
    bg = configure(sc, 0, 0, base_bg, span=2)
    rt = configure(sc, 0, 1, base_rt, span=5)
    fillers.setup(sc)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    warm = sc.add_job(0, 1, 1, tag=0x73000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    play(sc, 0, names[0])
    job_idle(sc, 0, 1)

    sc.note("background context touched, then its lines evicted")
    sc.cmd("ARMARK", 0)
    job_bg = sc.add_job(0, 0, 1, tag=0x74000000)
    sc.kick(0)
    job_active(sc, 0, 0)
    touched(sc, base_bg)
    fillers.evict(sc)

    sc.note("real-time windows far apart, each in the background refills")
    sc.cmd("MTLAT", SLOW_FILL)
    play(sc, 0, names[1])
    fill_wait(sc, base_bg, 64 + 8)
    job_rt = sc.add_job(0, 1, rt_pulses, rt=True, tag=0x75000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    play(sc, 0, names[2])
    job_idle(sc, 0, 1, 100000)
    job_idle(sc, 0, 0, 100000)
    sc.cycles = 150000
    sc.cmd("WAITREC", 20000)

    expect_job(sc, warm, windows[0:1], [[(rt_template, rt_id, 1)]], rt)
    expect_job(sc, job_bg, windows[1:2], [[(bg_template, bg_id, 1)]], bg)
    expect_job(sc, job_rt, windows[2:], [[(rt_template, rt_id, 1)]] *
               rt_pulses, rt, rt=True)
    fillers.expect(sc)
    sc.cmd("DONEORDER", "75000000", "74000000")
    mid_fill(sc, 0, base_bg, 0x75000000)
    lines_bg = trace_of(sc, 0, 0, base_bg)
    lines_rt = trace_of(sc, 0, 1, base_rt)
    cache = new_cache(sc)
    before = lines_rt * 2 + lines_bg + fillers.traces(sc)
    cache.run(before)
    evicted(sc, cache, 0, 0, base_bg)
    trace = before + lines_rt + lines_bg + lines_rt * rt_pulses
    expect_fills(sc, base_bg, misses(sc, trace, base_bg,
                                     base_bg + build.tmpl_bytes))
    expect_fills(sc, base_rt, misses(sc, trace, base_rt,
                                     base_rt + build.tmpl_bytes))
    sc.check_idle([0, 1, 2])


# =============================================================================
# Template replacement in use
# =============================================================================

def test_swap_job(sc):
    """TMPL_BASE written while a job's first pulse runs on the old one.

    The pulse was dispatched on the old base, so it finishes with it and
    holds SWAP_PENDING until it ends, and the later pulses wait for the touch
    of the new base.
    """
    build = sc.build
    shape = g.SHAPES[1]
    base_a = CORNER_REGION
    base_b = CORNER_REGION + 0x1000
    base_unused = CORNER_REGION + 0x3000
    base_v = CORNER_REGION + 0x8000
    base_w = CORNER_REGION + 0x9000
    count = 4
    centres = g.pulse_centres(1, 100, first_beat=40) + \
        g.pulse_centres(count - 1, 30, first_beat=600 + 40) + \
        g.pulse_centres(1, 100, first_beat=1200 + 40)
    stream, windows, threshold = stream_for(sc, 0, centres, shape)
    names = parts(sc, 0, stream, (600, 1200))
    template_a = g.template_for(build, 30, shape)
    template_b = g.template_for(build, 37, shape)
    template_v = g.template_for(build, 26, shape)
    template_w = g.template_for(build, 33, shape)
    template_c = g.template_for(build, 40, shape)
    id_a = add_template(sc, base_a, template_a)
    id_b = add_template(sc, base_b, template_b)
    add_template(sc, base_v, template_v)
    add_template(sc, base_w, template_w)
    id_c = add_template(sc, base_v, template_c, memory=False)
    extra_memory(sc, "mem_rewrite.txt", base_v, template_c)

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    site_setup(sc, 0, threshold)
    latched = configure(sc, 0, 0, base_a, span=3)
    rt = configure(sc, 0, 1, base_v, span=5)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)

    sc.note("a four-pulse job on a cold context, touched with slow fills")
    sc.cmd("MTLAT", SLOW_FILL)
    sc.cmd("FILLMARK")
    job = sc.add_job(0, 0, count, tag=0x63000000)
    sc.kick(0)
    job_active(sc, 0, 0)
    fill_wait(sc, base_a, 64)
    sc.cmd("WAIT", SLOW_FILL + 200)
    play(sc, 0, names[0])
    sc.cmd("WAIT", 150)

    sc.note("swap while the pulse runs on the old base, then a refused write")
    swap(sc, 0, 0, base_b, 2, wait=False)
    sc.read(sm.reg_ctx(0, 0, "CTX_STATUS"), 0x201, 0xFF01)
    sc.write(sm.reg_ctx(0, 0, "TMPL_BASE_LO"), base_unused, g.RESP_SLVERR)
    sc.read(sm.reg_ctx(0, 0, "TMPL_BASE_LO"), base_b & 0xFFFFFFC0,
            0xFFFFFFC0)
    sc.read(sm.reg_ctx(0, 0, "CTX_STATUS"), 0x201, 0xFF01)
    swap_done(sc, 0, 0, 2)
    play(sc, 0, names[1])
    job_idle(sc, 0, 0, 100000)
    expect_job(sc, job, windows[0:count],
               [[(template_a, id_a, 1)]] +
               [[(template_b, id_b, 2)]] * (count - 1), latched)
    trace = trace_of(sc, 0, 0, base_a)
    expect_fills(sc, base_a, misses(sc, trace, base_a, base_a + 0x1000))
    cache = new_cache(sc)
    cache.run(trace)
    cache.purge(global_ctx(sc, 0, 0), base_a // LINE_BYTES, 64)
    expect_fills(sc, base_b, misses(sc, trace_of(sc, 0, 0, base_b) * count,
                                    base_b, base_b + 0x1000, cache))

    sc.note("swap during a real-time touch, which is cancelled")
    rt_job = sc.add_job(0, 1, 1, rt=True, tag=0x64000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    fill_wait(sc, base_v, 6)
    swap(sc, 0, 1, base_w, 2)
    sc.note("old fills return with the old data, then the buffer is reused")
    sc.cmd("WAIT", 2 * SLOW_FILL + 200)
    sc.cmd("MEMLOAD", "mem_rewrite.txt")
    sc.cmd("FILLMARK")
    swap(sc, 0, 1, base_v, 3)
    fill_wait(sc, base_v, 64)
    sc.cmd("WAIT", SLOW_FILL + 200)
    play(sc, 0, names[2])
    job_idle(sc, 0, 1)
    sc.cycles = 150000
    sc.cmd("WAITREC", 20000)
    expect_job(sc, rt_job, windows[count:count + 1], [[(template_c, id_c,
                                                        3)]], rt, rt=True)
    cache = new_cache(sc)
    cache.run(trace_of(sc, 0, 1, base_v)[:6])
    cache.purge(global_ctx(sc, 0, 1), base_v // LINE_BYTES, 64)
    expect_fills(sc, base_v, misses(sc, trace_of(sc, 0, 1, base_v) * 2,
                                    base_v, base_v + 0x1000, cache))
    sc.check_idle([0])
    sc.check_capture(0, count + 1, count + 1)


def mix_visible(window, old, new, latched):
    """A phase 0 of the old template with later phases of the new one
    gives a record that matches neither template."""
    def key(template):
        result = sm.measure(window.x_re, window.x_im, *template, latched.mode,
                            latched.span)
        return result.lag, result.phase, result.rho
    mixed = (np.concatenate((old[0][:1], new[0][1:])),
             np.concatenate((old[1][:1], new[1][1:])))
    return key(mixed) not in (key(old), key(new))


def swap_pair(sc, pair, late, shape, latched, bases, old_gen):
    """Old and new template of a swap pair whose mix the late window shows."""
    for step in range(40):
        centre = 28 + (pair % 5) + 0.3 * step
        old_template = g.template_for(sc.build, centre, shape)
        new_template = phase0_only(g.template_for(
            sc.build, centre + 7 - 2 * (pair % 8), shape))
        if mix_visible(late, old_template, new_template, latched):
            break
    else:
        raise AssertionError("pair %d cannot show a mixed template" % pair)
    old = (old_template, add_template(sc, bases[0], old_template), old_gen)
    new = (new_template, add_template(sc, bases[1], new_template), old_gen + 1)
    return old, new


def test_swap_prefetch(sc):
    """Swaps swept over the time the next pulse is prefetched.

    Each old template is touched in full before its windows, so that the
    write meets the pulses and not the touch. A pulse dispatched before the
    write runs on the old template, and a later one waits for the touch of
    the new base.
    """
    shape = g.SHAPES[2]
    sweep = (0, 5, 10, 15, 20, 30, 40, 50, 60, 80, 100, 140, 180, 220, 300,
             400)
    spacing = 800
    old_bases = [CORNER_REGION + 0x2000 * k for k in range(len(sweep))]
    new_bases = [base + 0x1000 for base in old_bases]
    centres = []
    for pair in range(len(sweep)):
        centres += g.pulse_centres(2, 30, first_beat=spacing * pair + 20)
    stream, windows, threshold = stream_for(sc, 0, centres, shape)
    names = parts(sc, 0, stream, [spacing * k for k in range(1, len(sweep))])

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    site_setup(sc, 0, threshold)
    latched = configure(sc, 0, 0, old_bases[0], span=3)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    sc.cmd("MTLAT", 200)

    sc.note("each pair: a touched template, two close windows, then a swap")
    for pair, delay in enumerate(sweep):
        old_gen = 2 * pair + 1
        if pair:
            swap(sc, 0, 0, old_bases[pair], old_gen)
        job = sc.add_job(0, 0, 2, tag=0x65000000 | pair)
        sc.kick(0)
        job_active(sc, 0, 0)
        fill_wait(sc, old_bases[pair], 64)
        sc.cmd("WAIT", 400)
        play(sc, 0, names[pair])
        sc.cmd("WAIT", delay)
        swap(sc, 0, 0, new_bases[pair], old_gen + 1, wait=False)
        swap_done(sc, 0, 0, old_gen + 1)
        job_idle(sc, 0, 0)

        old, new = swap_pair(sc, pair, windows[2 * pair + 1], shape, latched,
                             (old_bases[pair], new_bases[pair]), old_gen)
        # By 100 cycles the first window has long committed on an idle
        # correlator, so that pulse is dispatched before the write
        first = [old] if delay >= 100 else [old, new]
        expect_job(sc, job, windows[2 * pair:2 * pair + 2], [first,
                                                              [old, new]],
                   latched)
    sc.cycles = 300000
    sc.cmd("WAITREC", 20000)
    sc.check_idle([0])
    sc.check_capture(0, 2 * len(sweep), 2 * len(sweep))


def test_swap_rt_prefetch(sc):
    """Swaps while a real-time job's next pulse is prefetched.

    A next pulse dispatched before the write finishes on the old template
    and reports its generation. One dispatched after it waits for the touch
    of the new base, which takes no correlator time, so the job stays
    real-time.
    """
    shape = g.SHAPES[3]
    delays = (40, 100, 200, 300, 400)
    spacing = 800
    old_bases = [CORNER_REGION + 0x2000 * k for k in range(len(delays))]
    new_bases = [base + 0x1000 for base in old_bases]
    centres = []
    for pair in range(len(delays)):
        centres += g.pulse_centres(2, 30, first_beat=spacing * pair + 20)
    stream, windows, threshold = stream_for(sc, 0, centres, shape)
    names = parts(sc, 0, stream, [spacing * k for k in range(1, len(delays))])

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    site_setup(sc, 0, threshold)
    latched = configure(sc, 0, 0, old_bases[0], span=3)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)

    sc.note("each pair: a touched template, two close windows, a swap")
    for pair, delay in enumerate(delays):
        old_gen = 2 * pair + 1
        if pair:
            swap(sc, 0, 0, old_bases[pair], old_gen)
        job = sc.add_job(0, 0, 2, rt=True, tag=0x79000000 | pair)
        sc.kick(0)
        job_active(sc, 0, 0)
        fill_wait(sc, old_bases[pair], 64)
        sc.cmd("WAIT", 200)
        play(sc, 0, names[pair])
        sc.cmd("WAIT", delay)
        swap(sc, 0, 0, new_bases[pair], old_gen + 1, wait=False)
        swap_done(sc, 0, 0, old_gen + 1)
        job_idle(sc, 0, 0)

        old, new = swap_pair(sc, pair, windows[2 * pair + 1], shape, latched,
                             (old_bases[pair], new_bases[pair]), old_gen)
        expect_job(sc, job, windows[2 * pair:2 * pair + 2], [[old],
                                                              [old, new]],
                   latched, rt=True)
    sc.cycles = 100000
    sc.cmd("WAITREC", 20000)
    sc.check_idle([0])
    sc.check_capture(0, 2 * len(delays), 2 * len(delays))


# =============================================================================
# Real-time work beside cold neighbours and after an eviction
# =============================================================================

def test_cold_neighbour(sc, fill=SLOW_FILL, neighbours=((1, 0), (1, 1),
                                                      (2, 0), (2, 1))):
    """A resident real-time job beside another site's miss storm."""
    build = sc.build
    limit = 100000 + 300 * fill
    rt_pulses = 3
    base_rt = CORNER_REGION
    bases = [CORNER_REGION + 0x1000 + 0x2000 * k
             for k in range(len(neighbours))]
    shapes = {site: g.SHAPES[site] for site in range(3)}

    rt_centres = g.pulse_centres(rt_pulses, 30, first_beat=20)
    rt_stream, rt_windows, rt_threshold = stream_for(sc, 0, rt_centres,
                                                     shapes[0])
    sc.stream_file(0, rt_stream)
    rt_template = g.template_for(build, 30, shapes[0])
    rt_id = add_template(sc, base_rt, rt_template)
    streams = {}
    sites = sorted({site for site, _ in neighbours})
    for site in sites:
        centres = g.pulse_centres(2, 3000, first_beat=20)
        streams[site] = stream_for(sc, site, centres, shapes[site])
        sc.stream_file(site, streams[site][0])
    templates = [g.template_for(build, 28 + 3 * k, shapes[site])
                 for k, (site, _) in enumerate(neighbours)]
    ids = [add_template(sc, base, template)
           for base, template in zip(bases, templates)]

    sc.note("setup, the real-time template touched at acceptance")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    site_setup(sc, 0, rt_threshold)
    rt = configure(sc, 0, 0, base_rt, span=4)
    for site in sites:
        site_setup(sc, site, streams[site][2])
    neighbour_cfg = [configure(sc, site, ctx, base, span=3)
                     for (site, ctx), base in zip(neighbours, bases)]
    rt_job = sc.add_job(0, 0, rt_pulses, rt=True, tag=0x66000000)
    sc.kick(0)
    job_active(sc, 0, 0)
    fill_wait(sc, base_rt, 64)
    sc.cmd("WAIT", 200)

    sc.note("neighbours start on cold templates with slow fills")
    sc.cmd("MTLAT", fill)
    sc.cmd("FILLMARK")
    neighbour_jobs = []
    for (site, ctx) in neighbours:
        neighbour_jobs.append(sc.add_job(site, ctx, 2))
    for site in sites:
        sc.kick(site)
    for (site, ctx) in neighbours:
        job_active(sc, site, ctx)
    g.start_streams(sc, sites)
    fill_wait(sc, bases[0], 20, limit)
    sc.cmd("MTBUSY", 4, limit)

    sc.note("real-time windows in the middle of the miss storm")
    g.start_streams(sc, [0])
    job_idle(sc, 0, 0, limit)
    for (site, ctx) in neighbours:
        job_idle(sc, site, ctx, limit)
    sc.cycles = limit + 50000
    sc.cmd("WAITREC", 20000)

    expect_job(sc, rt_job, rt_windows, [[(rt_template, rt_id, 1)]] *
               rt_pulses, rt, rt=True)
    for job, template, tid, cfg in zip(neighbour_jobs, templates, ids,
                                       neighbour_cfg):
        expect_job(sc, job, streams[job.site][1],
                   [[(template, tid, 1)]] * 2, cfg)
    sc.note("latency bound with no other real-time site")
    sc.cmd("DEADLINE", "ffffffff", "66000000", own_work(sc, rt_pulses,
                                                        rt.mode),
           latency_limit(sc, rt_pulses, rt.mode))
    expect_fills(sc, base_rt, [])
    trace = []
    for (site, ctx), base in zip(neighbours, bases):
        trace += trace_of(sc, site, ctx, base) * 2
    for base in bases:
        expect_fills(sc, base, misses(sc, trace, base, base + 0x1000))
    sc.check_idle([0] + sites)
    sc.check_capture(0, rt_pulses, rt_pulses)


def test_abandoned_slot(sc, fill=1500):
    """A resident real-time job beside another site's pulses on slow fills.

    The neighbour context of site 1 is warm with every line evicted by eight
    contexts of sites 2 and 3, so its running pulse refills on slow fills and
    its next pulse prefetches when the real-time windows come. The running
    pulse reaches no boundary for 32 cycles and is abandoned with its fills
    on the bus, and the real-time pulses take the slots whose reads it held.
    """
    build = sc.build
    limit = 100000 + 300 * fill
    rt_pulses = 3
    base_rt = CORNER_REGION + SET_SPAN
    base_nb = CORNER_REGION
    rt_centres = g.pulse_centres(rt_pulses, 30, first_beat=20)
    rt_stream, rt_windows, rt_threshold = stream_for(sc, 0, rt_centres,
                                                     g.SHAPES[0])
    sc.stream_file(0, rt_stream)
    nb_centres = g.pulse_centres(2, 30, first_beat=20)
    nb_stream, nb_windows, nb_threshold = stream_for(sc, 1, nb_centres,
                                                     g.SHAPES[1])
    sc.stream_file(1, nb_stream)
    rt_template = g.template_for(build, 30, g.SHAPES[0])
    nb_template = g.template_for(build, 33, g.SHAPES[1])
    rt_id = add_template(sc, base_rt, rt_template)
    nb_id = add_template(sc, base_nb, nb_template)
    fillers = Fillers(sc, (1, 0, base_nb), ((2, 0), (2, 1), (2, 2), (2, 3),
                                            (3, 0), (3, 1), (3, 2), (3, 3)))

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    site_setup(sc, 0, rt_threshold)
    site_setup(sc, 1, nb_threshold)
    rt = configure(sc, 0, 0, base_rt, span=4)
    nb = configure(sc, 1, 0, base_nb, span=3)
    fillers.setup(sc)

    sc.note("neighbour touched, then its lines evicted")
    sc.cmd("ARMARK", 0)
    nb_job = sc.add_job(1, 0, 2, tag=0x67000000)
    sc.kick(1)
    job_active(sc, 1, 0)
    touched(sc, base_nb)
    fillers.evict(sc)

    sc.note("real-time template touched at acceptance, after the fillers")
    rt_job = sc.add_job(0, 0, rt_pulses, rt=True, tag=0x66000000)
    sc.kick(0)
    job_active(sc, 0, 0)
    touched(sc, base_rt)

    sc.note("neighbour pulses on slow refills, real-time windows in them")
    sc.cmd("MTLAT", fill)
    g.start_streams(sc, [1])
    fill_wait(sc, base_nb, 64 + 1, limit)
    g.start_streams(sc, [0])
    job_idle(sc, 0, 0, limit)
    job_idle(sc, 1, 0, limit)
    sc.cycles = limit + 50000
    sc.cmd("WAITREC", 20000)

    expect_job(sc, rt_job, rt_windows, [[(rt_template, rt_id, 1)]] *
               rt_pulses, rt, rt=True)
    expect_job(sc, nb_job, nb_windows, [[(nb_template, nb_id, 1)]] * 2, nb)
    fillers.expect(sc)

    # A real-time pulse that waited for one of these fills would push the
    # job's occupancy past Q, and the job would carry RT_OVERRUN
    sc.note("a neighbour refill on the bus until the second real-time pulse")
    sc.cmd("DONEORDER", "66000000", "67000000")
    sc.cmd("MIDFILL", 0, "%x" % base_nb, "%x" % (base_nb + build.tmpl_bytes),
           build.tmpl_bytes // LINE_BYTES, "66000000",
           sm.RT_OVERHEAD + 2 * sm.SWITCH_MAX + build.w_pulse(rt.mode))
    sc.cmd("DEADLINE", "ffffffff", "66000000", own_work(sc, rt_pulses,
                                                        rt.mode),
           latency_limit(sc, rt_pulses, rt.mode))

    sc.note("fills against the model, for any abandon point")
    lines_nb = trace_of(sc, 1, 0, base_nb)
    lines_rt = trace_of(sc, 0, 0, base_rt)
    before = lines_nb + fillers.traces(sc) + lines_rt
    cache = new_cache(sc)
    cache.run(before)
    evicted(sc, cache, 1, 0, base_nb)
    expected = None
    for split in (0, 4, 8, 32, 60):
        trace = before + lines_nb[:split] + lines_rt * rt_pulses + \
            lines_nb * 2
        got = (misses(sc, trace, base_nb, base_nb + build.tmpl_bytes),
               misses(sc, trace, base_rt, base_rt + build.tmpl_bytes))
        assert expected is None or got == expected
        expected = got
    expect_fills(sc, base_nb, expected[0])
    expect_fills(sc, base_rt, expected[1])
    sc.check_idle([0, 1, 2, 3])
    sc.check_capture(0, rt_pulses, rt_pulses)
    sc.check_capture(1, 2, 2)


def test_rt_evict(sc):
    """Another site's new template evicts an idle real-time template."""
    build = sc.build
    rt_pulses = 3
    base_rt = CORNER_REGION
    fillers = [(1, 0), (1, 1), (1, 2), (2, 0), (2, 1), (2, 2), (2, 3)]
    replacer = (1, 3)
    bases = [same_sets(sc, site, ctx, (0, 1, base_rt),
                       CORNER_REGION + SET_SPAN * (k + 1))
             for k, (site, ctx) in enumerate(fillers + [replacer])]
    base_unused = CORNER_REGION + SET_SPAN * 12 + 0x1000
    shapes = {site: g.SHAPES[site] for site in range(3)}

    centres0 = g.pulse_centres(1, 30, first_beat=20) + \
        g.pulse_centres(rt_pulses, 30, first_beat=400 + 20)
    stream0, windows0, threshold0 = stream_for(sc, 0, centres0, shapes[0])
    names0 = parts(sc, 0, stream0, (400,))
    centres1 = g.pulse_centres(1, 30, first_beat=20) + \
        g.pulse_centres(1, 30, first_beat=400 + 20)
    stream1, windows1, threshold1 = stream_for(sc, 1, centres1, shapes[1])
    names1 = parts(sc, 1, stream1, (400,))
    stream2, windows2, threshold2 = stream_for(
        sc, 2, g.pulse_centres(1, 30, first_beat=20), shapes[2])
    sc.stream_file(2, stream2)
    rt_template = g.template_for(build, 30, shapes[0])
    rt_id = add_template(sc, base_rt, rt_template)
    templates = [g.template_for(build, 26 + 2 * k, shapes[1 if k < 3 else 2])
                 for k in range(len(fillers))]
    templates.append(g.template_for(build, 35, shapes[1]))
    ids = [add_template(sc, base, template)
           for base, template in zip(bases, templates)]

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    site_setup(sc, 0, threshold0)
    rt = configure(sc, 0, 1, base_rt, span=4)
    site_setup(sc, 1, threshold1)
    site_setup(sc, 2, threshold2)
    cfgs = [configure(sc, site, ctx, base, span=3)
            for (site, ctx), base in zip(fillers, bases)]
    cfgs.append(configure(sc, replacer[0], replacer[1], base_unused, span=3))

    sc.note("real-time job with its template touched, oldest in every set")
    first = sc.add_job(0, 1, 1, rt=True, tag=0x67000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    fill_wait(sc, base_rt, 64)
    sc.cmd("WAIT", 200)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    play(sc, 0, names0[0])
    job_idle(sc, 0, 1)

    sc.note("seven other templates fill the remaining ways")
    filler_jobs = [sc.add_job(site, ctx, 1) for site, ctx in fillers]
    for site in (1, 2):
        sc.kick(site)
    for site, ctx in fillers:
        job_active(sc, site, ctx)
    sc.write(sm.reg_site(1, "CAP_CTRL"), 1)
    play(sc, 1, names1[0])
    g.start_streams(sc, [2])
    for site, ctx in fillers:
        job_idle(sc, site, ctx)

    sc.note("site 1 replaces a template, its fills evict the idle one")
    swap(sc, replacer[0], replacer[1], bases[-1], 2)
    replace_job = sc.add_job(replacer[0], replacer[1], 1)
    sc.kick(1)
    job_active(sc, *replacer)
    play(sc, 1, names1[1])
    job_idle(sc, *replacer)

    sc.note("a new real-time job touches its template back in")
    sc.cmd("MTLAT", SLOW_FILL)
    sc.cmd("FILLMARK")
    second = sc.add_job(0, 1, rt_pulses, rt=True, tag=0x68000000)
    sc.kick(0)
    job_active(sc, 0, 1)
    fill_wait(sc, base_rt, 64)
    sc.cmd("WAIT", SLOW_FILL + 200)
    play(sc, 0, names0[1])
    job_idle(sc, 0, 1)
    sc.cycles = 150000
    sc.cmd("WAITREC", 20000)

    expect_job(sc, first, windows0[:1], [[(rt_template, rt_id, 1)]], rt,
               rt=True)
    expect_job(sc, second, windows0[1:], [[(rt_template, rt_id, 1)]] *
               rt_pulses, rt, rt=True)
    site_windows = {1: windows1[:1], 2: windows2}
    for job, template, tid, cfg in zip(filler_jobs, templates, ids, cfgs):
        expect_job(sc, job, site_windows[job.site], [[(template, tid, 1)]],
                   cfg)
    expect_job(sc, replace_job, windows1[1:], [[(templates[-1], ids[-1],
                                                 2)]], cfgs[-1])

    sc.note("the model evicts the real-time lines, which come back once")
    cache = new_cache(sc)
    before = trace_of(sc, 0, 1, base_rt) * 2
    for (site, ctx), base in zip(fillers, bases):
        before += trace_of(sc, site, ctx, base)
    before += trace_of(sc, replacer[0], replacer[1], bases[-1])
    cache.run(before)
    assert all(cache.lookup(ctx, line) is None for ctx, line in
               trace_of(sc, 0, 1, base_rt)), "the model kept the template"
    after = trace_of(sc, 0, 1, base_rt) * (1 + rt_pulses)
    expect_fills(sc, base_rt, misses(sc, after, base_rt, base_rt + 0x1000,
                                     cache))
    sc.cmd("DEADLINE", "ffffffff", "68000000", own_work(sc, rt_pulses,
                                                        rt.mode),
           latency_limit(sc, rt_pulses, rt.mode))
    sc.check_idle([0, 1, 2])


# =============================================================================
# Real-time admission at the limit
# =============================================================================

def test_rt_admit(sc):
    """Admission at N and N + 1 in both modes, then a mode change."""
    build = sc.build
    shape = g.SHAPES[0]
    cf_limit = sm.rt_limit(build, sm.MODE_COARSE_FINE)
    exh_limit = sm.rt_limit(build, sm.MODE_EXHAUSTIVE)
    assert sm.rt_admitted(build, cf_limit, sm.MODE_COARSE_FINE)
    assert not sm.rt_admitted(build, cf_limit + 1, sm.MODE_COARSE_FINE)
    assert not sm.rt_admitted(build, exh_limit + 1, sm.MODE_EXHAUSTIVE)
    base_cf = CORNER_REGION
    base_exh = CORNER_REGION + 0x1000
    cf_total = 2 * cf_limit + 1
    exh_total = 2 * exh_limit + 1
    centres = g.pulse_centres(cf_limit, 30, first_beat=20) + \
        g.pulse_centres(cf_limit + 1, 30, first_beat=600 + 20) + \
        g.pulse_centres(exh_limit, 30, first_beat=1200 + 20) + \
        g.pulse_centres(exh_limit + 1, 30, first_beat=1800 + 20)
    stream, windows, threshold = stream_for(sc, 0, centres, shape)
    names = parts(sc, 0, stream, (600, 1200, 1800))
    template_cf = g.template_for(build, 29, shape)
    template_exh = g.template_for(build, 33, shape)
    id_cf = add_template(sc, base_cf, template_cf)
    id_exh = add_template(sc, base_exh, template_exh)
    cf_windows = windows[:cf_total]
    exh_windows = windows[cf_total:]
    cf_main, cf_side = g.limits_between(sc, cf_windows, template_cf,
                                        sm.MODE_COARSE_FINE, 2)
    exh_main, exh_side = g.limits_between(sc, exh_windows, template_exh,
                                          sm.MODE_EXHAUSTIVE, 5)

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    site_setup(sc, 0, threshold, cq_entries=64)
    cf = configure(sc, 0, 1, base_cf, sm.MODE_COARSE_FINE, 2, cf_main,
                   cf_side)
    exh = configure(sc, 0, 0, base_exh, sm.MODE_EXHAUSTIVE, 5, exh_main,
                    exh_side)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)

    sc.note("coarse-then-fine jobs at the limit and one above it")
    cf_in = sc.add_job(0, 1, cf_limit, rt=True, tag=0x69000000)
    cf_out = sc.add_job(0, 1, cf_limit + 1, rt=True, tag=0x6A000000)
    sc.kick(0)
    sc.poll(sm.reg_ctx(0, 1, "CTX_STATUS"), 6, 6)
    sc.note("mode and limits changed after acceptance")
    sc.write(sm.reg_ctx(0, 1, "CTX_CFG"), sm.MODE_EXHAUSTIVE | (6 << 8))
    sc.write(sm.reg_ctx(0, 1, "MAIN_MIN"), 0x7FFF)
    sc.write(sm.reg_ctx(0, 1, "SIDE_MAX"), 0)
    fill_wait(sc, base_cf, 64)
    sc.cmd("WAIT", 200)
    play(sc, 0, names[0])
    sc.cmd("WAIT", 4000)
    play(sc, 0, names[1])
    job_idle(sc, 0, 1)

    sc.note("exhaustive jobs at the limit and one above it")
    exh_in = sc.add_job(0, 0, exh_limit, rt=True, tag=0x6B000000)
    exh_out = sc.add_job(0, 0, exh_limit + 1, rt=True, tag=0x6C000000)
    sc.kick(0)
    sc.poll(sm.reg_ctx(0, 0, "CTX_STATUS"), 6, 6)
    sc.write(sm.reg_ctx(0, 0, "CTX_CFG"), sm.MODE_COARSE_FINE | (1 << 8))
    sc.write(sm.reg_ctx(0, 0, "MAIN_MIN"), 0)
    sc.write(sm.reg_ctx(0, 0, "SIDE_MAX"), sm.RHO_ONE)
    fill_wait(sc, base_exh, 64)
    sc.cmd("WAIT", 200)
    play(sc, 0, names[2])
    sc.cmd("WAIT", 4000)
    play(sc, 0, names[3])
    job_idle(sc, 0, 0)
    sc.cycles = 100000
    sc.cmd("WAITREC", 20000)

    choice_cf = [(template_cf, id_cf, 1)]
    choice_exh = [(template_exh, id_exh, 1)]
    expect_job(sc, cf_in, cf_windows[:cf_limit], [choice_cf] * cf_limit, cf,
               rt=True)
    expect_job(sc, cf_out, cf_windows[cf_limit:], [choice_cf] *
               (cf_limit + 1), cf, rt_overrun=True)
    expect_job(sc, exh_in, exh_windows[:exh_limit], [choice_exh] * exh_limit,
               exh, rt=True)
    expect_job(sc, exh_out, exh_windows[exh_limit:], [choice_exh] *
               (exh_limit + 1), exh, rt_overrun=True)
    sc.note("latency of the admitted jobs")
    sc.cmd("DEADLINE", "ffffffff", "69000000",
           own_work(sc, cf_limit, sm.MODE_COARSE_FINE),
           latency_limit(sc, cf_limit, sm.MODE_COARSE_FINE))
    sc.cmd("DEADLINE", "ffffffff", "6b000000",
           own_work(sc, exh_limit, sm.MODE_EXHAUSTIVE),
           latency_limit(sc, exh_limit, sm.MODE_EXHAUSTIVE))
    sc.check_idle([0])
    sc.check_capture(0, cf_total + exh_total, cf_total + exh_total)


# =============================================================================
# Capture and ring faults
# =============================================================================

def test_cap_faults(sc):
    """Claim FIFO overrun, refused segments and drain drops at the top."""
    build = sc.build
    fifo = sm.CLAIM_DEPTH
    skipped = 3
    extra = 4
    pulses0 = fifo + extra
    quota1 = 2
    refused = 2
    pulses1 = quota1 + 2
    flood = 100
    flood_spacing = build.win // sm.LANES + 1

    sc.note("streams")
    beside = 3
    centres0 = g.pulse_centres(fifo + skipped, 30, first_beat=20) + \
        g.pulse_centres(extra, 30, first_beat=800 + 20) + \
        g.pulse_centres(beside, 200, first_beat=1200 + 20)
    stream0, windows0, threshold0 = stream_for(sc, 0, centres0, g.SHAPES[0])
    names0 = parts(sc, 0, stream0, (800, 1200))
    centres1 = g.pulse_centres(quota1 + refused, 30, first_beat=20) + \
        g.pulse_centres(pulses1 - quota1, 30, first_beat=600 + 20)
    stream1, windows1, threshold1 = stream_for(sc, 1, centres1, g.SHAPES[1])
    names1 = parts(sc, 1, stream1, (600,))
    floods = {}
    for site in (2, 3):
        centres = g.pulse_centres(flood, flood_spacing, first_beat=20)
        stream = sm.SampleStream((centres[-1] // 8 + 400) * 8)
        for centre in centres:
            sc.add_pulse(stream, centre, 30, g.SHAPES[site],
                         before=16, after=40)
        threshold = sc.threshold_for(g.SHAPES[site])
        floods[site] = (stream, sc.detect(site, stream, threshold, build.win,
                                          build.win // 2, centres),
                        threshold)
        sc.stream_file(site, stream)
    templates = [g.template_for(build, 30, g.SHAPES[0]),
                 g.template_for(build, 32, g.SHAPES[1])]
    ids = [add_template(sc, CORNER_REGION + 0x1000 * k, t)
           for k, t in enumerate(templates)]

    sc.note("setup with dispatch off, so claimed windows stay queued")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    sc.write(sm.reg_global("CTRL"), 0)
    sc.write(sm.reg_global("QUOTA", 1), quota1)
    site_setup(sc, 0, threshold0, cq_entries=32)
    site_setup(sc, 1, threshold1)
    for site in (2, 3):
        site_setup(sc, site, floods[site][2])
    cfg0 = configure(sc, 0, 0, CORNER_REGION, span=3)
    cfg1 = configure(sc, 1, 0, CORNER_REGION + 0x1000, span=3)
    job0 = sc.add_job(0, 0, pulses0, tag=0x6D000000)
    job1 = sc.add_job(1, 0, pulses1, tag=0x6E000000)
    sc.kick(0)
    sc.kick(1)
    job_active(sc, 0, 0)
    job_active(sc, 1, 0)

    sc.note("more windows than the claim FIFO holds, more than the quota")
    for site in (0, 1):
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
    play(sc, 0, names0[0])
    play(sc, 1, names1[0])
    sc.cmd("SRCWAIT", 0)
    sc.cmd("WAIT", 200)
    sc.read(sm.reg_ctx(0, 0, "CTX_OVERRUN"), skipped)
    sc.read(sm.reg_global("SEG_USED", 0), fifo)
    sc.read(sm.reg_site(0, "CAP_COMMITTED"), fifo + skipped)
    sc.read(sm.reg_global("SEG_USED", 1), quota1)
    sc.read(sm.reg_site(1, "CAP_DROP_NOSEG"), refused)
    sc.read(sm.reg_site(1, "CAP_COMMITTED"), quota1)

    sc.note("dispatch on, the jobs take the later windows")
    sc.write(sm.reg_global("CTRL"), 1)
    sc.cmd("WAIT", (fifo + quota1) * build.w_exh + 2000)
    play(sc, 0, names0[1])
    play(sc, 1, names1[1])
    job_idle(sc, 0, 0)
    job_idle(sc, 1, 0)

    sc.note("two ports flood windows faster than the buffer can write them")
    job0b = sc.add_job(0, 0, beside, tag=0x6D000001)
    sc.kick(0)
    job_active(sc, 0, 0)
    g.start_streams(sc, [2, 3])
    play(sc, 0, names0[2])
    sc.cmd("SRCWAIT", 2)
    sc.cmd("SRCWAIT", 3)
    sc.cmd("WAIT", 2000)
    job_idle(sc, 0, 0)
    sc.cycles = 100000
    sc.cmd("WAITREC", 20000)

    taken0 = windows0[:fifo] + windows0[fifo + skipped:fifo + skipped +
                                        extra]
    expect_job(sc, job0, taken0, [[(templates[0], ids[0], 1)]] * pulses0,
               cfg0, skipped=True, overruns=skipped)
    sc.note("site 0 loses no window while the others flood")
    expect_job(sc, job0b, windows0[-beside:], [[(templates[0], ids[0], 1)]] *
               beside, cfg0)
    taken1 = windows1[:quota1] + windows1[quota1 + refused:]
    expect_job(sc, job1, taken1, [[(templates[1], ids[1], 1)]] * pulses1,
               cfg1, seqs=list(range(pulses1)))
    sc.read(sm.reg_ctx(0, 0, "CTX_OVERRUN"), skipped)
    sc.read(sm.reg_site(0, "CAP_TRIGGERS"), pulses0 + skipped + beside)
    sc.read(sm.reg_site(0, "CAP_COMMITTED"), pulses0 + skipped + beside)
    sc.read(sm.reg_site(0, "CAP_DROP_NOSEG"), 0)
    sc.read(sm.reg_site(1, "CAP_TRIGGERS"), pulses1 + refused)
    sc.read(sm.reg_site(1, "CAP_COMMITTED"), pulses1)
    sc.read(sm.reg_site(1, "CAP_DROP_NOSEG"), refused)
    for site in (0, 1):
        sc.read(sm.reg_site(site, "CAP_DROP_DRAIN"), 0)
    for site in (2, 3):
        assert len(floods[site][1]) == flood
        sc.read(sm.reg_site(site, "CAP_TRIGGERS"), flood)
        sc.cmd("RSUM", 3, *["%x" % sm.reg_site(site, name) for name in
                            ("CAP_COMMITTED", "CAP_DROP_NOSEG",
                             "CAP_DROP_DRAIN")], flood, flood)
        sc.cmd("RSUM", 1, "%x" % sm.reg_site(site, "CAP_DROP_DRAIN"), 1,
               flood)
    sc.check_idle([0, 1, 2, 3])


def test_ring_full(sc):
    """A completion ring left full delays its own site only."""
    build = sc.build
    pulses = 6
    held_cycles = 12000
    spacing = {0: 700, 1: 300}
    names = {}
    windows = {}
    templates = {}
    ids = {}
    cfgs = {}

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    for site in (0, 1):
        centres = g.pulse_centres(pulses, spacing[site], first_beat=20)
        stream, windows[site], threshold = stream_for(sc, site, centres,
                                                      g.SHAPES[site])
        names[site] = sc.stream_file(site, stream)
        templates[site] = g.template_for(build, 30 + site, g.SHAPES[site])
        base = CORNER_REGION + 0x1000 * site
        ids[site] = add_template(sc, base, templates[site])
        site_setup(sc, site, threshold, cq_entries=16 if site == 0 else 4)
        cfgs[site] = configure(sc, site, 0, base, span=3)
    jobs = {site: sc.add_job(site, 0, pulses, tag=0x6F000000 | site)
            for site in (0, 1)}

    sc.note("site 1 stops taking records, both sites run")
    sc.cmd("HOLD", 1, 1)
    for site in (0, 1):
        sc.kick(site)
        job_active(sc, site, 0)
    g.start_streams(sc, [0, 1])
    sc.cmd("WAIT", held_cycles)
    sc.note("one entry is the job record's, so two pulse records are posted")
    sc.read(sm.reg_site(1, "CQ_PROD"), 2)
    sc.read(sm.reg_ctx(1, 0, "CTX_STATUS"), 2, 2)
    sc.cmd("HOLD", 1, 0)
    job_idle(sc, 1, 0)
    job_idle(sc, 0, 0)
    sc.cycles = 60000
    sc.cmd("WAITREC", 20000)

    for site in (0, 1):
        expect_job(sc, jobs[site], windows[site],
                   [[(templates[site], ids[site], 1)]] * pulses, cfgs[site])
    sc.note("site 0 meets its window rate, site 1 waits for its ring")
    sc.cmd("DEADLINE", "ffffffff", "6f000000", 0,
           (pulses + 1) * spacing[0])
    sc.cmd("DEADLINE", "ffffffff", "6f000001",
           held_cycles - (pulses - 1) * spacing[1], 4 * held_cycles)
    sc.check_idle([0, 1])


# =============================================================================
# Completion writes held back on the ring master
# =============================================================================

def test_cpl_stall(sc):
    """AWREADY and WREADY of the ring master held low for 10,000 cycles while
    every site runs pulses back to back in both modes.

    The completion rings are large, so room in them never stops the work,
    and every record produced in the stall must wait inside the block for
    the write channel. Every pulse and job record is still expected once,
    with the fields the model predicts.
    """
    build = sc.build
    ports = list(range(build.ports))
    pulses = 10
    spacing = 300
    before_hold = 2500
    held = 10000
    windows = {}
    templates = {}
    cfgs = {}
    jobs = {}

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    for site in ports:
        shape = g.SHAPES[site % len(g.SHAPES)]
        centres = g.pulse_centres(pulses, spacing, first_beat=20,
                                  offset_beats=75 * site)
        stream, windows[site], threshold = stream_for(sc, site, centres,
                                                      shape)
        sc.stream_file(site, stream)
        site_setup(sc, site, threshold, cq_entries=64)
        for ctx, mode in ((0, sm.MODE_EXHAUSTIVE), (1, sm.MODE_COARSE_FINE)):
            template = g.template_for(build, 26 + 4 * ctx + site, shape)
            base = CORNER_REGION + 0x1000 * (2 * site + ctx)
            templates[site, ctx] = (template, add_template(sc, base,
                                                           template))
            cfgs[site, ctx] = configure(sc, site, ctx, base, mode, span=3)
            jobs[site, ctx] = sc.add_job(site, ctx, pulses,
                                         tag=0x6C000000 | site << 8 | ctx)
        sc.kick(site)
    for site in ports:
        for ctx in (0, 1):
            job_active(sc, site, ctx)

    sc.note("records flow, then the write channel is held")
    g.start_streams(sc, ports)
    sc.cmd("WAIT", before_hold)
    sc.cmd("WHOLD", 1, 1)
    sc.cmd("WAIT", held)
    sc.cmd("WHELD", held - 1000)
    sc.cmd("WHOLD", 0, 0)
    sc.cycles = 60000
    sc.cmd("WAITREC", sc.cycles)

    sc.note("every record once, exact")
    for site in ports:
        for ctx in (0, 1):
            template, template_id = templates[site, ctx]
            expect_job(sc, jobs[site, ctx], windows[site],
                       [[(template, template_id, 1)]] * pulses,
                       cfgs[site, ctx])
    for site in ports:
        sc.check_capture(site, pulses, pulses)
        for ctx in (0, 1):
            sc.read(sm.reg_ctx(site, ctx, "CTX_OVERRUN"), 0)
    sc.check_idle(ports)


TESTS = {
    "preempt_fill": test_preempt_fill,
    "preempt_share": test_preempt_share,
    "preempt_next": test_preempt_next,
    "preempt_repeat": test_preempt_repeat,
    "swap_job": test_swap_job,
    "swap_prefetch": test_swap_prefetch,
    "swap_rt_prefetch": test_swap_rt_prefetch,
    "cold_neighbour": test_cold_neighbour,
    "cold_neighbour_slow": test_abandoned_slot,
    "cold_single_slow": lambda sc: test_cold_neighbour(sc, 400, ((1, 0),)),
    "rt_evict": test_rt_evict,
    "rt_admit": test_rt_admit,
    "cap_faults": test_cap_faults,
    "ring_full": test_ring_full,
    "cpl_stall": test_cpl_stall,
}
