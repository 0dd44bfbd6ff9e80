# =============================================================================
# tests_site.py : site resets, job aborts and site errors
# =============================================================================

import gen_top as g
import saw_model as sm

MASK32 = g.MASK32
LINE_BYTES = 64
PHASE_TAGS = (0x60000000, 0x61000000)
PHASE_MASK = 0xFF000000
SITE_MASK = 0xFFFF0000
BOTH_PHASES_SITE_MASK = 0xF0FF0000
RING_OFFSETS = (0x0000, 0x4000, 0x8000)
MEM_LATENCY = 20
OBSERVED_SPACING = 2400
SLOW_EXTRA = 3000
RESET_LIMIT = 20000
CLEAN = 0
FAULTY = 1
RT_SITE = 2
RT_BEATS = (300, 700, 2950, 7000, 7450, 12050, 12450)


# =============================================================================
# Streams, jobs and expected records
# =============================================================================

class Plan:
    """One port's stream, its windows and the stream files that play it."""

    def __init__(self, sc, site, centres, split=None, sharp=()):
        build = sc.build
        self.site = site
        self.shape = g.SHAPES[site % len(g.SHAPES)]
        self.threshold = sc.threshold_for(self.shape)
        self.holdoff = build.win
        self.pre = build.win // 2
        self.stream = sm.SampleStream((max(centres) // 8 + 400) * 8)
        for centre in centres:
            if centre in sharp:
                # No leading edge, so the trigger is the first pulse sample
                sc.add_pulse(self.stream, centre, 32, self.shape, frac=0.2,
                             rotation=0.7, before=0)
            else:
                sc.random_pulse(self.stream, centre, self.shape)
        self.windows = sc.detect(site, self.stream, self.threshold,
                                 self.holdoff, self.pre, centres)
        if split is None:
            self.files = [sc.stream_file(site, self.stream)]
        else:
            self.files = [
                sc.stream_file(site, self.stream, "_a", end_beat=split),
                sc.stream_file(site, self.stream, "_b", first_beat=split)]
        self.templates = {}

    def template(self, sc, ctx, centre=30):
        if ctx not in self.templates:
            self.templates[ctx] = g.template_for(sc.build, centre, self.shape)
        return self.templates[ctx]


def tag_of(phase, site, serial, ctx):
    return PHASE_TAGS[phase] | site << 16 | serial << 4 | ctx


def template_base(sc, site, ctx):
    return g.TMPL_REGION + (site * sc.build.ctx_per_site + ctx) * \
        g.TMPL_STRIDE


def add_job(sc, phase, site, ctx, pulses, serial, watchdog=0, rt=False):
    """A descriptor whose records this module expects itself."""
    words = sm.encode_descriptor(ctx, pulses, rt, True, watchdog,
                                 tag_of(phase, site, serial, ctx))
    sc.cmd("DESC", site, *["%x" % w for w in words])
    job = g.Job(site, ctx, words, sc.build)
    sc.jobs.append(job)
    return job


def expect(sc, job, windows, status=sm.JOB_OK, pulses=g.REQUIRED,
           record=g.REQUIRED, seqs=None):
    """Pulse records of the windows in claim order, then the job record.

    pulses is one expectation for every pulse record or a list of them.
    """
    state = sc.context(job.site, job.ctx)
    if not isinstance(pulses, list):
        pulses = [pulses] * len(windows)
    counts = [0, 0, 0, 0]
    for index, capture in enumerate(windows):
        result = sm.measure(capture.x_re, capture.x_im, *state.template,
                            state.mode, state.span, state.main_min,
                            state.side_max)
        counts[0] += 1
        counts[1] += int(result.passed)
        counts[2] += int(result.valid and not result.passed)
        counts[3] += int(not result.valid)
        seq = capture.seq if seqs is None else seqs[index]
        words = sm.encode_pulse_record(job.ctx, state.gen, result, job.tag,
                                       capture.timestamp, index, seq)
        sc.expect(job.site, words, [MASK32] * 7 + [0x7FFFFFFF],
                  pulses[index])
        sc.post.append((job.site, job.ctx, job.tag, index, capture.x_re,
                        capture.x_im, state.template_id, state.mode,
                        int(pulses[index] == g.REQUIRED)))
    if record == g.FORBIDDEN:
        counts = [0, 0, 0, 0]
    admitted = job.rt_requested and sm.rt_admitted(sc.build, job.pulses,
                                                   state.mode)
    words = sm.encode_job_record(job.ctx, job.tag, status,
                                 rt_overrun=job.rt_requested and not admitted,
                                 rt=admitted, done=counts[0],
                                 passed=counts[1], failed=counts[2],
                                 invalid=counts[3])
    sc.expect(job.site, words, [MASK32] * 4 + [0, 0, MASK32, 0x7FFFFFFF],
              record)


def aborted(sc, job, windows):
    """A job of a reset or halted site: pulses may post, its record never."""
    expect(sc, job, windows[:job.pulses], pulses=g.OPTIONAL,
           record=g.FORBIDDEN)


def active(sc, site, ctx, value=2, mask=2, limit=20000):
    sc.poll(sm.reg_ctx(site, ctx, "CTX_STATUS"), value, mask, limit)


def resume_halted(sc, phase, site):
    """A new job on a halted site, which ENABLE then starts."""
    job = add_job(sc, phase, site, 0, 2, 3)
    sc.kick(site)
    sc.write(sm.reg_site(site, "SITE_CTRL"), 1)
    sc.read(sm.reg_site(site, "SITE_STATUS"), 4)
    active(sc, site, 0)
    return job


# =============================================================================
# Runs with and without the fault
# =============================================================================

def bring_up(sc, phase, plans, contexts):
    """Global setup, then sites and contexts, all on the phase's rings."""
    sc.contexts.clear()
    sc.cmd("MEMCFG", MEM_LATENCY, MEM_LATENCY, 0, 0)
    g.global_setup(sc)
    for site in sorted(contexts):
        setup_site(sc, plans[site], RING_OFFSETS[phase])
        for ctx in contexts[site]:
            sc.setup_context(site, ctx, plans[site].template(sc, ctx),
                             span=3)


def setup_site(sc, plan, ring_offset):
    sc.setup_site(plan.site, plan.threshold, plan.holdoff, plan.pre,
                  dq_entries=32, cq_entries=64, ring_offset=ring_offset)


def start(sc, phase, plans, sites):
    """Every port starts in one cycle, which the phase mark records."""
    for site in sites:
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
    for site in sites:
        sc.cmd("SRC", site, plans[site].files[0], 0)
    sc.cmd("TMARK", phase)
    sc.cmd("WAIT", 8)
    for site in sites:
        sc.cmd("SRCCHK", site)


def observed_sites(sc, plans, sites, count, offset=600):
    for site in sites:
        centres = g.pulse_centres(count, OBSERVED_SPACING,
                                  offset_beats=offset * (site + 1))
        plans[site] = Plan(sc, site, centres)


def observed_jobs(sc, phase, plans, sites, rt_sites=()):
    """One single-pulse job per window, so each DONE_CYCLE times one pulse."""
    jobs = {}
    for site in sites:
        jobs[site] = [add_job(sc, phase, site, 0, 1, serial,
                              rt=site in rt_sites)
                      for serial in range(len(plans[site].windows))]
        sc.kick(site)
    return jobs


def observed_done(sc, phase, plans, jobs):
    """Exact records of every observed site, then its time against phase 0.

    Both phases run the same stimulus from a global reset with a fixed memory
    latency, so a record of an observed site may come later in the faulty
    phase only by what the fault took from it, at most one lag group.
    """
    for site, site_jobs in sorted(jobs.items()):
        sc.cmd("WAITTAG", "%x" % SITE_MASK, "%x" % (PHASE_TAGS[phase] |
                                                   site << 16), sc.cycles)
        for job, window in zip(site_jobs, plans[site].windows):
            expect(sc, job, [window])
        if phase == FAULTY:
            sc.cmd("DISTURB", site, "%x" % SITE_MASK,
                   "%x" % (PHASE_TAGS[CLEAN] | site << 16),
                   "%x" % (PHASE_TAGS[FAULTY] | site << 16), CLEAN, FAULTY,
                   sc.build.group_cycles)


def next_phase(sc):
    sc.cmd("WAITTAG", "%x" % PHASE_MASK, "%x" % PHASE_TAGS[CLEAN], sc.cycles)
    sc.note("the same traffic again from a global reset, with the fault")
    sc.cmd("RESET", 16)


def finish(sc, sites, capture=None, error_sites=()):
    sc.cmd("WAITTAG", "%x" % PHASE_MASK, "%x" % PHASE_TAGS[FAULTY], sc.cycles)
    for site, (triggers, committed) in sorted((capture or {}).items()):
        sc.check_capture(site, triggers, committed)
    for site, ctx in sorted(sc.contexts):
        sc.read(sm.reg_ctx(site, ctx, "CTX_STATUS"), 0, 0x6)
    sc.check_idle(sites, error_sites)


def reset_values(sc, site, contexts):
    """Registers, counters and statistics of a site after its reset."""
    build = sc.build
    values = {
        "SITE_CTRL": 0, "SITE_STATUS": 0, "IRQ_STATUS": 0, "IRQ_ENABLE": 0,
        "ERR_CAUSE": 0, "DQ_BASE_LO": 0, "DQ_SIZE": 0, "DQ_PROD": 0,
        "DQ_CONS": 0, "CQ_BASE_LO": 0, "CQ_SIZE": 0, "CQ_PROD": 0,
        "CQ_CONS": 0, "CAP_CTRL": 0, "CAP_THRESHOLD": 0x7FFFFFF,
        "CAP_HOLDOFF": build.win, "CAP_PRE": build.win // 2,
        "CAP_TRIGGERS": 0, "CAP_DROP_NOSEG": 0, "CAP_DROP_DRAIN": 0,
        "CAP_COMMITTED": 0,
    }
    for name, value in values.items():
        sc.read(sm.reg_site(site, name), value)
    for ctx in contexts:
        for name, value in (("TMPL_BASE_LO", 0), ("CTX_CFG", 0),
                            ("SIDE_MAX", sm.RHO_ONE), ("CTX_STATUS", 0),
                            ("CTX_OVERRUN", 0)):
            sc.read(sm.reg_ctx(site, ctx, name), value)
        for name, value in sm.ContextStats().registers()[0].items():
            sc.read(sm.reg_stat(site, ctx, name), value)
    sc.read(sm.reg_global("SEG_USED", site), 0)
    sc.read(sm.reg_global("FAULT"), 0, 1 << site)


def restart(sc, plan, contexts, serial, pulses):
    """The site set up again on fresh rings, one job per context."""
    site = plan.site
    for key in [k for k in sc.contexts if k[0] == site]:
        del sc.contexts[key]
    setup_site(sc, plan, RING_OFFSETS[2])
    jobs = []
    for ctx in contexts:
        sc.setup_context(site, ctx, plan.template(sc, ctx), span=3)
        jobs.append(add_job(sc, FAULTY, site, ctx, pulses, serial + ctx))
    sc.kick(site)
    for ctx in contexts:
        active(sc, site, ctx)
    return jobs


# =============================================================================
# Template fills
# =============================================================================

def template_range(sc, site, ctx):
    base = template_base(sc, site, ctx)
    return base, base + sc.build.tmpl_bytes


def expected_fills(sc, events, counted):
    """Misses per template under Selfish-LRU from the first 'mark' on.

    events holds ("use", site, ctx) for one pass over the context's
    template, ("reset", site) and ("mark",).
    """
    cache = sm.SelfishLru(contexts=sc.build.contexts)
    per_site = sc.build.ctx_per_site
    counting = False
    fills = {key: 0 for key in counted}
    for event in events:
        if event[0] == "mark":
            counting = True
        elif event[0] == "reset":
            cache.invalidate_site(event[1], per_site)
        else:
            _, site, ctx = event
            low, high = template_range(sc, site, ctx)
            for addr in range(low, high, LINE_BYTES):
                hit, _, _ = cache.access(site * per_site + ctx,
                                         addr // LINE_BYTES)
                if counting and not hit and (site, ctx) in fills:
                    fills[(site, ctx)] += 1
    return fills


def check_fills(sc, mark, fills):
    for (site, ctx), count in sorted(fills.items()):
        low, high = template_range(sc, site, ctx)
        sc.cmd("FILLSET", mark, "%x" % low, "%x" % high, count)


# =============================================================================
# Tests
# =============================================================================

def test_site_lines(sc):
    """Site reset with lines, segments, claims and a slow fill in flight."""
    victim = 1
    observed = [0, 2, 3]
    count = 14
    sc.cycles = count * OBSERVED_SPACING + 60000
    plans = {}
    observed_sites(sc, plans, observed, count)
    before = g.pulse_centres(4, 300)
    after = g.pulse_centres(2, OBSERVED_SPACING, first_beat=6000)
    plans[victim] = Plan(sc, victim, before + after)
    windows = plans[victim].windows
    contexts = {site: [0] for site in observed}
    contexts[victim] = [0, 1]
    plans[victim].template(sc, 1, 34)

    sc.note("one line of the victim's second template answers late")
    slow = template_base(sc, victim, 1)
    sc.cmd("SLOW", "%x" % slow, "%x" % (slow + LINE_BYTES), SLOW_EXTRA)
    for phase in (CLEAN, FAULTY):
        sc.note("phase %d: setup" % phase)
        bring_up(sc, phase, plans, contexts)
        # A cold context's touch starts with its first job, so the mark
        # comes ahead of the descriptors
        sc.cmd("ARMARK", phase)
        jobs = observed_jobs(sc, phase, plans, observed)
        victim_jobs = [add_job(sc, phase, victim, ctx, len(before), 1 + ctx)
                       for ctx in (0, 1)]
        sc.kick(victim)
        for site in observed + [victim]:
            for ctx in contexts[site]:
                active(sc, site, ctx)
        start(sc, phase, plans, observed + [victim])

        sc.note("the victim queues pulses and waits on the slow line")
        sc.cmd("WAITAR", "%x" % slow, "%x" % (slow + LINE_BYTES), 20000)
        sc.cmd("WAIT", 1200)
        if phase == CLEAN:
            for job in victim_jobs:
                expect(sc, job, windows[:len(before)])
            observed_done(sc, phase, plans, jobs)
            next_phase(sc)
            continue

        sc.note("site reset, then the first access once it is served")
        sc.cmd("SRSTART", victim)
        sc.cmd("SRWAIT", victim, RESET_LIMIT, 0,
               "%x" % sm.reg_site(victim, "DQ_BASE_LO"), 0)
        reset_values(sc, victim, contexts[victim])
        for job in victim_jobs:
            aborted(sc, job, windows)
        observed_done(sc, phase, plans, jobs)

        sc.note("the victim again, each line a miss, the late fill dropped")
        sc.cmd("ARMARK", 2)
        new_jobs = restart(sc, plans[victim], contexts[victim], 3,
                           len(after))
        sc.write(sm.reg_site(victim, "CAP_CTRL"), 1)
        sc.cmd("WAIT", 8)
        sc.cmd("SRCCHK", victim)
        for job in new_jobs:
            expect(sc, job, windows[len(before):], seqs=[0, 1])
        finish(sc, observed + [victim], {victim: (2, 2)})

    uses = [("use", site, 0) for site in observed]
    uses += [("use", victim, 0), ("use", victim, 1)]
    events = [("mark",)] + uses + [("reset", victim)] + uses
    check_fills(sc, FAULTY, expected_fills(
        sc, events, [(site, 0) for site in observed]))
    events = uses + [("reset", victim), ("mark",)] + uses
    check_fills(sc, 2, expected_fills(sc, events, [(victim, 0), (victim, 1)]))


def test_site_pair(sc):
    """Two sites reset one write apart while both hold work."""
    victims = [1, 2]
    observed = [0, 3]
    count = 14
    sc.cycles = count * OBSERVED_SPACING + 60000
    plans = {}
    observed_sites(sc, plans, observed, count)
    before = {}
    after = g.pulse_centres(2, OBSERVED_SPACING, first_beat=6000)
    for site in victims:
        before[site] = g.pulse_centres(4, 300, offset_beats=40 * site)
        plans[site] = Plan(sc, site, before[site] + after)
    contexts = {site: [0] for site in observed + victims}
    for phase in (CLEAN, FAULTY):
        sc.note("phase %d: setup" % phase)
        bring_up(sc, phase, plans, contexts)
        sc.cmd("ARMARK", phase)
        jobs = observed_jobs(sc, phase, plans, observed)
        victim_jobs = {}
        for site in victims:
            victim_jobs[site] = add_job(sc, phase, site, 0, 4, 1)
            sc.kick(site)
        for site in observed + victims:
            active(sc, site, 0)
        start(sc, phase, plans, observed + victims)
        sc.cmd("WAIT", 1400)
        if phase == CLEAN:
            for site in victims:
                expect(sc, victim_jobs[site], plans[site].windows[:4])
            observed_done(sc, phase, plans, jobs)
            next_phase(sc)
            continue

        sc.note("both resets back to back, each site then served once")
        for site in victims:
            sc.cmd("SRSTART", site)
        for site in victims:
            sc.cmd("SRWAIT", site, RESET_LIMIT, 0,
                   "%x" % sm.reg_site(site, "CQ_BASE_LO"), 0)
        for site in victims:
            reset_values(sc, site, [0])
            aborted(sc, victim_jobs[site], plans[site].windows)
        observed_done(sc, phase, plans, jobs)

        sc.note("both victims again, each line a miss")
        sc.cmd("ARMARK", 2)
        for site in victims:
            job, = restart(sc, plans[site], [0], 3, 2)
            sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
            expect(sc, job, plans[site].windows[4:], seqs=[0, 1])
        sc.cmd("WAIT", 8)
        for site in victims:
            sc.cmd("SRCCHK", site)
        finish(sc, observed + victims, {site: (2, 2) for site in victims})

    uses = [("use", site, 0) for site in observed + victims]
    resets = [("reset", site) for site in victims]
    events = [("mark",)] + uses + resets + uses
    check_fills(sc, FAULTY, expected_fills(
        sc, events, [(site, 0) for site in observed]))
    events = uses + resets + [("mark",)] + uses
    check_fills(sc, 2, expected_fills(sc, events,
                                      [(site, 0) for site in victims]))


def test_site_enable(sc):
    """A site reset while the global enable is off, then on again."""
    victim = 1
    observed = [0, 2, 3]
    count = 14
    sc.cycles = count * OBSERVED_SPACING + 60000
    plans = {}
    observed_sites(sc, plans, observed, count)
    before = g.pulse_centres(4, 300)
    after = g.pulse_centres(2, OBSERVED_SPACING, first_beat=6000)
    plans[victim] = Plan(sc, victim, before + after)
    windows = plans[victim].windows
    contexts = {site: [0] for site in observed + [victim]}
    for phase in (CLEAN, FAULTY):
        sc.note("phase %d: setup" % phase)
        bring_up(sc, phase, plans, contexts)
        jobs = observed_jobs(sc, phase, plans, observed)
        victim_job = add_job(sc, phase, victim, 0, 4, 1)
        sc.kick(victim)
        for site in observed + [victim]:
            active(sc, site, 0)
        start(sc, phase, plans, observed + [victim])
        sc.cmd("WAIT", 1400)

        sc.note("global enable off around the reset, or a plain write")
        sc.write(sm.reg_global("CTRL"), 0)
        if phase == CLEAN:
            sc.write(sm.reg_site(victim, "SITE_CTRL"), 1)
        else:
            sc.cmd("SRSTART", victim)
        sc.cmd("WAIT", 400)
        sc.write(sm.reg_global("CTRL"), 1)
        if phase == CLEAN:
            expect(sc, victim_job, windows[:4])
            observed_done(sc, phase, plans, jobs)
            next_phase(sc)
            continue

        sc.cmd("SRWAIT", victim, RESET_LIMIT, 0,
               "%x" % sm.reg_site(victim, "CAP_THRESHOLD"), "%x" % 0x7FFFFFF)
        sc.read(sm.reg_global("CTRL"), 1)
        reset_values(sc, victim, [0])
        aborted(sc, victim_job, windows)
        observed_done(sc, phase, plans, jobs)

        sc.note("the victim again")
        job, = restart(sc, plans[victim], [0], 3, 2)
        sc.write(sm.reg_site(victim, "CAP_CTRL"), 1)
        sc.cmd("WAIT", 8)
        sc.cmd("SRCCHK", victim)
        expect(sc, job, windows[4:], seqs=[0, 1])
        finish(sc, observed + [victim], {victim: (2, 2)})


def site_abort(sc, rt_beats=None):
    """A poisoned job and a watchdog expiry abort only their own jobs.

    With rt_beats, observed site 2 runs a single-pulse real-time job for
    each of its windows, which arrive at those beats, around the aborts.
    """
    build = sc.build
    victim = 1
    observed = [0, 2, 3]
    count = 16
    spacing = 7000
    watchdog = 12
    sc.cycles = count * OBSERVED_SPACING + 60000
    plans = {}
    observed_sites(sc, plans, observed, count)
    rt_sites = []
    if rt_beats:
        rt_sites = [RT_SITE]
        plans[RT_SITE] = Plan(sc, RT_SITE, [beat * sm.LANES + 3
                                            for beat in rt_beats])
    plans[victim] = Plan(sc, victim, g.pulse_centres(5, spacing))
    windows = plans[victim].windows
    contexts = {site: [0] for site in observed}
    contexts[victim] = [0, 1, 2]
    plans[victim].template(sc, 1, 26)
    plans[victim].template(sc, 2, 34)
    poisoned = template_range(sc, victim, 1)
    for phase in (CLEAN, FAULTY):
        sc.note("phase %d: setup" % phase)
        sc.cmd("FILLMARK")
        if phase == FAULTY:
            sc.cmd("MEMERR", "%x" % poisoned[0], "%x" % poisoned[1],
                   g.RESP_SLVERR)
            sc.cmd("ERRALLOW", victim)
        bring_up(sc, phase, plans, contexts)
        jobs = observed_jobs(sc, phase, plans, observed, rt_sites)
        steady = add_job(sc, phase, victim, 0, 5, 1)
        first = add_job(sc, phase, victim, 1, 2, 2)
        second = add_job(sc, phase, victim, 1, 2, 3)
        timed = add_job(sc, phase, victim, 2, 3, 5,
                        watchdog=watchdog if phase == FAULTY else 0)
        following = add_job(sc, phase, victim, 2, 2, 6)
        sc.kick(victim)
        for site in observed:
            active(sc, site, 0)
        active(sc, victim, 1, 6, 6)
        active(sc, victim, 2, 6, 6)

        # The watchdog counts from the end of the timed context's touch, so
        # the streams start once it is warm and the expiry keeps its place
        # between the second and third windows
        timed_range = template_range(sc, victim, 2)
        sc.cmd("FILLWAIT", "%x" % timed_range[0], "%x" % timed_range[1],
               sc.build.tmpl_bytes // LINE_BYTES, 40000)
        sc.cmd("WAIT", 200)
        start(sc, phase, plans, observed + [victim])
        expect(sc, steady, windows)
        if phase == CLEAN:
            expect(sc, first, windows[0:2])
            expect(sc, second, windows[2:4])
            expect(sc, timed, windows[0:3])
            expect(sc, following, windows[3:5])
            observed_done(sc, phase, plans, jobs)
            next_phase(sc)
            continue

        sc.note("the pending job becomes active and is poisoned in turn")
        expect(sc, first, [], status=sm.JOB_POISONED)
        expect(sc, second, [], status=sm.JOB_POISONED)
        sc.cmd("WAITTAG", "%x" % MASK32, "%x" % second.tag, 20000)
        sc.read(sm.reg_ctx(victim, 1, "CTX_STATUS"), 0, 0x6)

        sc.note("the watchdog ends its job after two pulses")
        expect(sc, timed, windows[0:2], status=sm.JOB_TIMEOUT)
        sc.cmd("WAITTAG", "%x" % MASK32, "%x" % timed.tag, 30000)
        sc.read(sm.reg_ctx(victim, 2, "CTX_STATUS"), 2, 0x6)
        sc.read(sm.reg_site(victim, "ERR_CAUSE"),
                sm.ERR_TIMEOUT | sm.ERR_POISON)
        sc.read(sm.reg_site(victim, "IRQ_STATUS"), 2, 2)
        sc.read(sm.reg_site(victim, "SITE_STATUS"), 4)
        sc.read(sm.reg_global("FAULT"), 1 << victim, (1 << build.ports) - 1)
        expect(sc, following, windows[2:4])
        observed_done(sc, phase, plans, jobs)

        sc.note("error bits clear by writing ones")
        sc.write(sm.reg_site(victim, "ERR_CAUSE"),
                 sm.ERR_TIMEOUT | sm.ERR_POISON)
        sc.read(sm.reg_site(victim, "ERR_CAUSE"), 0)
        sc.read(sm.reg_global("FAULT"), 0, (1 << build.ports) - 1)
        finish(sc, observed + [victim], {victim: (5, 5)})

    if rt_sites:
        sc.note("every real-time job of both runs within L_RT")
        sc.cmd("RTBOUND", "%x" % BOTH_PHASES_SITE_MASK,
               "%x" % (PHASE_TAGS[CLEAN] | RT_SITE << 16), build.w_exh,
               sm.QUANTUM + sm.DRAIN_MAX, 2 * len(rt_beats), 0)


def test_site_abort(sc):
    site_abort(sc)


def test_site_abort_rt(sc):
    """Each abort of site_abort meets a real-time job of another site.

    The aborts of the victim come about 950, 7,300 and 12,300 cycles after
    the streams start (the first poisoned fill, the second, and the watchdog),
    so a real-time window arrives shortly before each and a second one shortly
    after the last two.
    """
    site_abort(sc, RT_BEATS)


def site_halt(sc, cause):
    """A ring error halts its site, which restarts at the current indices."""
    build = sc.build
    victim = 1
    observed = [0, 2, 3]
    count = 14
    descriptor = cause == sm.ERR_DESC_FETCH
    sc.cycles = count * OBSERVED_SPACING + 60000
    plans = {}
    observed_sites(sc, plans, observed, count)
    split = 4064
    centres = g.pulse_centres(4, 1000) + \
        g.pulse_centres(2, OBSERVED_SPACING, first_beat=split + 2000)
    plans[victim] = Plan(sc, victim, centres, split=split)
    windows = plans[victim].windows
    contexts = {site: [0] for site in observed + [victim]}
    contexts[victim] = [0, 3] if descriptor else [0]
    failing = 3
    for phase in (CLEAN, FAULTY):
        sc.note("phase %d: setup" % phase)
        ring = RING_OFFSETS[phase]
        if phase == FAULTY:
            if descriptor:
                entry = g.DQ_REGION + victim * g.RING_STRIDE + ring + 32
            else:
                entry = g.CQ_REGION + victim * g.RING_STRIDE + ring + \
                    32 * failing
            sc.cmd("MEMERR", "%x" % entry, "%x" % (entry + 32), g.RESP_SLVERR)
            sc.cmd("ERRALLOW", victim)
        bring_up(sc, phase, plans, contexts)
        jobs = observed_jobs(sc, phase, plans, observed)
        long_job = add_job(sc, phase, victim, 0, 6, 1)
        sc.kick(victim)
        for site in observed + [victim]:
            active(sc, site, 0)
        start(sc, phase, plans, observed + [victim])
        sc.cmd("SRCWAIT", victim)
        late_job = None
        if descriptor:
            sc.note("a descriptor for context 3 while context 0 has work")
            late_job = add_job(sc, phase, victim, 3, 1, 2)
            sc.kick(victim)
        if phase == CLEAN:
            sc.cmd("SRC", victim, plans[victim].files[1], 0)
            expect(sc, long_job, windows[:6])
            if late_job:
                expect(sc, late_job, windows[4:5])
            observed_done(sc, phase, plans, jobs)
            next_phase(sc)
            continue

        sc.note("the site halts and keeps its registers")
        sc.cmd("HALTWAIT", victim, RESET_LIMIT, 6)
        sc.read(sm.reg_site(victim, "ERR_CAUSE"), cause)
        sc.read(sm.reg_global("FAULT"), 1 << victim, (1 << build.ports) - 1)
        sc.read(sm.reg_site(victim, "IRQ_STATUS"), 2, 2)
        sc.read(sm.reg_site(victim, "CAP_THRESHOLD"), plans[victim].threshold)
        sc.read(sm.reg_site(victim, "DQ_SIZE"), 32)
        sc.read(sm.reg_site(victim, "CQ_SIZE"), 64)
        sc.read(sm.reg_ctx(victim, 0, "CTX_CFG"), 3 << 8)
        sc.read(sm.reg_ctx(victim, 0, "CTX_STATUS"), 1 << 8, 0xFF06)
        sc.read(sm.reg_site(victim, "CAP_COMMITTED"), 4)
        sc.read(sm.reg_global("SEG_USED", victim), 0)
        if descriptor:
            aborted(sc, long_job, windows)
            sc.note("the failed descriptor may be read again on restart")
            expect(sc, late_job, windows[4:5], pulses=g.OPTIONAL,
                   record=g.OPTIONAL)
        else:
            sc.note("records before the failed write stay, none after it")
            sc.read(sm.reg_site(victim, "CQ_PROD"), failing)
            sc.read(sm.reg_site(victim, "DQ_CONS"), 1)
            sc.read(sm.reg_stat(victim, 0, "STAT_PULSES"), 4)
            expect(sc, long_job, windows[:4],
                   pulses=[g.REQUIRED] * failing + [g.FORBIDDEN],
                   record=g.FORBIDDEN)
        observed_done(sc, phase, plans, jobs)

        sc.note("restart on ENABLE with a new job")
        sc.cmd("ERRCLR")
        new_job = resume_halted(sc, phase, victim)
        sc.cmd("SRC", victim, plans[victim].files[1], 0)
        expect(sc, new_job, windows[4:6])
        finish(sc, observed + [victim], {victim: (6, 6)}, [victim])
        sc.read(sm.reg_site(victim, "DQ_CONS"), 3 if descriptor else 2)
        if not descriptor:
            sc.read(sm.reg_stat(victim, 0, "STAT_PULSES"), 6)


def test_site_desc_error(sc):
    """A descriptor read error halts only its site."""
    site_halt(sc, sm.ERR_DESC_FETCH)


def test_site_cpl_error(sc):
    """A completion write error halts only its site."""
    site_halt(sc, sm.ERR_CPL_WRITE)


def test_site_capture(sc):
    """The capture port across a site reset: quiet, then the held beat."""
    victim = 1
    observed = [0, 2]
    count = 10
    sc.cycles = count * OBSERVED_SPACING + 60000
    plans = {}
    observed_sites(sc, plans, observed, count)
    split = 2000
    resumed = [split * 8, (split + OBSERVED_SPACING) * 8 + 3]
    plans[victim] = Plan(sc, victim, g.pulse_centres(3, 300) + resumed,
                         split=split, sharp=resumed[:1])
    windows = plans[victim].windows
    assert split * 8 <= windows[3].timestamp < split * 8 + 8, \
        windows[3].timestamp
    contexts = {site: [0] for site in observed + [victim]}
    for phase in (CLEAN, FAULTY):
        sc.note("phase %d: setup" % phase)
        sc.cmd("FILLMARK")
        bring_up(sc, phase, plans, contexts)
        jobs = observed_jobs(sc, phase, plans, observed)
        victim_job = add_job(sc, phase, victim, 0, 4, 1)
        sc.kick(victim)
        for site in observed + [victim]:
            active(sc, site, 0)

        # The touches share the miss registers in an order that the host's
        # register timing decides, so both phases start the streams warm
        for site in observed + [victim]:
            first, last = template_range(sc, site, 0)
            sc.cmd("FILLWAIT", "%x" % first, "%x" % last,
                   sc.build.tmpl_bytes // LINE_BYTES, 40000)
        sc.cmd("WAIT", 200)
        start(sc, phase, plans, observed + [victim])
        sc.cmd("SRCWAIT", victim)
        if phase == CLEAN:
            sc.cmd("SRC", victim, plans[victim].files[1], 0)
            expect(sc, victim_job, windows[:4])
            observed_done(sc, phase, plans, jobs)
            next_phase(sc)
            continue

        sc.note("reset with the next beat presented and held")
        sc.cmd("SRSTART", victim)
        sc.cmd("SRC", victim, plans[victim].files[1], 0)
        sc.cmd("SRWAIT", victim, RESET_LIMIT, 1,
               "%x" % sm.reg_site(victim, "CAP_THRESHOLD"),
               "%x" % plans[victim].threshold)
        for name in ("CAP_TRIGGERS", "CAP_COMMITTED", "CAP_DROP_NOSEG",
                     "CAP_DROP_DRAIN", "CAP_CTRL"):
            sc.read(sm.reg_site(victim, name), 0)
        sc.read(sm.reg_ctx(victim, 0, "CTX_OVERRUN"), 0)
        sc.read(sm.reg_global("SEG_USED", victim), 0)
        sc.cmd("QUIET", victim, 2000)
        aborted(sc, victim_job, windows)
        observed_done(sc, phase, plans, jobs)

        sc.note("the held beat is the first sample after the reset")
        job, = restart(sc, plans[victim], [0], 3, 2)
        sc.write(sm.reg_site(victim, "CAP_CTRL"), 1)
        sc.cmd("WAIT", 8)
        sc.cmd("SRCCHK", victim)
        expect(sc, job, windows[3:5], seqs=[0, 1])
        finish(sc, observed + [victim], {victim: (2, 2)})


def test_site_halt_tready(sc):
    """TREADY of every port, cycle by cycle, across two site halts.

    Site 1 halts on a completion write error and site 3 on a descriptor read
    error while their ports are offered a beat in every cycle. Each site's
    next window comes only after its restart, so no window is in flight at
    either abort.
    """
    write_victim = 1
    read_victim = 3
    victims = [write_victim, read_victim]
    observed = [0, 2]
    failing = 2
    halted_wait = 300
    plans = {}
    observed_sites(sc, plans, observed, 8)
    plans[write_victim] = Plan(
        sc, write_victim, g.pulse_centres(3, 1000) +
        g.pulse_centres(2, OBSERVED_SPACING, first_beat=5064))
    plans[read_victim] = Plan(
        sc, read_victim, g.pulse_centres(3, 1000, first_beat=400) +
        g.pulse_centres(2, OBSERVED_SPACING, first_beat=6400))
    sc.cycles = 60000
    contexts = {site: [0] for site in observed + victims}
    ring = RING_OFFSETS[FAULTY]

    sc.note("the TREADY watch starts before any enable is written")
    sc.cmd("READYMON")
    record_entry = g.CQ_REGION + write_victim * g.RING_STRIDE + ring + \
        32 * failing
    descriptor_entry = g.DQ_REGION + read_victim * g.RING_STRIDE + ring + 32
    for entry in (record_entry, descriptor_entry):
        sc.cmd("MEMERR", "%x" % entry, "%x" % (entry + 32), g.RESP_SLVERR)
    for site in victims:
        sc.cmd("ERRALLOW", site)
    bring_up(sc, FAULTY, plans, contexts)
    jobs = observed_jobs(sc, FAULTY, plans, observed)
    first_jobs = {site: add_job(sc, FAULTY, site, 0, 6, 1)
                  for site in victims}
    for site in victims:
        sc.kick(site)
    for site in observed + victims:
        active(sc, site, 0)

    # Each site's records come one pulse after its window only once every
    # template has been touched, which keeps both errors between windows
    for site in observed + victims:
        first, last = template_range(sc, site, 0)
        sc.cmd("FILLWAIT", "%x" % first, "%x" % last,
               sc.build.tmpl_bytes // LINE_BYTES, 40000)
    sc.cmd("WAIT", 200)

    sc.note("every port offered a beat in every cycle")
    for site in observed + victims:
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
    for site in observed + victims:
        sc.cmd("SRC", site, plans[site].files[0], 0)
    sc.cmd("WAIT", 8)
    for site in observed:
        sc.cmd("SRCCHK", site)
    for site in observed:
        for job, window in zip(jobs[site], plans[site].windows):
            expect(sc, job, [window])

    sc.note("site 1 halts on the write of its third record")
    sc.cmd("HALTWAIT", write_victim, RESET_LIMIT, 6)
    sc.read(sm.reg_site(write_victim, "ERR_CAUSE"), sm.ERR_CPL_WRITE)
    sc.read(sm.reg_site(write_victim, "CQ_PROD"), failing)
    expect(sc, first_jobs[write_victim], plans[write_victim].windows[:3],
           pulses=[g.REQUIRED] * failing + [g.FORBIDDEN], record=g.FORBIDDEN)

    sc.note("CAP_CTRL cleared and set again while ENABLE is clear")
    sc.write(sm.reg_site(write_victim, "CAP_CTRL"), 0)
    sc.cmd("WAIT", 40)
    sc.write(sm.reg_site(write_victim, "CAP_CTRL"), 1)

    sc.note("site 3 halts on the read of its second descriptor")
    retried = add_job(sc, FAULTY, read_victim, 0, 2, 2)
    sc.kick(read_victim)
    sc.cmd("HALTWAIT", read_victim, RESET_LIMIT, 6)
    sc.read(sm.reg_site(read_victim, "ERR_CAUSE"), sm.ERR_DESC_FETCH)
    sc.read(sm.reg_site(read_victim, "DQ_CONS"), 1)
    aborted(sc, first_jobs[read_victim], plans[read_victim].windows)
    sc.write(sm.reg_site(read_victim, "CAP_CTRL"), 0)

    sc.note("no window was in flight at either abort")
    for site in victims:
        sc.read(sm.reg_site(site, "CAP_TRIGGERS"), 3)
        sc.read(sm.reg_site(site, "CAP_COMMITTED"), 3)
    sc.cmd("WAIT", halted_wait)
    sc.cmd("ERRCLR")

    sc.note("site 1 restarts on ENABLE with a new job")
    resumed = resume_halted(sc, FAULTY, write_victim)
    expect(sc, resumed, plans[write_victim].windows[3:5])

    sc.note("site 3 restarts with its port off, reads the descriptor again")
    sc.write(sm.reg_site(read_victim, "SITE_CTRL"), 1)
    active(sc, read_victim, 0)
    sc.cmd("WAIT", 200)
    sc.write(sm.reg_site(read_victim, "CAP_CTRL"), 1)
    expect(sc, retried, plans[read_victim].windows[3:5])

    sc.cmd("WAITTAG", "%x" % PHASE_MASK, "%x" % PHASE_TAGS[FAULTY], sc.cycles)
    sc.cmd("READYEND", *[value for site in range(sc.build.ports)
                         for value in ((1, halted_wait) if site in victims
                                       else (0, 0))])
    finish(sc, observed + victims, {site: (5, 5) for site in victims},
           victims)
    for site in victims:
        sc.read(sm.reg_site(site, "DQ_CONS"), 2)


# =============================================================================
# Completion ring registers written while the site runs
# =============================================================================

def test_site_ring_writes(sc):
    """Completion ring registers written while pulse records are in flight.

    Site 1 runs two jobs with pulse records on an 8-entry completion ring,
    which wraps twice. While they run, the host writes CQ_SIZE, both halves
    of CQ_BASE, a CQ_CONS at or past CQ_SIZE, one behind CQ_CONS and one past
    CQ_PROD, and then CQ_SIZE again with ENABLE cleared. One round runs with
    the ring service held, so records wait unread. Every such write is
    answered with SLVERR and changes nothing, and every record of both sites
    is exact.
    """
    writer = 1
    observed = [0]
    entries = 8
    pulses = 6
    rounds = 8
    spacing = 600
    plans = {}
    observed_sites(sc, plans, observed, 4)
    plans[writer] = Plan(sc, writer, g.pulse_centres(2 * pulses, spacing))
    windows = plans[writer].windows
    sc.cycles = 60000

    sc.note("setup")
    sc.cmd("MEMCFG", MEM_LATENCY, MEM_LATENCY, 0, 0)
    g.global_setup(sc)
    for site in observed + [writer]:
        plan = plans[site]
        sc.setup_site(site, plan.threshold, plan.holdoff, plan.pre,
                      dq_entries=8, cq_entries=entries if site == writer
                      else 64)
        sc.setup_context(site, 0, plan.template(sc, 0), span=3)
    base = g.CQ_REGION + writer * g.RING_STRIDE
    jobs = observed_jobs(sc, CLEAN, plans, observed)
    writer_jobs = [add_job(sc, CLEAN, writer, 0, pulses, serial)
                   for serial in (1, 2)]
    sc.kick(writer)
    for site in observed + [writer]:
        active(sc, site, 0)
    start(sc, CLEAN, plans, observed + [writer])

    sc.note("ring writes refused while the jobs run")
    for round_index in range(rounds):
        # One round with the ring service held, so records wait unread
        held = round_index == 3
        if held:
            sc.cmd("HOLD", writer, 1)
        sc.cmd("WAIT", spacing + 97 * round_index)
        sc.write(sm.reg_site(writer, "CQ_SIZE"), 3 + round_index,
                 g.RESP_SLVERR)
        sc.write(sm.reg_site(writer, "CQ_BASE_LO"), base + 0x100,
                 g.RESP_SLVERR)
        sc.write(sm.reg_site(writer, "CQ_BASE_HI"), 1, g.RESP_SLVERR)
        sc.write(sm.reg_site(writer, "CQ_CONS"), entries + round_index,
                 g.RESP_SLVERR)
        sc.cmd("CQBAD", writer, 20000)
        if held:
            sc.cmd("HOLD", writer, 0)
        sc.read(sm.reg_site(writer, "CQ_SIZE"), entries)
        sc.read(sm.reg_site(writer, "CQ_BASE_LO"), base & MASK32)
        sc.read(sm.reg_site(writer, "CQ_BASE_HI"), base >> 32)

    sc.note("ENABLE cleared with work left keeps the geometry")
    sc.write(sm.reg_site(writer, "SITE_CTRL"), 0)
    sc.write(sm.reg_site(writer, "CQ_SIZE"), 4 * entries, g.RESP_SLVERR)
    sc.read(sm.reg_site(writer, "CQ_SIZE"), entries)
    sc.cmd("CQBAD", writer, 20000)
    sc.write(sm.reg_site(writer, "SITE_CTRL"), 1)

    expect(sc, writer_jobs[0], windows[:pulses])
    expect(sc, writer_jobs[1], windows[pulses:])
    for site, site_jobs in sorted(jobs.items()):
        for job, window in zip(site_jobs, plans[site].windows):
            expect(sc, job, [window])
    sc.cmd("WAITTAG", "%x" % PHASE_MASK, "%x" % PHASE_TAGS[CLEAN], sc.cycles)
    sc.check_idle(observed + [writer])


TESTS = {
    "site_lines": test_site_lines,
    "site_pair": test_site_pair,
    "site_enable": test_site_enable,
    "site_abort": test_site_abort,
    "site_abort_rt": test_site_abort_rt,
    "site_desc_error": test_site_desc_error,
    "site_cpl_error": test_site_cpl_error,
    "site_capture": test_site_capture,
    "site_halt_tready": test_site_halt_tready,
    "site_ring_writes": test_site_ring_writes,
}

