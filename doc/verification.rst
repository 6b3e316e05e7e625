=====================================
Lynton-BPD Verification Plan
=====================================

1. Environment
==============

The block is checked against one bit-exact transaction model written from
the Lynton-BPD Interface Specification. The model reads the same table
image as the loader, takes the register settings, job descriptors and
syndrome beats, and produces the record beats that the top-level testbench
expects on the result stream. A float64 model runs the same schedule and is
the reference of the accuracy target. Codes, noise, table images and test
cases are generated on the host by the Python tools in ``dv/model``.

The Python tools are listed in the following table.

==============  ============================================================
File            Content
==============  ============================================================
lbp_model.py    Bit-exact model: image parsing, layers and load errors,
                framing, window assembly and folds, flooding and layered
                iterations, legs, memory strengths, selection, commit and
                record beats
lbp_float.py    Float64 arithmetic of the same schedule, unsaturated, with
                normalization A / 16 and offset B / 4 in LLR units
codes.py        Hypergraph products, bivariate-bicycle codes, random sparse
                checks and their logical operators (galois)
noise.py        Phenomenological noise, sliding windows, fold rows, priors
compiler.py     Physical numbering, plane balancing, row groups, the search
                over planes, banks and group rows, segment packing and the
                table image
gf2check.py     H e = s, unsatisfied count, weight and observable flips of
                every reported solution (galois, SciPy sparse)
cases.py        Top-level case directories from ``dv/tests/cases`` and
                their order variants
cases_layered   Case families of the layered order
accuracy.py     Fixed-point against float64 logical failure counts
selftest.py     Fast self-checks of the models
==============  ============================================================

The model has one function per decoding order, and DEC_MODE.ORDER selects
it. The flooding function adds every posterior update at the end of the
iteration and skips the update of a converged iteration. The layered
function splits the iteration section into layers at LAYER_LAST, as the
loader reads it, and runs them in table order. Every row of a layer reads P
as the earlier layers left it, and each layer adds its exact sums at its end,
so rows of one layer that share a variable both read the old value. The
convergence decision uses the signs of P at the start of the iteration, which
are also the reported solution, and a converged iteration still makes its
layer updates, so the next leg mixes them in. Both functions decode a batch
of windows with NumPy, and the float64 model runs the same functions with its
own arithmetic.

The specification does not say what a LAYER_LAST inside a row group means.
The model ends the layer with that group. No compiled table places one there.

2. Case Generation
==================

A case is defined by one entry of a JSON file in ``dv/tests/cases``, one
file per case family, with readable seed names. The generator writes the
case directory in the testbench format (script, images, syndrome beats,
expected records, ``latency.txt`` and ``build.txt``) and runs the GF(2)
check on every record it expects.

.. code-block:: sh

   PYTHONPATH=. python3 -m dv.model.cases list
   PYTHONPATH=. python3 -m dv.model.cases <case> build/cases/<case>
   PYTHONPATH=. python3 -m dv.model.cases all build/cases --build small

A case that searches for an instance with a property (a leg that ends at its
cap, a window that needs a second leg) derives its sub-seeds from the named
seed, so the same instance is found on every run. A case that cannot meet
its condition fails generation and is never skipped.

A case name followed by ``:layered`` (for example
``phenom_random_a:layered``) generates the case with DEC_MODE.ORDER = 0 in
every settings entry it holds. A search for an instance with a property then
runs in layered order, so the variant may hold another instance than the
flooding case. Generation fails when a job of the variant is pushed in the
other order. ``dv/scripts/run_case.sh`` accepts the same name and writes the
case to ``build/cases/<case>.layered``. The swap case compiles its second
table with the row groups of the first, in the same order, because layers
follow the groups and the swap can take effect at any window boundary of the
running job.

.. code-block:: sh

   PYTHONPATH=. python3 -m dv.model.cases phenom_random_a:layered build/cases/phenom_random_a.layered
   bash dv/scripts/run_case.sh phenom_random_a:layered small

Every clean job ends with a poll of STATUS until the block is idle, reads of
STAT_JOB, STAT_WINDOWS, STAT_ITERS, STAT_LEGS, STAT_SAT and STAT_FAIL
against the model, and a read of the job's IRQ_STATUS cause. ``build.txt``
names the build that the case needs. ``latency.txt`` is written only when
every record of the case belongs to a complete window. Its beat indices
count every syndrome beat queued in the case from zero.

3. Top-Level Cases
==================

