==================================
Lynton-BPD Microarchitecture
==================================

1. Overview
===========

The decoding engine is a lockstep SIMD array. Every cycle the layer
scheduler issues one segment address, and every lane reads the segment word
of its own row at that address. A segment holds up to 8 edges, slot i
holding a variable of plane i. The small build has 8 lanes and the large
build 32. All build sizes come from ``lbp_build.vh``, one copy per build,
selected by the build's file list. A third copy and file list,
``rtl/lbp_reduced.f``, serve only the layout runs of section 6.5. Shared
fields come from ``lbp_defs.vh``.

The units are listed in the following table.

====================  ===============  ==========================================================
Unit                  Module           Job
====================  ===============  ==========================================================
Host interface        lbp_host         AXI4-Lite registers, job queue, settings, interrupts,
                                       errors, statistics, load and swap requests
Loader                lbp_loader       AXI4 read master, image parsing, limit checks, CRC-32
Context store         lbp_ctx_store    Active and shadow contexts, swap, read ports
Ingest                lbp_ingest       Syndrome stream, round ring, window assembly, fold merge
Layer scheduler       lbp_sched        Pass sequencing, segment issue, stage control, OUT drain
Edge memory           lbp_edge_mem     Bank routing both ways, conflict check, message store
Posterior unit        lbp_vpu          Posterior banks, crossbars, Q, P' and D, sweeps, bits
Check-node array      lbp_cnp_array    min1, min2, index and parity per lane, R' in read order
Syndrome checker      lbp_synd_check   Syndrome lookup, row parity, unsatisfied count, fold
Leg controller        lbp_leg_ctrl     Window and leg sequencing, caps, sweeps, LFSR lanes
Solution selector     lbp_sol_select   Candidate weight, ranking, best select, solution count
Commit unit           lbp_commit       Fold pass, observable sweep, record, dump, result stream
====================  ===============  ==========================================================

The submodules of the units are listed in the following table. Units not
listed have none besides the RAM wrappers.

==============  ====================================================================
Unit            Submodules
==============  ====================================================================
lbp_host        lbp_host_axil (register slave), lbp_fifo (job queue),
                lbp_host_stats, lbp_host_status
lbp_loader      lbp_crc32
lbp_ingest      lbp_ingest_window (window buffers and fold)
lbp_vpu         lbp_vpu_sweep (one lbp_vpu_sweep_position per position),
                lbp_vpu_plane per plane (one lbp_vpu_bank per bank),
                lbp_vpu_rx_slot per slot, lbp_vpu_out_queue, lbp_vpu_wx_bank
                per bank
lbp_cnp_array   lbp_cnp (one per lane), lbp_fifo (segment and row queues)
lbp_leg_ctrl    lbp_lfsr_lanes
lbp_commit      lbp_commit_obs, lbp_fifo (result beats)
==============  ====================================================================

Shared blocks sit in ``rtl/common``: the two-port and single-port RAM
wrappers, the reset synchronizer (``lbp_top`` holds its one instance) and
a FIFO. ``rtl/common/macro_models``
holds simulation models of the platform macros for the gate-level run.

2. Issue pipeline
=================

2.1 Stages
----------

The stages are listed in the following table, with cycle numbers for a
segment issued at TF in cycle 0 and never held.

=====  ========  ==========================================================================
Stage  Cycle     Work
=====  ========  ==========================================================================
TF     0         Segment table and descriptor read (``sch_ctx_rd_tf``, ``sch_addr_tf``)
DEC    1         Segment words valid (``ctx_seg_dec``), bank routing, conflict check,
                 syndrome-bit lookup
PC     2         Routing registered, conflict pulse, pending pre-check
HZ     3         Hold decision, posterior bank read, message store read
RX     4         Read crossbar, R from the store, bits for parity, Q = P - R
CN1    5         Q8 saturation, first min-tree levels
CN2    6         Last tree level, merge into the lane's row state
FN     row       Cycle after CN2 of the group's last segment: normalization, row queue push
OUT    >= FN+1   R' and R' - R for one segment, in read order
WX     OUT+1     Write crossbar
WB     OUT+2     D += R' - R in the posterior bank, message store write
=====  ========  ==========================================================================

2.2 Control from the scheduler
------------------------------

The scheduler is the only owner of pipeline position. For each stage X
from DEC to WB it drives ``sch_valid_X`` and ``sch_ctl_X``, the control
word of the segment in that stage, with the fields of ``lbp_defs.vh``: mode
(ITER, EVAL, OUTPUT), FIRST_IT, GRP_FIRST, GRP_LAST, PASS_LAST, LAYER_END,
FLOODING, ITER_START, ITER_END and LAYER_START. GRP_LAST is the
descriptor's GROUP_LAST bit, and the last address of every walk carries it
as well, so a table without a final GROUP_LAST still drains. LAYER_END is
the descriptor's LAYER_LAST bit, taken only on an address whose descriptor
also has GROUP_LAST. ITER_START and ITER_END mark addresses 0 and
L_IT - 1 of an ITER pass, and LAYER_START marks ITER_START and every
address after a LAYER_END (section 5.2). The group bits of
``sch_ctl_dec`` are combinational copies of ``ctx_desc_dec``, and every
later control word is registered. In a layered run PASS_LAST is set on the
ITER_END address of every iteration, so the units that count per pass
count per iteration. ``sch_addr_pc``, ``sch_addr_hz``, ``sch_addr_wx`` and
``sch_addr_wb`` carry the segment address in PC, HZ, WX and WB. The HZ
and WB addresses and the FN and WX control words are read only by the
bound checkers and the proofs. ``lbp_top`` leaves them open, and synthesis
removes the two address registers.

Segments of every mode pass TF, DEC, PC, HZ and RX. The valids of CN1,
CN2, FN, OUT, WX and WB are raised for ITER segments only. Bit-mode
segments (EVAL and OUTPUT) end at RX, where the checker takes their bits.

``sch_stall`` freezes TF, DEC, PC and HZ. The segment at HZ then makes no
read and RX receives a bubble. Registers in those stages hold while it is
high. The HZ reads happen in a cycle with ``sch_valid_hz`` high and
``sch_stall`` low. In the flooding order ``sch_stall`` is always low.

``sch_valid_fn`` is high in the cycle after CN2 of an ITER group's last
segment. ``sch_valid_out`` pops the oldest segment from every OUT queue. The
scheduler pops a segment only once its group has passed FN and every older
segment has left, at most one a cycle, so write groups equal read groups
and each bank sees at most one write a cycle. The scheduler counts every
segment from its issue at TF until it retires (at WB for ITER, two cycles
after RX for the bit modes) and issues none while 64 are counted. No more
than 64 segments are therefore ever between HZ and WB, so every queue of
section 2.5 is 64 entries deep.

A pass starts on ``leg_pass_req`` (mode ITER or EVAL over the iteration
section) or ``cmt_pass_req`` (mode OUTPUT over the commit section).
``sch_pass_start`` is high in the cycle the first address is at TF.
``sch_pass_done`` pulses once the pass has finished: for ITER one cycle
after the last WB, and for bit modes three cycles after the last RX. A
bank conflict (``emem_conflict``) or a watchdog stops the issue, lets the
issued segments finish, and ends the pass with ``sch_pass_abort`` and
``sch_abort_code``. In the cycle after the stop, the youngest issued
segment is marked GRP_LAST and PASS_LAST, so a group cut short still
reaches FN and drains. From the cycle after the stop, the interlock no
longer stalls, so no issued segment can wait for a write that will never
come.

2.3 Data between units
----------------------

Per-slot vectors are flat. Slot p of lane k sits at index k x 8 + p, and a
per-plane, per-bank vector puts plane p, bank b at index p x BANKS + b.
Signals and their stages are listed in the following table.

=============================  ======  =========================================================
Signal                         Stage   Meaning
=============================  ======  =========================================================
ctx_seg_dec, ctx_desc_dec      DEC     Segment words of every lane and the group descriptor,
                                       held while no read is issued
