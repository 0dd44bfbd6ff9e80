# =============================================================================
# tests_abort_stats.py : results that meet an abort, ring write errors
# =============================================================================

import gen_top as g
import saw_model as sm
import tests_corner as corner
import tests_site as site_tests

SITE = 0
CTX = 0
MEM_LATENCY = 20
PART_BEATS = 64
PULSE_BEAT = 16
RECORD_LIMIT = 20000
WARM_TAG = 0x7A000000
SWEEP_TAG = 0x7B000000
RESET_TAG = 0x7C000000
HALT_TAG = 0x7D000000
TAG_MASK = 0xFF000000
ITERATION_MASK = 0xFFFF0000
SWEEP_MARK = 100
HALT_RING = 0x2000
CQ_ENTRIES = 9
DQ_ENTRIES = 64
RECORD_BYTES = 32
BURST_BEATS = 30


# =============================================================================
# Shared pieces
# =============================================================================

def one_pulse_parts(sc, count, spacing=PART_BEATS, per_part=1):
    """A stream cut into parts of per_part pulses, played one by one."""
    centres = [(k * spacing + PULSE_BEAT) * sm.LANES + 3
               for k in range(count * per_part)]
    shape = g.SHAPES[SITE]
    stream, windows, threshold = corner.stream_for(sc, SITE, centres, shape)
    splits = [k * spacing * per_part for k in range(1, count)]
    files = corner.parts(sc, SITE, stream, splits)
    return windows, threshold, files


def context_setup(sc, windows, threshold, cq_entries=16, ring_offset=0,
                  contexts=(CTX,), split=True):
    build = sc.build
    sc.setup_site(SITE, threshold, build.win, build.win // 2,
                  dq_entries=DQ_ENTRIES, cq_entries=cq_entries,
                  ring_offset=ring_offset)
    for ctx in contexts:
        template = g.template_for(build, build.win // 2 - 2 + 3 * ctx,
                                  g.SHAPES[SITE])
        limits = g.limits_between(sc, windows, template, sm.MODE_EXHAUSTIVE,
                                  3) if split else (0, sm.RHO_ONE)
        sc.setup_context(SITE, ctx, template, span=3, main_min=limits[0],
                         side_max=limits[1])


def add_job(sc, ctx, pulses, tag, watchdog=0, pulse_records=True):
    words = sm.encode_descriptor(ctx, pulses, False, pulse_records, watchdog,
                                 tag)
    sc.cmd("DESC", SITE, *["%x" % w for w in words])
    job = g.Job(SITE, ctx, words, sc.build)
    sc.jobs.append(job)
    return job


def loosen(sc, first, word_masks):
    """Clear mask bits of the expected records from index first on."""
    for n in range(first, len(sc.expected)):
        site, required, words, masks = sc.expected[n]
        masks = [m & ~word_masks.get(i, 0) for i, m in enumerate(masks)]
        sc.expected[n] = (site, required, words, masks)


def expect_any_end(sc, job, window):
    """The pulse record if its result was kept, then a job record whose
    status and counts check_stats compares with the pulse records."""
    first = len(sc.expected)
    site_tests.expect(sc, job, [window], pulses=g.OPTIONAL)
    loosen(sc, first + 1, {0: 0xFF << 16, 2: g.MASK32, 3: g.MASK32})


def log_stats(sc, label, tags):
    """Every statistics register of the context, for check_stats."""
    names = ("STAT_PULSES", "STAT_PASSED", "STAT_FAILED", "STAT_INVALID",
             "STAT_EDGE", "STAT_RHO_SUM", "STAT_RHO_MIN", "STAT_RHO_MAX")
    addresses = [sm.reg_stat(SITE, CTX, name) for name in names]
    addresses += [sm.reg_stat(SITE, CTX, "STAT_HIST", k) for k in range(8)]
    for addr in addresses:
        sc.cmd("RLOG", label, "%x" % addr)
    sc.stat_checks.append(("point", label, SITE, CTX, len(tags)) +
                          tuple("%x" % tag for tag in tags))


# =============================================================================
# Watchdog expiry against a result in the drain
# =============================================================================