Every case runs on the top-level testbench and matches the model's records
exactly. The review column names the finding of the Lynton-BPD Design Review
that a case covers, as 1.n for row n of the first review and 2.n for row n
of the second.

3.1 Decoding
------------

The decoding cases are listed in the following table. All use the small
build.

=============================  ==========================================================  ======
Case                           Checks                                                      Review
=============================  ==========================================================  ======
zero_syndrome                  One-iteration convergence, empty solution and dump, ID      1.4
                               and BUILD registers, irq pin against IRQ_ENABLE
single_error_commit            Data error in the commit region, corrected and flipped      ..
single_error_buffer            Error in the buffer region, committed by the next window    ..
single_error_fold              Measurement error at the commit boundary, folded into the   ..
                               next window
single_error_last_buffer       Error in the last window's buffer region of a 3-window      1.5
                               job, committed by the closing rule
single_error_last_buffer_one   The same in a 1-window job                                  1.5
phenom_random_a                Random phenomenological windows at p = q = 0.002, two       ..
                               legs, dump
phenom_random_b                Random windows at p = q = 0.006, three legs, A = 13,        ..
                               B = 1
phenom_random_hgp              Hypergraph-product code, R_d = 24, with junk above R_d      ..
phenom_random_sparse           Random sparse checks, R_d = 64 (one full beat)              ..
fold_job                       Eight windows with a fold in nearly every window            ..
backpressure                   Random stalls of 60 % at the source and 70 % at the sink,   ..
                               dump on
flooding_sequence              Zero-syndrome, light and multi-leg jobs in sequence         1.4
multi_leg_strengths            Memory strengths, SOL_TARGET of 2 and of 0, G_MAX < G_MIN   ..
cap_satisfying                 A leg that stops at its cap with a satisfying decision      1.6
cap_one_capture                A leg with CAP = 1 whose start signs fail the syndrome      2.2
                               and whose decision after the one update differs from
                               them, so the reported solution, weight and unsatisfied
                               count are those of the captured signs of P. In a second
                               job, leg 1 has CAP = 1 after a leg 0 that ended at its
                               cap, and its candidate differs from leg 0's and is the
                               one reported
dense_observables              64 observables, each on at least a quarter of the           2.5
                               window's variables, and errors that flip 8 or more of
                               them in at least two windows of a 4-window job. A
                               middle window has buffer bits whose masks would change
                               its flips, and the last window has buffer bits that
                               must be counted
unsatisfiable                  Inconsistent syndromes report FAILED with the best          ..
                               decision after every leg
=============================  ==========================================================  ======

3.2 Arithmetic and Table Corners
--------------------------------

The corner cases are listed in the following table. All use the small
build.

=============================  ==========================================================  ======
Case                           Checks                                                      Review
=============================  ==========================================================  ======
row_weight_1_32                Rows of weight 1 and 32 in one iteration section            1.2
row_weight_single_group        An iteration of one row group (one weight-32 row and        1.2
                               seven weight-1 rows)
weight_limit_rows              192 rows of weight 32 on 512 columns of weight 12, the      2.4
                               build's 6,144 edges, in row groups longer than 4
                               segments
mixed_segments                 Row groups of 4, 1, 4, 3, 2 and 1 segments, and the wrap    1.1
                               from the last group to the first
shared_variable_group          Every row group holds detector j of two consecutive         2.1
                               rounds, which share the measurement column of j, so each
                               group places shared variables at different addresses.
                               Decoded in flooding order, and in layered order by its
                               variant (section 3.4)
equal_minima                   All priors equal, so min1 equals min2, with two             ..
                               normalization settings
prior_zero_saturated           Priors of 0, +127 and -127 in the table, A = 31, B = 15,    ..
                               Q saturated to 8 bits
posterior_saturation           Posterior saturation at +/-2047 through legs with           ..
                               strengths near 1
=============================  ==========================================================  ======

3.3 Errors, Resets and Contexts
-------------------------------

The cases of this group are listed in the following table.

=============================  ==========================================================  ======
Case                           Checks                                                      Review
=============================  ==========================================================  ======
loader_errors                  PUSH without a context, HEADER, PRIOR, CRC and RRESP load   ..
                               errors, SWAP with an invalid shadow, then a good load
framing_lost_tlast             TLAST missing at the end of round 2 of a 4-round job with   2.3
                               R_d = 128, with a whole round of the job after it. The
                               next job decodes as if alone, and its records differ
                               from those of the same job shifted by one round
