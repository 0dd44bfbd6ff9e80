# Sawyer-UWB

Sawyer-UWB is a four-port transmit-modulation-accuracy analyzer for UWB ranging
transmitters. It correlates every captured pulse against a software-loaded
reference over 64 lags and up to 16 fractional phases, normalizes the result,
finds the peak and the worst side lobe, and writes a verdict to a completion
ring in host memory. One correlator is shared by four test sites with
guaranteed shares, bounded real-time latency and per-site fault containment.

```
 AXIS port s --> saw_cap[s] --rows--> saw_seg (256 KiB window buffer)
                     | commit              | window rows
                     v                     v
 AXI4 rings <-> saw_q <--> saw_ctx <--> saw_sched --> saw_xcor <-- saw_frac <-- saw_tc <-> AXI4 templates
                              ^                          |
                              +-- saw_stat <-- results -- saw_norm
 AXI4-Lite --> saw_regs (global window and one window per site)
               saw_fault (per-site abort, flush and restore of every unit)
```

The specification is `doc/interface.rst`. The unit interfaces are in
`doc/microarchitecture.rst`, the review record in `doc/design_review.rst`, the
test plan in `doc/verification.rst`, the mutant table in `doc/mutants.rst`,
the proofs in `doc/formal.rst` and synthesis in `doc/implementation.rst`.
Software uses the register header `sw/saw_regs.h`.

## Building and testing

The test command is `make ci`, which `.ci/run` calls. It runs its steps at
most one per usable core (`nproc`, so a `taskset` limit holds) and ends with a
line `ci: N passed, M failed`. A step listed in `dv/known_failures.txt` is
reported as a known failure and does not fail the run. The steps are:

- `lint`, Verilator `-Wall` and slang on the four builds, with the waivers and
  their reasons in `syn/lint_waivers.vlt` and `syn/slang.f`,
- `elab`, in which Yosys with slang finds no latch, loop, undriven or
  multiply driven net in the default build,
- `comb-paths`, which requires every combinational path from an input to an
  output of a unit, and every chain of such paths between units, to be listed
  in the microarchitecture document,
- every unit bench, built with coverage,
- the top-level runs of the CI set (`make test-top`): every default-build run
  but the share run over 10^6 cycles, and one_port, four_ports, site_reset and
  accuracy in the other builds where they apply, without the accuracy parts
  of the mid and large builds,
- `make formal-quick`, the proofs of the CI set that took under two CPU
  minutes each in their last runs,
- `make mutants-ci`, a fixed sample of 14 rows of the mutant table, listed
  in the Makefile as `MUTANTS_CI`: for each unit the first row that a unit
  bench must kill, and the first row of each kind of proof (M02 by eqy, M45
  from reset),
- `make coverage-unit-report`, the coverage report of the merged unit-bench
  data. It prints the figures of every unit and cover bin and fails unless
  every bench passed and left its data, every unit and every cover item of
  the test plan is in the data, and every exclusion matches a missed point.
  The 90 % line and branch figures and the hit bins are checked over the
  whole set only, in `make signoff`.

`make signoff` runs the whole set with the same machinery: every step above
with the top-level models built with coverage as well, the long runs, both
proof sets (`make formal` and `make formal-slow`), every mutant
(`make mutants`) and the coverage report over every run
(`make coverage-report`), which must reach 90 % line and branch coverage in
every unit. Each step runs alone as well, for example `make test-unit-seg`,
`make test-top-default-isolation`, `make mutants` or `make formal`.

The checks that CI does not run are listed below with the target that runs
each and its last known result.

