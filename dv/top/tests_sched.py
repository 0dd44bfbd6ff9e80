# =============================================================================
# tests_sched.py : dispatch stops and the real-time room
# =============================================================================

import gen_top as g
import saw_model as sm
import tests_corner as corner
import tests_site as site_tests

SCHED_REGION = 0x00_7000_0000
RT_CTX = 2
BACKGROUND_CTX = 0
RT_TAG = 0x6D000000
SITE_TAG_MASK = 0xFFFF0000
BURST_GAP = 40
STOP_MARK = 0
GO_MARK = 1
ROOM_MARK = 10
COMMIT_MARKS = 30
SLOW_LINE_EXTRA = 650
ROOM_SPLIT = 800
ROOM_FILLERS = ((2, 0), (2, 1), (2, 2), (2, 3), (3, 0), (3, 1), (3, 2),
                (3, 3))
ROOM_TOLERANCE = 16
SWEEP_DELAYS = tuple(range(16, 68, 4))
SWEEP_BEATS = 200
SWEEP_MARK = 20
BACKLOGGED = (2, 3)
BACKLOG_PULSES = 16
BACKLOG_SPACING = 1200


# =============================================================================
# Helpers
# =============================================================================

def dispatch(sc, enabled, mark):
    """Global enable, with the mark taken ahead of the write, so that a span
    measured from the mark never starts after the write took effect."""
    sc.cmd("TMARK", mark)
    sc.write(sm.reg_global("CTRL"), int(enabled))


def rt_template(sc, site, base):
    template = g.template_for(sc.build, 30, g.SHAPES[site])
    return template, corner.add_template(sc, base, template)


