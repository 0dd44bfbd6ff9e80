# =============================================================================
# tests_abort.py : job aborts that land on a pulse in the correlator
# =============================================================================

import gen_top as g
import saw_model as sm
import tests_corner as corner
import tests_site as site_tests

LINE_BYTES = 64
ABORT_REGION = 0x00_5800_0000
VICTIM = 1
VICTIM_CTX = 0
SIBLING_CTX = 1
RT_SITE = 2
OBSERVED = (0, 2, 3)
FILLERS = ((0, 1), (0, 2), (0, 3), (2, 1), (2, 2), (2, 3), (3, 1), (3, 2))
FILLER_TAGS = (0x78000000, 0x79000000)
CLEAN = site_tests.CLEAN
FAULTY = site_tests.FAULTY
MEM_LATENCY = 20
EVICTED_FIRST = 48
SPLIT = 400
FIRST_BEAT = 40
VICTIM_BEAT = 600
SECOND_GAP = 100
OBSERVED_COUNT = 7
NEXT_BEAT = 22000
NEXT_GAP = 300
TOUCH_SYNC = 25650
TOUCH_MARK = 2
MAIN_MARKS = (0, 1)
MAIN_ARMARKS = (10, 11)
NEXT_ARMARKS = (12, 13)
PHASE_ARMARKS = (14, 15)
PHASE_LINES = 4
RECORD_LIMIT = 128


# =============================================================================
# Cache placement
# =============================================================================

def half_of(sc, ctx, line):
    return corner.new_cache(sc).set_of(ctx, line) >> 6