| Check | Make target | Last known result |
|-------|-------------|-------------------|
| share error over 10^6 cycles, flooding port, skewed weights | `make test-top-default-fair4_skewed_long` | 0.00 % over 1,015,830 cycles, 3,804 checks passed |
| rho error over 2,000 pulses, mid and large builds | `make -f dv/top/top.mk long`, then `make test-top-mid-accuracy_total` and `make test-top-large-accuracy_total` | 3.05e-5, lag and phase exact, in both |
| real-time latency and preemption loss, large build | `make test-top-large-isolation`, `make test-top-large-rt_sites` | isolation 91, 87 and 90 cycles over own work on sites 0, 1 and 2, and 116 preemptions, each resumed within its remaining work; rt_sites 1,080, 2,097 and 3,093 with k of 1, 2 and 3, no preemption |
| share error with a flooding port, mid and large builds, 250,000 cycles | `make test-top-mid-fair_equal`, `make test-top-mid-fair_skewed`, `make test-top-large-fair_equal`, `make test-top-large-fair_skewed` | 0.26 % (mid) and 0.24 % (large) worst |
| share error over 10^6 cycles, the other `fair*_long` runs | `make -f dv/top/top.mk extra` | 0.06 % worst (default/fair3_skewed_long) in the default and large runs, and 0.00 % in mid/fair_skewed_long (`make test-top-mid-fair_skewed_long`), all passing |
| single 2,000-pulse accuracy runs of the mid, default and large builds | `make -f dv/top/top.mk extra` | not recorded |
| proofs of the CI set that took two CPU minutes or more | `make formal` | listed in the next table |
| slow proofs | `make formal-slow` | sites2_alone fails (known issue) and sites2_drops passes (1,050 s CPU, 4,852 s wall at a load of about 20, with `FORMAL_TIMEOUT=7200`); steady3 and steady4 passed before the harness took lone drops, which steady3 leaves out and steady4 cannot have; borrow2 and borrow2_induct passed before the harness took lone drops and free group ends, and on the current harness were stopped without a failure on a machine at a load of about 20, while the induction step and the base case of borrow2_induct, run apart on scratch copies of its configuration, passed (formal verification document, section 4.6); tc_exclusive.prove undecided and tc_exclusive.pdr stopped (known issues) |
| the other 25 mutant rows | `make mutants` | 43 of 43 rows killed or proven equivalent before the warm-before-run change; on the current RTL every one of the 39 rows was run, by its id or in the CI sample, 35 killed and 4 proven equivalent (mutant table, sections 6.5 and 6.6); a full `make mutants` has not been run on it |
| coverage of every unit over the whole set | `make coverage` or `make signoff` | 99.1 % line (saw_norm) and 99.2 % branch (saw_tc) worst, every cover item hit |

The share and latency figures are those of the measured results below. The
proofs that `make formal` runs beyond CI, with their last results and CPU
times, are listed in the formal verification document, section 2.

`make formal` prints one line per proof with its engine, depth or
"unbounded", result and CPU time, and fails on any proof that fails, errors,
ends undecided, times out or leaves no result. `make formal-summary` prints
that table again from the last run.

The other flows run outside CI as well. `make synth` synthesizes and times
the units on ASAP7, `make chain-timing` times the chains between units across
their netlists, `make pnr` lays out the units one at a time, and `make gate`
simulates the netlists of saw_fault, saw_sched and saw_q. The flow targets
need `FLOW_HOME` set to the flow folder of the OpenROAD flow scripts.

The builds are listed below. Each file list sets the build parameters.

| Build   | Ports | Contexts | Window | Phases | File list           |
|---------|-------|----------|--------|--------|---------------------|
| default | 4     | 16       | 64     | 16     | `rtl/saw_default.f` |
| small   | 1     | 4        | 32     | 4      | `rtl/saw_small.f`   |
| mid     | 2     | 8        | 96     | 8      | `rtl/saw_mid.f`     |
| large   | 8     | 32       | 128    | 16     | `rtl/saw_large.f`   |

## Features

- Four AXI4-Stream capture ports at 8 complex 12-bit samples per cycle, with
  energy trigger, holdoff, pre-trigger history and 64-bit timestamps.
- A 256 KiB window buffer of 1 KiB segments with per-site reserves, quotas and
  reference counts.
- A 16 x 8 complex MAC array with double-banked accumulators, exhaustive and
  coarse-then-fine modes, and preemption at lag-group boundaries.
- Exact normalization: energies, powers, peak and side lobe by exact
  cross-multiplication, an exact radix-4 divider and an integer square root.
- A 64 KiB, 8-way template cache with Selfish-LRU replacement, lines private
  to their context with a context-skewed set index, four MSHRs of which a
  prefetch holds at most two, one return order per correlator slot, reads
  cancelled by slot and epoch, and the template swap protocol.
- Warm before run: a context whose template may be absent (after a reset, a
  poisoned fill or a template swap) is touched line by line, one walk per
  site, off the correlator's time, and none of its pulses is dispatched
  until the touch of its current template has been answered. A pulse latches
  its template base and generation at dispatch.
