=======================================
Sawyer-UWB Implementation
=======================================

1. Flow
=======

The block is implemented with the stock OpenROAD flow scripts on the ASAP7
PDK at 360 MHz. One flow configuration (``syn/config.mk``) and one SDC
(``syn/constraint.sdc``) serve every unit. The unit is chosen by its module
name and the build by its file list, whose defines are passed to the Yosys
slang front end. Yosys flattens the unit and maps it to the RVT cells of the
slow corner, and OpenSTA inside OpenROAD then times the netlist.

The default build is synthesized unit by unit. Yosys needs 12.8 GB for the
correlator alone, so the whole block, more than 1.6 million cells, does not fit
one run in the 24 GiB shared by the build machines. Each unit is synthesized
at full size and on its own.
``saw_top`` holds only the connections between the units, so the units
together are the block. The make targets are listed in the following table.

=====================  ==========================================================
Target                 Action
=====================  ==========================================================
``synth``              synthesis and timing of every unit, then the summary
``synth-unit-<name>``  synthesis and timing of ``saw_<name>``, then its summary
``synth-summary``      the summary of the reports already present
``chain-timing``       timing of the paths through one unit into another
                       across the netlists of ``CHAIN_GROUPS`` (section 5.2)
``pnr``                the stock flow to the final layout for every entry of
                       ``PNR_LIST``, sign-off timing at both corners, summary
``pnr-<entry>``        one layout of the list, for example ``pnr-q@default``
``synth-pnr-<entry>``  synthesis and timing of one layout entry, whose netlist
                       ``pnr-<entry>`` then takes
``pnr-summary``        the summary of the layouts already present
``gate``               the gate-level runs of section 7
=====================  ==========================================================

The summary (``syn/synth_summary.py``) prints the cells, area, worst setup
slack at the slow corner and failing endpoints of every unit, and the totals
of the block, with ``saw_cap`` counted once per port. It fails when a report
is missing, a figure cannot be read, or an endpoint has negative slack.
``SYN_BUILD`` selects the build (``default``, ``small``, ``mid`` or
``large``) and ``SYN_CORES`` the threads given to the flow, 2 by default.
Results, logs and reports are placed in ``$(BUILD)/syn``. The timing summary
of a unit is ``reports/asap7/saw_<name>/<build>/timing_synth.txt`` there,
with the worst paths in ``timing_synth_paths.txt``.

2. Constraints
==============

Every unit is constrained as if its ports met registers of a neighbouring
unit with a short wire between them. The values are given in the following
table.

=========================  ===========  ===================================
Item                       Value        Applies to
=========================  ===========  ===================================
Clock period               2,777.78 ps  ``i_clk``
Clock uncertainty          50 ps        setup
Clock uncertainty          10 ps        hold
Input delay, maximum       555.6 ps     every input but the clock
Input delay, minimum       20 ps        every input but the clock
Output delay, maximum      555.6 ps     every output
Output delay, minimum      0 ps         every output
Driving cell               BUFx2        every input
Load                       4 fF         every output
Slow corner (WC)           SS           0.63 V, 100 C
Fast corner (BC)           FF           0.77 V, 0 C
=========================  ===========  ===================================

The reset input has no buffer tree until placement, so the report after
synthesis times data pins only and sets a false path from ``i_rst_n``. This
is the only timing exception. The layout flow builds the reset tree, and the
sign-off report times the reset like any other input at both corners. Before
the report after synthesis, drivers that break the library slew or
capacitance limits are repaired.

Timing after synthesis has no wire load, so a unit is considered at risk
when less than about 400 ps remains.

3. Memories
===========

RAMs are instantiated only through ``saw_ram_sp``. The flow defines
``SAW_ASAP7_MACROS``, under which the wrapper instantiates the fakeram macro
of the same shape, and elaboration stops for a shape above 4,096 bits that
has no macro. The flow also stops when Yosys infers any array above 4,096
bits, so register files and pipelines that are indexed per entry are
declared as packed arrays. The RAMs of the default build are listed in the
following table.

=========  =================  ==========  =====  ===================
Unit       Instance           Shape       Count  Implementation
=========  =================  ==========  =====  ===================
saw_seg    ``g_ram[r]``       256 x 256   32     fakeram7_256x256
saw_tc     ``g_data[w]``      256 x 256   8      fakeram7_256x256
saw_tc     ``g_tag[w]``       128 x 29    8      flops, 3,712 bits each
=========  =================  ==========  =====  ===================

4. Synthesis Results
====================

The units of the default build were synthesized and timed one at a time
with ``make synth-unit-<name>``, on the RTL with the changes of section 5.1.
The results at the slow corner are given in
the following table. Slack is the worst setup slack of the unit in picoseconds, and
register to register (reg-reg) is the worst slack with both ends inside the
unit. Time and memory are the wall time and peak memory of Yosys in one run
on the shared build machine.

