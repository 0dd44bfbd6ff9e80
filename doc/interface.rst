=======================================
Sawyer-UWB Interface Specification
=======================================

1. Function
===========

Sawyer-UWB measures the transmit modulation accuracy of ultra-wideband ranging
transmitters on a multi-site production tester. Every pulse captured on one of
its ports is correlated against a reference pulse loaded by software, over 64
integer lags and NUM_PHASES fractional phases. The normalized correlation peak,
its lag and phase, the worst side lobe and a pass/fail verdict are written to a
completion ring in host memory.

One correlator is shared by all sites. A site owns exactly one capture port,
so the number of sites equals NUM_PORTS. Each site is guaranteed a share of
correlator cycles, its real-time jobs complete within a bounded number of
cycles, and its faults stay inside the site.

The block runs in one clock domain at 360 MHz. The data flow is shown below.

.. code-block:: text

   AXIS port s --> saw_cap[s] --rows--> saw_seg (256 KiB window buffer)
                       | commit              | window rows
                       v                     v
   AXI4 (rings) <-> saw_q <--> saw_ctx <--> saw_sched --> saw_xcor <-- saw_frac <-- saw_tc <-> AXI4 (templates)
                                  ^                           |
                                  +-------- results ------ saw_norm
   AXI4-Lite --> saw_regs (global window and one window per site)

2. Build Parameters
===================

The build parameters are listed in the following table. They are set per build
by the macros ``SAW_NUM_PORTS``, ``SAW_NUM_CTX``, ``SAW_WIN_LEN`` and
``SAW_NUM_PHASES``.

===============  =======  ===============================  ===================================
Parameter        Default  Legal range                      Notes
===============  =======  ===============================  ===================================
NUM_PORTS        4        1 to 8                           equals the number of sites
NUM_CTX          16       4 to 32                          NUM_CTX / NUM_PORTS a power of two
WIN_LEN (W)      64       32 to 128 in steps of 16         samples per window
NUM_PHASES (P)   16       4, 8 or 16                       fractional phases of the reference
===============  =======  ===============================  ===================================

The derived values of the following table are used throughout this document.

================  =============================  =================================
Name              Value                          Default build
================  =============================  =================================
CTX_PER_SITE      NUM_CTX / NUM_PORTS            4
Q (quantum)       2,048 cycles                   2,048
W_EXH             4 x P x W / 8                  512
T_CF              16 cycles                      16
W_CF              4 x W / 8 + T_CF + P x W / 8    176
TMPL_BYTES        4 x P x W                      4,096
D (drain)         at most 64 cycles              see section 10.1
================  =============================  =================================

Site s owns contexts s x CTX_PER_SITE to (s + 1) x CTX_PER_SITE - 1. Software
names a context by its site-local index c, from 0 to CTX_PER_SITE - 1.

3. Ports
========

All ports are synchronous to ``i_clk``. Inputs are sampled and outputs are
driven at its rising edge. Every output is driven from a flop, and every ready
and valid output is also forced low while ``i_rst_n`` is low. The ports are
listed in the following table.

=====================  ======  ==========================  ==========================================
Port                   Dir     Width                       Function
=====================  ======  ==========================  ==========================================
i_clk                  in      1                           clock, 360 MHz
i_rst_n                in      1                           synchronous reset, active low
i_cap_tvalid           in      NUM_PORTS                   capture stream valid, one bit per port
o_cap_tready           out     NUM_PORTS                   capture stream ready
i_cap_tdata            in      NUM_PORTS x 192             eight complex samples per beat
i_axil_awvalid         in      1                           AXI4-Lite write address
o_axil_awready         out     1
i_axil_awaddr          in      16
i_axil_wvalid          in      1                           AXI4-Lite write data
o_axil_wready          out     1
i_axil_wdata           in      32
i_axil_wstrb           in      4
o_axil_bvalid          out     1                           AXI4-Lite write response
i_axil_bready          in      1
o_axil_bresp           out     2
i_axil_arvalid         in      1                           AXI4-Lite read address
o_axil_arready         out     1
i_axil_araddr          in      16
o_axil_rvalid          out     1                           AXI4-Lite read data
i_axil_rready          in      1
o_axil_rdata           out     32
o_axil_rresp           out     2
o_mq_aw*               out     id 4, addr 40, len 8,       ring master write address (awid, awaddr,
                               size 3, burst 2             awlen, awsize, awburst, awvalid)
i_mq_awready           in      1
o_mq_w*                out     data 128, strb 16, last 1   ring master write data
i_mq_wready            in      1
i_mq_b*                in      id 4, resp 2                ring master write response (bid, bresp,
                                                           bvalid)
o_mq_bready            out     1
o_mq_ar*               out     id 4, addr 40, len 8,       ring master read address
                               size 3, burst 2
i_mq_arready           in      1
i_mq_r*                in      id 4, data 128, resp 2,     ring master read data (rid, rdata, rresp,
                               last 1                      rlast, rvalid)
o_mq_rready            out     1
o_mt_ar*               out     id 2, addr 40, len 8,       template master read address
                               size 3, burst 2
i_mt_arready           in      1
i_mt_r*                in      id 2, data 128, resp 2,     template master read data
                               last 1
o_mt_rready            out     1
o_irq                  out     NUM_PORTS                   level interrupt, one per site
=====================  ======  ==========================  ==========================================

The AXI4 masters issue INCR bursts of 16-byte beats only, and the signals
AxCACHE, AxPROT, AxLOCK, AxQOS and AxREGION are not provided. The integrator
ties them to their defaults at the interconnect. Read data may return out of
order across IDs and interleaved. The template master uses one ID per miss
status register. The ring master uses the site index as its ID.

While ``i_rst_n`` is low no port accepts a transfer: every ready and every
valid output is low. The first transfer after reset is served normally,
including one presented in the first cycle after ``i_rst_n`` rises.

4. Data Formats
===============

4.1 Capture Samples
-------------------

A sample is a 12-bit two's complement I and Q pair. Beat lane i (bits 24i + 23
to 24i of ``i_cap_tdata``) carries I in its low 12 bits and Q in its high 12
bits, and lane 0 is the earliest sample. Each port accepts one beat per cycle
while CAP_CTRL.ENABLE and SITE_CTRL.ENABLE of its site are both set and the
site is out of reset and abort, and never applies backpressure then. The
sample index n counts the samples accepted on the port since the end of the
global reset, so a beat accepted as the k-th transfer holds samples 8k to
8k + 7. A cycle without a transfer does not advance the index. Samples with a
negative index are zero.

