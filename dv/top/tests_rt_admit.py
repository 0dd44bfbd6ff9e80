# =============================================================================
# tests_rt_admit.py : real-time sites without background work, spaced windows
# =============================================================================

import gen_top as g
import saw_model as sm
import tests_corner as corner

LONE_SITE = 3
LONE_JOBS = 5
LONE_PULSES = 3
LONE_APART = 20000
LONE_LEAD = 8000
LONE_GAP = 30
LONE_TAG = 0x63000000
BACKLOG_SITES = (0, 1, 2)
BACKLOG_SPACING = (150, 400)
BACKLOG_PULSES = 65535
BACKLOG_WATCHDOG = 200
BACKLOG_TAG = 0x64000000
SHARE_MARK = 4000
SHARE_SPAN = 120000
SHARE_PERMILLE = 20
SPACED_TAG = 0x65000000
SPACED_GAP = 84
SPACED_LOADED = 12
PART_BEATS = 400
MEMORY = (10, 60, 5, 1)
CLAIMED_MASKS = [0x08FF1FFF, g.MASK32, 0, 0, 0, 0, 0, 0]


# =============================================================================
# Helpers
# =============================================================================

def expect_claimed(sc, site, ctx, job, windows, least):
    """Pulse records of a job that skips windows.

    The windows that the job claims depend on when its claim FIFO is full,
    so the testbench checks only the fields that every record of the job
    shares, and check_records.py compares each record with the model and
    float64 for the window named by its SEQ.
    """
    state = sc.context(site, ctx)
    state.jobs.remove(job)
    for index in range(len(windows)):
        words = [sm.REC_PULSE | (ctx << 8) | (state.gen << 16) |
                 (state.mode << 27), job.tag, 0, 0, 0, 0, index << 16, 0]
        sc.expect(site, words, CLAIMED_MASKS, g.OPTIONAL)
    sc.check_claims(site, ctx, [job], windows, [least])


def run_job(sc, site, ctx, pulses, name, tag, cold=False):
    """A real-time job whose windows follow once it is active."""
    job = sc.add_job(site, ctx, pulses, rt=True, tag=tag)
    sc.kick(site)
    corner.job_active(sc, site, ctx)
    if cold:
        corner.touched(sc, sc.context(site, ctx).base)
    else:
        sc.cmd("WAIT", 400)
    corner.play(sc, site, name)
    corner.job_idle(sc, site, ctx)
    return job


def expect_rt_job(sc, job, windows):
    """Every record of an admitted job, RT set and RT_OVERRUN clear."""
    state = sc.context(job.site, job.ctx)
    assert sm.rt_admitted(sc.build, job.pulses, state.mode)
    latched = corner.Expectation(state.mode, state.span, state.main_min,
                                 state.side_max)
    corner.expect_job(sc, job, windows,
                      [[(state.template, state.template_id, state.gen)]] *
                      len(windows), latched, rt=True)


# =============================================================================
# A site with real-time work only, beside three backlogged sites
# =============================================================================