framing_extra_tlast            TLAST on the first beat of a round                          ..
framing_early_tuser            TUSER in a job that still expects rounds                    ..
framing_missing_tuser          First beat of a job without TUSER                           ..
bank_conflict_abort            Conflict record at window 0, CONFLICT status, then a clean  1.3
                               job on a good table
reset_mid_traffic              Reset with a load and a stream in flight, access in the     1.3
                               first cycle after reset, reset values, clean job
swap_in_flight                 Swap request while windows decode under 85 % result         ..
                               stalls, then a dump that shows the new table is active
large_smoke                    Large build, 4,096 variables and 1,024 checks, one window   1.10
                               that converges and one 16-iteration leg that does not
=============================  ==========================================================  ======

3.4 Layered Order
-----------------

Every decoding case of sections 3.1 and 3.2 also runs in layered order as a
variant (section 2), on the compiler's default layering of one layer for each
row group. The variants in ``dv/tests/top_cases.txt`` are the following:
zero_syndrome, single_error_commit, single_error_buffer, single_error_fold,
single_error_last_buffer, single_error_last_buffer_one, phenom_random_a,
phenom_random_b, phenom_random_hgp, phenom_random_sparse, fold_job,
backpressure, flooding_sequence, multi_leg_strengths, cap_satisfying,
cap_one_capture, dense_observables, unsatisfiable, row_weight_1_32,
row_weight_single_group, weight_limit_rows, mixed_segments,
shared_variable_group, equal_minima, prior_zero_saturated,
posterior_saturation, swap_in_flight and large_smoke (large build).

The directed cases of the layered order are listed in the following table.
All use the small build and the [[72,12,6]] code, and each generator fails
when its table or its records do not show the condition.

=============================  ==========================================================  ======
Case                           Checks                                                      Review
=============================  ==========================================================  ======
layered_shared_rows            Layers of two row groups that each pair detector j of two   ..
                               consecutive rounds, so rows share variables inside a group
                               and across the groups of a layer
layered_boundary_read          One-group layers of the same detectors in consecutive       ..
                               rounds. A variable at the last address of a layer is read
                               at the first address of the next, so the read must hold
                               for the write
layered_boundary_wrap          Two-group layers whose last group shares variables with     ..
                               the group at address 0, so the iteration wrap is a
                               dependent layer boundary, in legs of more than one
                               iteration
layered_one_group              The compiler's layering made explicit, one layer for each   ..
                               row group, with three legs and SOL_TARGET of 2
layered_single_layer           One layer for the whole iteration. One-leg records equal    ..
                               those of the flooding order, and a three-leg job, in which
                               a converged leg is followed by another, differs from
                               flooding through M
layered_flip_after_satisfying  A window whose snapshots satisfy the syndrome at iteration  1.6
                               2 or later while the updates of that iteration flip a
                               decision, found from a named seed. The snapshots are
                               reported
=============================  ==========================================================  ======

4. Model Self-Checks
====================

``PYTHONPATH=. python3 -m dv.model.selftest`` runs in about 30 seconds and
ends with a line of the form ``N passed, M failed``. It exits non-zero on any
failure. Its checks are listed in the following table.

===========================================  ============================================================
Check                                        Method
===========================================  ============================================================
crc_against_bitwise_reference                CRC-32 of the image against a bitwise IEEE 802.3 loop
rounding_half_away_from_zero                 rnd(x / 16) and rnd(x / 128) against exact fractions
check_node_against_brute_force               Every R' against the minimum over the other edges, and
                                             against the scanning rule, for weights 1 to 32 with ties
lfsr_and_strength_mapping                    LFSR draws against a scalar reference, G_MAX < G_MIN
settings_registers_and_latching              Register packing, SOL_TARGET and CAP rules
flooding_legs_selection_against_scalar       Whole windows against a scalar integer reference of
                                             flooding, legs, strengths and selection
layered_legs_selection_against_scalar        Whole windows in layered order against a scalar per-row
                                             reference, on the compiler's layers, one layer and a random
                                             layering of one table, with the layers read from the image
                                             words by the test
single_layer_matches_flooding_except_memory  On a one-layer table, one-leg records equal the flooding
                                             records. Leg by leg the candidates are equal, M is equal after
                                             a leg at its cap, and after a leg that converges at iteration
                                             k, M is P after k flooding updates where flooding keeps k - 1
decision_flip_after_satisfying_is_reported   A window found from the seed layered_flip_after_satisfying
                                             converges at iteration 2 or later while its updates flip a
                                             decision, and the model reports the satisfying snapshots of
                                             the scalar reference