emem_conflict                  PC      The segment at PC breaks the bank rule
emem_bank_rd_en/entry_pc       PC      Banks read by the segment at PC, with entries
emem_bank_rd_en/entry_hz       HZ      Banks read by the segment at HZ, with entries
vpu_hazard_hz                  HZ      Registered plane terms of the interlock (layered only)
emem_slot_valid_rx, _bank_rx   RX      Slot valid and bank of every slot
emem_r_rx                      RX      Stored R of every slot, zero when FIRST_IT
vpu_bit_rx                     RX      Snapshot (layered ITER), sign of P (flooding ITER),
                                       candidate (EVAL) or best (OUTPUT) bit
chk_syn_bit_rx                 RX      Syndrome bit of each lane's row
vpu_q8_cn1                     CN1     sat8(Q) of every slot, defined only while
                                       sch_valid_cn1 is high
cnp_r_out                      OUT     R' of every slot of the popped segment
emem_bank_wr_en/lane/entry_wx  WX      Write routing of the segment in WX
=============================  ======  =========================================================

``chk_unsat`` and ``chk_fold`` are final when ``sch_pass_done`` pulses.
They hold until the first segment of the next pass of the same kind
reaches DEC, where ``chk_unsat`` is cleared by an ITER or EVAL pass and
``chk_fold`` by an OUTPUT pass.

2.4 Edge memory
---------------

The message store is one two-port RAM per lane, one 64-bit word per
segment address of the iteration section. It is read at HZ and written at
WB. Every lane has its own read and write address registers. The read
address is loaded from ``sch_addr_pc`` in every cycle with ``sch_stall``
low, and the write address from ``sch_addr_wx`` in every cycle, so they
hold the addresses that the scheduler drives on ``sch_addr_hz`` and
``sch_addr_wb``. The copies are kept as separate flip-flops, because in the
large build one net to the address pins of all 32 lane RAMs and to their
same-address bypass cannot meet the clock.

The write routing of every ITER segment waits in a queue from HZ to OUT,
read in the cycle its segment is popped and used at WX. The queue is one
RAM per plane, and its enables come from registers of each plane, so that
no single gate or port drives the enable pins of every queue macro:

* The write enable carries the ITER bit of the segment from
  ``sch_ctl_dec`` through PC to HZ and is gated with ``sch_valid_hz`` and
  ``sch_stall``. A push therefore happens exactly in an HZ cycle with
  ``sch_valid_hz`` high, ``sch_stall`` low and mode ITER in ``sch_ctl_hz``.
* The read enable is set in every cycle that starts with at least one
  segment in the queue. A popped segment was pushed at least five cycles
  before its pop, so its read is always enabled, and a read without a pop
  is ignored.

2.5 OUT and Route Queues
------------------------

Two queues hold every ITER segment until OUT pops it. The OUT queue of
``lbp_vpu`` takes R of the segment at CN1, and the route queue of
``lbp_edge_mem`` takes its write routing at HZ. Both are 64 entries deep,
the depth of the flight limit, and both pop on ``sch_valid_out``. A table
within the row-group limit of the Interface Specification, section 5.4
(at most 32 addresses a group), never fills either of them. Their
occupancy bounds are listed in the following table.

===========  ====================  =====  ===========================
Queue        Segment held          Depth  Bound with groups of <= 32
===========  ====================  =====  ===========================
OUT          End of CN1 to OUT     64     32 + 2 = 34
Route        End of HZ to OUT      64     32 + 4 = 36
===========  ====================  =====  ===========================

The bound follows from the order of CN2, FN and OUT, not from the flight
limit. From RX to CN2 a segment moves one stage a cycle with no hold, so
at most one segment enters the OUT queue in a cycle. The scheduler pops
one segment in every cycle in which a segment of a group past FN still
waits. FN comes one cycle after CN2 of the group's last segment, and the
first pop of the group one cycle after FN. The count can therefore grow
only in a cycle without a pop, and in such a cycle every waiting segment
belongs to a group that has not yet reached FN. Those segments are either
one whole group whose last segment passed CN2 in the cycle before (at
most 32) and the first segment of the next group at CN2, or at most 32
segments of the open group. That is at most 33, and one more segment
enters before the closed group starts to leave, so the OUT queue holds
at most 34. The route queue also holds the segments at RX and CN1, one
each at most, so it holds at most 36.

In an ITER pass every segment in flight is in the route queue, at DEC, PC
or HZ, or at WX or WB, so a table within the group limit keeps at most
36 + 3 + 2 = 41 segments in flight and never reaches the flight limit of
64. The throttle acts, and the queues can fill, only with a group longer
than 32 addresses. Such a table breaks the rules of section 5.4 of the specification, and
the 64-entry depth still keeps the queues from overflowing. Both bounds
are reached when two groups of 32 addresses issue back to back.

Three more queues of the same depth hold a part of the same segments.
The control queue of ``lbp_sched`` and the segment queue of
``lbp_cnp_array`` are written at CN2 and pop on ``sch_valid_out``. The
row queue of ``lbp_cnp_array`` is written at FN, one entry a group, and
pops with the segment that carries GRP_LAST. Every segment in the first
two is also in the OUT queue, and every group in the row queue still has
its last segment there, so the bound of the OUT queue covers all three.

3. Sweeps
=========

The leg controller drives one sweep step a cycle on ``leg_sweep_*_sw0``:
valid, operation, step, mix and last. The context store reads the prior
word of the step in that cycle and returns it as ``ctx_prior_sw1`` one cycle
later, when the leg controller also presents the step's memory strengths on
``leg_gamma_sw1``. The posterior unit returns the candidate bits of the
step's 64 positions on ``vpu_cand_sw1`` in the same cycle. Every write of a
step has been made four cycles after SW0. The operations are listed in the
following table.

=========  ===================  ===============================================================
Op         Steps                Work
=========  ===================  ===============================================================
INIT       STEPS, sweep order   P = lambda; clear D, COUNT, OPEN, TAG, SNAP and the current tag
UPDATE     16, entry e          Every bank: P = sat12(P + D), D = 0
CAPTURE    1                    Candidate bits (the non-best array) take the solution
LEG_END    STEPS, sweep order   Weight; clear D; with mix, P = effective prior
=========  ===================  ===============================================================

The posterior unit keeps two arrays of solution bits and a select bit that
names the best one. ``sel_flip`` toggles the select bit. The commit unit
reads the best array on ``cmt_best_rd`` either in sweep order (observable
sweep) or in physical ID order (dump), and the data returns one cycle later
on ``vpu_best_rd_data``.

4. Window and job flow
======================

The host starts a job with ``host_job_start`` and the settings it latched.
The ingest latches the geometry and window count, and raises
``ing_win_ready`` when a window's syndrome is complete and, for a window
after the first, its fold has been applied. The leg controller runs the
INIT sweep ahead of the window, takes it with ``leg_win_take`` (ready
falls the next cycle), runs the legs and selection, and reports
``leg_win_done`` with the window's summary. The commit unit starts the
OUTPUT pass over the commit section (not for the last window, and not when
L_CM is zero) and the observable sweep in the same cycle. Once both have
ended and the record stage is free, it pulses ``cmt_win_release``. The
ingest frees the window buffer and, with ``cmt_fold_apply``, XORs
``chk_fold`` into the next window. After the
release of a window that is not the job's last, the leg controller starts
the next INIT sweep. The record leaves on the result stream, and
``cmt_win_done`` pulses in the cycle after its last beat is accepted.
``cmt_job_done`` ends the job after the last record.

A window that arrives with ``ing_win_error`` is reported at once by an
error record. A pass that ends with ``sch_pass_abort`` makes the leg
controller report the window as an error. When the aborted pass is the
commit unit's own OUTPUT pass, the commit unit turns the window's record
into the error record itself, applies no fold and releases the window with
the end of the job.

Every ring slot keeps the cycle in which its beat was accepted on the
port, and the ingest hands the stamp of a window's last beat to the
statistics as ``ing_win_age`` with the window, so the window latency
counts the time the beat waited in the ring. After an error the job ends, and
the ingest discards rounds up to the next job's first beat.

The host counts ``ing_in_stall`` in every cycle after reset, across job
starts and idle time, and restarts the count when it latches the
statistics. The latch comes four cycles after the port accepts the last
beat of the job's last record (two cycles up to ``cmt_job_done`` in the
commit unit and two in the host), so the stall term is delayed by four
cycles before it is counted. A job's input stall count therefore closes
exactly with that acceptance.

