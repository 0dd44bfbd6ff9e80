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
```

The specification is `doc/interface.rst`. The unit interfaces are in
`doc/microarchitecture.rst`, the review record in `doc/design_review.rst`, the
test plan in `doc/verification.rst`, the mutant table in `doc/mutants.rst`,
and the proofs in `doc/formal.rst`. Software uses the register header `sw/saw_regs.h`.

## Building and testing

The test command is `make ci`, which `.ci/run` calls. It runs, several at a
time, `lint` (Verilator `-Wall` and slang on the default, small and large
builds, with the waivers and their reasons in `syn/lint_waivers.vlt` and
`syn/slang.f`), `elab` (Yosys with slang on the default build finds no latch,
loop, undriven or multiply driven net), every unit test, every top-level test
of the CI set and the mutants, and ends with a line `ci: N passed, M failed`.
Each step runs alone as well, for example `make test-unit-seg`,
`make test-top-default-one_port` or `make mutants`. The top-level runs that
do not fit the CI time (the large build and a single 2,000-pulse run) are
started by `make -f dv/top/top.mk extra`.

The builds are listed below. Each file list sets the build parameters.

| Build   | Ports | Contexts | Window | Phases | File list           |
|---------|-------|----------|--------|--------|---------------------|
| default | 4     | 16       | 64     | 16     | `rtl/saw_default.f` |
| small   | 1     | 4        | 32     | 4      | `rtl/saw_small.f`   |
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
- A 64 KiB, 8-way template cache with Selfish-LRU replacement, site-tagged
  lines, four MSHRs and the template swap protocol.
- Jobs from per-site descriptor rings, window claims, deficit round-robin
  sharing with real-time admission and preemption, and completion records
  with per-site interrupts.
- Per-context statistics and an AXI4-Lite register file with one window per
  site.

## Measured results

Each figure below names the make target that measured it.

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| rho error against float64, default build, 2,016 pulses at SNR 10 to 40 dB | 2^-12 | 3.05e-5 (2^-15.0), lag and phase exact | `make test-top-default-accuracy1` to `8` |
| rho error, small build, 2,000 pulses | 2^-12 | 3.05e-5, lag and phase exact | `make test-top-small-accuracy` |
| correlator busy on back-to-back pulses, warm cache | 85 % | 99.9 % | `make test-top-default-throughput` |
| dropped windows, four ports at 150,000 pulses/s | 0 | 0 | `make test-top-default-throughput` |
| exhaustive pulse | 512 cycles | 512 | `make test-unit-xnorm` |
| coarse-then-fine pulse | 160 + T_CF | 171 (T_CF 12) | `make test-unit-xnorm` |
| last MAC to result | 64 with records | 40, so 44 to the records | `make test-unit-xnorm` |
| preemption point to first MAC | 16 | 1 | `make test-unit-xcor` |
| share error, equal and skewed weights, 10^6 cycles | 2 % | 0.14 % and 0.10 % | `make test-unit-sched` |

## Known issues

Each line names a missing feature, a failing test or a missed target, with its
reason.

- saw_fault is not built. Site resets and site errors are sequenced by
  saw_regs and saw_ctx, and a dedicated containment unit does not exist yet.
- `make formal-sched_wait.sites2` fails. A site that finds the other sites idle
  at turn changes is credited again and can hold more than one credit, so a
  site that becomes backlogged waits longer than the bound of the
  specification, section 8.4 (90 cycles against 64 in the reduced build).
- `make formal-tc_preempt.shared` fails by design of the policy. It checks the
  plan's preemption bound including lines that another context owned when the
  preemption began, which Selfish-LRU cannot meet. The bound of the
  specification, section 9.2, excludes them and passes as `tc_preempt.bmc`.
- The proofs are bounded except the LRU equivalence and the ownership proof of
  the replacement state, and the real-time borrowing part of the wait bound is
  not proved. `make formal` is not part of CI yet, because it takes about 23
  minutes of CPU time.
- The isolation test (three backlogged sites and a flooding fourth port), the
  top-level fairness test, a template swap in use, a preemption in the middle
  of a fill, a window FIFO overrun, a refused segment and descriptor or
  completion errors at the top level are not written yet.
- The top-level runs of the large build are not in CI and have not been run.
- Coverage is not measured yet.
- The mutant table holds 26 rows over ten units. One survivor (M16 in saw_tc)
  is waived as equivalent because its eqy proof did not finish, and the shares
  of saw_stat and saw_fault are not drawn yet.
- Synthesis and timing on ASAP7 (`make synth`, `make pnr`) are not part of
  this repository yet, so the 360 MHz target is unmeasured.