batch_equals_single_decodes                  Batched decoding equals decoding one window at a time, in
                                             both orders
zero_syndrome_converges                      One iteration, no flips, LAST on the last record only
single_errors_corrected                      Every single data and measurement error of a BB code
                                             window, in four regions of a 3-window job
image_round_trip                             Rows, fold rows, priors, masks and commit flags after
                                             compile and parse, bank rule, injected conflict
compiled_tables_follow_segment_rules         Group markers, lengths of 1 to 32, ROW_VALID and CHECK
                                             per row, empty lanes, bank rule and LAYER_LAST, read
                                             from the image words, and each rule caught on a broken
                                             image
weight_limit_code_fits_the_small_build       A random code of rows of weight 32 and columns of weight
                                             12 with 6,144 edges fits 256 addresses, uses groups of
                                             more than 4 segments and keeps its rows
shared_variable_groups_decode_alike          Groups that share variables and groups chosen by the
                                             compiler hold the same rows and decode 4 jobs alike
loader_errors                                Header fields, LOAD_WORDS, prior -128, CRC and RRESP
framing_errors                               Lost TLAST, extra TLAST and early TUSER outcomes
gf2check_passes_model_and_catches_faults     Model records pass, and wrong flips, unsatisfied count,
                                             weight or solution bits fail
float_and_fixed_agree_when_easy              Same decisions on 60 windows at p = q = 0.001, in both
                                             orders
===========================================  ============================================================

5. Accuracy
===========

The fixed-point model and the float64 model decode the same jobs, and a job
fails when the XOR of its records' observable flips differs from the
observables flipped by its errors. The target holds at an error rate when
the fixed-point count is at most 1.15 times the float count plus 3.

The measurement uses the [[72,12,6]] bivariate-bicycle code under
phenomenological noise with p = q, windows of W = 6 and C = 3 rounds, jobs
of 3 windows, a final round without measurement errors, A = 12, B = 0 and
one leg of 16 iterations. The jobs are decoded in both orders, each order by
both models. The layered order uses the compiler's default layering, one
layer for each of the table's 27 row groups. The float model takes the
unquantized LLRs as priors. The error rates are 0.01, 0.015 and 0.02.

``make accuracy`` runs 20,000 jobs at each rate, with the same instances for
every order and model. ``python3 -m dv.model.accuracy --small`` runs 300
jobs at each rate for CI, and its verdict is not the target's measurement.
The counts do not depend on the number of worker processes.

The counts of one run of the ``make accuracy`` command are given in the
following table. Every rate meets the target in both orders.

=========  =========  ========  =============  =============  ========
Order      p = q      Jobs      Fixed failed   Float failed   Limit
=========  =========  ========  =============  =============  ========
Flooding   0.010      20,000    456            451            521.65
Flooding   0.015      20,000    1,499          1,499          1,726.85
Flooding   0.020      20,000    3,557          3,527          4,059.05
Layered    0.010      20,000    259            262            304.30
Layered    0.015      20,000    1,006          1,007          1,161.05
Layered    0.020      20,000    2,618          2,592          2,983.80
=========  =========  ========  =============  =============  ========

The layered order fails about 25 % to 45 % less often than the flooding
order at these rates, in both models.

6. Compiled Lengths
===================

6.1 Method
----------

Slot i of a segment is wired to plane i, so a row needs as many segments as
its most crowded plane. The compiler first gives every column a plane by a
greedy pass and then moves columns out of the most crowded plane of each
row, which keeps a row near ceil(weight / 8) segments. Rows of equal segment
count are put in one group, and a group prefers rows that share no variable
with it.

A group of S segments can be packed exactly when no row holds more than S
variables of one plane and no bank of a plane carries more than S of the
group's edges, a shared variable counting once for every row that holds it.
The addresses then come from an edge colouring of lanes against banks in
each plane, so a variable shared by two rows of a group is placed at two
different addresses. A search over the plane and bank of every column and
over the rows of every group brings the loads within these limits. A group
that the search cannot fit is lengthened by one segment.

Every edge takes one of the 8 x LANES slots of an address, so the iteration
section needs at least edges / (8 x LANES) addresses, which is the bound
given below. A variable held by k rows also needs k addresses.

6.2 Results
-----------

The figures of this section were printed by the following commands, which
take about 90 seconds for the small build and 50 seconds for the large
build. Each exits non-zero when a table breaks the specification's limit of
256 iteration addresses or 512 addresses in total.