The leg controller and the commit unit raise ``leg_ctx_busy`` and
``cmt_ctx_busy`` in every cycle in which they, or a pass or sweep they
started, may read the active context, from the cycle of the first read
request, which for the observable table is a cycle ahead of the read.
The context store swaps only in a cycle where ``host_swap_req`` is high,
both are low and the shadow context is valid. The leg controller never
starts an INIT sweep or takes a window while ``host_swap_req`` is high,
and a request that arrives after the INIT sweep of a window not yet taken
makes it run the sweep again. A CAPTURE waits while ``cmt_dump_busy`` is
high, because the dump reads the array that the next capture would
overwrite.

4.1 Leg controller
------------------

The leg controller uses LEGS, SOL_TARGET and the caps as the host hands
them over. The host holds LEGS and SOL_TARGET to 1 .. 16 and every cap to
at least 1, copies the settings at the job start and keeps them until the
job ends (Interface Specification, section 8.3). A cap of 0 would let a
flooding leg run 256 iterations, until its 8-bit count wraps, so the bound
checker asserts the range and the stability of the settings in every test
that has the host or stands in for it.

An evaluation pass never ends with ``sch_pass_abort``, because the two
causes of an abort cannot arise in it:

* The bank conflict check at PC depends only on the segment word that DEC
  read, never on the pass mode. The evaluation pass walks the iteration
  section, which the leg's ITER pass, or the first iteration of its
  layered run, has already walked in full in the same context. The context
  cannot swap while ``leg_ctx_busy`` is high. A conflicting address would
  have aborted that pass, and the window would have ended with its error
  record before any evaluation.
* The watchdog counts holds, which are interlock stalls and throttled
  issues. The posterior unit checks the interlock only for layered ITER
  segments, so an evaluation pass never stalls. Its segments retire two
  cycles after RX, so at most seven are in flight against the limit of 64,
  and the issue is never throttled.

The assertion a_eval_no_abort of the controller's bound checker checks in
every simulation that no evaluation pass aborts, beside a_settings_range
and a_settings_stable for the host's terms.

The preparation state starts the INIT sweep in the first cycle without a
swap request in which the sweeper and the scheduler are idle. The wait is
kept as a guard, because the argument that both are always idle there is
not closed for the whole design:

* A window's last sweep step can come two cycles before the report, and a
  release in the cycle after ``leg_win_done`` would start the INIT sweep
  three cycles after the report. That is five cycles after the last step,
  while a clean start needs LBP_SWEEP_LAT + 2 = 6 (LBP_SWEEP_LAT is 4).
  In the whole design the commit unit releases a normal window only at
  its handoff, after the OUTPUT pass has ended and after the observable
  sweep of STEPS steps, and the last window of a job has no OUTPUT pass.
  STEPS is set by the loaded code and can be 1, and the host's start
  after ``cmt_job_done`` was not counted cycle by cycle, so no exact bound
  was written.
* The proof of p_prep_quiet assumes the commit term of the following
  table and drives ``sch_busy`` only from the controller's own passes, so
  it does not cover the commit unit's OUTPUT pass.

With the guard, an early release or job start delays the INIT sweep
instead of overlapping a drain or a pass. The cover point c_prep_wait of
the engine_ctrl testbench counts the cycles in which the guard holds the
sweep back. It is waived in the coverage exclusions as never hit, so a run
in which the guard acts fails ``make coverage``. The checker's
a_sweep_start_quiet checks in every simulation that each sweep starts
LBP_SWEEP_LAT + 2 cycles or more after the previous step and with the
scheduler idle. While the controller waits in the state for a swap,
nothing starts a pass or a sweep, because the commit unit requests its
pass only on a report.

The controller and its neighbours agree on the terms listed in the
following table. The proofs of the controller assume the inputs and prove
the outputs.

=====================================  ==================================================
Interface                              Term
=====================================  ==================================================
Host (assumed)                         One job at a time, and settings in range and held
                                       from ``host_job_start`` to ``cmt_job_done``
Scheduler (assumed)                    ``sch_busy`` from the cycle after ``leg_pass_req``
                                       up to one ``sch_pass_done``, at least two cycles
                                       after the request. A layered run reports
                                       1 .. ``leg_pass_cap`` iterations. An EVAL pass
                                       never aborts
Selector (assumed)                     One ``sel_done`` for each ``leg_sel_req``
Commit unit (assumed)                  ``cmt_job_done`` only after the report of the
                                       job's last window, and ``cmt_win_release`` only
                                       after a report, at the earliest in the cycle
                                       after ``leg_win_done``
Legs and iterations (proved)           At most LEGS selections a window, and at most
                                       CAP[l] ITER passes in leg l (one layered run
                                       with ``leg_pass_cap`` = CAP[l])
Solution target (proved)               A ``sel_done`` that brings ``sel_found`` to
                                       SOL_TARGET is followed by the report in the next
                                       cycle. One below SOL_TARGET with legs left is not
Reports (proved)                       At most one ``leg_win_done`` for each take, none
                                       without one. While no pass, selection or dump is
                                       pending, an open window never goes more than
                                       seven cycles without a request, a sweep step or
                                       the report
Preparation (proved)                   No sweep step, drain or pass in any cycle of the
                                       preparation state, under the commit term above
Converged request (proved)             A leg without an EVAL pass had its last ITER pass
                                       end converged (``sch_run_converged`` in layered
                                       order, ``chk_unsat`` = 0 in flooding order), and
                                       requests selection with ``leg_sel_unsat`` = 0. A
                                       leg with an EVAL pass requests it with the count
                                       of that pass. Only a converged layered leg raises
                                       ``leg_capture_snap``
=====================================  ==================================================

4.2 Memory-strength lanes
-------------------------

``lbp_lfsr_lanes`` makes the draws of the Interface Specification, section
4.6, for the 64 sweep positions. It is seeded by ``leg_win_take``, draws
in every step of a mixing LEG_END sweep, and registers the strengths,
which reach the posterior unit on ``leg_gamma_sw1`` in the SW1 cycle of
the step. Its registers are listed in the following table.

==================================  ========  ==========================  =======================
Register                            Bits      Seed load                   Draw
==================================  ========  ==========================  =======================
``base_q``                          32        Window seed                 Eight steps
``stream_q``                        32        1 << 8                      Eight steps
``history_q``                       5         0                           Stream outputs 3 to 7
``zero_q``, ``zero_lane_q``         1, 6      Zero-seed lane, if any      Held
``digit_one_q``, ``digit_two_q``    5 each    Booth digits of the span    Held
``digit_neg_q``                     5         Booth digit signs           Held
``bias_q``                          16        G_MIN x 256 and row terms   Held
``gamma_q`` (every lane)            8         Held                        Strength
==================================  ========  ==========================  =======================

The LFSR step is linear over GF(2), so the state of lane k is the state
run from the window seed XOR the state run from k << 8. Bit 8 + j of a
state moves down to bit 8 in j steps without reaching the feedback, so
the run from k << 8 is the XOR, over the set bits j of k, of the run from
1 << 8 delayed by j steps. The lanes therefore share two LFSRs. The base
LFSR is seeded with the window seed and the stream LFSR with 1 << 8, and
both advance eight steps a draw. The stream LFSR gives the 16 outputs of
the next 16 steps, and ``history_q`` keeps the last five outputs of the
previous draw, so the outputs of a run delayed by 0 to 5 steps are each
a window of these 21 bits. The draw of lane k is the eight outputs of the
base LFSR XOR the windows of the set bits of k. The LFSRs are in the
Galois right-shift form of the specification, for which the delay holds.
A chain of raw values (``mix``) forms these sums: lane k takes the raw
value of lane k minus its top index bit and XORs in one window, so the
chain costs 63 XORs of 8 bits. A lane whose seeded state is zero runs
from 1 instead, which is 1 << 8 eight steps on, so its draw is the window
of the stream eight steps ahead. Its raw value is zero, and the override
is ORed into that lane's own draw only, never into the chain, so the
lanes that descend from it keep their own sequences. The seed load
registers whether the seed makes a lane zero and which lane, at most one
a window. The override costs, by count rather than from a synthesis
report, an 8-bit AND-OR in each of the 64 lanes (512 gates) and a compare
of ``zero_lane_q`` with the lane index in each lane, beside the chain's
504 XOR2.

