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

The localized OSD post-processor of section 8 adds one more unit,
lbp_osd, which ``lbp_top`` instantiates in both builds. Its top module is
the sequencer, and its column selector, index writer, row collector,
elimination array, solver and metric are modules of their own
(``lbp_osd_select`` to ``lbp_osd_metric``, section 8.12).

The submodules of the units are listed in the following table. Units not
listed have none besides the RAM wrappers, and each of the six units that
form the stall holds one ``lbp_stall`` (section 6.7).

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
lbp_osd         lbp_osd_select, lbp_osd_index, lbp_osd_collect,
                lbp_osd_eliminate, lbp_osd_solve, lbp_osd_metric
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
TF     0         Segment table and descriptor read at ``sch_addr_tf``, enabled by the issue
                 terms of section 6.7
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
from PC to WB it drives ``sch_valid_X`` and ``sch_ctl_X``, the control
word of the segment in that stage, with the fields of ``lbp_defs.vh``: mode
(ITER, EVAL, OUTPUT), FIRST_IT, GRP_FIRST, GRP_LAST, PASS_LAST, LAYER_END,
FLOODING, ITER_START, ITER_END and LAYER_START. At DEC it drives
``sch_valid_dec`` and ``sch_mode_dec``, the mode field of its DEC
register. GRP_LAST is the
descriptor's GROUP_LAST bit, and the last address of every walk carries it
as well, so a table without a final GROUP_LAST still drains. LAYER_END is
the descriptor's LAYER_LAST bit, taken only on an address whose descriptor
also has GROUP_LAST. ITER_START and ITER_END mark addresses 0 and
L_IT - 1 of an ITER pass, and LAYER_START marks ITER_START and every
address after a LAYER_END (section 5.2). The group bits of the DEC
control word, which stays inside the scheduler, are combinational copies
of ``ctx_desc_dec``, and every
later control word is registered. In a layered run PASS_LAST is set on the ITER_END
address of every iteration, so the units that count per pass count per
iteration. ``sch_addr_pc`` and ``sch_addr_wx`` carry the
segment address in PC and WX. The scheduler has no HZ or WB address
register. A checker or proof that needs the address at HZ or WB registers
its own copy of the PC or WX address. The FN and WX control words are read
only by the bound checkers and the proofs, and ``lbp_top`` leaves them
open.

Segments of every mode pass TF, DEC, PC, HZ and RX. The valids of CN1,
CN2, FN, OUT, WX and WB are raised for ITER and MARK segments only (MARK
passes are those of section 8.3). Bit-mode segments (EVAL, OUTPUT and
SCAN) end at RX, where the checker takes their bits.

The stall freezes TF, DEC, PC and HZ. Every unit that uses it forms it as
a net of its own, ``sch_stall`` (section 6.7). The segment at HZ then
makes no read and RX receives a bubble. Registers in those stages hold
while it is high. The HZ reads happen in a cycle with ``sch_valid_hz``
high and ``sch_stall`` low. In the flooding order the interlock never
stalls, and only the collector hold of a SCAN pass can (section 8.3).

``sch_valid_fn`` is high in the cycle after CN2 of an ITER group's last
segment. ``sch_valid_out`` pops the oldest segment from every OUT queue.
``sch_valid_out_early`` is the next state of ``sch_valid_out`` and leads it
by one cycle. lbp_vpu, lbp_edge_mem and lbp_cnp_array pop their wide
queues and load their wide registers at OUT and WX from registered copies
of their own (section 6.4). Every copy is control state with the
asynchronous reset to 0 of ``sch_valid_out``, from the same block reset. A
copy loaded from the early valid therefore equals ``sch_valid_out`` in
every cycle, reset included, and a copy loaded from an OUT copy or from
``sch_valid_out`` equals ``sch_valid_wx``. Bound checker assertions compare
every copy with the scheduler's valid.

The scheduler pops a segment only once its group has passed FN and every
older segment has left, at most one a cycle, so write groups equal read
groups and each bank sees at most one write a cycle. The scheduler counts
every segment from its issue at TF until it retires (at WB for ITER and
MARK, two cycles after RX for the bit modes) and issues none while 64 are
counted. No more than 64 segments are therefore ever between HZ and WB, so
every queue of section 2.5 is 64 entries deep.

A pass starts on ``leg_pass_req``, or on ``osd_pass_req`` while
``leg_osd_active`` is high (mode ITER, EVAL or one of section 8.3 over the
iteration section), or on ``cmt_pass_req`` (mode OUTPUT over the commit
section). ``sch_pass_start`` is high in the cycle the first address
is at TF. ``sch_pass_done`` pulses once the pass has finished: for ITER and
MARK one cycle after the last WB, and for bit modes three cycles after the
last RX. A bank conflict (``emem_conflict``) or a watchdog stops the issue,
lets the issued segments finish, and ends the pass with ``sch_pass_abort``
and ``sch_abort_code``. In the cycle after the stop, the youngest issued
segment is marked GRP_LAST and PASS_LAST, so a group cut short still
reaches FN and drains. When that segment has already left CN2, the marks go
to the tail of the control queue and the stop raises FN for the open group
itself. From the cycle after the stop, the interlock no longer stalls, so
no issued segment can wait for a write that will never come.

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
emem_slot_bank_hz              HZ      Bank of every slot, registered by lbp_vpu for RX
emem_slot_valid_rx             RX      Slot valid of every slot
emem_r_rx                      RX      Stored R of every slot, zero when FIRST_IT
vpu_bit_rx                     RX      Snapshot (layered ITER), sign of P (flooding ITER),
                                       candidate (EVAL) or best (OUTPUT) bit, defined only
                                       where emem_slot_valid_rx is set
chk_syn_bit_rx                 RX      Syndrome bit of each lane's row
vpu_q8_cn1                     CN1     sat8(Q) of every slot, defined only while
                                       sch_valid_cn1 is high
cnp_r_out                      OUT     R' of every slot of the popped segment
emem_bank_wr_en/lane/entry_wx  WX      Write routing of the segment in WX
=============================  ======  =========================================================

``chk_unsat`` and ``chk_fold`` are final when ``sch_pass_done`` pulses.
They hold until the first segment of the next pass of the same kind
reaches DEC, where ``chk_unsat`` is cleared by an ITER, EVAL, MARK_NEAR or
SCAN pass and ``chk_fold`` by an OUTPUT pass.

2.4 Edge memory
---------------

The message store is one two-port RAM per lane, one 64-bit word per
segment address of the iteration section. It is read at HZ and written at
WB. Every lane has its own read and write address registers. The read
address is loaded from ``sch_addr_pc`` in every cycle with ``sch_stall``
low, and the write address from ``sch_addr_wx`` in every cycle, so they
hold the addresses of the segments at HZ and WB. The copies are kept as
separate flip-flops, because in the large build one net to the address
pins of all 32 lane RAMs and to their same-address bypass cannot meet the
clock. The write enable of every lane RAM is ``sch_valid_wb``, one pin a
lane (section 6.4), gated with a register that holds whether the last
segment at DEC was an ITER segment. A pass starts only after the last
write-back of the one before, so that register gives the mode of every
segment at WB, and a MARK pass leaves the store as it was.

The write routing of every ITER and MARK segment waits in a queue from HZ
to OUT, read in the cycle its segment is popped and used at WX. The queue
is one RAM per plane, and its enables come from registers of each plane,
so that no single register drives the enable pins of every queue macro.
The port net ``sch_valid_hz`` and the unit's stall net load one gate per
plane. The push moves the write pointer and the pop the read pointer, and
both move the count. The enables are set as follows:

* The write enable carries the write-back bit (ITER or MARK) of the segment
  from ``sch_mode_dec`` through PC to HZ and is gated with ``sch_valid_hz``
  and ``sch_stall``. A push therefore happens exactly in an HZ cycle with
  ``sch_valid_hz`` high, ``sch_stall`` low and mode ITER, MARK_NEAR or
  MARK_FAR in ``sch_ctl_hz``.
* The read enable is set in every cycle that starts with at least one
  segment in the queue. A popped segment was pushed at least five cycles
  before its pop, so its read is always enabled, and a read without a pop
  is ignored.

The bank write enables at WX are gated with a WX copy of the valid in
each plane, loaded from ``sch_valid_out``. R' of the popped segment passes
through a WX and a WB register to the write data of the lane RAMs, and
every lane loads its own word of both under a pair of its own registers.
The OUT copy is loaded from ``sch_valid_out_early`` and the WX copy from
the OUT copy.

2.5 OUT and Route Queues
------------------------

Two queues hold every ITER and MARK segment until OUT pops it. The OUT
queue of ``lbp_vpu`` takes R of the segment at CN1, and the route queue of
``lbp_edge_mem`` takes its write routing at HZ. Both are 64 entries deep,
the depth of the flight limit, and both pop in the cycles with
``sch_valid_out`` high. A table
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

The OUT queue is built as one queue per plane. The queue of plane p holds
slot p of every lane (64 bits in the small build, 256 in the large), with
its own pointers, counter and RAM wrapper. Every plane queue pushes at CN1
in the same cycles, and its pop is a register of its own plane, loaded
from ``sch_valid_out_early`` and kept apart from the other planes' copies.
The same register gates the load of that plane's slots into the WX step
register. The plane queues therefore hold the same number of segments and
show a head in the same cycles, and they behave as one queue of the full
width. A pop never finds its queue empty, because the scheduler pops only
segments that have passed FN.

In an ITER pass every segment in flight is at TF, DEC, PC or HZ, in the
route queue, or at WX or WB, so at most 4 + 36 + 2 = 42 segments are in
flight, and the flight limit of 64 is never reached. The throttle acts,
and the queues can fill, only with a group longer than 32 addresses. Such
a table breaks the rules of the Interface Specification, section 5.4, and
the 64-entry depth still keeps the queues from overflowing. With a group
of more than 64 addresses the flight limit stops issue before the group's
last address, so no segment of the group reaches FN. The watchdog then
stops the pass, the stop marks the tail of the control queue as the
group's last segment and raises its FN, the issued segments drain, and
the job ends with a watchdog error record. Both bounds are reached when
two groups of 32 addresses issue back to back.

Three more queues of the same depth hold a part of the same segments.
The control queue of ``lbp_sched`` and the segment queue of
``lbp_cnp_array`` are written at CN2. The control queue pops on
``sch_valid_out`` and the segment queue on a copy of its own. The row
queue of ``lbp_cnp_array`` is written at FN, one entry a group, and pops
under a second copy with the segment that carries GRP_LAST. Every segment
in the first two is also in the OUT queue, and every group in the row queue still has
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

The post-processor adds the KEY and APPLY operations (section 8.4).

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
INIT sweep ahead of the window, takes it in its ready state (ready falls
the next cycle), runs the legs and selection, and reports
``leg_win_done`` with the window's summary. A window that the
post-processor takes is reported when lbp_osd hands it back
(section 8.1). The commit unit starts the
OUTPUT pass over the commit section (not for the last window, and not when
L_CM is zero) and the observable sweep in the same cycle. Once both have
ended and the record stage is free, it pulses ``cmt_win_release``. The
ingest frees the window buffer and, with ``cmt_fold_apply``, XORs
``chk_fold`` into the next window. After the
release of a window that is not the job's last, the leg controller starts
the next INIT sweep. The record leaves on the result stream, and
``cmt_win_done`` pulses in the cycle after its last beat is accepted.
``cmt_job_done`` ends the job after the last record.

A window that arrives with ``ing_win_error`` is taken in the preparation
state as well and reported at once by an error record. A pass that ends
with ``sch_pass_abort`` makes the leg controller report the window as an
error. When the aborted pass is the commit unit's own OUTPUT pass, the
commit unit turns the window's record into the error record itself,
applies no fold and releases the window with the end of the job.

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
cycles before it is counted, one in the ingest, which registers
``ing_in_stall``, and three in the host. A job's input stall count
therefore closes exactly with that acceptance.

The leg controller and the commit unit raise ``leg_ctx_busy`` and
``cmt_ctx_busy`` in every cycle in which they, or a pass or sweep they
started, may read the active context, from the cycle of the first read
request. The commit unit also reads L_CM in the cycle of ``leg_win_done``.
The swap request is ``host_swap_pending``, held back while
``host_job_running`` is high and ``ctx_geom_match`` is low. The context
store swaps only in a cycle where the swap request is high,
``leg_ctx_busy``, ``cmt_ctx_busy`` and ``leg_win_done`` are low and the
shadow context is valid. The leg controller never starts an INIT sweep or
takes a window while the swap request is high, and a request that arrives
after the INIT sweep of a window not yet taken makes it run the sweep
again. A CAPTURE waits while ``cmt_dump_busy`` is high, because the dump
reads the array that the next capture would overwrite.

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
* The watchdog counts holds, which are interlock stalls, throttled issues
  and the collector holds of a SCAN pass. The posterior unit checks the
  interlock only for layered ITER segments, so an evaluation pass never
  stalls. Its segments retire two cycles after RX, so at most seven are in
  flight against the limit of 64, and the issue is never throttled.

The assertion a_eval_no_abort of the controller's bound checker checks in
every simulation that no evaluation pass aborts, beside a_settings_range
and a_settings_stable for the host's terms.

The preparation state starts the INIT sweep in the first cycle without a
swap request in which the sweeper and the scheduler are idle.