4.2 Pulse Detection and Windows
-------------------------------

The detector forms E8[n] = sum of I^2 + Q^2 over samples n - 7 to n. A trigger
fires at sample n when E8[n] is at least CAP_THRESHOLD and no trigger fired at
samples n - H + 1 to n - 1, where H = max(CAP_HOLDOFF, W). The timestamp of the
pulse is n. Its window holds samples n - PRE to n - PRE + W - 1, where
PRE = min(CAP_PRE, W - 1). H is taken when the earlier trigger fires. A change
of CAP_THRESHOLD, CAP_HOLDOFF or CAP_PRE while the port is enabled applies from
a sample that is not specified. Triggers are counted whether or not the window
is stored.

At the trigger the port requests a segment of the window buffer. A refused
request drops the window and counts it in CAP_DROP_NOSEG. A window whose rows
cannot be written before the port's staging buffer overflows is dropped and
counted in CAP_DROP_DRAIN. A stored window is committed once its header is
written, counted in CAP_COMMITTED, and given the next value of the port's
sequence number, which counts committed windows from 0 after reset. A header
that is written while its site is in reset or abort commits nothing, because
the window buffer frees the segment with the site's others. It is not counted,
and its sequence number is given to the next committed window.

The window buffer writes one row or one header per cycle for all ports
together, so a window takes W/8 + 1 writes. The rows that the correlator loads
at the start of a pulse take their cycles first. No window is dropped with
CAP_DROP_DRAIN while the windows of all ports together need at most four fifths
of the write cycles, that is while each of the P ports in use starts its
windows at least 5 x P x (W/8 + 1) / 4 cycles apart. Denser windows can be
dropped.

The capture counters wrap at 2^32. TREADY of a port rises one cycle after the
later of CAP_CTRL.ENABLE and SITE_CTRL.ENABLE of its site reads 1, and falls
one cycle after either reads 0. CAP_CTRL resets to 0, so after a global reset a port accepts
nothing until software enables it, and a beat presented meanwhile is held by
the source and becomes sample 0. A site reset clears the
counters and the sequence number of the site's port, cancels its windows in
flight and leaves the sample index running. TREADY is low from the first cycle
of a site reset or site-error abort, in which IN_RESET first reads 1. A site
reset returns CAP_CTRL to 0 and a site-error abort clears SITE_CTRL.ENABLE, so
TREADY rises again only after software enables the port, or restarts the site
with ENABLE, as above.

The window buffer holds 256 segments of 1 KiB. Allocation for site s succeeds
only when s holds fewer than QUOTA_s segments and either holds fewer than
RESERVE_s or the number of free segments exceeds the sum over the other sites
t of max(0, RESERVE_t - USED_t).

4.3 Templates
-------------

A template is P phases of W reference samples, stored phase-major in host
memory, so phase p starts at byte offset 4pW from TMPL_BASE. A reference sample
is a 32-bit little-endian word with I in bits 15:0 and Q in bits 31:16, each a
12-bit two's complement value sign-extended to 16 bits. The hardware uses bits
11:0 and 27:16. A template is 64-byte aligned and TMPL_BYTES long. Software
must resample phase p as the reference pulse delayed by p/P samples.

4.4 Descriptors
---------------

A descriptor is 32 bytes, eight 32-bit little-endian words w0 to w7. Its fields
are listed in the following table. Every bit not listed is reserved and must
be zero.

======  ======  ==========  ====================================================
Word    Bits    Field       Meaning
======  ======  ==========  ====================================================
w0      4:0     CTX         site-local context index
w0      8       RT          run as a real-time job
w0      9       PULSE_REC   write a pulse record for each pulse
w1      15:0    PULSES      pulse count N, 1 to 65,535
w2      15:0    WATCHDOG    limit in units of 1,024 cycles, 0 disables
w3      31:0    TAG         opaque, copied to every record of the job
======  ======  ==========  ====================================================

A descriptor with CTX at or above CTX_PER_SITE, PULSES of zero or a nonzero
reserved bit completes at once with a job record of status BAD_DESCRIPTOR. It
occupies no context.

4.5 Completion Records
----------------------

A completion record is 32 bytes, eight 32-bit words. Bit 31 of w7 is the ring
phase bit, which is 1 on the first pass through the ring after a global or
site reset and flips each time CQ_PROD wraps to 0. A site restarted after a
site error keeps the phase of its CQ_PROD. Every bit not listed is zero. The pulse
record is given in the following table.

======  ======  ============  ====================================================
Word    Bits    Field         Meaning
======  ======  ============  ====================================================
w0      7:0     TYPE          0x01
w0      12:8    CTX           site-local context
w0      23:16   GEN           template generation used by the pulse
w0      24      VALID         the result is valid (section 5.4)
w0      25      EDGE          the peak lies at lag -32 or +31
w0      26      PASS          verdict
w0      27      MODE          1 for coarse-then-fine
w1      31:0    TAG           job tag
w2      31:0    TS_LO         timestamp bits 31:0
w3      31:0    TS_HI         timestamp bits 63:32
w4      15:0    RHO           rho of the peak, unsigned Q1.15
w4      31:16   RHO_SIDE      rho of the side lobe, unsigned Q1.15
w5      30:0    RHO2          rho squared of the peak, 1.0 is 2^30
w6      7:0     LAG           peak lag, two's complement
w6      11:8    PHASE         peak phase
w6      31:16   INDEX         pulse index within the job, from 0
w7      30:0    SEQ           window sequence number, bits 30:0
w7      31      PHASE_BIT     ring phase
======  ======  ============  ====================================================

The job record is given in the following table.