=========  ======  =========  ===========  ======  =======  =======  ========  =======
Unit       Copies  Cells      Area (um2)   Macros  Slack    Reg-reg  Time      Memory
=========  ======  =========  ===========  ======  =======  =======  ========  =======
saw_sched  1       14,241     1,583        0       648      1,272    2.0 min   n/m
saw_q      1       18,549     2,619        0       1,006    1,465    3.1 min   0.2 GB
saw_regs   1       18,502     2,419        0       1,467    1,850    5.6 min   0.2 GB
saw_fault  1       414        57           0       1,439    2,381    0.3 min   0.2 GB
saw_stat   1       68,363     8,543        0       1,560    1,990    8.1 min   0.3 GB
saw_frac   1       26,597     3,794        0       1,257    1,671    3.5 min   0.2 GB
saw_cap    4       60,930     8,017        0       1,101    1,389    9.2 min   0.3 GB
saw_seg    1       60,764     94,979       32      887      1,328    41 min    0.8 GB
saw_norm   1       288,369    38,481       0       772      772      69 min    1.3 GB
saw_xcor   1       952,147    106,374      0       1,001    1,696    31 min    n/m
saw_ctx    1       118,212    15,605       0       754      1,216    31 min    0.9 GB
saw_tc     1       324,723    64,733       8       724      929      28 min    3.2 GB
=========  ======  =========  ===========  ======  =======  =======  ========  =======

The units hold 2,134,601 cells and 371,255 um2, with ``saw_cap`` counted four
times and the 40 macros included, and the worst setup slack of the block is
648 ps in ``saw_sched``. ``make synth-summary`` prints these totals when the
reports of every unit are present. Here they were added up from the rows of
the table, because the rows come from runs made at different times.

Every row except that of ``saw_tc`` was taken at the clock period of section
2 with ``make synth-flow-<name>`` on the current RTL, on a machine at a load
between about 12 and 25 that ran layouts, simulations and proofs beside
them, which set their times. The row of ``saw_regs`` predates the reset of
its response, read address and swap registers. The memory of the ``saw_sched`` and ``saw_xcor``
runs was not measured (n/m). The row of ``saw_tc`` was taken at a period of
2,780 ps, 2.2 ps longer, and its synthesis at 2,777.78 ps was not finished.
ABC took most of the Yosys time of the large units (83 % of ``saw_norm``
and 82 % of ``saw_ctx``). ``saw_xcor`` grew by 133,820 cells over its row
from before the warm-before-run change, and the growth was not traced to
its logic.

No synthesized unit has a failing path, and every one keeps more than 600 ps.
The area of ``saw_seg`` includes its 32 macros (2,752 um2 each). The figures
of ``saw_cap`` are for one port, and the totals count it four times.
``saw_xcor`` was mapped with the ABC area script, which ``syn/config.mk``
selects for it, ``saw_tc`` and the layout entry ``saw_tc_lookup`` to bound the
run time of ABC, and every other unit with the speed script. About half of the Yosys time of ``saw_seg`` goes
to the state machine passes over its 256 segment states.

5. Paths at Risk
================

5.1 Unit Paths
--------------

Two paths were changed in the RTL before this synthesis, and the tests of
both units and the top-level tests were run again after the change.

* The group token of ``saw_norm`` is registered on entry, after the lookup
  of its pulse entry, so the quarter select and the squaring multipliers
  start from a register. At the top level the token comes from the bank
  select of the correlator accumulators, a multiplexer after the register,
  so the input arrived later than the port budget assumes. The drain D grows
  by one cycle to 45 (specification, section 10.1), the result leaves
  ``saw_norm`` 37 cycles after the last group token and the coarse peak 7
  cycles after the last coarse group token. The squaring stage had 777 ps
  of slack after this change and keeps more than 820 ps in the latest run
  of ``make synth-unit-norm``.
* In ``saw_seg`` a granted row write is registered, with one copy of
  segment and data for each group of eight macros, so the write grant of the
  capture ports no longer selects the pins of all 32 macros in one cycle.
  The write reaches its macro in the next cycle without a load, and a load
  of the same row in the meantime takes the data from the register, so the
  loader latency and the order of writes and loads are unchanged.

Further, the divider stages of ``saw_norm``, the products of the MAC array,
the window rows of the correlator and the phase buffers of ``saw_frac`` are
declared as packed arrays, because the flow refuses an inferred memory above
4,096 bits. The outputs ``o_res_valid`` and ``o_lc_valid`` of ``saw_norm``
are held low from the first reset cycle.

The closest paths of each unit are listed in the following table. Most of
them start at an input port, because inputs arrive at a fifth of the cycle.

=========  ==========================  ===================================  ========
Unit       Start                       End                                  Slack
=========  ==========================  ===================================  ========
saw_ctx    ``i_res``                   ``u_context.o_last``                 754 ps
saw_tc     ``i_run_slot``              ``u_lookup.g_tag[1].u_tag.mem_r``    724 ps
saw_norm   ``u_search.o_rec``          ``u_peak.u_peak_cmp.parts_b_r``      772 ps
saw_norm   record slot (merged flop)   ``u_peak.u_peak_cmp.parts_a_r``      789 ps
saw_sched  ``i_pulse``                 ``o_pick_valid``                     804 ps
saw_norm   ``u_peak.o_final_id``       ``u_finish.m1_side_part_r``          811 ps
saw_norm   ``i_win``                   ``u_win_energy.square_r``            818 ps
saw_tc     ``u_lookup.o_match_line``   ``u_lookup.u_repl.valid_r``          929 ps
saw_seg    ``i_site_flush``            ``last_pick_r``                      887 ps
saw_xcor   ``i_abandon_ctx``           ``o_frac_stop``                      1,002 ps
saw_cap    ``i_site_rst``              ``cnt_drain_r``                      1,102 ps
saw_q      ``i_cpl_reserve``           ``u_cpl.alloc_r``                    1,006 ps
saw_frac   ``i_beat_index``            ``o_beat_full``                      1,257 ps
saw_regs   ``i_cq_prod``               ``u_site.side_max_r``                1,467 ps
=========  ==========================  ===================================  ========

