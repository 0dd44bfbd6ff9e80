# =============================================================================
# tests_cache.py : context-private template lines at the top level
# =============================================================================

import gen_top as g
import saw_model as sm
import tests_corner as c

SHARED_REGION = 0x00_7000_0000
PREEMPT_TAG = 0x51000000
WARM_TAG = 0x71000000
BURST_TAG = 0x72000000


# =============================================================================
# Helpers
# =============================================================================

def addresses(fills, base, size):
    return [line * c.LINE_BYTES for _, line in fills
            if base <= line * c.LINE_BYTES < base + size]


def per_set(cache, fills, ctx):
    counts = {}
    for owner, line in fills:
        if owner == ctx:
            set_index = cache.set_of(ctx, line)
            counts[set_index] = counts.get(set_index, 0) + 1
    return counts


def expect_bound(sc, cache, trace, with_fills, alone_fills, intruder):
    """Misses of a preempted context per set, at most its misses alone plus
    the distinct lines the preempting context accessed in that set."""
    ctx = trace[0][0]
    misses = per_set(cache, with_fills, ctx)
    alone = per_set(cache, alone_fills, ctx)
    touched = {}
    for owner, line in set(intruder):
        set_index = cache.set_of(owner, line)
        touched[set_index] = touched.get(set_index, 0) + 1
    groups = {}
    for _, line in trace:
        groups.setdefault(cache.set_of(ctx, line), set()).add(line)
    for set_index, lines in sorted(groups.items()):
        limit = alone.get(set_index, 0) + touched.get(set_index, 0)
        assert misses.get(set_index, 0) <= limit, \
            "the model misses the preemption bound in set %d" % set_index
        sc.cmd("FILLBOUND", set_index, limit, len(lines),
               *["%x" % (line * c.LINE_BYTES) for line in sorted(lines)])


# =============================================================================
# Preemption on a template that another context of the site also uses
# =============================================================================

