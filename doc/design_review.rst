=============================
Lynton-BPD Design Review
=============================

1. Scope
========

The plan was reviewed twice, and each later change of the architecture once
more, by reading the design against the requirements and working concrete
cases through it. No case below was found by simulation.
Each row gives the failing case, its severity, the fix taken and the test
or run that covers it. A name in parentheses after a unit test is a phase,
test or run of that testbench. Unit tests, top-level cases, model
self-checks and assertions named here run in ``make test``, and proofs
in ``make formal``. ``make perf``, ``make lengths``,
``make accuracy``, ``make synth`` and ``make gls`` run outside it, and their
figures are those of the Lynton-BPD Verification Plan. A row marked
planned names a test or run that does not exist yet.

2. First review
===============

The findings of the first review are listed in the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     A 4-segment group followed by a 1-segment       Critical   Segments leave OUT in read order, one group a   Unit tests emem_vpu (mixed groups) and
      group reach write-back together, so a bank and             cycle, each after its group passed FN. Write    engine_ctrl (sched_modes, sched_drain). Case
      a message port take two writes and one R' is               groups equal read groups.                       mixed_segments. Assertions a_bank_one_write,
      lost. The iteration wrap does the same.                                                                    a_write_in_read_order and
                                                                                                                 a_edges_once_per_pass
2     An iteration shorter than the pipeline reads R  Critical   The message store is read at HZ after any       Case row_weight_single_group; unit test
      before the previous write, or reads                        hold, and a same-cycle write is bypassed. A     emem_vpu (same-cycle read and write)
      uninitialized RAM after reset.                             leg's first iteration makes no read.
3     An abort leaves pending bits set, so every      Critical   Pending bits, tags and snapshots are reset      Cases bank_conflict_abort and
      later job holds on them.                                   state and every init sweep clears them. The     bank_conflict_abort:layered (conflict, then a
                                                                 issued segments finish before the window ends.  clean job) and reset_mid_traffic. Unit tests
                                                                                                                 emem_vpu (conflict abort) and engine_ctrl
                                                                                                                 (sched_hold: the watchdog, then a clean
                                                                                                                 pass). Assertion a_count_drained. No legal
                                                                                                                 table raises the watchdog, so no case does
                                                                                                                 (Verification Plan, section 12)
4     Flooding with a zero syndrome skips the update  Critical   The init and leg-end sweeps clear D.            Case flooding_sequence
      sweep, so D keeps stale sums into the next
      window or leg.
5     The last W - C rounds of a job are never        Critical   The last window of a job commits every          Cases single_error_last_buffer and
      committed, so an error there that flips an                 variable (commit flags are ignored) and has no  single_error_last_buffer_one
      observable is lost.                                        fold.
6     Layered: a satisfying decision at iteration i   Serious    Snapshot and tag per variable. A full zero-     Case layered_flip_after_satisfying. Unit
      is flipped at i + 1 and never seen.                        parity iteration stops the leg with the         tests engine_ctrl (layered_runs) and emem_vpu
                                                                 snapshots.                                      (layered tags). Model self-check
                                                                                                                 decision_flip_after_satisfying_is_reported
7     Random (6,24) codes and dense-round windows     Serious    Holds are budgeted, layers (second review,      make perf, worst period: 120 cycles (random),
      cannot keep consecutive groups disjoint, so an             case 1) remove holds inside a layer, and the    119 (w32), 127 (w32c12) and 96 (qc and hgp).
      iteration passes 128 cycles.                               compiler repacks the iteration wrap.            make lengths, compiler's cycle model: 124 for
                                                                                                                 the (6,24) code of large_smoke, and 131 for
                                                                                                                 the table of large_phenom_qc compiled without
                                                                                                                 its layout hints, so the finding stands for
                                                                                                                 that table (Verification Plan, section 7.4)
8     The HZ hold path is about 3 ns.                 Serious    A PC stage registers one hazard term per        Unit tests emem_vpu (layered runs, layered
                                                                 plane, so HZ ORs 8 terms.                       boundaries) and engine_ctrl (layered_runs,
                                                                                                                 layered_hold_bound), each against its own
                                                                                                                 pending-state model. make synth: slack of the
                                                                                                                 PC interlock terms 1,011.5 ps (small) and
                                                                                                                 450.2 ps (large), Microarchitecture section
                                                                                                                 6.3
9     The RQ and CN stages exceed the period.         Serious    Split into RX, CN1 and CN2.                     make synth at 2,222 ps, slack of RX 1,436.9
                                                                                                                 ps, CN1 1,025.6 ps and CN2 1,218.5 ps (small
                                                                                                                 build), RX 873.9 ps (large lbp_vpu), CN1
                                                                                                                 605.6 ps and CN2 1,146.6 ps (large
                                                                                                                 lbp_cnp_array), Microarchitecture section 6.3
10    The latency budget left out the evaluation      Serious    Booked in the budget. The evaluation pass now   make perf, layered order: 2,209 cycles
      pass.                                                      runs beside the leg-end sweep.                  (random), 2,198 (w32), 2,333 (w32c12) and
                                                                                                                 1,814 (qc and hgp) with every step counted
====  ==============================================  =========  ==============================================  ==============================================

3. Second review
================

The findings of the second review are listed in the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     With row groups that each depend on the one     Serious    Layers in the table (LAYER_LAST). Rows of a     make perf: 32 layers of the qc and hgp
      before, an iteration of 32 groups of 3                     layer read the posteriors left by earlier       windows in 96 cycles with no hold, 16
      segments takes 192 cycles, so 16 iterations                layers and may share variables. The interlock   iterations in 1,814 cycles. Cases
      take 3,072 cycles against the 2,400 limit.                 applies only between layers.                    layered_shared_rows and layered_boundary_read