The first draw after a seed load is the same in every lane but the zero
lane. Seed bits 8 and up reach the output only after eight steps, and the
lane seeds differ only in bits 8 to 13, so the first eight outputs depend
on the low byte alone. This follows from the seeding of the Interface
Specification, section 4.6, and the separate LFSRs before this structure
gave the same draws. The lanes_scale case of the engine_ctrl testbench
compares every lane's first draw with a plain LFSR of its own, and the
first strength sweep of every window therefore gives all positions but
one the same strength.

The span G_MAX - G_MIN + 1 (0 when G_MAX < G_MIN) is fixed for the job,
so the seed load recodes it into five radix-4 Booth digits. Every lane
adds five rows, each the draw, twice the draw or zero, shifted by two
bits a digit and inverted for a negative digit, to ``bias_q``, which holds
G_MIN x 256 and the +1 and sign terms of the inverted rows. One flag,
``digit_neg_q``, drives both the row inversion and these bias terms, and
a digit of zero is never negative (span bits 111 give +0), so the two
always agree. Bits 15:8 of
the 16-bit sum are the strength, G_MIN + ((u x span) >> 8) modulo 256,
which is the specified value. The configuration ports reach only the
seed-load logic.

Before this structure each lane had its own 32-bit LFSR, an 8 x 9
multiplier and a G_MIN adder, and the lanes made up nearly all of the
leg controller's cells. The unit runs of the leg controller
(``make synth SYNTH_RUNS=small:lbp_leg_ctrl`` and ``large:lbp_leg_ctrl``)
on both structures are listed in the following table.

=========  =======  ===========  ===========  ===========  ==========
Build      Commit   Cells        Flip-flops   Area (um2)   Slack (ps)
=========  =======  ===========  ===========  ===========  ==========
Small      c9b730f  46,325       2,689        5,702        549.6
Small      c566c3d  25,036       717          3,140        619.4
Large      c9b730f  47,064       2,692        5,786        568.6
Large      c566c3d  24,910       720          3,125        596.7
=========  =======  ===========  ===========  ===========  ==========

The worst path of every run starts at ``host_swap_req`` and ends at
``leg_win_take``, outside the lanes. The worst path into a strength
register has 865.3 ps of slack in the small run on c566c3d.

5. Layered Order
================

5.1 Posterior entry state
-------------------------

The posterior banks are flip-flop arrays, so an entry can be read,
folded and written back in one cycle while another entry of the bank takes
a write-back. In layered order every posterior entry keeps the state listed
in the following table. Flooding uses P and D only. TAG and SNAP still
move on its reads, but no flooding result reads them.

==========  ====  ===========================================================
Field       Bits  Use
==========  ====  ===========================================================
P           12    Posterior after every closed layer
D           13    Sum of R' - R written so far by the entry's last layer
COUNT       4     Reads whose write-back has not landed
OPEN        1     The entry was read in the layer now at HZ
TAG         2     Iteration of the entry's last read
SNAP        1     Hard decision at the start of that iteration
==========  ====  ===========================================================

The layer update P = sat12(P + S) of the Interface Specification, section
4.3, is made lazily. D collects S while the layer's writes land, and the
first read of the entry by a later layer folds it: the read returns
sat12(P + D), writes that value back into P and clears D in the same
cycle. Every later read of the same layer finds OPEN set and returns P,
so it never sees a write of its own layer. A variable that no later layer
reads keeps its sum in D until the fold sweep at the end of the leg.

COUNT, OPEN, TAG and SNAP are reset to 0 and cleared again by the INIT
sweep. P and D have no reset, because the INIT sweep writes P and clears D
before a window reads them. A reset in mid-pass therefore leaves no read
pending and no entry open, and P and D keep stale values until the next
INIT. The WB registers of section 5.3 follow the same rule: the write
enable is reset, and the entry and step registers are not.

Every bank has one fold adder and one update adder, shared by its 16
entries through a select on the entry number, and every entry has its own
write-back adder. COUNT keeps an incrementer and a decrementer in every
entry, because a read and a write-back can move two entries of one bank in
the same cycle. The adders are listed in the following table.

==========  =====  ==========================  ================  ==================
Adder       Stage  Entry select                Result            Written to
==========  =====  ==========================  ================  ==================
Fold        HZ     ``emem_bank_rd_entry_hz``   sat12(P + D)      P of the entry, RX
Update      SW1    Step of the UPDATE sweep    sat12(P + D)      P of the entry
Write-back  WB     None (one adder per entry)  D + (R' - R)      D of the entry
==========  =====  ==========================  ================  ==================

5.2 Read at HZ
--------------

A segment carries LAYER_START when it is address 0 of the iteration
section, or when the address before it carries LAYER_END. The scheduler
raises it on address 0 whatever the table says, so the iteration wrap is
always a layer boundary. LAYER_LAST on an address without GROUP_LAST is
ignored, because a boundary inside a group would make a segment wait for
a write that needs the segment itself to reach FN.

In the cycle a LAYER_START segment passes HZ, every OPEN bit of the array
is cleared, and the bits of the entries it reads are set. The segment
itself must see the cleared bits, so its reads use the effective bit
OPEN_EFF = OPEN and not LAYER_START. For each entry read by an ITER segment
passing HZ in layered order:

* the value is P when OPEN_EFF is set, and sat12(P + D) otherwise;
* when OPEN_EFF is clear, P takes the value and D is cleared (the fold);
* OPEN is set and COUNT is incremented;
* when TAG differs from the current iteration tag, SNAP takes the sign of
  the value and TAG the current tag.

The bit sent to the checker is SNAP when TAG is current and the sign of
the value otherwise. In flooding order the value is always P, the bit is
the sign of P, no fold is made and COUNT and OPEN do not move.

The current tag and every TAG are set to 0 by the INIT sweep. Each
ITER_START that passes HZ advances the current tag through 1, 2, 3, 1 and
so on, in both orders and across legs, so it is never 0 after INIT and
differs between consecutive iterations. A variable held by any row is read
in every iteration, so its TAG is either current or one behind, and a
variable held by no row keeps TAG 0 and is never current.

A segment never reads one variable twice, because two lanes naming the
same variable name the same bank of the same plane, which is a bank
conflict.

5.3 Write-back
--------------

The OUT queue carries R of every slot in both orders, and OUT forms the
9-bit R' - R. At WX every bank loads three WB registers in the same cycle,
as listed in the following table.

==============  =====  ==========================================  ===========
Register        Bits   Loaded at WX with                           Reset
==============  =====  ==========================================  ===========
Write enable    1      The bank's bit of ``emem_bank_wr_en_wx``,   0
                       which carries ``sch_valid_wx``
Entry           4      The bank's ``emem_bank_wr_entry_wx``        None
Step            9      R' - R of the lane named by                 None
                       ``emem_bank_wr_lane_wx``
==============  =====  ==========================================  ===========

The write enable is reloaded in every cycle, so a bank that no lane writes
takes 0 even while its entry and step registers still hold an earlier
write. Only the write enable selects the write terms below and decrements
COUNT. It is high only in a WB cycle, because WB follows WX by one cycle
with no hold, so ``sch_valid_wb`` adds nothing to it. The entry and step
registers are used only under the enable and need no reset.

At WB the entry named by the entry register of a bank with its write
enable set adds the sign-extended R' - R to its own D in its own adder. In
layered order the entry's COUNT is decremented. P is never written at WB,
and no other entry's D moves. Each entry takes its next D from the first of
these terms that holds:

1. zero, when an INIT, LEG_END or UPDATE step writes the entry;
2. the sign-extended R' - R, when the entry folds at HZ and takes the
   write-back;
3. zero, when the entry folds at HZ;
4. D + (R' - R), when the entry takes the write-back;
5. its own D.

The cases in which the write-back meets another operation on one bank are
listed in the following table. Flooding order makes no fold, so only the
rows without one apply there.

=========================================  ===================================================
Case                                       Outcome
=========================================  ===================================================
Write-back and an HZ read of another       The read uses the read select and the fold adder,
entry                                      and each entry takes only its own terms
Write-back and an HZ read of the same      The interlock holds a read while a write of an
entry                                      earlier layer is pending, so both belong to one
                                           layer, OPEN is set and no fold is made. The read
                                           returns P, and D takes the sum
Write-back and a fold of the same entry    Only after an abort, while the interlock is off.
                                           The fold clears D and the write starts the new
                                           sum, so D takes R' - R (term 2)
Write-backs to one entry in consecutive    The second adds to D after the first has been
cycles                                     written, so no bypass is needed. Two rows of one
                                           layer can do this (section 5.8)
Two write-backs to one bank in one cycle   Cannot be issued. Two lanes of a segment on one
                                           bank are a bank conflict, and the routing ORs
                                           their lanes and entries into one read and one
                                           write of the bank, whose pass then aborts
Write-back and a sweep step (INIT,         Never in one cycle. Every sweep starts after
UPDATE, CAPTURE, LEG_END)                  ``sch_pass_done``, a cycle after the last WB, and
                                           the EVAL pass beside LEG_END writes nothing.
                                           Term 1 would win
Write-back and the interlock pre-check     The pre-check reads COUNT and OPEN only, which
                                           the write-back moves as before
=========================================  ===================================================

The write-back path runs from the WB entry register through the entry's
match and from the step register through its adder into D. The write
enable and the fold gate the adder's operands, so the enable and the HZ
read select of OPEN lie ahead of the add. One adder per bank, fed by a
select of D on the entry register, was measured as the alternative and
rejected (section 6.6).

A conflicting segment names one entry of the bank, the OR of its lanes'
entries, which the routing carries from HZ to WB. Its HZ read therefore
counts that entry, and its write retires the same entry, so COUNT never
underflows. D of that entry takes the R' - R of the ORed lane and the real
entries take nothing. The pass aborts, the window is reported by an error
record, and the next INIT rewrites P and D.

The message store needs no check of its own. A segment of iteration i + 1
reads the same variables as the same address in iteration i, and the
iteration wrap is a layer boundary, so the posterior interlock holds the
read until that address has been written. The store is therefore read
after the write of the iteration before at every address that holds at
least one valid slot, in all of its lanes. An invalid slot has no variable,
but its R is never used.

An address whose every lane is padding is the exception. The row-group rule
of the Interface Specification, section 5.4, allows it, for example when
every row of a group starts one address late. Such an address reads no
posterior entry, so the interlock never holds it, and its read of iteration
i + 1 can pass HZ before its write of iteration i lands. In the first
window after reset it can even return a word that was never written. This
is harmless for the following reasons:

* No R of the address is used. The check-node processors take an invalid
  slot as the largest magnitude with a clear sign, and the write crossbar
  takes R' - R only from the lanes of valid slots, so no posterior entry
  and no COUNT moves.
* Its write stores zero in every slot, because OUT gives R' = 0 for an
  invalid slot.
* Writes land in read order, so the write of iteration i + 1 at that
  address still lands after the write of iteration i.

The read-after-write rule of the store thus applies to the addresses that
hold a valid slot, and the bound checker and the formal proof state it in
that form. It holds up to a stop. After a stop the interlock is off, a read
may pass an earlier write, and the window ends in its error record, whose
next INIT rewrites P and D.

5.4 Interlock
-------------

A read waits while an entry it reads has a write pending from an earlier
layer. With the state above, the entry is busy for a segment G when
COUNT is not zero and either G carries LAYER_START or OPEN is clear.

The decision is made at PC for the segment that will sit at HZ in the next
cycle: the PC segment normally, and the HZ segment itself during a stall.
For each bank of each plane the pre-check takes the entry that G reads
and computes the state that entry will have in the next cycle:

* COUNT' = COUNT + (the HZ segment reads it and passes) - (WB writes it);
* OPEN' = (the HZ segment reads it and passes) or (OPEN and not (the HZ
  segment passes with LAYER_START)).