The worst path of ``saw_ctx`` runs from the pulse result through the retire
of the active job into the last-pulse flag of each context, about 30 cells
deep. The path of ``saw_sched`` is its allowed path from the offers to the
pick check (microarchitecture document, section 3.12), with 804 ps of slack
on the current RTL. The path of ``saw_xcor`` is its listed combinational path
from the abandon report to the stop of ``saw_frac``.

The worst path of ``saw_norm`` runs from the phase record through the
selection of the reference energy by slot and phase into the partial
products of the peak compare. The next run from a copy of the record slot
through the selection of the running peak energy into the other partial
products of that compare, and from the final slot and entry through the
selection of the window energy into the partial products of Ex x Er. The
80-bit row add and the 94-bit product compare of ``saw_norm_xcmp``, the
divider and the root stages are not among the 30 worst endpoints of the
unit, so each keeps at least 820 ps, and neither are the squaring stage
after ``group_valid_r`` nor the reference energy after ``i_ref``.

The worst paths of ``saw_xcor`` run from ``i_abandon_ctx`` through the
sequencer to the phase-buffer controls of ``saw_frac`` (``o_frac_slot_release``
and ``o_frac_stop``), with 1,013 ps from input to output. They pass through
``saw_xcor`` alone, because ``o_abandon_ctx`` of ``saw_ctx`` is a register. Inside the unit the products, the
adder tree and the accumulators keep at least 1,591 ps, so the area script
of ABC costs the unit no margin that matters.

The worst path of ``saw_tc``, with 724 ps, runs from the running slot
``i_run_slot`` through the slot compares of the issue stage into the write
enable and data of one entry of a tag array, 37 cells after the input delay,
of which 5 are buffers. Its worst path between registers, with 929 ps, runs
from the registered match line of the lookup into the valid bits of the
replacement state, 45 cells deep. The install cycle of ``saw_tc_repl`` is the
longest by reading: the ages, owners and valid bits of the requested set are
selected from 128 sets, eight keys are ranked in a three-level tree, and the
victim way then drives the enables of the tag arrays and data macros and the
age update, all in one cycle. The flash invalidate compares the owner of
every one of the 1,024 lines with the flash request, and the lines held per
site are an OR over 1,024 lines, which ``saw_tc`` registers before use. In
the earlier synthesis of the unit, before its touch walks, two paths shared
its worst slack of 846 ps, one from the registered set index into the valid
bits and ages of the replacement state, 44 cells deep, and one from
``i_run_slot`` through the choice of a register fetch into the read address
of the tag arrays, 34 cells after the input delay.

The search for the oldest read of a slot queue that holds no miss register
(microarchitecture document, section 3.5) runs over the 16 entries of each
of the three queues in the issue cycle and feeds the same issue multiplexer.
An OpenSTA report from the queue state registers to the tag arrays, run on
the netlist of that earlier synthesis, gives 1,108 ps for it, 43 cells deep,
which is 262 ps more than the path from ``i_run_slot`` into the same
multiplexer. The search was therefore left in the issue cycle, since a
register after it would not raise the worst slack of the unit.

5.2 Paths Through Several Units
-------------------------------

Every unit is timed against the port budgets of section 2, which assume a
register of a neighbour behind every port. A path that passes
combinationally through one unit (microarchitecture document, section 3.12)
does not end at such a register, because its output feeds logic of the next
unit, such as the dispatch check of ``saw_ctx`` after ``o_pick_valid`` of
``saw_sched``. The unit reports therefore do not cover these paths, and
``make chain-timing`` times them across the joined netlists. Two such paths
in a row form a chain. ``make comb-paths`` lists every path from an input to an output of each unit
with Yosys, joins the paths through the nets of ``saw_top``, and fails on a
path or chain that the microarchitecture document (section 3.12) does not
list. On the default build it reports 12 units, 79 paths and 3 chains, and
takes about 80 s of CPU time.

The chains found in the unit reports and the RTL are listed in the following
table with the change made to each and the way it was measured. A removed
chain was measured by ``make comb-paths``, which finds no path through the
unit named in the third column, and by the tests in that column, which were
run on the changed RTL and pass.

=====================================  ==========================================  ==========================================
Chain                                  Change                                      Measurement
=====================================  ==========================================  ==========================================
saw_q ``credit_r``, saw_ctx            removed: saw_ctx registers the ring-room    no path to ``o_sched_ready`` of saw_ctx,
``o_sched_ready``, saw_sched           flags and the site enables of its offers,   ``make test-unit-ctx``, ``test-unit-q``,
``o_pick_valid``, saw_ctx job table    so only the pick check of saw_sched         ``test-unit-sched``, and the top-level
                                       remains between registers of saw_ctx        ``ring_full``, ``site_enable``,
                                                                                   ``isolation`` and ``rt_sites``
saw_ctx ``o_sched_pulse``, saw_sched   removed: ``o_rewind_valid``,                no path to the rewind and demote outputs
``o_rewind_ctx``, saw_ctx rewind       ``o_rewind_ctx`` and the demote strobe are  of saw_sched, ``make test-unit-sched``
                                       registered                                  and the top-level ``preempt_next``,
                                                                                   ``isolation`` and ``rt_sites``
