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
  but the share runs over 10^6 cycles (`fair4_skewed_long` and
  `bad_device_long`), and one_port, four_ports, site_reset, accuracy,
  rt_spaced, abort_stats_watchdog and abort_stats_cpl_error in the other
  builds where they apply, without the accuracy parts of the mid and large
  builds,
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

A clean-clone `.ci/run` with an empty HOME, restricted to two cores
(`taskset -c 0,1`) of an eight-core machine that ran layouts on its other
cores, took 38 minutes 29 seconds and 76 CPU minutes (4,325 s user, 246 s
system) at commit c4da4a3, which has the RTL and tests of this tree. 113
steps passed and none failed, with `test-top-default-isolation_cold` as the
known failure. The mutant sample was its longest step (1,000 s).

The checks that CI does not run are listed below with the target that runs
each and its last known result.

| Check | Make target | Last known result |
|-------|-------------|-------------------|
| share error over 10^6 cycles, flooding port, skewed weights | `make test-top-default-fair4_skewed_long` | 0.00 % over 1,015,830 cycles, 3,792 checks passed, run again on the current RTL |
| share error over 10^6 cycles beside a bad device | `make test-top-default-bad_device_long` | 0.21 % worst over 1,001,789 cycles, records of the other sites at most 1 cycle later than without the fault, 738 real-time jobs at most 75 cycles over own work, 10,288 checks passed, run again on the current RTL |
| real-time latency and preemption loss, large build, warm start | `make test-top-large-isolation`, `make test-top-large-rt_sites` | isolation 91, 87 and 91 cycles over own work on sites 0, 1 and 2, 113 preemptions each resumed within its remaining work (at most 60 cycles of work done twice); rt_sites 1,080, 2,097 and 3,093 with k of 1, 2 and 3, no preemption; both run again on the current RTL |
| real-time latency from a cold start, large build | `make test-top-large-isolation_cold` | 1,190, 1,395 and 2,024 cycles over own work on sites 0, 1 and 2 (limit 2,112), 1,232 checks passed, on the current RTL |
| share error with a flooding port, mid and large builds, 250,000 cycles | `make test-top-mid-fair_skewed`, `make test-top-large-fair_skewed`, `make test-top-mid-fair_equal`, `make test-top-large-fair_equal` | 0.26 % (mid) and 0.24 % (large) in the skewed runs, 0.15 % and 0.00 % in the equal runs, every check passed, run again on the current RTL |
| share error over 10^6 cycles, the other `fair*_long` runs | `make test-top-<build>-<run>` for each `_long` run of `make -f dv/top/top.mk extra` | 0.06 % worst (default/fair3_skewed_long), 0.00 % in the other five, mid/fair_skewed_long included, every check passed, run again on the current RTL |
| rho error over 2,000 pulses, mid and large builds | `make test-top-mid-accuracy1` to `8` and `make test-top-large-accuracy1` to `16`, then `make test-top-mid-accuracy_total` and `make test-top-large-accuracy_total` | 3.05e-5, lag and phase exact, in both (2,000 and 2,048 pulses), the mid runs on the current RTL and the large runs on the RTL before saw_ctx kept the offer of its active job in a register |
| single 2,000-pulse accuracy runs of the mid, default and large builds | `make test-top-mid-accuracy`, `make test-top-default-accuracy`, `make test-top-large-accuracy` | 3.05e-5 in each, lag and phase exact, 2,000 pulses each, the mid and default runs on the current RTL and the large run on the RTL before saw_ctx kept the offer of its active job in a register (195, 280 and 1,093 s of simulation) |
| proofs of the CI set that took two CPU minutes or more | `make formal` | listed in the formal verification document, section 2 |
| slow proofs | `make formal-slow` | on the current RTL, by their own targets: steady3, steady4, sites2_drops, sites2_light and sites3_light pass (1,215, 840, 1,089, 1,354 and 2,389 s CPU); sites2_full_bmc, the bound with the weights free from 0 to 255, passes bounded to 100 cycles (2,502 s CPU), and its unbounded proof failed twice on older RTL (section 4.7); borrow2 was stopped without a result in frame 76 of 80 after 33 minutes (1,798 s CPU); borrow2_induct, sites2_weights and sites2_alone were not run on it (formal verification document, sections 2 and 4.5 to 4.7); tc_exclusive.prove undecided and tc_exclusive.pdr stopped (known issues) |
| every mutant row | `make mutants` | every row run on the RTL of its last move, by its id or in the CI sample, killed or proven equivalent (mutant table, sections 6.5 to 6.15); a full `make mutants` has not been run on the current RTL |
| coverage of every unit over the whole set | `make coverage` or `make signoff` | 99.1 % line (saw_norm) and 99.2 % branch (saw_tc) worst, every cover item hit, on the RTL before the warm-before-run change |