2     A leg that ends at its cap is evaluated on      Critical   At the cap the last update is written, the      Unit test engine_ctrl (leg_converge,
      candidate bits of an earlier leg, and with a               sign of P of every variable is captured, and    leg_layered). Cases cap_satisfying and
      cap of 1 the candidate is the prior's sign.                only then the evaluation pass starts.           cap_one_capture
3     Discarding by TLAST count after a framing       Critical   TUSER marks the first beat of a job. After a    Unit test ingest; cases framing_lost_tlast,
      error shifts every later job by a round when a             framing error the ingest discards up to the     framing_extra_tlast, framing_early_tuser and
      TLAST was lost.                                            next marked beat.                               framing_missing_tuser
4     Fixed slot-to-plane wiring leaves legal codes   Critical   Rows may span 1 to 32 segments, and rows of     Cases row_weight_1_32 and weight_limit_rows.
      with no loadable table, because a weight-32                one group may share variables. The iteration    Model self-check
      row fits 4 segments only when perfectly                    section and the message store hold 256          weight_limit_code_fits_the_small_build. make
      balanced across planes.                                    addresses.                                      lengths: every table fits the 256 addresses,
                                                                                                                 the weight-32 codes with L_IT of 120 to 122
                                                                                                                 (Verification Plan, section 6.4)
5     The observable matrix of 64 dense observables   Critical   Every variable carries a 64-bit observable      Unit test commit; case dense_observables
      does not fit in the output sections.                       mask and a commit flag. A sweep over the best
                                                                 bits XORs the masks. The commit section keeps
                                                                 only fold rows.
====  ==============================================  =========  ==============================================  ==============================================

4. Layered Order Review
=======================

The layered order of the Microarchitecture, section 5, was reviewed before
its RTL against the requirements and that section alone. The findings are
listed in the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     The first read of a new layer sees the OPEN     Critical   Reads of a LAYER_START segment use OPEN and     Unit test emem_vpu (layered boundaries). Case
      bit left by the layer before, so it neither                not LAYER_START for the value and the fold.     layered_single_layer
      folds nor sees that layer's update. With one
      layer an iteration, address 0 reads the prior
      forever.
2     A conflict stops the issue inside a group, so   Critical   Already handled: the youngest issued segment    Unit test engine_ctrl (layered_abort). Case
      the group never reaches FN and the pass never              closes its group and the pass, and the          bank_conflict_abort:layered
      ends. A conflicting segment leaves a COUNT                 interlock is off after the stop. Written into
      that never returns to 0.                                   section 2.2; the INIT sweep clears COUNT.
3     LAYER_LAST inside a group makes the next        Serious    LAYER_LAST counts only with GROUP_LAST (also    Unit test engine_ctrl (layered_runs,
      segment wait for a write that needs the                    in the Interface Specification, section 5.4).   LAYER_LAST inside a group). Assertion
      segment itself.                                                                                            a_layer_end_group
4     A table without LAYER_LAST on its last          Serious    The scheduler raises LAYER_START on address 0   Unit test engine_ctrl (layered_runs, wrap
      address makes the wrap no boundary, so R is                of every iteration.                             without LAYER_LAST). Assertion
      read before its write.                                                                                     a_wrap_layer_start
5     The iteration flag of an earlier run is taken   Serious    sch_pass_start clears the flag and its          Unit test engine_ctrl (layered_flag, short
      for the first iteration of a short run, so a               iteration name.                                 run after a failed run). Case
      satisfying iteration is passed over.                                                                       layered_flip_after_satisfying
6     A failure of iteration i - 1 set two cycles     Serious    Results carry their iteration, and the set and  Unit test engine_ctrl (layered_flag, late
      after RX lands after the flag moved to                     the change of iteration happen in one stage.    failure at the wrap)
      iteration i.
7     The tag origin is not defined, so a tag can     Serious    INIT sets every tag and the current tag to 0,   Unit test emem_vpu (layered tags). Case
      look current across legs or after INIT.                    and the current tag cycles 1 to 3.              multi_leg_strengths:layered
8     At full size a random code allows only one to   Serious    Budget written into section 5.7. The compiler   make perf: the random, w32 and w32c12 codes
      three layers within 128 cycles.                            picks the layer count against it.               compile to one layer and take 120, 119 and
                                                                                                                 127 cycles (Verification Plan, section 7.3)
9     Field names of section 2.2 and section 5        Minor      One set of names, listed in section 2.2.        No test. The fix is to the text only
      differ.
====  ==============================================  =========  ==============================================  ==============================================

5. Code Table Path and Edge Memory Review
=========================================

The context store of the Microarchitecture, section 7, and the address
copies of the edge memory, section 2.4, were reviewed against the
requirements and those sections alone. The findings are listed in
the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     The route queue push takes the ITER bit from    Serious    The push register carries the ITER bit with     Proof lbp_edge_mem. Assertion
      DEC without its valid, so a bubble at an                   the HZ valid and the stall, so it equals an     a_push_is_iter_read in the unit test emem_vpu
      ITER_END wait pushes stale routing and the                 HZ cycle of an ITER segment.                    and every top-level case
      next update goes to other variables.
2     Prior words written one 64-bit word at a time   Serious    None needed: the loader delivers a whole step   Case load_stop_sections (every prior word of
      into macros without a write mask overwrite                 of 512 prior bits in one write. Section 7.2     three steps)
      their neighbours.                                          now says so.
3     cmt_ctx_busy rises at the first read, a cycle   Serious    Busy is high in the request cycle. Section 4    Proof lbp_ctx_store and assertion
      after the observable request, so a swap in                 names the request as the start.                 a_obs_no_swap. Cases swap_last_window and
      that cycle makes the last window read the new                                                              load_end_last_window
      table's masks.
