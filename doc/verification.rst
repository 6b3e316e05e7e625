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
lbp_model.py    Bit-exact model: image parsing and load errors, framing,
                window assembly and folds, flooding iterations, legs,
                memory strengths, selection, commit and record beats
lbp_float.py    Float64 arithmetic of the same schedule, unsaturated, with
                normalization A / 16 and offset B / 4 in LLR units
codes.py        Hypergraph products, bivariate-bicycle codes, random sparse
                checks and their logical operators (galois)
noise.py        Phenomenological noise, sliding windows, fold rows, priors
compiler.py     Physical numbering, plane and bank assignment, row groups,
                segment packing and the table image
gf2check.py     H e = s, unsatisfied count, weight and observable flips of
                every reported solution (galois, SciPy sparse)
cases.py        Top-level case directories from ``dv/tests/cases``
accuracy.py     Fixed-point against float64 logical failure counts
selftest.py     Fast self-checks of the models
==============  ============================================================

The model has one function per decoding order. Only the flooding order is
built, so ORDER = 0 is modelled as flooding, as the specification states.
The layered order will be added as a second schedule function.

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

Every clean job ends with a poll of STATUS until the block is idle, reads of
STAT_JOB, STAT_WINDOWS, STAT_ITERS, STAT_LEGS, STAT_SAT and STAT_FAIL
against the model, and a read of the job's IRQ_STATUS cause. ``build.txt``
names the build that the case needs. ``latency.txt`` is written only when
every record of the case belongs to a complete window. Its beat indices
count every syndrome beat queued in the case from zero.

3. Top-Level Cases
==================

Every case runs on the top-level testbench and matches the model's records
exactly. The review column names the design-review finding that a case
covers, by its number in the design review table.

3.1 Decoding
------------

The decoding cases are listed in the following table. All use the small
build.

=============================  ==========================================================  ======
Case                           Checks                                                      Review
=============================  ==========================================================  ======
zero_syndrome                  One-iteration convergence, empty solution and dump, ID      4
                               and BUILD registers, irq pin against IRQ_ENABLE
single_error_commit            Data error in the commit region, corrected and flipped      ..
single_error_buffer            Error in the buffer region, committed by the next window    ..
single_error_fold              Measurement error at the commit boundary, folded into the   ..
                               next window
single_error_last_buffer       Error in the last window's buffer region of a 3-window      5
                               job, committed by the closing rule
single_error_last_buffer_one   The same in a 1-window job                                  5
phenom_random_a                Random phenomenological windows at p = q = 0.002, two       ..
                               legs, dump
phenom_random_b                Random windows at p = q = 0.006, three legs, A = 13,        ..
                               B = 1
phenom_random_hgp              Hypergraph-product code, R_d = 24, with junk above R_d      ..
phenom_random_sparse           Random sparse checks, R_d = 64 (one full beat)              ..
fold_job                       Eight windows with a fold in nearly every window            ..
backpressure                   Random stalls of 60 % at the source and 70 % at the sink,   ..
                               dump on
flooding_sequence              Zero-syndrome, light and multi-leg jobs in sequence         4
multi_leg_strengths            Memory strengths, SOL_TARGET of 2 and of 0, G_MAX < G_MIN   ..
cap_satisfying                 A leg that stops at its cap with a satisfying decision      6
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
row_weight_1_32                Rows of weight 1 and 32 in one iteration section            2
row_weight_single_group        An iteration of one row group (one weight-32 row and        2
                               seven weight-1 rows)
mixed_segments                 Row groups of 4, 1, 4, 3, 2 and 1 segments, and the wrap    1
                               from the last group to the first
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
framing_lost_tlast             TLAST missing at the end of a round with R_d = 128, and     ..
                               the next job decoded as if alone
framing_extra_tlast            TLAST on the first beat of a round                          ..
framing_early_tuser            TUSER in a job that still expects rounds                    ..
framing_missing_tuser          First beat of a job without TUSER                           ..
bank_conflict_abort            Conflict record at window 0, CONFLICT status, then a clean  3
                               job on a good table