def touched(sc, site, ctx, base):
    """The job is active and every line of its template has been filled."""
    corner.job_active(sc, site, ctx)
    corner.fill_wait(sc, base, sc.build.tmpl_bytes // corner.LINE_BYTES)
    sc.cmd("WAIT", 200)


# =============================================================================
# Dispatch stopped for more than Q with two real-time jobs ready
# =============================================================================

def test_dispatch_rt_wait(sc):
    """CTRL.ENABLE clear for more than Q while two sites' real-time jobs are
    ready, then set again, first with neither job started and then with
    site 0's job holding the turn and a pulse in flight at the stop.

    The specification says only that the scheduler dispatches while ENABLE
    is set. The test takes the wait limit and L_RT to count from the later of
    ready and the write that sets ENABLE again, and expects every job to
    complete as real-time, as admitted jobs with resident templates must
    when at most one other site has real-time work.
    """
    build = sc.build
    sites = (0, 1)
    pulses = sm.rt_limit(build, sm.MODE_EXHAUSTIVE)
    stopped = sm.QUANTUM + 1000
    split = 400
    names = {}
    windows = {}
    thresholds = {}
    templates = {}
    bases = {site: SCHED_REGION + 0x1000 * site for site in sites}
    for site in sites:
        centres = g.pulse_centres(pulses, BURST_GAP, first_beat=20) + \
            g.pulse_centres(pulses, BURST_GAP, first_beat=split + 20)
        stream, windows[site], thresholds[site] = corner.stream_for(
            sc, site, centres, g.SHAPES[site])
        names[site] = corner.parts(sc, site, stream, (split,))
        templates[site] = rt_template(sc, site, bases[site])

    backlog = {}
    for site in BACKLOGGED:
        centres = g.pulse_centres(BACKLOG_PULSES, BACKLOG_SPACING,
                                  offset_beats=97 * site)
        backlog[site] = corner.stream_for(sc, site, centres, g.SHAPES[site])
        sc.stream_file(site, backlog[site][0])
        backlog[site] += (g.template_for(build, 28, g.SHAPES[site]),)
        backlog[site] += (corner.add_template(
            sc, SCHED_REGION + 0x1000 * site, backlog[site][3]),)

    sc.note("setup, each real-time template touched at acceptance")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    latched = {}
    jobs = {}
    for site in BACKLOGGED:
        corner.site_setup(sc, site, backlog[site][2], cq_entries=64)
        backlog[site] += (corner.configure(sc, site, BACKGROUND_CTX,
                                           SCHED_REGION + 0x1000 * site),)
        backlog[site] += (sc.add_job(site, BACKGROUND_CTX, BACKLOG_PULSES),)
        sc.kick(site)
    for site in sites:
        corner.site_setup(sc, site, thresholds[site])
        latched[site] = corner.configure(sc, site, RT_CTX, bases[site])
        jobs[site] = [sc.add_job(site, RT_CTX, pulses, rt=True,
                                 tag=RT_TAG | site << 16 | burst)
                      for burst in range(2)]
        sc.kick(site)
    for site in sites:
        touched(sc, site, RT_CTX, bases[site])
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)

    sc.note("background work on the other sites")
    g.start_streams(sc, BACKLOGGED)
    sc.cmd("WAIT", 3000)

    sc.note("dispatch stopped, then both bursts commit")
    dispatch(sc, False, STOP_MARK)
    for site in sites:
        sc.cmd("SRC", site, names[site][0], 0)
    sc.cmd("WAIT", 8)
    for site in sites:
        sc.cmd("SRCCHK", site)
    sc.cmd("WAIT", stopped)
    for site in sites:
        sc.read(sm.reg_ctx(site, RT_CTX, "CTX_STATUS"), 6, 0x6)
    dispatch(sc, True, GO_MARK)
    sc.cmd("WAITTAG", "%x" % 0xFF00000F, "%x" % RT_TAG, 20000)

    sc.note("site 0 runs its first pulse, dispatch stops, site 1 commits")
    corner.play(sc, 0, names[0][1])
    sc.poll(sm.reg_site(0, "CAP_COMMITTED"), 2 * pulses, g.MASK32, 2000)
    corner.play(sc, 1, names[1][1])
    sc.poll(sm.reg_site(1, "CAP_COMMITTED"), 2 * pulses, g.MASK32, 2000)
    dispatch(sc, False, STOP_MARK + 2)
    sc.cmd("WAIT", stopped)
    dispatch(sc, True, GO_MARK + 2)
    for site in sites:
        corner.job_idle(sc, site, RT_CTX)
    for site in BACKLOGGED:
        corner.job_idle(sc, site, BACKGROUND_CTX)
    sc.cycles = 60000
    sc.cmd("WAITREC", 20000)

    for site in BACKLOGGED:
        stream, site_windows, _, template, template_id, cfg, job = \
            backlog[site]
        corner.expect_job(sc, job, site_windows, [[(template, template_id,
                                                    1)]] * BACKLOG_PULSES,
                          cfg)
    sc.note("every job completes as real-time, exact records")
    for site in sites:
        for burst, job in enumerate(jobs[site]):
            part = windows[site][burst * pulses:(burst + 1) * pulses]
            corner.expect_job(sc, job, part,
                              [[(templates[site][0], templates[site][1],
                                 1)]] * pulses, latched[site], rt=True)
    sc.note("L_RT with one other real-time site, from the later of ready "
            "and the enable, the waiting jobs ready for Q before it")
    least = corner.own_work(sc, pulses, sm.MODE_EXHAUSTIVE)
    limit = sm.latency_bound(build, pulses, sm.MODE_EXHAUSTIVE, 1)
    sc.cmd("SPANFROM", "%x" % 0xFF00000F, "%x" % RT_TAG, GO_MARK, least,
           limit, sm.QUANTUM)
    sc.cmd("SPANFROM", "%x" % g.MASK32, "%x" % (RT_TAG | 1 << 16 | 1),
           GO_MARK + 2, least, limit, sm.QUANTUM)
    sc.note("the job holding the turn at the stop, from the enable")
    sc.cmd("SPANFROM", "%x" % g.MASK32, "%x" % (RT_TAG | 1), GO_MARK + 2,
           corner.own_work(sc, pulses - 1, sm.MODE_EXHAUSTIVE), limit, 1)
    sc.cmd("POSTBY", 0, "%x" % (RT_TAG | 1), 0, GO_MARK + 2)
    sc.check_idle(list(sites) + list(BACKLOGGED))
    for site in sites:
        sc.check_capture(site, 2 * pulses, 2 * pulses)
    for site in BACKLOGGED:
        sc.check_capture(site, BACKLOG_PULSES, BACKLOG_PULSES)
        sc.read(sm.reg_ctx(site, BACKGROUND_CTX, "CTX_OVERRUN"), 0)