Every top-level run in the table above was run on the current RTL, except
the large accuracy runs where the row says so. "Current RTL" in these rows
leaves out the refusal of completion ring writes that would break reserved
room, which came later and which no host write of these runs meets. The
other rows of this table are of the RTL before the scheduler's repayment of
passed-over sites and its real-time occupancy without pulse switches, unless
they say otherwise.

`make formal` prints one line per proof with its engine, depth or
"unbounded", result and CPU time, and fails on any proof that fails, errors,
ends undecided, times out or leaves no result. `make formal-summary` prints
that table again from the last run.

The other flows run outside CI as well. `make synth` synthesizes and times
the units on ASAP7, `make chain-timing` times every combinational path through a
unit from register to register across the joined netlists of its neighbours, `make pnr` lays out the units one at a time, and `make gate`
simulates the netlists of saw_fault, saw_sched and saw_q (`make gate-regs` and `make gate-stat` run two more units). The flow targets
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

Each figure below names the make target that measured it, on the current
RTL unless the row says otherwise. The runs outside CI (the long runs, the
mid and large runs and the extra set) were all run again on the current
RTL, one at a time with `make test-top-<build>-<run>`, except the large
accuracy runs, which are of the RTL before saw_ctx kept the offer of its
active job in a register. None of them was run again after completion
ring writes that would break reserved room began to be refused, which no
host write of these runs meets. `make signoff` has not run whole. A share error is
relative to the ideal share WEIGHT_s / sum of WEIGHT (specification, section
8.2).

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| rho error against float64, default build, 2,016 pulses at SNR 10 to 40 dB, and 2,000 in one run | 2^-12 | 3.05e-5 (2^-15.0), lag and phase exact, in both | `make test-top-default-accuracy1` to `8`, then `make test-top-default-accuracy_total`, and `make test-top-default-accuracy` |
| rho error, small build, 2,000 pulses | 2^-12 | 3.05e-5, lag and phase exact | `make test-top-small-accuracy` |
| rho error, mid build, 2,000 pulses in parts and 2,000 in one run | 2^-12 | 3.05e-5, lag and phase exact, in both, on the current RTL | `make test-top-mid-accuracy1` to `8`, then `make test-top-mid-accuracy_total`, and `make test-top-mid-accuracy` |
| rho error, large build, 2,048 pulses in parts and 2,000 in one run | 2^-12 | 3.05e-5, lag and phase exact, in both, on the RTL before saw_ctx kept the offer of its active job in a register | `make test-top-large-accuracy1` to `16`, then `make test-top-large-accuracy_total`, and `make test-top-large-accuracy` |
| real-time latency over own work, three backlogged sites and a flooding port, 120 jobs, warm start (traffic once every template line is filled) | 2,048 + 64 | 454 worst | `make test-top-default-isolation` |
| the same, real-time and background contexts of each site on one template | 2,048 + 64 | 454 worst | `make test-top-default-isolation_shared` |
| the same in the large build (W = 128, eight ports), warm start | 2,048 + 64 | 91 (site 0), 87 (site 1) and 91 (site 2) worst | `make test-top-large-isolation` |
| real-time latency over own work with 1, 2 and 3 other real-time sites | k x 2,048 + 64 | 1,592, 2,616 and 3,128 | `make test-top-default-rt_sites` |
| the same in the large build | k x 2,048 + 64 | 1,080, 2,097 and 3,093 | `make test-top-large-rt_sites` |
| cycles a preempted background pulse takes after the real-time pulses beyond its work from the first lag group of its phase, default isolation runs, warm start | 16 (one switch) | 0 worst over 116 preemptions in each run, at most 24 cycles of work done twice | `make test-top-default-isolation`, `make test-top-default-isolation_shared` |
| the same in the large build | 16 | 0 worst over 114 preemptions, at most 60 cycles of work done twice | `make test-top-large-isolation` |
| records of other sites later than without the fault, after a poisoned job and a watchdog expiry, with and without real-time jobs of another site | one lag group (8 cycles) | none later | `make test-top-default-site_abort`, `make test-top-default-site_abort_rt` |
| the same, with every job of one site ending by watchdog or poisoned touch, three sites backlogged, one with real-time jobs | one lag group, 2 % shares, L_RT | at most 8 cycles later (site 2), shares within 0.41 % over 250,000 cycles, real-time jobs at most 77 cycles over their own work | `make test-top-default-bad_device` |
| the same over 10^6 cycles | one lag group, 2 %, L_RT | at most 1 cycle later, 0.21 % over 1,001,789 cycles, at most 75 cycles | `make test-top-default-bad_device_long` |
| records of other sites later than without the fault, after a watchdog expiry or an errored refill of a running pulse, and a poisoned refill of a pulse suspended by another site's real-time pulse | one lag group (8 cycles) | at most 3, 0 and 0 cycles later, real-time jobs at most 72 cycles over own work, the aborted site's segments freed and its next job exact | `make test-top-default-abort_running_watchdog`, `make test-top-default-abort_running_fill_error`, `make test-top-default-abort_suspended_poison` |
| occupancy of the real-time job of the large four-port run, admitted at exactly Q, bound from its job record | 2,048 | at most 2,011 (margin 37) | `make test-top-large-four_ports` |
| real-time latency of an idle warm context after another site's swap with a full cache | L_RT | 2,105, 3,127 and 571 cycles against 3,648 and 2,624 | `make test-top-default-warm_rt_idle` |
| cold context of another site during a site reset, job issue to ready | 19,456 (touch bound of the specification, section 9.5) | 5,533, with 62 lines of the reset site filled during that touch | `make test-top-default-warm_site_reset` |
| share error at the top, 10^6 cycles, flooding port, skewed weights | 2 % | 0.00 % over 1,015,830 cycles | `make test-top-default-fair4_skewed_long` |
| the same in the mid build, weights 248 and 8 | 2 % | 0.00 % for the flooding port (82 pulses over 1,007,618 cycles), on the current RTL | `make test-top-mid-fair_skewed_long` |
| share error at the top, 10^6 cycles, the other default `fair*_long` runs | 2 % | 0.00 %, 0.06 % and 0.00 % in fair3_equal_long, fair3_skewed_long and fair4_equal_long, on the current RTL | `make test-top-default-fair3_equal_long`, `make test-top-default-fair3_skewed_long`, `make test-top-default-fair4_equal_long` |
| the same in the large build, seven backlogged ports | 2 % | 0.00 % in fair_equal_long and fair_skewed_long, on the current RTL | `make test-top-large-fair_equal_long`, `make test-top-large-fair_skewed_long` |
| share error at the top, 250,000 cycles, default build, in CI | 2 % | 0.37 % worst (fair3_skewed), 0.17 % in fair4_skewed, 0.00 % in the equal runs | `make test-top-default-fair4_skewed`, `make test-top-default-fair3_skewed`, `make test-top-default-fair3_equal`, `make test-top-default-fair4_equal` |
| share error at the top with a flooding port, mid and large builds | 2 % | 0.26 % and 0.24 % worst, on the current RTL | `make test-top-mid-fair_skewed`, `make test-top-large-fair_skewed` and the two `fair_equal` runs |
| share error in the scheduler, 10^6 cycles, equal and skewed weights, and weights 232, 8, 8 and 8 | 2 % | 0.14 %, 0.10 % and 0.06 % | `make test-unit-sched` |
| share error in the scheduler, 250,000 cycles, equal weights, registered picks made cold alone | 2 % | 0.17 % worst | `make test-unit-sched` |
| correlator busy on back-to-back pulses, warm cache | 85 % | 99.9 % | `make test-top-default-throughput` |
| correlator busy, all four contexts of every site on the site's one template, warm cache | 85 % | 99.9 %, no fill in the burst | `make test-top-default-throughput_shared` |
| dropped windows, four ports at 150,000 pulses/s | 0 | 0 | `make test-top-default-throughput` |
| exhaustive pulse | 512 cycles | 512 | `make test-unit-xnorm` |
| coarse-then-fine pulse | 160 + T_CF, T_CF at most 16 | 172 (T_CF 13) | `make test-unit-xnorm` |
| last MAC to records | 64 | 45 (41 to the result) | `make test-unit-xnorm` |
| preemption point to first MAC | 16 | 1 | `make test-unit-xcor` |
| later real-time pulse behind a background pulse of the running context in the next slot, ready or window to first MAC, bench model with a 16-cycle load, 8-cycle lag groups and an 8-cycle switch | load, one lag group and the switch | 29 to 35, 33 and 41 in the withdraw cases (the second with no dispatch taken for 6 cycles after the withdraw), 37 worst over the sparse real-time windows | `make test-unit-sched` |
| worst setup slack at the slow corner before placement, every unit | 0 ps | 648 ps (saw_sched), every unit but saw_tc taken at 2,777.78 ps on the current RTL (saw_regs before the reset of its response registers), saw_tc at 2,780 ps (implementation document, section 4) | `make synth-unit-<name>`, then `make synth-summary` |
| combinational paths through one unit into another, register to register across the joined netlists before placement | 0 ps | 102 ps, block reset through `o_ld_valid` of saw_xcor to a window macro of saw_seg; the pick path 455 ps; 71 paths in the groups xcor+frac+ctx+sched+fault+regs+norm+seg+stat, q+ctx+fault and cap+seg+fault on the current RTL; the group with saw_tc not run (implementation document, section 5.2) | `make chain-group-<group> CHAIN_GROUPS=<group>` |
| layout of saw_fault, saw_sched, saw_regs, saw_q, saw_frac, saw_ctx (small build, 44,393 cells, setup 244 ps at WC), the miss registers of saw_tc, the sequencer and window rows of saw_xcor, and one of the 16 lag rows of its MAC array (43,049 cells, setup 1,213 ps at WC): worst setup and hold slack at WC and BC, DRC, unrouted nets | 0 ps, 0, 0 | setup 244 ps (saw_ctx at the small build), hold 8 ps (saw_q), 0 DRC and 0 unrouted, every entry on the current RTL at 2,777.78 ps (implementation document, section 6) | `make pnr-<entry>`, then `make pnr-summary` |
| gate-level netlist of saw_fault (414 cells, 72 flops) under its unit testbench, 1,884,896 checks over 63,747 cycles, replayed from unknown start values: cycles with an unknown output after reset, outputs that differ from the RTL | 0 | 0 and 0 | `make gate` |
| the same for saw_sched (14,241 cells, 820 flops), 51,163 checks over 4,924,611 cycles, with the wait checker bound to the netlist and the 16 registers that the bench reads inside the unit equal to the RTL's in every cycle | 0 | replay not run to the end on the current RTL (0 and 0 on an earlier RTL of 13,113 cells) | `make gate-sched` |
| the same for saw_q (18,549 cells, 3,178 flops), 3,080,704 checks over 143,888 cycles | 0 | 0 and 0 | `make gate` |
| the same for saw_regs (17,838 cells, 2,618 flops), 798,969 checks over 207,987 cycles | 0 | 69,076 and 0 | `make gate-regs` |
| line and branch coverage of the unit benches alone, every unit | 90 % | 98.5 % line (saw_tc) and 96.8 % branch (saw_sched) worst; CI's report checks no threshold, which `make signoff` checks over the whole set | `make ci` (its `coverage-unit-report` step) |
| line and branch coverage, every unit, on the RTL before the warm-before-run change | 90 % | 99.1 % line (saw_norm) and 99.2 % branch (saw_tc) worst, every cover item of the test plan hit | `make signoff` (or `make coverage`), which ends with `make coverage-report` |
| mutants killed or proven equivalent | every row | every row on the RTL of its last move, killed or proven equivalent, the moved rows run again on the merged tree (mutant table, sections 6.10 to 6.15); the CI sample of 14 rows passes | `make mutants-ci` and `make mutants MUTANT_FLAGS='--ids ...'` |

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
not fit one run in 24 GiB (`make synth-unit-<name>`), gives 2,132,774 cells
and 370,742 um2, with saw_cap counted four times and the 40 RAM macros
(fakeram7_256x256, 32 in the window buffer and 8 in the template cache)
included. The figures per unit are in the implementation document, section
4. Layout (`make pnr`) takes the units one at a time
from the same configuration and SDC, because the block and its largest units
are far past 40,000 cells.