4     Positions arriving out of order, or a load      Serious    The gather slot is named by the position, the   Cases load_stop_sections and
      stopped part way, shift the gathered words of              loader's parse counters restart at every load,  observable_positions
      the next load by the words left behind.                    and section 7.2 states the order as the
                                                                 loader's guarantee.
5     The encoding of the commit flags word is not    Minor      The flags are position 64 of the 7-bit          Case observable_positions
      given, so group 12 may never be written.                   position.
6     The read and write enables of the lane RAMs     Minor      Every lane has its own enable registers and     make synth: slack of the large lbp_edge_mem
      still reach all 32 RAMs from one net.                      every plane of the route queue its own push     387.2 ps, Microarchitecture section 6.4
                                                                 and pop registers.
7     Section titles of sections 5 and 6 are broken.  Minor      Fixed.                                          No test. The fix is to the text only
====  ==============================================  =========  ==============================================  ==============================================

6. One-Adder Posterior Bank Review
==================================

The one write-back adder per posterior bank of the Microarchitecture,
sections 5.1, 5.3 and 6.6, was reviewed before its RTL against the
requirements and those sections alone. Write-backs to consecutive banks
were worked through them cycle by cycle, and the timing budget was
recomputed. The findings are listed in the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     The bank write enable is only said to carry     Serious    Every bank registers its own write enable       Unit test emem_vpu (layered disjoint banks:
      sch_valid_wb. In cycle t a segment at WB                   (its bit of emem_bank_wr_en_wx, which carries   one-segment groups written one a cycle to
      writes entry 3 of bank b with +5, and in cycle             sch_valid_wx) at WX with its entry and step     alternate banks, with gaps and holds). A copy
      t + 1 the next one writes bank c only. Bank b              registers. The enable is reset to 0 and         whose enable holds once set fails that test
      still holds (3, +5), so D takes 2 x 5 and                  reloaded at every WX, so a bank that no lane    at its first check of D. Assertions
      COUNT wraps from 0 to 15. Every later layer                writes takes 0. Only the enable selects the     a_sum_still, a_sum_write,
      start holds on it until the watchdog aborts,               write terms and decrements COUNT. Section 5.3   a_count_no_underflow and a_wb_valid. make
      and flooding corrupts D silently. An enable                now says so.                                    gls: a later netlist of the small build
      register without reset drives COUNT,                                                                       leaves reset from X with every control output
      vpu_hazard_hz and sch_stall to X.                                                                          known (Verification Plan, section 9.3)
2     The timing argument cites the posterior bank    Minor      The write-back path (section 5.3) and its       make synth SYNTH_RUNS=small:lbp_vpu, paths
      read (HZ to RX) at 1,021.8 ps, a path that                 measured slack (section 6.6) replace the        from the WB entry and step registers with one
      ends at RX. The write-back path ends at the                claim.                                          adder per entry: 1,292.0 ps (section 6.6).
      entries, whose worst slack is 202.8 ps.                                                                    Not measured in the large build
3     The decision rule of section 6.6 cannot see     Minor      The rule takes the slack of the paths from the  make synth SYNTH_RUNS=small:lbp_vpu on both
      the write-back path, because the entries'                  WB entry and step registers, with a             structures and large:lbp_vpu (section 6.6).
      worst path starts at the UPDATE sweep's entry              tolerance. The lbp_vpu rows of section 6.3 are  The large entries fall to 19.2 ps, so one
      register, and the rows of section 6.3 do not               marked as measured with one adder per entry,    adder per entry is kept
      say which structure they measured.                         and section 6.6 names the text that applies
                                                                 when the rule rejects the change.