The sweeper has always drained when the state is entered. The last step
of a window's own sweeps is a leg-end step, and ``sel_done`` follows it
five cycles later, because the selector decides only after the step has
left its weight pipeline. ``leg_win_done`` follows one cycle after
``sel_done``. The release comes at the earliest in the cycle after
``leg_win_done``, and the state is entered one cycle later, eight cycles
after the last step. A job start comes later still, after
``cmt_job_done``. The drain ends LBP_SWEEP_LAT (4) cycles after that step,
so the INIT sweep could start three cycles earlier than it does. Even a
selector that answered in
the cycle after its request would leave the state entered exactly when
the drain has ended, which is the case that the proof of p_prep_quiet
covers.
The APPLY sweeps of lbp_osd do not pass through the sweeper.

The scheduler can still be busy, because the commit term of the following
table lets the commit unit release a window while its OUTPUT pass runs.
The commit unit of the whole design releases only after the OUTPUT pass
and the observable sweep have ended, but the leg controller does not rely
on it. The wait then holds the INIT sweep until the cycle after
``sch_pass_done``. The proof of p_prep_quiet drives ``sch_busy`` only from
the controller's own passes, so it does not cover this case.

The prep_wait case of the engine control test
(``bash dv/scripts/run_unit.sh engine_ctrl``, run by ``make test-unit``)
runs both situations. A window that converges in its first iteration
and is released one cycle after ``leg_win_done`` without an OUTPUT pass
enters the state eight cycles after its last leg-end step and starts the
INIT sweep at once. A window released in the cycle of its OUTPUT pass
request is held in the state until the pass has ended, and its INIT sweep
starts two cycles after ``sch_pass_done``. The case fails if the window
without a pass is held, if the other is not, or if a cycle count differs.
The cover point c_prep_wait of the testbench counts the cycles in which
the wait holds the sweep back. The checker's a_sweep_start_quiet checks in
every simulation that each sweep of the controller starts
LBP_SWEEP_LAT + 2 cycles or more after its previous step and with the
scheduler idle. The APPLY sweeps of lbp_osd are not on the controller's
ports, and the check does not see them. While the controller
waits in the state for a swap, nothing starts a pass or a sweep, because
the commit unit requests its pass only on a report.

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
Window take (proved)                   The take that lbp_ingest forms from
                                       ``leg_take_ready``, ``leg_take_error``, the
                                       window flags and the swap request equals the
                                       controller's own in every cycle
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
                                       of that pass. In layered order only a converged
                                       leg raises ``leg_capture_arm``
Post-processor (assumed)               ``host_cfg_osd_enable`` low and every net from
                                       lbp_osd idle, except in the hand-over proof. There
                                       the enable holds for the job, the nets are free,
                                       lbp_osd requests one selection at a time and hands
                                       the window back only after it, and the selector
                                       never answers in the cycle of the request
No hand-over (proved)                  With the post-processor disabled, no
                                       ``leg_osd_start`` or ``leg_osd_active``, and OSD
                                       code 0 in every report
Hand-over (proved)                     ``leg_osd_start`` exactly after the last leg's
                                       selection with ``sel_found`` at 0 and the
                                       post-processor enabled. From then to the
                                       hand-back ``leg_osd_active`` and ``leg_ctx_busy``
                                       are high and the controller's own pass, sweep
                                       and selection requests are idle. The
                                       report follows ``osd_done`` with its code, or
                                       ``osd_abort`` as an error record with OSD code 0,
                                       in the next cycle and at no other time. A window
                                       not handed over reports OSD code 0
=====================================  ==================================================

The proofs of the legs run with the post-processor disabled. The hand-over
is also checked in simulation by the controller's bound checker and by the
engine_ctrl testbench, whose stand-in for lbp_osd makes one APPLY sweep and
one selection and makes no pass.

4.2 Memory-strength lanes
-------------------------

``lbp_lfsr_lanes`` makes the draws of the Interface Specification, section
4.6, for the 64 sweep positions. It is seeded by the window take, draws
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

The worst path of every run starts at the swap request input and ends at
the window take output of those commits, outside the lanes. Both are
internal nets of the controller in the current RTL (section 6.7). The
worst path into a strength register has 865.3 ps of slack in the small run
on c566c3d.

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

After the last leg of a window, D holds the post-processor's marks and
local column index until the next INIT sweep (section 8.2).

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
                       which carries the WX valid
Entry           4      The bank's ``emem_bank_wr_entry_wx``        None
Step            9      R' - R of the lane named by                 None
                       ``emem_bank_wr_lane_wx``
==============  =====  ==========================================  ===========

The write enable is reloaded in every cycle, so a bank that no lane writes
takes 0 even while its entry and step registers still hold an earlier
write. Only the write enable selects the write terms below and decrements
COUNT. It is high only in a WB cycle, because WB follows WX by one cycle
with no hold, so a WB valid would add nothing to it. The entry and step
registers load under the WX copy of the valid of their own plane, are
used only under the enable and need no reset.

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
the bank check cannot see. The post-processor's SCAN pass adds a hold of
its own, which lasts at most LANES - 1 cycles (section 8.3).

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
commit 8f7d15c. Its RTL differs from the current RTL by a register slice
module (``lbp_reg_slice``) that no unit instantiated, by the OUT pop, by
the strength lanes of the leg controller (section 4.2), by the
post-processor's changes to the units (section 8.12) and by the unit port
paths (section 6.7). The pop has
since been moved onto registered copies, with one OUT queue per plane
(sections 2.5 and 6.4), so the figures of this section for the OUT queue
and the OUT and WX registers do not time the current RTL. The
lbp_leg_ctrl rows come from the unit runs
``make synth SYNTH_RUNS=small:lbp_leg_ctrl`` and ``large:lbp_leg_ctrl`` on
commit c566c3d, in which the ports carry the budgets of section 6.1. The
Whole and Sum rows were not rerun and still count the earlier leg
controller, which had 46,543 cells (2,689 flip-flops, 5,730 um2) in the
whole small build and 47,064 cells in the large unit run. Every other
commit named in this section also predates the last two changes, so no
figure here times the terms that section 6.7 has each unit form from its
neighbours' registers. Those are timed by the unit runs of section 6.7.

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

The OUT pop has since moved onto registered copies of
``sch_valid_out_early`` (section 6.4), and no unit has the
``sch_valid_out`` port any more. On that RTL (commit 955809e) the large
build meets 450 MHz. The unit run ``make synth SYNTH_RUNS=large:lbp_vpu``
has 2,489,640 cells, 166,058 flip-flops, 32 macros and 288,547 um2, and a
worst setup slack of 206.3 ps, into a posterior entry from the sweep's
step register. The whole large build,
``make synth SYNTH_RUNS=large:lbp_top``, has 3,009,636 cells, 222,174
flip-flops, 615 macros and 539,860 um2, and a worst setup slack of
176.2 ps, on a path from the sweep step register of lbp_vpu to the SW2
register ``part_sw2_q`` of lbp_sol_select. The per-unit slack of the
whole run is listed in the following table. Slack is the worst setup
slack of the paths that end in the unit.

==============  =========  ===========  ======  ===========  ==========
Unit            Cells      Flip-flops   Macros  Area (um2)   Slack (ps)
==============  =========  ===========  ======  ===========  ==========
lbp_host        8,911      1,772        0       1,326        830.3
lbp_loader      5,623      1,513        0       982          812.3
lbp_ctx_store   55,763     11,927       457     160,719      1,347.2
lbp_ingest      33,612     4,749        1       4,839        977.1
lbp_sched       6,300      957          0       835          1,269.3
lbp_edge_mem    148,122    23,775       104     47,449       347.5
lbp_vpu         2,476,457  166,058      32      286,890      202.1
lbp_cnp_array   84,115     6,754        21      15,081       858.2
lbp_synd_check  148,368    2,612        0       16,164       1,059.6
lbp_leg_ctrl    24,357     720          0       3,077        811.5
lbp_sol_select  3,834      180          0       494          176.2
lbp_commit      14,169     1,155        0       2,004        1,285.2
lbp_top itself  5          2            0       1            1,209.2
Whole           3,009,636  222,174      615     539,860      176.2
==============  =========  ===========  ======  ===========  ==========