def test_rt_lone_site(sc):
    """Real-time jobs of a site that never has background work."""
    build = sc.build
    assert build.ports >= 4, "the lone real-time site needs four sites"
    sc.note("setup")
    sc.cmd("MEMCFG", *MEMORY)
    g.global_setup(sc)
    end_beat = LONE_LEAD + LONE_JOBS * LONE_APART + 40000
    backlog = {}
    for site in BACKLOG_SITES:
        centres = []
        beat = 64 + 37 * site
        while beat < end_beat:
            centres.append(beat * sm.LANES + 3)
            beat += int(sc.rng.integers(BACKLOG_SPACING[0],
                                        BACKLOG_SPACING[1] + 1))
        stream, windows, threshold = corner.stream_for(
            sc, site, centres, g.SHAPES[site], (20, 40))
        sc.stream_file(site, stream)
        backlog[site] = windows
        sc.setup_site(site, threshold, build.win, build.win // 2,
                      dq_entries=8, cq_entries=256)
        sc.setup_context(site, 0, g.template_for(build, 28, g.SHAPES[site]),
                         sm.MODE_EXHAUSTIVE, 3)
        job = sc.add_job(site, 0, BACKLOG_PULSES,
                         watchdog=BACKLOG_WATCHDOG,
                         tag=BACKLOG_TAG | site << 16)
        # A third of the correlator over the span, less a tenth for the
        # real-time work and switches
        least = int(SHARE_SPAN / 3 / build.w_exh * 0.9)
        expect_claimed(sc, site, 0, job, windows, least)
        sc.kick(site)

    shape = g.SHAPES[LONE_SITE]
    centres = []
    for k in range(LONE_JOBS):
        centres += g.pulse_centres(LONE_PULSES, LONE_GAP,
                                   first_beat=40 + k * PART_BEATS)
    stream, lone_windows, threshold = corner.stream_for(sc, LONE_SITE,
                                                        centres, shape)
    names = corner.parts(sc, LONE_SITE, stream,
                         [k * PART_BEATS for k in range(1, LONE_JOBS)])
    sc.setup_site(LONE_SITE, threshold, build.win, build.win // 2,
                  dq_entries=8, cq_entries=64)
    lone = sc.setup_context(LONE_SITE, 0, g.template_for(build, 32, shape),
                            sm.MODE_EXHAUSTIVE, 4)
    for site in BACKLOG_SITES:
        sc.wait_accepted(site)
    g.fill_wait_all(sc, [sc.context(site, 0) for site in BACKLOG_SITES])

    sc.note("three ports with a window every 150 to 400 cycles")
    g.start_streams(sc, list(BACKLOG_SITES))
    sc.write(sm.reg_site(LONE_SITE, "CAP_CTRL"), 1)
    sc.cmd("WAIT", SHARE_MARK)
    sc.cmd("MARK")
    sc.cmd("WAIT", LONE_LEAD - SHARE_MARK)

    sc.note("five real-time jobs on the lone site, 20,000 cycles apart")
    for k in range(LONE_JOBS):
        run_job(sc, LONE_SITE, 0, LONE_PULSES, names[k], LONE_TAG | k,
                cold=(k == 0))
        if k + 1 < LONE_JOBS:
            sc.cmd("WAIT", LONE_APART - 2000)
    sc.cycles = end_beat + 60000
    sc.cmd("WAITREC", 20000)
    sc.resolve(LONE_SITE, lone_windows)

    sc.note("own work plus 2,048 plus 64 for every real-time job")
    work = LONE_PULSES * build.w_exh
    bound = sm.latency_bound(build, LONE_PULSES, lone.mode)
    sc.cmd("DEADLINE", "ffffff00", "%x" % LONE_TAG,
           corner.own_work(sc, LONE_PULSES, lone.mode), bound)
    sc.cmd("RTBOUND", "ffffff00", "%x" % LONE_TAG, build.w_exh,
           bound - work, LONE_JOBS, 0)

    sc.note("equal shares of the backlogged sites")
    for site in BACKLOG_SITES:
        sc.cmd("SRCWAIT", site)
    parts = []
    for site in BACKLOG_SITES:
        parts += [site, 64, build.w_exh]
    sc.cmd("SHARE", BACKLOG_SITES[0], SHARE_SPAN, SHARE_PERMILLE,
           len(BACKLOG_SITES), *parts)
    for site in BACKLOG_SITES:
        count = len(backlog[site])
        sc.check_capture(site, count, count)
        sc.read(sm.reg_ctx(site, 0, "CTX_STATUS"), 2, 0x6)
        sc.read(sm.reg_site(site, "ERR_CAUSE"), 0)
    sc.check_capture(LONE_SITE, len(lone_windows), len(lone_windows))
    sc.read(sm.reg_ctx(LONE_SITE, 0, "CTX_STATUS"), 0, 0x6)
    sc.read(sm.reg_site(LONE_SITE, "ERR_CAUSE"), 0)


# =============================================================================
# Admitted real-time jobs whose windows come spaced
# =============================================================================