def test_cache_preempt(sc):
    """A real-time job preempts a background job on the same template.

    Seven other contexts fill the remaining ways of the background copy's
    sets, so the real-time touch evicts every line of that copy, and the
    background pulse that it then preempts refills each line once.
    """
    build = sc.build
    shape = g.SHAPES[0]
    bg_ctx, rt_ctx = 0, 2
    base = SHARED_REGION
    size = build.tmpl_bytes
    fillers = [(1, 0), (1, 1), (1, 2), (1, 3), (2, 0), (2, 1), (2, 2)]
    filler_bases = [c.same_sets(sc, site, ctx, (0, bg_ctx, base),
                                SHARED_REGION + c.SET_SPAN * (k + 1))
                    for k, (site, ctx) in enumerate(fillers)]

    centres = g.pulse_centres(1, 30, first_beat=40) + \
        g.pulse_centres(1, 30, first_beat=400 + 40) + \
        g.pulse_centres(1, 30, first_beat=800 + 40)
    stream, windows, threshold = c.stream_for(sc, 0, centres, shape)
    names = c.parts(sc, 0, stream, (400, 800))
    template = g.template_for(build, 31, shape)
    tid = c.add_template(sc, base, template)
    filler_streams = {}
    for site in (1, 2):
        filler_streams[site] = c.stream_for(
            sc, site, g.pulse_centres(1, 30, first_beat=40), g.SHAPES[site])
        sc.stream_file(site, filler_streams[site][0])
    filler_templates = [g.template_for(build, 26 + 2 * k,
                                       g.SHAPES[fillers[k][0]])
                        for k in range(len(fillers))]
    filler_ids = [c.add_template(sc, b, t)
                  for b, t in zip(filler_bases, filler_templates)]

    sc.note("setup, both contexts of site 0 on one template")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    sc.write(sm.reg_global("WEIGHT", 0), 255)
    c.site_setup(sc, 0, threshold)
    for site in (1, 2):
        c.site_setup(sc, site, filler_streams[site][2])
    bg = c.configure(sc, 0, bg_ctx, base, span=3)
    rt = c.configure(sc, 0, rt_ctx, base, span=5)
    filler_cfgs = [c.configure(sc, site, ctx, b, span=3)
                   for (site, ctx), b in zip(fillers, filler_bases)]
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)

    # Expected fills of each step under the model
    cache = c.new_cache(sc)
    bg_trace = c.trace_of(sc, 0, bg_ctx, base)
    rt_trace = c.trace_of(sc, 0, rt_ctx, base)
    filler_traces = [c.trace_of(sc, site, ctx, b)
                     for (site, ctx), b in zip(fillers, filler_bases)]
    first_fills = cache.fills(bg_trace)
    filler_fills = [cache.fills(trace) for trace in filler_traces]
    alone = cache.copy()
    touch_fills = cache.fills(rt_trace)
    alone_fills = alone.fills(bg_trace)
    # The preemption point is not observable, so every point, and an
    # abandon that reruns the pulse, must give the same fills
    second_fills = None
    for split in (0, 3, 4, 17, 40, 63):
        for resume in (split - split % 4, 0):
            trial = cache.copy()
            fills = trial.fills(bg_trace[:split] + rt_trace +
                                bg_trace[resume:])
            assert second_fills is None or fills == second_fills
            second_fills = fills
    assert len(alone_fills) == 0 and len(second_fills) == 64

    sc.note("the background pulse brings in its own copy")
    sc.cmd("FILLMARK")
    job_bg = sc.add_job(0, bg_ctx, 2, tag=PREEMPT_TAG | bg_ctx)
    sc.kick(0)
    c.job_active(sc, 0, bg_ctx)
    c.play(sc, 0, names[0])
    c.fill_wait(sc, base, 64)
    sc.cmd("WAIT", 2000)
    c.expect_fills(sc, base, addresses(first_fills, base, size))

    sc.note("seven contexts of sites 1 and 2 fill the other ways")
    sc.cmd("FILLMARK")
    filler_jobs = [sc.add_job(site, ctx, 1) for site, ctx in fillers]
    for site in (1, 2):
        sc.kick(site)
    for site, ctx in fillers:
        c.job_active(sc, site, ctx)
    g.start_streams(sc, [1, 2])
    for site, ctx in fillers:
        c.job_idle(sc, site, ctx)
    c.expect_fills(sc, base, [])
    for b, fills in zip(filler_bases, filler_fills):
        c.expect_fills(sc, b, addresses(fills, b, size))

    sc.note("dispatch off, the next window queued, the real-time touch")
    sc.write(sm.reg_global("CTRL"), 0)
    c.play(sc, 0, names[1])
    sc.cmd("SRCWAIT", 0)
    sc.cmd("WAIT", 300)
    sc.cmd("FILLMARK")
    job_rt = sc.add_job(0, rt_ctx, 1, rt=True, tag=PREEMPT_TAG | 0x100 |
                        rt_ctx)
    sc.kick(0)
    c.job_active(sc, 0, rt_ctx)
    c.fill_wait(sc, base, 64)
    sc.cmd("WAIT", 400)
    c.expect_fills(sc, base, addresses(touch_fills, base, size))

    sc.note("the background pulse refills on slow fills and is preempted")
    sc.cmd("FILLMARK")
    sc.cmd("MTLAT", c.SLOW_FILL)
    sc.write(sm.reg_global("CTRL"), 1)
    c.fill_wait(sc, base, 8)
    c.play(sc, 0, names[2])
    c.job_idle(sc, 0, rt_ctx)
    c.job_idle(sc, 0, bg_ctx, 100000)
    sc.cycles = 150000
    sc.cmd("WAITREC", 20000)

    c.expect_job(sc, job_bg, windows[0:2], [[(template, tid, 1)]] * 2, bg)
    c.expect_job(sc, job_rt, windows[2:3], [[(template, tid, 1)]], rt,
                 rt=True)
    filler_windows = {site: filler_streams[site][1] for site in (1, 2)}
    for job, template_k, tid_k, cfg in zip(filler_jobs, filler_templates,
                                           filler_ids, filler_cfgs):
        c.expect_job(sc, job, filler_windows[job.site],
                     [[(template_k, tid_k, 1)]], cfg)

    sc.note("each background line refilled once")
    c.expect_fills(sc, base, addresses(second_fills, base, size))
    for b in filler_bases:
        c.expect_fills(sc, b, [])
    sc.note("extra misses per set within the real-time lines of that set")
    expect_bound(sc, cache, bg_trace, second_fills, alone_fills, rt_trace)
    sc.cmd("DONEORDER", "%x" % job_rt.tag, "%x" % job_bg.tag)
    sc.cmd("DEADLINE", "ffffffff", "%x" % job_rt.tag,
           c.own_work(sc, 1, rt.mode), c.latency_limit(sc, 1, rt.mode))
    sc.check_idle([0, 1, 2])
    sc.check_capture(0, 3, 3)


# =============================================================================
# Template swap beside a sibling on the same template
# =============================================================================