saw_xcor ``o_ld_valid``, saw_seg       removed: a skid register behind the write   ``o_wr_ready`` of saw_seg depends on
``o_wr_ready``, saw_cap write drain    register takes a write granted during a     ``i_wr_valid`` only,
                                       load, so the grant no longer waits for the  ``make test-unit-seg`` and the top-level
                                       loader                                      ``four_ports`` and ``throughput``
saw_fault ``o_site_abort``, saw_q      removed: the descriptor offer is the        no path to ``o_desc_valid`` of saw_q,
``o_desc_valid``, saw_ctx              buffer register, and saw_ctx refuses a      ``make test-unit-q``, ``test-unit-ctx``
``o_desc_ready``, saw_q                site in reset                               and the top-level ``site_reset``
saw_tc ``o_swap_pending`` or           removed: the SITE_CTRL write is decoded     no path to ``o_reset_req`` of saw_regs,
saw_fault ``o_site_abort``, saw_regs   without the error checks, which never       ``make test-unit-regs``,
``o_reset_req``, saw_fault             refuse it, so the path starts at registers  ``test-unit-fault`` and the top-level
``o_halt``, saw_regs site registers    of saw_regs                                 ``site_reset`` and ``site_enable``
saw_xcor ``o_frac_beat_index``,        kept                                        ``make chain-timing``
saw_frac ``o_beat_full``, saw_xcor
``o_frac_stop``, saw_frac ``data_r``
saw_xcor ``o_frac_target_*``,          kept                                        ``make chain-timing``
saw_frac ``o_switch_ready``,
saw_xcor ``o_frac_switch_*``,
saw_frac ``data_r``
``i_rst_n``, saw_xcor                  kept as a false path, because the strobe    not timed, since the reset is not timed
``o_frac_target_valid``, saw_frac      is low in the first cycle after reset and   before placement
``o_switch_ready``, saw_xcor           the far end takes its reset values when
``o_frac_switch_*``, saw_frac          the reset is asserted
=====================================  ==========================================  ==========================================

The descriptor chain and the reset-request chain were found by
``make comb-paths``, and the reset chain of the last row by its chain check.
The path from ``o_abandon_ctx`` of saw_ctx, a register, through saw_xcor to
saw_frac passes through one unit and is allowed with 1,000 ps.

The registers added by these changes keep the cycle figures of the
specification. The tests named in the table pass, and the figures were
measured again on the same RTL, as listed in the following table.

====================================  ==========  ==========  ======================================
Figure                                Limit       Measured    Make target
====================================  ==========  ==========  ======================================
real-time latency over own work       2,112       467         ``make test-top-default-isolation``
with 1, 2 and 3 real-time sites       k x 2,048   1,592,      ``make test-top-default-rt_sites``
                                      + 64        2,616,
                                                  3,128
last MAC to result (D is 45 stages)   64          41          ``make test-unit-xnorm``
exhaustive pulse                      512         512         ``make test-unit-xnorm``
coarse-then-fine pulse                176         172         ``make test-unit-xnorm``
preemption point to first MAC         16          1           ``make test-unit-xcor``
correlator busy, warm cache           85 %        99.9 %      ``make test-top-default-throughput``
====================================  ==========  ==========  ======================================

``make chain-timing`` runs ``make comb-paths`` and then times every path it
finds from the register behind the input to the register after the output,
across the synthesized netlists of a group of units at the slow corner. A
group joins the netlists of its units, taken from ``make synth-flow-<name>``,
in a top generated from the connections of ``saw_top`` (``syn/chain_top.py``),
with the first copy of ``saw_cap``. Where ``saw_top`` drives a block output
from a unit of the group, the block output is the far end, with the output
budget of section 2. OpenSTA times each group once with the clock of
``syn/constraint.sdc``, and reports the worst path for every path of
``make comb-paths`` whose two ends lie in the group. The reset net is made
ideal, because it has no buffer tree before placement, so a path from
``i_rst_n`` is timed from the input budget onward with no reset tree delay.
The target fails on a missing netlist, on a group that times no path, on a
path that no group times, and on negative slack. The groups of
``CHAIN_GROUPS`` are given in the following table.

==============================================  ==========================================
Group                                           Paths whose both ends it holds
==============================================  ==========================================
xcor+frac+ctx+sched+fault+regs+norm+seg+stat    ``o_pick_valid``, the paths of saw_xcor
                                                and saw_frac, the valid strobes of
                                                saw_xcor and saw_norm, the site requests
                                                between saw_regs and saw_fault, and the
                                                AXI4-Lite handshakes of saw_regs
q+ctx+fault                                     ``o_desc_ready`` and the AXI4 handshakes
                                                of saw_q
tc+ctx+fault+frac                               the site invalidate handshake, ``o_rd_valid``
                                                of saw_frac and the AXI4 handshakes of
                                                saw_tc
cap+seg+fault                                   ``o_wr_ready`` and ``o_tready``
==============================================  ==========================================