======  ======  ==============  ====================================================
Word    Bits    Field           Meaning
======  ======  ==============  ====================================================
w0      7:0     TYPE            0x02
w0      12:8    CTX             site-local context (the descriptor's CTX field)
w0      23:16   STATUS          0 OK, 1 BAD_DESCRIPTOR, 2 TIMEOUT, 3 POISONED
w0      24      RT_OVERRUN      requested real-time but ran, or finished, as background
w0      25      WINDOW_SKIPPED  a window was not claimed because the context FIFO was full
w0      26      RT              admitted as real-time
w1      31:0    TAG             job tag
w2      15:0    DONE            pulses with a result
w2      31:16   PASSED          pulses that passed
w3      15:0    FAILED          valid pulses that failed
w3      31:16   INVALID         invalid pulses
w4      31:0    READY_CYCLE     CYCLE bits 31:0 when the job became ready
w5      31:0    DONE_CYCLE      CYCLE bits 31:0 when the record was offered to the ring
w6      15:0    OVERRUNS        windows skipped while the job was claiming
w7      31      PHASE_BIT       ring phase
======  ======  ==============  ====================================================

A job becomes ready in the first cycle in which it has been accepted, its
first window has been committed and its context is warm (section 9.5). For a
real-time job, warm means that the touch issued at its acceptance has been
answered. For a job that never became ready, READY_CYCLE is its acceptance
cycle. A BAD_DESCRIPTOR record carries zero counts.

5. Measurement
==============

5.1 Correlation
---------------

The window is x[k] for k = 0 to W - 1, and x[k] is zero outside that range.
Phase p of the reference is r_p[m] for m = 0 to W - 1. For each lag l from -32
to +31 and each phase p the correlator forms

   C(l, p) = sum over m of x[m + l] x conj(r_p[m]).

C is exact in 32-bit signed real and imaginary parts. The energies are
Ex = sum of \|x[k]\|^2 over the window and Er_p = sum of \|r_p[m]\|^2, each exact
in 31 bits. The power P(l, p) = \|C(l, p)\|^2 is exact in 63 bits.

5.2 Evaluation Order
--------------------

The lags are evaluated in lag groups of 16, each starting at a multiple of 8
from -32. In exhaustive mode every phase is evaluated at the four groups
starting at -32, -16, 0 and 16, phase outer and group inner, which takes W_EXH
correlator cycles.

In coarse-then-fine mode the coarse pass evaluates phase 0 at the four groups.
Its coarse peak l_c is the lag with the largest P(l, 0), ties to the lower lag.
The fine pass then evaluates all P phases, in order, at the one group starting
at

   l_f = -32 + 8 x clamp(floor((l_c + 28) / 8), 0, 6).

The fine group always contains l_c. From the last coarse MAC cycle to the first
fine MAC cycle at most T_CF cycles pass, so a coarse-then-fine pulse takes at
most W_CF correlator cycles.

5.3 Peak and Side Lobe
----------------------

The peak is the evaluated (l, p) with the largest P(l, p) / Er_p. Phases with
Er_p of zero are skipped. All comparisons are exact: within a phase the best
lag is found by comparing P, and phases are compared by cross-multiplication
(P_a x Er_b against P_b x Er_a). Ties go to the lower phase, then to the lower
lag. In coarse-then-fine mode the evaluated set holds both passes.

The side lobe of a phase is the largest P of that phase at evaluated lags l
with \|l - l_best\| greater than SPAN, where l_best is the best lag of that phase,
and it is zero when no such lag exists. In exhaustive mode the side lobe of the
pulse is the side lobe of the peak phase. In coarse-then-fine mode it is the
larger of the peak phase's side lobe within the fine group and the side lobe of
phase 0 over the 64 coarse lags measured against the peak lag, compared by
cross-multiplication with their own Er. The side lobe carries the Er of the
phase it was measured at (Er_side). Ties go to the peak phase.

5.4 Results and Verdict
-----------------------

A result is invalid when Ex is zero or every evaluated Er_p is zero. An invalid
result reports zero in LAG, PHASE, RHO, RHO_SIDE and RHO2, clears EDGE and PASS,
and never reaches the divider. For a valid result

   RHO2     = floor(P_peak x 2^30 / (Ex x Er_peak))
   RHO      = floor(sqrt(RHO2))
   RHO_SIDE = floor(sqrt(floor(P_side x 2^30 / (Ex x Er_side))))

so RHO and RHO_SIDE are unsigned Q1.15 values (1.0 is 0x8000), and RHO_SIDE is
zero when P_side is zero. Every value is exact, so a model computes it with
integers. EDGE is set when the peak lag is -32 or +31, and no interpolation is
done. PASS is set when the result is valid, EDGE is clear, RHO is at least
MAIN_MIN and RHO_SIDE is at most SIDE_MAX.

The mode, SPAN, MAIN_MIN and SIDE_MAX of a job are latched when the job is
accepted.

6. Registers
============

6.1 Access
----------

The registers are 32 bits wide on an AXI4-Lite slave with a 16-bit address.
The global window is at 0x0000 and site s has its own 4 KiB window at
0x1000 x (s + 1). A site window decodes only the state of its own site. An
address that is not a multiple of 4 names no register. An address with no
register, a site window above NUM_PORTS, and a write with
WSTRB other than 0xF are answered with SLVERR and change nothing. An access to a
site window while that site is in reset is answered with SLVERR, except an
access to SITE_CTRL. Read-only registers ignore writes and answer OKAY. A read and a
write accepted in the same cycle are ordered write first.

6.2 Global Window
-----------------

The global registers are listed in the following table. Site-indexed registers
exist for s from 0 to NUM_PORTS - 1.

=============  ==========  ======  ===================  ======================================
Offset         Name        Access  Reset                Fields
=============  ==========  ======  ===================  ======================================
0x000          ID          RO      0x5357_0100          block identification
0x004          BUILD       RO      build                [3:0] NUM_PORTS, [9:4] NUM_CTX,
                                                        [17:10] WIN_LEN, [22:18] NUM_PHASES
0x008          CTRL        RW      0                    [0] ENABLE, the scheduler dispatches
                                                        only while set
0x00C          FAULT       RO      0                    [s] site s has a nonzero ERR_CAUSE
0x010          CYCLE_LO    RO      0                    cycle counter bits 31:0, a read latches
                                                        bits 63:32
0x014          CYCLE_HI    RO      0                    latched cycle counter bits 63:32
0x018          SEG_FREE    RO      256                  [8:0] free segments
0x100 + 4s     WEIGHT_s    RW      min(255, 256 / NP)   [7:0] share weight, 0 acts as 1
0x140 + 4s     RESERVE_s   RW      256 / (4 x NP)       [8:0] reserved segments
0x180 + 4s     QUOTA_s     RW      256 / NP             [8:0] segment quota
0x1C0 + 4s     SEG_USED_s  RO      0                    [8:0] segments held by site s
=============  ==========  ======  ===================  ======================================

NP stands for NUM_PORTS. CYCLE counts clock cycles from the end of the global
reset.

6.3 Site Window
---------------

The registers of site s are listed in the following table, at offsets within
the site window. Context registers exist for c from 0 to CTX_PER_SITE - 1.

================  ==============  ======  ==========  ===========================================
Offset            Name            Access  Reset       Fields
================  ==============  ======  ==========  ===========================================
0x000             SITE_CTRL       RW      0           [0] ENABLE, [1] RESET (write 1 to start a
                                                      site reset, reads 1 until it completes)
0x004             SITE_STATUS     RO      0           [0] IN_RESET, [1] HALTED, [2] ERROR
0x008             IRQ_STATUS      W1C     0           [0] CPL, [1] ERR
0x00C             IRQ_ENABLE      RW      0           [1:0] enables of IRQ_STATUS
0x010             ERR_CAUSE       W1C     0           [0] DESC_FETCH, [1] CPL_WRITE, [2] TIMEOUT,
                                                      [3] POISON, [4] BAD_DESC
0x020             DQ_BASE_LO      RW      0           [31:5] descriptor ring base bits 31:5
0x024             DQ_BASE_HI      RW      0           [7:0] base bits 39:32
0x028             DQ_SIZE         RW      0           [15:0] entries
0x02C             DQ_PROD         RW      0           [15:0] producer index, written by software
0x030             DQ_CONS         RO      0           [15:0] consumer index
0x040             CQ_BASE_LO      RW      0           [31:5] completion ring base bits 31:5
0x044             CQ_BASE_HI      RW      0           [7:0] base bits 39:32
0x048             CQ_SIZE         RW      0           [15:0] entries, fixed once ENABLE is set
0x04C             CQ_PROD         RO      0           [15:0] producer index
0x050             CQ_CONS         RW      0           [15:0] consumer index, written by software
                                                      from CQ_CONS up to CQ_PROD
0x080             CAP_CTRL        RW      0           [0] ENABLE capture on the site's port
0x084             CAP_THRESHOLD   RW      0x7FF_FFFF  [26:0] trigger threshold on E8
0x088             CAP_HOLDOFF     RW      W           [15:0] trigger holdoff in samples
0x08C             CAP_PRE         RW      W / 2       [6:0] pre-trigger samples
0x090             CAP_TRIGGERS    RO      0           triggers seen
0x094             CAP_DROP_NOSEG  RO      0           windows dropped for want of a segment
0x098             CAP_DROP_DRAIN  RO      0           windows dropped for want of write cycles
0x09C             CAP_COMMITTED   RO      0           windows committed
0x100 + 0x20c     TMPL_BASE_LO    RW      0           [31:6] template base bits 31:6
0x104 + 0x20c     TMPL_BASE_HI    RW      0           [7:0] template base bits 39:32
0x108 + 0x20c     CTX_CFG         RW      0           [0] MODE (1 coarse-then-fine), [12:8] SPAN
0x10C + 0x20c     MAIN_MIN        RW      0           [15:0] Q1.15 minimum rho of the peak
0x110 + 0x20c     SIDE_MAX        RW      0x8000      [15:0] Q1.15 maximum rho of the side lobe
0x114 + 0x20c     CTX_STATUS      RO      0           [0] SWAP_PENDING, [1] JOB_ACTIVE,
                                                      [2] JOB_PENDING, [15:8] GEN
0x118 + 0x20c     CTX_OVERRUN     RO      0           [15:0] windows skipped by the context
0x800 + 0x40c     STAT_PULSES     RO      0           pulses measured by the context
0x804 + 0x40c     STAT_PASSED     RO      0           pulses passed
0x808 + 0x40c     STAT_FAILED     RO      0           valid pulses failed
0x80C + 0x40c     STAT_INVALID    RO      0           invalid pulses
0x810 + 0x40c     STAT_EDGE       RO      0           pulses with the edge flag
0x814 + 0x40c     STAT_RHO_SUM    RO      0           sum of RHO over valid pulses, bits 31:0
0x818 + 0x40c     STAT_RHO_MIN    RO      0xFFFF      [15:0] smallest RHO of a valid pulse
0x81C + 0x40c     STAT_RHO_MAX    RO      0           [15:0] largest RHO of a valid pulse
0x820 + 0x40c     STAT_HIST_k     RO      0           k = 0 to 7, valid pulses whose peak lag
                                                      lies in -32 + 8k to -25 + 8k
================  ==============  ======  ==========  ===========================================

SITE_STATUS.ERROR is set while ERR_CAUSE is nonzero. TMPL_BASE_HI reads back
the value written to it, but the base in use changes
only with the next write of TMPL_BASE_LO, which installs both halves,
increments GEN and raises SWAP_PENDING. A write of
TMPL_BASE_LO while SWAP_PENDING is set is answered with SLVERR and changes
nothing. CQ_BASE_LO, CQ_BASE_HI and CQ_SIZE can be written only from a global
or site reset until ENABLE is first set. A later write of any of them is
answered with SLVERR and changes nothing until the next reset of the site,
even while ENABLE is clear or the site is halted. A write of CQ_CONS outside
the range given in section 7 is answered with SLVERR and changes nothing.
Software must write the new template to memory before it writes
TMPL_BASE_LO. A register of the statistics block counts across jobs and is
cleared by a site reset. It counts exactly the results that are added to the
DONE count of one of the context's jobs, including a result of a job that is
aborted afterwards. A result that its job drops, because the job was aborted
(section 11.2) or its site is in reset or in a site-error abort (section
11.3), has no pulse record and is not counted.

7. Rings and Interrupts
=======================

Each site has a descriptor ring and a completion ring in host memory, each an
array of SIZE entries of 32 bytes from its base. A ring with SIZE below 2 is
off. An index runs from 0 to SIZE - 1 and wraps to 0. A ring is empty when its
producer and consumer indices are equal and full when the producer index is one
entry behind the consumer index.

While ENABLE of the site is set, the block reads the descriptor at DQ_CONS
whenever DQ_PROD differs from DQ_CONS, and advances DQ_CONS once the read has
completed. A descriptor is read as one 32-byte INCR burst of two beats at its
entry's address. A descriptor read answered with an error does not advance
DQ_CONS, so the descriptor is read again when the site is restarted. A
descriptor read in flight when ENABLE is cleared completes, DQ_CONS advances
and its job is accepted. The block holds at most one fetched descriptor per
site and has at most one descriptor read outstanding per site. The fetched
descriptor is accepted
as soon as its context has a free job slot and at least two entries of the
completion ring are neither occupied nor reserved. The last entry is kept for
pulse records, so job reservations alone can never fill the ring, and CQ_SIZE
must be at least 3. DQ_CONS counts descriptors read, so after a site error
every descriptor behind DQ_CONS without a job record was aborted. A site's intake stalls only while the context named by its
next descriptor is full.

The block writes each completion record at CQ_PROD as one 32-byte write, and
advances CQ_PROD and sets IRQ_STATUS.CPL only after the write response of that
record has returned OKAY. Software frees entries by writing CQ_CONS. The value
written must lie within CQ_SIZE and at most as far ahead of CQ_CONS, in ring
order, as CQ_PROD, so a write that moves CQ_CONS backwards or past CQ_PROD is
refused. The ring's base and size are fixed from the first ENABLE on (section
6.3), because clearing ENABLE leaves accepted jobs and their reserved entries
behind.
Records of one site are posted in the order they were
produced. Records of one context keep pulse order, and a job record follows the
last pulse record of its job. Records of one context keep job order, so a job
record precedes every record of the context's next job. Room in the completion ring is reserved for every
record before the work that produces it starts, so a full completion ring
delays the site's own work and never the work of another site.