In the whole run the OUT queue paths have 1,208.4 ps, OUT (R' - R)
754.0 ps and the posterior entries 202.1 ps. The earlier whole large build
(recorded in commit 5b70bb5, with 179.0 ps) predates the changes of the
posterior banks and of the OUT pop, and no longer stands for the RTL.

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
lbp_commit      Observable read enable and step                One per group RAM of lbp_ctx_store
                                                               (section 7.3)
lbp_ctx_store   Context flags of the observable reads          One per group RAM (section 7.3)
lbp_ctx_store   Context select of the segment and prior RAMs   One per lane RAM and one for priors
lbp_ctx_store   Segment write address and data                 One per pair of lanes
lbp_edge_mem    Message store read and write address           One per lane (section 2.4)
lbp_edge_mem    Route queue write and read enable              One per plane (section 2.4)
lbp_edge_mem    Bank write enables at WX                       One per plane (section 2.4)
lbp_edge_mem    Load enables of the R' registers at WX and WB  One per lane (section 2.4)
lbp_cnp_array   Segment queue and row queue pops               One per queue
lbp_vpu         OUT queue pop and WX step load enable          One per plane (section 2.5)
lbp_vpu         WB write enable, entry and step load enable    One per plane
lbp_vpu         Pass kind at OUT (mark step select)            One per plane (section 8.3)
lbp_vpu         SCAN decode at HZ and RX                       One per plane (section 8.3)
lbp_vpu         Index write entry and column                   One per plane (section 8.2)
==============  =============================================  ==================================

The OUT and WX valids cross from lbp_sched into wide registers of
lbp_vpu, lbp_edge_mem and lbp_cnp_array. ``sch_valid_out`` was the worst
path of the large build, because one net loaded the 2,048 bypass data bits
of the OUT queue's RAM wrapper, the 2,304 bits of the WX step register and
the 2,048 bits of the R' register of lbp_edge_mem. The rows of lbp_vpu,
lbp_edge_mem and lbp_cnp_array above take ``sch_valid_out_early`` at the
unit's port and register it, so that neither ``sch_valid_out`` nor
``sch_valid_wx`` drives a wide load in those units. Every copy is reset to
0 asynchronously by the block reset, as ``sch_valid_out`` is. The two
copies of lbp_cnp_array are the read enables of the segment and row
queues' RAM wrappers and load their head and bypass registers, 517 and
768 bits wide in the large build (the row queue carries the row flag of
section 8.3). No synthesis run has timed them yet.
In the large build each plane copy of lbp_vpu loads the 256 bypass data bits of its OUT queue's RAM wrapper and
288 bits of the WX step register. In the unit run of the large lbp_vpu on
commit 6e1c4ff (``make synth SYNTH_RUNS=large:lbp_vpu``) the OUT queues
have a worst setup slack of 1,046.5 ps, against -204.7 ps with one queue
and the port on every load (section 6.3). The unit meets 450 MHz with a
worst setup slack of 206.3 ps, on a path from the sweep's step register
to a posterior entry, and has 2,489,640 cells, 166,058 flip-flops, 32
macros and 288,547 um2.

The following loads keep the scheduler's net:

* ``sch_valid_out`` in lbp_edge_mem drives the route queue's read pointer
  and, with the push, its counter, and the D inputs of the plane WX
  copies. The push drives the write pointer.
* ``sch_valid_out`` in lbp_sched drives the control queue's read pointer,
  the ready counter, the OUT address and the WX valid.
* ``sch_valid_wb`` drives the write enables of the lane RAMs of
  lbp_edge_mem, one pin a lane.
* lbp_cnp takes ``sch_valid_out`` only for its bound checker, and
  lbp_cnp_array only to pass it on to lbp_cnp and to its own checker.

``sch_valid_hz``, ``sch_valid_rx`` and the stall also load wide
registers of lbp_vpu (the HZ read registers and the CN1 registers). In the
unit run of the large lbp_vpu on commit 91d0e70, which forms the stall
itself from its hazard register and two scheduler flip-flops (section
6.7), the interlock terms at PC have 423.5 ps of setup slack and the unit
96.1 ps, on the path from the sweep's step register to a posterior entry.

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
``build/pnr/BUILD`` and runs on ``PNR_CORES`` cores (default 3). After
synthesis ``syn/port_paths.tcl`` reads the run's constraints and, for a
unit of lbp_top, fails the run on a path from an input port to an output
port that section 6.7 does not permit, and nothing is laid out then.
``PNR_STEP=ports`` stops every run after this check.
``syn/pnr_signoff.tcl`` runs at the end of the final report, after
extraction, and writes the clock period, the timing of both corners, the
number of unconstrained endpoints and ports, the routed nets, the cell
counts and the area to ``6_lbp_signoff.txt`` in the run's report folder.
``syn/pnr_report.py`` reads that file and the detailed router's log of
every run whose flow finished, prints the summary table to
``build/pnr/summary.txt`` and fails on a missing report or line, a clock
slower than 450 MHz, an unconstrained endpoint or port, an unrouted net,
a router DRC violation or negative slack. The final report is made again
in every run, and a run whose netlist is older than any file under
``rtl/`` or the flow settings starts again from synthesis. Without
``PNR_RUNS`` the script first checks that every unit of lbp_top has a run
of its own or, for lbp_vpu and lbp_osd, a run of each of their laid-out
submodules, and fails before any flow starts otherwise.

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
``LBP_PORT_REFERENCE``         1. The port delays of a unit with a register are timed from
                               the clock pin of one of its own registers, so that the
                               neighbouring registers launch at the clock tree's insertion
                               delay as in the whole design. Timed from the clock port, the
                               hold repair of lbp_vpu_out_queue, lbp_cnp_array, lbp_commit,
                               lbp_edge_mem and lbp_ingest runs out of buffers. A unit with
                               no register is timed against a virtual clock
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
alone has 97,087 cells (``make synth SYNTH_RUNS=small:lbp_vpu_sweep``,
recorded in commit a971d82).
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


6.7 Unit Port Paths
-------------------

Every unit run gives each port 30% of the period for the unit on its far
side (section 6.1). That budget bounds a path only where the path crosses
one unit port between two registers. No unit that ``lbp_top`` instantiates
therefore has a path from an input port to an output port, with one
exception: ``rst_n`` reaches the ready outputs of the block's AXI ports
(``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``m_axi_rready`` and ``s_syn_tready``) through one gate, and lbp_rst_sync
asserts its output from ``rst_n`` through the clear pins of its
flip-flops. In the whole design that input is the output of the reset
synchronizer's flip-flop and the ready is a port of the block, so such a
path also has a register at each end and crosses no other unit. A term
that combines the outputs of other units is formed in every unit that uses
it, from the register outputs of the units that own its parts, and every
user sees the same value in the same cycle.

The terms formed by their users are listed in the following table.

===========================  =============================  ================================================
Term                         Formed in                      From
===========================  =============================  ================================================
Stall of TF to HZ            lbp_sched, lbp_edge_mem,       ``sch_stall_iter``, ``sch_stall_scan`` (flip-flops
                             lbp_vpu, lbp_synd_check,       of the scheduler), ``vpu_hazard_hz``,
                             lbp_osd, lbp_ctx_store         ``osd_hold_hz``, by the module ``lbp_stall``
Table read at TF             lbp_ctx_store, lbp_sched       ``sch_issue_free``, ``sch_issue_decide``,
                                                            ``sch_issue_id``, ``chk_iter_fail``,
                                                            ``chk_iter_id`` and the stall
Pass request and mode        lbp_sched                      ``leg_pass_req``, ``leg_pass_mode``,
                                                            ``leg_osd_active``, ``osd_pass_req``,
                                                            ``osd_pass_mode``
Sweep command                lbp_vpu, lbp_ctx_store,        ``leg_sweep_*_sw0``, ``leg_osd_active`` and
                             lbp_sol_select                 ``osd_sweep_*_sw0``
Selection request            lbp_sol_select                 ``leg_sel_req``, ``leg_sel_unsat``,
                                                            ``leg_osd_active``, ``osd_sel_req``,
                                                            ``osd_sel_unsat``
Snapshot capture             lbp_vpu                        ``leg_capture_arm``, ``host_cfg_flooding``
Swap request                 lbp_ctx_store, lbp_leg_ctrl,   ``host_swap_pending``, ``host_job_running``,
                             lbp_ingest                     ``ctx_geom_match``
Window take                  lbp_leg_ctrl, lbp_ingest       ``leg_take_ready``, ``leg_take_error``,
                                                            ``ing_win_ready``, ``ing_win_error`` and the
                                                            swap request
Context busy for a swap      lbp_ctx_store                  ``cmt_ctx_busy``, ``leg_win_done``
Result-stream stall count    lbp_host                       ``m_res_tvalid``, ``m_res_tready``
===========================  =============================  ================================================

``sch_stall_iter`` and ``sch_stall_scan`` are loaded from the next states
of the pass and HZ registers, so in every cycle
``sch_stall_iter = ~pass_flood_q & (mode == ITER) & valid_hz_q &
~pass_abort_q`` and ``sch_stall_scan = (mode == SCAN) & valid_hz_q &
~pass_abort_q``. ``lbp_stall`` forms ``(sch_stall_iter & (|vpu_hazard_hz))
| (sch_stall_scan & osd_hold_hz)``, which is the stall of section 2.2. The
scheduler's checker compares both flip-flops with their terms in every
cycle. Each unit forms the stall once. The issue terms are formed from
scheduler registers only, so that
``issue_go = (sch_issue_free | (sch_issue_decide & chk_iter_fail &
(chk_iter_id == sch_issue_id))) & ~stall``.

The other outputs are registers or logic of the unit's own registers.
The scheduler sends ``sch_mode_dec`` from its DEC register, because
lbp_edge_mem and lbp_synd_check read only the mode at DEC, and the
descriptor's group bits stay inside the scheduler. lbp_edge_mem sends its
PC, HZ and RX enables, its conflict flag and its RX slot valids straight
from their registers. Each of them is loaded under the same stall and
from the same valid as the scheduler's own valid of that stage, and both
reset to zero, so each is zero while that valid is low, which the edge
memory checker asserts. lbp_vpu keeps its own RX slot-bank register,
loaded from ``emem_slot_bank_hz``, and the read slot's hard-decision bit
is not masked with the slot valid, because lbp_synd_check, its only user,
masks it. lbp_commit sends its observable sweep registers, one kept copy
for each observable group RAM (``LBP_OBS_GROUPS``), and each group of the
context store reads from its own copy with one-cycle copies of the
active-context flags, so that no register drives more than one RAM's
address pins. lbp_ingest registers its input-stall flag, and lbp_host
delays it three stages more.

In the large build lbp_vpu, lbp_edge_mem, lbp_ctx_store, lbp_osd,
lbp_sched, lbp_synd_check, lbp_leg_ctrl, lbp_sol_select, lbp_host,
lbp_ingest and lbp_commit meet 450 MHz at the slow corner before
placement, with the ports at the budgets of section 6.1 (``make synth``
with ``SYNTH_RUNS`` naming them, commit 91d0e70). The smallest slack is
96.1 ps in lbp_vpu, and the others have 206.7 ps (lbp_osd) or more. The
whole small build on the same RTL meets it with 177.6 ps
(``make synth SYNTH_RUNS=small:lbp_top``, commit 9fde80e).

``syn/port_paths.tcl`` finds no path from an input port to an output port
but the permitted ones from ``rst_n`` in every unit of the small build:
in the layout runs (``make pnr PNR_STEP=ports``, commit 06fa0be) for
every unit but lbp_vpu and lbp_osd, and in the unit runs of
``make synth`` for those two and lbp_cnp_array (commit 85dee7e), with
``rst_n`` timed in both. In the large build it finds none in the same
units (``make synth``, commits 83b070d and, for lbp_vpu, 085e151).

What the rule does not cover is a path from a register of one unit
through logic at its output port and then through logic at the input of
the next unit. Each unit run checks only its own side of such a path
against the 30% budget of the other side. Many unit outputs are formed
from the unit's own registers through logic, and no run checks that the
logic on the far side of them stays within its 30%.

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
and address, and its own copies of the read request and the context flags
(section 7.3), so no register drives more than seven macro address pins.

7.3 Observable reads
--------------------

``cmt_obs_rd`` and ``cmt_obs_step`` hold one copy of the commit unit's
sweep valid and step registers for each group RAM (``LBP_OBS_GROUPS``).
Group g is read in every cycle in which its copy of ``cmt_obs_rd`` is
high, at its copy of the step, in the context that was active in the cycle
before, which the store keeps in a one-cycle copy of ``ctx_active_valid``
and of the context select for each group. ``ctx_obs_mask`` and
``ctx_commit_flags`` return in the next cycle. The commit unit makes its
best-bit read in the cycle of the mask read, so both words return
together. The observable data is defined only in the cycle after the
read. The cycle before the first read of a window has ``leg_win_done``
high, and the cycle before every later read has ``cmt_ctx_busy`` high, so
no swap falls between the context taken and the read (section 4).

7.4 Plane placement
-------------------

Slot i of a segment word is wired to plane i (Lynton-BPD Interface
Specification, section 5.4), so a row of weight w needs at least
ceil(w / 8) segments, and exactly that many only when no plane holds more
than ceil(w / 8) of its variables. A plane holds BANKS x 16 variables, 512
in the large build. The table compiler places the columns to meet this
target for every row where its search finds a placement (Lynton-BPD
Verification Plan, section 6.1).

Where every row has a weight w = 8t, the target leaves no slack. Every row
must then hold exactly t variables in every plane, so every plane carries
one eighth of the edges, and with a common column weight d one eighth of
the columns. A window of 4,096 columns also fills the eight planes of the
large build exactly.

For a random code of m such rows over n columns of weight d, the even
placements can be counted in the configuration model, in which the
E = m x w row sockets are matched uniformly to the E column sockets. There
are n! / ((n / 8)!)^8 balanced placements, and each is even with
probability (w! / (t!)^8)^m x ((E / 8)!)^8 / E!. The product is the
expected number of even placements, and by Markov's inequality at most
that fraction of the codes of the model has one. A matrix without repeated
entries is drawn with probability about exp(-(d - 1)(w - 1) / 2), which
raises the bound for such matrices by at most that factor. The figures of
the codes with rows of weight 24 and 32 are listed in the following table,
as base-2 logarithms.

=======================================  ==========  ======  ===========  ===========  ========  ===================
Code (table)                             m x n       w, d    Placements   Probability  Expected  Without repeats
=======================================  ==========  ======  ===========  ===========  ========  ===================
sparse_1024x4096 (large_smoke)           1024x4096   24, 6   12,249       -13,921      -1,672    -1,589
sparse_768x2048_w32 (``w32c12``)         768x2048    32, 12  6,108        -11,484      -5,376    -5,130
sparse_192x512_w32 (weight_limit_rows)   192x512     32, 12  1,507        -2,842       -1,335    -1,089
sparse_768x4096_w32 (``w32``)            768x4096    32, 6   12,249       -11,484      764       876
=======================================  ==========  ======  ===========  ===========  ========  ===================

The count is a bound over the model's codes, not a proof for one matrix.
For the first three tables at most a fraction 2^-1089 of such codes has an
even placement, but the drawn matrix is not shown to be outside it, so
these tables stay a known issue. For ``w32`` the count excludes
nothing. Rows of other weights, as in the random code of ``make perf``
(weights 16 to 32) and the windows of the [[72,12,6]] code (weights 7 and
8 with measurement columns), are not covered by the count either. For
those codes the compiler's search leaves rows above their targets with no
proof either way. The SciPy MILP solver (HiGHS), run outside the make
targets on the placement of two [[72,12,6]] windows (those of
backpressure and fold_job), found neither a placement nor a proof in
600 s each. A planar code of 96 rows of weight 16 over 512 columns
(``codes.planar_sparse(96, 512, 3, "selftest_planar")``), which is built
with an even placement, compiles with 21 rows above their targets
(``compile_window`` on the small build, commit 7683d05, outside the make
targets), so the search can miss a placement that exists.

8. Localized OSD Post-Processor
===============================

This section is the design of the localized ordered-statistics (OSD)
post-processor. It is in the RTL of both builds, where lbp_top holds the
lbp_osd instance and the other units carry the changes of section 8.12.
The unit testbenches osd_core and osd_select test the six blocks of
lbp_osd, osd_seq tests the whole unit, and the top-level cases of the
Lynton-BPD Verification Plan, section 3.10, run it in the small build.

A window whose legs found no satisfying solution is handed to a new unit,
lbp_osd, after its last selection, when the post-processor is enabled and
the best candidate leaves at most OSD_MAX_UNSAT rows unsatisfied. The unit
marks the variables of the unsatisfied rows (radius 1) and of the rows that
hold them (radius 2) in the D field of their posterior entries, chooses up
to 64 of them by flip cost as local columns, and streams the rows that
touch a local column into a GF(2) elimination array. It then solves the
local system for OSD-0 and for the order-1 combination sweep, picks the
correction d of least weight change and writes e + d into the non-best
solution array. An ordinary evaluation pass and selection rank that array
against the best candidate, so a correction reaches the record only through
the same count and weight hardware as the candidate of a leg. The settings,
the record's outcome field, the statistics and the decoding rules are those
of the Lynton-BPD Interface Specification, section on the post-processor.

The work is done by the engine of sections 2 and 3. lbp_osd adds the
column selector, the row collector, the elimination array, the solver and
the metric, and it sequences the passes and sweeps that the other units
run for it.

8.1 Sequence
------------

The steps of a post-processed window are listed in the following table.
Each starts after the one before it has ended, so no two passes, sweeps
or index writes of the post-processor meet.

====  ==================  ==============  ===================================================
Step  Name                Engine          Work
====  ==================  ==============  ===================================================
1     Hand-over           lbp_leg_ctrl    After the last ``sel_done``, start lbp_osd
2     MARK_NEAR pass      lbp_sched       Count the rows of U, set NEAR on their variables
3     MARK_FAR pass       lbp_sched       At radius 2, set FAR on the variables of rows
                                          that hold a NEAR variable
4     Histogram sweeps    lbp_vpu (KEY)   Coarse, middle and fine histograms of the key
                                          value, giving the threshold T and the quota Q
5     Count sweep         lbp_vpu (KEY)   Number of kept keys of every sweep step
6     Pick                lbp_vpu (KEY)   One read a kept key, inserted into the sorter
7     Index writes        lbp_vpu         LOCAL and INDEX of every local column, by ID
8     SCAN pass           lbp_sched       Local rows and r_c into the elimination array
9     Drain               lbp_osd         Last row through the 64 stages
10    Free columns        lbp_osd         The first OSD_CS_ORDER non-pivot columns
11    Back substitution   lbp_osd         1 + OSD_CS_ORDER solutions at once
12    Metric and choice   lbp_osd         Weight change of every solution, least one kept
13    APPLY sweep         lbp_vpu         Non-best array = e + d, its weight summed
14    Evaluation          lbp_sched       EVAL pass over the non-best array, selection
15    Hand-back           lbp_leg_ctrl    The window is reported
====  ==================  ==============  ===================================================

Steps 2 and 3 give the residual and the neighborhood, steps 4 to 7 the
local columns, steps 8 and 9 the local system and its elimination, steps
10 to 12 the candidates, and steps 13 and 14 apply and check the
correction. lbp_osd sequences them with one state a step, and each step is
a pipeline that takes a key, a row, a visit or a candidate every cycle.
Steps 4 to 6 run inside the column selector and steps 10 and 11 inside the
solver, so each of the two groups has one sequencer state.

The leg controller hands a window over when ``sel_done`` ends its last leg
with ``sel_found`` at 0 and the post-processor enabled. It enters a new
state, ST_OSD, in place of the report, and pulses ``leg_osd_start``. While
it is in ST_OSD, it raises ``leg_osd_active`` and keeps its own pass
request, sweep outputs and selection request idle, and the units that take
them take those of lbp_osd instead (``osd_pass_req``, ``osd_pass_mode``,
``osd_sweep_*_sw0``, ``osd_sel_req``, ``osd_sel_unsat``, section 6.7).
lbp_osd reads ``sel_best_unsat`` as \|U\|. When it
exceeds OSD_MAX_UNSAT, step 2 is not started, and lbp_osd hands the window
back at once with the outcome "skipped" (OSD code 1). The leg controller
reports the window in the cycle after ``osd_done``, with the selector's
best as the reported solution, as after any last leg.

The residual count of the post-processor is the count of the MARK_NEAR
pass. No separate pass is needed, because the selector already holds the
best candidate's unsatisfied count, and that count decides whether the
window is post-processed. lbp_osd checks that the MARK_NEAR count equals
``sel_best_unsat``.

An inconsistent system ends the window after step 9 with the outcome
"inconsistent" (OSD code 2), and the non-best array is not written. A
radius-1 setting leaves out step 3. An order of 0 leaves out step 10, and
step 12 then has the OSD-0 solution only.

The post-processor runs only when all LEGS legs have run, so
the last LEG_END sweep was made without the mix, and P holds the last
leg's posterior (in layered order, after the UPDATE sweep has folded the
remaining sums). That P is the posterior of the flip cost k_v.

