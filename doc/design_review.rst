=============================
Lynton-BPD Design Review
=============================

1. Scope
========

The plan was reviewed twice before and during design work, by reading it
against the requirements and working concrete cases through it. No case
below was found by simulation. Each row gives the failing case, its
severity, the fix taken and the test or run that covers it. A test named
here exists in the repository. Where a cell says "not built", the part of
the design it concerns is not built yet and the case is in the test plan
(Verification Plan, section 3).

2. First review
===============

The findings of the first review are listed in the following table.

===  ==============================================  ========  ============================================  ==========================================
#    Failing case                                    Severity  Fix                                           Covered by
===  ==============================================  ========  ============================================  ==========================================
1    A 4-segment group followed by a 1-segment       Critical  Segments leave OUT in read order, one group   TBD
     group reach write-back together, so a bank and            a cycle, each after its group passed FN.
     a message port take two writes and one R' is              Write groups equal read groups.
     lost. The iteration wrap does the same.
2    An iteration shorter than the pipeline reads R  Critical  The message store is read at HZ after any    TBD
     at DEC before the previous write, or reads                hold, and a same-cycle write is bypassed.
     uninitialized RAM after reset.
3    An abort leaves pending bits set, so every      Critical  Pending bits, tags and snapshots are reset    TBD
     later job holds on them.                                  state and every init sweep clears them. The
                                                               issued segments finish before the window
                                                               ends.
4    Flooding with a zero syndrome skips the update  Critical  The init and leg-end sweeps clear D.          TBD
     sweep, so D keeps stale sums into the next
     window or leg.
5    The last W - C rounds of a job are never        Critical  The last window of a job commits every        TBD
     committed, so an error there that flips an                variable (commit flags are ignored) and has
     observable is lost.                                       no fold.
6    Layered: a satisfying decision at iteration i   Serious   Snapshot and tag per variable. A full zero-   Not built (layered order)
     is flipped at i + 1 and never seen.                       parity iteration stops the leg with the
                                                               snapshots.
7    Random (6,24) codes and dense-round windows     Serious   Holds are budgeted, the read-to-dependent     Not built (layered order)
     cannot keep consecutive groups disjoint, so an            distance is 6 cycles, layers (case 2.1 of
     iteration passes 128 cycles.                              the second review).
8    The HZ hold path is about 3 ns.                 Serious   A PC stage registers one hazard term per      Not built (layered order)
                                                               plane, so HZ ORs 8 terms.
9    The RQ and CN stages exceed the period.         Serious   Split into RX, CN1 and CN2.                   TBD
10   The latency budget left out the evaluation      Serious   Booked. Evaluation reads run alongside the    Not run (large build latency)
     pass.                                                     leg-end sweep.
===  ==============================================  ========  ============================================  ==========================================

3. Second review
================

The findings of the second review are listed in the following table.

===  ==============================================  ========  ============================================  ==========================================
#    Failing case                                    Severity  Fix                                           Covered by
===  ==============================================  ========  ============================================  ==========================================
1    With row groups that each depend on the one     Serious   Layers in the table (LAYER_LAST). Rows of a   Not built (layered order)
     before, an iteration of 32 groups of 3                    layer read the posteriors left by earlier
     segments takes 192 cycles, so 16 iterations               layers and may share variables. The
     take 3,072 cycles against the 2,400 limit.                interlock applies only between layers.
2    A leg that ends at its cap is evaluated on      Critical  At the cap the last update is written, the    TBD
     candidate bits of an earlier leg, and with a              sign of P of every variable is captured,
     cap of 1 the candidate is the prior's sign.               and only then the evaluation pass starts.
3    Discarding by TLAST count after a framing       Critical  TUSER marks the first beat of a job. After a  TBD
     error shifts every later job by a round when              framing error the ingest discards up to the
     a TLAST was lost.                                         next marked beat.
4    Fixed slot-to-plane wiring leaves legal codes   Critical  Rows may span 1 to 32 segments. The           TBD
     with no loadable table, because a weight-32               iteration section and the message store
     row fits 4 segments only when perfectly                   hold 256 addresses.
     balanced across planes.
5    The observable matrix of 64 dense observables   Critical  Every variable carries a 64-bit observable    TBD
     does not fit in the output sections.                      mask and a commit flag. A 64-variable sweep
                                                               over the best bits XORs the masks. The
                                                               commit section keeps only fold rows.
===  ==============================================  ========  ============================================  ==========================================