The groups xcor+frac+ctx+sched+fault+regs+norm+seg+stat, q+ctx+fault and
cap+seg+fault were run on the current RTL at 2,777.78 ps, each with
``make chain-group-<group> CHAIN_GROUPS=<group>``, on the netlists of
section 4. The netlist of ``saw_regs`` predates the reset of its response
registers, which adds no logic between registers. The group
tc+ctx+fault+frac was not run, because the synthesis of ``saw_tc`` at that
period was not finished, so ``make chain-timing`` with the default groups
fails on the missing netlist, and ``o_rd_valid`` of saw_frac, the AXI4
handshakes of saw_tc and the ``i_maint_ready`` inputs of saw_ctx are not
timed across units. The three groups time 71 paths, and none fails. The
worst path of each row of the microarchitecture document (section 3.12)
that they hold is given in the following table.

==========  ==========================  ======================  =========  ====================================
Unit        Output                      Input                   Slack      Start and end
==========  ==========================  ======================  =========  ====================================
saw_xcor    ``o_ld_valid``              ``i_rst_n``             102 ps     block reset to the address of a
                                                                           window macro of saw_seg
saw_sched   ``o_pick_valid``            ``i_ready``             455 ps     record request of a context in
                                                                           saw_ctx to the ready flag of a
                                                                           context
saw_sched   ``o_pick_valid``            ``i_site_rst``          690 ps     saw_fault to the ready flag
saw_sched   ``o_pick_valid``            ``i_pulse``             711 ps     offer copy of a context to the
                                                                           ready flag
saw_sched   ``o_pick_valid``            ``i_disp_ready``        867 ps     next slot of saw_xcor to the ready
                                                                           flag
saw_sched   ``o_pick_valid``            ``i_rt``                899 ps     offer copy to the ready flag
saw_sched   ``o_pick_valid``            ``i_global_enable``     1,155 ps   saw_regs to the ready flag
saw_frac    ``o_switch_ready``          ``i_target_valid``      879 ps     block reset through
                                                                           ``o_frac_target_valid`` to the
                                                                           phase buffers of saw_frac
saw_frac    ``o_switch_ready``          ``i_target_slot``       1,185 ps   next slot of saw_xcor to the phase
                                                                           buffers
saw_frac    ``o_beat_full``             ``i_beat_index``        1,307 ps   beat index of saw_xcor to the phase
                                                                           buffers
saw_xcor    ``o_frac_*``                ``i_abandon_ctx``,      1,416 ps   abandon register of saw_ctx to the
                                        ``i_abandon_valid``                read counts of saw_frac
saw_xcor    valid strobes               ``i_rst_n``             949 ps     block reset to the flight count of
                                                                           saw_sched
saw_norm    ``o_res_valid``,            ``i_rst_n``             1,607 ps   block reset to saw_xcor and saw_stat
            ``o_lc_valid``
saw_seg     ``o_wr_ready``              ``i_wr_valid``          1,584 ps   write register of saw_cap to its
                                                                           commit count
saw_cap     ``o_tready``                ``i_rst_n``             1,383 ps   block reset to ``o_cap_tready``
saw_cap     ``o_tready``                ``i_site_rst``          1,767 ps   saw_fault to ``o_cap_tready``
saw_ctx     ``o_desc_ready``            ``i_desc``              1,906 ps   descriptor buffer of saw_q to its
                                                                           offer register
saw_ctx     ``o_site_inval_grant``      ``i_site_inval_req``    2,460 ps   saw_fault to saw_fault
saw_fault   ``o_halt``, ``o_restore``   ``i_reset_req``         1,877 ps   write address of saw_regs to a site
                                                                           register of saw_regs
saw_regs    ``o_restart_req``           ``i_site_abort``        2,240 ps   saw_fault to saw_fault
saw_regs    AXI4-Lite handshakes        ``i_rst_n``             1,344 ps   block reset to ``o_axil_bvalid``
saw_q       AXI4 handshakes             ``i_rst_n``             1,365 ps   block reset to ``o_mq_awvalid``
==========  ==========================  ======================  =========  ====================================

The offer of a context leaves saw_ctx from registers (microarchitecture
document, section 3.4.1), and the room flags of ``saw_ctx_intake`` take the
pick as a late select. The worst pick path runs from the record request of
a context through the side-record arbiter and the room of the record queue
into ``o_sched_ready``, through the pick check of saw_sched, and through the
dispatch of a context into its ready flag. The worst path of all starts at
the block reset, whose net is ideal before placement, and ends at a macro
pin of saw_seg, so its slack after placement depends on the reset tree.

6. Layout
=========

``make pnr`` runs the stock flow one layout at a time, from the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, to the routed and
filled layout, and then the sign-off timing of ``syn/report_timing.tcl`` with
the reset timed and separate minimum and maximum delays on every port at both
corners. ``make pnr-<module>@<build>`` lays out one entry of the list, and
``make pnr-summary`` prints the figures of every layout from the flow's
reports (``syn/pnr_summary.py``), failing on a missing report or an unread
figure. A layout passes with every net routed, no DRC violation, and no
negative setup or hold slack at either corner.

Every port delay of the SDC counts from the clock at a register of the unit
(``-reference_pin``), because the neighbour that drives or takes a port sits
on the same clock tree. Before clock tree synthesis this adds nothing, so the
synthesis figures of section 4 are unchanged. Without it the insertion delay
of the tree shows as a hold violation at every input, and the hold repair of
the flow runs out of buffers. ``saw_regs`` and ``saw_ctx`` are placed at 30 %
core utilization instead of 40 % (``SAW_SPARSE_UNITS``), because the 3,490
pins of ``saw_regs`` do not fit the edge of the smaller die and the detailed
router did not clear the violations of ``saw_ctx`` at 40 %.