- Jobs from per-site descriptor rings, window claims, deficit round-robin
  sharing capped at one credit per visit, real-time admission and preemption,
  and completion records with per-site interrupts.
- Per-site containment in saw_fault: one abort, flush and restore sequencer
  per site for site resets and site errors, with halt and restart.
- Per-context statistics and an AXI4-Lite register file with one window per
  site.

## Measured results

Each figure below names the make target that measured it. The accuracy,
throughput and top-level share figures were measured again on the
warm-before-run RTL, the share figures with the streams of the fairness runs
started once every template is warm (test plan, section 8.3). On the RTL
with the withdraw of a next-slot pulse, the cache order and the visit rule,
the accuracy runs of the mid and large builds (3.05e-5 in both), the
`fair_skewed` runs of those builds (0.26 % and 0.24 % worst) and the CI set
were run again, and the other long runs were not.

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| rho error against float64, default build, 2,016 pulses at SNR 10 to 40 dB | 2^-12 | 3.05e-5 (2^-15.0), lag and phase exact | `make test-top-default-accuracy1` to `8`, then `make test-top-default-accuracy_total` |
| rho error, small build, 2,000 pulses | 2^-12 | 3.05e-5, lag and phase exact | `make test-top-small-accuracy` |
| rho error, mid build, 2,000 pulses | 2^-12 | 3.05e-5, lag and phase exact | `make test-top-mid-accuracy1` to `8`, then `make test-top-mid-accuracy_total` |
| rho error, large build, 2,048 pulses | 2^-12 | 3.05e-5, lag and phase exact | `make test-top-large-accuracy1` to `16`, then `make test-top-large-accuracy_total` |
| real-time latency over own work, three backlogged sites and a flooding port, 120 jobs | 2,048 + 64 | 454 worst | `make test-top-default-isolation` |
| the same, real-time and background contexts of each site on one template | 2,048 + 64 | 454 worst | `make test-top-default-isolation_shared` |
| the same in the large build (W = 128, eight ports) | 2,048 + 64 | 91 (site 0), 87 (site 1) and 90 (site 2) worst | `make test-top-large-isolation` |
| real-time latency over own work with 1, 2 and 3 other real-time sites | k x 2,048 + 64 | 1,592, 2,616 and 3,128 | `make test-top-default-rt_sites` |
| the same in the large build | k x 2,048 + 64 | 1,080, 2,097 and 3,093 | `make test-top-large-rt_sites` |
| cycles a preempted background pulse takes after the real-time pulses beyond its work from the first lag group of its phase, default isolation runs | 16 (one switch) | 0 worst over 116 preemptions in each run, at most 24 cycles of work done twice | `make test-top-default-isolation`, `make test-top-default-isolation_shared` |
| the same in the large build | 16 | 0 worst over 116 preemptions, at most 60 cycles of work done twice | `make test-top-large-isolation` |
| records of other sites later than without the fault, after a poisoned job and a watchdog expiry, with and without real-time jobs of another site | one lag group (8 cycles) | none later | `make test-top-default-site_abort`, `make test-top-default-site_abort_rt` |
| the same, with every job of one site ending by watchdog or poisoned touch, three sites backlogged, one with real-time jobs | one lag group, 2 % shares, L_RT | at most 8 cycles later (site 2), shares within 0.41 % over 250,000 cycles, real-time jobs at most 75 cycles over their own work | `make test-top-default-bad_device` |
| real-time latency of an idle warm context after another site's swap with a full cache | L_RT | 2,105, 3,127 and 571 cycles against 3,648 and 2,624 | `make test-top-default-warm_rt_idle` |
| cold context of another site during a site reset, job issue to ready | 19,456 (touch bound of the specification, section 9.5) | 5,533, with 62 lines of the reset site filled during that touch | `make test-top-default-warm_site_reset` |
| share error at the top, 10^6 cycles, flooding port, skewed weights | 2 % | 0.00 % over 1,015,830 cycles | `make test-top-default-fair4_skewed_long` |
| the same in the mid build, weights 248 and 8 | 2 % | 0.00 % for the flooding port (82 pulses over 1,007,618 cycles) | `make test-top-mid-fair_skewed_long` |
| share error at the top, 10^6 cycles, the other default `fair*_long` runs | 2 % | 0.00 %, 0.06 % and 0.00 % in fair3_equal_long, fair3_skewed_long and fair4_equal_long | `make test-top-default-fair3_equal_long`, `make test-top-default-fair3_skewed_long`, `make test-top-default-fair4_equal_long` |
| the same in the large build, seven backlogged ports | 2 % | 0.00 % in fair_equal_long and fair_skewed_long | `make test-top-large-fair_equal_long`, `make test-top-large-fair_skewed_long` |
| share error at the top, 250,000 cycles, default build, in CI | 2 % | 0.37 % worst (fair3_skewed), 0.17 % in fair4_skewed, 0.00 % in the equal runs | `make test-top-default-fair4_skewed`, `make test-top-default-fair3_skewed`, `make test-top-default-fair3_equal`, `make test-top-default-fair4_equal` |
| share error at the top with a flooding port, mid and large builds | 2 % | 0.26 % and 0.24 % worst | `make test-top-mid-fair_skewed`, `make test-top-large-fair_skewed` and the two `fair_equal` runs |
| share error in the scheduler, 10^6 cycles, equal and skewed weights, and weights 232, 8, 8 and 8 | 2 % | 0.14 %, 0.10 % and 0.06 % | `make test-unit-sched` |
| share error in the scheduler, 250,000 cycles, equal weights, registered picks made cold alone | 2 % | 0.17 % worst | `make test-unit-sched` |
| correlator busy on back-to-back pulses, warm cache | 85 % | 99.9 % | `make test-top-default-throughput` |
| correlator busy, all four contexts of every site on the site's one template, warm cache | 85 % | 99.9 %, no fill in the burst | `make test-top-default-throughput_shared` |
| dropped windows, four ports at 150,000 pulses/s | 0 | 0 | `make test-top-default-throughput` |
| exhaustive pulse | 512 cycles | 512 | `make test-unit-xnorm` |
| coarse-then-fine pulse | 160 + T_CF, T_CF at most 16 | 172 (T_CF 13) | `make test-unit-xnorm` |
| last MAC to records | 64 | 45 (41 to the result) | `make test-unit-xnorm` |
| preemption point to first MAC | 16 | 1 | `make test-unit-xcor` |
| later real-time pulse behind a background pulse of the running context in the next slot, ready or window to first MAC, bench model with a 16-cycle load, 8-cycle lag groups and an 8-cycle switch | load, one lag group and the switch | 29 to 35 (was up to 399), 33 and 41 in the withdraw cases (the second with no dispatch taken for 6 cycles after the withdraw), 37 worst over the sparse real-time windows | `make test-unit-sched` |
| worst setup slack at the slow corner before placement, every unit | 0 ps | 734 ps (saw_ctx, 114,347 cells, on the warm-before-run RTL); saw_tc was not synthesized again after its touch walks | `make synth-unit-<name>`, then `make synth-summary` |
| chains between saw_frac and saw_xcor, before placement | 0 ps | 1,047 and 959 ps | `make chain-timing` |
| layout of saw_fault, saw_sched, saw_regs, saw_q, saw_frac, the miss registers of saw_tc, the sequencer and window rows of saw_xcor, and one of the 16 lag rows of its MAC array (43,051 cells, setup 1,211 ps at WC): worst setup and hold slack at WC and BC, DRC, unrouted nets | 0 ps, 0, 0 | setup 456 ps, hold 3 ps, 0 DRC, 0 unrouted (implementation document, section 6) | `make pnr-<entry>`, then `make pnr-summary` |
| gate-level netlist of saw_fault (416 cells, 72 flops) under its unit testbench, 1,884,896 checks over 63,747 cycles, replayed from unknown start values: cycles with an unknown output after reset, outputs that differ from the RTL | 0 | 0 and 0 | `make gate` |
| the same for saw_sched (10,950 cells, 755 flops), 36,218 checks over 3,449,171 cycles | 0 | 0 and 0 | `make gate` |
| the same for saw_q (18,891 cells, 3,178 flops), 1,796,699 checks over 86,348 cycles | 0 | 0 and 0 | `make gate` |
| line and branch coverage of the unit benches, every unit, current RTL, in a run whose small correlator bench failed and was not counted | 90 % | 98.5 % line (saw_tc) and 94.3 % branch (saw_sched) worst | `make ci` (its `coverage-unit-report` step) |
| line and branch coverage, every unit, on the RTL before the warm-before-run change | 90 % | 99.1 % line (saw_norm) and 99.2 % branch (saw_tc) worst, every cover item of the test plan hit | `make signoff` (or `make coverage`), which ends with `make coverage-report` |
| mutants killed or proven equivalent | every row | 39 of 39 on the current RTL (35 killed, 4 proven equivalent); the four rows whose lines the touch walks removed left the table (mutant table, section 6.1) | `make mutants-ci` and `make mutants MUTANT_FLAGS='--jobs 2 --threads 2 --ids ...'`, by groups of rows (mutant table, sections 6.5 and 6.6) |