4     The routing ORs the entries of a conflicting    Minor      No fault: the ORed entry number is carried      Assertions a_count_no_underflow, unqualified,
      segment, so its write can land in an entry                 from HZ to WB, so the HZ read counts the same   and a_count_drained (every COUNT is 0 at an
      never read. COUNT underflows from 0 to 15 and              entry that the write retires, and COUNT         INIT sweep); cases bank_conflict_abort and
      a check of no decrement at 0 fires in every                cannot underflow. D of that entry takes the     bank_conflict_abort:layered (conflict, then a
      conflict test.                                             R' - R of the ORed lane, and the window ends    clean job against the model); unit test
                                                                 in an error record. Section 5.3 says so, and    emem_vpu (layered abort and reset)
                                                                 section 5.5 no longer says that a COUNT can
                                                                 be left behind.
====  ==============================================  =========  ==============================================  ==============================================

No reset in mid-pass was worked through the text beyond finding 1. Section
5.1 now states that COUNT, OPEN, TAG, SNAP and the WB enable registers are
reset, and that P, D and the WB entry and step registers are not.

7. Iteration Decision, Padding and Leg Controller Review
========================================================

The iteration decision after an early go (Microarchitecture, section 5.5),
the read-after-write rule of the message store at an address whose every
lane is padding (section 5.3) and the leg controller without clamps or an
abort path for the evaluation pass (section 4.1) were reviewed against the
requirements and sections 4 and 5 of the Microarchitecture alone. The RTL,
the tests and the Interface Specification were not read, so the host's
clamps and the row-group rule that the text cites were taken as stated.
Concrete table shapes, holds, caps and aborts were worked through the text
cycle by cycle. The findings are listed in the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     The decision takes the checker's state two      Minor      Section 5.5 names the cycle in which each of    Proof lbp_converged_sched_prove, whose
      cycles after an ITER_END at RX, and the rows               end_iters_q and chk_iter_fail is loaded, and    checker model puts a result on record two
      that close at the ITER_END address set                     states that the decision reads the flag with    cycles after RX. Unit test engine_ctrl
      chk_iter_fail two cycles after RX too. The                 the results of the rows closing at ITER_END     (layered_runs, layered_flag and
      text does not say whether the take sees that               already in it.                                  layered_short_section), which checks every
      set. Read as registers (end_iters_q loaded one                                                             row of the last decision of a converged
      cycle after RX, chk_iter_fail two cycles after                                                             layered run
      RX), it does not. With L_IT = 8 and the only
      unsatisfied check in a row that ends at
      address 7, the run then ends converged with
      that check unsatisfied.
2     The read-after-write rule of section 5.3 at     Minor      Section 5.3 states the rule up to a stop. The   Proof lbp_sched_emem_store, outside passes
      addresses with a valid slot is stated without              stale R only moves D, the window ends in its    cut short by a stop. No test makes the
      the abort. L_IT = 8, one layer, cap 2,                     error record, and the next INIT rewrites P and  stopped pass of the failing case
      addresses 0 to 3 form one group, and a row at              D. The proof leaves out stopped passes, and     (Verification Plan, section 8.3)
      address 0 fails in iteration 1. Its result is              a_read_after_write exempts the reads made
      on record before ITER_END (address 7) issues               after a stop.
      in cycle X, so address 0 of iteration 2 issues
      at X + 1. Address 7 conflicts and aborts at PC
      at X + 2, and with the interlock off address 0
      of iteration 2 passes HZ at X + 4, before the
      write of iteration 1 at address 0 lands at
      X + 6. A bound checker or proof written in the
      stated form fails in this abort case.
3     The controller has no abort path for the EVAL   Minor      Asserted by a_eval_no_abort in the leg          Assertion a_eval_no_abort in the unit test
      pass, and its proof assumes that no                        controller's bound checker, which section 4.1   engine_ctrl and every top-level case. Not
      sch_pass_abort comes with one (Scheduler row               names beside the host's terms. A scheduler      proved (Verification Plan, section 8.3)
      of the table in section 4.1). The text names a             proof of it is not set up.
      bound checker for the host's terms but no
      check of this one, so the argument of section
      4.1 is run nowhere. If an abort did come, the
      controller would request selection with the
      count of a partial pass, and a leg stopped
      before its unsatisfied rows would be selected
      as satisfying.
====  ==============================================  =========  ==============================================  ==============================================

The iteration decision survived L_IT of 1, 4, 5 and 6 with and without
holds at HZ, caps of 1, 2 and 255, early goes in two iterations in a row
and into the cap iteration, a run that converges after an early go, a
conflict at ITER_END without an early go (the abort comes at PC before the
take), a new run after an EVAL pass and after a window boundary, a reset in
mid-run and ITER_END on an all-padding address. The count needs no width
beyond that of the cap, because only iterations i and i + 1 can be
uncounted at once and the iteration being decided never passes the cap.
The wait adds nothing to the budget of section 5.7 in a random code,
because it overlaps the hold at the iteration wrap, and about six cycles
an iteration in a windowed code without holds.

The padding rule survived an all-padding address 0 that carries ITER_START
and LAYER_START (it clears OPEN and advances the tag in order, and the next
segment of its group holds on OPEN clear), an all-padding ITER_END address,
two all-padding addresses at the start of a group, an address with one
valid lane (the read of that lane's variable waits for the write of the
address through the first read of the variable in its layer), a read and a
write of one address in the same cycle, the first window after reset and
after a swap to a table with a longer L_IT, the hold bound of section 5.7
with the reader one address later, and flooding order, whose passes drain
between iterations.

The leg controller survived LEGS and SOL_TARGET of 1 and 16, SOL_TARGET
above LEGS, caps of 1 and 255, register writes during a job, jobs back to
back from the queue with new settings, a job ended by an error (the
controller is idle before ``cmt_job_done``) and a job started in the first
cycle after reset. Neither cause of an abort can reach the EVAL pass. A
layered run with a cap of 1 still walks the whole iteration section in the
same context, the interlock is not checked for EVAL segments, and at most
seven of them are in flight against the limit of 64.

8. Post-Processor Review
========================

The localized ordered-statistics post-processor of the Interface
Specification, sections 4.7 to 4.10, was reviewed as a plan before its
RTL, independently of its writing. Cases were worked through it in
ordinary operation, at limits and mode changes, and against its budgets.
The findings continue the numbering of the first review and are listed in
the following table. Each is fixed in the plan except finding 14, which
gives the reason for no change.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
11    Chain c0{v1}, c1{v1,v2}, c2{v2,v3}, c3{v3}      Critical   A mark is a set-bit write (D OR mark), and the  Top-level cases osd_chain_marks and
      with the error {v1,v2,v3}, from which BP                   index write replaces only its own field.        osd_chain_marks:layered (the chain, and x in
      leaves {v1,v3}, so U is {c1,c2}. A mark added              Neither goes through the write-back adder.      12 rows of U with 12 marks at each radius),
      through the write-back adder gives v2 two                                                                  whose generator also requires that marks kept
      marks, which carry into the next bit, so v2                                                                as parity change the records. Both passed on
      leaves L and the correction is never found.                                                                commit d9ba71f, every record matched against
      With radius 2 and column weight 12 the marks                                                               the model (Verification Plan, section 3.10).
      carry into the local flag and the index.                                                                   Assertion a_osd_field_only of the posterior
                                                                                                                 bank (Microarchitecture, section 8.13), bound
                                                                                                                 in the top-level and emem_vpu testbenches
12    Radius 2 marks about 1,000 variables, and 64    Critical   Radius-1 variables rank ahead of radius-2       Unit test osd_select (radius 1 above 64 with
      of them are cheaper than every variable of the             ones. An unsatisfied row with no local          radius 2), whose local columns are matched
      unsatisfied rows. L then misses U, every local             variable enters the elimination as an all-zero  against a plain sort of the keys, and unit
      row has r = 0, d = 0 passes as a solution, and             row with r = 1, so the system is inconsistent   test osd_core (zero row with r = 1), whose
      the outcome is false. With L covering one of               (Interface Specification, sections 4.8 and      array must report the system inconsistent.
      two unsatisfied rows, the window is reported               4.9). The selector's key puts the class ahead   Top-level cases osd_cheap_radius2 and
      solved with UNSAT above 0.                                 of the flip cost, and the collector offers      osd_uncovered_row (more than 64 radius-1
                                                                 such a row (Microarchitecture, sections 8.5     variables, an unsatisfied row without a local
                                                                 and 8.6).                                       variable, outcome inconsistent), in both
                                                                                                                 orders, passed on commit d9ba71f. Assertion
                                                                                                                 a_osd_solved_count of lbp_osd
13    Two legs. The best is leg 0 (3 unsatisfied,     Critical   The weight of the post-processed candidate is   Top-level cases osd_weight_one_leg and
      weight 150), and the other candidate store                 summed over the bits written, never over the    osd_weight_two_legs, in both orders, where the
      holds leg 1 (7 unsatisfied, weight 400). The               store's earlier contents (Interface             store's earlier contents differ from the
      post-processed candidate weighs 162, but a sum             Specification, section 4.10).                   post-processed candidate, WEIGHT matched
      read before the write gives 400, so WEIGHT is                                                              against the model. All four passed on commit
      wrong and a tie on the count can be ranked                                                                 d9ba71f
      wrongly.