The list holds the units below about 70,000 cells at their full default size,
the units above it from the small build, and the correlator, the normalizer
and the cache as submodules. The MAC array of the correlator is too large even
alone, so it is laid out from the reduced build ``lag1``, which is defined in
``syn/config.mk`` and nowhere else. A reduced build reads the file list of the
default build and sets parameters of the top module through the flow
(``VERILOG_TOP_PARAMS``), so the entry is made from the shipped RTL. In
``lag1`` the parameter ``LAG_ROWS`` of ``saw_xcor_array`` is 1 instead of its
default of 16. The following table gives each entry and what a reduced entry
leaves out.

=====================  ============================================================
Entry                  Content
=====================  ============================================================
fault, sched, q, regs  the whole unit, default build
frac, seg              the whole unit, default build, ``saw_seg`` with its 32 macros
cap, stat              the whole unit, default build
ctx@small              the whole unit, small build (4 contexts)
xcor_seq, xcor_win     sequencer and window rows of ``saw_xcor``, without the MAC
                       array
xcor_array@lag1        MAC array of ``saw_xcor`` with lag 0 of the 16 lags of a
                       group, all 8 lanes and both accumulator banks
norm_finish,           finishing stage (divider, root, verdicts) and peak search of
norm_peak @small       ``saw_norm``, without the energy and side-lobe stages
tc_repl, tc_mshr       replacement state and miss registers of ``saw_tc``, without
                       the lookup, the tag arrays and the 8 data macros
tc_lookup              lookup pipeline of ``saw_tc`` with its replacement state,
                       the 8 tag arrays and the 8 data macros, without the input
                       buffer, the issue stage, the order queues, the miss
                       registers with the fill master and the maintenance
=====================  ============================================================

``xcor_array@lag1`` holds 8 of the 128 complex multipliers, with the adder tree
and the two accumulators of lag 0. The other 15 lags, their products, adder
trees and accumulators, and the window taps that only they read are not
built. Their inputs are left unconnected and their correlations in the group
token are tied to zero. Every stage of the array is therefore laid out once,
but the fan-out of each reference lane to 16 lags and of the stage controls
and the bank select to 16 accumulators is not, so the slack of those nets in
the full array is expected to be lower than in the entry.

``tc_lookup`` places its 8 data macros as ``seg`` places its 32, because both
take the same ``syn/config.mk``. The macro halo is 2 um (``MACRO_PLACE_HALO``)
and the power grid is the platform default, whose macro grid joins the M4
power pins of ``fakeram7_256x256`` to the M5 straps with a 2 um halo.

The layouts that pass are listed in the following table. Each was run with
``make pnr-<entry>`` on an eight-core machine and read with
``make pnr-summary`` with ``PNR_LIST`` set to these entries. Slack is the
worst slack after routing in picoseconds, at the slow (WC) and the fast (BC)
corner, and cells count every placed cell except fill. Every row is of the
current RTL at the period of section 2. The rows of ``sched``, ``q`` and
``ctx@small`` were run with four threads at a machine load of about 20, and
the others with six (``SYN_CORES=6``).

================  ======  ==========  =====  ========  =======  ========  =======  ===  ========  ========
Entry             Cells   Area (um2)  Util   Setup WC  Hold WC  Setup BC  Hold BC  DRC  Unrouted  Time
================  ======  ==========  =====  ========  =======  ========  =======  ===  ========  ========
fault@default     600     67          49 %   1,375     28       1,504     19       0    0         3 min
sched@default     15,926  1,705       43 %   426       54       1,107     27       0    0         42 min
regs@default      22,296  2,760       34 %   1,015     32       1,476     17       0    0         26 min
q@default         21,042  2,840       44 %   847       8        1,445     8        0    0         42 min
ctx@small         44,393  6,022       31 %   244       14       1,217     12       0    0         183 min
tc_mshr@default   15,002  2,008       42 %   611       63       1,115     32       0    0         17 min
xcor_seq@default  2,214   291         48 %   974       32       1,325     20       0    0         5 min
frac@default      26,611  3,897       41 %   674       29       1,180     17       0    0         34 min
xcor_win@default  30,065  4,303       41 %   518       37       1,063     18       0    0         35 min
xcor_array@lag1   43,049  5,127       41 %   1,213     47       1,789     22       0    0         31 min
================  ======  ==========  =====  ========  =======  ========  =======  ===  ========  ========

The entries below have no finished layout, so their routing, hold slack and
DRC are not known. No layout that holds RAM macros has finished, so the pin
connections of the macro power grid, the halos and the routing around the
macros have not been checked.

==================  =======================================================
Entry               State
==================  =======================================================
seg@default         the 32 macros placed with their halos and the power
                    grid inserted over each, global routing not finished
                    after about two hours
cap@default         not run
stat@default        stopped in global placement
norm_finish@small   not run
norm_peak@small     56,678 cells, stopped in detailed routing
tc_repl@default     77,172 cells, stopped in clock tree synthesis
tc_lookup@default   synthesis not finished (ABC with the area script)
==================  =======================================================

The routing of ``saw_seg``, ``saw_cap`` and ``saw_stat``, each near 60,000
cells, is expected to take two hours or more.

7. Gate-Level Simulation
========================