## Known issues

Each line names a missing feature, a failing test, a missed target or a
weakness, with its reason.

- The real-time latency target is missed from a cold start in the default
  build. `make test-top-default-isolation_cold` starts the isolation
  traffic as soon as the jobs are accepted, while every real-time template
  is being touched. The first jobs of a site become ready together once
  warm and run back to back, their site's deficit falls to -Q, and a later
  real-time job of that site cannot preempt (specification, section 8.3).
  The worst jobs held to the bound took 1,081, 4,715 and 3,684 cycles over
  their own work on sites 0, 1 and 2, against 2,048 + 64. Records, shares,
  segments and preemptions pass. The large build's cold run,
  `make test-top-large-isolation_cold`, meets the bound on the current RTL
  with a margin of 88 cycles (site 2), and failed before saw_sched repaid
  passed-over sites.
  The isolation figures in the tables above are of warm starts: those runs
  start their traffic only once every line of every template with jobs has
  been filled, and 400 cycles more.
- `make signoff` has never run whole. Its long runs were run one by one on
  the current RTL, but the coverage over every run was last measured before
  the warm-before-run change, and a full `make mutants` has not run on the
  current RTL (the table of checks that CI does not run gives each last
  result).
- Layouts: saw_seg, saw_cap and saw_stat, the lookup and the replacement
  state of saw_tc (`tc_lookup`, `tc_repl`), and the finishing stage and
  peak search of saw_norm (`norm_finish@small`, `norm_peak@small`) have no
  finished layout, so their routing, hold slack and DRC are not known, and
  no layout that holds RAM macros has been checked (implementation
  document, section 6).