The coverage of each unit, merged over the unit and top-level runs by
`make coverage-report` on the RTL before the warm-before-run change, is given
below. It has not been measured on the current RTL.

| Unit | Line | Branch | Unit | Line | Branch |
|------|------|--------|------|------|--------|
| saw_cap | 65/65 | 106/106 | saw_q | 53/53 | 60/60 |
| saw_seg | 51/51 | 98/98 | saw_regs | 146/146 | 68/68 |
| saw_frac | 43/43 | 76/76 | saw_sched | 65/65 | 108/108 |
| saw_xcor | 72/72 | 120/120 | saw_stat | 23/23 | 22/22 |
| saw_norm | 106/107 | 153/154 | saw_fault | 23/23 | 24/24 |
| saw_tc | 177/178 | 258/260 | saw_ctx | 58/58 | 122/122 |
| common | 12/12 | 32/32 | | | |

Synthesis of the default build, unit by unit because the whole block does
not fit one run in 24 GiB (`make synth-unit-<name>`), gives 1,995,787 cells
and 357,603 um2, with saw_cap counted four times and the 40 RAM macros
(fakeram7_256x256, 32 in the window buffer and 8 in the template cache)
included. The figures per unit are in
`doc/implementation.rst`. Layout (`make pnr`) takes the units one at a time
from the same configuration and SDC, because the block and its largest units
are far past 40,000 cells.