def watchdog_sweep(sc, offsets):
    """One-pulse jobs with a watchdog of 1,024 cycles, each window started
    offsets[k] cycles after its job's descriptor is made available.

    The offsets are placed so that the last MAC cycle of the pulse moves
    across the expiry, through the drain. Every job must end with a record
    that agrees with its pulse records, and the statistics with both.
    """
    windows, threshold, files = one_pulse_parts(sc, len(offsets) + 1)
    sc.cycles = len(offsets) * 4000 + 40000

    sc.note("setup, context 0 warmed by a first job")
    sc.cmd("MEMCFG", MEM_LATENCY, MEM_LATENCY, 0, 0)
    g.global_setup(sc)
    context_setup(sc, windows, threshold)
    sc.cmd("ERRALLOW", SITE)
    warm = add_job(sc, CTX, 1, WARM_TAG)
    sc.kick(SITE)
    site_tests.active(sc, SITE, CTX)
    corner.touched(sc, sc.context(SITE, CTX).base)
    sc.cmd("WAIT", 200)
    sc.write(sm.reg_site(SITE, "CAP_CTRL"), 1)
    sc.cmd("SRC", SITE, files[0], 0)
    site_tests.expect(sc, warm, windows[:1])
    sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % warm.tag, RECORD_LIMIT)
    tags = [warm.tag]
    log_stats(sc, 0, tags)

    sc.note("one job at a time, its window later each time")
    for k, offset in enumerate(offsets):
        job = add_job(sc, CTX, 1, SWEEP_TAG | k, watchdog=1)
        sc.kick(SITE)
        sc.cmd("TMARK", SWEEP_MARK + k)
        sc.cmd("WAITFROM", SWEEP_MARK + k, offset)
        sc.cmd("SRC", SITE, files[k + 1], 0)
        expect_any_end(sc, job, windows[k + 1])
        sc.cmd("WAITTAG", "%x" % g.MASK32, "%x" % job.tag, RECORD_LIMIT)
        sc.cmd("WAIT", 200)
        tags.append(job.tag)
        log_stats(sc, k + 1, tags)

    sc.stat_checks.append(("straddle", "%x" % TAG_MASK, "%x" % SWEEP_TAG,
                           sm.JOB_TIMEOUT))
    sc.read(sm.reg_site(SITE, "ERR_CAUSE"), sm.ERR_TIMEOUT)
    sc.read(sm.reg_ctx(SITE, CTX, "CTX_STATUS"), 0, 0x6)
    sc.read(sm.reg_global("SEG_USED", SITE), 0, 0x1FF)
    sc.read(sm.reg_global("SEG_FREE"), sm.NUM_SEGMENTS, 0x1FF)


def test_abort_stats_watchdog(sc):
    """Watchdog expiry with the job's only pulse in the drain."""
    # The expiry comes about 1,075 cycles after the descriptor, and the last
    # MAC cycle about W_EXH + 75 cycles after the window is started, so the
    # middle offset puts it about 20 cycles ahead of the expiry
    centre = 1075 - 20 - sc.build.w_exh - 75
    offsets = list(range(centre - 80, centre + 81, 4))
    watchdog_sweep(sc, offsets)


# =============================================================================
# Site reset against a result in the drain
# =============================================================================

def test_abort_stats_site_reset(sc):
    """A site reset written while the only pulse of the site drains.

    The statistics are cleared by the reset and must stay clear. A job
    that ends before the reset may leave its records, and one that does not
    leaves none.
    """
    build = sc.build
    # The last MAC cycle comes about W_EXH + 75 cycles after the window is
    # started and the job record about 45 cycles later, so the sweep runs
    # from resets ahead of the last MAC to resets after the record
    centre = build.w_exh + 100
    delays = list(range(centre - 90, centre + 91, 6))
    windows, threshold, files = one_pulse_parts(sc, len(delays))
    sc.cycles = len(delays) * 8000 + 40000
    lines = build.tmpl_bytes // 64

    sc.cmd("MEMCFG", MEM_LATENCY, MEM_LATENCY, 0, 0)
    g.global_setup(sc)
    sc.cmd("ERRALLOW", SITE)
    for k, delay in enumerate(delays):
        sc.note("reset %d cycles after the window is started" % delay)
        for key in [key for key in sc.contexts if key[0] == SITE]:
            del sc.contexts[key]
        sc.cmd("ARMARK", SWEEP_MARK + k)
        context_setup(sc, windows, threshold)
        job = add_job(sc, CTX, 1, RESET_TAG | k)
        sc.kick(SITE)
        site_tests.active(sc, SITE, CTX)
        base = sc.context(SITE, CTX).base
        sc.cmd("FILLWAITFROM", SWEEP_MARK + k, "%x" % base,
               "%x" % (base + build.tmpl_bytes), lines, 40000)
        sc.cmd("WAIT", 300)
        sc.write(sm.reg_site(SITE, "CAP_CTRL"), 1)
        sc.cmd("SRC", SITE, files[k], 0)
        sc.cmd("TMARK", SWEEP_MARK + k)
        sc.cmd("WAITFROM", SWEEP_MARK + k, delay)
        sc.cmd("SRSTART", SITE)
        sc.cmd("SRWAIT", SITE, 20000, 0,
               "%x" % sm.reg_site(SITE, "CQ_SIZE"), 0)
        site_tests.expect(sc, job, [windows[k]], pulses=g.OPTIONAL,
                          record=g.OPTIONAL, seqs=[0])
        site_tests.reset_values(sc, SITE, [CTX])
        sc.cmd("WAIT", 300)
        for name, value in sm.ContextStats().registers()[0].items():
            sc.read(sm.reg_stat(SITE, CTX, name), value)
    sc.read(sm.reg_global("SEG_FREE"), sm.NUM_SEGMENTS, 0x1FF)
    sc.stat_checks.append(("jobs", "%x" % TAG_MASK, "%x" % RESET_TAG, 1,
                           len(delays) - 1))