8.2 D Field After the Last Leg
------------------------------

The last LEG_END sweep clears D in all posterior entries, and nothing
writes D again until the next window's INIT sweep, which clears it. The
post-processor keeps its marks and its local column index in that field,
and no entry grows. D is 13 bits in both builds (``LBP_DELTA_W``), and the
fields, listed in the following table, sit at the same positions in both.

======  =====  ================================  ==========================================
Field   Bits   Written by                        Use
======  =====  ================================  ==========================================
NEAR    0      MARK_NEAR write-back              Radius-1 variable, class 0
FAR     1      MARK_FAR write-back               Radius-2 variable (class 1 without NEAR)
LOCAL   2      Index write port                  The variable is a local column
INDEX   8:3    Index write port                  Its local column j, 0 .. 63
(none)  12:9   Never                             Stay 0
======  =====  ================================  ==========================================

The positions are to be named in ``lbp_defs.vh`` as ``LBP_D_NEAR``,
``LBP_D_FAR``, ``LBP_D_LOCAL``, ``LBP_D_INDEX_LSB`` and
``LBP_D_INDEX_W`` with the change to lbp_vpu.

A mark is a set-bit write, D = D | (1 << NEAR) or D = D | (1 << FAR). The
index write sets LOCAL and replaces INDEX, and leaves NEAR, FAR and bits
12:9 as they were. Neither goes through the write-back adder. A variable
in several marked rows takes one mark write for each row, and an add would
carry the marks into the next field. In the chain c0 = {v1}, c1 = {v1, v2},
c2 = {v2, v3}, c3 = {v3}, with e = {v1, v3} and U = {c1, c2}, v2 takes two
NEAR writes, and an add would leave D = 2, which reads as FAR without NEAR.
A variable of column weight 12 in twelve rows of U would get D = 12,
which reads as LOCAL set and INDEX 1. With the set-bit write the mark is
the same whatever number of rows wrote it.

With the terms of section 5.3, the entry takes its next D from the first
of these that holds:

1. zero, when an INIT, LEG_END or UPDATE step writes the entry;
2. the terms 2 to 4 of section 5.3, for ITER reads and write-backs only;
3. D with the mark bit set, when the entry takes a MARK write-back whose
   step bit is 1;
4. D with LOCAL set and INDEX replaced, when the index port names the
   entry;
5. its own D.

MARK and SCAN reads at HZ are plain reads. They make no fold, and COUNT,
OPEN, TAG and SNAP do not move, because a fold would add the NEAR marks
into P and clear them. A MARK write-back does not decrement COUNT, because
its read did not increment it. The bank takes both rules from the mode of
the segment (``sch_ctl_hz`` at HZ, ``sch_ctl_wb`` at WB), so the existing
read and write enables keep their ITER meaning.

The index port takes one variable a cycle. lbp_osd drives
``osd_index_wr``, ``osd_index_wr_id`` (the physical ID) and
``osd_index_wr_col`` (6 bits). lbp_vpu registers them (W1), decodes the
ID into plane, bank and entry (ID = (plane x BANKS + bank) x 16 + entry),
and the entry writes its fields in the next cycle (W2). The bank decode is
registered at the end of W1 as one enable a bank, and every plane takes
its own registered copy of the entry and the column, so no net of the port
reaches all the entries. The port adds one ID decoder to the unit and one
field write term to each entry.

8.3 Pass Kinds
--------------

The mode field of the control word grows to three bits
(``LBP_CTL_MODE_W`` = 3, ``LBP_CTL_W`` = 12, the later fields one bit
higher), and ``leg_pass_mode`` with it. The pass kinds are listed in the
following table. The units that decode the mode use the named width.

===========  ====  =====================  =================  ======================  ====================
Mode         Code  Valids raised          Bit on the bit     Checker                 Write at WB
                                          lane at HZ
===========  ====  =====================  =================  ======================  ====================
ITER         0     DEC .. WB              Section 5.2        Parity, iteration       D += R' - R
EVAL         1     DEC .. RX              Candidate          Count                   None
OUTPUT       2     DEC .. RX              Best               Fold                    None
MARK_NEAR    3     DEC .. WB              Best               Count, row flag = r_c   NEAR
MARK_FAR     4     DEC .. WB              NEAR               Row flag = OR of bits   FAR
SCAN         5     DEC .. RX              Best               Count, r_c per row      None
===========  ====  =====================  =================  ======================  ====================

All three new kinds walk the iteration section from address 0, one address
a cycle, like an EVAL pass. None sets ITER_START, ITER_END or LAYER_START,
and none is a run. No interlock applies, because the posterior unit forms
its pre-check terms for layered ITER segments only, and the stall takes
``vpu_hazard_hz`` only with ``sch_stall_iter``, which is high only in a
layered ITER pass. The bank conflict check still runs at PC.

A MARK pass reuses the write path of an ITER pass. The scheduler raises
CN1 to WB for MARK segments as for ITER (its ``rx_iter`` term becomes
ITER or MARK), the OUT queue, the route queue and the queues of the
check-node array push and pop as for ITER, and each segment retires at WB.
The checker forms the row flag of each lane. It is the row result r_c
(parity of the best bits and the syndrome bit) in MARK_NEAR, and the OR of
the NEAR bits over the row's valid slots in MARK_FAR. The checker registers it
one cycle after RX of the group's last segment (``chk_row_flag``, one bit a
lane), and the check-node array delays it by two cycles to FN, where it
joins the row state in the row queue (23 to 24 bits a lane). The distance
is fixed, because nothing holds a segment after HZ. At OUT the row queue
head gives ``cnp_mark_out`` (one bit a lane) for each segment of the
group, and the posterior unit puts it in bit 0 of the step of each slot
of that lane, in place of R' - R. The posterior unit has no control word
at OUT, so each plane keeps the kind of the last segment pushed into its
OUT queue in a register of its own and selects the step by it. Passes of
different kinds never share the queue, which ``a_osd_mark_kind_whole``
checks. The write crossbar carries the step at WX like any step, only
valid slots are written, and at WB the entry sets its mark
bit when the step bit is 1. The message store is not written in a MARK
pass, because its write enable is gated with ITER. Two marks to one entry
land in different cycles and commute, and a MARK pass does not read its own
field, so the order of the writes does not matter.

A SCAN pass is a bit-mode pass. It ends at RX, and its segments retire two
cycles after RX. At HZ the bank read port returns {LOCAL, INDEX, best} in
place of P, with LOCAL and INDEX on the low bits of the 12-bit P lane and
the best bit on the bit lane, as in OUTPUT. The read crossbar selects them for
each slot, and at RX the posterior unit loads the CN1 register of each
slot with {LOCAL and slot valid, INDEX} in place of Q, so that slot s of
``vpu_q8_cn1`` carries {0, LOCAL and slot valid, INDEX[5:0]}, which the Q8
saturation passes unchanged. lbp_osd takes bits 6:0 of every slot
(``vpu_scan_cn1``, 7 bits a slot). The SCAN select at HZ and at RX uses a
copy of the mode decode for each plane, registered from the control word
of the group due at HZ, as the pre-check does. The checker counts U as
in EVAL and gives each lane's r_c
on ``chk_row_flag`` one cycle after RX of the group's last segment. Both go
to the row collector of section 8.6.

chk_unsat is cleared and counted by ITER, EVAL, MARK_NEAR and SCAN passes.
A MARK_FAR pass neither clears nor counts it, because its bits are marks.

SCAN has a hold cause of its own. The row collector registers its hold
term (``col_hold_hz``, which lbp_osd drives out as ``osd_hold_hz``) at PC
for the segment that will be at HZ in the next cycle, in the way the
posterior unit registers ``vpu_hazard_hz``, and the stall takes it with
``sch_stall_scan``, which is high only in a SCAN pass. The stall is high
for either cause, and the watchdog counts either as a hold.
``sch_hold_cycle``, which feeds the interlock hold statistic, stays the
interlock stall alone. A collector hold lasts at most LANES - 1 cycles (31
in the large build, 7 in the small build, section 8.6), so the watchdog
limit of 128 cycles is not reached on a legal table.

A fatal error cannot start in these passes. They walk the iteration
section that the legs walked without a bank conflict in the same context,
a MARK pass is not held (it has no interlock, and its flight stays within
the bound of section 2.5), and a SCAN hold is bounded as above. The
scheduler still stops on either cause as in section 2.2, and lbp_osd then
hands the window back with ``osd_abort``, so the leg controller reports the
error record with ``sch_abort_code``.

8.4 Sweep Operations
--------------------

The post-processor adds the sweep operations listed in the following
table. They use the sweep pipeline of section 3.

=========  ====  =====================  ==============================================================
Op         Code  Steps                  Work
=========  ====  =====================  ==============================================================
KEY        5     Any, one a cycle       Return {P, best, NEAR, FAR} of the step's 64 positions on
                                        ``vpu_key_sw1``, beside the priors on ``ctx_prior_sw1``.
                                        No write
APPLY      6     STEPS, sweep order     Non-best bit = best XOR (LOCAL and d[INDEX]), returned on
                                        ``vpu_apply_sw3`` and written at SW3
=========  ====  =====================  ==============================================================

Each sweep position selects P by the step at SW1 (section 3). It now also
selects NEAR, FAR, LOCAL, INDEX and the best bit of the same entry. For
KEY the selected fields are the output. For APPLY the position registers
{LOCAL, INDEX, best} at SW1, forms best XOR (LOCAL and
``osd_apply_d[INDEX]``) at SW2, where ``osd_apply_d`` is the chosen
correction over the 64 local columns, held stable by lbp_osd for the whole
sweep, and registers the bit into SW3 (``vpu_apply_sw3``). At SW3 the bank
write select of the sweep (``sw_en_sw3``, ``sw_entry_sw3``) writes it into
the non-best array with a new candidate write enable, as INIT and LEG_END
write P, so each write is made within ``LBP_SWEEP_LAT``. lbp_osd raises
the sweep's last bit on the last APPLY step, so the selector's weight
restarts with the sweep as it does for LEG_END.

The selector sums the weight of an APPLY sweep over the bits that it
writes. APPLY steps enter its weight pipeline two cycles later than LEG_END
steps, taking ``vpu_apply_sw3`` and its own copy of the step's priors,
delayed by two registers from ``ctx_prior_sw1``. The group and step trees and the
accumulator are those of LEG_END. In an APPLY step the selector does not read
``vpu_cand_sw1``, which still holds the array's earlier contents. With the
best of leg 0 (3 unsatisfied, weight 150) and leg 1's candidate (7
unsatisfied, weight 400) in the non-best array, an APPLY that writes
e + d of weight 162 therefore gives 162, not 400.

APPLY writes the non-best array, so it follows the CAPTURE rule of
section 4, and its first step waits while ``cmt_dump_busy`` is high.

8.5 Column Selector
-------------------

Every marked variable has the key (class, k_v, sweep index), where the
class is 0 with NEAR set and 1 otherwise, k_v is P when the best bit is 0
and -P when it is 1, and the sweep index is step x 64 + position. A
variable is marked when NEAR is set, or, at radius 2, when FAR is set. The
local columns are the first 64 marked variables in key order, column j
being the variable of rank j.

The column selector (lbp_osd_select) runs steps 4 to 6. It drives the
KEY sweep itself, and lbp_osd passes its requests to ``osd_sweep_*_sw0``
with the KEY op. At SW2 it forms the 13-bit key value V = {class, k_v +
2047} of each position. P is symmetric within plus or minus 2047, so k_v +
2047 fits 12 unsigned bits, and V orders the keys by class and then k_v.
Keys of one step arrive together in position order and steps arrive in
ascending order, so keys of equal V arrive in sweep index order. The
selector uses that order in place of comparing sweep indices.