# =============================================================================
# Dispatch stopped while a background pulse runs and a real-time job waits
# =============================================================================

def test_dispatch_bg_pulse(sc):
    """A real-time window commits while dispatch is stopped and another
    site's background pulse runs on a resident template, first a pulse
    started before the stop and then one that resumes during the stop after
    a real-time preemption.

    Clearing ENABLE stops dispatch only, so a running pulse reaches its
    boundaries and ends. It is neither preempted nor abandoned for a job
    that cannot be dispatched, so its record is written before ENABLE is
    set again. Each stop is shorter than Q, so no wait limit is reached.
    """
    build = sc.build
    background, first_rt, second_rt = 0, 1, 2
    stopped = 1500
    split = 400
    base_bg = SCHED_REGION
    bases_rt = {site: SCHED_REGION + 0x1000 * site
                for site in (first_rt, second_rt)}

    sweep = len(SWEEP_DELAYS)
    sweep_splits = [k * SWEEP_BEATS for k in range(sweep)]
    centres = g.pulse_centres(1, 0, first_beat=20) + \
        g.pulse_centres(2, BURST_GAP, first_beat=split + 20) + \
        g.pulse_centres(1, 0, first_beat=2 * split + 20) + \
        g.pulse_centres(sweep, SWEEP_BEATS, first_beat=3 * split + 20)
    stream_bg, windows_bg, threshold_bg = corner.stream_for(
        sc, background, centres, g.SHAPES[background])
    names_bg = corner.parts(sc, background, stream_bg, [split, 2 * split] +
                            [3 * split + b for b in sweep_splits])
    windows_sweep = windows_bg[4:]
    windows_bg = windows_bg[:4]
    centres = g.pulse_centres(1, 0, first_beat=20) + \
        g.pulse_centres(1, 0, first_beat=split + 20)
    stream_rt, windows_rt, threshold_rt = corner.stream_for(
        sc, first_rt, centres, g.SHAPES[first_rt])
    names_rt = corner.parts(sc, first_rt, stream_rt, (split,))
    centres = g.pulse_centres(1, 0, first_beat=20) + \
        g.pulse_centres(sweep, SWEEP_BEATS, first_beat=split + 20)
    stream_late, windows_late, threshold_late = corner.stream_for(
        sc, second_rt, centres, g.SHAPES[second_rt])
    names_late = corner.parts(sc, second_rt, stream_late,
                              [split + b for b in sweep_splits])
    windows_rts = windows_late[1:]
    windows_late = windows_late[:1]
    template_bg = g.template_for(build, 28, g.SHAPES[background])
    id_bg = corner.add_template(sc, base_bg, template_bg)
    templates = {site: rt_template(sc, site, bases_rt[site])
                 for site in (first_rt, second_rt)}

    sc.note("setup")
    sc.cmd("MEMCFG", 4, 30, 0, 0)
    g.global_setup(sc)
    for site, threshold in ((background, threshold_bg),
                            (first_rt, threshold_rt),
                            (second_rt, threshold_late)):
        sc.setup_site(site, threshold, build.win, build.win // 2,
                      dq_entries=32, cq_entries=64)
    latched_bg = corner.configure(sc, background, BACKGROUND_CTX, base_bg)
    latched = {site: corner.configure(sc, site, RT_CTX, bases_rt[site])
               for site in (first_rt, second_rt)}
    warm = sc.add_job(background, BACKGROUND_CTX, 1, tag=0x6E000000)
    running = sc.add_job(background, BACKGROUND_CTX, 2, tag=0x6E000001)
    resumed = sc.add_job(background, BACKGROUND_CTX, 1, tag=0x6E000002)
    stop_rt = sc.add_job(first_rt, RT_CTX, 1, rt=True,
                         tag=RT_TAG | first_rt << 16)
    preempting = sc.add_job(first_rt, RT_CTX, 1, rt=True,
                            tag=RT_TAG | first_rt << 16 | 1)
    late = sc.add_job(second_rt, RT_CTX, 1, rt=True,
                      tag=RT_TAG | second_rt << 16)
    for site in (background, first_rt, second_rt):
        sc.kick(site)
    for site in (first_rt, second_rt):
        touched(sc, site, RT_CTX, bases_rt[site])
    for site in (background, first_rt, second_rt):
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)

    sc.note("one pulse warms the background template")
    corner.play(sc, background, names_bg[0])
    sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % warm.tag, 20000)

    sc.note("two windows, the first pulse about 100 cycles in at the stop")
    corner.play(sc, background, names_bg[1])
    sc.poll(sm.reg_site(background, "CAP_COMMITTED"), 3, g.MASK32, 2000)
    sc.cmd("WAIT", 40)
    dispatch(sc, False, STOP_MARK)
    corner.play(sc, first_rt, names_rt[0])
    sc.cmd("WAIT", stopped)
    dispatch(sc, True, GO_MARK)
    sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % running.tag, 20000)
    sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % stop_rt.tag, 20000)

    sc.note("a real-time pulse preempts the next background pulse and is in "
            "flight at the stop, then the background pulse resumes and "
            "another site's real-time window commits")
    corner.play(sc, background, names_bg[2])
    sc.poll(sm.reg_site(background, "CAP_COMMITTED"), 4, g.MASK32, 2000)
    sc.cmd("WAIT", 100)
    corner.play(sc, first_rt, names_rt[1])
    sc.poll(sm.reg_site(first_rt, "CAP_COMMITTED"), 2, g.MASK32, 2000)
    sc.cmd("WAIT", 150)
    dispatch(sc, False, STOP_MARK + 2)
    sc.cmd("WAIT", 500)
    corner.play(sc, second_rt, names_late[0])
    sc.cmd("WAIT", stopped - 500)
    dispatch(sc, True, GO_MARK + 2)
    sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % resumed.tag, 20000)
    sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % late.tag, 20000)

    sc.note("the stop swept across the commit of a real-time window, each "
            "time with a background pulse about 130 cycles in")
    sweep_bg = []
    sweep_rt = []
    for k in range(sweep):
        sweep_bg.append(sc.add_job(background, BACKGROUND_CTX, 1,
                                   tag=0x6E000100 | k))
        sweep_rt.append(sc.add_job(second_rt, RT_CTX, 1, rt=True,
                                   tag=RT_TAG | second_rt << 16 | 0x100 | k))
    sc.kick(background)
    sc.kick(second_rt)
    for k, delay in enumerate(SWEEP_DELAYS):
        corner.play(sc, background, names_bg[3 + k])
        sc.cmd("WAIT", 150)
        corner.play(sc, second_rt, names_late[1 + k])
        sc.cmd("WAIT", delay)
        dispatch(sc, False, SWEEP_MARK + 2 * k)
        sc.cmd("WAIT", stopped)
        dispatch(sc, True, SWEEP_MARK + 2 * k + 1)
        sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % sweep_rt[k].tag, 20000)
    for site, ctx in ((background, BACKGROUND_CTX), (first_rt, RT_CTX),
                      (second_rt, RT_CTX)):
        corner.job_idle(sc, site, ctx)
    sc.cycles = 100000
    sc.cmd("WAITREC", 20000)

    choice_bg = [(template_bg, id_bg, 1)]
    corner.expect_job(sc, warm, windows_bg[:1], [choice_bg], latched_bg)
    corner.expect_job(sc, running, windows_bg[1:3], [choice_bg] * 2,
                      latched_bg)
    corner.expect_job(sc, resumed, windows_bg[3:4], [choice_bg], latched_bg)
    choice_rt = [(templates[first_rt][0], templates[first_rt][1], 1)]
    corner.expect_job(sc, stop_rt, windows_rt[:1], [choice_rt],
                      latched[first_rt], rt=True)
    corner.expect_job(sc, preempting, windows_rt[1:], [choice_rt],
                      latched[first_rt], rt=True)
    corner.expect_job(sc, late, windows_late,
                      [[(templates[second_rt][0], templates[second_rt][1],
                         1)]], latched[second_rt], rt=True)
    sc.note("each background pulse running at a stop ends before the enable")
    sc.cmd("POSTBY", background, "%x" % running.tag, 0, GO_MARK)
    sc.cmd("POSTBY", background, "%x" % resumed.tag, 0, GO_MARK + 2)
    sc.note("the preemption came before the second stop")
    sc.cmd("POSTBY", first_rt, "%x" % preempting.tag, 0, GO_MARK + 2)
    sc.note("real-time jobs ready during a stop, within L_RT of the enable")
    work = corner.own_work(sc, 1, sm.MODE_EXHAUSTIVE)
    limit = sm.latency_bound(build, 1, sm.MODE_EXHAUSTIVE)
    sc.cmd("SPANFROM", "%x" % g.MASK32, "%x" % stop_rt.tag, GO_MARK, work,
           limit, 1)
    sc.cmd("SPANFROM", "%x" % g.MASK32, "%x" % late.tag, GO_MARK + 2, work,
           limit, 1)
    sc.cmd("DEADLINE", "%x" % g.MASK32, "%x" % preempting.tag, work, limit)
    for k, (job, window) in enumerate(zip(sweep_bg, windows_sweep)):
        corner.expect_job(sc, job, [window], [choice_bg], latched_bg)
        sc.cmd("POSTBY", background, "%x" % job.tag, 0, SWEEP_MARK + 2 * k + 1)
    choice_late = [(templates[second_rt][0], templates[second_rt][1], 1)]
    for k, (job, window) in enumerate(zip(sweep_rt, windows_rts)):
        corner.expect_job(sc, job, [window], [choice_late],
                          latched[second_rt], rt=True)
        sc.cmd("SPANFROM", "%x" % g.MASK32, "%x" % job.tag,
               SWEEP_MARK + 2 * k + 1, 0, limit, 0)
    sc.check_idle([background, first_rt, second_rt])
    sc.check_capture(background, 4 + sweep, 4 + sweep)
    sc.check_capture(first_rt, 2, 2)
    sc.check_capture(second_rt, 1 + sweep, 1 + sweep)