A stall of the ring master's write channel (``i_mq_awready`` or
``i_mq_wready`` held low) never loses a record. Records wait in the block, and
a pulse is dispatched only when room is left for every record it can produce,
so a long stall pauses dispatch for every site until writes are accepted
again. The figures of sections 8.4 and 10 hold while the write channel is not
stalled.

The interrupt of site s is the OR of the bits of IRQ_STATUS that are set in
IRQ_ENABLE. IRQ_STATUS.ERR is set together with any bit of ERR_CAUSE.

8. Scheduling
=============

8.1 Jobs and Windows
--------------------

Each context holds one active and one pending job, filled in ring order. A job
claims every window committed on its site's port after it became the claiming
job of its context, until it holds its pulse count. A context's pending job
becomes the claiming job as soon as the active job holds its full count. Each
context keeps a FIFO of 16 claimed windows. A context whose FIFO is full does
not claim the window, counts an overrun and marks the job WINDOW_SKIPPED. A
window with no claimant is freed at once.

A pulse of a job is ready when it has a claimed window, its context is warm
(section 9.5), its site has room in the completion ring for its pulse record
(if the job asks for pulse records), and the site is enabled and not in
reset. A pulse that is not ready is neither dispatched nor prefetched, and
holds no turn, no correlator slot and no real-time count. Pulses of one context run in window
order.

