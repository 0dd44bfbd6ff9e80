# =============================================================================
# tests_cover.py : runs for cover items of the test plan
# =============================================================================

import gen_top as g
import saw_model as sm

ROUND_CYCLES = 12000
FIRST_RESET = 8000
SPACING = 2400
DENSE = 6
DENSE_SPACING = 300


def test_site_each(sc):
    """Each site reset in turn while the other three run jobs."""
    build = sc.build
    assert build.ports == 4, "the rotating site reset needs four sites"
    sites = list(range(4))
    last_reset = FIRST_RESET + 3 * ROUND_CYCLES
    end = last_reset + 8000
    sc.note("setup")
    sc.cmd("MEMCFG", 10, 80, 10, 1)
    g.global_setup(sc)

    # Each site queues dense pulses just before its own reset, so that it is
    # reset with work in flight, and keeps a job waiting on windows until then
    plans = {}
    for site in sites:
        shape = g.SHAPES[site]
        threshold = sc.threshold_for(shape)
        reset_at = FIRST_RESET + site * ROUND_CYCLES
        sparse = g.pulse_centres((reset_at - 2000) // SPACING, SPACING,
                                 offset_beats=150 * site)
        dense = g.pulse_centres(DENSE, DENSE_SPACING,
                                first_beat=reset_at - DENSE * DENSE_SPACING)
        before = sparse + dense
        split = before[-1] // 8 + 200
        after = g.pulse_centres((end - reset_at) // SPACING, SPACING,
                                first_beat=split + 400)
        stream = sm.SampleStream((after[-1] // 8 + 400) * 8)
        for centre in before + after:
            sc.random_pulse(stream, centre, shape)
        captures = sc.detect(site, stream, threshold, build.win,
                             build.win // 2, before + after)
        sc.stream_file(site, stream, "_a", end_beat=split)
        sc.stream_file(site, stream, "_b", first_beat=split)
        plans[site] = (shape, threshold, len(before), captures)
        sc.setup_site(site, threshold, build.win, build.win // 2)
        sc.setup_context(site, 0, g.template_for(build, 30, shape))
        sc.add_job(site, 0, len(before)).optional(g.FORBIDDEN)
        sc.kick(site)
    for site in sites:
        sc.wait_accepted(site)
        sc.resolve(site, plans[site][3][:plans[site][2]])

    sc.note("streams, then each site reset in turn once its first part ends")
    g.start_streams(sc, sites, suffix="_a")
    for site in sites:
        shape, threshold, count, captures = plans[site]
        sc.cmd("SRCWAIT", site)
        sc.cmd("SITERESET", site, 100000)
        sc.read(sm.reg_global("SEG_USED", site), 0)
        for key in [k for k in sc.contexts if k[0] == site]:
            del sc.contexts[key]
        sc.setup_site(site, threshold, build.win, build.win // 2,
                      ring_offset=0x8000)
        sc.setup_context(site, 0, g.template_for(build, 30, shape), high=True)
        sc.add_job(site, 0, len(captures) - count)
        sc.kick(site)
        sc.wait_accepted(site)
        sc.write(sm.reg_site(site, "CAP_CTRL"), 1)
        sc.cmd("SRC", site, "stream%d_b.txt" % site, 0)
        sc.cmd("WAIT", 8)
        sc.cmd("SRCCHK", site)

    sc.cycles = max(sc.cycles, end + 40000)
    sc.cmd("WAITREC", sc.cycles)

    # A site reset restarts the sequence numbers of its port
    for site in sites:
        count, captures = plans[site][2], plans[site][3]
        renumbered = captures[count:]
        for seq, capture in enumerate(renumbered):
            capture.seq = seq
        sc.resolve(site, renumbered)
        sc.check_capture(site, len(renumbered), len(renumbered))
    sc.check_idle(sites)


TESTS = {
    "site_each": test_site_each,
}