def copy_halves(sc, ctx, base):
    lines = range(base // LINE_BYTES,
                  (base + sc.build.tmpl_bytes) // LINE_BYTES)
    return {half_of(sc, ctx, line) for line in lines}


def whole_half(sc, ctx, half, start):
    """First 4 KiB base from start whose copy for ctx fills one half."""
    base = start
    while copy_halves(sc, ctx, base) != {half}:
        base += 0x1000
    return base


class Layout:
    """Template bases of every context of a run.

    The victim's base is 1 KiB past a 4 KiB boundary, so its first 48 lines
    fall in one half of the sets and its last 16 (phases 12 to 15) in the
    other. The fillers fill that other half, so their touches evict exactly
    those 16 lines, and every other context sits in the first half, where
    nothing is evicted.
    """

    def __init__(self, sc):
        per_site = sc.build.ctx_per_site
        victim = VICTIM * per_site + VICTIM_CTX
        self.victim = ABORT_REGION + 0x400
        lines = [self.victim // LINE_BYTES + k
                 for k in range(sc.build.tmpl_bytes // LINE_BYTES)]
        kept = half_of(sc, victim, lines[0])
        self.evicted = [line * LINE_BYTES for line in lines
                        if half_of(sc, victim, line) != kept]
        assert self.evicted == [self.victim + LINE_BYTES * k for k in
                                range(EVICTED_FIRST, len(lines))]
        self.bases = {}
        start = ABORT_REGION + 0x2000
        for site, ctx in FILLERS:
            self.bases[(site, ctx)] = whole_half(
                sc, site * per_site + ctx, 1 - kept, start)
            start = self.bases[(site, ctx)] + 0x1000
        for site, ctx in [(VICTIM, SIBLING_CTX)] + [(s, 0) for s in OBSERVED]:
            self.bases[(site, ctx)] = whole_half(
                sc, site * per_site + ctx, kept, start)
            start = self.bases[(site, ctx)] + 0x1000
        self.bases[(VICTIM, VICTIM_CTX)] = self.victim

    def range_of(self, sc, site, ctx):
        base = self.bases[(site, ctx)]
        return base, base + sc.build.tmpl_bytes


def fill_wait(sc, phase, base, limit=40000):
    """Every line of a template issued in this run of the test."""
    sc.cmd("FILLWAITFROM", PHASE_ARMARKS[phase], "%x" % base,
           "%x" % (base + sc.build.tmpl_bytes),
           sc.build.tmpl_bytes // LINE_BYTES, limit)


def evicted_by_fillers(sc, layout):
    """The cache model over the setup: the victim's lines of phases 12 to 15
    are evicted, its other lines and every other copy stay."""
    per_site = sc.build.ctx_per_site
    cache = sm.WarmCache(sc.build)
    order = [(VICTIM, VICTIM_CTX), (VICTIM, SIBLING_CTX)]
    for key in order + list(FILLERS) + [(s, 0) for s in OBSERVED]:
        cache.write_base(key[0] * per_site + key[1], layout.bases[key])
    for key in order:
        ctx = key[0] * per_site + key[1]
        cache.activate(ctx)
        cache.run(ctx, cache.dispatch(ctx))
    for site, ctx in FILLERS:
        cache.activate(site * per_site + ctx)
    for site, ctx in FILLERS:
        number = site * per_site + ctx
        cache.run(number, cache.dispatch(number))
    for site in OBSERVED:
        cache.activate(site * per_site, rt=site == RT_SITE)
    victim = VICTIM * per_site + VICTIM_CTX
    missing = [line * LINE_BYTES for line in cache.lines(layout.victim)
               if cache.cache.lookup(victim, line) is None]
    assert missing == layout.evicted, missing
    for site, ctx in [(VICTIM, SIBLING_CTX)] + [(s, 0) for s in OBSERVED]:
        number = site * per_site + ctx
        assert all(cache.cache.lookup(number, line) is not None
                   for line in cache.lines(layout.bases[(site, ctx)]))
    return cache


# =============================================================================
# Streams
# =============================================================================

class Port:
    """One port's stream in parts, each started by the script."""

    def __init__(self, sc, site, centres, splits):
        self.site = site
        self.stream, self.windows, self.threshold = corner.stream_for(
            sc, site, centres, g.SHAPES[site])
        self.files = corner.parts(sc, site, self.stream, splits)


def beat(offset):
    return (SPLIT + offset) * sm.LANES + 3


def ports_for(sc, rt_beats):
    ports = {}
    first = g.pulse_centres(1, 30, first_beat=FIRST_BEAT)
    for site in OBSERVED:
        if site == RT_SITE:
            main = [beat(b) for b in rt_beats]
        else:
            main = [beat(600 * (site + 1) + k * site_tests.OBSERVED_SPACING)
                    for k in range(OBSERVED_COUNT)]
        ports[site] = Port(sc, site, first + main, [SPLIT])
    main = [beat(VICTIM_BEAT), beat(VICTIM_BEAT + SECOND_GAP),
            beat(NEXT_BEAT), beat(NEXT_BEAT + NEXT_GAP)]
    splits = [SPLIT, SPLIT + NEXT_BEAT - 200]
    ports[VICTIM] = Port(sc, VICTIM, first + main, splits)
    return ports


# =============================================================================
# Records
# =============================================================================

def hexes(sc, name, *values):
    sc.cmd(name, *["%x" % value for value in values])


def victim_tag(phase, serial, ctx):
    return site_tests.tag_of(phase, VICTIM, serial, ctx)


def add_job(sc, site, ctx, pulses, tag, watchdog=0, rt=False):
    words = sm.encode_descriptor(ctx, pulses, rt, True, watchdog, tag)
    sc.cmd("DESC", site, *["%x" % w for w in words])
    job = g.Job(site, ctx, words, sc.build)
    sc.jobs.append(job)
    return job


def expect_aborted(sc, job, windows, done, status):
    """Pulse records up to the abort, none of the aborted pulse or after,
    and the job record with the counts so far."""
    site_tests.expect(sc, job, windows[:done], status=status)
    state = sc.context(job.site, job.ctx)
    for index in range(done, len(windows)):
        capture = windows[index]
        result = sm.measure(capture.x_re, capture.x_im, *state.template,
                            state.mode, state.span, state.main_min,
                            state.side_max)
        words = sm.encode_pulse_record(job.ctx, state.gen, result, job.tag,
                                       capture.timestamp, index, capture.seq)
        sc.expect(job.site, words, [g.MASK32] * 7 + [0x7FFFFFFF],
                  g.FORBIDDEN)


# =============================================================================
# One run, without and then with the fault
# =============================================================================

class Fault:
    """What a run does to the victim's job and where it lands."""

    def __init__(self, kind, rt_beats, bad_line=None, slow=(), watchdog=0,
                 touch_tail=0, rt_index=0):
        self.kind = kind
        self.rt_beats = rt_beats
        self.bad_line = bad_line
        self.slow = slow
        self.watchdog = watchdog
        self.touch_tail = touch_tail
        self.rt_index = rt_index


def abort_run(sc, fault):
    build = sc.build
    per_site = build.ctx_per_site
    layout = Layout(sc)
    evicted_by_fillers(sc, layout)
    ports = ports_for(sc, fault.rt_beats)
    victim_windows = ports[VICTIM].windows
    lines = build.tmpl_bytes // LINE_BYTES
    vlow, vhigh = layout.range_of(sc, VICTIM, VICTIM_CTX)
    status = sm.JOB_TIMEOUT if fault.kind == "watchdog" else \
        sm.JOB_POISONED
    cause = sm.ERR_TIMEOUT if fault.kind == "watchdog" else sm.ERR_POISON
    if fault.bad_line is not None:
        bad = vlow + fault.bad_line * LINE_BYTES
    sc.cycles = (SPLIT + NEXT_BEAT) + 2 * TOUCH_SYNC + 60000

    sc.note("victim lines of phases 12 to 15 answer late")
    for first, last, extra in fault.slow:
        sc.cmd("SLOW", "%x" % (vlow + first * LINE_BYTES),
               "%x" % (vlow + last * LINE_BYTES), extra)
    for phase in (CLEAN, FAULTY):
        sc.note("phase %d: setup" % phase)
        sc.contexts.clear()
        sc.cmd("ARMARK", PHASE_ARMARKS[phase])
        sc.cmd("MEMCFG", MEM_LATENCY, MEM_LATENCY, 0, 0)
        g.global_setup(sc)
        for site in sorted(ports):
            port = ports[site]
            sc.setup_site(site, port.threshold, build.win, build.win // 2,
                          dq_entries=32, cq_entries=64,
                          ring_offset=site_tests.RING_OFFSETS[phase])
        for (site, ctx), base in sorted(layout.bases.items()):
            template = g.template_for(build, 26 + 2 * ctx, g.SHAPES[site])
            sc.setup_context(site, ctx, template, span=3, base=base)

        sc.note("victim and sibling touched, first window on both")
        watchdog = fault.watchdog if phase == FAULTY else 0
        job = add_job(sc, VICTIM, VICTIM_CTX, 3,
                      victim_tag(phase, 1, VICTIM_CTX), watchdog=watchdog)
        sibling = add_job(sc, VICTIM, SIBLING_CTX, 3,
                          victim_tag(phase, 2, SIBLING_CTX))
        sibling_next = add_job(sc, VICTIM, SIBLING_CTX, 2,
                               victim_tag(phase, 3, SIBLING_CTX))
        sc.kick(VICTIM)
        site_tests.active(sc, VICTIM, VICTIM_CTX)
        # The watchdog counts from the end of the victim's touch, so the
        # traffic starts a fixed time after its last touch fill is issued
        fill_wait(sc, phase, layout.victim)
        sc.cmd("TMARK", TOUCH_MARK)
        fill_wait(sc, phase, layout.bases[(VICTIM, SIBLING_CTX)])
        sc.cmd("WAIT", 400)
        sc.write(sm.reg_site(VICTIM, "CAP_CTRL"), 1)
        sc.cmd("SRC", VICTIM, ports[VICTIM].files[0], 0)
        for ctx in (VICTIM_CTX, SIBLING_CTX):
            sc.poll(sm.reg_stat(VICTIM, ctx, "STAT_PULSES"), 1, g.MASK32)

        sc.note("fillers touch and run one pulse each, evicting 16 lines")
        fillers = []
        for site, ctx in FILLERS:
            fillers.append(add_job(sc, site, ctx, 1, FILLER_TAGS[phase] |
                                   site << 16 | ctx))
        for site in OBSERVED:
            sc.kick(site)
        for site, ctx in FILLERS:
            site_tests.active(sc, site, ctx)
        for key in FILLERS:
            fill_wait(sc, phase, layout.bases[key])
        sc.cmd("WAIT", 400)
        for site in OBSERVED:
            sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
            sc.cmd("SRC", site, ports[site].files[0], 0)
        for site, ctx in FILLERS:
            corner.job_idle(sc, site, ctx)
        for filler in fillers:
            site_tests.expect(sc, filler, ports[filler.site].windows[:1])

        sc.note("observed jobs, one a window, site 2 real-time")
        observed = {}
        for site in OBSERVED:
            observed[site] = [
                site_tests.add_job(sc, phase, site, 0, 1, serial,
                                   rt=site == RT_SITE)
                for serial in range(1, len(ports[site].windows))]
            sc.kick(site)
        for site in OBSERVED:
            site_tests.active(sc, site, 0)
            fill_wait(sc, phase, layout.bases[(site, 0)])
        sc.cmd("WAIT", 400)

        sc.note("every port starts its main part in one cycle")
        sc.cmd("ARMARK", MAIN_ARMARKS[phase])
        if phase == FAULTY:
            sc.cmd("ERRALLOW", VICTIM)
        if phase == FAULTY and fault.bad_line is not None:
            sc.cmd("MEMERR", "%x" % bad, "%x" % (bad + LINE_BYTES),
                   g.RESP_SLVERR)
        sc.cmd("WAITFROM", TOUCH_MARK, TOUCH_SYNC)
        for site in sorted(ports):
            sc.cmd("SRC", site, ports[site].files[1], 0)
        sc.cmd("TMARK", MAIN_MARKS[phase])
        sc.cmd("WAIT", 8)
        for site in sorted(ports):
            sc.cmd("SRCCHK", site)

        sc.note("the victim's job ends, then its next job is accepted")
        sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % job.tag, 40000)
        if phase == FAULTY:
            expect_aborted(sc, job, victim_windows[:3], 1, status)
            sc.read(sm.reg_site(VICTIM, "ERR_CAUSE"), cause)
            sc.read(sm.reg_site(VICTIM, "IRQ_STATUS"), 2, 2)
            sc.read(sm.reg_global("FAULT"), 1 << VICTIM,
                    (1 << build.ports) - 1)
            sc.write(sm.reg_site(VICTIM, "ERR_CAUSE"), cause)
            sc.read(sm.reg_site(VICTIM, "ERR_CAUSE"), 0)
            sc.cmd("ERRCLR")
        else:
            site_tests.expect(sc, job, victim_windows[:3])
        site_tests.expect(sc, sibling, victim_windows[:3])
        # Both jobs on the shared windows have ended, so the site holds none
        sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % sibling.tag, 40000)
        corner.job_idle(sc, VICTIM, VICTIM_CTX, 20000)
        sc.read(sm.reg_global("SEG_USED", VICTIM), 0, 0x1FF)
        sc.cmd("ARMARK", NEXT_ARMARKS[phase])
        following = add_job(sc, VICTIM, VICTIM_CTX, 2,
                            victim_tag(phase, 4, VICTIM_CTX))
        sc.kick(VICTIM)
        site_tests.active(sc, VICTIM, VICTIM_CTX)
        site_tests.expect(sc, following, victim_windows[3:5])
        site_tests.expect(sc, sibling_next, victim_windows[3:5])
        sc.cmd("WAITFROM", MAIN_MARKS[phase], NEXT_BEAT - 400)
        corner.play(sc, VICTIM, ports[VICTIM].files[2])

        for site in OBSERVED:
            for serial, window in enumerate(ports[site].windows[1:]):
                site_tests.expect(sc, observed[site][serial], [window])
        for site in OBSERVED:
            sc.cmd("WAITTAG", "%x" % site_tests.SITE_MASK,
                   "%x" % (site_tests.PHASE_TAGS[phase] | site << 16),
                   sc.cycles)
            if phase == FAULTY:
                sc.cmd("DISTURB", site, "%x" % site_tests.SITE_MASK,
                       "%x" % (site_tests.PHASE_TAGS[CLEAN] | site << 16),
                       "%x" % (site_tests.PHASE_TAGS[FAULTY] | site << 16),
                       MAIN_MARKS[CLEAN], MAIN_MARKS[FAULTY],
                       build.group_cycles)
        sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % following.tag, 40000)
        sc.read(sm.reg_stat(VICTIM, VICTIM_CTX, "STAT_PULSES"),
                3 if phase == FAULTY else 5)

        sc.note("fills of the victim's next job")
        if phase == CLEAN:
            # Its lines were refilled by the second pulse, so nothing misses
            sc.cmd("FILLSET", NEXT_ARMARKS[phase], "%x" % vlow, "%x" % vhigh,
                   0)
        elif fault.kind == "watchdog":
            hexes(sc, "KEPT", vlow, vhigh, MAIN_ARMARKS[phase],
                  NEXT_ARMARKS[phase], job.tag, len(layout.evicted),
                  *layout.evicted)
        else:
            cold = sm.WarmCache(build)
            number = VICTIM * per_site + VICTIM_CTX
            cold.write_base(number, vlow)
            cold.poison(number)
            misses, outcome = cold.activate(number)
            assert outcome == "warm" and len(misses) == lines
            sc.cmd("FILLSET", NEXT_ARMARKS[phase], "%x" % vlow, "%x" % vhigh,
                   len(misses))

        if phase == CLEAN:
            site_tests.next_phase(sc)
            continue

        sc.note("the fault landed on the victim's second pulse")
        clean_tag = site_tests.tag_of(CLEAN, VICTIM, 1, VICTIM_CTX)
        rt_tag = [site_tests.tag_of(p, RT_SITE, fault.rt_index, 0)
                  for p in (CLEAN, FAULTY)] if fault.kind == "suspended" \
            else None
        if fault.kind == "suspended":
            hexes(sc, "SUSPENDED", vlow, vhigh, bad, bad + LINE_BYTES,
                  MAIN_ARMARKS[CLEAN], NEXT_ARMARKS[CLEAN], MAIN_MARKS[CLEAN],
                  MAIN_ARMARKS[FAULTY], MAIN_MARKS[FAULTY], job.tag,
                  clean_tag, 1, rt_tag[CLEAN], rt_tag[FAULTY], build.w_exh,
                  sm.DRAIN_MAX, RECORD_LIMIT)
        else:
            if fault.kind == "watchdog":
                expiry = fault.watchdog * sm.WDOG_UNIT
                sc.cmd("DONEFROM", "%x" % job.tag, TOUCH_MARK, expiry,
                       expiry + fault.touch_tail + RECORD_LIMIT)
                source = (0, 0)
            else:
                source = (bad, bad + LINE_BYTES)
            hexes(sc, "INFLIGHT", vlow, vhigh, 2 * PHASE_LINES * LINE_BYTES,
                  MAIN_ARMARKS[CLEAN], NEXT_ARMARKS[CLEAN], MAIN_MARKS[CLEAN],
                  MAIN_ARMARKS[FAULTY], NEXT_ARMARKS[FAULTY],
                  MAIN_MARKS[FAULTY], *source, job.tag, clean_tag, 1,
                  site_tests.SITE_MASK,
                  site_tests.PHASE_TAGS[FAULTY] | RT_SITE << 16, RECORD_LIMIT)
        site_tests.finish(sc, list(OBSERVED) + [VICTIM])

    sc.note("every real-time job of both runs within L_RT")
    rt_count = len(fault.rt_beats)
    sc.cmd("RTBOUND", "%x" % site_tests.BOTH_PHASES_SITE_MASK,
           "%x" % (site_tests.PHASE_TAGS[CLEAN] | RT_SITE << 16), build.w_exh,
           sm.QUANTUM + sm.DRAIN_MAX, 2 * rt_count, 0)


# =============================================================================
# Tests
# =============================================================================

def test_abort_running_watchdog(sc):
    """The watchdog of the victim's job expires while its second pulse
    stalls on late refills of its evicted lines in the correlator."""
    abort_run(sc, Fault("watchdog", (300, 4300, 6300), slow=((48, 64, 500),),
                        watchdog=27, touch_tail=600))


def test_abort_running_fill_error(sc):
    """A refill of the victim's evicted line 53 (phase 13) is answered with
    SLVERR while its second pulse runs."""
    abort_run(sc, Fault("fill_error", (300, 4300, 6300), bad_line=53,
                        slow=((48, 64, 500),)))


def test_abort_suspended_poison(sc):
    """A real-time pulse of site 2 preempts the victim's second pulse in
    phase 11, after the refill of its first evicted line has been issued.
    That late fill is answered with SLVERR while the pulse is suspended."""
    # The second real-time window is placed so that its job is ready 8
    # cycles after the refill of line 48 is issued, as measured in this run,
    # which checks that order
    abort_run(sc, Fault("suspended", (300, 1695, 6300),
                        bad_line=EVICTED_FIRST, slow=((48, 49, 250),),
                        rt_index=2))


TESTS = {
    "abort_running_watchdog": test_abort_running_watchdog,
    "abort_running_fill_error": test_abort_running_fill_error,
    "abort_suspended_poison": test_abort_suspended_poison,
}