The bank's term is COUNT' not zero and (G carries LAYER_START or not
OPEN'). The terms of a plane are ORed into one registered bit, and HZ
stalls on the OR of the eight plane bits (``vpu_hazard_hz``). During a
stall no read, no count increment and no clear of OPEN is made. A write
landing in cycle t frees its entry for a read at HZ in cycle t + 1.

5.5 Issue and iteration control
-------------------------------

In layered order a leg is one run of the scheduler. ``leg_pass_req``
with mode ITER starts the run with the leg's cap (``leg_pass_cap``), and
the scheduler issues the iteration section again and again with no drain
between iterations or layers. Every segment carries its iteration's
FIRST_IT bit (the first iteration of the leg), ITER_START on address 0,
ITER_END on address L_IT - 1 and LAYER_START as above. The write-back
address counter wraps at L_IT - 1. A cap of 0 on ``leg_pass_cap`` is taken
as 1.

The syndrome checker keeps ``chk_iter_fail`` and ``chk_iter_id``. Every
row result carries the parity of its iteration within the run, taken from
the ITER_START segments that have passed RX. Two cycles after RX, a result
of the iteration named by ``chk_iter_id`` sets ``chk_iter_fail`` when the
parity of the row's bits differs from its syndrome bit, and a result of the
next iteration replaces both, so the set and the change of iteration happen
in the same stage.
``sch_pass_start`` clears ``chk_iter_fail`` and sets ``chk_iter_id`` to
name no iteration of the new run, so the result of an earlier run, EVAL
pass or window is never charged to the new one. When the scheduler has
issued ITER_END of iteration i:

* if ``chk_iter_id`` names iteration i, ``chk_iter_fail`` is set and i is
  below the cap, it issues address 0 of iteration i + 1 in the next cycle;
* otherwise it stops issuing until every row of iteration i has passed
  the checker, and then goes on (a row failed and i is below the cap),
  ends the run at the cap (a row failed and i equals the cap), or ends it
  converged (no row failed).

Only the ITER_END of iteration i can decide iteration i. The scheduler
counts the ITER_END segments of the run one cycle after RX
(``end_iters_q``, cleared when the scheduler accepts a pass request), and
the checker's state two cycles after an ITER_END at RX is taken only when
the count equals the iteration being decided. The checker registers a
row's result two cycles after the row's last segment passes RX, so the
state taken in that cycle already holds the rows that close at the
ITER_END address. The count is needed because the early go does not wait
for ITER_END of i. A hold at HZ while ITER_END of i waits
at TF can put a failed row of i on record before that ITER_END is
issued, and with L_IT = 5 iteration i + 1 then issues its own ITER_END
before that of i has passed the checker. Taken at that point, the
checker's state still names iteration i, and the run would end
converged before any row of i + 1 had been checked. With L_IT of 6 or
more, ITER_END of i passes the checker before ITER_END of i + 1 is
issued. With L_IT of 4 or less, no row of i can be on record before its
ITER_END is issued, so there is no early go.

The wait costs at most the issue-to-checker distance (TF to RX plus two
cycles, six cycles without holds) and only in an iteration whose early
rows all passed. No segment of iteration i + 1 is read before the decision,
so the snapshots of a converged iteration are never overwritten. The cap
counts iterations from 1, as in flooding, and ``sch_run_iters`` includes a
converged iteration. An abort ends the run as in section 2.2. The
interlock is off until the pass ends, and every issued segment, the
conflicting one included, is written before it ends, so every COUNT is 0
again and the window's error record and the next window's INIT sweep follow
without a hold. When the run has ended and every issued
segment has been written, ``sch_pass_done`` pulses with
``sch_run_iters`` (iterations issued) and ``sch_run_converged``.

5.6 Leg flow
------------

After the run the leg controller runs, in order: the UPDATE sweep
(P = sat12(P + D) and D = 0 in every bank, 16 cycles), which folds the
sums that no read has folded; the CAPTURE, which takes SNAP where TAG is
current and the sign of P elsewhere after a converged run, and the sign of
P everywhere after a run that reached its cap; then the EVAL pass (after a
capped run only) and the LEG_END sweep, which start in the same cycle; and
selection, as in flooding. The selection request goes out once the EVAL
pass has ended and the LEG_END sweep has issued its last step, because the
selector drains its own weight pipeline. The leg's iteration count takes
``sch_run_iters``, and the window's ITERATIONS adds it. ``leg_ctx_busy``
stays high from the take of the window to its report, so a swap cannot
land between the run and LEG_END.

5.7 Hold bound and watchdog
---------------------------

Without holds, a segment k (from 0) of a group whose last segment passes
HZ in cycle t reaches FN at t + 4, leaves OUT at t + 5 + k, and is written
at WB in cycle t + 7 + k. A dependent read of a later layer can pass HZ at
t + 8 + k at the earliest. The table compiler places groups with this
distance in mind.

A layer boundary therefore costs up to n + 6 cycles of holds when the
first group of the new layer reads a variable written by the last group
(of n segments) of the layer before. In a random code at the large build's
maximum size every group holds about 17 % of the variables, so every pair
of groups shares some, and no order hides a boundary. The 24,576 edges need
at least 96 addresses, so an iteration takes about L_IT + 10 x (layers)
cycles, and the 128-cycle target allows one to three layers there. In a
windowed code, rows of round r share variables only with rounds r - 1 to
r + 1, so layers of rounds taken out of order cost no holds at all.

The longest hold that a legal table can cause is bounded by the flight
limit. The segment whose write a read waits for belongs to a group that
issued completely before the reader, so its group reaches FN at most three
cycles after the reader first sits at HZ. At most 62 segments are older
than that segment (64 in flight, less the segment and the reader), and they
leave OUT one a cycle from the cycle after FN. The write therefore lands no
later than 3 + 1 + 62 + 2 = 68 cycles after the hold starts, and the read
passes HZ in the cycle after, so a hold lasts at most 69 cycles. Throttling
on a full flight adds no time to this bound, because it only stops TF. The
watchdog limit is 128 cycles, so it fires only for a table that breaks the
limits of the specification, such as one whose segments conflict in a way
the bank check cannot see.

5.8 Cases worked through
------------------------

The cases listed in the following table were worked through the design
above.

=============================================  ==============================================
Case                                           Outcome
=============================================  ==============================================
Variable read again across a layer boundary    The reader carries LAYER_START or finds OPEN
                                               clear, so it holds until COUNT is 0, then folds
Two rows of one layer share a variable         The second read finds OPEN set, reads P and
                                               never holds; both deltas add into D
Layer boundary at the iteration wrap           Address 0 carries LAYER_START, so the wrap is
                                               an ordinary boundary
One-group layers                               Every group is a layer start and folds what the
                                               group before it wrote
One layer for the whole iteration              Holds occur only at the wrap, and the posteriors
                                               follow the flooding update
Decision that flips after satisfying           The run stops at the end of the satisfying
                                               iteration before any read of the next one
Abort in mid-layer                             The youngest segment closes its group, the
                                               interlock is off, every issued segment drains,
                                               and the next INIT sweep clears COUNT and OPEN
Cap reached while write-back is in flight      The run stops issuing and ends after the last WB;
                                               the UPDATE sweep starts after that
Swap requested during a leg                    ``leg_ctx_busy`` covers the run, so the swap
                                               waits for the window boundary
=============================================  ==============================================

6. Synthesis and Timing
=======================

6.1 Flow
--------

``make synth`` runs ``syn/run_synth.sh``, which takes each build through the
synthesis step of the stock OpenROAD flow (Yosys with the slang front end)
on the ASAP7 platform and then times the netlist with OpenSTA at the slow
corner (SS, 0.63 V, 100 C) and 450 MHz (2,222 ps). One ``syn/config.mk``
and one ``syn/constraint.sdc`` serve every run. ``LBP_BUILD`` selects the
file list and ``LBP_TOP`` the top module. The flow keeps the unit modules
as hierarchy, so the report gives one line per unit, and flattens
everything inside them but the posterior modules of section 6.2. Run
directories are created under ``build/syn``.

The constraints are listed in the following table.

=============================  ===============================================================
Constraint                     Value
=============================  ===============================================================
Clock                          core_clock on clk, 2,222 ps
Input and output delay         667 ps maximum (30% of the period), 40 ps minimum, every port
Input drive, output load       BUFx2_ASAP7_75t_R, 2 fF
rst_n                          False path (asynchronous, synchronized by lbp_rst_sync)
Synchronized reset             Not timed before placement, because the net is unbuffered. Its
                               driver is given a 50 ps slew, so the port ready gates that take it
                               are timed on their data inputs
=============================  ===============================================================

The RAM wrappers map every array of 4,096 bits or more to the platform's
macros when ``LBP_SYNTH_MACROS`` is defined: one-port arrays to fakeram7
tiles and one-read one-write arrays to fakeregfile tiles, picking the tile
with the smallest placed area. Smaller arrays are flip-flops. The
check-node array keeps one segment queue and one row queue for all lanes,
because every lane pushes and pops in the same cycles, and both map to
fakeregfile_64x64 tiles. In the large build the array had 94,464
flip-flops and 78,409 um2 with a queue pair in flip-flops in every lane
(an earlier ``make synth`` run, recorded in commit 795a737), and it has
6,752 flip-flops and 15,235 um2 with the shared queues (``make synth`` on
commit 8f7d15c).

6.2 Runs
--------

The default ``make synth`` synthesizes the small build whole and the large
build unit by unit, each unit module as the top with the large-build
sizes. The large build also synthesizes whole with
``make synth SYNTH_RUNS=large:lbp_top``, which took 44 minutes of Yosys
at 3.7 GB and 50 minutes in all in the run recorded in commit 5b70bb5.
The large units are listed largest first, and ``SYNTH_JOBS`` runs that
many at once. The default runs took 2 hours 23 minutes with
``SYNTH_JOBS=1`` on commit 8f7d15c. In a unit run every port carries the
delays of section 6.1, so a path from a port is timed against that budget
and not against the driver that the port has in the whole design.
``SYNTH_RUNS`` names other runs, for example ``large:lbp_top`` for the
whole large build or ``small:lbp_vpu`` for one unit.

The slang front end elaborates every instance into a module of its own.
``syn/share_modules.tcl`` merges the copies of the posterior plane, read
slot and write select modules into one kept module each, after it has
checked that the copies are identical, and stops the run if they are not.
Yosys therefore maps one plane of 32 posterior banks instead of 256 banks.
The banks inside a plane are flattened, because a net that enters many
kept instances reaches ABC as one output, which it never buffers. In the
run on commit 8f7d15c, on a shared machine, Yosys took 35 minutes and
1.7 GB for the large ``lbp_vpu`` and 41 minutes and 1.2 GB for the whole
small build.

6.3 Results
-----------

The figures of this section come from the default ``make synth`` on
commit 8f7d15c. Its RTL differs from the current RTL by a register
slice module (``lbp_reg_slice``) that no unit instantiated and that was
removed later, and by the strength lanes of the leg controller (section
4.2). The lbp_leg_ctrl rows therefore come from the unit runs
``make synth SYNTH_RUNS=small:lbp_leg_ctrl`` and ``large:lbp_leg_ctrl`` on
commit c566c3d, in which the ports carry the budgets of section 6.1. The
Whole and Sum rows were not rerun and still count the earlier leg
controller, which had 46,543 cells (2,689 flip-flops, 5,730 um2) in the
whole small build and 47,064 cells in the large unit run.

The figures of the small build, synthesized whole, are listed in the
following table. Slack is the worst setup slack of the paths that end in
the unit. The lbp_vpu rows of this section and the posterior rows of the
structure table were measured with one write-back adder in every
posterior entry (section 6.6).

==============  =========  ===========  ======  ===========  ==========
Unit            Cells      Flip-flops   Macros  Area (um2)   Slack (ps)
==============  =========  ===========  ======  ===========  ==========
lbp_host        8,807      1,772        0       1,313        723.1
lbp_loader      5,687      1,482        0       980          889.9
lbp_ctx_store   28,193     5,731        199     45,648       1,065.2
lbp_ingest      20,357     3,205        1       2,988        950.5
lbp_sched       6,338      975          0       847          1,261.9
lbp_edge_mem    23,686     5,071        24      9,799        1,210.3
lbp_vpu         613,792    44,346       8       73,125       250.1
lbp_cnp_array   21,522     1,736        6       3,987        1,025.6
lbp_synd_check  11,120     604          0       1,290        1,352.6
lbp_leg_ctrl    25,036     717          0       3,140        619.4
lbp_sol_select  3,972      180          0       502          224.4
lbp_commit      14,217     1,153        0       2,001        1,290.6
lbp_top itself  5          2            0       1            1,207.5
Whole           804,239    68,946       238     148,213      224.4
==============  =========  ===========  ======  ===========  ==========

Every path of the small build meets 450 MHz. Its worst path runs from
the sweep's update entry register in lbp_vpu to the SW2 register
``part_sw2_q`` of lbp_sol_select (224.4 ps), and the worst path into the
posterior entries starts at the same register (250.1 ps).

The figures of the large build, unit by unit, are listed in the following
table. The sum row adds the unit runs, whose ports carry the SDC's
budgets, and its area is summed before rounding.

==============  =========  ===========  ======  ===========  ==========
Unit            Cells      Flip-flops   Macros  Area (um2)   Slack (ps)
==============  =========  ===========  ======  ===========  ==========
lbp_host        8,703      1,772        0       1,304        811.0
lbp_loader      5,674      1,513        0       986          894.8
lbp_ctx_store   55,640     11,927       457     160,747      953.6
lbp_ingest      33,722     4,749        1       4,844        748.0
lbp_sched       6,358      975          0       850          497.6
lbp_edge_mem    147,376    23,703       104     47,371       387.2
lbp_vpu         2,478,769  165,888      32      286,496      -204.7
lbp_cnp_array   86,211     6,752        21      15,235       559.5
lbp_synd_check  148,378    2,612        0       16,166       945.0
lbp_leg_ctrl    24,910     720          0       3,125        596.7
lbp_sol_select  3,958      180          0       501          711.5
lbp_commit      14,165     1,155        0       2,004        621.5
Sum             3,036,018  223,918      615     542,291      -204.7
==============  =========  ===========  ======  ===========  ==========

The large build does not meet 450 MHz in this run. The unit run of
lbp_vpu has a worst setup slack of -204.7 ps and a total negative slack
of -388,062.7 ps, on the path from the ``sch_valid_out`` input port to
the bypass data registers of the OUT queue's RAM wrapper
(``u_out_queue.u_ram.g_bypass.bypass_data_q``). The port arrives at
667 ps, the SDC's input budget, and drives the queue's fetch, which is
the read enable of the wrapper and the load enable of its 2,048 bypass
data bits. One inverter on the path drives 38 loads (164 fF) and takes
1,063 ps. The 2,048 bypass data bits and the bypass hit register fail,
out of the 6,614 endpoints of the OUT queue. Every other large unit
meets 450 MHz, and the next worst is lbp_edge_mem at 387.2 ps, on its
route queue pointers.

In the whole design ``sch_valid_out`` is a register output of lbp_sched,
not a port with a 667 ps budget. No whole large-build run has been timed
on this RTL, so the path has not been measured in context, and the miss
stands until it is. The last whole large build
(``make synth SYNTH_RUNS=large:lbp_top``, recorded in commit 5b70bb5, on
earlier RTL) had 3,030,799 cells, 223,909 flip-flops, 615 macros and
542,207 um2, and a worst setup slack of 179.0 ps, in lbp_sol_select on a
path from the sweep step register of lbp_vpu. Those figures predate the
later RTL changes and do not time the RTL of this section.

The worst setup slack of the pipeline structures is listed in the
following table. The large column comes from the unit runs of lbp_vpu,
lbp_cnp_array and lbp_edge_mem.

==================================================  ===========  ===========
Structure (stage of the endpoint)                   Small (ps)   Large (ps)
==================================================  ===========  ===========
Bank routing and conflict check (DEC to PC)         1,332.3      803.6
PC: interlock terms                                 927.7        450.2
Posterior bank read (HZ to RX)                      1,008.0      296.2
RX: read crossbar, Q = P - R                        1,436.9      873.9
CN1: saturation, min tree levels 1 and 2            1,025.6      605.6
CN2: min tree level 3, row merge                    1,218.5      1,146.6
FN: normalization into the row queue                1,178.8      559.5
OUT queue: pointers and RAM tiles                   1,368.0      -204.7
OUT: R' - R                                         909.7        1,101.6
WX: write crossbar                                  1,556.2      1,234.3
Posterior entries: fold, write-back, sweeps         250.1        111.1
Posterior sweeps                                    932.2        244.4
Best-bit read port                                  1,317.4      1,005.3
==================================================  ===========  ===========

6.4 High-Fanout Nets
--------------------

Before placement every net is unbuffered, so a register or port that
drives the pins of many macros sets the worst paths. Such nets are driven
from registered copies, each loading a few macros, as listed in the
following table. Synthesis merges identical registers, so the copies and
the register they share a next state with carry the keep attribute.

==============  =============================================  ==================================
Unit            Net                                            Copies
==============  =============================================  ==================================
lbp_ctx_store   Observable read enable and address             One per group RAM (section 7.3)
lbp_ctx_store   Context select of the segment and prior RAMs   One per lane RAM and one for priors
lbp_ctx_store   Segment write address and data                 One per pair of lanes
lbp_edge_mem    Message store read and write address           One per lane (section 2.4)
lbp_edge_mem    Route queue write and read enable              One per plane (section 2.4)
==============  =============================================  ==================================

The observable tables of both contexts sit in fakeregfile tiles (section
7.1). With its observable masks in 130 flip-flop arrays of 1,024 bits,
the small build's context store had 146,855 flip-flops (an earlier
``make synth`` run, recorded in commit 795a737), and with the tiles it
has 5,731 (``make synth`` on commit 8f7d15c). In the large build the
context store had -4,769.3 ps and the edge memory -162.3 ps without the
address copies (an earlier run, recorded in commit 108887e), and with
them they have 953.6 ps and 387.2 ps (``make synth`` on commit 8f7d15c).