# =============================================================================
# A real-time job that wins the turn back without room
# =============================================================================

ROOM_TAGS = (0x60000000, 0x61000000, 0x62000000)
CLEAN, IN_FLIGHT, IDLE = 0, 1, 2


def room_job(sc, phase, site, ctx, pulses, rt=False):
    words = sm.encode_descriptor(ctx, pulses, rt, True, 0,
                                 ROOM_TAGS[phase] | site << 16 | ctx)
    sc.cmd("DESC", site, *["%x" % w for w in words])
    job = g.Job(site, ctx, words, sc.build)
    sc.jobs.append(job)
    return job


def test_rt_room_return(sc):
    """A real-time job wins the turn back for its third pulse, once while
    its second pulse is still in flight and once after it has ended.

    Site 0 runs a three-pulse real-time job whose windows arrive one at a
    time, so it gives up the turn after each pulse. Its first pulse runs on
    an idle correlator with the template its acceptance touch installed.
    Eight contexts of sites 2 and 3 then install their templates in the sets
    of that copy, so the context stays warm with every line evicted. Its
    second pulse refills them while site 1 stays backlogged, and one line
    answers SLOW_LINE_EXTRA later than the others, so the pulse stalls for
    more than that less one phase of prefetch and the occupancy after two
    pulses lies between Q - W_EXH and Q. The run is made three times from a
    global reset: without the third window, with the third window committed
    while the second pulse is in flight and the occupancy plus its nominal
    work is at or above Q, and with the third window committed after the
    second pulse has ended.

    With the pulse in flight the room rule holds the third pulse back until
    the second has ended. The rule then counts the occupancy alone, which is
    below Q, so in both runs the third pulse may start as real-time and be
    demoted at Q while it runs. Site 1 then loses at most that one pulse of
    nominal work, a switch each way and one phase of its preempted pulse.
    That the pulse is not dispatched beside the one in flight is not visible
    in the records, and is checked by the scheduler bench.
    """
    build = sc.build
    rt_site, busy = 0, 1
    weights = (8, 232, 8, 8)
    split = ROOM_SPLIT
    rt_beats = {IN_FLIGHT: (400, split + 3600, split + 4840),
                IDLE: (400, split + 3600, split + 7000)}
    room_wait = 2800
    commit_limit = 4000
    busy_start = 1500
    clean_end = split + 4600
    busy_end = 12000
    busy_spacing = 500
    preload = 6
    base_rt = SCHED_REGION
    base_busy = SCHED_REGION + 0x1000
    slow_line = base_rt + 4 * build.win * 4
    phase_cycles = build.w_exh // build.phases
    slack = phase_cycles + 2 * sm.SWITCH_MAX
    lines = build.tmpl_bytes // corner.LINE_BYTES
    committed = sm.reg_site(rt_site, "CAP_COMMITTED")

    windows_rt = {}
    files_rt = {}
    for phase, beats in rt_beats.items():
        centres = [beat * sm.LANES + 3 for beat in beats]
        stream, windows_rt[phase], threshold_rt = corner.stream_for(
            sc, rt_site, centres, g.SHAPES[rt_site])
        files_rt[phase] = (
            sc.stream_file(rt_site, stream, "_%d_a" % phase, end_beat=split),
            sc.stream_file(rt_site, stream, "_%d_b" % phase,
                           first_beat=split))
        if phase == IDLE:
            files_rt[CLEAN] = (
                files_rt[IDLE][0],
                sc.stream_file(rt_site, stream, "_clean", first_beat=split,
                               end_beat=clean_end))
            windows_rt[CLEAN] = windows_rt[IDLE][:2]
    busy_centres = g.pulse_centres(preload, BURST_GAP, first_beat=busy_start)
    beat = busy_start + preload * BURST_GAP + busy_spacing
    while beat < busy_end:
        busy_centres.append(beat * sm.LANES + 3)
        beat += busy_spacing
    stream_busy, windows_busy, threshold_busy = corner.stream_for(
        sc, busy, busy_centres, g.SHAPES[busy])
    sc.stream_file(busy, stream_busy)
    template_rt = g.template_for(build, 30, g.SHAPES[rt_site])
    rt_id = corner.add_template(sc, base_rt, template_rt)
    template_busy = g.template_for(build, 28, g.SHAPES[busy])
    busy_id = corner.add_template(sc, base_busy, template_busy)
    fillers = corner.Fillers(sc, (rt_site, RT_CTX, base_rt), ROOM_FILLERS)
    choices = [[(template_rt, rt_id, 1)]] * 3
    sc.cycles = 300000

    # Touches and the first pulse, the fillers, then the second and third
    # pulses among site 1's pulses, which hit
    lines_rt = corner.trace_of(sc, rt_site, RT_CTX, base_rt)
    lines_busy = corner.trace_of(sc, busy, BACKGROUND_CTX, base_busy)
    before = lines_rt + lines_busy + lines_rt + fillers.traces(sc)
    cache = corner.new_cache(sc)
    cache.run(before)
    corner.evicted(sc, cache, rt_site, RT_CTX, base_rt)
    fills = {}
    for low in [base_rt, base_busy] + fillers.bases:
        high = low + build.tmpl_bytes
        two = corner.misses(sc, before + lines_busy + lines_rt, low, high)
        three = corner.misses(sc, before + lines_busy + lines_rt +
                              lines_busy + lines_rt, low, high)
        assert two == three, "the third pulse would refill a line"
        fills[low] = three
    assert len(fills[base_rt]) == 2 * lines

    sc.note("one line of the real-time template answers late")
    sc.cmd("SLOW", "%x" % slow_line, "%x" % (slow_line + corner.LINE_BYTES),
           SLOW_LINE_EXTRA)
    for phase in (CLEAN, IN_FLIGHT, IDLE):
        sc.note("phase %d: setup" % phase)
        sc.contexts.clear()
        sc.cmd("MEMCFG", 10, 10, 0, 0)
        g.global_setup(sc)
        for site, weight in enumerate(weights):
            sc.write(sm.reg_global("WEIGHT", site), weight)
        ring = site_tests.RING_OFFSETS[phase]
        sc.setup_site(rt_site, threshold_rt, build.win, build.win // 2,
                      cq_entries=16, ring_offset=ring)
        sc.setup_site(busy, threshold_busy, build.win, build.win // 2,
                      dq_entries=8, cq_entries=64, ring_offset=ring)
        fillers.setup(sc, ring)
        latched_rt = corner.configure(sc, rt_site, RT_CTX, base_rt)
        latched_busy = corner.configure(sc, busy, BACKGROUND_CTX, base_busy)
        rt_job = room_job(sc, phase, rt_site, RT_CTX, 3, rt=True)
        busy_job = room_job(sc, phase, busy, BACKGROUND_CTX,
                            len(windows_busy))
        sc.kick(rt_site)
        sc.kick(busy)
        sc.cmd("FILLMARK")
        touched(sc, rt_site, RT_CTX, base_rt)
        sc.cmd("WAIT", SLOW_LINE_EXTRA)
        corner.job_active(sc, busy, BACKGROUND_CTX)
        corner.fill_wait(sc, base_busy, lines)

        sc.note("the first real-time pulse on an idle correlator")
        marks = COMMIT_MARKS + 10 * phase
        sc.write(sm.reg_site(rt_site, "CAP_CTRL"), 1)
        sc.cmd("SRC", rt_site, files_rt[phase][0], 0)
        sc.cmd("POLLMARK", marks, "%x" % committed, 1, "%x" % g.MASK32,
               commit_limit)
        sc.poll(sm.reg_stat(rt_site, RT_CTX, "STAT_PULSES"), 1, g.MASK32,
                commit_limit)

        sc.note("sites 2 and 3 install eight templates in the sets of the "
                "real-time copy, which evicts every line of the warm context")
        fillers.evict(sc)
        fillers.expect(sc)

        sc.note("the rest of the real-time stream and site 1's stream start "
                "together")
        sc.write(sm.reg_site(busy, "CAP_CTRL"), 1)
        sc.cmd("SRC", rt_site, files_rt[phase][1], 0)
        sc.cmd("SRC", busy, "stream%d.txt" % busy, 0)
        sc.cmd("TMARK", phase)
        sc.cmd("POLLMARK", marks + 2, "%x" % committed, 2, "%x" % g.MASK32,
               commit_limit)
        if phase == IN_FLIGHT:
            sc.cmd("POLLMARK", marks + 4, "%x" % committed, 3,
                   "%x" % g.MASK32, commit_limit)
        else:
            sc.cmd("WAIT", room_wait)
        sc.cmd("TMARK", ROOM_MARK + phase)

        busy_tag = ROOM_TAGS[phase] | busy << 16
        sc.cmd("WAITTAG", "%x" % SITE_TAG_MASK, "%x" % busy_tag, sc.cycles)
        corner.expect_job(sc, busy_job, windows_busy,
                          [[(template_busy, busy_id, 1)]] *
                          len(windows_busy), latched_busy)
        if phase == IN_FLIGHT:
            sc.note("the third window committed with the second pulse in "
                    "flight about 1,150 cycles in, so that the occupancy "
                    "plus 512 is at or above Q")
            sc.cmd("POSTAFTER", rt_site, "%x" % rt_job.tag, 1,
                   ROOM_MARK + phase, 100, 250)
        else:
            sc.note("the second real-time pulse took from site 1 what "
                    "leaves the job, with a first pulse of W_EXH and a "
                    "switch, between Q - W_EXH and Q, and ended before the "
                    "third window")
            sc.cmd("TAKEN", busy, "%x" % SITE_TAG_MASK, "%x" % busy_tag,
                   phase, ROOM_MARK + phase, build.w_exh,
                   sm.QUANTUM - 2 * build.w_exh,
                   sm.QUANTUM - build.w_exh - sm.SWITCH_MAX)
            sc.cmd("POSTBY", rt_site, "%x" % rt_job.tag, 1,
                   ROOM_MARK + phase)
        if phase == CLEAN:
            sc.note("the real-time job waits for its third window")
            expect_partial(sc, rt_job, windows_rt[CLEAN], choices,
                           latched_rt)
            sc.cmd("WAITTAG", "%x" % site_tests.PHASE_MASK,
                   "%x" % ROOM_TAGS[phase], sc.cycles)
            expect_room_fills(sc, fills)
            room_window(sc, rt_site, rt_job, marks, busy, busy_tag, phase,
                        slack)
            sc.note("the same traffic again from a global reset")
            sc.cmd("RESET", 16)
            continue

        sc.note("the job is demoted, and every record is exact")
        corner.expect_job(sc, rt_job, windows_rt[phase], choices, latched_rt,
                          rt=True, rt_overrun=True)
        sc.cmd("WAITTAG", "%x" % site_tests.PHASE_MASK,
               "%x" % ROOM_TAGS[phase], sc.cycles)
        expect_room_fills(sc, fills)
        if phase == IN_FLIGHT:
            sc.note("the second pulse as in the run without the third "
                    "window, and the occupancy at the third commit at "
                    "least Q - W_EXH")
            sc.cmd("ROOMAT", rt_site, "%x" % rt_job.tag, marks,
                   COMMIT_MARKS + 10 * CLEAN, ROOM_TOLERANCE,
                   sm.QUANTUM - build.w_exh)
        else:
            room_window(sc, rt_site, rt_job, marks, busy, busy_tag, phase,
                        slack)
        limit = build.w_exh + 2 * sm.SWITCH_MAX + phase_cycles
        sc.cmd("DISTURB", busy, "%x" % SITE_TAG_MASK,
               "%x" % (ROOM_TAGS[CLEAN] | busy << 16), "%x" % busy_tag,
               CLEAN, phase, limit)
        sc.check_idle([rt_site, busy] + fillers.sites)
        sc.check_capture(rt_site, 3, 3)
        if phase == IN_FLIGHT:
            sc.cmd("RESET", 16)


