# =============================================================================
# tests_warm.py : warm and cold contexts, touches and a bad device
# =============================================================================

import gen_top as g
import saw_model as sm
import tests_corner as corner
import tests_isolation as isolation
import tests_site as site_tests

WARM_REGION = 0x00_5000_0000
LINE_BYTES = 64
SLOW_FILL = 300
DISPATCH_FILL = 100
TOUCH_LIMIT = 40000
T_FILL = 68
TOUCH_ISSUE = 8
RESET_LIMIT = 20000
SWAP_TAG = 0x6E000000
COLD_TAG = 0x6F000000
RT_IDLE_TAG = 0x70000000
RESET_TAG = 0x71000000
DISPATCH_TAG = 0x72000000
POISON_TAG = 0x73000000


# =============================================================================
# Helpers
# =============================================================================

def tmpl_lines(build):
    return build.tmpl_bytes // LINE_BYTES


def fill_count(sc, mark, base, count):
    """Distinct fills of one template since an ARMARK, none repeated."""
    sc.cmd("FILLSET", mark, "%x" % base, "%x" % (base + sc.build.tmpl_bytes),
           count)


def differs(window, first, second, latched):
    """The window measures differently on the two templates."""
    def key(template):
        result = sm.measure(window.x_re, window.x_im, *template, latched.mode,
                            latched.span)
        return result.lag, result.phase, result.rho
    return key(first) != key(second)


def expect_poisoned(sc, job):
    """Job record POISONED with no result, and no pulse record at all."""
    words = sm.encode_job_record(job.ctx, job.tag, sm.JOB_POISONED)
    masks = [g.MASK32] * 4 + [0, 0, g.MASK32, 0x7FFFFFFF]
    sc.expect(job.site, words, masks, g.REQUIRED)


def expect_aborted(sc, job, windows, template, template_id, latched):
    """A job of a reset site: its pulse records may post, its record never."""
    for index, capture in enumerate(windows):
        result = sm.measure(capture.x_re, capture.x_im, *template,
                            latched.mode, latched.span, latched.main_min,
                            latched.side_max)
        words = sm.encode_pulse_record(job.ctx, 1, result, job.tag,
                                       capture.timestamp, index, capture.seq)
        sc.expect(job.site, words, [g.MASK32] * 7 + [0x7FFFFFFF], g.OPTIONAL)
        sc.post.append((job.site, job.ctx, job.tag, index, capture.x_re,
                        capture.x_im, template_id, latched.mode, 0))
    words = sm.encode_job_record(job.ctx, job.tag)
    sc.expect(job.site, words, [g.MASK32] * 4 + [0, 0, g.MASK32, 0x7FFFFFFF],
              g.FORBIDDEN)


def touch_figure(sc):
    """Touch time of one context, TMPL_LINES x NUM_PORTS x (T_FILL + 8).

    The specification leaves out cycles taken by correlator reads, replays,
    installs and the running pulse's misses, which the testbench cannot see,
    so the span measured here holds them and is held to the figure alone.
    """
    return tmpl_lines(sc.build) * sc.build.ports * (T_FILL + TOUCH_ISSUE)


# =============================================================================
# Swap during a touch, reuse of the old buffer, swap back
# =============================================================================

def test_warm_swap_touch(sc):
    """TMPL_BASE written while a cold context's touch walks the old base.

    The touch is cancelled, the old base is purged, and after software
    rewrites the old buffer and swaps back every line of it is filled again,
    so no line of the cancelled touch survives into the new generation.
    """
    build = sc.build
    shape = g.SHAPES[1]
    base_a = WARM_REGION
    base_b = WARM_REGION + 0x1000
    size = build.tmpl_bytes
    centres = g.pulse_centres(2, 30, first_beat=20) + \
        g.pulse_centres(2, 30, first_beat=600 + 20)
    stream, windows, threshold = corner.stream_for(sc, 0, centres, shape)
    names = corner.parts(sc, 0, stream, (600,))
    template_a = g.template_for(build, 30, shape)
    template_b = g.template_for(build, 37, shape)
    template_r = g.template_for(build, 24, shape)
    id_b = corner.add_template(sc, base_b, template_b)
    corner.add_template(sc, base_a, template_a)
    id_r = corner.add_template(sc, base_a, template_r, memory=False)
    corner.extra_memory(sc, "mem_rewrite.txt", base_a, template_r)

    sc.note("setup, the context cold on its first base")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    corner.site_setup(sc, 0, threshold)
    latched = corner.configure(sc, 0, 0, base_a, span=3)
    assert all(differs(w, template_a, template_r, latched)
               for w in windows[2:]), "stale lines would not show"
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    ctx = corner.global_ctx(sc, 0, 0)
    model = sm.WarmCache(build)
    model.write_base(ctx, base_a)

    sc.note("a job starts the touch, slow fills keep it walking")
    sc.cmd("MTLAT", SLOW_FILL)
    sc.cmd("ARMARK", 4)
    first = sc.add_job(0, 0, 2, tag=SWAP_TAG)
    sc.kick(0)
    corner.job_active(sc, 0, 0)
    corner.fill_wait(sc, base_a, 8)

    sc.note("swap during the touch, no old line read after it")
    corner.swap(sc, 0, 0, base_b, 2, wait=False)
    sc.cmd("ARMARK", 3)
    sc.note("the write came while the touch walked, not after it")
    sc.cmd("FILLSPAN", 4, 8, tmpl_lines(build) - 1, 1, "%x" % base_a,
           "%x" % (base_a + size))
    corner.swap_done(sc, 0, 0, 2)
    sc.cmd("ARMARK", 1)
    sc.read(sm.reg_ctx(0, 0, "CTX_STATUS"), 0x202, 0xFF03)
    corner.play(sc, 0, names[0])
    corner.job_idle(sc, 0, 0, 100000)
    fill_count(sc, 1, base_a, 0)
    sc.note("no old line read from the write on, before the purge as well")
    sc.cmd("FILLSPAN", 3, 0, 0, 1, "%x" % base_a, "%x" % (base_a + size))

    # The walk stops after eight or more lines, whose fills are dropped, and
    # the purge follows, so the count does not change what comes after
    model.touch(ctx, stop=8)
    model.write_base(ctx, base_b)
    model.activate(ctx)
    for _ in range(2):
        model.run(ctx, model.dispatch(ctx))
    corner.expect_job(sc, first, windows[0:2], [[(template_b, id_b, 2)]] * 2,
                      latched)
    corner.expect_fills(sc, base_b, model.misses(base_b, base_b + size))

    sc.note("the old buffer rewritten, then the swap back to it")
    sc.cmd("MEMLOAD", "mem_rewrite.txt")
    sc.cmd("ARMARK", 2)
    corner.swap(sc, 0, 0, base_a, 3)
    mark = len(model.log)
    model.write_base(ctx, base_a)
    second = sc.add_job(0, 0, 2, tag=SWAP_TAG | 1)
    sc.kick(0)
    corner.job_active(sc, 0, 0)
    corner.play(sc, 0, names[1])
    corner.job_idle(sc, 0, 0, 100000)
    model.activate(ctx)
    for _ in range(2):
        model.run(ctx, model.dispatch(ctx))
    corner.expect_job(sc, second, windows[2:4], [[(template_r, id_r, 3)]] * 2,
                      latched)
    misses = model.misses(base_a, base_a + size, mark)
    assert len(misses) == tmpl_lines(build)
    fill_count(sc, 2, base_a, len(misses))
    sc.cycles = 200000
    sc.cmd("WAITREC", 20000)
    sc.check_idle([0])
    sc.check_capture(0, 4, 4)