6.5 Layout
----------

``make pnr`` runs ``syn/run_pnr.sh``, which takes each layout run through
the stock OpenROAD flow on ASAP7, from synthesis to the final report, with
the ``syn/config.mk`` and ``syn/constraint.sdc`` of section 6.1. The
synthesis settings are those of ``make synth``. Each run works in
``build/pnr/BUILD`` and runs on ``PNR_CORES`` cores (default 3).
``syn/pnr_signoff.tcl`` runs at the end of the final report, after
extraction, and writes the timing of both corners, the routed nets, the
cell counts and the area to ``6_lbp_signoff.txt`` in the run's report
folder. ``syn/pnr_report.py`` reads that file and the detailed router's
log of every run, prints the summary table to ``build/pnr/summary.txt``
and fails on a missing report or line, an unrouted net, a router DRC
violation or negative slack.

The settings that ``LBP_FLOW = pnr`` adds are listed in the following
table.

=============================  ===============================================================
Setting                        Value and reason
=============================  ===============================================================
``LBP_TIME_RESETS``            1. The flow writes the evaluated SDC once, after synthesis, so
                               the reset paths are timed for the whole run. The resizer
                               buffers the reset tree after placement, before the first
                               timing repair
Reset port of a unit run       Timed with the port delays of section 6.1, because it stands
                               for the output of the reset synchronizer