def spaced_plan(build):
    """Jobs at and one below the admission limit of each mode, each with
    its context and the gap between its windows in cycles."""
    plan = []
    for ctx, mode in enumerate((sm.MODE_EXHAUSTIVE, sm.MODE_COARSE_FINE)):
        limit = sm.rt_limit(build, mode)
        assert sm.rt_admitted(build, limit, mode)
        assert not sm.rt_admitted(build, limit + 1, mode)
        gap = max(SPACED_GAP, build.w_pulse(mode) + 24)
        plan += [(ctx, limit, gap), (ctx, limit - 1, gap)]
    return plan


def test_rt_spaced(sc):
    """Admitted real-time jobs at the limit, windows a pulse apart.

    Every pulse starts on an idle correlator. In a build with three or more
    sites the same jobs run again beside two backlogged sites, so that every
    pulse preempts a background pulse.
    """
    build = sc.build
    site = build.ports - 1
    plan = spaced_plan(build)
    loaded = build.ports >= 3
    rounds = 2 if loaded else 1
    shape = g.SHAPES[site % len(g.SHAPES)]
    centres = []
    splits = []
    beat = 40
    for _ in range(rounds):
        for _, pulses, gap in plan:
            centres += g.pulse_centres(pulses, gap, first_beat=beat)
            beat += pulses * gap + 200
            splits.append(beat - 100)
    stream, windows, threshold = corner.stream_for(sc, site, centres, shape)
    names = corner.parts(sc, site, stream, splits[:-1])

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    sc.setup_site(site, threshold, build.win, build.win // 2,
                  dq_entries=8, cq_entries=64)
    sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
    for ctx, mode in enumerate((sm.MODE_EXHAUSTIVE, sm.MODE_COARSE_FINE)):
        sc.setup_context(site, ctx, g.template_for(build, 30 - 2 * ctx,
                                                   shape), mode, 3)

    # Twelve windows each, committed at once, keep two sites backlogged
    # through the second round
    background = {}
    if loaded:
        for other in range(2):
            other_shape = g.SHAPES[other]
            other_stream, background[other], other_threshold = \
                corner.stream_for(sc, other, g.pulse_centres(
                    SPACED_LOADED, 40, first_beat=64 + 20 * other),
                    other_shape)
            sc.stream_file(other, other_stream)
            sc.setup_site(other, other_threshold, build.win, build.win // 2,
                          dq_entries=8, cq_entries=64)
            sc.setup_context(other, 0, g.template_for(build, 28,
                                                      other_shape),
                             sm.MODE_EXHAUSTIVE, 3)
            sc.add_job(other, 0, SPACED_LOADED)
            sc.kick(other)

    part = 0
    jobs = []
    for round_index in range(rounds):
        if round_index == 0:
            sc.note("windows one pulse apart on an idle correlator")
        else:
            sc.note("the same jobs beside two backlogged sites")
            for other in background:
                sc.wait_accepted(other)
            g.fill_wait_all(sc, [sc.context(other, 0)
                                 for other in background])
            g.start_streams(sc, list(background))
            sc.cmd("WAIT", 1000)
        for ctx, pulses, gap in plan:
            first_use = round_index == 0 and \
                all(c != ctx for c, _, _ in plan[:part])
            jobs.append(run_job(sc, site, ctx, pulses, names[part],
                                SPACED_TAG | round_index << 8 | part,
                                cold=first_use))
            part += 1

    sc.cycles = 100000
    sc.cmd("WAITREC", 40000)
    sc.note("every job admitted and run as real-time")
    cursor = 0
    for job in jobs:
        expect_rt_job(sc, job, windows[cursor:cursor + job.pulses])
        cursor += job.pulses
    assert cursor == len(windows)
    for other, other_windows in background.items():
        sc.resolve(other, other_windows)
    sc.check_capture(site, len(windows), len(windows))
    sc.check_idle([site] + list(background))


TESTS = {
    "rt_lone_site": test_rt_lone_site,
    "rt_spaced": test_rt_spaced,
}