8.2 Sharing
-----------

Correlator cycles are shared among sites by deficit round robin. Each visit
adds 8 x WEIGHT_s cycles of credit to site s, so weights that sum to 256 make a
round of Q cycles. Every cycle a pulse of site s occupies the correlator is
charged to s, including switch, turnaround, recompute and stall cycles. The
projected deficit of a site is its deficit less the work it has dispatched and
not yet been charged for. That work grows by W_EXH or W_CF, by the mode of
the pulse, with each dispatch, shrinks by one with each cycle charged to the
site while it is above zero, and is cleared once no pulse of the site is
offered to or held by the correlator. A site runs background pulses during its
turn while its projected deficit is positive. Turns change only at pulse
boundaries, and the overshoot is carried as negative deficit.

A job aborted by its watchdog or a poisoned fill (section 11.2) never runs the
pulses that its abort drops from the correlator, so their site is charged for
them as if they had run. Once an abort has dropped a pulse, the site's work
dispatched and not yet charged is no longer cleared when no pulse of the site
is offered to or held by the correlator. It shrinks by one in every cycle in
which no pulse of the site is offered or held, and each such cycle is charged
to the site like an occupied cycle, until the work is zero. While other pulses
of the site are offered or held, it shrinks only with the cycles charged for
them. The projected deficit therefore does not rise when the dropped pulses
leave, and the site runs no further pulse on the credit they would have used.
Because the site's work not yet charged cannot be told apart by context, the
work of its other pulses is charged in the same way when they run short of it.
Pulses that the scheduler drops itself and runs again later (an abandon for a
waiting real-time job, an eviction from the next slot or a stalled pulse) do
not start the rule, and neither do the pulses that a site reset or site error
drops (section 11.3).

The turn passes to the next site that has background work ready. A visit
never leaves more than one credit. It sets the deficit of site s to exactly
8 x WEIGHT_s when the tested value is positive and adds 8 x WEIGHT_s to the
deficit otherwise. The tested value is the projected deficit when the turn
comes to s from another site t that has background work ready and a credit
8 x WEIGHT_t below W_EXH, and the deficit itself in every other case. Such a
site t needs several visits to run a pulse, so the turn can pass over it and
come back to s while a pulse of s still runs, and the projected deficit keeps
the credit that this pulse has yet to be charged. The deficit test keeps a
site that is visited again while the others are idle from banking credit
ahead of a site that becomes ready (section 8.4). The deficit of a site with
no ready pulse and no pulse in the correlator is clamped to at most zero.

The sites that the turn passes over on its way to the next site have no
background work ready. When the deficit of such a site s is negative, the
pass adds 8 x WEIGHT_s to it, up to a deficit of zero. A site whose only work
is real-time is charged for its pulses and never visited, so it is repaid in
this way, one credit each time the turn goes round, and it never gains the
positive credit that background work needs.
Within a site real-time jobs go first, then contexts are served round robin.

Over 10^6 cycles the share of a backlogged site is within 2 % of
WEIGHT_s / sum of WEIGHT, relative to that share, when the weights sum to at most 256 and every share is
at least 8/256. Outside this range the error is bounded by one credit and one
pulse per round.

8.3 Real-Time Jobs
------------------

A job is real-time when its descriptor sets RT and 32 + N x W_pulse <= Q, where
W_pulse is W_EXH or W_CF in its latched mode. With the default build that
admits up to 3 exhaustive or 11 coarse-then-fine pulses. Otherwise it runs as
background work and its job record carries RT_OVERRUN. Admission counts the
nominal work of the pulses only. The switch of each pulse, up to 16 cycles
before its first MAC cycle (section 10), is left out of the job's occupancy
below, so an admitted job whose pulses run at their nominal work reaches an
occupancy of at most N x W_pulse, however its windows are spaced.