``CORNERS``                    WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), repaired
                               together. Setup and hold are reported at both
``HOLD_SLACK_MARGIN``          20 ps, to cover the change from the global-route parasitics
                               that the repair sees to the extracted ones of the report
``SETUP_SLACK_MARGIN``         0 ps
``CORE_UTILIZATION``           40%, with ``PLACE_DENSITY`` 0.60, as for synthesis
``MACRO_PLACE_HALO``           2 um on every side, the halo that the RAM wrappers count
                               when they choose a tile
``GDS_ALLOW_EMPTY``            ``fake.*``, because the fakeram and fakeregfile macros have no
                               GDS
``LBP_PORT_REFERENCE``         1 for lbp_vpu_out_queue, lbp_cnp_array, lbp_commit,
                               lbp_edge_mem and lbp_ingest, whose inputs mostly load their own registers
                               directly. Their port delays are timed from the clock pin of
                               one of their own registers, so that the neighbouring
                               registers launch at the clock tree's insertion delay as in
                               the whole design. Timed from the clock port, their hold
                               repair ran out of buffers
``CORE_UTILIZATION`` per run   10% for lbp_commit, whose 4,447 port bits need more pin
                               positions than a 40% die has. 30% for lbp_edge_mem and 25%
                               for lbp_ctx_store, to hold the wider macro halos