The synthesized netlists of ``saw_fault``, ``saw_sched`` and ``saw_q`` are
simulated under their own unit testbenches with the platform's RVT
standard-cell models, at zero delay. ``make gate`` synthesizes a unit again
when its netlist is missing or older than its sources, and then runs each
unit in five steps (``make gate-<name>`` runs one). ``saw_regs`` and
``saw_stat`` are run the same way by their own targets only, for the reasons
given after the results.

#. The unit testbench runs in Verilator on the RTL and must pass. A trace
   module bound to the unit writes the value of every port at every rising
   edge, and a state trace bound to the testbench writes a hash of every
   register that the testbench and its checkers read inside the unit.
#. The same testbench runs in Verilator on the netlist, which sits in a shell
   with the unit's own module name and port list, and must pass as well. The
   checkers that the testbench binds to the unit (the wait-bound checker of
   ``saw_sched``) are bound to the shell and run on the netlist too, and
   other modules that the testbench instantiates (``saw_fault`` beside
   ``saw_regs``, ``saw_ctx_intake`` in the bench of ``saw_q``) run as RTL.
#. The two port traces must be equal in every cycle and every port bit. Both
   runs start every flop from zero, because random start values are drawn
   from the generator of the testbench and would change its stimulus.
#. The two state traces must be equal in every cycle.
#. Icarus drives the netlist with the inputs of the RTL trace
   (``dv/gate/tb_gate.sv``), with every flop and input unknown at the start.
   From the first cycle with reset released after a reset edge, every output
   must be known and equal to the output of the RTL in the same cycle.

The trace modules and the shell are generated into the build folder by
``dv/gate/gate_shell.py`` at each run, from the port list of the unit's RTL,
so they follow every change of the ports. The shell packs unpacked ports as
synthesis does, with element 0 at the top, and rebuilds from the netlist's
flops every register that the unit testbench or a checker bound to the unit
reads inside the unit. These are the site states of ``saw_fault`` and 16
registers of ``saw_sched``, among them its registered pick, its turn, the
deficit and pending work of each site and the wait and occupancy counts of
each context. A register is found by the instance names of its flops, which
Yosys derives from the register name, because the netlist renames or drops
many of the wires that carry it. A register that drives an output port
without logic has flops named after the port (``pick_ctx_r``, whose flops
are those of ``o_pick_ctx``) and is found through the plain assignments of
the RTL. Yosys keeps an unpacked array either as one vector with element 0
at the top, with one index per flop, or as a memory of wide words with
element 0 at the bottom of word 0, with a word and a bit index per flop
(``wait_r`` of ``saw_sched`` is two words of eight counts). The script
fails when the ports of the netlist differ from those of the RTL, when a
port line cannot be read, or when a register read by the testbench has no
flops or lacks some of them, as a bit that synthesis folded to a constant
would. A register rebuilt in the wrong order, width or polarity fails the
comparison of the state traces. A copy of the ``saw_sched`` shell whose
``wait_r`` took the vector order was run to check this, and its state
trace differed from that of the RTL from cycle 3,186,853, where the
reversed order first changed the value, while its testbench had not failed
when the run was stopped at about cycle 3,890,000.

The benches use unpacked structures, which Icarus does not compile, so they
run in Verilator, which has no unknown values. The unknown-value check is
therefore made by the replay. The unit benches and the synthesized netlists
must use the parameters of the default build, which the target checks
against the file lists.

Both benches of a unit are built with ``SAW_GATE``, which leaves out what a
netlist cannot serve, so that the two runs drive the same inputs. The bench
of ``saw_sched`` then skips its check of the assertion count
``wait_work_r``, which a netlist does not keep. The bench of ``saw_regs``
skips the two steps that force the low half of the cycle counter
(``cycle_lo_r``) to 16 below its carry, because a force on the rebuilt
register cannot load the flops of a netlist. The carry of ``o_cycle`` into
bit 32 is therefore not checked at gate level. Both parts run in the unit
tests on the RTL.

The replay covers every cycle of the RTL run, the resets in mid-run
included (``GATE_CYCLES`` can cut it short). The target fails on a missing
netlist, cell model or tool, a failing bench, a difference between the
traces, an unknown or differing output in the replay, or a replay with no
cycle after reset. The results are given in the
following table.

=========  ======  =====  =========  ==========  =========  ======  =======  ======
Unit       Cells   Flops  Registers  Checks      Cycles     Traces  Unknown  Result
=========  ======  =====  =========  ==========  =========  ======  =======  ======
saw_fault  414     72     1          1,884,896   63,747     equal   0        pass
saw_sched  14,241  820    16         51,163      4,924,611  equal   not run  open
saw_q      18,549  3,178  0          3,080,704   143,888    equal   0        pass
saw_regs   17,838  2,618  0          798,969     207,987    equal   69,076   fail
=========  ======  =====  =========  ==========  =========  ======  =======  ======