14    A window that runs one 16-iteration leg and is  Serious    No change to the target, which is defined for   make perf: the added cycles on a window of the
      then post-processed takes about 2,300 + 2,000              one 16-iteration leg and measured as before.    w32c12 table at radius 2 and order 16 (64
      cycles, over the 2,400-cycle latency target.               The post-processor has its own bound of 2,048   local columns, 52 rows of U), as the latency
                                                                 added cycles, reported beside the target, and   with ENABLE set minus the latency with ENABLE
                                                                 is disabled at reset (Interface Specification,  clear, and the 16-iteration latency of a
                                                                 sections 8.1 and 9). With 5 cycles of margin    converging window with ENABLE clear and set
                                                                 in the budget of the Microarchitecture,         (same figure). Passed on commit d9ba71f: 1,475
                                                                                                                 cycles added in each order, and the same
                                                                                                                 converging latency with ENABLE clear and set
                                                                 post-processing cannot overlap the next         (Verification Plan, section 7.6)
                                                                 window.
15    Keys arrive 64 a cycle in sweep order, which    Serious    Equal keys are ordered by sweep index, not by   Unit test osd_select, which matches the local
      is not ID order. A running top-64 of (key, ID)             ID, in the model and the RTL (Interface         columns against a plain sort of all marked
      needs a 64-key sorter and a merge loop, about              Specification, section 4.8). Three histogram    keys on every window, with equal keys (tie at
      100K cells and a new critical path, and a                  sweeps of 32 bins (coarse V[12:8], middle       the 64th key, all keys equal, saturated
      radix select on 24-bit keys needs five sweeps,             V[7:3], fine V[2:0]) find the threshold T of    extremes), and assertions a_osd_sorted,
      which passes the 2,048-cycle bound.                        the V_MAX-th key and the quota Q, a count       a_osd_keep_count and a_osd_select_cycles. make
                                                                 sweep counts the kept keys of each step, and    synth of lbp_osd_select alone in the large
                                                                 the pick reads them one a cycle into a          build: 43,345 cells and +316 ps at 450 MHz
                                                                 64-entry sorter (Microarchitecture, section     (commit 76feaf6). Top-level case
                                                                 8.5).                                           osd_equal_keys, in both orders (93 saturated
                                                                                                                 radius-2 keys with the cut inside them),
                                                                                                                 passed on commit d9ba71f. make synth of
                                                                                                                 lbp_osd in both builds: 77,484 cells small and
                                                                                                                 102,012 large (Microarchitecture, section
                                                                                                                 8.11)
====  ==============================================  =========  ==============================================  ==============================================

9. OUT Pop Review
=================

The OUT pop of the Microarchitecture, sections 2.2, 2.4, 2.5 and 6.4, was
changed to give every plane its own OUT queue, popped by a registered
plane copy of the scheduler's early OUT valid, with WX copies loaded from
the OUT copies. The change was reviewed against the requirements and the
changed sections of the Microarchitecture. Group shapes, stalls, stops and
resets were worked through it cycle by cycle, and the loads of the copies
were recomputed. The findings are listed in the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     A walk of 96 addresses (L_IT of 96 at full      None       No change to the RTL. The case was run on the   Engine control unit case sched_throttle (a
      size) without GROUP_LAST forms one group. The              RTL and does not hang. A stop marks the tail    group of 100 addresses: 64 issued, watchdog
      flight limit stops the issue after address 63,             of the control queue as the last segment of     abort with code 2, FN 131 cycles after the
      the group never reaches FN, and the OUT,                   the open group and raises its FN, so the        last issue, every issued segment written)
      route, control and segment queues fill at 64.              issued segments drain and the job ends with a
      The text gave no way for a stop to drain the               watchdog error record. A close of every group
      group.                                                     at its 32nd address was tried and dropped,
                                                                 because it left the flight limit and the
                                                                 stop's mark paths unreachable. Section 2.5 now
                                                                 states how such a table ends.