A real-time job preempts background work at the next lag-group boundary when
its site's projected deficit (section 8.2) is above -Q. The preempted
pulse is suspended and later
resumes at the first lag group of the phase it was in (exhaustive) or at the
start of its coarse pass (coarse-then-fine), and produces the result of an
unpreempted run. A background pulse that waits in the correlator's next slot
never holds a real-time pulse back. It is withdrawn without being charged and
is dispatched again later from the same window, and the other pulses of its
context are not affected. A background pulse that has held a waiting real-time job for
32 cycles without reaching a boundary, for example because it stalls on a
fill, is abandoned instead. Its partial pulse is discarded and rerun later,
and the cycles it has run stay charged to its own site. While dispatch is
disabled (CTRL.ENABLE clear), a real-time job that has not been dispatched
holds no count towards the 32 and evicts no background pulse from the
correlator's next slot, because it cannot be dispatched in their place. A
real-time pulse dispatched before keeps its count. A running real-time job is not preempted by
another. A real-time job holds the real-time turn only while it has a ready
pulse, so while it waits for its next window another site's ready real-time
job may run, and sites with real-time work take turns round robin.

A real-time job that waits behind another site's real-time job must see its
first MAC cycle within Q cycles of becoming ready. That limit restarts whenever
a real-time job ahead of it finishes, and cycles with dispatch disabled are
not counted, so the first MAC may come later than Q cycles after ready by the
number of cycles in which CTRL.ENABLE was clear. When the limit would otherwise be
missed, the running real-time job is abandoned at once, its partial pulse is
discarded and rerun later, and it continues as background work with RT_OVERRUN.
A real-time job that has occupied the correlator for Q cycles is demoted in the
same way, even when nothing waits. Its occupancy counts the cycles in which its
pulses occupy the correlator, stall and recompute cycles included, and never
the time spent waiting for windows. The first 16 cycles that each pulse
occupies the correlator before its first MAC cycle are its switch and are not
counted. A pulse enters the correlator after a cycle in which it was idle,
after the last MAC cycle of the pulse before it, or in place of a pulse of
another context. The switch cycles are charged to the site like every other
occupied cycle (section 8.2). A real-time job dispatches a further
pulse only while its occupancy plus the nominal work of its pulses already
dispatched and still in flight, the new pulse not included, stays below Q, so
a job that runs at nominal speed leaves at most one pulse to finish when it is
demoted. The rule applies equally to a job that
wins the turn back after waiting for a window. A job whose ready pulse this
rule forbids while none of its pulses is in flight is demoted at once, because
its occupancy cannot grow further. A job admitted as real-time with a
resident template is never abandoned or demoted when at most one other site
has real-time work.

The switch from a preemption point to the first MAC cycle of the new pulse
takes at most 16 cycles when its template is resident and its window has been
committed.

8.4 Bounds
----------

The latency of a real-time job runs from the cycle it becomes ready to the
handoff of its job record to the ring (DONE_CYCLE - READY_CYCLE). With its
template resident, later windows committed before they are needed, its site's
projected deficit above -Q, dispatch enabled throughout and k other sites
holding real-time work, it is at most

   L_RT = max(1, k) x Q + N x W_pulse + D

which for k of 0 or 1 is within the required N x W_pulse + 2,048 + 64.

A backlogged site s waits for the correlator no longer than

   T_wait(s) = sum over t != s of (V_s x 8 x WEIGHT_t + W_EXH + X_t) + B x (2Q + W_EXH) + R

where a weight of 0 counts as 1. V_s is the number of visits that site s
needs to clear a debt of just under one pulse, the smallest integer for which
V_s x 8 x WEIGHT_s is at least W_EXH, so V_s is 1 when the credit of s covers
an exhaustive pulse. Each other site runs at most one credit per visit of s
and one pulse of overshoot. X_t is W_EXH when some site other than t has a
credit 8 x WEIGHT below W_EXH, and 0 otherwise. A visit that the turn brings
to t past such a site tests the projected deficit (section 8.2), so t keeps
the credit that its running pulse has yet to be charged and can run one more
pulse during the wait. B is the number of other sites that may borrow through
real-time preemption, and R is the number of times during the wait that a
ready context became not ready while another context of its site stayed
ready (a TMPL_BASE write, a poisoned fill or a watchdog expiry). Each such
drop can cost the scheduler one cycle, because a pick already registered for
that context loads nothing in its load cycle.

When every credit is at least W_EXH, V_s is 1 and every X_t is 0, and the
bound is the sum over t != s of (8 x WEIGHT_t + W_EXH), plus the borrowing and
drop terms. In the default build (W_EXH = 512) with the reset weights of 64 it
is 3,072 cycles. With weights 232, 8, 8 and 8 it is 3,264 cycles for site 0
and 18,944 cycles for each of the others, which need eight visits for one
pulse.

The debt of a site stays within 2Q plus one pulse while its pulses run at
their nominal work. Switch, stall and recompute cycles are charged as well and
deepen the debt by their number, and so do the cycles charged after a job
abort for pulses that never ran (section 8.2). A site without background work
is repaid one credit each time the turn passes over it (section 8.2), so a
site whose only work is real-time returns to a deficit of zero between jobs
and keeps its real-time preemption.

9. Template Cache
=================

9.1 Organisation
----------------

Templates are read through a 64 KiB cache of 1,024 lines of 64 bytes in 128
sets of 8 ways. Lines are private to the context that brought them in. A line
is tagged with its line address and its owning context, a read hits only a
line of its own context, and ownership never moves. Several contexts that use
one template therefore each hold their own copy.

The set of a line depends on its context, so that the copies of one template
do not share sets. For line address A (byte address divided by 64) and
context c, the set is

   set(A, c) = A[6:0] XOR (bitrev(c) << (7 - CTX_W))

where bitrev reverses the CTX_W bits of the context number. For every context
this is a bijection of the 128 sets. In the default build, the four copies of
one 4 KiB template held by the contexts of a site take exactly two ways of
every set, and sixteen copies of one template take all eight.

Misses take one of four miss status registers and are filled by 4-beat INCR
bursts on the template master, with the register index as ARID. A line is
installed only when all four beats have returned OKAY. A fill that was on the
bus when the read that caused it was withdrawn (section 9.3) is still
installed.

9.2 Replacement
---------------

Replacement follows Selfish-LRU, from the paper "Selfish-LRU: Preemption-Aware
Caching for Predictability and Performance", section III-B. Each valid line of
a set has an age from 0 (most recent) to 7. The victim key of a way is its age
extended by a most significant bit that is set when the line's owner differs
from the requesting context, and invalid ways rank above all valid ones. The
victim is the way with the largest key, ties to the lower way index, chosen
when the line is installed. An access makes its line age 0 and ages every
younger line by one. Ownership is not changed by an access.