# =============================================================================
# Every context cold at once
# =============================================================================

def cold_watchdog(build):
    """Shortest watchdog that covers the work of every job once all are
    warm: one pulse of each context, its switch, and the drain."""
    work = build.contexts * (build.w_exh + sm.SWITCH_MAX) + sm.DRAIN_MAX
    return -(-work // sm.WDOG_UNIT)


def all_cold_round(sc, model, round_index, windows, bases, templates,
                   latched, mark):
    build = sc.build
    per_site = build.ctx_per_site
    jobs = []
    sc.cmd("ARMARK", mark)
    watchdog = cold_watchdog(build)
    for site in range(build.ports):
        for ctx in range(per_site):
            jobs.append(sc.add_job(site, ctx, 1, watchdog=watchdog,
                                   tag=COLD_TAG | round_index << 20 |
                                   site << 16 | ctx))
    for site in range(build.ports):
        sc.kick(site)
    for site in range(build.ports):
        for ctx in range(per_site):
            corner.job_active(sc, site, ctx)
    sc.cmd("TMARK", round_index)
    for site in range(build.ports):
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
    for site in range(build.ports):
        sc.cmd("SRC", site, "stream%d_%d.txt" % (site, round_index), 0)

    first = len(model.log)
    for site in range(build.ports):
        for ctx in range(per_site):
            model.activate(site * per_site + ctx)
    for site in range(build.ports):
        for ctx in range(per_site):
            owner = site * per_site + ctx
            model.run(owner, model.dispatch(owner))
    log = model.log[first:]
    assert [hit for _, _, hit in log] == \
        [False] * (len(log) // 2) + [True] * (len(log) // 2), \
        "the templates of every context do not fit the cache"

    for site in range(build.ports):
        for ctx in range(per_site):
            corner.job_idle(sc, site, ctx, 400000)
    sc.cmd("WAITTAG", "fff00000", "%x" % (COLD_TAG | round_index << 20),
           20000)
    for job in jobs:
        key = (job.site, job.ctx)
        corner.expect_job(sc, job, windows[job.site][round_index:
                                                     round_index + 1],
                          [[(templates[key][0], templates[key][1], 1)]],
                          latched[key], seqs=[0])
    for site in range(build.ports):
        for ctx in range(per_site):
            base = bases[site, ctx]
            fill_count(sc, mark, base, len(model.misses(
                base, base + build.tmpl_bytes, first)))

    # The mark follows every activation, so a job ready later than the
    # watchdog after it would have expired had the watchdog counted cold
    # cycles
    sc.note("the last context warms after more than one watchdog period")
    sc.cmd("READYLAST", "fff00000", "%x" % (COLD_TAG | round_index << 20),
           round_index, watchdog * sm.WDOG_UNIT)


def test_warm_all_cold(sc):
    """Every context cold at once, from power-up and after a reset of every
    site, with the shortest watchdog that covers the jobs' own work. The
    touches of 1,024 lines outlast that watchdog, so a watchdog that counted
    cold cycles would end jobs with TIMEOUT."""
    build = sc.build
    per_site = build.ctx_per_site
    split = 1500
    windows = {}
    bases = {}
    templates = {}
    thresholds = {}
    for site in range(build.ports):
        shape = g.SHAPES[site % len(g.SHAPES)]
        centres = [(20 + 10 * site) * sm.LANES + 3,
                   (split + 20 + 10 * site) * sm.LANES + 3]
        stream, windows[site], thresholds[site] = corner.stream_for(
            sc, site, centres, shape)
        corner.parts(sc, site, stream, (split,))
        for ctx in range(per_site):
            owner = site * per_site + ctx
            bases[site, ctx] = isolation.spread_base(sc, site, ctx, owner)
            template = g.template_for(build, 26 + 2 * ctx, shape)
            templates[site, ctx] = (template, corner.add_template(
                sc, bases[site, ctx], template))
    lines = build.contexts * tmpl_lines(build)
    slowest = cold_watchdog(build) * sm.WDOG_UNIT
    assert lines * 20 > 2 * slowest, "touches too short to matter"

    sc.note("power-up: every context configured cold, then a job each")
    sc.cmd("MEMCFG", 20, 40, 0, 0)
    g.global_setup(sc)
    model = sm.WarmCache(build)
    latched = {}

    def configure_all(offset):
        for site in range(build.ports):
            sc.setup_site(site, thresholds[site], build.win, build.win // 2,
                          dq_entries=8, cq_entries=16, ring_offset=offset)
            for ctx in range(per_site):
                latched[site, ctx] = corner.configure(sc, site, ctx,
                                                      bases[site, ctx],
                                                      span=3)
                model.write_base(site * per_site + ctx, bases[site, ctx])

    configure_all(0)
    all_cold_round(sc, model, 0, windows, bases, templates, latched, 0)

    sc.note("every site reset, then the same again")
    for site in range(build.ports):
        sc.cmd("SRSTART", site)
    for site in range(build.ports):
        sc.cmd("SRWAIT", site, RESET_LIMIT, 0,
               "%x" % sm.reg_site(site, "DQ_BASE_LO"), 0)
        model.site_reset(site)
    configure_all(0x8000)
    all_cold_round(sc, model, 1, windows, bases, templates, latched, 1)

    sc.cycles = 900000
    sc.cmd("WAITREC", 20000)
    for site in range(build.ports):
        sc.read(sm.reg_site(site, "ERR_CAUSE"), 0)
        sc.check_capture(site, 1, 1)
    sc.check_idle(range(build.ports))


# =============================================================================
# A real-time job on an idle warm context after another site's swap
# =============================================================================

def other_half(sc, site, ctx, avoid, start):
    """First base from start, in 4 KiB steps, whose copy for the context
    shares no set with the given (site, ctx, base) copies."""
    cache = corner.new_cache(sc)
    taken = set()
    for other in avoid:
        taken |= {cache.set_of(c, line) for c, line in
                  corner.trace_of(sc, *other)}
    base = start
    while {cache.set_of(c, line) for c, line in
           corner.trace_of(sc, site, ctx, base)} & taken:
        base += 0x1000
        assert base < start + 2 * corner.SET_SPAN, "no base avoids the sets"
    return base


def test_warm_rt_idle(sc):
    """An idle real-time context stays warm while another site's swap evicts
    its lines from a full cache. Its next real-time job touches them back at
    acceptance and meets another site's real-time job within L_RT. A new
    real-time context whose window commits before its touch ends is ready
    only once the touch is answered."""
    build = sc.build
    rt_pulses = 3
    size = build.tmpl_bytes
    base_rt = WARM_REGION
    fillers = [(1, 0), (1, 1), (1, 2), (2, 0), (2, 1), (2, 2), (2, 3)]
    replacer = (1, 3)
    bases = [corner.same_sets(sc, site, ctx, (0, 1, base_rt),
                              WARM_REGION + corner.SET_SPAN * (k + 1))
             for k, (site, ctx) in enumerate(fillers + [replacer])]
    base_unused = WARM_REGION + corner.SET_SPAN * 12 + 0x1000
    base_rival = other_half(sc, 3, 0, [(0, 1, base_rt)],
                            WARM_REGION + corner.SET_SPAN * 14)
    base_fresh = other_half(sc, 0, 2, [(0, 1, base_rt)],
                            WARM_REGION + corner.SET_SPAN * 16)
    shapes = {site: g.SHAPES[site] for site in range(4)}

    rt_gap = 30
    centres0 = g.pulse_centres(1, rt_gap, first_beat=20) + \
        g.pulse_centres(rt_pulses, rt_gap, first_beat=400 + 20) + \
        g.pulse_centres(1, rt_gap, first_beat=800 + 20)
    stream0, windows0, threshold0 = corner.stream_for(sc, 0, centres0,
                                                      shapes[0])
    names0 = corner.parts(sc, 0, stream0, (400, 800))
    centres1 = g.pulse_centres(1, 30, first_beat=20) + \
        g.pulse_centres(1, 30, first_beat=400 + 20)
    stream1, windows1, threshold1 = corner.stream_for(sc, 1, centres1,
                                                      shapes[1])
    names1 = corner.parts(sc, 1, stream1, (400,))
    stream2, windows2, threshold2 = corner.stream_for(
        sc, 2, g.pulse_centres(1, 30, first_beat=20), shapes[2])
    sc.stream_file(2, stream2)
    centres3 = g.pulse_centres(rt_pulses, rt_gap, first_beat=20)
    stream3, windows3, threshold3 = corner.stream_for(sc, 3, centres3,
                                                      shapes[3])
    sc.stream_file(3, stream3)

    rt_template = g.template_for(build, 30, shapes[0])
    rt_id = corner.add_template(sc, base_rt, rt_template)
    fresh_template = g.template_for(build, 33, shapes[0])
    fresh_id = corner.add_template(sc, base_fresh, fresh_template)
    rival_template = g.template_for(build, 31, shapes[3])
    rival_id = corner.add_template(sc, base_rival, rival_template)
    templates = [g.template_for(build, 26 + 2 * k, shapes[1 if k < 3 else 2])
                 for k in range(len(fillers))]
    templates.append(g.template_for(build, 35, shapes[1]))
    ids = [corner.add_template(sc, base, template)
           for base, template in zip(bases, templates)]

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    corner.site_setup(sc, 0, threshold0)
    rt = corner.configure(sc, 0, 1, base_rt, span=4)
    fresh = corner.configure(sc, 0, 2, base_fresh, span=4)
    corner.site_setup(sc, 1, threshold1)
    corner.site_setup(sc, 2, threshold2)
    corner.site_setup(sc, 3, threshold3)
    rival = corner.configure(sc, 3, 0, base_rival, span=4)
    cfgs = [corner.configure(sc, site, ctx, base, span=3)
            for (site, ctx), base in zip(fillers, bases)]
    cfgs.append(corner.configure(sc, replacer[0], replacer[1], base_unused,
                                 span=3))
    model = sm.WarmCache(build)
    owner = {key: corner.global_ctx(sc, *key)
             for key in fillers + [replacer, (0, 1), (0, 2), (3, 0)]}
    model.write_base(owner[0, 1], base_rt)
    model.write_base(owner[0, 2], base_fresh)
    model.write_base(owner[3, 0], base_rival)
    for key, base in zip(fillers, bases):
        model.write_base(owner[key], base)
    model.write_base(owner[replacer], base_unused)

    sc.note("real-time job on a cold context, touched at acceptance")
    first = sc.add_job(0, 1, 1, rt=True, tag=RT_IDLE_TAG)
    sc.kick(0)
    corner.job_active(sc, 0, 1)
    corner.fill_wait(sc, base_rt, tmpl_lines(build))
    sc.cmd("WAIT", 200)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    corner.play(sc, 0, names0[0])
    corner.job_idle(sc, 0, 1)
    model.activate(owner[0, 1], rt=True)
    model.run(owner[0, 1], model.dispatch(owner[0, 1]))

    sc.note("seven other templates fill the remaining ways of its sets")
    filler_jobs = [sc.add_job(site, ctx, 1) for site, ctx in fillers]
    for site in (1, 2):
        sc.kick(site)
    for site, ctx in fillers:
        corner.job_active(sc, site, ctx)
    sc.write(sm.reg_site(1, "CAP_CTRL"), 1)
    corner.play(sc, 1, names1[0])
    g.start_streams(sc, [2])
    for site, ctx in fillers:
        corner.job_idle(sc, site, ctx)
    for key in fillers:
        model.activate(owner[key])
    for key in fillers:
        model.run(owner[key], model.dispatch(owner[key]))

    sc.note("the rival site's real-time context warms up while idle")
    rival_job = sc.add_job(3, 0, rt_pulses, rt=True, tag=RT_IDLE_TAG | 3)
    sc.kick(3)
    corner.job_active(sc, 3, 0)
    corner.fill_wait(sc, base_rival, tmpl_lines(build))
    model.activate(owner[3, 0], rt=True)

    sc.note("site 1 swaps a template, whose touch evicts the idle one")
    corner.swap(sc, replacer[0], replacer[1], bases[-1], 2)
    model.write_base(owner[replacer], bases[-1])
    replace_job = sc.add_job(replacer[0], replacer[1], 1)
    sc.kick(1)
    corner.job_active(sc, *replacer)
    corner.play(sc, 1, names1[1])
    corner.job_idle(sc, *replacer)
    model.activate(owner[replacer])
    model.run(owner[replacer], model.dispatch(owner[replacer]))
    assert all(model.cache.lookup(owner[0, 1], line) is None
               for line in model.lines(base_rt)), "the model kept the lines"

    sc.note("a real-time job on the idle context beside the rival's")
    second = sc.add_job(0, 1, rt_pulses, rt=True, tag=RT_IDLE_TAG | 1)
    sc.kick(0)
    corner.job_active(sc, 0, 1)
    corner.fill_wait(sc, base_rt, 2 * tmpl_lines(build))
    sc.cmd("WAIT", 200)
    sc.cmd("SRCWAIT", 0)
    sc.cmd("SRC", 0, names0[1], 0)
    sc.write(sm.reg_site(3, "CAP_CTRL"), 1)
    sc.cmd("SRC", 3, "stream3.txt", 0)
    corner.job_idle(sc, 0, 1)
    corner.job_idle(sc, 3, 0)
    model.activate(owner[0, 1], rt=True)
    for _ in range(rt_pulses):
        model.run(owner[0, 1], model.dispatch(owner[0, 1]))
    for _ in range(rt_pulses):
        model.run(owner[3, 0], model.dispatch(owner[3, 0]))

    sc.note("a cold real-time context whose window commits mid-touch")
    sc.cmd("MTLAT", SLOW_FILL)
    third = sc.add_job(0, 2, 1, rt=True, tag=RT_IDLE_TAG | 2)
    sc.kick(0)
    corner.job_active(sc, 0, 2)
    corner.play(sc, 0, names0[2])
    corner.fill_wait(sc, base_fresh, tmpl_lines(build), 100000)
    sc.cmd("TMARK", 1)
    corner.job_idle(sc, 0, 2, 100000)
    model.activate(owner[0, 2], rt=True)
    model.run(owner[0, 2], model.dispatch(owner[0, 2]))
    sc.cycles = 200000
    sc.cmd("WAITREC", 20000)

    expect = corner.expect_job
    expect(sc, first, windows0[:1], [[(rt_template, rt_id, 1)]], rt, rt=True)
    expect(sc, second, windows0[1:1 + rt_pulses],
           [[(rt_template, rt_id, 1)]] * rt_pulses, rt, rt=True)
    expect(sc, third, windows0[1 + rt_pulses:],
           [[(fresh_template, fresh_id, 1)]], fresh, rt=True)
    expect(sc, rival_job, windows3, [[(rival_template, rival_id, 1)]] *
           rt_pulses, rival, rt=True)
    site_windows = {1: windows1[:1], 2: windows2}
    for job, template, tid, cfg in zip(filler_jobs, templates, ids, cfgs):
        expect(sc, job, site_windows[job.site], [[(template, tid, 1)]], cfg)
    expect(sc, replace_job, windows1[1:], [[(templates[-1], ids[-1], 2)]],
           cfgs[-1])

    sc.note("fills of the touches, the evicted template twice")
    for base in (base_rt, base_rival, base_fresh):
        corner.expect_fills(sc, base, model.misses(base, base + size))
    assert len(model.misses(base_rt, base_rt + size)) == \
        2 * tmpl_lines(build)
    sc.note("one other real-time site, so L_RT with k = 1")
    for tag in (RT_IDLE_TAG | 1, RT_IDLE_TAG | 3):
        sc.cmd("DEADLINE", "ffffffff", "%x" % tag,
               corner.own_work(sc, rt_pulses, rt.mode),
               corner.latency_limit(sc, rt_pulses, rt.mode, 1))
    sc.note("the cold context is ready after its last touch fill")
    sc.cmd("READYFROM", "ffffffff", "%x" % (RT_IDLE_TAG | 2), 1, 0,
           sc.cycles)
    sc.cmd("DEADLINE", "ffffffff", "%x" % (RT_IDLE_TAG | 2),
           corner.own_work(sc, 1, fresh.mode),
           corner.latency_limit(sc, 1, fresh.mode))
    sc.check_idle([0, 1, 2, 3])


# =============================================================================
# A site reset while a context of another site is cold
# =============================================================================

def test_warm_site_reset(sc):
    """Site 1 is reset and restarted with four cold contexts while two other
    sites keep the correlator busy. A cold context of site 0 then gets a job,
    and the time from its acceptance to its READY_CYCLE is held to the touch
    time of the specification, with its T_FILL for this memory model."""
    build = sc.build
    assert build.ports == 4, "the site reset touch test needs four sites"
    per_site = build.ctx_per_site
    size = build.tmpl_bytes
    latency = (20, 40)
    busy = (2, 3)
    busy_pulses = 40
    busy_spacing = 1100
    shapes = {site: g.SHAPES[site] for site in range(4)}
    bases = {}
    for site in range(4):
        for ctx in range(per_site):
            owner = site * per_site + ctx
            bases[site, ctx] = isolation.spread_base(sc, site, ctx, owner)

    streams = {}
    for site in busy:
        centres = g.pulse_centres(busy_pulses, busy_spacing,
                                  first_beat=20 + 300 * site)
        streams[site] = corner.stream_for(sc, site, centres, shapes[site])
        sc.stream_file(site, streams[site][0])
    victim_centres = g.pulse_centres(4, 60, first_beat=20) + \
        g.pulse_centres(1, 60, first_beat=3000)
    victim_stream, victim_windows, victim_threshold = corner.stream_for(
        sc, 1, victim_centres, shapes[1])
    victim_names = corner.parts(sc, 1, victim_stream, (2000,))
    cold_stream, cold_windows, cold_threshold = corner.stream_for(
        sc, 0, g.pulse_centres(1, 30, first_beat=20), shapes[0])
    sc.stream_file(0, cold_stream)
    templates = {}
    for site in range(4):
        for ctx in range(per_site if site == 1 else 1):
            template = g.template_for(build, 27 + 2 * ctx, shapes[site])
            templates[site, ctx] = (template, corner.add_template(
                sc, bases[site, ctx], template))

    sc.note("setup")
    sc.cmd("MEMCFG", latency[0], latency[1], 0, 0)
    g.global_setup(sc)
    cfgs = {}
    corner.site_setup(sc, 0, cold_threshold)
    cfgs[0, 0] = corner.configure(sc, 0, 0, bases[0, 0], span=3)
    corner.site_setup(sc, 1, victim_threshold, cq_entries=32)
    for ctx in range(per_site):
        cfgs[1, ctx] = corner.configure(sc, 1, ctx, bases[1, ctx], span=3)
    for site in busy:
        corner.site_setup(sc, site, streams[site][2], cq_entries=64)
        cfgs[site, 0] = corner.configure(sc, site, 0, bases[site, 0], span=3)

    sc.note("two busy sites and site 1 with work in flight")
    busy_jobs = [sc.add_job(site, 0, busy_pulses, tag=RESET_TAG | site << 16)
                 for site in busy]
    doomed = [sc.add_job(1, ctx, 4, tag=RESET_TAG | 1 << 16 | ctx)
              for ctx in range(per_site)]
    for site in (1,) + busy:
        sc.kick(site)
    for site in busy:
        corner.job_active(sc, site, 0)
    for ctx in range(per_site):
        corner.job_active(sc, 1, ctx)
    g.start_streams(sc, busy)
    sc.write(sm.reg_site(1, "CAP_CTRL"), 1)
    corner.play(sc, 1, victim_names[0])
    sc.cmd("WAIT", 3000)

    sc.note("site 1 reset, restarted cold, then a cold context of site 0")
    sc.cmd("SRSTART", 1)
    sc.cmd("SRWAIT", 1, RESET_LIMIT, 0, "%x" % sm.reg_site(1, "DQ_BASE_LO"),
           0)
    sc.setup_site(1, victim_threshold, build.win, build.win // 2,
                  dq_entries=8, cq_entries=32, ring_offset=0x8000)
    for ctx in range(per_site):
        corner.configure(sc, 1, ctx, bases[1, ctx], span=3)
    restarted = [sc.add_job(1, ctx, 1, tag=RESET_TAG | 1 << 16 | 0x10 | ctx)
                 for ctx in range(per_site)]
    sc.kick(1)
    sc.cmd("ARMARK", 0)
    sc.cmd("TMARK", 0)
    cold_job = sc.add_job(0, 0, 1, tag=RESET_TAG | 0x20)
    sc.kick(0)
    sc.cmd("WAITAR", "%x" % bases[0, 0], "%x" % (bases[0, 0] + size),
           RESET_LIMIT)
    sc.cmd("ARMARK", 2)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    sc.cmd("SRC", 0, "stream0.txt", 0)
    corner.fill_wait(sc, bases[0, 0], tmpl_lines(build))
    ranges = []
    for ctx in range(per_site):
        ranges += ["%x" % bases[1, ctx], "%x" % (bases[1, ctx] + size)]
    sc.note("site 1 touched beside the cold context's touch")
    sc.cmd("FILLSPAN", 2, 1, per_site * tmpl_lines(build), per_site,
           *ranges)
    sc.cmd("ARMARK", 1)
    corner.job_idle(sc, 0, 0, 100000)
    sc.write(sm.reg_site(1, "CAP_CTRL"), 1)
    corner.play(sc, 1, victim_names[1])
    for ctx in range(per_site):
        corner.job_idle(sc, 1, ctx, 100000)
    for site in busy:
        corner.job_idle(sc, site, 0, 200000)
    sc.cycles = 300000
    sc.cmd("WAITREC", 20000)

    for job in doomed:
        expect_aborted(sc, job, victim_windows[:4], templates[1, job.ctx][0],
                       templates[1, job.ctx][1], cfgs[1, job.ctx])
    for job in restarted:
        corner.expect_job(sc, job, victim_windows[4:],
                          [[(templates[1, job.ctx][0],
                             templates[1, job.ctx][1], 1)]],
                          cfgs[1, job.ctx], seqs=[0])
    corner.expect_job(sc, cold_job, cold_windows,
                      [[(templates[0, 0][0], templates[0, 0][1], 1)]],
                      cfgs[0, 0])
    for job, site in zip(busy_jobs, busy):
        corner.expect_job(sc, job, streams[site][1],
                          [[(templates[site, 0][0], templates[site, 0][1],
                             1)]] * busy_pulses, cfgs[site, 0])

    sc.note("every line of the cold template filled once by its touch")
    fill_count(sc, 0, bases[0, 0], tmpl_lines(build))
    for ctx in range(per_site):
        fill_count(sc, 0, bases[1, ctx], tmpl_lines(build))
    sc.note("site 1 still touching when the cold context's touch ends")
    sc.cmd("FILLSPAN", 1, 1, per_site * tmpl_lines(build), per_site,
           *ranges)
    figure = touch_figure(sc)
    sc.note("acceptance to ready within TMPL_LINES x NUM_PORTS x (T_FILL + 8)")
    sc.cmd("READYFROM", "ffffffff", "%x" % cold_job.tag, 0,
           tmpl_lines(build), figure)
    sc.check_idle([0, 1] + list(busy))


# =============================================================================
# Swap between dispatch and first fetch
# =============================================================================

def old_gen_limit(build):
    """Latest record of a pulse dispatched before a TMPL_BASE write: the
    running pulse and the one in the next slot, each with its switch, their
    drain and the ring write."""
    return 2 * (build.w_exh + sm.SWITCH_MAX) + 2 * sm.DRAIN_MAX


def dispatch_sweep(sc, rt, first_pair, delays, windows, names, latched,
                   bases, shape, mark_base):
    build = sc.build
    for k, delay in enumerate(delays):
        pair = first_pair + k
        old_gen = 2 * pair + 1
        old_base, new_base = bases[pair]
        if pair:
            corner.swap(sc, 0, 0, old_base, old_gen)
        job = sc.add_job(0, 0, 2, rt=rt, tag=DISPATCH_TAG | pair)
        sc.kick(0)
        corner.job_active(sc, 0, 0)
        corner.fill_wait(sc, old_base, tmpl_lines(build), TOUCH_LIMIT)
        sc.cmd("WAIT", DISPATCH_FILL + 200)
        corner.play(sc, 0, names[pair])
        sc.cmd("WAIT", delay)
        corner.swap(sc, 0, 0, new_base, old_gen + 1, wait=False)
        sc.cmd("TMARK", mark_base + 100 + pair)
        corner.fill_wait(sc, new_base, tmpl_lines(build), TOUCH_LIMIT)
        sc.cmd("TMARK", mark_base + pair)
        corner.swap_done(sc, 0, 0, old_gen + 1)
        corner.job_idle(sc, 0, 0, TOUCH_LIMIT)

        old_template = g.template_for(build, 28 + 0.4 * pair, shape)
        new_template = g.template_for(build, 35 - 0.4 * pair, shape)
        old = (old_template, corner.add_template(sc, old_base, old_template),
               old_gen)
        new = (new_template, corner.add_template(sc, new_base, new_template),
               old_gen + 1)
        late = windows[2 * pair + 1]
        assert differs(late, old_template, new_template, latched)
        corner.expect_job(sc, job, windows[2 * pair:2 * pair + 2],
                          [[old, new], [old, new]], latched, rt=rt)
        sc.cmd("WAITTAG", "ffffffff", "%x" % job.tag, 20000)
        for index in range(2):
            sc.cmd("GENAFTER", 0, "%x" % job.tag, index, old_gen + 1,
                   mark_base + pair, build.w_exh)
            sc.cmd("GENBEFORE", 0, "%x" % job.tag, index, old_gen,
                   mark_base + 100 + pair, old_gen_limit(build))


def test_warm_swap_dispatch(sc):
    """Swaps swept over the time the next pulse is dispatched and first
    fetched, for background and real-time jobs.

    A pulse reports the generation its context was warm on at dispatch. One
    that reports the new generation was dispatched after the write, so after
    the touch of the new base was answered, and its record comes at least
    one pulse of work after the last fill of that touch was issued.
    """
    build = sc.build
    shape = g.SHAPES[2]
    delays = tuple(range(0, 96, 6))
    spacing = 800
    pairs = 2 * len(delays)
    bases = [(WARM_REGION + 0x2000 * k, WARM_REGION + 0x2000 * k + 0x1000)
             for k in range(pairs)]
    centres = []
    for pair in range(pairs):
        centres += g.pulse_centres(2, 30, first_beat=spacing * pair + 20)
    stream, windows, threshold = corner.stream_for(sc, 0, centres, shape)
    names = corner.parts(sc, 0, stream,
                         [spacing * k for k in range(1, pairs)])

    sc.note("setup, fills slow enough that a touch outlasts a pulse")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    sc.cmd("MTLAT", DISPATCH_FILL)
    g.global_setup(sc)
    corner.site_setup(sc, 0, threshold, cq_entries=64)
    latched = corner.configure(sc, 0, 0, bases[0][0], span=3)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)

    sc.note("background pairs, then real-time pairs")
    dispatch_sweep(sc, False, 0, delays, windows, names, latched, bases,
                   shape, 100)
    dispatch_sweep(sc, True, len(delays), delays, windows, names, latched,
                   bases, shape, 100)
    sc.cycles = 2 * len(delays) * 3 * TOUCH_LIMIT
    sc.cmd("WAITREC", 20000)
    sc.note("the sweep reaches pulses dispatched after the write")
    sc.cmd("GENCOUNT", 2)
    sc.note("and pulses dispatched before it")
    sc.cmd("GENOLD", 2)
    sc.check_idle([0])
    sc.check_capture(0, 2 * pairs, 2 * pairs)


# =============================================================================
# A poisoned template caught by the touch
# =============================================================================

def test_touch_poison(sc):
    """One line of a template answers SLVERR. The touch of the cold context
    meets it while the job's windows are committed and another site keeps
    the correlator busy, and the job ends POISONED with no pulse run. The
    context is then cold, and its next job fills every line again. A job of
    another cold context then times out without windows, its watchdog
    counting only from the end of the touch, and the context stays warm, so
    the job after it fills nothing."""
    build = sc.build
    shape = g.SHAPES[0]
    size = build.tmpl_bytes
    base = WARM_REGION
    base_busy = WARM_REGION + 0x3000
    bad_line = base + 40 * LINE_BYTES
    base_timed = WARM_REGION + 0x1000
    watchdog = 2
    centres = g.pulse_centres(2, 30, first_beat=20) + \
        g.pulse_centres(2, 30, first_beat=600 + 20) + \
        g.pulse_centres(1, 30, first_beat=1200 + 20)
    stream, windows, threshold = corner.stream_for(sc, 0, centres, shape)
    names = corner.parts(sc, 0, stream, (600, 1200))
    busy_pulses = 16
    busy_stream, busy_windows, busy_threshold = corner.stream_for(
        sc, 1, g.pulse_centres(busy_pulses, 100, first_beat=20), g.SHAPES[1])
    sc.stream_file(1, busy_stream)
    template = g.template_for(build, 30, shape)
    template_id = corner.add_template(sc, base, template)
    timed_template = g.template_for(build, 34, shape)
    timed_id = corner.add_template(sc, base_timed, timed_template)
    busy_templates = [g.template_for(build, 29 + 3 * k, g.SHAPES[1])
                      for k in range(2)]
    busy_ids = [corner.add_template(sc, base_busy + 0x1000 * k, template)
                for k, template in enumerate(busy_templates)]

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    sc.cmd("MTLAT", 100)
    g.global_setup(sc)
    corner.site_setup(sc, 0, threshold)
    latched = corner.configure(sc, 0, 0, base, span=3)
    timed_cfg = corner.configure(sc, 0, 1, base_timed, span=3)
    corner.site_setup(sc, 1, busy_threshold, cq_entries=32)
    busy_cfgs = [corner.configure(sc, 1, k, base_busy + 0x1000 * k, span=3)
                 for k in range(2)]
    sc.cmd("MEMERR", "%x" % bad_line, "%x" % (bad_line + LINE_BYTES),
           g.RESP_SLVERR)
    sc.cmd("ERRALLOW", 0)

    sc.note("the busy site first, then the poisoned job with its windows")
    busy_jobs = [sc.add_job(1, k, busy_pulses, tag=POISON_TAG | 1 << 16 | k)
                 for k in range(2)]
    sc.kick(1)
    for k in range(2):
        corner.job_active(sc, 1, k)
    sc.cmd("WAIT", 3000)
    g.start_streams(sc, [1])
    sc.cmd("WAIT", 1500)
    sc.cmd("TMARK", 0)
    sc.cmd("ARMARK", 3)
    poisoned = sc.add_job(0, 0, 2, tag=POISON_TAG)
    sc.kick(0)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)
    corner.play(sc, 0, names[0])
    sc.cmd("WAITTAG", "ffffffff", "%x" % POISON_TAG, 100000)
    sc.cmd("TMARK", 1)
    expect_poisoned(sc, poisoned)

    # A pulse dispatched after the touch would miss on the bad line, which
    # was never installed, and fetch it a second time
    sc.note("the touch reached the bad line, and no line was read twice")
    sc.cmd("FILLSPAN", 3, (bad_line - base) // LINE_BYTES + 1,
           tmpl_lines(build), 1, "%x" % base, "%x" % (base + size))
    sc.read(sm.reg_ctx(0, 0, "CTX_STATUS"), 0x100, 0xFF07)
    sc.read(sm.reg_site(0, "ERR_CAUSE"), sm.ERR_POISON)
    sc.read(sm.reg_stat(0, 0, "STAT_PULSES"), 0)
    sc.read(sm.reg_global("SEG_USED", 0), 0, 0x1FF)
    sc.write(sm.reg_site(0, "ERR_CAUSE"), sm.ERR_POISON)
    sc.read(sm.reg_site(0, "ERR_CAUSE"), 0)

    sc.note("the error gone, the cold context touched again in full")
    sc.cmd("ERRCLR")
    sc.cmd("ARMARK", 1)
    model = sm.WarmCache(build)
    ctx = corner.global_ctx(sc, 0, 0)
    model.write_base(ctx, base)
    model.activate(ctx, error=40)
    mark = len(model.log)
    again = sc.add_job(0, 0, 2, tag=POISON_TAG | 1)
    sc.kick(0)
    corner.job_active(sc, 0, 0)
    corner.play(sc, 0, names[1])
    corner.job_idle(sc, 0, 0, 100000)
    for k in range(2):
        corner.job_idle(sc, 1, k, 100000)
    model.activate(ctx)
    for _ in range(2):
        model.run(ctx, model.dispatch(ctx))
    fill_count(sc, 1, base, len(model.misses(base, base + size, mark)))
    corner.expect_job(sc, again, windows[2:4], [[(template, template_id,
                                                 1)]] * 2, latched)
    for job, template, tid, cfg in zip(busy_jobs, busy_templates, busy_ids,
                                       busy_cfgs):
        corner.expect_job(sc, job, busy_windows, [[(template, tid, 1)]] *
                          busy_pulses, cfg)

    sc.note("a cold context times out on its watchdog after its touch")
    sc.cmd("MTLAT", SLOW_FILL)
    sc.cmd("ARMARK", 2)
    timed_ctx = corner.global_ctx(sc, 0, 1)
    model.write_base(timed_ctx, base_timed)
    timed = sc.add_job(0, 1, 1, watchdog=watchdog, tag=POISON_TAG | 2)
    sc.kick(0)
    corner.job_active(sc, 0, 1)
    corner.fill_wait(sc, base_timed, tmpl_lines(build), TOUCH_LIMIT)
    sc.cmd("TMARK", 2)
    corner.job_idle(sc, 0, 1, TOUCH_LIMIT)
    model.activate(timed_ctx)
    model.timeout(timed_ctx)
    words = sm.encode_job_record(1, timed.tag, sm.JOB_TIMEOUT)
    sc.expect(0, words, [g.MASK32] * 4 + [0, 0, g.MASK32, 0x7FFFFFFF])
    # The context turns warm when the last touch fill returns, at most one
    # slow fill after the mark, and the record follows within 128 cycles
    last_fill = SLOW_FILL + 30 + 4
    earliest = sm.watchdog_expiry(0, watchdog, [(0, 0)])
    latest = sm.watchdog_expiry(0, watchdog, [(0, last_fill)]) + 128
    # The context goes idle before its record reaches the ring
    sc.cmd("WAITTAG", "ffffffff", "%x" % timed.tag, TOUCH_LIMIT)
    sc.cmd("SPANFROM", "ffffffff", "%x" % timed.tag, 2, earliest, latest, 0)
    sc.read(sm.reg_site(0, "ERR_CAUSE"), sm.ERR_TIMEOUT)
    sc.write(sm.reg_site(0, "ERR_CAUSE"), sm.ERR_TIMEOUT)

    sc.note("the timed-out context is still warm, so nothing is filled")
    after = sc.add_job(0, 1, 1, tag=POISON_TAG | 3)
    sc.kick(0)
    corner.job_active(sc, 0, 1)
    corner.play(sc, 0, names[2])
    corner.job_idle(sc, 0, 1, TOUCH_LIMIT)
    mark = len(model.log)
    assert model.activate(timed_ctx) is None
    model.run(timed_ctx, model.dispatch(timed_ctx))
    assert not model.misses(base_timed, base_timed + size, mark)
    fill_count(sc, 2, base_timed, tmpl_lines(build))
    corner.expect_job(sc, after, windows[4:], [[(timed_template, timed_id,
                                                 1)]], timed_cfg)
    sc.cycles = 300000
    sc.cmd("WAITREC", 20000)
    sc.read(sm.reg_stat(0, 0, "STAT_PULSES"), 2)
    sc.note("the busy site kept the correlator while the touch ran")
    sc.cmd("TAKEN", 1, "fffffff0", "%x" % (POISON_TAG | 1 << 16), 0, 1,
           build.w_exh, 0, build.w_exh // 2)
    sc.check_idle([0, 1])
    sc.check_capture(0, 5, 5)


# =============================================================================
# A bad device: every job of one site aborted, over and over
# =============================================================================

BAD_SITE = 3
BAD_RT_SITE = 2
BAD_RT_CTX = 2
BAD_POISON_CTX = 0
BAD_TIMEOUT_CTX = 1
BAD_PERIOD = 6000
BAD_WARMUP = 25000
BAD_SPAN = 250000
BAD_LONG_WARMUP = 100000
BAD_LONG_SPAN = 1000000
BAD_MARGIN = 0.015
BAD_PRELOAD = 6
BAD_WATCHDOG = 1
BAD_MASK = 0xF0FF000F
BAD_RT_GAP = 1000


def bad_contexts(site):
    if site == BAD_RT_SITE:
        return [0, BAD_RT_CTX]
    if site == BAD_SITE:
        return [BAD_POISON_CTX, BAD_TIMEOUT_CTX]
    return [0, 1]


def bad_plan(sc, site, end_beat, rt_margin):
    """A stream that keeps the site's two contexts slightly ahead of a third
    of the correlator, after a few windows queued at the start.

    The real-time context takes one single-pulse job a window, and a job is
    accepted only when an earlier one of its context has finished, so the
    queued windows of that site come one real-time pulse apart. That
    context is served first, so the site's background context falls behind
    by the shortfall of both, and rt_margin sets the site's own margin.
    """
    build = sc.build
    margin = rt_margin if site == BAD_RT_SITE else BAD_MARGIN
    spacing = int(2 * (build.w_exh + 2) * 3 * (1 - margin))
    gap = BAD_RT_GAP if site == BAD_RT_SITE else isolation.BURST_GAP
    first = 64 + 97 * site
    centres = g.pulse_centres(BAD_PRELOAD, gap, first_beat=first)
    beat = first + BAD_PRELOAD * gap + spacing
    while beat < end_beat:
        centres.append(beat * sm.LANES + 3)
        beat += spacing
    return site_tests.Plan(sc, site, centres)


def bad_ring(entries):
    """Descriptor ring entries for every descriptor a site posts at once.

    The host writes descriptors without waiting for room, and site 3 keeps
    all of its jobs queued in the run without the fault.
    """
    for size in (128, 512):
        if entries + 2 <= size:
            return size
    raise AssertionError("%d descriptors outgrow the ring" % entries)


def test_bad_device(sc, warmup=BAD_WARMUP, span=BAD_SPAN,
                    rt_margin=BAD_MARGIN):
    """Site 3's device is bad: each of its jobs ends by a poisoned touch or
    by its watchdog, over and over, while sites 0 to 2 are backlogged and
    site 2 runs a real-time job on every window. The same stimulus runs
    first without the fault, and every record of sites 0 to 2 may come at
    most one lag group later with it. Site 3 captures nothing, so its jobs
    take no correlator cycle in either run."""
    build = sc.build
    assert build.ports == 4, "the bad device test needs four sites"
    observed = [0, 1, 2]
    end_beat = warmup + span + 20000
    plans = {site: bad_plan(sc, site, end_beat, rt_margin)
             for site in observed}
    for site in observed:
        for ctx in bad_contexts(site):
            plans[site].template(sc, ctx, 28 + 4 * ctx)
    victim_templates = {ctx: g.template_for(build, 30 + 3 * ctx,
                                            g.SHAPES[BAD_SITE])
                        for ctx in bad_contexts(BAD_SITE)}
    poisoned_base = site_tests.template_base(sc, BAD_SITE, BAD_POISON_CTX)
    bad_line = poisoned_base + 20 * LINE_BYTES
    rounds = (end_beat - 2000) // BAD_PERIOD
    dq_entries = bad_ring(max(2 * rounds,
                              len(plans[BAD_RT_SITE].windows) + 1))
    sc.cycles = end_beat + 60000

    for phase in (site_tests.CLEAN, site_tests.FAULTY):
        sc.note("phase %d: setup" % phase)
        if phase == site_tests.FAULTY:
            sc.cmd("MEMERR", "%x" % bad_line, "%x" % (bad_line + LINE_BYTES),
                   g.RESP_SLVERR)
            sc.cmd("ERRALLOW", BAD_SITE)
        sc.contexts.clear()
        sc.cmd("FILLMARK")
        sc.cmd("MEMCFG", site_tests.MEM_LATENCY, site_tests.MEM_LATENCY, 0,
               0)
        g.global_setup(sc)
        offset = site_tests.RING_OFFSETS[phase]
        for site in observed:
            plan = plans[site]
            sc.setup_site(site, plan.threshold, plan.holdoff, plan.pre,
                          dq_entries=dq_entries, cq_entries=256,
                          ring_offset=offset)
            for ctx in bad_contexts(site):
                mode = sm.MODE_EXHAUSTIVE
                sc.setup_context(site, ctx, plan.templates[ctx], mode, 3,
                                 base=isolation.spread_base(
                                     sc, site, ctx, site * 4 + ctx))
        sc.setup_site(BAD_SITE, None, dq_entries=dq_entries, cq_entries=256,
                      ring_offset=offset)
        for ctx in bad_contexts(BAD_SITE):
            sc.setup_context(BAD_SITE, ctx, victim_templates[ctx],
                             base=site_tests.template_base(sc, BAD_SITE,
                                                           ctx))

        sc.note("observed sites: background jobs, real-time jobs on site 2")
        jobs = {}
        for site in observed:
            count = len(plans[site].windows)
            jobs[site] = []
            for ctx in bad_contexts(site):
                if site == BAD_RT_SITE and ctx == BAD_RT_CTX:
                    jobs[site] += [site_tests.add_job(
                        sc, phase, site, ctx, 1, 1 + k, rt=True)
                        for k in range(count)]
                else:
                    jobs[site].append(site_tests.add_job(
                        sc, phase, site, ctx, count, 0))
            sc.kick(site)
        for site in observed:
            for ctx in bad_contexts(site):
                site_tests.active(sc, site, ctx)

        # Every template touched before the streams, so that the first
        # real-time jobs claim the first windows
        for site in observed:
            for ctx in bad_contexts(site):
                corner.fill_wait(sc, isolation.spread_base(
                    sc, site, ctx, site * 4 + ctx), tmpl_lines(build))
        sc.cmd("WAIT", 500)
        site_tests.start(sc, phase, plans, observed)
        sc.cmd("WAIT", 1000)

        sc.note("the bad device's jobs, a pair every period")
        victim_jobs = []
        serial = 0
        for _ in range(rounds):
            for ctx in (BAD_POISON_CTX, BAD_TIMEOUT_CTX):
                watchdog = BAD_WATCHDOG if ctx == BAD_TIMEOUT_CTX and \
                    phase == site_tests.FAULTY else 0
                victim_jobs.append(site_tests.add_job(
                    sc, phase, BAD_SITE, ctx, 1, serial, watchdog=watchdog))
                serial += 1
            sc.kick(BAD_SITE)
            if phase == site_tests.FAULTY and \
                    len(victim_jobs) == 2 * (warmup // BAD_PERIOD):
                sc.cmd("MARK")
            sc.cmd("WAIT", BAD_PERIOD)

        for site in observed:
            for job in jobs[site]:
                state = sc.context(site, job.ctx)
                if job.rt_requested:
                    index = int(job.tag >> 4 & 0xFFF) - 1
                    windows = plans[site].windows[index:index + 1]
                else:
                    windows = plans[site].windows
                site_tests.expect(sc, job, windows)
                assert state.gen == 1
        if phase == site_tests.CLEAN:
            for site in observed:
                sc.cmd("WAITTAG", "%x" % site_tests.SITE_MASK,
                       "%x" % (site_tests.PHASE_TAGS[phase] | site << 16),
                       sc.cycles)
            site_tests.next_phase(sc)
            continue

        for job in victim_jobs:
            status = sm.JOB_POISONED if job.ctx == BAD_POISON_CTX \
                else sm.JOB_TIMEOUT
            site_tests.expect(sc, job, [], status=status)
        for site in observed:
            sc.cmd("WAITTAG", "%x" % site_tests.SITE_MASK,
                   "%x" % (site_tests.PHASE_TAGS[phase] | site << 16),
                   sc.cycles)
            sc.cmd("DISTURB", site, "%x" % site_tests.SITE_MASK,
                   "%x" % (site_tests.PHASE_TAGS[site_tests.CLEAN] |
                           site << 16),
                   "%x" % (site_tests.PHASE_TAGS[phase] | site << 16),
                   site_tests.CLEAN, site_tests.FAULTY, build.group_cycles)
        site_tests.finish(sc, observed + [BAD_SITE],
                          error_sites=(BAD_SITE,))
        sc.read(sm.reg_site(BAD_SITE, "ERR_CAUSE"),
                sm.ERR_TIMEOUT | sm.ERR_POISON)

    sc.note("shares of the backlogged sites with the fault")
    parts = []
    for site in observed:
        parts += [site, 64, build.w_exh]
    sc.cmd("SHARE", 0, span, isolation.SHARE_PERMILLE, len(observed),
           *parts)
    sc.note("every real-time job of both runs within L_RT")
    sc.cmd("RTBOUND", "%x" % BAD_MASK,
           "%x" % (site_tests.PHASE_TAGS[site_tests.CLEAN] |
                   BAD_RT_SITE << 16 | BAD_RT_CTX),
           build.w_exh, sm.QUANTUM + sm.DRAIN_MAX,
           2 * len(plans[BAD_RT_SITE].windows), 0)


TESTS = {
    "warm_swap_touch": test_warm_swap_touch,
    "warm_all_cold": test_warm_all_cold,
    "warm_rt_idle": test_warm_rt_idle,
    "warm_site_reset": test_warm_site_reset,
    "warm_swap_dispatch": test_warm_swap_dispatch,
    "touch_poison": test_touch_poison,
    "bad_device": test_bad_device,
    "bad_device_long": lambda sc: test_bad_device(
        sc, BAD_LONG_WARMUP, BAD_LONG_SPAN, BAD_MARGIN / 2),
}