The ports of lbp_osd_select are listed in the following table. Widths
are those of the large build.

========================  =====  ===========  ============================================
Port                      Dir    Width        Use
========================  =====  ===========  ============================================
``csel_start``            in     1            Start of step 4, a pulse while
                                              ``csel_busy`` is low
``osd_radius2``           in     1            FAR marks count, held while busy
``csel_key_valid_sw0``    out    1            KEY step request at SW0
``csel_key_step_sw0``     out    6            Step of the request
``vpu_key_sw1``           in     64 x 15      {FAR, NEAR, best, P} of each position
``ctx_prior_sw1``         in     64 x 8       Prior of each position
``csel_busy``             out    1            Steps 4 to 6 in progress
``csel_done``             out    1            One-cycle pulse, the local columns are ready
``csel_count``            out    7            \|L\|, 0 to 64
``csel_index``            out    64 x 12      Sweep index of column j
``csel_flip``             out    64           Best bit of column j, for the metric
``csel_prior``            out    64 x 8       Prior of column j, for the metric
========================  =====  ===========  ============================================

The field positions of ``vpu_key_sw1`` are named in ``lbp_defs.vh``
(``LBP_OSD_KEY_BEST``, ``LBP_OSD_KEY_NEAR``, ``LBP_OSD_KEY_FAR``). The KEY
sweep has no hold, so data arrives exactly one cycle after each request.

Three histogram sweeps find the threshold T, the V of the 64th key in key
order, and the number B of keys with V below T. V is split into a coarse
digit V[12:8], a middle digit V[7:3] and a fine digit V[2:0]. The coarse
sweep counts the marked keys by the coarse digit in 32 bins. The middle
sweep counts the marked keys whose coarse digit equals the chosen coarse
bin by the middle digit in the same 32 counters. The fine sweep counts the
marked keys whose coarse and middle digits both equal the chosen bins by
the fine digit in bins 0 to 7. Each bin is a 7-bit counter that saturates
at 64. The quota is Q = 64 - B, at least 1. When the total marked count,
the prefix over all 32 bins of the coarse sweep, is below 64, every marked
key is kept and T and Q are not used. A test on single bins would not do,
because 100 marked keys can fall 50 into each of two bins and leave every
bin below 64.

The middle and fine sweeps are issued before the coarse sweep's total is
known, so they always run, and their results are ignored when the total is
below 64. This keeps the sequence fixed and costs nothing in the budget
case.

The pipeline of the selector is listed in the following table. The
kinds of sweep share SW0 to SW3 and part ways at SW3.

=========  ======================================================================
Stage      Work
=========  ======================================================================
SW0        Step request, with the sweep kind, first and last step tags
SW1        ``vpu_key_sw1`` and ``ctx_prior_sw1`` registered
SW2        V and the marked bit of each position, and the compare with T giving
           the below and equal bits, registered
SW3        Histogram (H1): each bin compares the 64 digits with its own number
           and compresses the match bits into a 7-bit count. Count sweep: the
           below and equal bits counted. Pick: picker loop and key select
H2         Histogram: each bin adds its count, saturating at 64. Count sweep:
           table write. Pick: sorter insert
S1         Sums of 8 bins in 4 groups, saturating
S2         Prefix sums over the groups (two levels, saturating)
S3         First group whose prefix reaches the need, its 8 bins and the count
           below it
S4         Exact prefix within the group, first bin reaching the need, and the
           count below it. The coarse and middle sweeps register their digit,
           the fine sweep T and Q
=========  ======================================================================

The fine sweep skips S1 to S3. Its bins all lie in group 0, so S4 reads
them from the counters in the cycle after the last H2.

The need is 64 in the coarse sweep, 64 minus the count below the coarse
bin in the middle sweep, and 64 minus the counts below the coarse and
middle bins in the fine sweep. Saturation at 64 keeps the comparison
exact, because the need is at most 64. The count below a chosen bin is
below the need, so it is not saturated. T is {coarse bin, middle bin, fine
bin}, and B is the sum of the three counts below the chosen bins. The
counters are cleared at ``csel_start`` and when S4 of the coarse and of
the middle sweep has read them.

The kept keys are the marked keys with V below T, and the first Q keys
with V equal to T in sweep order, which are exactly the first 64 in key
order. With saturated posteriors (1,000 marked variables of class 0, each
with P = 2047 and best bit 0) T is that V, B is 0 and Q is 64, so the first
64 in sweep order are kept.

The count sweep reads all steps again. For each step it counts L_s, the
keys below T, and E_s, the keys equal to T, keeps K_s = L_s + min(E_s,
Q_left) in a table of STEPS 7-bit entries, and lowers Q_left by min(E_s,
Q_left). Q_left starts at Q. With a total marked count below 64, every
marked key counts as below T. A pending bit is set for each step with K_s
above 0.

The pick then reads each pending step K_s times in consecutive cycles, in
ascending step order. When a step's reads are used up, a priority encoder
over the pending bits gives the next step in the same cycle, so the reads
follow back to back. For each read the picker forms the mask (below T, or
equal to T while its own Q_left is above 0) and not yet taken, takes its
lowest set position, and sets that position's taken bit. Q_left starts at
Q and falls by one for each equal key taken. A step's equal keys are
therefore taken while fewer than Q_s of them have been taken, where Q_s is
Q_left at the start of the step, and no separate count is kept. The taken
bits clear on the first read of a step. The taken loop is one priority
encoder and one OR a cycle, and the key select (V, sweep index, best bit
and prior of the chosen position) follows the encoder in the same stage.
The sorter takes exactly one key a cycle and at most 64 in all.

The sorter holds 64 entries in ascending key order. A new key is compared
with the V of each entry, and lt_i is set when the new V is below entry
i's V. A new key of equal V goes behind, because its sweep index is higher.
Entry i takes entry i - 1 when lt_(i-1) is set, the new key when lt_i is
set and lt_(i-1) is not, and otherwise holds. An empty entry compares as
larger than any key. The valid bits and ``csel_count`` clear at
``csel_start``. After the last insert entry j is local column j, and it
keeps the variable's sweep index, best bit and prior for the index writes
and the metric.

The sequencer of the selector issues the sweeps at fixed distances, which
are listed in the following table. Each gap is the least that lets the
next sweep find its inputs registered.

===============  ==========  ===============================================================
Phase            SW0 cycles  Start
===============  ==========  ===============================================================
Coarse sweep     STEPS       Two cycles after ``csel_start``
Middle sweep     STEPS       Five idle cycles later, so that its first step reaches H1 in
                             the cycle after S4 of the coarse sweep has registered the
                             coarse bin
Fine sweep       STEPS       Five idle cycles later, likewise for the middle bin
Count sweep      STEPS       Three idle cycles later, so that its first step reaches SW2 in
                             the cycle after S4 of the fine sweep has registered T and Q
Pick             \|L\|       Five idle cycles later. The last of them takes the first
                             pending step from the table, whose last write has been made
Drain            0           ``csel_done`` six cycles after the last read
===============  ==========  ===============================================================

``csel_done`` therefore comes 4 x STEPS + \|L\| + 25 cycles after
``csel_start``, 345 cycles in the large build with 64 columns, which is
the sum of the selector's rows in section 8.10. The unit testbench measures it
on every window and fails above that figure (``make test-unit``,
osd_select large variant, 345 cycles at commit 76feaf6).

Synthesized alone in the large build, lbp_osd_select comes to 43,345 cells
with 6,647 flip-flops and a worst setup slack of +316 ps at 450 MHz
(``make synth`` with ``SYNTH_RUNS="large:lbp_osd_select:part"`` on a copy
of commit 76feaf6 whose large file list holds the module, because lbp_top
did not contain it on that commit). The earlier structure, two sweeps of
128 bins, came to 90,355 cells with 8,154 flip-flops on commit 593fa1f,
and its 128 compressors took about 51,000 cells. Three sweeps of 32 bins
cost 66 cycles more, which section 8.10 holds. The selector is still above
its share of the lbp_osd limit (section 8.11).

The index writer (lbp_osd_index) then writes entry j = 0 .. \|L\| - 1 in
order, one a cycle, converting the sweep index into the physical ID.
Position p of step s is plane p / 8, bank (s / 16) x 8 + p mod 8 and entry
s mod 16, as in ``lbp_vpu_sweep``. With power-of-two sizes the conversion
is a reordering of the index bits. The write of column j leaves in the
cycle j + 1 after ``idx_start``, and ``idx_done`` is raised in W2 of the
last write, \|L\| + 2 cycles after ``idx_start``, so the SCAN request that
follows it finds every index written. With no local column ``idx_done``
comes two cycles after ``idx_start``. Synthesized alone in the large
build, lbp_osd_index comes to 1,369 cells with 28 flip-flops and a worst
setup slack of +1,129 ps (``make synth`` with
``SYNTH_RUNS="large:lbp_osd_select large:lbp_osd_index"`` on a copy of
commit 593fa1f whose large file list holds both modules). The ports of lbp_osd_index are listed in the following
table.

======================  =====  ===========  ================================================
Port                    Dir    Width        Use
======================  =====  ===========  ================================================
``idx_start``           in     1            Start of step 7, a pulse while ``idx_busy`` is
                                            low
``csel_count``          in     7            \|L\|, held until ``idx_done``
``csel_index``          in     64 x 12      Sweep index of each column, held until
                                            ``idx_done``
``osd_index_wr``        out    1            Index write, registered
``osd_index_wr_id``     out    12           Physical ID of the variable
``osd_index_wr_col``    out    6            Local column j
``idx_busy``            out    1            Writes in progress or landing
``idx_done``            out    1            One-cycle pulse, the last write has landed
======================  =====  ===========  ================================================

8.6 Row Collector
-----------------

The row collector (lbp_osd_collect) turns the SCAN pass into rows of the
local system, one per lane and row group. Its stages are listed in the
following table.

=====  =====================================================================
Stage  Work
=====  =====================================================================
RX     Segment at RX. The posterior unit loads the slot's CN1 register
C1     Each slot with LOCAL set splits INDEX into two one-hot words of 8
       bits, one for bits 5 .. 3 and one for bits 2 .. 0. Column c of the
       lane's row word is the OR over its 8 slots of high[c / 8] AND
       low[c mod 8], ORed with the running row word (left out on
       GRP_FIRST) and registered. With GRP_LAST, ``chk_row_flag`` gives
       r_c, registered beside the word
C2     Row end (GRP_LAST at C1 the cycle before). A lane offers
       {r_c, row word} when the row word is not zero or r_c is 1, and
       pushes it into its own row register
E0     The arbiter takes one row a cycle into the input register of the
       elimination array
=====  =====================================================================

A row that touches no local column and whose check is satisfied is not
offered. An unsatisfied row that touches no local column is offered as an
all-zero row with r_c = 1, which makes the system inconsistent, so a
correction cannot leave a row of U unsatisfied. This is a known limit of
the column order of the specification. When there are more than 64
radius-1 variables and the 64 cheapest miss a row of U, the window ends
inconsistent although a correction may exist. Rows of U are all covered
when OSD_MAX_UNSAT times the largest row weight is at most 64.

The OR equals the GF(2) sum of the row's local columns when the row names
each variable once. A row that named one variable twice would get a 1
where the code has none, but the evaluation pass counts with parity, so
such a table can lose a correction and cannot report a false one.

The row word and r_c registers have no load enable, because ASAP7 has no
enable flip-flop and an enable costs a select on every bit. The slot words
are gated by the segment's valid bit, so a bubble at C1 leaves the row
word as it is, and r_c is read only at C2.

Each lane has one row register of 65 bits in flip-flops beside its row
word, with r in bit 64. The arbiter takes, in each cycle, the lowest lane
that holds a row. Its grant is the lowest set bit of the valid word (req
AND -req), and it selects the rows through one AND-OR tree. The array never
holds E0 back, so E0 is valid in the cycle after any lane holds a row. A
row pushed at C2 can be taken in the next cycle, so a row reaches E0 three
cycles after its last segment is at C1.

At most one row a cycle leaves, while a row group can close LANES rows in
one cycle, so the SCAN pass is held. The collector counts the rows waiting
in the row registers. The hold term (``col_hold_hz``) is registered at PC
for the group end G that will be at HZ next cycle. While HZ is held, G is
the segment held at HZ. G is at C2 three cycles after its last cycle at
HZ, and a row leaves in each of the four cycles up to its push while any
is waiting. The term is therefore set when G carries GRP_LAST and
either more than 4 rows will be waiting next cycle, or another group end
is at HZ and moving, at RX or at C1, because that group's row count is not
yet known. Each push then finds every row register empty or being read,
so the rows of one group end have all left when the next group end
pushes. G is let go while up to 4 rows still wait, and its rows arrive as
the last of them leaves, so the arbiter does not idle between groups
while rows are waiting. With every register empty and no group end ahead,
the term is clear, so the hold cannot stop the issue while the collector
is idle.

With row groups of four or more addresses, no other group end is between
HZ and C1 when G is at PC, so a row moves in each cycle of a hold. A group
of one to three addresses can hold the next group end for up to three
cycles while its own end moves to C2, and no row moves in those cycles
when the registers are empty. After a push of Q rows, a hold lasts until
at most 4 rows are left, so a hold lasts at most LANES - 1 cycles, 31 in
the large build and 7 in the small build.