Because a context never hits a line of another context, every line a job
relies on is its own. A context that is never preempted therefore sees
exactly LRU hits, misses and victims, and after a preemption the extra misses
of the preempted context in a set do not exceed the number of distinct lines
the preempting context accessed in that set, hits included. Both hold for
every line, with no exception.

9.3 Misses
----------

A miss merges into a live miss status register only when that register holds
the same line for the same context. Misses of two contexts to one line take
two registers and two fills. A fill answered with SLVERR or DECERR is not
installed, the job of the requesting context is aborted with status POISONED,
the context's lines are invalidated, and the waiting reads are answered so
that no read stalls. A fill is discarded
when its context's job is poisoned, its site is reset, or a template swap
marks it to be dropped. A fill still on the bus when its context's job ends
by its watchdog is installed, because the line holds the context's valid
template and the context stays warm (section 11.2).

The correlator reads the template for the running pulse and prefetches it for
the next pulse. A prefetch holds at most two of the four miss status
registers, so the running pulse always finds a register, and reads of the
running pulse never wait behind a miss of a prefetch. While a pulse occupies
the correlator, touches (section 9.5) and prefetches together hold at most two
registers and touches at most one. With the correlator empty, touches may
take all four. When a pulse is
abandoned, its reads that have not been answered are withdrawn, and a fill
already requested for it stays on the bus and is installed.

Reads of the running pulse go first in the cache. While the running pulse
has no read waiting for a fill, its reads are looked up ahead of the installs,
replays and register fetches of other pulses. An install holds the lookup for
three cycles and starts only in a cycle in which the running pulse offers no
read, so a running pulse whose lines are resident and which reads every cycle
is never stalled by the misses of other pulses. A fill whose install waits
keeps its data in its miss status register, and purge probes take turns with
the reads of the running pulse.

9.4 Template Replacement
------------------------

Software replaces a template by writing the new template to a different buffer
and then writing TMPL_BASE. A pulse latches the template base and generation
when it is dispatched, from the base on which its context is warm, so a pulse
never mixes two templates, never runs on a base its context was not warmed
for, and reports the generation it used. Pulses dispatched before the write
finish with the old template and count as its users. The write makes the
context cold (section 9.5), so no later pulse of the context is dispatched
until the new template has been touched.

When the old base has no user left, the cache marks every miss of the
swapping context in flight for a line of the old template to be dropped,
invalidates every line of the old template held by that context, and then
clears SWAP_PENDING. Lines of the same template held by other contexts are
kept. A dropped fill is never installed, and a read still waiting for it is
issued again. A touch read waiting for a dropped fill is not issued again. The old buffer may be reused by that context once SWAP_PENDING
is clear, and by software in general once no context names it. Rewriting a
template in place is a software error, whose only effect is wrong results for
the contexts that use that template.

9.5 Warm and Cold Contexts
--------------------------

The correlator never runs a pulse whose template is known to be absent. A
context is cold after a global reset, after a reset or abort of its site,
after a poisoned fill invalidates its lines, and after a write of its
TMPL_BASE. It becomes warm when a touch of its whole template, issued for it,
has been answered in full, with every line hit, installed or answered with an
error, and the generation latched by the touch is still the context's current
one.

A touch reads the TMPL_LINES lines of the template as accesses of its
context, so it is an ordinary access sequence for replacement, and a miss
fills the context's own copy. It latches the template base and generation
when it starts and counts as a user of that base for the purge of section
9.4. A touch is issued as soon as a cold context has an active job, and at
every acceptance of a real-time job whether the context is cold or warm,
because Selfish-LRU takes an idle context's lines first. A real-time job is
ready only when its acceptance touch has been answered and its first window
has committed. A warm context whose lines are later evicted stays warm, and
its pulses may miss and stall (section 8.3).

A write of TMPL_BASE cancels the context's touch. The walk stops, the touch's
outstanding fills are marked to be dropped, its dropped reads are not issued
again, and it does not make the context warm. The purge of the old base
follows, and then a touch of the new base, if the context has an active job.
A site reset or a poisoned fill during a touch ends it in the same way and
leaves the context cold. A touch answered with SLVERR or DECERR poisons the
job (section 11.2) before any of its pulses runs.

Each site walks the touches of its contexts one context at a time, in
round-robin order of the contexts. The cache takes touch lines one line at a
time, round robin over the sites with a touch in progress, in cycles in which
no read of the correlator and no purge probe is offered. A touch line that
misses takes a miss register within the limits of section 9.3, and otherwise
waits in its site's walk until one frees. A register that becomes free to
touches goes to the sites with a line waiting in round-robin order, and a
touch line takes a register only after every read that waits for one. A touch
whose context has a purge pending waits for the purge to end before its first
line, and a touch that carries a generation other than its context's current
one ends at once without reading a line.

With the correlator busy and every line missing, the touch of one context
completes within TMPL_LINES x NUM_PORTS x (T_FILL + 8) cycles of its start.
Cycles in which the lookup takes a read of the correlator, a replay or an
install are not counted, and neither are cycles in which a read of the
running pulse holds or waits for a miss register or prefetches hold both
registers that they share with touches. T_FILL is the time from the issue of
a fill to the install of its line, and the 8 cycles take a touch from the
install that frees its register to the issue of the next touch fill. The
touches of other sites therefore slow the touch of a cold context by at most
a factor of NUM_PORTS, its round-robin share, and the touches of its own site
add the touch time of each context of the site queued before it. Touches
take no correlator cycle, and take nothing from a warm context beyond the
miss registers left to the running pulse.

T_FILL is 68 cycles against the top-level testbench's memory model. With no
added latency the model returns the first beat of a burst 4 to 40 cycles
after its address, the four beats of up to four bursts then take at most 16
cycles, and the install follows within 12 cycles, behind the installs of the
other three registers. The cache testbench (``make test-unit-tc``), whose
memory answers in 2 to 40 cycles with some fills held on purpose, prints the
mean and maximum it sees.

10. Latencies
=============

The latencies that the tests measure are listed in the following table.

=================================  ==========  ===========================================
Interval                           Limit       Notes
=================================  ==========  ===========================================
last MAC cycle to job record (D)   64          stage count in section 10.1
preemption point to first MAC      16          template resident, window committed
last coarse MAC to first fine MAC  16          T_CF
=================================  ==========  ===========================================