# =============================================================================
# Completion write errors while pulses are dispatched
# =============================================================================

class Halt:
    """One stretch of a site that a failed record write ends."""

    def __init__(self, distance, latency=MEM_LATENCY, pulse_records=True,
                 short=2, queued=False):
        self.distance = distance
        self.latency = latency
        self.pulse_records = pulse_records
        self.short = short
        self.queued = queued


def cpl_error_sweep(sc, halts, windows_per_part, spacing):
    """Site 0 with all its contexts busy on a ring of 9 entries.

    Each stretch sets an error on the ring entry distance records ahead of
    CQ_PROD, so the write of that record is answered SLVERR. The site must
    halt with CQ_PROD at that entry, keep the records before it and post
    none after it, and run again from there once ENABLE is written.
    """
    build = sc.build
    contexts = list(range(build.ctx_per_site))
    count = len(halts) + 1
    windows, threshold, files = one_pulse_parts(
        sc, count, spacing=spacing, per_part=windows_per_part)
    sc.cycles = count * 40000 + 40000
    ring = g.CQ_REGION + SITE * g.RING_STRIDE + HALT_RING

    sc.note("setup, a ring of %d entries" % CQ_ENTRIES)
    sc.cmd("MEMCFG", MEM_LATENCY, MEM_LATENCY, 0, 0)
    g.global_setup(sc)
    context_setup(sc, windows, threshold, cq_entries=CQ_ENTRIES,
                  ring_offset=HALT_RING, contexts=contexts, split=False)
    sc.cmd("ERRALLOW", SITE)
    sc.write(sm.reg_site(SITE, "CAP_CTRL"), 1)

    produced = 0
    descriptors = 0
    for k in range(count):
        halt = halts[k] if k < len(halts) else None
        part = windows[k * windows_per_part:(k + 1) * windows_per_part]
        tag_base = HALT_TAG | k << 16
        if halt:
            entry = (produced + halt.distance) % CQ_ENTRIES
            sc.note("stretch %d: the write to entry %d fails" % (k, entry))
            sc.cmd("MEMCFG", halt.latency, halt.latency, 0, 0)
            address = ring + RECORD_BYTES * entry
            sc.cmd("MEMERR", "%x" % address, "%x" % (address + RECORD_BYTES),
                   g.RESP_SLVERR)
        else:
            sc.note("stretch %d: no error" % k)

        jobs = []
        for ctx in contexts:
            if halt and not halt.pulse_records:
                pulses = 2
            elif halt and ctx == 0:
                pulses = halt.short
            else:
                pulses = len(part)
            records = not halt or halt.pulse_records
            if ctx == 0 and halt and halt.queued:
                continue
            jobs.append((add_job(sc, ctx, pulses, tag_base | ctx,
                                 pulse_records=records), part[:pulses]))
        if halt and halt.queued:
            # Three one-pulse jobs for context 0, the third held in the
            # intake until the first ends, so it is accepted just as the
            # record that ends the first is written
            for serial in range(3):
                jobs.append((add_job(sc, 0, 1, tag_base | serial << 4),
                             part[serial:serial + 1]))
        descriptors += len(jobs)
        sc.kick(SITE)
        for ctx in contexts:
            site_tests.active(sc, SITE, ctx)
        if halt and halt.queued:
            site_tests.active(sc, SITE, 0, 6, 6)
        # Dispatch waits until every window of the stretch has been claimed,
        # so the pulses of all four contexts then compete for ring room and
        # no window arrives around the halt
        sc.write(sm.reg_global("CTRL"), 0)
        sc.cmd("WAIT", 100)
        sc.cmd("SRC", SITE, files[k], 0)
        sc.cmd("SRCWAIT", SITE)
        sc.cmd("WAIT", 200)
        sc.write(sm.reg_global("CTRL"), 1)

        first = len(sc.expected)
        for job, claimed in jobs:
            if halt:
                site_tests.expect(sc, job, claimed, pulses=g.OPTIONAL,
                                  record=g.OPTIONAL)
            else:
                site_tests.expect(sc, job, claimed)
        # The windows that a halt drops commit nothing, so the sequence
        # numbers after the first halt are not known here
        loosen(sc, first, {7: 0x7FFFFFFF})
        if not halt:
            sc.cmd("WAITTAG", "%x" % ITERATION_MASK, "%x" % tag_base,
                   sc.cycles)
            break

        # The poll leaves the bus to the ring service between its reads, so
        # the records ahead of the failing one are taken
        sc.poll(sm.reg_site(SITE, "SITE_STATUS"), 2, 2, 40000)
        sc.cmd("HALTWAIT", SITE, 20000, 6)
        sc.cmd("WAIT", 400)
        produced = entry
        sc.stat_checks.append(("count", SITE, "%x" % ITERATION_MASK,
                               "%x" % tag_base, halt.distance))
        sc.read(sm.reg_site(SITE, "ERR_CAUSE"), sm.ERR_CPL_WRITE)
        sc.read(sm.reg_site(SITE, "IRQ_STATUS"), 2, 2)
        sc.read(sm.reg_site(SITE, "CQ_PROD"), entry)
        sc.read(sm.reg_site(SITE, "DQ_CONS"), descriptors % DQ_ENTRIES)
        sc.read(sm.reg_site(SITE, "CQ_SIZE"), CQ_ENTRIES)
        sc.read(sm.reg_site(SITE, "CAP_CTRL"), 1)
        for ctx in contexts:
            sc.read(sm.reg_ctx(SITE, ctx, "CTX_STATUS"), 0, 0x6)
        sc.read(sm.reg_global("SEG_USED", SITE), 0, 0x1FF)

        sc.note("restart at the current indices")
        sc.cmd("ERRCLR")
        sc.write(sm.reg_site(SITE, "ERR_CAUSE"), sm.ERR_CPL_WRITE)
        sc.write(sm.reg_site(SITE, "IRQ_STATUS"), 2)
        sc.write(sm.reg_site(SITE, "SITE_CTRL"), 1)
        sc.read(sm.reg_site(SITE, "SITE_STATUS"), 0)

    sc.read(sm.reg_site(SITE, "ERR_CAUSE"), 0)
    for ctx in contexts:
        sc.read(sm.reg_ctx(SITE, ctx, "CTX_STATUS"), 0, 0x6)
    sc.read(sm.reg_global("SEG_USED", SITE), 0, 0x1FF)
    sc.read(sm.reg_global("SEG_FREE"), sm.NUM_SEGMENTS, 0x1FF)