The collector is empty (``col_empty``) when no segment is at C1, no row
end is at C2, no row register holds a row and E0 is not valid. The last
row group of a pass pushes at C2 in the cycle in which the pass ends, so
that row keeps the collector busy until the array has taken it. The osd
start (``col_start``) clears the valid bits of the row registers, the
count of waiting rows, the C2 and E0 valid bits and the hold term, as
reset does, so rows left by an aborted SCAN never reach the next system.
Row words, r_c and the row registers are data and are read only under
those bits.

The decode sits in front of the row registers, one pair of 3-to-8
decoders a slot (256 in the large build). Moving it behind the arbiter
would leave one shared decoder, but the registers would then hold
segments rather than rows. A row's local slots can lie in several
segments and its r_c comes with the last one, so the array would take up
to one entry for each segment with a local slot plus one for each row
end. In the budget case of section 8.10 that is up to 768 + 831 entries
at one a cycle, about 770 cycles more than the SCAN row allows, so the
decode stays in front of the row registers.

In the large build the rows of the local system number at most
64 x 12 = 768 that touch a local column, plus at most 63 unsatisfied rows
that touch none (at most 64 unsatisfied rows, and when a row of U misses
L, L holds 64 radius-1 variables of other rows of U). That is R = 831 rows
at most.

The ports of lbp_osd_collect are listed in the following table. The
segment bits must be those of SCAN segments only.

=======================  =====  ==========================================================
Port                     Dir    Use
=======================  =====  ==========================================================
``col_start``            in     osd start, clears the collector
``sch_stall``            in     HZ held in this cycle, the stall formed in lbp_osd
``seg_valid_pc``         in     SCAN segment at PC
``seg_last_pc``          in     GRP_LAST of the segment at PC
``seg_valid_hz``         in     SCAN segment at HZ
``seg_last_hz``          in     GRP_LAST of the segment at HZ
``seg_valid_rx``         in     SCAN segment at RX
``seg_last_rx``          in     GRP_LAST of the segment at RX
``seg_valid_c1``         in     SCAN segment at C1, one cycle after RX
``seg_first_c1``         in     GRP_FIRST of the segment at C1
``seg_last_c1``          in     GRP_LAST of the segment at C1
``vpu_scan_cn1``         in     {LOCAL and slot valid, INDEX} of every slot, 7 bits a slot
``chk_row_flag``         in     r_c of every lane, read with GRP_LAST at C1
``col_hold_hz``          out    Hold term, registered, for the scheduler's stall
``col_row_valid_e0``     out    Row at E0
``col_row_e0``           out    {r, columns 63 .. 0} at E0
``col_empty``            out    No row at C1, C2, in a row register or at E0
=======================  =====  ==========================================================

8.7 Elimination Array
---------------------

The array (lbp_osd_eliminate) has 64 stages in column order, and a row
moves one stage a cycle from E0. E0, the collector's output register, is
the pass register of stage 0, and stages 1 to 63 each have their own.
Stage j also holds a basis register. Both keep only columns j .. 63 and r
(65 - j bits), because a row at or past stage j has zero in the columns
before j. The basis register keeps column j, its leading 1, so that the
lead can be checked. The basis register's valid bit is the stage's
occupied flag. In the cycle a valid row sits at stage j:

* with column j clear, it moves on unchanged;
* with column j set and the stage empty, the stage takes it as its basis
  row, and no row moves on;
* with column j set and the stage occupied, the row XOR the basis row
  moves on, with column j now clear.

Column j and the occupied flag select among the 65 - j bits of the stage
only, so the pivot broadcast stays within the stage. A basis row does not
change once taken. A row that leaves stage 63 carries r only and is not
registered. With r = 1 it sets the sticky inconsistent flag
(``elim_inconsistent``) at the same edge, and with r = 0 it is dropped. A
row at E0 in cycle t sits at stage j in cycle t + j, and its effect on
the flag shows from cycle t + 64.

Stage j then holds the basis row whose leading 1 is column j, or nothing.
The occupied stages are the pivot columns, the columns that are not in the
span of the columns before them. They depend on the matrix and the column
order only, not on the order in which the rows arrive, so the arbiter's
order does not change the result.

The drain ends when the SCAN pass has ended, the collector is empty and no
stage holds a valid row. The collector is empty when no valid row is at
C1 or C2, no row register holds a row and E0 holds no row. Rows at C1 and
C2 must count, because SCAN segments retire two cycles after RX, in the
cycle in which C2 pushes the last group's rows, so the pass can end while
the last row is still on its way to its row register. The last row leaves
stage 63 64 cycles after it enters stage 0.

``elim_busy`` is the OR of the valid bits of stages 1 to 63. The drain
ends in the first cycle in which the SCAN pass has ended, ``col_empty`` is
high and ``elim_busy`` is low. E0 is counted by ``col_empty``. The last
row leaves stage 63 64 cycles after it enters stage 0. The osd start
(``elim_start``) clears the occupied bits, the valid bits and the flag, as
reset does. Basis and pass data are not cleared, because they are read
only under those bits.

The ports of lbp_osd_eliminate are listed in the following table. The
occupied bits are the pivot mask, and the basis rows are read by the
solver only under it.

=======================  =====  ==========================================================
Port                     Dir    Use
=======================  =====  ==========================================================
``elim_start``           in     osd start, clears the array
``row_valid_e0``         in     Row at E0, from a register
``row_e0``               in     {r, columns 63 .. 0} at E0
``elim_pivots``          out    Occupied bit of every stage
``elim_basis``           out    64 words of 65 bits, word j the basis row of stage j with
                                column i in bit i, r in bit 64 and zero below column j
``elim_inconsistent``    out    Sticky flag
``elim_busy``            out    A row in stages 1 to 63
=======================  =====  ==========================================================

8.8 Solver and Metric
---------------------

The solver (lbp_osd_solve) starts on ``sol_start`` with n = \|L\|
(``sol_cols``) and the order (``sol_order``). It is started only for a
consistent system. The free columns are the non-pivot columns below n,
and columns at or above n hold no variable and are not candidates. In
each cycle of the free step, while fewer than OSD_CS_ORDER columns are
taken and the free mask is not empty, the lowest set bit of the mask
(mask AND -mask) is taken as t_c, encoded to its index for candidate c,
and cleared from the mask. The step takes m + 1 cycles, where
m = min(OSD_CS_ORDER, number of free columns) is the free count
(``sol_free_count``).

The solver holds one 64-bit shift register x_c for each candidate
c = 0 .. m (17 in all), cleared on ``sol_start``, and the free column t_c
of each order-1 candidate as a 6-bit index. x_0 is OSD-0 and has no free
column. Back substitution visits j = 63 down to 0, one stage a cycle. A
one-hot word walks down the stages, and the basis row that it selects is
registered one cycle ahead. At each visit every candidate shifts down by
one bit and takes a new top bit. When stage j is occupied, the new bit is
r_j XOR the parity of (basis row AND x_c). Otherwise it is 1 for the
candidate whose t_c is j and 0 for every other. At the visit of column j,
column k > j of x_c therefore sits at bit 64 + j - k, and the select puts
column k of the basis row at that bit. Columns up to j are left out,
because a basis row has no column below its own stage and x_c[j] is the
bit being found. A free column below j does not enter row j, because it
has not been shifted in yet. x_c then solves the system with r plus
column t_c on the right, as the combination sweep needs. After column 0,
column k of x_c is at bit 63 - k, and the stream puts the columns back in
order.

The select takes column k only from stages 0 .. k - 1, so it is a triangle
of 2,016 AND-OR terms plus 64 for r, where a 64-to-1 select of 65 bits
would need 4,160. The shift registers need no write select by column.
The feedback path is one 64-bit AND and a parity tree of six levels. The
step takes 65 cycles.

The solver then sends the candidates to the metric, one a cycle from
c = 0 to m, through a registered select of x_c (``sol_cand_valid``,
``sol_cand_index``, ``sol_cand_last``, ``sol_cand_x``). The stream takes
m + 1 cycles.

The metric (lbp_osd_metric) computes dw_c = the sum over x_c[j] = 1 of
w_j, with w_j = -lambda_j when the sorter entry's best bit is 1 and
+lambda_j when it is 0. lambda_j (``met_prior``, 8 bits a column) and the
best bits (``met_flip``) must be held from ``sol_start`` to ``met_done``.
A prior cannot be -128, so w_j fits 8 bits. The metric pipeline is listed
in the following table. It takes one candidate a cycle, from c = 0.

=====  ================================================================
Stage  Work
=====  ================================================================
M1     Negate the prior where the best bit is 1, mask the 64 terms by
       x_c, two adder levels to 16 sums of 10 bits, register
M2     Two adder levels to 4 sums of 12 bits, register
M3     Two adder levels to one sum of 14 bits, register
M4     Keep the candidate when it is the first or dw_c is below the
       kept one, register
=====  ================================================================

The negation sits in front of the adders in M1, so the tree takes three
stages of two levels rather than two of three. Candidates arrive in index
order, so a tie keeps OSD-0, then the lower t. The metric carries x_c
through the pipeline and keeps the chosen one, so d* (``met_d``), its
index (``met_choice``) and dw (``met_dw``, 14 bits signed) hold from
``met_done`` until the next start, and ``met_d`` can drive
``osd_apply_d`` for the APPLY sweep. The metric decides only which
candidate is written. The reported weight comes from the APPLY sweep.

``met_done`` is high for one cycle, 2m + 72 cycles after the cycle of
``sol_start``. The steps are listed in the following table, with their
cycles at order 16 and at least 16 free columns.

=====================  =================================================  ======
Step                   Cycles                                             At 16
=====================  =================================================  ======
Free columns           m + 1                                              17
Back substitution      65                                                 65
Candidates and metric  m + 1 for the stream, 5 for the candidate          22
                       register and M1 to M4
Total                  2m + 72                                            104
=====================  =================================================  ======

The total equals the 17 + 66 + 21 cycles that the budget of section 8.10
gives these three steps.

Each of the four submodules of sections 8.6 to 8.8 was synthesized alone
at the large build with ``make synth SYNTH_RUNS="large:<module>:part"`` on
commit 74c2b3c, in a copy whose large file list had the four modules
appended, because lbp_top did not instantiate them on that commit. The
results are listed in the following table. Slack is the worst setup slack
at the slow corner against the 2,222 ps clock, with the SDC's port
budgets, before layout. The first design is the same target on commit
5dac64c, with four rows of FIFO a lane in the collector and a 64-to-1
basis select in the solver.

=================  =======  ==========  ========  ========  ============
Submodule          Cells    Flip-flops  Area um2  Slack ps  First design
=================  =======  ==========  ========  ========  ============
lbp_osd_collect    28,637   4,266       4,141     674.8     71,927
lbp_osd_eliminate  16,216   4,351       2,748     1,290.0   16,216
lbp_osd_solve      10,149   1,541       1,491     1,222.0   19,180
lbp_osd_metric     5,372    520         749       816.4     5,372
Total              60,374   10,678      9,129               112,695
=================  =======  ==========  ========  ========  ============

The collector lost 6,490 flip-flops with the FIFOs. The predecode of
section 8.6 is worth about 5,000 cells. The same collector with a 64-bit
one-hot word for each slot, as in the first design, synthesized to 33,642
cells in an uncommitted copy of commit a378eb4, whose collector is that
of commit 74c2b3c. About 2,900 of the array's cells are buffers in the
synthesis report, and their cause has not been traced.

The ports of lbp_osd_solve and lbp_osd_metric are listed in the following
table. The metric's start is ``sol_start``.

=======================  =====  ==========================================================
Port                     Dir    Use
=======================  =====  ==========================================================
``sol_start``            in     Start of the free step, and of the metric
``sol_cols``             in     n = \|L\|, 0 to 64
``sol_order``            in     OSD_CS_ORDER, 0 to 16
``elim_pivots``          in     Pivot mask of the array, held while the solver runs
``elim_basis``           in     Basis rows of the array
``sol_busy``             out    Free step, back substitution or stream under way
``sol_free_count``       out    m, the number of order-1 candidates
``sol_cand_valid``       out    Candidate on the stream
``sol_cand_index``       out    c, 0 for OSD-0
``sol_cand_last``        out    c = m
``sol_cand_x``           out    x_c
``met_prior``            in     lambda of every local column, 8 bits a column
``met_flip``             in     Best bit of every local column
``met_done``             out    Choice made, one cycle
``met_choice``           out    Index of the chosen candidate
``met_dw``               out    dw of the chosen candidate, 14 bits signed
``met_d``                out    d*, the chosen x
=======================  =====  ==========================================================

8.9 Rules Between the Parts
---------------------------

The rules listed in the following table hold between lbp_osd and the
units around it.

================================  ==================================================================
Case                              Rule
================================  ==================================================================
Context swap                      ``leg_ctx_busy`` stays high from the take of the window to its
                                  report, and the hand-over lies inside, so a swap waits for the
                                  window boundary. lbp_osd needs no busy term of its own
Dump of the previous window       APPLY waits while ``cmt_dump_busy`` is high, as CAPTURE does
Passes, sweeps and index writes   One at a time, each after the one before has ended. SCAN is
                                  requested after the last index write has landed, and the EVAL
                                  pass after the last APPLY step, so its first HZ read comes after
                                  the last APPLY write
Selection                         The selector ranks an ``osd_sel_req``, taken while
                                  ``leg_osd_active`` is high, by (unsatisfied count, weight) as a
                                  leg, and does not count it in ``sel_found``. SOLUTIONS still
                                  counts satisfying legs