2     The flight budget of section 2.5 leaves out     Minor      Section 2.5 counts TF and gives 42. The bound   No test. The fix is to the text only
      TF. Two groups of 32 issued back to back keep              stays below 64, so the throttle still never
      36 + 4 + 2 = 42 segments in flight, not 41.                acts on a legal table.
3     The reset of the OUT and WX copies is not       Minor      Sections 2.2 and 6.4, corrected with the RTL    Assertions, added with the RTL change, that
      stated. A copy without reset that leaves a                 change, state that every OUT and WX copy is     every OUT copy equals sch_valid_out and every
      reset with no clock edge at 1 pops its plane's             control state, reset to 0 by the same           WX copy equals sch_valid_wx from the first
      empty queue in the first cycle, and that                   asynchronous reset as sch_valid_out.            cycle after reset, in the bound checkers of
      plane's R then comes from the wrong segment                                                                lbp_vpu and lbp_edge_mem
      for the rest of the job with no error raised.
4     Drivers and consumers are misnamed. Section     Minor      Sections 2.4 and 6.4 are corrected with the     No test. The fix is to the text only
      6.4 lets the pop drive the route queue's write             RTL change. The pop drives the read pointer
      pointer, so with no pop a second push                      and the counter and the push the write pointer
      overwrites the first. Section 2.4 says no port             and the counter, the two port nets are said to
      drives every queue macro, while sch_valid_hz               load one gate per plane, and the driver of the
      and sch_stall each load one gate per plane.                lane RAMs' write enable is named and listed in
      Neither names the driver of the write enable               section 6.4.
      of the 32 lane RAMs at WB.
====  ==============================================  =========  ==============================================  ==============================================

The change survived back-to-back groups of 32 and mixes of groups of 1 and
32, whose OUT queue peaks at 34 and route queue at 36 as section 2.5
states, the push-to-pop distances of both queues (at least three cycles
for the OUT queue and five for the route queue, so a pop never finds a
queue empty), ``sch_stall`` in the cycle of an early pop, a reset in
mid-pass with the copies reset to 0, the iteration wrap and the pass
boundaries, a stop in mid-drain with a table that keeps the group limit,
and drift between plane queues, which share the push and pop from copies
of one next state.

The recomputed loads are about 560 for an OUT copy of a lbp_vpu plane, 416
for a WX copy, 64 for a lane copy of lbp_edge_mem and 43 D pins for
``sch_valid_out_early``. Each is well below the 2,048 R' bits that
``sch_valid_out`` loaded in the large lbp_edge_mem, which met with 387.2
ps of slack (``make synth`` on commit 8f7d15c, Microarchitecture, section
6.4). No synthesis run has timed the changed RTL, so the slack of the
early net and of the copies is not yet measured.

10. Post-Processor Microarchitecture Review
===========================================

The post-processor of the Microarchitecture, section 8, was reviewed
before its RTL against the requirements and that section alone. The stage
distances, the watchdog rule and the setting ranges that section 8 takes
from sections 2 to 5 and from the Interface Specification were taken as
stated. The findings are listed in the following table. Each is fixed in
the text except finding 1, which gives the reason for no change.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     Four rows of U of weight 24 with disjoint       Serious    None. The column order of the Interface         make accuracy with and without the
      supports give 96 radius-1 variables, and the               Specification, section 4.8 (radius-1 variables  post-processor measures the effect on the
      72 of three of them are cheaper than every                 first, then flip cost), is kept as specified.   failure counts, in the models (commit 1d3a1eb,
      variable of the fourth. The 64 local columns               An uncovered row of U makes the system          Verification Plan, section 5). The case
      miss the fourth row, which enters as an                    inconsistent by design (section 4.9), so no     osd_uncovered_row (finding 12 above) checks
      all-zero row with r = 1, so the window is                  false solved is reported. This is a known       the inconsistent outcome and passed on commit
      inconsistent and a correction that flips one               limit. Code 2 says that the local system has    d9ba71f
      of its variables is never tried. This can                  no solution, not that the window has none. A
      happen whenever more than 64 radius-1                      host can bound the limit with OSD_MAX_UNSAT,
      variables exist, for example with three rows               because every row of U is covered when
      of U of weight 24, and radius 2 then has no                OSD_MAX_UNSAT times the largest row weight is
      effect.                                                    at most 64.
2     A recount of the row collector (one-hot decode  Serious    The limit of 100,000 cells is for lbp_osd. The  make synth of each submodule alone in the
      of 256 slots, FIFO read selects, the arbiter's             cells that the feature adds to lbp_vpu and      large build: 60,374 cells for the collector,
      row select and a load mux on each of 8,320                 lbp_sol_select are reported separately by make  array, solver and metric (commit 74c2b3c),
      FIFO flip-flops) and of the elimination array              synth. The collector was built with one row     43,345 for the selector (commit 76feaf6) and
      gives 3,000 to 11,000 cells above the estimate             register a lane in place of the FIFOs and a     1,369 for the index writer (commit 593fa1f).
      of section 8.11, so lbp_osd can reach about                predecoded row word. It decodes in front of     make synth SYNTH_RUNS="large:lbp_osd:part" on
      96,000 to 104,000 cells. The plan also left                the row registers, because a decode behind the  a copy of commit af5b3af with the modules in
      out about 44,000 cells in lbp_vpu and 1,024                arbiter would cost about 770 SCAN cycles        the file list: 102,012 cells, over the limit
      flip-flops in lbp_sol_select.                              (Microarchitecture, sections 8.6 and 8.11).     by 2.0 %, so the finding stays open as a known
                                                                                                                 issue. make synth of the large lbp_vpu on
                                                                                                                 commit a8b3a17: 217,397 cells more than on
                                                                                                                 955809e, about five times the plan's figure.
                                                                                                                 lbp_sol_select was not synthesized again