## Known issues

Each line names a missing feature, a failing test or a missed target, with its
reason.

- `make gate-sched` stops before it simulates. The scheduler bench reads
  registers inside saw_sched (`pick_ctx_r` among them) that the netlist no
  longer keeps as bit wires, so the shell cannot rebuild them. The shell now
  takes single-bit registers, and the bench computes the load condition
  from the ports, but the last gate-level run of saw_sched predates the
  warm-before-run change. The unit was synthesized on its current RTL by
  that target (13,226 cells, 786 ps worst setup slack at the slow corner).
- `make test-top-large-four_ports` passes (458 checks) since the restart of
  the scheduler's hold count at every lag-group end, and failed from the
  warm-before-run change until then. Its coarse-then-fine real-time job of
  site 2, admitted at exactly Q (32 + 6 x 336), was demoted with RT_OVERRUN,
  because pulses 2 to 5 stalled 15 to 23 cycles each while the cache lookup
  served installs, replays and register fetches of other streams ahead of
  the fine pass, and the job reached Q in its sixth pulse. Reads of the
  running pulse now go first in the cache (specification, section 9.3). The
  cache bench (`make test-unit-tc`) reads a resident template 64 beats in 64
  cycles, each at the latency of a lone hit, past pending installs, replays
  and fetches of other slots, and the run passes with this order as well.
  The occupancy of its pulses was not measured again, so its margin is not
  known. The stimulus does not keep the real-time templates resident
  between their acceptance touch and first window, which the
  specification's promise requires (sections 8.3 and 9.5), because the
  templates of eight ports outgrow the cache and the pulses of other ports
  install lines in between. The run checks instead that the admitted
  template is filled by its touch alone, so a lost line fails the run, and
  it can fail again when the cache timing changes.
- No top-level run places the abandon of a running, next or suspended pulse
  of the correlator on the last MAC cycle of a pulse. The correlator bench
  does (`make test-unit-xcor`): the switch in that cycle passes over the
  dropped slots, and the following pulse of another site starts on the same
  cycle as in the run without the abandon.
- Exclusive ownership is proved unbounded on a reduced cache of the same
  RTL, 4 and 8 sets with 2 sites and 4 contexts
  (`make formal-tc_exclusive_small`), and to a depth of 16 cycles at full
  size (`make formal-tc_exclusive.bmc`, which passed in 570 s of CPU time
  on the current cache).
  The full-size induction with the
  same invariants failed its step on `a_addr_range` twice, and the reduced
  proofs leave out the full-width set-index skew and wrap their templates in
  a small address space. Their invariants have no simulation counterpart.