10.1 Drain Stage Count
----------------------

The drain D runs from a pulse's last MAC cycle to the handoff of its pulse
record and, for the last pulse of a job, its job record to the ring writer. Its
stages are counted in the following table.

====================================  ======
Step                                  Cycles
====================================  ======
MAC pipeline to group token           4
group token register                  1
powers of the last group              5
best lag of the phase                 1
side-lobe maximum                     5
side-lobe cross-compare and choice    4
Ex x Er                               2
divider, 16 radix-4 stages            16
square root                           1
side-lobe quotient                    1
verdict                               1
statistics                            2
pulse and job records to the ring     2
total                                 45
====================================  ======

11. Errors, Aborts and Resets
=============================

11.1 Global Reset
-----------------

The global reset (``i_rst_n`` low) resets all control state and every
register. No port accepts a transfer while it is asserted. RAM contents are
not cleared and are never read before they are written.

11.2 Job Abort
--------------

A job is aborted when its watchdog expires (status TIMEOUT), or when a fill it
requested, a touch fill included, returns an error (status POISONED). The
watchdog expires when the job has been active for WATCHDOG x 1,024 cycles in
which its context was warm, so the time a cold context waits for its touch
is not counted. An aborted job's pulses are dropped at once, its claims are
released after its pulses have left the datapath, a job record with the
status and the counts so far is written within 128 cycles of the abort, the
matching bit of ERR_CAUSE is set, and the pending job of the context becomes
active. A result that reaches the job table in the cycle of the abort or
earlier belongs to the job. A result of the job that arrives later is
dropped, so it has no pulse record, is not in the job record's counts and is
not counted in the statistics. A watchdog expiry keeps the context's lines,
which still hold its valid template, so the context stays warm. A poisoned fill invalidates the
context's lines and leaves it cold. A BAD_DESCRIPTOR descriptor sets ERR_CAUSE.BAD_DESC.

11.3 Site Reset and Site Errors
-------------------------------

A site reset is started by writing 1 to SITE_CTRL.RESET. While it runs,
SITE_STATUS.IN_RESET is set, the site's capture port holds TREADY low, every
job of the site is aborted without a record, results of its pulses still in the
datapath are discarded, its outstanding ring transfers complete without effect,
every segment it holds is freed, and every cache line and miss request of its
contexts is dropped, so every context of the site is cold. When all of this is done, the site's registers return to
their reset values, its statistics are cleared and RESET reads 0. The first
access after that is served normally.

A descriptor read error (ERR_CAUSE.DESC_FETCH) or a completion write error
(ERR_CAUSE.CPL_WRITE) aborts the site in the same way, except that its
registers and statistics keep their values, SITE_STATUS.HALTED is set and
SITE_CTRL.ENABLE is cleared. Writing ENABLE to 1 clears HALTED and restarts
the rings at the current index values.

SITE_STATUS.IN_RESET is also set during a site-error abort, with the same
SLVERR rule. It reads 1 from the fourth cycle after the response that carries
the error of site s (the write response of the record, or the last beat of the
descriptor read) when no other error is pending, and at most 4 + 2s cycles
after it, because the errors of lower-numbered sites are reported first, one a
cycle, and a site reports at most a read error and a write error before its
abort. A record whose write response returns OKAY after that of a completion
write error is not posted, even before the abort starts. After a descriptor
read error, the records whose responses return OKAY before the abort starts
are posted. While IN_RESET is set, a write of SITE_CTRL ignores ENABLE, and
RESET turns an abort into a site reset.

A write of RESET while the site is halted starts a site reset. A site error
that arrives while the site is in reset or halted sets its ERR_CAUSE bit and
starts no further abort. Because the registers return to their reset values
when a site reset completes, a bit set during the reset is cleared with them.
IN_RESET falls in the cycle in which the registers change, so an access in the
first cycle after IN_RESET reads the restored values. Each site runs its own
sequence, and sites in reset or abort at the same time proceed independently.

No other site loses a segment, a cache line, a claim, a record or more than
one lag group of correlator time to a job abort, a site reset or a site error.

11.4 Error Sources
------------------

Every error is reported against one site. Its scope, its ERR_CAUSE bit and its
effect are given in the following table. A bit of ERR_CAUSE sets
IRQ_STATUS.ERR in the same cycle.

======================  ==========  ==========  ==========================================
Event                   Scope       ERR_CAUSE   Effect
======================  ==========  ==========  ==========================================
descriptor read error   site        DESC_FETCH  site abort, then HALTED
completion write error  site        CPL_WRITE   site abort, then HALTED
watchdog expiry         job         TIMEOUT     job record with status TIMEOUT
errored template fill   job         POISON      job record with status POISONED
bad descriptor          descriptor  BAD_DESC    job record with status BAD_DESCRIPTOR
window refused          device      none        counted in CAP_DROP_NOSEG
claim FIFO full         device      none        counted in CTX_OVERRUN and the job's
                                                OVERRUNS, WINDOW_SKIPPED set
======================  ==========  ==========  ==========================================

A device fault never stops the site and never sets ERR_CAUSE, because a device
that floods its port is already held to its segment quota and to the claim
FIFOs of its own contexts.

12. Ordering of Meeting Requests
================================

Where two requests meet on one address or resource in one cycle, the outcome is
given in the following table.

=========================================  ====================================================
Meeting                                    Outcome
=========================================  ====================================================
claim answer and release of one segment    the claim is applied first, then the release
release and site flush of one segment      the segment is freed once
cache install and read of one set and way  the read already matched returns the old data, or
                                           is replayed after the install, and never mixes the two
two misses to one line, one context        merged into one fill
two misses to one line, two contexts       two fills, one line for each context
register write and job acceptance          the job latches the value held before the write
CQ_CONS write and CQ_PROD advance          the write is checked against CQ_PROD before the
                                           advance
statistics update and register read        the read returns the value before the update
completion write and CQ_PROD               CQ_PROD and the interrupt change only after the
                                           write response returns
AXI4-Lite read and write in one cycle      the write is applied first
hardware set and W1C clear of one bit      the bit stays set
reservations of several sites              independent, each site has its own count
TMPL_BASE write and touch of one context   the touch is cancelled and completes nothing, and
                                           the context stays cold
touch answered and TMPL_BASE write in one  the context stays cold, because the touch's
cycle                                      generation is no longer current
touch answered and poisoned fill of one    the context is cold and its job is poisoned
context in one cycle
=========================================  ====================================================