- saw_sched has 696 lines of logic besides its assertions, past the house
  limit of about 600 for one module, and saw_top 701, nearly all
  declarations and port connections of the units. Neither was split.
- The wait bound of the specification, section 8.4, holds for every weight.
  It is proved unbounded only where the waits fit an induction depth of
  about 100 cycles: two sites with weights 0 to 3
  (`make formal-sched_wait.sites2_weights`), and two and three sites with
  weights 0 and 1 (`sites2_light`, `sites3_light`). With the weights free
  from 0 to 255 the bound is proved to a depth of 100 cycles only
  (`make formal-sched_wait.sites2_full_bmc`), because a k-induction of depth
  90 failed its step and a PDR run was stopped undecided after 31 minutes.
  Larger weights, four or more sites with a light weight and the default
  build are checked by the scheduler bench (`make test-unit-sched`) and the
  model's self-test only.
  No run has needed the term X_t of the bound. On the current RTL
  sites2_weights was not run, and sites2_full_bmc passed to its depth of 100
  cycles.
- The steady proofs of three and four sites run without lone drops of ready
  flags, and `make formal-sched_wait.sites2_alone`, which checks the bound
  without its term R, fails as a listed failure of `make formal-slow`,
  because a pick registered for a context that turns not ready costs one
  cycle (formal verification document, section 4.5). It was last run on the
  RTL before saw_sched repaid passed-over sites.