.. code-block:: sh

   PYTHONPATH=. python3 -m dv.model.compiler --build small
   PYTHONPATH=. python3 -m dv.model.compiler --build large

The random codes at the weight limits fill the build's edges with rows of
weight 32 and columns of weight 12 in a window of one round. Their lengths
are listed in the following table. The last column counts the groups that
the search lengthened.

=====  ===============  ======  ======  ====  =====  ==========
Build  Seed             Edges   Groups  L_IT  Bound  Lengthened
=====  ===============  ======  ======  ====  =====  ==========
Small  weight_limit_0   6,144   24      122   96     1
Small  weight_limit_1   6,144   24      122   96     1
Small  weight_limit_2   6,144   24      122   96     2
Large  weight_limit_0   24,576  24      121   96     0
Large  weight_limit_1   24,576  24      120   96     0
Large  weight_limit_2   24,576  24      120   96     0
=====  ===============  ======  ======  ====  =====  ==========

Every table fits the limit of 256 iteration addresses. The lengths are about
1.25 times the bound, because nearly every row of weight 32 keeps 5
variables in at least one plane (190 or 191 of 192 rows in the small build
and 756 to 761 of 768 in the large build), so nearly every group is 5
segments long.

The tables that the top-level cases load are listed in the following table,
one row for each distinct table, named by the first case that loads it. All
fit.

=============================  =====  ======  ====  =====  ====
Table                          Rows   Edges   L_IT  Bound  L_CM
=============================  =====  ======  ====  =====  ====
backpressure                   216    1,692   38    27     5
bank_conflict_abort            216    1,692   37    27     5
cap_one_capture                216    1,692   37    27     5
cap_satisfying                 216    1,692   38    27     5
dense_observables              216    1,692   39    27     5
equal_minima                   216    1,692   37    27     5
flooding_sequence              216    1,692   38    27     5
fold_job                       144    1,116   23    18     5
framing_lost_tlast             256    1,920   40    30     16
loader_errors                  216    1,692   36    27     5
mixed_segments                 48     835     15    14     0
multi_leg_strengths            216    1,692   37    27     5
phenom_random_a                216    1,692   37    27     5
phenom_random_b                216    1,692   37    27     5
phenom_random_hgp              120    816     15    13     3
phenom_random_sparse           256    1,984   44    31     8
prior_zero_saturated           36     216     6     4      0
reset_mid_traffic              216    1,692   36    27     5
reset_mid_traffic, spare       216    1,692   37    27     5
row_weight_1_32                22     160     6     3      0
row_weight_single_group        8      39      4     1      0
posterior_saturation           17     63      12    1      0
shared_variable_group          144    1,116   36    18     5
single_error_commit            216    1,692   37    27     5
swap_in_flight                 216    1,692   37    27     5
swap_in_flight, second         216    1,692   37    27     5
unsatisfiable                  36     216     6     4      0
weight_limit_rows              192    6,144   122   96     0
zero_syndrome                  216    1,692   37    27     5
large_smoke (large build)      1,024  24,576  128   96     0
=============================  =====  ======  ====  =====  ====

The windows of the [[72,12,6]] code have rows of weight 7 and 8, which would
take one segment each. From 29 to 43 of their 216 rows keep two variables in
one plane, and 4 to 7 groups are lengthened for the bank rule, so these
tables take 36 to 39 addresses. shared_variable_group needs 2 segments in every
group, because each group holds variables shared by two of its rows.
posterior_saturation needs 12 addresses for one variable held by 12 rows.
The rows of large_smoke have weight 24, and 990 of its 1,024 rows keep 4
variables in one plane, so its groups are 4 segments long.

7. Open Items
=============

The following table lists what is not yet checked and why.

=========================================  ====================================================
Item                                       Reason
=========================================  ====================================================
Layered cases on the RTL                   The cases of section 3.4 were generated and checked
                                           with the model and the GF(2) check only. They were
                                           not run on the RTL, whose layered order was not built
Watchdog abort (code 2)                    Flooding has no interlock, so no case can hold
Throughput of a layered iteration          Needs the layered order. The compiled iteration
                                           sections at large-build full size already take 120
                                           to 128 addresses (section 6)
Statistics of latency, holds and stalls    Timing values, not modelled; only the counts of
                                           windows, iterations, legs and outcomes are read
Bank conflict in the commit section        The model raises it only in a non-last window;
                                           no case places one there
=========================================  ====================================================