- The warm-before-run change touched saw_sched (a real-time turn blocks a
  waiting job only while its context is ready) and saw_xcor_seq (the pulse
  switch after an abandon) after their last layouts and the last gate-level
  run of saw_sched, and so did the restart of the scheduler's hold count at
  every lag-group end, the withdraw of a next-slot pulse (saw_sched,
  saw_xcor_seq, saw_ctx) and the visit rule of deficit round robin
  (saw_sched). saw_tc was not synthesized again after its touch walks and
  the precedence of the running pulse's reads in saw_tc_issue. The synthesis of saw_tc_lookup alone
  (`make synth-pnr-tc_lookup@default`) has not been finished. A chain of
  1,024 multiplexers in the per-site line flags of saw_tc_repl kept the
  first run in ABC for more than 1 hour 45 minutes. The flags are now an OR
  reduction, proven equivalent at 16 sets, and the entry is mapped with the
  ABC area script, but the rerun on a machine at a load of about 20 was
  still in ABC after 20 CPU minutes (implementation document, section 6), so
  its cells, slack and floorplan are not known.
- The wait bound of the specification, section 8.4, is stated only for
  weights that give every site a credit of at least W_EXH. A visit that
  follows a site with a smaller credit and ready work tests the projected
  deficit (section 8.2), which keeps the shares (`make
  test-top-mid-fair_skewed_long`, 0.00 %), but a waiting site can then wait
  up to one more pulse. No proof reaches that visit, because every proof
  build gives each site a credit of at least W_EXH, and only the scheduler
  bench and the mid-build share runs exercise it. A site whose deficit is
  lowered by stall or real-time cycles still gets the deficit test when the
  turn passes over such a site, so the site after it can lose the credit of
  its running pulse.
- The scheduler proofs tie the correlator's withdraw report low, so no proof
  covers the withdraw of a next-slot pulse (formal verification document,
  section 4.6). The scheduler, correlator and job-table benches check it.
- A ready flag that drops alone while another context of its site stays
  ready (a TMPL_BASE write, a poisoned fill or a watchdog expiry) can make
  the registered pick of saw_sched stale and cost one cycle of dispatch,
  which the specification, section 8.4, now counts in T_wait as its term R.
  Without R the wait exceeds the bound by one cycle (73 against 72), and
  `make formal-sched_wait.sites2_alone`, which checks the bound without R,
  fails as a listed known failure of `make formal-slow` (formal verification
  document, section 4.5). A scheduler that picked around the dropped
  context would not need R. The bound with R is proved on the two-site build
  only (`make formal-sched_wait.sites2_drops`), and the steady proofs of
  three and four sites still run without lone drops. No harness models the
  abandon of a job aborted by a poisoned fill or a watchdog, nor a flag that
  drops for ring or record room and returns in the next cycle. The
  scheduler bench (`make test-unit-sched`) drops flags alone in the default
  build, in mid-turn and during a real-time turn.
- T_FILL of the touch bound (specification, section 9.5) is computed from
  the top-level memory model, not measured, and the bound leaves out cycles
  taken by correlator reads, which have precedence over touch lines. Touches
  that took all four miss registers while the correlator was idle keep them
  when a pulse starts, so its first misses wait for those fills.
- Which correlator slot a pulse takes, and whether a background pulse was
  abandoned in the correlator or dropped from its next slot, is not visible
  at the ports. `make test-top-default-cold_neighbour_slow` therefore shows
  the case of a real-time pulse behind an abandoned slot's misses only
  through its effects. A warm neighbour context of site 1, whose lines were
  evicted, refills on 1,500-cycle fills when a resident real-time job of
  site 0 arrives, and one of its refills is on the bus from 44 cycles before
  the job is ready until 1,483 cycles after. The real-time job ends first,
  1,628 cycles after ready against 3,648, without RT_OVERRUN, so none of its
  pulses waited for that fill, and every fill is the model's. The run used
  four cold neighbours before, which are no longer dispatched and left the
  correlator idle. Cold neighbours are still run with fills of 300 and 400
  cycles (`cold_neighbour`, `cold_single_slow`). `preempt_repeat` checks the
  mid-fill preemption of its first real-time pulse only.