- No proof covers the withdraw of a next-slot pulse or the charge of an
  aborted job's unrun work, because the scheduler harness ties the
  correlator's withdraw report and the final flag of an abandon low. The
  scheduler, correlator and job-table benches check both. The charge also
  takes any other work of the site not yet charged, such as that of a pulse
  evicted for a real-time job, and is spread over the cycles in which the
  site has no pulse in flight.
- The wait bound and debt limit with real-time borrowing are proved
  unbounded (`make formal-sched_wait.borrow2_induct`) only on two sites with
  one context each and a Q of 16, at nominal pulse work, and that proof has
  not been run on the current RTL, where borrow2 was stopped without a
  result after 33 minutes. The debt limit holds at
  nominal pulse work, and stall, recompute and abort charges deepen it.
- Exclusive ownership of cache lines is proved unbounded only on a reduced
  cache of the same RTL (4 and 8 sets, `make formal-tc_exclusive_small`) and
  to a depth of 16 cycles at full size (`make formal-tc_exclusive.bmc`). The
  full-size induction failed its step on `a_addr_range` twice.
- The segment proofs are unbounded only at 8 segments
  (`make formal-seg_refs.prove8`) and bounded to 7 cycles at 256.
- Mutant M16 is proven equivalent on a reduced cache (8 sets, 4 contexts)
  only.