Registers are the registers inside the unit that the testbench and its bound
checkers read, which the shell rebuilds and the state traces compare. Checks
are the passing checks of the unit testbench, the same on the RTL and on the
netlist, and cycles the length of each trace. Traces are the port and state
traces, and unknown is the number of cycles after reset in which the replay
saw an unknown output. No replay found a known output that differs from the
RTL. The rows of ``saw_fault``, ``saw_q`` and ``saw_regs`` were measured
with ``make gate-<name>`` from an empty build folder on the current RTL and
scripts, and the cells and flops are those of the netlists that they
simulated. On an 8-core machine that ran about 20 other jobs at the same
time, these runs took 26 minutes for ``saw_fault``, 65 minutes for
``saw_q`` and 53 minutes for ``saw_regs``, synthesis included. Of the run of
``saw_regs``, the Verilator build of the netlist bench took 22 minutes, the
netlist bench 9 minutes and the replay 20 minutes. The row of ``saw_sched`` was
measured with ``make gate-sched`` on the current RTL and scripts, with the
wait-bound checker bound to the netlist. Its benches passed and its port and
state traces were equal, but its replay was not run to the end, so its
unknown outputs on the current RTL are not known. The replay of an earlier
RTL (13,113 cells, 50,256 checks over 4,824,703 cycles) took about 25
minutes and found no unknown output after reset. The four steps took 59
minutes under the same load, synthesis included, of which the netlist bench
took 29.

``saw_regs`` fails the replay, so it is left out of ``make gate`` and runs
with ``make gate-regs``. Its benches pass on the RTL and on the netlist, and
the traces are equal, but the netlist leaves outputs unknown after reset
because their registers have no reset. The swap strobe payload
(``swap_ctx_r`` and ``swap_old_r``, at ``o_swap_ctx`` and
``o_swap_old_base``) is written only with a swap and stays unknown from
cycle 4 to cycle 69,079 of the replay, where the first template swap loads
it. The response registers (``bresp_r``, ``rresp_r`` and ``rdata_r``) stay
unknown up to cycle 7, and the read address ``ar_addr_r`` behind
``o_stat_rd_ctx`` and ``o_stat_rd_word`` up to cycle 5. Each of these
outputs is qualified by a valid that is reset, so no known output of the
netlist differs from the RTL, but the check covers every output and these
registers are not cleared in reset. ``saw_stat`` (68,363 cells, 8,624
flops) has a target of its own as well (``make gate-stat``). Its benches
passed on the RTL and on the netlist with 437,879 checks, and its port
traces were equal over 207,769 cycles, but its replay was not run, so its
unknown outputs are not known. ``saw_frac`` and ``saw_cap`` have
no gate-level target.

``saw_sched`` left ``o_offer_ctx`` and ``o_disp`` unknown in the first four
cycles after reset on an earlier RTL, because the offer register had no
reset. It is now cleared in reset.

``saw_q`` left its ring pointers (``o_dq_cons`` and ``o_cq_prod``), its read
address channel and ``o_site_quiet`` unknown after reset on an earlier RTL,
in every cycle of the replay. Its ring indices (``cons_r`` of the descriptor
fetch, ``prod_r`` and ``wr_idx_r`` of the completion writes) are unpacked
arrays, which the Yosys front end reads as memories, and each was written
only under conditions. Every conditional write, the reset included, became a
write port, so after the memory was mapped to flops the reset sat under the
write enable, and the flop was mapped with its enable ahead of its reset.
ASAP7 has no flop with a synchronous reset, so ABC then merged reset, enable
and increment into one multiplexer on the flop's own output. For bit 0 of
``u_fetch.cons_r[0]`` the next state became NOT ((NOT Q AND NOT A) OR (Q AND
B)), with A at 0 and B at 1 in reset, which is NOT (Q OR NOT Q). That is 0
for either value of a real flop but stays unknown in simulation while Q is
unknown, so the reset never cleared the start value.

The indices are now computed as ``_nxt`` values and written in every cycle,
with the reset outside, as ``alloc_r`` and ``credit_r`` always were.
Synthesis then keeps the reset ahead of the enable, and the reset term
reaches the last gate before the flop (for the same bit, a NOR of the reset
term with the incremented value). The fix is made in the RTL rather than in
the synthesis options, because the same flow builds the layout and the
simulated netlist must be the one that is laid out. The replay then still
found unknown outputs in 19,532 cycles, all on registers without a reset:
the address and data of both AXI channels, the descriptor buffers and the
site and code of the error report. The check covers every output, not only
the control outputs, so these registers are now cleared in reset as well,
which adds about 1,600 cells to the unit (section 4). The unit testbench and
the top-level tests ``isolation``, ``ring_full``, ``site_cpl_error``,
``site_desc_error``, ``reset`` and ``site_reset`` of the default build were
run again on the changed RTL and pass. The other units are not simulated at
gate level, so a reset that reaches a conditionally written unpacked array
elsewhere has not been looked for in their netlists.

8. Not Run
==========

The following were not run for this document.

* ``make synth`` was not run as one command. Each unit was run with
  ``make synth-unit-<name>`` or ``make synth-flow-<name>``, one at a time,
  and the totals of section 4 were added up from rows of runs made at
  different times.
* Only the layouts of the first table of section 6 finished. Its second
  table gives the state of the others.
* The small, mid and large builds were not synthesized.
* The chains of section 5.2 were timed across the units before placement
  only, and the reset chain was not timed.
* Only ``saw_fault``, ``saw_sched``, ``saw_q`` and ``saw_regs`` were
  simulated at gate level, with zero delays, and the replay of ``saw_stat`` was
  not run. No top-level test has run on a netlist. A netlist
  with macros will need the platform's Verilog model of ``fakeram7_256x256``,
  whose read data turns unknown in a cycle without enable, while the model
  behind ``saw_ram_sp`` holds it until the next read.
