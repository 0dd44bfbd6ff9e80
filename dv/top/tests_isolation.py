# =============================================================================
# tests_isolation.py : isolation, fairness and real-time top-level tests
# =============================================================================

import math

import numpy as np

import gen_top as g
import saw_model as sm

BURST_GAP = 40
RT_TAG = 0x60000000
RT_MASK = 0xF0000000
FLOOD_TAG = 0x7F000000
FLOOD_JOB = 60000
FLOOD_LISTED = 1000
FLOOD_BURST = (24, 48)
WARMUP = 100000
SHARE_SPAN = 1000000
SHORT_WARMUP = 25000
SHORT_SPAN = 250000
SHARE_PERMILLE = 20
BACKGROUND_PULSES = 400
PREEMPTIONS_LEAST = 20
MEMORY = (10, 60, 5, 1)


# =============================================================================
# Helpers
# =============================================================================

def flooder(sc):
    """The last port floods, so the sites below it keep their numbers."""
    return sc.build.ports - 1


def spread_base(sc, site, ctx, index):
    """Template bases whose lines alternate between the two halves of the
    sets with the index.

    The set index is skewed by the owning context, whose skew can flip the
    top set bit, so the half of the base undoes that flip.
    """
    owner = site * sc.build.ctx_per_site + ctx
    flip = sm.cache_set(0, owner, sc.build.contexts) >= sm.CACHE_SETS // 2
    half = (index % 2) ^ int(flip)
    return g.TMPL_REGION + index * g.TMPL_STRIDE + half * 0x1000


def flood_period(build):
    """Flood windows a multiple of 64 samples apart, so that at least six
    timestamp bits of their records are the same in every window."""
    return math.lcm(build.win, 64)