- T_FILL of the touch bound (specification, section 9.5) is computed from
  the top-level memory model, not measured, and leaves out cycles taken by
  correlator reads, which go first. Touches that took all four miss
  registers while the correlator was idle keep them when a pulse starts.
- The correlator slot that a pulse takes, and whether a pulse was abandoned
  or withdrawn, are not visible at the ports, so the top-level runs show
  these only through timing. No top-level run places an abandon on the last
  MAC cycle of a pulse; the correlator bench does.
- The preemption check of the isolation runs cannot tell a rerun from a
  resume for a pulse preempted within its first phase and 32 cycles, and
  the rt_sites runs have no preemption for it to judge.
- At the top level a context holds at most one line of its template per
  set, so no top-level test tells Selfish-LRU victims from plain LRU. The
  cache bench, its proofs and the model's self-test check the victim order.
- The coarse-then-fine real-time job of `make test-top-large-four_ports` is
  admitted at exactly Q, and its job record bounds its occupancy to 2,011
  cycles, a margin of 37. Its windows come first and every other port
  starts after them, so the run no longer has other streams' installs
  during its fine pass, which the cache bench (`make test-unit-tc`) checks.
- The repayment of a site that the turn passes over (specification, section
  8.2) also forgives the debt of a site whose background work comes and
  goes, one credit per round. Every 10^6-cycle share run passes on the
  current RTL, within 0.06 % in the `fair*_long` runs and 0.21 % beside the
  bad device, but the fair runs keep every site they measure backlogged, so
  none of them shows that loss.
- The record queue reservation of saw_ctx is checked by simulation and
  assertions only, and that the 12-entry queue never holds back a pulse
  while the write channel flows was seen with a probe, not a standing check.
- In the large build, windows on four ports at once, 40 beats apart, exceed
  the one row write per cycle of the window buffer and are dropped with
  CAP_DROP_DRAIN, as the specification allows.
- Only saw_fault, saw_sched and saw_q are simulated by `make gate`, at zero
  delay, and no top-level test runs on a netlist. On the current RTL the
  replay of saw_sched has not been run to the end. The scheduler
  bench's check of the assertion counter `wait_work_r` and the register
  bench's forced carry of the cycle counter run on the RTL only, because a
  netlist does not keep the counter or load a forced register.
- `make gate-regs` failed its replay on the RTL before the swap payload,
  the AXI4-Lite responses and the read address of saw_regs were given a
  reset, because `o_swap_ctx` and `o_swap_old_base` stayed unknown after
  reset until the first template swap and the response and statistics read
  outputs for up to 4 cycles. The benches and traces of RTL and netlist
  agreed. It has not been run again on the RTL with those resets.
  `make gate-stat` passes its benches (437,879 checks) and traces (207,769
  cycles), and its replay has not been run.
- `make chain-timing` fails with its default groups, because the
  synthesis of saw_tc at 2,777.78 ps was not finished. The group
  tc+ctx+fault+frac was therefore not run, so `o_rd_valid` of saw_frac, the
  AXI4 handshakes of saw_tc and the `i_maint_ready` inputs of saw_ctx are
  not timed across units at that period. The three other groups pass
  (implementation document, section 5.2).
- The capture buffer depths are derived (microarchitecture document,
  section 3.1.1) for a loader that takes its share of each window spacing
  in one run. saw_xcor can load three slots back to back, 3 x (W/8 + 1)
  cycles, longer than that share with four ports, and no run shows that the
  spare staging rows absorb it. The large build's depths were not run in
  the capture bench.
- saw_frac's error-report registers are read only by the assertions of
  saw_top, because a fill error poisons its job through the cache.
- Verilator 5.052 does not count an `if` arm that leaves a function through
  `return`, so three such points of saw_norm_side and saw_tc_repl count as
  uncovered although they are reached.