Reset and start                   Every mark and index lives in D, which the next INIT clears.
                                  The sequencer, the valid bits of the collector's row registers
                                  and its count of waiting rows, the array's valid and occupied
                                  bits, the inconsistent flag and the column selector's counters
                                  are reset state. All but the sequencer are also cleared at every
                                  start of lbp_osd (sections 8.5 to 8.7). Data registers are used
                                  only under a valid bit
Fatal error                       ``osd_abort`` and the error record of section 4, with OSD code 0
Record order                      The report follows the hand-back. The OUTPUT pass, the release
                                  and the next INIT follow as in section 4
================================  ==================================================================

The outcomes that lbp_osd hands back, with their OSD codes, are listed in
the following table.

====  ==============  ==================================================================
Code  Outcome         Window
====  ==============  ==================================================================
0     Not run         Not taken by lbp_osd, or ended by a fatal error
1     Skipped         \|U\| above OSD_MAX_UNSAT
2     Inconsistent    The inconsistent flag was set in the drain
3     Solved          The selection of step 14 took the corrected array as the best
4     Not better      The selection of step 14 kept the best
====  ==============  ==================================================================

The selector takes the corrected array (``sel_flip``) only when it ranks
strictly better than the best by (unsatisfied count, weight), as for a
leg, so code 3 follows the selection and not the evaluation count. A
consistent system satisfies every row that touches a local column and
leaves the other rows as they were, all of them satisfied, so on a table
whose rows name each variable once the evaluation count is 0, the
corrected array ranks ahead of the best and the code is 3. Code 4 needs a
row that names a variable twice.

The record is formed from the reported best as after any last leg. UNSAT
is its unsatisfied count, CONVERGED is set exactly when that count is 0,
and FAILED is the complement of CONVERGED on every record that is not an
error record. A window whose corrected array leaves no row unsatisfied
therefore has CONVERGED set, although ``sel_found`` is 0.

8.10 Cycle Budget
-----------------

The budget is taken at the large build's maximum size, with L_IT = 128 in 32
row groups of 4 addresses (the slot use of the throughput target), 1,024
rows, 2,048 variables of column weight 12, radius 2, order 16,
\|U\| = 64, \|L\| = 64 and R = 831 rows, with no result backpressure. The
cycles from the last ``sel_done`` to the report that starts the OUTPUT pass
are listed in the following table. n_g is the number of addresses in the
last row group.

====================  ======================================================  =======
Step                  Stage structure                                         Cycles
====================  ======================================================  =======
Hand-over             Start pulse, first request                              2
MARK_NEAR pass        Request, L_IT issues, HZ to WB of the last group's      143
                      n_g segments, pass end (L_IT + n_g + 11)
MARK_FAR pass         As MARK_NEAR                                            143
Coarse histogram      Start (2), STEPS steps, five idle cycles                71
Middle histogram      STEPS steps, five idle cycles                           69
Fine histogram        STEPS steps, three idle cycles                          67
Count sweep           STEPS steps, five idle cycles                           69
Pick                  \|L\| reads, SW1 to the sorter insert (5)               69
Index writes          \|L\| writes, W1 and W2                                 66
SCAN and drain        Request, L_IT issues and R rows at most, first row      1,035
                      at E0 after 12, 64 stages (L_IT + R + 76)
Free columns          OSD_CS_ORDER encodes and one to hand over               17
Back substitution     64 visits, select and register ahead                    66
Metric and choice     17 candidates, M1 to M3 and the hand-over               21
APPLY sweep           STEPS steps, EVAL request LBP_SWEEP_LAT cycles after    68
                      the last, once its SW3 write is made
Evaluation            Request, L_IT issues, RX, pass end, selection           138
Hand-back             ``osd_done``, report                                    2
Total                                                                         2,046
====================  ======================================================  =======

The total is within the bound of 2,048 added cycles, with 2 to spare. The
five rows of the column selector are its ``csel_done`` latency of 4 x
STEPS + \|L\| + 25 = 345 cycles, which the unit testbench measures
(``make test-unit``, osd_select large variant, commit 76feaf6). The other
rows are unchanged. The osd_seq unit testbench measures the sequencer's
own cycles between steps: one from a pass end to the next request, from
the last index write's landing to the SCAN request, from the drain end to
the solver start and from the EVAL pass end to the selection request, and
none from ``csel_done`` to the first index write. Whether the whole window
stays within the bound is measured by ``make perf``, which has not yet been
run with lbp_osd in lbp_top.
The SCAN row is a bound. With groups of 4 addresses each cycle of the pass
is an issue or a hold, each hold cycle moves a row into the array
(section 8.6), and the last row then needs 64 cycles in the array. When
the rows are spread over the groups so that the arbiter has a row in each
cycle from the first row on, the SCAN takes R + 75 = 906 cycles, for a
total of 1,914. In a table with groups of one to three addresses, a group
end can add up to three hold cycles in which no row moves (section 8.6). Radius 1 leaves out the MARK_FAR pass
(143 cycles).
A window that converges, or runs with the post-processor disabled, keeps
the release figures, because the hand-over happens only after the last
selection of a window with no satisfying leg.

The bound assumes that the previous window's dump has ended when APPLY
is due, as the leg figures assume for CAPTURE. A dump held by result
backpressure holds APPLY for as long.

The latency target of the requirements, 2,400 cycles for one 16-iteration
leg, is defined for a window that is not post-processed and is measured
as before, with the post-processor disabled. A post-processed window
takes the leg's latency plus the cycles above, which have their own bound
of 2,048 added cycles (Interface Specification, section 9). ``make perf``
measures the added cycles on a worst-case window at the large build's
maximum size and reports them beside the target. On the window of the
``w32c12`` table with radius 2, order 16, \|U\| = 52, \|L\| = 64 and 441
local rows the RTL adds 1,475 cycles in each order, within the bound
(``make perf PERF_CODES=osd``, commit d9ba71f). The window holds fewer than
the budget's 831 rows and one-address groups, so the figure is below the
budget's 2,046.

8.11 Area and Timing
--------------------

The limit of 100,000 cells in the large build is for lbp_osd. The cells
that the post-processor adds to other units, an estimated 44,000 in lbp_vpu
for the selects of KEY and APPLY and 1,024 flip-flops in lbp_sol_select
for the prior copy of APPLY, are not part of it. Measured with
``make synth SYNTH_RUNS="large:lbp_vpu large:lbp_sched small:lbp_sched"``
on commit a8b3a17, the large lbp_vpu has 2,707,037 cells and 167,015
flip-flops and meets 450 MHz with +131.6 ps, against 2,489,640 cells and
166,058 flip-flops on commit 955809e before the post-processor. The
217,397 cells it gained are about five times the estimate, and the cause
has not been traced. lbp_sched has 6,932 cells and meets 450 MHz with
+453.7 ps in both builds. lbp_sol_select was not synthesized again. The
figures of lbp_osd in the large build are listed in the
following table. The collector, the array, the solver and the metric are
the ``make synth`` figures of section 8.8 on commit 74c2b3c. The selector is the ``make synth`` figure of section 8.5
on commit 76feaf6, and the index writer that of section 8.5 on commit
593fa1f. The whole unit, with the sequencer, is ``make synth`` with
``SYNTH_RUNS="large:lbp_osd:part"`` on a copy of commit af5b3af whose large
file list holds the seven post-processor modules, because lbp_top did not
instantiate lbp_osd on that commit.

=====================  ============  ===============  ============  ===========
Submodule              Flip-flops    Other cells      Total         Source
=====================  ============  ===============  ============  ===========
Column selector        6,647         36,698           43,345        make synth
Index writer           28            1,341            1,369         make synth
Row collector          4,266         24,371           28,637        make synth
Elimination array      4,351         11,865           16,216        make synth
Solver                 1,541         8,608            10,149        make synth
Metric                 520           4,852            5,372         make synth
Sum of the six         17,353        87,735           105,088
lbp_osd, whole         17,315        84,697           102,012       make synth
=====================  ============  ===============  ============  ===========

The whole unit comes to 102,012 cells, with an area of 15,369 um2 and a
worst setup slack of +332.7 ps against the 2,222 ps clock at the slow
corner before layout. It is over the limit by 2,012 cells (2.0 %), so
lbp_osd does not meet the specification's limit. The figure comes after
two reworks of the largest blocks, which took the collector, array, solver
and metric from 112,695 to 60,374 cells (section 8.8) and the selector
from 90,355 to 43,345 (section 8.5), and the miss stays a known issue. The
submodules are flattened into one netlist, and the whole is 3,076 cells
below the sum of the parts synthesized alone, so the sequencer's own cells
cannot be read from the figure. The worst paths are in the selector's
threshold and pick logic. In the small build the same target
(``SYNTH_RUNS="small:lbp_osd:part"``, same copy) gives 77,484 cells with
13,641 flip-flops, 11,873 um2 and +263.5 ps. The post-processor's changes
added 8.7 % to the large lbp_vpu, against an estimate of about 2 % for the
selects of KEY and APPLY.

The three paths to watch are listed in the following table with their
structure.

==========================  ====================================================================
Path                        Structure for 450 MHz
==========================  ====================================================================
Pivot broadcast             Column j and the occupied flag of one stage drive the select of at
                            most 65 bits of that stage only. No net spans two stages
Metric adder tree           Six levels of 9- to 14-bit adders, registered after the third (M1)
                            and the sixth (M2)
Histogram adders            Bin match and the 64-to-7 compressor in H1, the 7-bit saturating
                            add in H2, and the prefix sums split over S1 to S4
==========================  ====================================================================

Other paths of note are the sorter's broadcast of the new V to 64
comparators, the picker's taken loop and the collector's arbiter and
32-to-1 row select, each within one stage.

8.12 Units
----------

lbp_osd is split into the submodules listed in the following table.

======================  ========================================================================
Submodule               Job
======================  ========================================================================
lbp_osd_select          Key value, histograms, threshold, count table, picker and sorter
lbp_osd_index           Index writes of the local columns by ID
lbp_osd_collect         Row words, row registers, arbiter and the SCAN hold term
lbp_osd_eliminate       64-stage elimination array and the inconsistent flag
lbp_osd_solve           Free columns and back substitution of all candidates
lbp_osd_metric          Weight change of each candidate and the choice
lbp_osd (top)           Sequencer of steps 1 to 15, requests, hand-over and outcome
======================  ========================================================================

The changes to the other units are listed in the following table.

==============  ====================================================================================
Unit            Change
==============  ====================================================================================
lbp_sched       Three-bit mode. MARK raises CN1 to WB. No interlock outside ITER.
                ``sch_stall_scan`` for the stall on ``osd_hold_hz`` in SCAN, counted by the
                watchdog, not by ``sch_hold_cycle``
lbp_vpu         Plain reads and set-bit writes in MARK and SCAN. SCAN read of {LOCAL, INDEX, best}
                into the CN1 registers. Mark step at OUT. Index write port. KEY and APPLY in the
                sweep positions, candidate write at SW3
lbp_synd_check  Row flag per lane one cycle after RX (r_c, or the OR of NEAR bits in MARK_FAR).
                MARK_FAR leaves ``chk_unsat`` alone
lbp_cnp_array   Row flag delayed to FN and carried in the row queue, ``cnp_mark_out`` at OUT
lbp_edge_mem    Route queue pushes for MARK, message store written in ITER only
lbp_leg_ctrl    ST_OSD, hand-over and hand-back, ``leg_osd_active``, own requests idle in ST_OSD
lbp_sol_select  APPLY steps summed from ``vpu_apply_sw3`` two stages later. A selection of lbp_osd
                ranks without counting a solution
lbp_commit      OSD field of the record (beat 0, bits 39:37), outcome to the statistics
lbp_host        DEC_OSD copied at job start, STAT_OSD_RUN and STAT_OSD_SAT
lbp_top         lbp_osd instance and its nets
==============  ====================================================================================

8.13 Assertions
---------------

The concurrent assertions of the post-processor are listed in the
following table. The checker column names the block whose bound checker
carries the assertion. The checkers of the collector, the array, the
solver and the metric are bound in the osd_core unit testbench, and those
of the selector and the index writer in the osd_select unit testbench
(Lynton-BPD Verification Plan, section 1.1). The sequencer's checker is
bound with the top-level checkers, and the osd_seq unit testbench runs it
beside the checkers of all six submodules. Those of lbp_vpu and its
posterior bank are bound in the emem_vpu unit testbench and in the
top-level testbench.

===========================  ========================  ==================================================================
Assertion                    Checker                   Property
===========================  ========================  ==================================================================
a_osd_collect_known          Collector                 No unknown hold, E0 valid, empty, push, pop or group end bit
a_osd_collect_e0_known       Collector                 A row at E0 carries no unknown bit
a_osd_collect_no_drop        Collector                 Each offered row is pushed into an empty row register or one being
                                                       read, and each push reaches E0 once, in push order within its lane
a_osd_collect_start_clear    Collector                 The start empties the row registers, C2 and E0, and clears the
                                                       count of waiting rows and the hold term
a_osd_collect_one_pop        Collector                 At most one row a cycle leaves the row registers
a_osd_collect_pops_any       Collector                 A row leaves in every cycle in which a row register holds one
a_osd_collect_batch          Collector                 A group end pushes only when every row register is empty or being
                                                       read
a_osd_collect_e0_follows     Collector                 E0 is valid exactly in the cycle after a row leaves a row register
a_osd_collect_count          Collector                 The count of waiting rows equals the number of row registers that
                                                       hold a row