def test_abort_stats_cpl_error(sc):
    """A failed completion write at every distance from CQ_PROD, with
    pulses waiting for ring room on all four contexts."""
    # The memory latency moves the error response against the dispatches
    halts = [Halt(1 + k % (CQ_ENTRIES - 1), latency)
             for k, latency in enumerate(range(4, 52, 2))]
    cpl_error_sweep(sc, halts, 8, BURST_BEATS)


def test_abort_stats_cpl_wrap(sc):
    """Pairs of failed writes, the second after a restart and on a job
    record at the last entry of the ring or at entry 0, with the memory
    latency moved from pair to pair."""
    halts = []
    produced = 0
    for pair, latency in enumerate(range(1, 17)):
        target = (CQ_ENTRIES - 1, 0)[pair % 2]
        second = 1 + pair % 5
        first = (target - second) % CQ_ENTRIES
        halts.append(Halt((first - produced) % CQ_ENTRIES, latency))
        halts.append(Halt(second, latency, queued=True))
        produced = target
    cpl_error_sweep(sc, halts, 8, BURST_BEATS)


TESTS = {
    "abort_stats_watchdog": test_abort_stats_watchdog,
    "abort_stats_site_reset": test_abort_stats_site_reset,
    "abort_stats_cpl_error": test_abort_stats_cpl_error,
    "abort_stats_cpl_wrap": test_abort_stats_cpl_wrap,
}