3     SCAN segments retire at C2, in the cycle in     Serious    Rows at C1, C2, in a row register and at E0     Unit test osd_core, which drains every system
      which C2 pushes the last group's rows. With                count as not empty for the drain end. The       through the collector, sends the last row
      every earlier row eliminated, the pass has                 valid bits of the row registers, the count of   alone in the last group after the collector
      ended, the FIFOs read empty and no stage holds             waiting rows, the stages' valid and occupied    has gone idle, fails a drain end before every
      a row, so the drain ends and the last row is               bits, the inconsistent flag and the histogram   offered row has reached E0, and starts systems
      never eliminated. It stays in its FIFO, which              counters are cleared at every start of their    over rows left queued and a used array (last
      only a reset clears, and enters the next                   block as well as at reset (sections 8.5 to 8.7  row after an idle collector, start with rows
      post-processed window's system. An abort in                and 8.9).                                       queued, start with a used array). Assertions
      SCAN leaves rows behind in the same way.                                                                   a_osd_collect_empty,
                                                                                                                 a_osd_collect_start_clear,
                                                                                                                 a_osd_elim_start_clear and a_osd_rows_balance,
                                                                                                                 and a_osd_drain_balance and a_osd_start_clear
                                                                                                                 of lbp_osd, which run in the osd_seq unit test
                                                                                                                 and the top-level cases
4     100 marked keys, 50 in each of two high bins.   Minor      The test is the total marked count, the prefix  Unit test osd_select (100 keys in two high
      No bin reaches 64, so under the rule of                    over all 32 bins of the coarse sweep, below     bins, where a high bin is a coarse bin), which
      section 8.5 all 100 are kept and the 64-entry              64. The selector uses the prefix in every       must also reach 64 or more marked keys with
      sorter takes 100 inserts.                                  sweep, and sections 8.5 and 8.14 say so.        every coarse bin below 64, and assertion
                                                                                                                 a_osd_keep_count, which fails if the sorter
                                                                                                                 takes more than 64 keys
5     One 16-iteration leg without a satisfying       Minor      The target is for one 16-iteration leg and is   make perf, the added cycles of a worst-case
      solution, post-processed at maximum size,                  measured as before. The cycles that the         window at large size beside the latency
      takes the leg's latency plus up to 1,982                   post-processor adds have their own bound of     target. 1,475 cycles on commit d9ba71f, within
                                                                                                                 the bound
      applies to such a window.                                  so.
====  ==============================================  =========  ==============================================  ==============================================

The design survived a mark write and an index write to one entry, MARK
passes that read the marks of the other kind, APPLY against the previous
window's dump under backpressure with one leg, a swap request during the
post-processor, and the next window's INIT after the report. The
collector's hold term was worked with the FIFOs of 4 rows of that plan and
groups of 1 to 4 addresses, which gave a hold of at most LANES + 4 cycles.
The built collector has one row register a lane, and its hold lasts at most
LANES - 1 cycles (Microarchitecture, section 8.6), within the watchdog
limit of 128. An idle collector never holds in either form. The osd_core
unit test reaches holds with rows waiting (collector hold, hold of four
cycles), and the assertion a_osd_hold_bound checks the bound. The selection
was worked with more than 64 marked keys, 1,000 equal saturated keys, ties
at the 64th key across steps, exactly 64 keys and fewer than 64 (with the
test of finding 4), and it keeps exactly the first 64 in key order without
overflowing the sorter. Rank-deficient and inconsistent systems, order 16
with no free column, one row and 768 rows, a reset in every step and an
abort in a pass also passed, and OSD-0 and order 1 were checked by hand on
small systems. The cycle table summed to 1,982, and the worst mix of groups
of one address at 24,576 edges added at most 32 cycles, within the bound of
2,048. With the built selector and sequencer the table sums to 2,046
(Microarchitecture, section 8.10), which leaves 2 cycles. The worst mix
has not been worked again for the built blocks, so the bound is open for
such tables until make perf measures them. The 450 MHz paths of section
8.11 each fit in one period by structure. The area counts other than
those of finding 2 agreed with the estimate that section 8.11 then held.

11. Strength Lanes Review
=========================

The memory-strength lanes of the leg controller were changed to share two
LFSRs and to scale each draw by Booth rows of the span, and the wait of the
preparation state was first argued unreachable and removed. The change was
reviewed against the requirements and the changed sections 4.1 and 4.2 of
the Microarchitecture. The findings are listed in the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     Window seed 0x0000_0100 makes lane 1 the zero   Serious    The RTL carries the plain XOR value down the    Engine control unit case lfsr, jobs with
      lane. As written, the text let the replaced                chain and applies the replacement to the zero   window seeds 0x0, 0x100, 0x2A00, 0x2D00 and
      draw of the zero lane enter the XOR chain from             lane's own draw only, so the RTL was right and  0x3F00, every lane checked against the
      which lane 3 and every later odd lane are                  the text was corrected (Microarchitecture,      bench's own per-lane LFSR and multiply
      built, so 31 lanes would differ from the                   section 4.2).
      specified sequences. About one random seed in
      2^26 reaches it.
2     The argument that the preparation state always  Serious    The wait of the preparation state is kept as a  Cover point c_prep_wait, waived as never
      finds the scheduler idle left out the commit               guard. It has never been taken, and its cover   hit. The proof p_prep_quiet holds for the
      unit's OUTPUT pass and the host's gap of four              point c_prep_wait counts 0 in every test, so    leg controller alone under its assumption on
      cycles before a job start, which the proof's               its branch is excluded from coverage with that  the commit unit
      table did not hold.                                        reason (Microarchitecture, section 4.1).
3     With LBP_SWEEP_LAT of 4, the text's own bounds  Serious    Same as finding 2. The guard stays, and         As finding 2, and the assertion
      give a gap of 5 cycles between the last step               section 4.1 gives the latency and the           a_sweep_start_quiet in every simulation
      and the next init sweep, where the drain needs             shortfall.
      6, and the text did not give the latency.
4     The sign of a zero Booth digit was not          Minor      One flag drives both the row inversion and the  Engine control unit case lanes_scale: every
      defined. If the row inversion and the bias                 bias, as the RTL does, and the text says so.    span from 0 to 256 with three values of
      were driven by different readings of the sign,                                                             G_MIN and every draw, all 64 lanes against
      span 14 with draw 0 and G_MIN -128 would give                                                              G_MIN + floor(draw x span / 256). Bounded
      127 instead of -128.                                                                                       proof lbp_lfsr_lanes_gamma_after_load of one
                                                                                                                 lane
5     The cell count of the text left out the         Minor      The count was corrected. The synthesis figure   make synth SYNTH_RUNS=small:lbp_leg_ctrl,
      replacement of the zero lane, which any lane               of section 6.3 includes it.                     commit c566c3d
      can be.
6     The first draw after a seed load gives every    Minor      No change. The specified seeding gives the      Engine control unit case lfsr, which
      lane but the zero lane the same value, so the              same draws, so the lanes before the change      compares every draw with the specified
      first mixing step of a window uses one                     behaved the same. Listed as a known issue of    sequence
      strength for every variable.                               the specification.
7     The span scaling truncates, while the           Minor      No change. The scaling maps a draw onto the     No test
      requirements make every rounding point round               range, and rounding it would give G_MAX + 1
      half away from zero.                                       for span 2 and draw 255.
====  ==============================================  =========  ==============================================  ==============================================

The lane sequences matched the earlier lanes value by value once the chain
carried the plain XOR value, for 64 lanes and 12 draws of 20 random and
five chosen seeds. The Booth digits of spans 0, 1, 255 and 256, a seed load
beside a draw, back-to-back legs and windows and a reset in mid-sweep also
passed.

12. Unit Port Paths Review
==========================

The scheduler formed its stall from the hazard register of lbp_vpu and sent
it to six units, so a path crossed three units while each unit run gave its
ports the budget of a path that crosses one. The change of section 6.7 of
the Microarchitecture, which forms every such term in the units that use
it, was reviewed against the requirements and the whole Microarchitecture.
The findings are listed in the following table.

====  ==============================================  =========  ==============================================  ==============================================
#     Failing case                                    Severity   Fix                                             Covered by
====  ==============================================  =========  ==============================================  ==============================================
1     The context store reads its observable group    Medium     lbp_commit sends one kept copy of its sweep     Commit checker (every copy equals the sweep
      RAMs from one registered request per RAM, so               valid and step per group RAM                    registers). make synth of the large
      that no register drives more than one RAM's                (LBP_OBS_GROUPS), and the store keeps one       lbp_ctx_store and lbp_commit
      address pins. Read straight from the commit                copy of its active-context flags per group.
      unit's sweep register, one register would
      drive all 13 group RAMs of the large build.
2     The stall and the table read are now formed     Medium     No change of structure. Each unit forms the     make synth of the large lbp_vpu,
      behind 667 ps inputs, two to six gate levels               stall once, and its net loads the gates that    lbp_edge_mem and lbp_ctx_store, and the
      ahead of the widest enable nets (every                     the old port net loaded. The slack of these     layout runs of the small units
      posterior entry's COUNT and OPEN, the edge                 units is measured again by synthesis.
      memory's read copies, the segment RAM
      enables). No run timed this.
3     ``sch_hold_cycle`` feeds the host's hold        None       No change. The scheduler registers the          Port-path check of make pnr and make synth
      statistic and was taken for a path from                    interlock term before the port
      ``vpu_hazard_hz`` to an output.                            (``hold_cycle_q``).
4     The FIRST_IT zeroing of ``emem_r_rx`` was       None       No change. The edge memory takes FIRST_IT from  Port-path check of make pnr and make synth
      taken for a path from ``sch_ctl_rx`` through               its own registers loaded at HZ, and no path
      the edge memory to the posterior unit.                     runs from its inputs to ``emem_r_rx``.
5     The hand-over assertions of the leg             Medium     They are rewritten on what the leg controller   Leg controller checker and proof, scheduler
      controller (``a_osd_forward_pass``,                        still drives (its own request, sweep and        and selector checkers
      ``a_osd_forward_sweep``, ``a_osd_forward_sel``)            selection outputs idle while
      and the proved hand-over rows lose their                   ``leg_osd_active`` is high), and the merged
      subject once the select moves to the users.                terms are checked where they are formed.
6     lbp_rst_sync has a path from ``rst_n`` through  Low        Named as permitted beside the AXI ready         Microarchitecture, section 6.7
      a flip-flop's clear pin to its output.                     outputs.
====  ==============================================  =========  ==============================================  ==============================================

The reviewer found no fault in the stall flip-flops at reset release, at a
fatal stop, at a pass start and on back-to-back passes, in the issue terms,
in dropping the edge memory's valid gates, in moving the RX slot-bank
register, in the observable read values around a swap, in a window take
beside a swap request, in the post-processor's hand-over and hand-back, or
in the input-stall count. The review also listed the sections that the
change makes untrue, and they were rewritten with it.