- No top-level run aborts a pulse that is in the correlator because of a
  watchdog expiry or a poisoned fill. In `make test-top-default-bad_device`
  the bad site captures nothing, so its jobs end by a poisoned touch or a
  watchdog with no pulse run, and in `make test-top-default-site_abort` the
  watchdog expires between pulses and the poisoned jobs are caught by their
  touches. A fill answered with an error for a running pulse of a warm
  context whose lines were evicted (specification, section 9.3) is checked
  in the cache bench only, so the containment of section 11.3 is not shown
  for it at the top level.
- saw_top (699 lines that are neither blank nor comment), saw_sched (682)
  and saw_seg (644) are past the house limit of about 600 lines of logic for
  one module when their assertions are counted. Without them only saw_top
  (686) is past it, and it is nearly all declarations and port connections
  of the units.
- The segment proofs are unbounded only at 8 segments
  (`make formal-seg_refs.prove8`). The same induction at 16 segments did not
  finish in 30 minutes, and the full 256 segments are proved to a depth of 7
  cycles (`make formal-seg_refs.bmc`).
- The wait bound and debt limit with real-time borrowing are proved
  unbounded (`make formal-sched_wait.borrow2_induct`) only on a build of two
  sites with one context each and a Q of 16, at nominal pulse work. That
  proof takes about 15 CPU minutes and runs in `make formal-slow`, outside
  CI, with the other proofs of the slow set (the formal verification
  document gives their last results). The borrowing checks bound into the scheduler bench see real-time
  work in only 829 cycles.
- The debt limit of the specification, section 8.4, holds at nominal pulse
  work. Stall and recompute cycles are charged to the site and deepen it.
- `make test-top-large-isolation` passes, with 91, 87 and 90 cycles over
  own work on sites 0, 1 and 2 and 116 preemptions each resumed within its
  remaining work, since the hold count of saw_sched restarts at every
  lag-group end and the test starts its traffic once every line of every
  template has been filled (test plan, section 4.2). Before, it waited a
  fixed 8,000 cycles for touches that ended near cycle 25,000. The wait
  counts fills on the template bus, so it holds only while the cache starts
  empty and no line is filled twice. `make test-top-large-rt_sites` still
  waits a fixed 8,000 cycles while its eight 8 KiB templates are touched,
  so its first windows may come before its contexts are warm. It passes and
  was not changed.
- The preemption check judges 116 preemptions in each of
  `make test-top-default-isolation` and
  `make test-top-default-isolation_shared`, all within their remaining work
  (0 cycles beyond it, at most 24 cycles of work done twice), so the rerun
  of a 512-cycle pulse that an earlier probe saw does not occur there. The
  check cannot tell a rerun from a resume for a pulse preempted within its
  first phase and 32 cycles (48 behind a coarse-then-fine pulse), and the
  rt_sites runs of both builds have no preemption, so it judges nothing in
  them.
  The correlator bench (`make test-unit-xcor`) checks every preemption of
  its own runs the same way at unit level, in both modes and in every build.
- At the top level a context holds at most one line of its template per set,
  so no top-level test tells Selfish-LRU victims from plain LRU. The victim
  order is checked by the cache unit bench, its proofs and the model's
  self-test.