def test_cache_swap_sibling(sc):
    """A swap purges the swapping context's copy and keeps its sibling's."""
    build = sc.build
    shape = g.SHAPES[2]
    swapper, sibling = 0, 2
    base_old = SHARED_REGION
    base_new = SHARED_REGION + 0x1000
    size = build.tmpl_bytes
    centres = []
    for part, count in enumerate((1, 2, 1, 1)):
        centres += g.pulse_centres(count, 30, first_beat=400 * part + 40)
    stream, windows, threshold = c.stream_for(sc, 0, centres, shape)
    names = c.parts(sc, 0, stream, (400, 800, 1200))
    template_old = g.template_for(build, 29, shape)
    template_new = g.template_for(build, 35, shape)
    id_old = c.add_template(sc, base_old, template_old)
    id_new = c.add_template(sc, base_new, template_new)

    sc.note("setup, two contexts of site 0 on one template")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    c.site_setup(sc, 0, threshold)
    swap_cfg = c.configure(sc, 0, swapper, base_old, span=3)
    sib_cfg = c.configure(sc, 0, sibling, base_old, span=5)
    sc.write(sm.reg_site(0, "CAP_CTRL"), 1)

    # Expected fills of each step under the model
    cache = c.new_cache(sc)
    old_swapper = c.trace_of(sc, 0, swapper, base_old)
    new_swapper = c.trace_of(sc, 0, swapper, base_new)
    old_sibling = c.trace_of(sc, 0, sibling, base_old)
    swap_ctx = c.global_ctx(sc, 0, swapper)
    first_fills = cache.fills(old_swapper + old_sibling)
    cache.purge(swap_ctx, base_old // c.LINE_BYTES, size // c.LINE_BYTES)
    swap_fills = cache.fills(old_sibling * 3 + new_swapper)
    cache.purge(swap_ctx, base_new // c.LINE_BYTES, size // c.LINE_BYTES)
    back_fills = cache.fills(old_swapper + old_sibling * 2)
    assert len(first_fills) == 128 and len(back_fills) == 64

    sc.note("both contexts bring in their own copies")
    sc.cmd("FILLMARK")
    warm_jobs = [sc.add_job(0, ctx, 1) for ctx in (swapper, sibling)]
    sc.kick(0)
    for ctx in (swapper, sibling):
        c.job_active(sc, 0, ctx)
    c.play(sc, 0, names[0])
    for ctx in (swapper, sibling):
        c.job_idle(sc, 0, ctx)
    c.expect_fills(sc, base_old, addresses(first_fills, base_old, size))

    sc.note("swap while the sibling's real-time pulse reads the template")
    sc.cmd("FILLMARK")
    rt_job = sc.add_job(0, sibling, 2, rt=True, tag=0x53000000)
    sc.kick(0)
    c.job_active(sc, 0, sibling)
    sc.cmd("WAIT", 400)
    c.play(sc, 0, names[1])
    sc.cmd("SRCWAIT", 0)
    sc.cmd("WAIT", 100)
    c.swap(sc, 0, swapper, base_new, 2)
    new_job = sc.add_job(0, swapper, 1, tag=0x54000000)
    sc.kick(0)
    c.job_active(sc, 0, swapper)
    c.play(sc, 0, names[2])
    c.job_idle(sc, 0, sibling)
    c.job_idle(sc, 0, swapper)
    sc.note("the sibling keeps every line, the swapper fills the new one")
    c.expect_fills(sc, base_old, addresses(swap_fills, base_old, size))
    c.expect_fills(sc, base_new, addresses(swap_fills, base_new, size))

    sc.note("swap back, the swapper refetches, the sibling still hits")
    sc.cmd("FILLMARK")
    c.swap(sc, 0, swapper, base_old, 3)
    back_job = sc.add_job(0, swapper, 1, tag=0x55000000)
    rt_again = sc.add_job(0, sibling, 1, rt=True, tag=0x56000000)
    sc.kick(0)
    c.job_active(sc, 0, swapper)
    c.job_active(sc, 0, sibling)
    sc.cmd("WAIT", 400)
    c.play(sc, 0, names[3])
    c.job_idle(sc, 0, swapper)
    c.job_idle(sc, 0, sibling)
    sc.cycles = 80000
    sc.cmd("WAITREC", 20000)
    c.expect_fills(sc, base_old, addresses(back_fills, base_old, size))
    c.expect_fills(sc, base_new, [])

    old = (template_old, id_old, 1)
    c.expect_job(sc, warm_jobs[0], windows[0:1], [[old]], swap_cfg)
    c.expect_job(sc, warm_jobs[1], windows[0:1], [[old]], sib_cfg)
    c.expect_job(sc, rt_job, windows[1:3], [[old]] * 2, sib_cfg, rt=True)
    c.expect_job(sc, new_job, windows[3:4], [[(template_new, id_new, 2)]],
                 swap_cfg)
    c.expect_job(sc, back_job, windows[4:5], [[(template_old, id_old, 3)]],
                 swap_cfg)
    c.expect_job(sc, rt_again, windows[4:5], [[old]], sib_cfg, rt=True)
    sc.note("the sibling's real-time jobs run on a resident template")
    for job, pulses in ((rt_job, 2), (rt_again, 1)):
        sc.cmd("DEADLINE", "ffffffff", "%x" % job.tag,
               c.own_work(sc, pulses, sib_cfg.mode),
               c.latency_limit(sc, pulses, sib_cfg.mode))
    sc.check_idle([0])
    sc.check_capture(0, 5, 5)


# =============================================================================
# Warm-cache utilization with every context of a site on one template
# =============================================================================

def test_throughput_shared(sc, warm=2, burst=30, load=1.14):
    """Correlator busy with the four copies of every site's template.

    Every context claims every window of its site, so a window is measured
    once per context. The windows arrive with the work of all contexts
    about 14 % above what the correlator serves, so that it never waits for
    a window while the cache stays warm.
    """
    build = sc.build
    ports = list(range(build.ports))
    contexts = build.ctx_per_site
    work = len(ports) * contexts * build.w_exh
    spacing = int(work / load)
    burst_beat = 64 + (warm + 6) * spacing
    sc.note("setup")
    sc.cmd("MEMCFG", 30, 90, 0, 1)
    g.global_setup(sc)
    all_windows = {}
    bases = []
    for site in ports:
        shape = g.SHAPES[site % len(g.SHAPES)]
        threshold = sc.threshold_for(shape)
        offset = spacing // len(ports) * site
        centres = g.pulse_centres(warm, spacing, offset_beats=offset)
        centres += g.pulse_centres(burst, spacing,
                                   first_beat=burst_beat,
                                   offset_beats=offset)
        stream = sm.SampleStream((centres[-1] // 8 + 400) * 8)
        for centre in centres:
            sc.random_pulse(stream, centre, shape, (25, 35))
        windows = sc.detect(site, stream, threshold, build.win,
                            build.win // 2, centres)
        all_windows[site] = windows
        sc.stream_file(site, stream)
        # The correlator ends the burst behind the streams
        sc.cycles = max(sc.cycles, stream.length // 8 + 40000,
                        burst_beat + burst * work + 40000)

        sc.setup_site(site, threshold, build.win, build.win // 2,
                      dq_entries=16, cq_entries=256)
        template = g.template_for(build, 30, shape)
        base = g.TMPL_REGION + site * g.TMPL_STRIDE
        bases.append(base)
        for ctx in range(contexts):
            sc.setup_context(site, ctx, template, base=base)
            sc.add_job(site, ctx, warm,
                       tag=WARM_TAG | (site << 16) | (ctx << 8))
            sc.add_job(site, ctx, burst,
                       tag=BURST_TAG | (site << 16) | (ctx << 8))
        sc.kick(site)
    for site in ports:
        sc.wait_accepted(site)

    # Expected fills of the burst under the model
    cache = c.new_cache(sc)
    passes = [c.trace_of(sc, site, ctx, base) for site, base in
              zip(ports, bases) for ctx in range(contexts)]
    for trace in passes * warm:
        cache.run(trace)
    burst_fills = [cache.fills(trace) for trace in passes * burst]
    burst_fills = sum(burst_fills, [])

    sc.note("continuous streams, no gaps, fills counted from the burst")
    g.start_streams(sc, ports)
    sc.cmd("WAIT", burst_beat - spacing)
    sc.cmd("FILLMARK")
    sc.cmd("WAITREC", sc.cycles)
    for site in ports:
        sc.resolve(site, all_windows[site])

    sc.note("measurements")
    sc.cmd("UTIL", "ff000000", "%x" % BURST_TAG, 850)
    for base in bases:
        c.expect_fills(sc, base, addresses(burst_fills, base,
                                           build.tmpl_bytes))
    for site in ports:
        total = warm + burst
        sc.check_capture(site, total, total)
        for ctx in range(contexts):
            sc.read(sm.reg_ctx(site, ctx, "CTX_OVERRUN"), 0)
    sc.check_idle(ports)


TESTS = {
    "cache_preempt": test_cache_preempt,
    "cache_swap_sibling": test_cache_swap_sibling,
    "throughput_shared": test_throughput_shared,
}