reset_mid_traffic              Reset with a load and a stream in flight, access in the     3
                               first cycle after reset, reset values, clean job
swap_in_flight                 Swap request while windows decode under 85 % result         ..
                               stalls, then a dump that shows the new table is active
large_smoke                    Large build, 4,096 variables and 1,024 checks, one window   10
                               that converges and one 16-iteration leg that does not
=============================  ==========================================================  ======

4. Model Self-Checks
====================

``PYTHONPATH=. python3 -m dv.model.selftest`` runs in about 20 seconds and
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
batch_equals_single_decodes                  Batched decoding equals decoding one window at a time
zero_syndrome_converges                      One iteration, no flips, LAST on the last record only
single_errors_corrected                      Every single data and measurement error of a BB code
                                             window, in four regions of a 3-window job
image_round_trip                             Rows, fold rows, priors, masks and commit flags after
                                             compile and parse, bank rule, injected conflict
loader_errors                                Header fields, LOAD_WORDS, prior -128, CRC and RRESP
framing_errors                               Lost TLAST, extra TLAST and early TUSER outcomes
gf2check_passes_model_and_catches_faults     Model records pass, and wrong flips, unsatisfied count,
                                             weight or solution bits fail
float_and_fixed_agree_when_easy              Same decisions on 60 windows at p = q = 0.001
===========================================  ============================================================

5. Accuracy
===========

The fixed-point model and the float64 model decode the same jobs, and a job
fails when the XOR of its records' observable flips differs from the
observables flipped by its errors. The target holds at an error rate when
the fixed-point count is at most 1.15 times the float count plus 3.

The measurement uses the [[72,12,6]] bivariate-bicycle code under
phenomenological noise with p = q, windows of W = 6 and C = 3 rounds, jobs
of 3 windows, a final round without measurement errors, and the register
defaults (flooding, A = 12, B = 0, one leg of 16 iterations). The float
model takes the unquantized LLRs as priors. The error rates are 0.01, 0.015
and 0.02, where the float failure rate is about 1 %, 8 % and 20 %.

``make accuracy`` runs 20,000 jobs at each rate. ``python3 -m
dv.model.accuracy --small`` runs 300 jobs at each rate for CI, and its
verdict is not the target's measurement.

The counts of one run of the ``make accuracy`` command are given in the
following table. Every rate meets the target.

=========  ========  =============  =============  ========
p = q      Jobs      Fixed failed   Float failed   Limit
=========  ========  =============  =============  ========
0.010      20,000    456            451            521.65
0.015      20,000    1,499          1,499          1,726.85
0.020      20,000    3,557          3,527          4,059.05
=========  ========  =============  =============  ========

6. Compiled Lengths
===================

``python3 -m dv.model.compiler --build small|large`` compiles random codes at
the row and column weight limits (row weight 32, column weight 12) and
prints the iteration section length against the bound of four segments per
row group. It shows the cost of wiring slot i to plane i, because a row
needs as many segments as its most crowded plane. The same compiler places
the large-build window of the throughput measurement.

7. Open Items
=============

The following table lists what is not yet checked and why.

=========================================  ====================================================
Item                                       Reason
=========================================  ====================================================
Layered order, snapshot convergence        Not built (section 11 of the specification)
Watchdog abort (code 2)                    Flooding has no interlock, so no case can hold
Throughput of a layered iteration          Needs the layered order
Holds between consecutive groups           Needs the layered order
Statistics of latency, holds and stalls    Timing values, not modelled; only the counts of
                                           windows, iterations, legs and outcomes are read
Bank conflict in the commit section        The model raises it only in a non-last window;
                                           no case places one there
Random codes at both weight limits         Rows of weight 32 with columns of weight 12 share
                                           variables so often that few rows fit in one group,
                                           and such a table exceeds the iteration section of
                                           the small build (section 6)
=========================================  ====================================================