- Mutant M16 (a default of the cache's hit way) is proven equivalent on a
  reduced cache of the same RTL (8 sets and 4 contexts) only. At full size
  the partition of the replacement state was still unproven after 24
  minutes, when the run was stopped.
- CI runs no share measurement over 10^6 cycles. Those runs and the
  large-build isolation runs are in `make signoff` (section "Building and
  testing"), and CI's share runs span 250,000 cycles.
- The record queue reservation of saw_ctx, which holds off dispatch while
  the completion write channel stalls, is checked by simulation only
  (`make test-unit-ctx`, case record_stall, `make test-top-default-cpl_stall`
  and assertions). No proof covers it.
- That the 12-entry record queue never holds back a pulse while the write
  channel flows was seen with a probe on an instrumented copy in default-build
  runs (microarchitecture document, section 3.8), not with a standing check.
- In the large build, windows that arrive on four ports at once, 40 beats
  apart, exceed the one row write per cycle of the window buffer and are
  dropped with CAP_DROP_DRAIN, as the specification allows. The large-build
  real-time tests space their bursts 80 beats apart, and the fairness runs
  space the first windows of their ports by up to 140 beats.
- Only saw_fault, saw_sched and saw_q are simulated at gate level
  (`make gate`), at zero delay, and no top-level test has run on a netlist.
  In another unit, a register array that is written only under conditions
  and reset in the same process may leave reset unknown in its netlist, as
  the ring indices of saw_q did, and no gate-level run would show it yet.
- Two chains between saw_frac and saw_xcor remain, through `o_beat_full` and
  `o_switch_ready`. They meet timing with 1,047 and 959 ps before placement
  (`make chain-timing`). The reset chain through `o_frac_target_valid` is a
  false path and is not timed.
- Only saw_fault, saw_sched, saw_regs, saw_q, saw_frac, the miss registers
  of saw_tc (`tc_mshr`), the sequencer and window rows of saw_xcor
  (`xcor_seq`, `xcor_win`) and one lag row of its MAC array
  (`xcor_array@lag1`) are laid out. saw_q was laid out before its ring
  indices were rewritten and its payload registers given a reset. saw_seg
  with its macros, saw_cap, saw_stat, saw_ctx, the cache lookup with its
  macros (`tc_lookup`) and the other submodules of saw_tc and saw_norm were
  not laid out for lack of machine time. The layout of saw_ctx from the
  small build (`make pnr-ctx@small`, 42,768 cells) was stopped in detailed
  routing, with 491 violations left, after 3 hours 40 minutes on two cores,
  when this tree landed (its first attempt). The replacement state of saw_tc (`tc_repl`, 77,172 cells)
  and the peak search of saw_norm (`norm_peak@small`) were each stopped once
  before routing finished (implementation document, section 6).
- Verilator 5.052 does not count an `if` arm that leaves a function through
  `return`, so three such points of saw_norm_side and saw_tc_repl count as
  uncovered although they are reached.
- The displacement path of saw_xcor_seq (a second preemption with the
  suspended slot taken) and the rewind of saw_ctx that serves it are proved
  unreachable (proof xcor_slot) but are still in the RTL, and its cover bin is
  excluded with that reason.
- The normalizer's per-slot tables are sized for four slots, the range of
  the slot number, although the correlator has three, so a quarter of those
  flops is never used. saw_seg sizes its reserve sums for at most eight
  sites with no elaboration check, and the margins of four entries in the
  capture history and staging depths carry no stated derivation (design
  review record, row V9).
- saw_frac's error-report registers are read only by the assertions of
  saw_top, because a fill error poisons its job through the cache.
- The reference-energy order of the normalizer is checked by the assertions
  `a_energy_ready` and `a_energy_latency` only. Probes on copies showed that
  they fire, but no bench case sends the tokens out of order.
- A clean-clone `.ci/run` with an empty HOME, on two cores (taskset -c 0,1)
  of a six-core machine that ran a layout and other work beside it, took 66
  minutes 24 seconds and 131.0 CPU minutes (7,541 s user, 317 s system) at
  commit efa9906, the tree with the restart of the hold count. It reported
  99 steps passed and 1 failed (rt_room_return, which the withdraw of a
  next-slot pulse later fixed), and the mutant sample was its longest step
  (1,774 s). The landed tree was not measured on two cores. Its RTL, with
  the withdraw, the cache order and the visit rule (commit 95fe3a3), was
  run the same way on three cores and took 46 minutes 33 seconds and 137.6
  CPU minutes, with 97 steps passed and 3 failed: touch_poison, the small
  correlator bench and the unit coverage report, which failed on that
  bench. touch_poison timed the job record of its watchdog case as soon as
  the context went idle, before the record had reached the ring. It now
  waits for the record first, and `make test-top-default-touch_poison`
  passes (135 checks, the expiry 2,456 cycles after the touch against 2,048
  to 2,510). The bench's case of one context on two template
  copies relied on random fill latencies to load the real-time pulse within
  the 48 cycles left to the preempted pulse of the small build. Its fills
  now never miss, and `make test-unit-xcor_small`, `test-unit-xcor`,
  `test-unit-xcor_mid` and `test-unit-xcor_large` pass. Later commits also
  changed documents, the gate-level shell and the scheduler bench, whose
  `make test-unit-sched` passed. The whole
  set of `make signoff` has not been timed.