def room_window(sc, site, job, marks, busy, busy_tag, phase, slack):
    """Occupancy of the job after two pulses between Q - W_EXH and Q."""
    build = sc.build
    sc.cmd("ROOMOCC", site, "%x" % job.tag, marks, busy,
           "%x" % SITE_TAG_MASK, "%x" % busy_tag, phase, ROOM_MARK + phase,
           build.w_exh, slack, sm.QUANTUM - build.w_exh, sm.QUANTUM)


def expect_room_fills(sc, fills):
    """Fills of the phase against the model, each template's lines as a
    set, the real-time copy twice."""
    for low, addrs in fills.items():
        corner.expect_fills(sc, low, addrs)


def expect_partial(sc, job, windows, choices, latched):
    """Pulse records of the windows a job has had, and no job record."""
    for index, capture in enumerate(windows):
        template, template_id, gen = choices[index][0]
        result = sm.measure(capture.x_re, capture.x_im, *template,
                            latched.mode, latched.span, latched.main_min,
                            latched.side_max)
        words = sm.encode_pulse_record(job.ctx, gen, result, job.tag,
                                       capture.timestamp, index, capture.seq)
        sc.expect(job.site, words, [g.MASK32] * 7 + [0x7FFFFFFF])
        sc.post.append((job.site, job.ctx, job.tag, index, capture.x_re,
                        capture.x_im, template_id, latched.mode, 1))
    words = sm.encode_job_record(job.ctx, job.tag)
    sc.expect(job.site, words, [g.MASK32] * 2 + [0] * 6, g.FORBIDDEN)


TESTS = {
    "dispatch_rt_wait": test_dispatch_rt_wait,
    "dispatch_bg_pulse": test_dispatch_bg_pulse,
    "rt_room_return": test_rt_room_return,
}