a_osd_collect_empty          Collector                 ``col_empty`` only with no row at C1, C2, in a row register or at
                                                       E0
a_osd_hold_bound             Collector                 A collector hold lasts at most LANES - 1 consecutive cycles
a_osd_elim_known             Array                     No unknown E0 valid, stage valid, pivot, flag or busy bit
a_osd_elim_start_clear       Array                     The start leaves no occupied stage, no row in stages 1 to 63 and
                                                       no flag
a_osd_basis_lead             Array                     The basis row of an occupied stage j has column j set and no
                                                       column below j
a_osd_basis_stable           Array                     An occupied stage stays occupied, with its basis row unchanged,
                                                       until the next start
a_osd_rows_balance           Array                     Rows at E0 = occupied stages + rows out of stage 63 + rows in
                                                       stages 1 to 63, counted from the start
a_osd_elim_flag_cause        Array                     The flag rises only when a row with r = 1 leaves stage 63
a_osd_elim_flag_sticky       Array                     The flag stays set until the next start
a_osd_elim_busy              Array                     ``elim_busy`` is high exactly when a row is in stages 1 to 63
a_osd_solve_known            Solver                    No unknown start, busy, candidate valid or last bit
a_osd_solve_x_known          Solver                    A streamed candidate carries a known index and x
a_osd_solve_solution         Solver                    Every candidate solves every basis row
a_osd_solve_base             Solver                    OSD-0 has every free bit 0
a_osd_solve_free_bit         Solver                    An order-1 candidate has exactly one free bit set
a_osd_solve_ascending        Solver                    The free bits of the order-1 candidates rise with the index
a_osd_solve_first            Solver                    The candidate stream starts at index 0
a_osd_solve_next             Solver                    The stream gives one candidate a cycle, the index rising by one
a_osd_solve_last             Solver                    The last candidate is the one whose index is the free count
a_osd_solve_end              Solver                    No candidate follows the last
a_osd_solve_order            Solver                    The free count does not exceed OSD_CS_ORDER (``sol_order``)
a_osd_solve_pivots_stable    Solver                    The pivots do not change while the solver runs
a_osd_metric_known           Metric                    ``met_done`` is never unknown, and the choice, dw and d it gives
                                                       are known
a_osd_metric_choice          Metric                    ``met_done`` gives the least dw, the first candidate with it, and
                                                       a d of that dw
a_osd_metric_done_time       Metric                    ``met_done`` comes four cycles after the last candidate
a_osd_metric_done_pulse      Metric                    ``met_done`` lasts one cycle
a_osd_metric_inputs_stable   Metric                    The priors and best bits do not change in the cycle after a
                                                       candidate
a_osd_select_known           Selector                  No unknown busy, done, request or insert bit, and a known step and
                                                       count where they are used
a_osd_select_start_idle      Selector                  ``csel_start`` comes only while ``csel_busy`` is low
a_osd_select_start_busy      Selector                  ``csel_busy`` rises in the cycle after ``csel_start``
a_osd_select_done_pulse      Selector                  ``csel_done`` lasts one cycle, with ``csel_busy`` low
a_osd_select_done_follows    Selector                  ``csel_busy`` falls only with ``csel_done``
a_osd_select_radius_stable   Selector                  The radius setting does not change while the selector is busy
a_osd_select_sweep_busy      Selector                  KEY requests come only while the selector is busy
a_osd_select_sweep_order     Selector                  The coarse, middle, fine and count sweeps each request their steps
                                                       in order from step 0
a_osd_select_sweep_whole     Selector                  At ``csel_done`` each of those four sweeps has requested STEPS
                                                       steps, and the pick \|L\| reads
a_osd_pick_ascending         Selector                  Pick reads name steps in non-decreasing order
a_osd_pick_hit               Selector                  Every pick read finds a key to take
a_osd_select_quota_range     Selector                  Q is 1 to 64 when not every marked key is kept
a_osd_keep_count             Selector                  The sorter takes min(64, marked) keys, marked as counted in the
                                                       coarse sweep, in ascending sweep index, and no key while it is
                                                       full
a_osd_sorted                 Selector                  Sorter entries stay in ascending (V, sweep index) order
a_osd_select_cycles          Selector                  ``csel_done`` comes within 4 x STEPS + \|L\| + 25 cycles of
                                                       ``csel_start``
a_osd_index_known            Index writer              No unknown busy, done or write bit, and each write carries a known
                                                       ID and column
a_osd_index_start_idle       Index writer              ``idx_start`` comes only while the index writer is idle
a_osd_index_done_pulse       Index writer              ``idx_done`` lasts one cycle
a_osd_index_inputs_stable    Index writer              ``csel_count`` and ``csel_index`` do not change from ``idx_start``
                                                       to ``idx_done``
a_osd_index_in_run           Index writer              Index writes come only between ``idx_start`` and ``idx_done``
a_osd_index_order            Index writer              Write k names column k, and k is below \|L\|
a_osd_index_back_to_back     Index writer              The writes of a run come in consecutive cycles
a_osd_index_id               Index writer              Each write names the physical ID of its column's sweep index
a_osd_index_done_count       Index writer              ``idx_done`` follows exactly \|L\| writes, two cycles after the
                                                       last
a_osd_index_done_time        Index writer              ``idx_done`` is raised two cycles after the last write
a_osd_drain_balance          Sequencer                 At the drain end, rows pushed into the row registers = rows taken
                                                       by stages + rows out of stage 63
a_osd_start_clear            Sequencer                 In the cycle after a start, every row register, E0 and every stage
                                                       are empty and the inconsistent flag is clear
a_osd_unsat_match            Sequencer                 The MARK_NEAR count equals ``sel_best_unsat``
a_osd_one_engine             Sequencer                 No pass, sweep step and index write of the post-processor overlap
a_osd_apply_dump             Sequencer                 No APPLY step while ``cmt_dump_busy`` is high
a_osd_outcome_rank           Sequencer                 The outcome is solved exactly when the selection of step 14 raises
                                                       ``sel_flip``
a_osd_solved_count           Sequencer                 An evaluation count of 0 gives the outcome solved. The converse
                                                       holds only on tables whose rows name each variable once, and is
                                                       not asserted
a_osd_known                  Sequencer                 No unknown output bit after reset, and known mode, sweep fields
                                                       and count with each request
a_osd_*_pulse                Sequencer                 ``osd_done``, ``osd_abort``, ``osd_pass_req``, ``osd_sel_req``
                                                       and the submodule clear last one cycle
a_osd_start_idle             Sequencer                 ``leg_osd_start`` comes only while the sequencer is idle
a_osd_end_once               Sequencer                 Each start gets one ``osd_done`` or ``osd_abort``, given while
                                                       the sequencer is idle
a_osd_skip                   Sequencer                 \|U\| above OSD_MAX_UNSAT gives ``osd_done`` with code 1 in the
                                                       next cycle and no pass
a_osd_abort_follows          Sequencer                 A pass that ends with ``sch_pass_abort`` gives ``osd_abort`` with
                                                       code 0 in the next cycle, and no other cause does
a_osd_code_held              Sequencer                 ``osd_code`` changes only with the hand-back or after a start
a_osd_*_state                Sequencer                 Each pass, KEY step, index write, APPLY step and selection
                                                       request comes in its own step, MARK_FAR only at radius 2
a_osd_apply_order            Sequencer                 APPLY requests steps 0 to STEPS - 1 back to back, the last one
                                                       flagged (with a_osd_apply_back_to_back)
a_osd_apply_d_stable         Sequencer                 ``osd_apply_d`` does not change while the sequencer is in APPLY
a_osd_sel_state              Sequencer                 The selection request carries the count of the EVAL pass and
                                                       follows its end by one cycle
a_osd_no_solution_count      Solution selector         A selection of lbp_osd leaves ``sel_found`` unchanged
a_apply_alone                Solution selector         No APPLY step reaches the group sums beside a LEG_END step
a_osd_start_cause            Leg controller            ``leg_osd_start`` only after the last selection of a window with
                                                       ``sel_found`` at 0 and the post-processor enabled
a_osd_start_taken            Leg controller            Every such selection is followed by ``leg_osd_start``
a_osd_quiet                  Leg controller            In ST_OSD its own pass request, sweep step and selection request
                                                       are idle, with ``leg_pass_first_iter`` low and no mix. The
                                                       checkers of the scheduler, lbp_vpu, the context store and the
                                                       selector apply their rules to the merged requests
a_osd_ctx_busy               Leg controller            ``leg_ctx_busy`` is high throughout ST_OSD
a_osd_report_hand_back       Leg controller            ST_OSD ends only with ``osd_done`` or ``osd_abort``, and the
                                                       report follows in the next cycle
a_osd_code_not_run           Leg controller            ``leg_win_osd`` is 0 on a window that was not handed over and on
                                                       an error record
a_osd_field                  Commit unit               Beat 0 carries ``leg_win_osd`` in bits 39:37, and 0 on an error
                                                       record
a_osd_to_host                Commit unit               ``cmt_win_osd`` is the OSD field of the record just ended
a_osd_latch                  Host                      At the job start the settings are DEC_OSD as it stood, with
                                                       CS_ORDER held to 16 and MAX_UNSAT to 1 .. 64
a_osd_field_only             Posterior bank            A mark write changes only its mark bit, and an index write only
                                                       LOCAL and INDEX, of the named entry, and no other entry's D
a_osd_mark_no_count          Posterior bank            COUNT, OPEN, TAG, SNAP and P do not move in MARK or SCAN
a_osd_mark_kind_whole        lbp_vpu                   A segment pushed into a non-empty OUT queue has the pass kind that
                                                       the plane registers hold
a_osd_mark_planes            lbp_vpu                   The plane copies of the pass kind at OUT agree
a_osd_scan_read              lbp_vpu                   A SCAN read registers {LOCAL, INDEX} of the entry for RX
a_osd_scan_cn1               lbp_vpu                   After a SCAN RX every slot of ``vpu_q8_cn1`` is {0, LOCAL and slot
                                                       valid, INDEX} of its bank's read
a_osd_key_fields             lbp_vpu                   A KEY step returns {FAR, NEAR, best, P} of every position at SW1
a_osd_apply_bit              lbp_vpu                   ``vpu_apply_sw3`` is best XOR (LOCAL and d[INDEX]) of the entries
                                                       selected at SW1, with d at SW2
a_osd_apply_write            lbp_vpu                   After SW3 the non-best array holds ``vpu_apply_sw3`` at the
                                                       step's entries
===========================  ========================  ==================================================================

8.14 Cases Worked Through
-------------------------

The cases listed in the following table were worked through the design
above. The unit testbenches also run the cases of the selector and the
collector as directed windows and systems (Lynton-BPD Verification Plan,
section 1.1). The others need the sequencer and the changed units. The
top-level cases of the post-processor run both in the small build and
passed on commit d9ba71f (Lynton-BPD Verification Plan, section 3.10), but
which rows below each case reaches has not been traced.

===============================================  =======================================================
Case                                             Outcome
===============================================  =======================================================
Layered job, MARK segments read at HZ as ITER    Would fold D into P (P of a NEAR variable rises by 1
reads                                            and its mark clears) and move COUNT. MARK and SCAN
                                                 reads are plain, and MARK write-backs move no COUNT
100 marked variables of equal V (saturated       Keeping keys below T keeps none, and keeping keys up
posteriors)                                      to T keeps 100. The quota Q keeps the first 64 in
                                                 sweep order
64 kept keys in one sweep step                   A collection that ranks keys as they arrive would need
                                                 64 inserts in a cycle. The count sweep and the pick
                                                 give one insert a cycle, 64 cycles in all
Satisfying correction counted by the selector    ``sel_found`` would rise and SOLUTIONS count it. The
                                                 selector knows the request of lbp_osd by
                                                 ``leg_osd_active`` and does not count it
SCAN rows of U that touch no local column        Up to 63 all-zero rows join the 768 rows that
                                                 touch L, so R = 831
Collector hold of a SCAN pass                    The interlock hold statistic would count it.
                                                 ``sch_hold_cycle`` stays the interlock stall, and
                                                 the watchdog counts both
Chain c0 .. c3 of section 8.2                    v2 takes two NEAR writes and stays NEAR, so it is a
                                                 local column and the fix is found
Last leg's LEG_END made with the mix             Cannot happen. The post-processor runs only after
                                                 all LEGS legs, and the last has no mix, so P is
                                                 its posterior
Total marked count below 64                      All marked variables are local. The middle and
                                                 fine sweeps still run, their results are ignored,
                                                 and the count sweep counts every marked key as
                                                 below T
100 marked keys, 50 in each of two coarse bins   No coarse bin reaches 64, but the prefix does in
                                                 the second, so the middle and fine sweeps find T
                                                 within that bin and the sorter takes 64 keys
Last row of the SCAN in the last row group       C2 pushes it in the cycle in which the last
                                                 segment retires. It counts at C2 and in its row
                                                 register, so the drain waits for it
A row group closes LANES rows while rows wait    The hold keeps the next group end at HZ until at
                                                 most 4 rows wait, so every push finds its row
                                                 register empty or being read, and the hold lasts
                                                 at most LANES - 1 cycles
Rows left in the collector by an abort in SCAN   Cleared at the next start, so no stale row enters
                                                 the next window's system
A row of U with no local variable                Offered as an all-zero row with r = 1, flagged
                                                 inconsistent at stage 63
Free column at or above \|L\|                    Not a candidate
Swap requested during the post-processor         ``leg_ctx_busy`` is high, the swap waits
Reset in any step                                Control state resets, and D is cleared by the next INIT
===============================================  =======================================================