``MACRO_PLACE_HALO`` per run   8 um by 2 um for lbp_edge_mem, so that no row between two
                               register files is too short for tap cells, and 3 um for
                               lbp_ctx_store, so that the power grid can strap every channel
                               between its 199 macros
=============================  ===============================================================

The small build is laid out unit by unit. lbp_vpu is laid out by its
submodules, with the posterior plane at the reduced size of
``rtl/lbp_reduced.f`` (two entries a bank), because its 64-position sweep
alone has 97,087 cells (``make synth SYNTH_RUNS=small:lbp_vpu_sweep``, an
earlier run recorded in commit a971d82).
A unit run places its ports around the die, and every port carries the
delays of section 6.1. A path from or to a port is therefore a budget,
as in synthesis. The flow's final report extracts the parasitics with
OpenRCX from the platform's rules, and both corners are timed with them.

6.6 Posterior Write-Back Adder
------------------------------

Every entry of a posterior bank adds its own R' - R at write-back
(section 5.3). Only one entry of a bank is written in a cycle, so one adder
per bank, with a select of the addressed entry's D at WB, could replace
the 16 adders.
One adder per bank would be kept if, in both builds, it lowered the area of
lbp_vpu, the worst slack of the paths that start at the WB entry and step
registers stayed at least 222 ps (a tenth of the period), and the worst
slack of the posterior entries (section 6.3) fell by no more than 20 ps.
Section 5.3 describes the structure that the rule selects.

The figures of ``make synth`` are listed in the following table. The WB
path slack is the worst slack that ``make synth`` reports from the WB entry
and step registers of lbp_vpu. With one adder per entry that path ends at
the D flip-flops, and with one adder per bank at the interlock term
(``vpu_hazard_hz``) through the pre-check's write term. The path from those
registers into D then has 1,233.0 ps of slack in the small build, 970.0 ps
after the clock edge, within the rule above (``report_checks``
from the WB registers to D on the netlist of the same run).

=====================  =====  =======================  ==================  ==================  ===================  ==================
Structure              Build  Run                      Cells of lbp_vpu    Area (um2)          Entries slack (ps)   WB path slack (ps)
=====================  =====  =======================  ==================  ==================  ===================  ==================
One adder per entry    Small  Whole build, 8f7d15c     613,792             73,125              250.1                1,325.3
One adder per entry    Small  Unit lbp_vpu, earlier    598,695             71,814              229.5                1,292.0
One adder per entry    Large  Unit lbp_vpu, 8f7d15c    2,478,769           286,496             111.1                1,285.3
One adder per entry    Large  Unit lbp_vpu, earlier    2,479,296           286,536             205.7                Not measured
One adder per bank     Small  Unit lbp_vpu, earlier    525,079             64,437              267.8                1,219.7
One adder per bank     Large  Unit lbp_vpu, earlier    2,167,881           256,222             19.2                 1,077.0
=====================  =====  =======================  ==================  ==================  ===================  ==================

The rows marked 8f7d15c come from the default ``make synth`` on commit
8f7d15c (section 6.3). The rows marked earlier come from the runs on
which the structure was chosen, all made before commit c0e18c4 restored
one adder per entry. The earlier large row with one adder per entry
comes from the default run recorded in commit 108887e.

The small unit rows come from ``make synth SYNTH_RUNS=small:lbp_vpu`` on
each structure, and both keep 44,346 flip-flops and 8 macros. One adder per bank
takes 73,616 cells and 7,377 um2 (10.3%) off the small lbp_vpu, and the
entries' worst slack rises from 229.5 ps to 267.8 ps. In the large build
(``make synth SYNTH_RUNS=large:lbp_vpu``) it takes 311,415 cells and
30,314 um2 (10.6%) off the earlier lbp_vpu, but the entries' worst slack
falls from 205.7 ps to 19.2 ps, on a path from the UPDATE sweep's entry
register, and the worst slack of the unit falls from 126.9 ps to
-204.7 ps, on the path from the ``sch_valid_out`` port to the OUT queue.
The rule therefore rejects one adder per bank, and the RTL keeps one
adder per entry.

On commit 8f7d15c the large lbp_vpu with one adder per entry has its
entries' worst slack at 111.1 ps, 94.6 ps below the earlier run. The
19.2 ps of the one-adder bank is 91.9 ps below that, so the rule's
outcome is the same against this run. The unit's worst slack on commit
8f7d15c is -204.7 ps, the same figure as that of the one-adder bank, on
the path from the ``sch_valid_out`` port to the OUT queue's bypass data
registers (section 6.3).

A single bank, synthesized alone at the sizes of the small build
(``make synth SYNTH_RUNS=small:lbp_vpu_bank:part``, the runs recorded in
commit bf42f12), has the figures listed in the following table. Both keep
560 flip-flops, which take 206 um2.

=====================  ========  ===========
Structure              Cells     Area (um2)
=====================  ========  ===========
One adder per entry    7,078     843
One adder per bank     5,827     716
=====================  ========  ===========


7. Code Table Path
==================

7.1 Context store
-----------------

Each context holds the geometry, the segment words, the group
descriptors, the priors and the observable table. The loader writes only
the shadow context and the readers read only the active one. The segment
and descriptor RAMs are single-port, one set per context. The prior and
observable RAMs are one-read one-write arrays that hold both contexts, the
context being the top address bit, so a read of the active context and a
loader write of the shadow context never meet on one address and need no
bypass. Every segment RAM and the prior RAM take the context select from
a register copy of their own, so no select or address mux drives the pins
of more than one RAM. The store registers every segment write, in one copy
of the address and word for each pair of lanes, and makes it a cycle after
the loader presents it. The arrays are listed in the following table.

==============  ============================  ====================  ====================
Array           Word, depth                   Small build macros    Large build macros
==============  ============================  ====================  ====================
Segment words   One per lane and context,     fakeram7_256x32       fakeram7_256x32
                SEG_W x 512
Descriptors     One per context, 3 x 512      Flip-flops            Flip-flops
Priors          512 bits x 2 STEPS            fakeregfile_32x46     fakeregfile_128x64
Observables     13 groups of 320 bits         fakeregfile_32x46     fakeregfile_128x64
                x 2 STEPS
==============  ============================  ====================  ====================

An observable group holds five consecutive words of a sweep step in the
order of the table image, so group g holds the masks of positions 5g to
5g + 4 and group 12 holds positions 60 to 63 and the commit flags. The
65 words of a step (4,160 bits) fill 91 tiles of fakeregfile_32x46 in the
small build and 65 tiles of fakeregfile_128x64 in the large build.

7.2 Loader writes
-----------------

The loader writes the observable table at most one 64-bit word a cycle
(``ldr_obs_wr``, ``ldr_obs_step``, ``ldr_obs_pos``). The table image has
no position field, so the loader takes step and position from the word's
offset in its in-order parse, whose counters restart at every load. The
positions of a step therefore arrive in ascending order, all of one step
before the next, with the commit flags as position 64. The RAM wrapper
writes whole words, so the store gathers the first four words of a group
in registers, each in the slot that its position names, and writes the
group word in the cycle after the word of its last position arrives. A
load that stops part way leaves at most a partly gathered group, which
no write ever uses, and the next load starts again at position 0. The
priors need no gather, because the loader delivers a whole step of 512
bits in one write. Every group RAM has its own registered write enable
and address, so no register drives more than seven macro address pins.

7.3 Observable reads
--------------------

``cmt_obs_rd`` and ``cmt_obs_step`` lead the read by one cycle. The store
registers them, with one copy of the address for every group RAM, reads
in the next cycle and returns ``ctx_obs_mask`` and ``ctx_commit_flags``
in the cycle after that. The commit unit drives them from the next state
of its sweep counter, so its best-bit read and the mask read are made in
the same cycle and both words return together. The observable data is
defined only in the cycle after the read. ``cmt_ctx_busy`` is high
in the cycle of every request, so no swap can change the active context
between a request and its read.