def flood_pattern(sc, shape):
    """One period of garbage that the looping source replays."""
    build = sc.build
    period = flood_period(build)
    assert period % sm.LANES == 0
    repeats = 12
    low, high = FLOOD_BURST
    burst_re = sc.rng.integers(-1800, 1800, high - low)
    burst_im = sc.rng.integers(-1800, 1800, high - low)
    stream = sm.SampleStream(period * repeats)
    for k in range(repeats):
        stream.add(k * period + low, burst_re, burst_im)
    threshold = sc.threshold_for(shape)
    captures = sm.detect(stream, threshold, build.win, build.win // 2,
                         build.win)
    windows = [c for c in captures if c.complete]
    first = windows[0]
    for k, capture in enumerate(windows):
        assert capture.timestamp == first.timestamp + k * period
        assert np.array_equal(capture.x_re, first.x_re)
        assert np.array_equal(capture.x_im, first.x_im)
    assert len(windows) >= repeats - 1
    name = sc.stream_file(flooder(sc), stream, "_flood", 0,
                          period // sm.LANES)
    return name, threshold, first


def expect_flood(sc, ctx, job, window, state):
    """Records of identical windows, whichever of them the job claims."""
    result = sm.measure(window.x_re, window.x_im, *state.template, state.mode,
                        state.span, state.main_min, state.side_max)
    # Identical windows lie a multiple of the flood period apart, so only the
    # timestamp bits below its lowest set bit match whichever window the job
    # claims
    period = flood_period(sc.build)
    ts_mask = (period & -period) - 1
    masks = [g.MASK32, g.MASK32, ts_mask, 0, g.MASK32, g.MASK32, g.MASK32, 0]
    for index in range(FLOOD_LISTED):
        words = sm.encode_pulse_record(ctx, state.gen, result, job.tag,
                                       window.timestamp, index, 0)
        sc.expect(flooder(sc), words, masks, g.OPTIONAL)
        sc.post.append((flooder(sc), ctx, job.tag, index, window.x_re,
                        window.x_im, state.template_id, state.mode, 0))


def setup_flooder(sc, contexts, template_index, shape, quota):
    build = sc.build
    name, threshold, window = flood_pattern(sc, shape)
    site = flooder(sc)
    sc.write(sm.reg_global("RESERVE", site), 0)
    sc.write(sm.reg_global("QUOTA", site), quota)
    sc.setup_site(site, threshold, build.win, build.win // 2,
                  dq_entries=8, cq_entries=256)
    for ctx in range(contexts):
        template = g.template_for(build, 30 + 3 * ctx, shape)
        state = sc.setup_context(site, ctx, template, sm.MODE_EXHAUSTIVE,
                                 4, base=spread_base(sc, site, ctx,
                                                 template_index + ctx))
        job = sc.add_job(site, ctx, FLOOD_JOB,
                         tag=FLOOD_TAG | (ctx << 16))
        job.job_expect = g.OPTIONAL
        expect_flood(sc, ctx, job, window, state)
    if contexts:
        sc.kick(site)
    return name


def start_all(sc, sites, flood_name):
    for site in sites + [flooder(sc)]:
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
    for site in sites:
        sc.cmd("SRC", site, "stream%d.txt" % site, 0)
    sc.cmd("SRCLOOP", flooder(sc), flood_name,
           flood_period(sc.build) // sm.LANES)
    sc.cmd("WAIT", 8)
    for site in sites + [flooder(sc)]:
        sc.cmd("SRCCHK", site)


def segment_watch(sc, quota, reserve, sites):
    values = [reserve if site in sites else 0
              for site in range(sc.build.ports)]
    sc.cmd("SEGMON", flooder(sc), 2000, quota, *values)


def reserve_sites(sc, sites, reserve):
    """Reserves for the backlogged sites and none for the idle ones."""
    for site in range(sc.build.ports):
        if site != flooder(sc):
            value = reserve if site in sites else 0
            sc.write(sm.reg_global("RESERVE", site), value)


def finish_sites(sc, sites, windows):
    for site in sites:
        sc.resolve(site, windows[site])
        sc.check_capture(site, len(windows[site]), len(windows[site]))
        for (s, ctx), state in sorted(sc.contexts.items()):
            if s == site and state.jobs:
                sc.read(sm.reg_ctx(site, ctx, "CTX_STATUS"), 0, 0x6)
                sc.read(sm.reg_ctx(site, ctx, "CTX_OVERRUN"), 0)
        sc.read(sm.reg_site(site, "ERR_CAUSE"), 0)
        sc.read(sm.reg_global("SEG_USED", site), 0, 0x1FF)
    sc.read(sm.reg_site(flooder(sc), "ERR_CAUSE"), 0)


def expect_unfinished(sc, site, ctx, windows):
    """Pulse records of a job that outlasts its stream, and no job record."""
    state = sc.context(site, ctx)
    job = state.jobs.pop(0)
    assert not state.jobs and job.pulses > len(windows)
    for index, capture in enumerate(windows):
        result = sm.measure(capture.x_re, capture.x_im, *state.template,
                            state.mode, state.span, state.main_min,
                            state.side_max)
        words = sm.encode_pulse_record(ctx, state.gen, result, job.tag,
                                       capture.timestamp, index, capture.seq)
        sc.expect(site, words, [g.MASK32] * 7 + [0x7FFFFFFF])
        sc.post.append((site, ctx, job.tag, index, capture.x_re,
                        capture.x_im, state.template_id, state.mode, 1))


def site_stream(sc, site, centres):
    build = sc.build
    shape = g.SHAPES[site % len(g.SHAPES)]
    length = (centres[-1] // 8 + 400) * 8
    stream = sm.SampleStream(length)
    for centre in centres:
        sc.random_pulse(stream, centre, shape, (20, 40))
    threshold = sc.threshold_for(shape)
    windows = sc.detect(site, stream, threshold, build.win, build.win // 2,
                        centres)
    sc.stream_file(site, stream)
    return shape, threshold, windows, length


# =============================================================================
# Isolation
# =============================================================================

def burst_gap(build):
    """Beats between the windows of a burst.

    The window buffer takes one row a cycle from all ports together, so four
    ports with windows of 16 rows need more than 64 beats between pulses.
    Five window lengths leave a fifth of the write cycles to the loads.
    """
    return max(BURST_GAP, 5 * (build.win // sm.LANES))


def rt_schedule(count, fast, period, offset):
    """Burst start beats and sizes of one site's real-time jobs."""
    starts = []
    beat = 64 + offset
    for k in range(count):
        starts.append(beat)
        beat += period // 2 if k < fast else period
    return starts


def rt_mode(build, site):
    """Exhaustive real-time jobs, or coarse-then-fine on the odd sites where
    an exhaustive job cannot hold three pulses."""
    if site % 2 == 0 or sm.rt_limit(build, sm.MODE_EXHAUSTIVE) >= 3:
        return sm.MODE_EXHAUSTIVE
    return sm.MODE_COARSE_FINE


def rt_sizes(build, site):
    return min(3, sm.rt_limit(build, rt_mode(build, site)))


def set_weights(sc, weights):
    for site, weight in enumerate(weights):
        sc.write(sm.reg_global("WEIGHT", site), weight)


def wait_touched(sc, build, sites):
    """Waits until every line of every template with jobs has been filled,
    within the touch bound of the sites' longest queue of contexts."""
    sc.note("every template touched before the first window")
    touching = [state for state in sc.contexts.values() if state.jobs]
    queued = max(sum(1 for state in touching if state.site == site)
                 for site in sites)
    g.fill_wait_all(sc, touching,
                    g.touch_bound(build, queued, latency_max=MEMORY[1]))


def check_cold(sc, build, sites, context):
    """Each site's template of the given context is short of its fills."""
    sc.note("traffic while the real-time templates are being touched")
    lines = build.tmpl_bytes // 64
    for site in sites:
        base = sc.context(site, context).base
        copies = sum(1 for state in sc.contexts.values()
                     if state.jobs and state.base == base)
        sc.cmd("FILLBELOW", "%x" % base, "%x" % (base + build.tmpl_bytes),
               copies * lines)


def expect_claimed(sc, site, ctx, windows, bursts, work):
    """Records of real-time jobs whose windows depend on when their template
    warms.

    A context holds one active and one pending job, so a window committed
    while both hold their counts is claimed by neither, and every later job
    takes later windows. The records are listed with only their keys
    compared, and check_records.py matches each pulse record to the window
    that its SEQ names. A job whose windows span two bursts waits for the
    later ones, so only the other jobs are held to the bound, and at least
    a quarter of the jobs must be.
    """
    state = sc.context(site, ctx)
    jobs, state.jobs = state.jobs, []
    keys = [0, g.MASK32] + [0] * 6
    for job in jobs:
        for index in range(job.pulses):
            words = [sm.REC_PULSE | ctx << 8, job.tag, 0, 0, 0, 0,
                     index << 16, 0]
            sc.expect(site, words, keys, g.OPTIONAL)
        sc.expect(site, sm.encode_job_record(ctx, job.tag), keys, g.OPTIONAL)
    prefix = sc.check_claims(site, ctx, jobs, windows, [0] * len(jobs))
    sc.claims.update({
        prefix + "burst": np.array(bursts, np.int64),
        prefix + "latency": np.array((work, sm.QUANTUM + sm.DRAIN_MAX,
                                      len(jobs) // 4), np.int64)})


def test_isolation(sc, bursts=40, fast=3, shared=False, warm=True):
    """Real-time jobs of three backlogged sites beside a flooding port.

    A burst of one to three windows every period, two pulses a window,
    arrives slower than a quarter of the correlator serves it, so
    that the debt a site may run up after real-time work does not overflow
    the claim FIFO of its background context. Ports beyond the four in use
    stay idle with the least weight. With shared set, the real-time context
    of a site uses the background context's template and keeps its own copy
    of it. With warm cleared, the traffic starts while the templates are
    still being touched.
    """
    build = sc.build
    assert build.ports >= 4, "the isolation test needs four sites"
    sites = [0, 1, 2]
    active = sites + [flooder(sc)]
    quota = sm.NUM_SEGMENTS - 3 * 32
    modes = {site: rt_mode(build, site) for site in sites}
    limits = {site: rt_sizes(build, site) for site in sites}
    load = max((limits[site] + 1) / 2 *
               (build.w_exh + build.w_pulse(modes[site])) for site in sites)
    # Switch and recompute cycles weigh more on short coarse-then-fine
    # pulses, so a site that runs them is fed 10 % rather than 3 % slower
    supply = 0.97 if sm.MODE_COARSE_FINE not in modes.values() else 0.9
    period = int(math.ceil(4 * load / supply / 64)) * 64
    sc.note("setup")
    sc.cmd("MEMCFG", *MEMORY)
    g.global_setup(sc)
    if build.ports != 4:
        set_weights(sc, [64 if site in active else 0
                         for site in range(build.ports)])
    windows = {}
    burst_of = {}
    reserve_sites(sc, sites, 32)
    for site in sites:
        starts = rt_schedule(bursts, fast, period, site * period // 3)
        sizes = [1 + (k + site) % limits[site] for k in range(bursts)]
        burst_of[site] = [k for k, size in enumerate(sizes)
                          for _ in range(size)]
        centres = []
        for start, size in zip(starts, sizes):
            centres += g.pulse_centres(size, burst_gap(build),
                                       first_beat=start)
        shape, threshold, windows[site], length = site_stream(sc, site,
                                                              centres)
        sc.cycles = max(sc.cycles, length // 8 + 60000)
        sc.setup_site(site, threshold, build.win, build.win // 2,
                      dq_entries=128, cq_entries=256)
        background = g.template_for(build, 28, shape)
        sc.setup_context(site, 0, background, sm.MODE_EXHAUSTIVE, 3,
                         base=spread_base(sc, site, 0, 2 * site))
        if shared:
            sc.setup_context(site, 2, background, modes[site], 5,
                             base=spread_base(sc, site, 0, 2 * site))
        else:
            sc.setup_context(site, 2, g.template_for(build, 34, shape),
                             modes[site], 5,
                             base=spread_base(sc, site, 2, 2 * site + 1))
        sc.add_job(site, 0, BACKGROUND_PULSES)
        for k, size in enumerate(sizes):
            sc.add_job(site, 2, size, rt=True,
                       tag=RT_TAG | (site << 16) | k)
        sc.kick(site)
    flood = setup_flooder(sc, 2, 6, g.SHAPES[3], quota)
    for site in sites:
        sc.wait_accepted(site)

    # The warm run starts its traffic once every line of every template has
    # been filled. The cache is empty, so every line is filled once, and each
    # site walks its two contexts one after the other. The cold run starts
    # it as soon as the jobs are accepted, so that the first jobs of a site
    # become ready together once warm and run back to back.
    if warm:
        wait_touched(sc, build, active)
    else:
        check_cold(sc, build, sites, 2)

    sc.note("traffic, the flooding port without end")
    segment_watch(sc, quota, 32, sites)
    start_all(sc, sites, flood)
    sc.cmd("WAITREC", sc.cycles)
    if not warm:
        sc.cmd("WAIT", 2 * sm.QUANTUM)
    sc.cmd("SEGEND")

    sc.note("own work plus 2,048 plus 64 for every real-time job")
    sc.check_preemptions(PREEMPTIONS_LEAST)
    for site in sites:
        expect_unfinished(sc, site, 0, windows[site])
        if not warm:
            assert len(burst_of[site]) == len(windows[site])
            expect_claimed(sc, site, 2, windows[site], burst_of[site],
                           build.w_pulse(modes[site]))
    finish_sites(sc, sites, windows)
    for site in sites:
        sc.read(sm.reg_ctx(site, 0, "CTX_STATUS"), 2, 0x6)
        sc.read(sm.reg_ctx(site, 0, "CTX_OVERRUN"), 0)
    if not warm:
        return
    if len(set(modes.values())) == 1:
        sc.cmd("RTBOUND", "%x" % RT_MASK, "%x" % RT_TAG, build.w_exh,
               sm.QUANTUM + sm.DRAIN_MAX, 100, 0)
        return
    for site in sites:
        sc.cmd("RTBOUND", "%x" % (RT_MASK | 0xFF0000),
               "%x" % (RT_TAG | site << 16), build.w_pulse(modes[site]),
               sm.QUANTUM + sm.DRAIN_MAX, bursts, 0)


# =============================================================================
# Fairness
# =============================================================================

def test_fairness(sc, weights, flooder_jobs, span, warmup, sites=(0, 1, 2),
                  margin=0.015, preload=6):
    """Backlogged sites against their weights beside a flooding port.

    A template larger than 4 KiB leaves room in the cache for one context a
    site, so that no pulse stalls on a fill and the pulse count measures the
    share. Sites that are neither listed nor flooding stay idle.
    """
    build = sc.build
    assert len(weights) == build.ports
    assert sm.fairness_applies([w for w in weights])
    sites = list(sites)
    contexts = 4 if build.tmpl_bytes <= 4096 else 1
    backlogged = sites + ([flooder(sc)] if flooder_jobs else [])
    weight_sum = sum(weights[s] for s in backlogged)
    quota = sm.NUM_SEGMENTS - len(sites) * 32
    end_beat = warmup + span + 60000
    sc.note("setup")
    sc.cmd("MEMCFG", 10, 60, 5, 1)
    g.global_setup(sc)
    set_weights(sc, weights)
    reserve_sites(sc, sites, 32)
    # The window buffer writes one row a cycle for all ports together, so the
    # first windows of every port in use, the flooding one included, come far
    # enough apart to leave a fifth of the write cycles spare
    rows = build.win // sm.LANES
    gap = max(BURST_GAP, math.ceil(5 * (len(sites) + 1) * rows / 4))
    windows = {}
    for site in sites:
        # A window every spacing beats keeps each context slightly ahead of
        # its share, so its FIFO neither empties nor overflows
        share = weights[site] / weight_sum
        spacing = int(contexts * (build.w_exh + 2) / share * (1 - margin))
        first = 64 + 97 * site
        centres = g.pulse_centres(preload, gap, first_beat=first)
        beat = first + preload * gap + spacing
        while beat < end_beat:
            centres.append(beat * sm.LANES + 3)
            beat += spacing
        shape, threshold, windows[site], length = site_stream(sc, site,
                                                              centres)
        sc.cycles = max(sc.cycles, length // 8 + 80000)
        sc.setup_site(site, threshold, build.win, build.win // 2,
                      dq_entries=16, cq_entries=256)
        for ctx in range(contexts):
            sc.setup_context(site, ctx, g.template_for(build, 26 + 2 * ctx,
                                                       shape),
                             sm.MODE_EXHAUSTIVE, 4,
                             base=spread_base(sc, site, ctx,
                                              contexts * site + ctx))
            sc.add_job(site, ctx, len(centres))
        sc.kick(site)
    flood = setup_flooder(sc, min(2, contexts) if flooder_jobs else 0,
                          contexts * flooder(sc), g.SHAPES[3], quota)
    for site in sites:
        sc.wait_accepted(site)

    # A site touches its contexts one after another, and a context that
    # warms late stays as far behind for the whole run, so the streams start
    # once every template of the run has been touched
    sc.note("every template touched before the first window")
    g.fill_wait_all(sc, [state for state in sc.contexts.values()
                         if state.jobs])

    sc.note("traffic, the flooding port without end")
    segment_watch(sc, quota, 32, sites)
    start_all(sc, sites, flood)
    sc.cmd("WAIT", warmup)
    sc.cmd("MARK")
    sc.cmd("WAITREC", sc.cycles)
    sc.cmd("SEGEND")

    sc.note("shares from the pulse records of the measured span")
    anchor = min(backlogged, key=lambda s: weights[s])
    parts = []
    for site in backlogged:
        parts += [site, weights[site], build.w_exh]
    sc.cmd("SHARE", anchor, span, SHARE_PERMILLE, len(backlogged), *parts)
    finish_sites(sc, sites, windows)


# =============================================================================
# Real-time jobs on several sites at once
# =============================================================================

def test_rt_sites(sc, period=None):
    """Real-time jobs of two, three and four sites arriving together.

    Each site holds two templates and a cache set has eight ways, so four
    sites take part in every build and the other ports stay idle with the
    least weight. Every template then stays resident.
    """
    build = sc.build
    assert build.ports >= 4, "the real-time site test needs four sites"
    sites = [0, 1, 2, 3]
    groups = []
    pairs = [(0, 1), (2, 3), (0, 2), (1, 3), (0, 3), (1, 2)]
    for k in range(12):
        groups.append((1, pairs[k % len(pairs)]))
    for k in range(8):
        groups.append((2, tuple(s for s in sites if s != k % 4)))
    for k in range(8):
        groups.append((3, tuple(sites)))
    sizes = {}
    for index, (_, members) in enumerate(groups):
        for site in members:
            sizes[index, site] = 1 + (index + site) % rt_sizes(build, site)
    if period is None:
        # The largest group's work and 30 %
        load = max(sum(sizes[index, site] * (build.w_exh + build.w_pulse(
            rt_mode(build, site))) for site in members)
            for index, (_, members) in enumerate(groups))
        period = int(math.ceil(1.3 * load / 1000)) * 1000

    sc.note("setup")
    sc.cmd("MEMCFG", *MEMORY)
    g.global_setup(sc)
    if build.ports != 4:
        set_weights(sc, [64 if site in sites else 0
                         for site in range(build.ports)])
    windows = {}
    plans = {site: [] for site in sites}
    for index, (others, members) in enumerate(groups):
        for site in members:
            plans[site].append((64 + index * period, sizes[index, site],
                                others, index))
    for site in sites:
        centres = []
        for start, size, _, _ in plans[site]:
            centres += g.pulse_centres(size, burst_gap(build),
                                       first_beat=start)
        shape, threshold, windows[site], length = site_stream(sc, site,
                                                              centres)
        sc.cycles = max(sc.cycles, length // 8 + 60000)
        sc.setup_site(site, threshold, build.win, build.win // 2,
                      dq_entries=64, cq_entries=128)
        sc.setup_context(site, 0, g.template_for(build, 28, shape),
                         sm.MODE_EXHAUSTIVE, 3,
                         base=spread_base(sc, site, 0, 2 * site))
        sc.setup_context(site, 2, g.template_for(build, 34, shape),
                         rt_mode(build, site), 5,
                         base=spread_base(sc, site, 2, 2 * site + 1))
        sc.add_job(site, 0, len(centres))
        for _, size, others, index in plans[site]:
            sc.add_job(site, 2, size, rt=True,
                       tag=RT_TAG | (others << 24) | (site << 16) | index)
        sc.kick(site)
    for site in sites:
        sc.wait_accepted(site)

    # The touches of the eight 8 KiB templates of the large build outlast a
    # short fixed wait, so the streams start once every line of every
    # template has been filled. The cache is empty and the templates fit,
    # so each line is filled exactly once.
    wait_touched(sc, build, sites)

    sc.note("traffic")
    for site in sites:
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
    for site in sites:
        sc.cmd("SRC", site, "stream%d.txt" % site, 0)
    sc.cmd("WAIT", 8)
    for site in sites:
        sc.cmd("SRCCHK", site)
    sc.cmd("WAITREC", sc.cycles)
    for site in sites:
        sc.resolve(site, windows[site])

    # Jobs behind two or more others may be abandoned, so RT_OVERRUN of
    # their records is left to the latency check
    for n, (site, required, words, masks) in enumerate(sc.expected):
        if words[0] & 0xFF == sm.REC_JOB and words[1] & RT_MASK == RT_TAG \
                and words[1] >> 24 & 0xF >= 2:
            masks = list(masks)
            masks[0] &= ~(1 << 24)
            sc.expected[n] = (site, required, words, masks)
    sc.note("k x Q plus own work plus D, by the number of other sites")
    sc.check_preemptions(0)
    parities = sorted({(site % 2, rt_mode(build, site)) for site in sites})
    for others in sorted({others for others, _ in groups}):
        if len({mode for _, mode in parities}) == 1:
            sc.cmd("RTBOUND", "%x" % 0xFF000000,
                   "%x" % (RT_TAG | others << 24), build.w_exh,
                   others * sm.QUANTUM + sm.DRAIN_MAX, 1, int(others >= 2))
            continue
        for parity, mode in parities:
            sc.cmd("RTBOUND", "%x" % 0xFF010000,
                   "%x" % (RT_TAG | others << 24 | parity << 16),
                   build.w_pulse(mode), others * sm.QUANTUM + sm.DRAIN_MAX,
                   1, int(others >= 2))
    for site in sites:
        sc.check_capture(site, len(windows[site]), len(windows[site]))
    sc.check_idle(sites)


# One credit and one pulse stay within 2 % of a share of weight 48 over the
# short span, so the CI runs keep every weight at 48 or more and the long runs
# cover the whole stated range
FAIRNESS = {
    "fair3_equal": ([64, 64, 64, 64], [64, 64, 64, 64], False),
    "fair3_skewed": ([48, 72, 128, 8], [16, 72, 160, 8], False),
    "fair4_equal": ([64, 64, 64, 64], [64, 64, 64, 64], True),
    "fair4_skewed": ([112, 48, 48, 48], [128, 80, 40, 8], True),
}


def fairness_test(weights, flooder_jobs, span, warmup):
    return lambda sc: test_fairness(sc, weights, flooder_jobs, span, warmup)


# Shares in the two-port and eight-port builds, with the flooding port
# backlogged and the unlisted sites idle at the least weight. The short runs
# keep one credit and one pulse below 2 % of every share over their span, and
# the long ones reach the edge of the stated range.
FLOODED = {
    "fair_equal": {2: ([128, 128], [0]),
                   8: ([72, 72, 8, 8, 8, 8, 8, 72], [0, 1])},
    "fair_skewed": {2: ([200, 56], [0]),
                    8: ([128, 8, 8, 8, 8, 8, 8, 80], [0])},
    "fair_equal_long": {8: ([35, 35, 35, 35, 35, 35, 8, 35],
                            [0, 1, 2, 3, 4, 5])},
    "fair_skewed_long": {2: ([248, 8], [0]),
                         8: ([8, 16, 32, 48, 64, 40, 8, 40],
                             [0, 1, 2, 3, 4, 5])},
}


def flooded_test(name):
    def run(sc):
        weights, sites = FLOODED[name][sc.build.ports]
        long_run = name.endswith("_long")
        test_fairness(sc, weights, True, SHARE_SPAN if long_run else
                      SHORT_SPAN, WARMUP if long_run else SHORT_WARMUP,
                      sites)
    return run


TESTS = {"isolation": test_isolation, "rt_sites": test_rt_sites,
         "isolation_cold": lambda sc: test_isolation(sc, warm=False),
         "isolation_shared": lambda sc: test_isolation(sc, shared=True)}
for _name in FLOODED:
    TESTS[_name] = flooded_test(_name)
for _name, (_short, _long, _flooder_jobs) in FAIRNESS.items():
    TESTS[_name] = fairness_test(_short, _flooder_jobs, SHORT_SPAN,
                                 SHORT_WARMUP)
    TESTS[_name + "_long"] = fairness_test(_long, _flooder_jobs, SHARE_SPAN,
                                           WARMUP)
