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
lbp_model.py    Bit-exact model: image parsing, layers and load errors, the
                active and shadow contexts through loads and swaps,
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
                every reported solution, and the OSD field against a run
                with the post-processor disabled (galois, SciPy sparse)
osd_vectors.py  GF(2) reference of local systems (galois) and the vector
                files of random local systems
cases.py        Top-level case directories from ``dv/tests/cases`` and
                their order variants
cases_layered   Case families of the layered order (``cases_layered.py``)
cases_errors    Case families of errors, requests that meet, resets and
                swaps (``cases_errors.py``)
cases_loads     Case families of interrupted and failed loads
                (``cases_loads.py``)
cases_osd       Case families of the post-processor and its row-by-row
                checks of marks, ranking and local rows (``cases_osd.py``)
regress.py      Random regression seeds and the RTL accuracy chunks
accuracy.py     Fixed-point against float64 logical failure counts
perf.py         Iteration period, window latency and post-processor
                added-cycle runs on the large build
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

1.1 Unit Testbenches
--------------------

The units that are hardest to reach from the ports have testbenches of
their own in ``dv/unit``, which bind the checkers of their units.
``make test`` runs each of them with ``dv/scripts/run_unit.sh`` on every seed
name of its ``seeds.txt`` (``baseline`` alone when it has none) and on
every file-list variant named in its ``variants.txt``, 50 runs in all.
A unit that has a ``generate.sh`` in its folder gets it run by
``run_unit.sh`` after the build and before each seed's run, with the build
folder and the seed name, and a generator that fails fails the run. The
tests are listed in the following table.

================  ============================================================  =====
Test              Units                                                         Seeds
================  ============================================================  =====
cnp_array         lbp_cnp_array and lbp_cnp                                     5
commit            lbp_commit and lbp_commit_obs                                 4
common_fifo       lbp_fifo                                                      1
common_ram        lbp_ram_1p and lbp_ram_2p, behavioural and on the macro       1
                  models (variant ``macros``)
common_rst_sync   lbp_rst_sync                                                  1
emem_vpu          lbp_edge_mem and lbp_vpu with its submodules                  5
engine_ctrl       lbp_sched, lbp_synd_check, lbp_lfsr_lanes, lbp_leg_ctrl and   3
                  lbp_sol_select
host              lbp_host with lbp_host_axil, lbp_host_status and              3
                  lbp_host_stats
ingest            lbp_ingest and lbp_ingest_window                              4
loader            lbp_loader and lbp_ctx_store, behavioural and on the macro    3
                  models (variant ``macros``)
osd_core          lbp_osd_collect, lbp_osd_eliminate, lbp_osd_solve and         3
                  lbp_osd_metric
osd_select        lbp_osd_select and lbp_osd_index, in the small build and at   3
                  the large build's sizes (variant ``large``)
osd_seq           lbp_osd with its six submodules in a scripted environment,    3
                  in the small build and at the large build's sizes (variant
                  ``large``)
regmap            The register header ``sw/include/lbp_regs.h`` against the     1
                  register map of lbp_host
================  ============================================================  =====

The lfsr case of the engine control test compares every draw of every
lane with a scalar model of the Interface Specification, section 4.6, a
plain LFSR for each lane and a multiply, in eight jobs (G_MAX below
G_MIN, the full range and a single value among the ranges). Five jobs
have seeds that make the seeded state of one lane zero in the first
window (window seeds 0x0, 0x2D00, 0x0100, 0x2A00 and 0x3F00, so lanes 0,
45, 1, 42 and 63). The lanes derive each lane's draw from a lower lane, so
a zero lane that reached its descendants would show in the first three.

The lanes_scale case drives a separate ``lbp_lfsr_lanes`` with every span
from 0 to 256, three G_MIN values for each (the lowest, the highest and
the middle one that the span allows, and three empty ranges for span 0),
and the seeds 0 to 255, whose first draws cover every draw value 0 .. 255.
It compares the strength of every lane after the first draw with
G_MIN + floor(u x span / 256) from its own LFSR model, 197,376 cases in
all, and fails if a draw value was not reached.

The prep_wait case of the engine control test runs the two ways in which
a window's release can lead into the leg controller's preparation state
(Microarchitecture, section 4.1). In the first job a window converges in
its first iteration and has no OUTPUT pass, and the commit stand-in
releases it one cycle after ``leg_win_done``. The case checks that the
report comes six cycles after the last leg-end step, the preparation
state one cycle after the release, and the INIT sweep in the next cycle,
with no cycle held by the wait. In the second job the stand-in releases
the window in the cycle of its OUTPUT pass request. The case fails unless
the preparation state waits from its first cycle and the INIT sweep
starts two cycles after ``sch_pass_done``. Both jobs compare every window
record with the testbench's model, and the second also the fold.

The emem_vpu test drives lbp_edge_mem and lbp_vpu from a stand-in
scheduler in the testbench. In its conflict abort and layered abort
phases a bank conflict at PC stops the issue as lbp_sched does
(Microarchitecture, section 2.2), and the issued segments, the conflicting
one included, drain with no hold from the cycle after the stop to the next
pass. The specification does not say which entry of its shared bank a
conflicting segment reads and writes back, so the testbench's model drops
the TAG, OPEN, SNAP, P and D of every entry of that bank until the next
INIT sweep or reset, and skips only the checks of those entries and of the
bank's write lane and entry at WX. The test fails unless a conflict is
seen, stops a pass and has a segment read at HZ after the stop.

The osd_core test runs the collector, the elimination array, the solver
and the metric of the post-processor in the small build, with the seeds
``baseline``, ``larch`` and ``spruce``. Its ``generate.sh`` writes the
vector file of the run: the 16 directed systems of
``dv/unit/osd_core/directed.py``, then 150 random systems from
``dv/model/osd_vectors.py`` seeded by the seed name (``LBP_OSD_VECTORS``
sets the count), each with the results of the GF(2) reference of section
4.1. Every system runs twice, once with its rows driven straight into E0
and once through the collector from an emulated SCAN pass with rows in
random lanes and row groups of random length, and every tenth system is
also started over rows left in the collector and a used array. The test
compares the pivots and the inconsistent flag with the reference, and on a
consistent system the OSD-0 solution, the number of candidates, the chosen
candidate with its d and dw, and the cycle of ``met_done``, 2m + 72 after
``sol_start``. It fails when the drain ends before every offered row has
reached E0, and when one of its 20 coverage goals is not reached. The goals
include holds of the collector, a zero row with r = 1, 768 rows, ties
between candidates of equal dw, order 0 and fewer free columns than the
order. The checkers of the four blocks are bound (Microarchitecture,
section 8.13).

The osd_select test runs the column selector and the index writer with the
seeds ``baseline``, ``hazel`` and ``rowan``, in the small build and in the
``large`` variant. It answers each KEY request one cycle later, as the
posterior unit does, and compares the outcome of every window with a plain
insertion sort of all marked keys: the count of local columns, the sweep
index, best bit and prior of every column, and the column and physical ID
of every index write. It runs 13 directed windows, among them none, one,
exactly 64 and 65 marked keys, a tie at the 64th key, all keys equal, 100
keys in two coarse bins, 64 keys kept in one step, saturated extremes and
one window of keys that differ only in the field that ranks them (class
at equal cost, the cost sign from the best bit, and the sweep index of
equal keys from posteriors of opposite sign), and then random windows of
random density and radius, 48 in the small build and 12 in the large. It
fails when the selector takes more than 4 x STEPS + \|L\| + 25 cycles,
when the index writes take more than \|L\| + 2 cycles, and when one of
its 14 coverage goals is not reached. The checkers of both blocks are
bound.

The osd_seq test runs lbp_osd with the seeds ``baseline``, ``alder`` and
``hemlock``, 60 windows each in the small build and 30 in the ``large``
variant. A scripted
environment stands in for the scheduler, the posterior unit, the selector
and the commit unit. It answers each KEY step one cycle later from a
random key table, ends MARK and EVAL passes a random number of cycles
after the request, and drives the SCAN pass as segments of random row
groups in random lanes, held by ``osd_hold_hz``, over a random local
system written once the number of local columns is known. The systems are
consistent, inconsistent by a right-hand side or by an all-zero row with
r = 1, and up to 300 rows long. The dump of the previous window is busy
for a random time from the start, and every sixth window ends one of its
passes with ``sch_pass_abort``. A last start with the post-processor
disabled must be handed back at once as not run. The test fails when the order of the
requests (MARK_NEAR, MARK_FAR at radius 2, KEY sweeps, index writes, SCAN,
APPLY, EVAL, selection, hand-back) differs from the expected order for the
window, when a skipped or aborted window is not handed back in the cycle
after its start or its pass end, when the outcome code differs from an
independent GF(2) elimination of the scripted rows and the selection's
``sel_flip``, when a consistent window's ``osd_apply_d`` does not solve
every row or sets a column at or above \|L\|, when the EVAL request does not
come LBP_SWEEP_LAT cycles after the last APPLY step, and when one of its 15
coverage goals is not reached. The checkers of lbp_osd and of its six
submodules are bound. The environment does not model the marks, the
index writes' effect on the posterior entries or the weight of the APPLY
sweep, which need the changed lbp_vpu and lbp_sol_select. The top-level
cases of section 3.10 run them.

The three post-processor tests were added after the coverage run of section
10.2, so their runs, the post-processor's RTL and the seven cover points of
the selector's and the index writer's checkers are not in the figures of
section 10.

A variant runs the seeds of its test. The engine control test at the
large build's sizes (``dv/unit/engine_ctrl/files_large.f``) is run by
``make engine-large``, outside ``make test`` and CI, because its build is
long (section 11).

2. Case Generation
==================

A case is defined by one entry of a JSON file in ``dv/tests/cases``, one
file per case family, with readable seed names. The generator writes the
case directory in the testbench format (script, images, syndrome beats,
expected records, window ends and ``build.txt``) and runs the GF(2)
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

With ``LBP_PORT_TRACE=DIR`` set, ``dv/scripts/run_top.sh`` passes
``+port_trace=DIR/<case>.<build>.<seed>.trace`` to the testbench, which
then writes a line for every cycle in which a port of lbp_top other than
``clk`` changes, holding the cycle and every port value in hex as sampled
at that cycle's rising edge, so that two versions of the RTL can be
compared cycle by cycle with ``cmp`` or ``diff``.

Every clean job ends with a poll of STATUS until the block is idle, reads of
STAT_JOB, STAT_WINDOWS, STAT_ITERS, STAT_LEGS, STAT_SAT and STAT_FAIL
against the model, the check of the timing statistics (section 2.2), and a
read of the job's IRQ_STATUS cause. ``build.txt`` names the build that the
case needs. Every file of expected records has a file of window ends beside
it, with one line a record. The line holds the index of the syndrome beat
that ends the record's window, counted over every beat queued in the case
from zero, or ``-`` for a record that a framing error wrote, which has no
latency. Beats that a reset drops from the source keep their indices.

2.1 Script Commands
-------------------

The testbench runs ``script.txt`` line by line. Its commands are listed in
the following table. Addresses and data are hexadecimal, counts decimal.

=================================================  ==========================================================
Command                                            Action
=================================================  ==========================================================
write A D [S]                                      AXI4-Lite write with strobes S (default F)
read A D M                                         Read, fail unless the data equals D under mask M
read_either A D1 D2 M                              Read, fail unless the data equals D1 or D2 under M
poll A D M N                                       Read until the data equals D under M, at most N reads
write_read A D RA RD RM                            A write and a read started together, every channel at
                                                   once
timed_write A D W R sink|mem                       Write started W cycles after the command, the sink or
                                                   memory hold released R cycles after it
mem F A / memerr A                                 Place an image, mark a word to return SLVERR
mem_hold N / release_mem                           Hold the N-th memory beat from now, offer it at the next
                                                   edge once released
mem_stray N                                        Offer a read burst of N beats that no AR requested, one
                                                   beat a cycle ahead of any requested beat, with RRESP
                                                   OKAY and RLAST on its last beat
wait_mem_beats N                                   Wait for N more memory beats, stray beats included
stream F / wait_stream / wait_accepted N           Queue syndrome beats, wait until all or N more are taken
pending N                                          Fail unless N syndrome beats wait in the source
expect F [E] / wait_records N                      Queue expected records with their window ends E, wait
                                                   for N records in all
stat_timing J | none                               Check STAT_LATENCY, STAT_OUT_STALL and STAT_IN_STALL
                                                   of job J, the last job ended (section 2.2)
hold_sink N / release_sink / wait_res_valid        TREADY low once N records have been taken in all
stall_src P / stall_sink P                         Random stalls of P percent
irq V                                              Fail unless the irq pin is V
sweep_read A M [A2 M2]                             Classify one sweep step (bit 31 of M adds a low irq seen
                                                   since the last timed write)
sweep_check E S L                                  Fail unless the steps read E, then S, then L, each at
                                                   least once
idle N / reset N                                   Wait N cycles, assert rst_n for N cycles
=================================================  ==========================================================

The port checker asserts that no port accepts or offers a transfer while
``rst_n`` is low and at the first two edges after it rises, and that a
transfer offered in the first cycle after reset is taken at most four
cycles after the release (s_syn_tready, which an empty ring holds high) or
seven cycles after it (AW, W and AR).
It also follows the bursts open on the AXI4 read master. A beat that
arrives with none open is a stray beat, which must come while no load runs
and ends no burst. The checker reads whether a load runs from the loader's
busy flag, the one internal net that it reads.

2.2 Timing Statistics
---------------------

The statistics that depend on port timing are checked against the ports
themselves. The scoreboard keeps the cycle in which every syndrome beat was
accepted and the cycle in which the last beat of every record was accepted,
and a record with LAST set ends its job. A window latency is the second
cycle minus the first, for the beat named in the window-end file. The
expected values of ``stat_timing`` are listed in the following table.

==============  ==============================================================
Register        Expected value
==============  ==============================================================
STAT_LATENCY    Exactly the largest window latency of the job's records.
                Records without a window end add nothing, so a job whose
                records all lack one reads 0
STAT_OUT_STALL  Exactly the cycles with m_res_tvalid high and m_res_tready
                low while a record of the job was offered
STAT_IN_STALL   Exactly the cycles with s_syn_tvalid high and s_syn_tready
                low after the acceptance of the previous job's last record
                beat, up to and including the acceptance of the job's own
                last record beat. After a reset the count starts at the
                first cycle with s_syn_tready high
==============  ==============================================================

All three counts are exact in every case that runs ``stat_timing``, because
the Lynton-BPD Interface Specification, section 9, bounds each of them by
events at the ports. A job ends with the acceptance of its last record
beat, and the input stall count runs from the end of the previous job, not
from the start of the job, which the ports do not show. The log also prints
the input stalls from the first offer of the job's first record to the
first offer of its last record, and from the previous job's last record to
the read. ``stat_timing none`` expects all three registers to read zero, as
they do after a reset until a job ends. The check fails when the last job
that ended is not the one named, or when one of its records has no window
end.

Most cases see no input stall at the check, because the ring of 64 beats
rarely fills. The case in_stall_job_ends (``dv/tests/cases/statistics.json``)
offers the rounds of three jobs (32, 52 and 22 beats) at once and pushes
one job at a time, the first after 300 cycles and each later one 300
cycles after the previous job ended. The source stalls before the first
push, across the end of the first job, which leaves 74 beats of the later
jobs, and between the jobs, so every boundary of the count is met under a
stall.

Every case family that reads the other statistics also runs
``stat_timing``. The case ring_wait_latency (``dv/tests/cases/statistics.json``)
keeps the rounds of two jobs in the ring for 70,000 cycles before each push,
so that its window latencies exceed 2^16 and 2^17 cycles. swap_at_window_boundary reads both groups after each of its
two jobs, and the accuracy cases of section 5.1 after every batch of four
jobs. The framing cases of sections 3.3 and 3.5 also read both groups for
the broken job, whose windows before the fault have a latency and whose
error record has none, while the sink holds the first record of the job
behind it. STAT_HOLDS is not checked by the other top-level cases, because the
Lynton-BPD Interface Specification does not fix it. Both forms of
``make perf``, the short one of ``make test`` included, compare it with the
compiler's cycle model (section 7.2).

3. Top-Level Cases
==================

Every generated case runs on the top-level testbench and matches the model's
records exactly. The review column names the finding of the Lynton-BPD
Design Review that a case covers, as 1.n for row n of the first review and
2.n for row n of the second.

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
sixteen_legs                   LEGS = 16 with CAP = 2 and SOL_TARGET = 16, so every        ..
                               window runs all 16 legs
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
queue_depth                    Two rows of weight 32, each on one plane, in groups of      ..
                               32, 32, 1, 1, 1 and 1 segments, which fill the OUT queue
                               to its bound of 34 and the route queue to 36 (section
                               2.5 of the Lynton-BPD Microarchitecture), in both orders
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
                               stalls, SWAP_DONE while the job still runs, then a dump
                               that shows the new table is active
large_smoke                    Large build, 4,096 variables and 1,024 checks, one window   1.10
                               that converges and one 16-iteration leg that does not
=============================  ==========================================================  ======

3.4 Layered Order
-----------------

Every decoding case of sections 3.1 and 3.2 except sixteen_legs, and
bank_conflict_abort, swap_in_flight and large_smoke of section 3.3, also
runs in layered order as a variant (section 2), on the compiler's default
layering. The variants in ``dv/tests/top_cases.txt`` are the following:
zero_syndrome, single_error_commit, single_error_buffer, single_error_fold,
single_error_last_buffer, single_error_last_buffer_one, phenom_random_a,
phenom_random_b, phenom_random_hgp, phenom_random_sparse, fold_job,
backpressure, flooding_sequence, multi_leg_strengths, cap_satisfying,
cap_one_capture, dense_observables, unsatisfiable, row_weight_1_32,
row_weight_single_group, weight_limit_rows, mixed_segments,
shared_variable_group, equal_minima, prior_zero_saturated,
posterior_saturation, queue_depth, bank_conflict_abort, swap_in_flight and
large_smoke (large build). The variants of the two large-build cases of
section 7.5 are listed there.

The directed cases of the layered order are listed in the following table.
All use the small build, the first six the [[72,12,6]] code and the
layered_short cases and layered_padded_address explicit checks of one
round, and each generator fails when its table or its records do not show
the condition.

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
layered_one_group              One layer for each row group (``layers="groups"``), with    ..
                               three legs and SOL_TARGET of 2
layered_single_layer           One layer for the whole iteration. One-leg records equal    ..
                               those of the flooding order, and a three-leg job, in which
                               a converged leg is followed by another, differs from
                               flooding through M
layered_flip_after_satisfying  A window whose snapshots satisfy the syndrome at iteration  1.6
                               2 or later while the updates of that iteration flip a
                               decision, found from a named seed. The snapshots are
                               reported
layered_short_section          An iteration section of 5 addresses: rows at address 0      ..
                               that share no variable, then one layer of one group of 4
                               segments. Two variables read by four lanes of the group
                               make address 1 hold for the last segment of the iteration
                               before, so a failed row at address 0 starts the next
                               iteration early, and the end of that iteration reaches TF
                               before the end of the one before has passed the checker
layered_short_linked           The same layout with one row of address 0 sharing a         ..
                               variable with the group, and windows drawn until an early
                               start is followed by a wait, below the cap, on an
                               iteration that fails
layered_short_split            Four one-group layers at addresses 0, 1, 2 to 3 and 4.      ..
                               Address 1 holds for address 0 and address 4 for address 3,
                               so the end of iteration i + 1 reaches TF before that of i
                               has passed the checker, and windows are drawn until such
                               an early start is followed by a wait, below the cap, on an
                               iteration that fails. One is followed by an iteration
                               that converges
layered_short_boundary         One layer over 6 addresses. Three one-segment groups at 0,  ..
                               1 and 2 share variables among themselves only, and the
                               group at 3 to 5 makes address 3 hold for address 5, so the
                               end of i + 1 leaves TF in the cycle in which the end of i
                               reaches the checker. Windows are drawn until that is
                               followed by a wait, below the cap, on an iteration that
                               fails
layered_padded_address         One layer over 6 addresses with slots placed by hand.       ..
                               Rows at 0 and 1, then one group of three rows at 2 to 5
                               that all start one address late, so every lane of
                               address 2 is padding. Nothing holds the store read of
                               address 2, which passes HZ in iteration i + 1 before the
                               write of i lands. An error on v6 in every second window
                               keeps windows running past the first iteration, and the
                               records are checked against the model
=============================  ==========================================================  ======

The layered_short cases check the end-of-iteration decision of the
Microarchitecture, section 5.5, in iteration sections short enough for the
end of iteration i + 1 to be issued while that of i is still on its way to
the syndrome checker. Their generator runs a cycle model of that decision
(``iteration_control`` in ``cases_layered.py``), with the holds of the
compiler's cycle model and the failed rows of every iteration from the
model, and reports in the case script how many early starts each window
makes and where the next end stands when the end before reaches the checker.
An end marker of i that decided i + 1 would give a converged flag or an
iteration count that the model does not expect, and the scoreboard compares
both.

The cycle model's iteration periods equal those that the testbench prints
(``PERF_ITER``) in every window of the four cases. Without holds after the
early start, the end of i reaches the checker 6 cycles after it leaves TF.
The address at HZ in that cycle reads its own variables again in i + 1 and
cannot pass HZ there earlier than 8 cycles after it passed in i, and the end
of i + 1 leaves TF with it, 2 cycles after the check. Holds of the later
addresses of i can close that gap, because they delay the check but not the
write that the address waits for, and in layered_short_boundary the end of
i + 1 leaves TF in the cycle in which the end of i reaches the checker. No
case and no run of the self-check short_section_end_order (section 4) has it
leave TF earlier, but that is not proved.

3.5 Requests That Meet, Resets and Swaps
----------------------------------------

The cases of ``dv/tests/cases/errors.json`` are listed in the following
table. All use the small build. Their generators are in
``dv/model/cases_errors.py``. At the quiet points of a case, the host
registers, ERR_FIRST and the irq pin are checked against the register
state that ``dv/model/regress.py`` keeps (class HostState).

===========================  ==============================================================
Case                         Checks
===========================  ==============================================================
queue_full_race              Rounds of an unpushed job in BACKLOG, four jobs queued behind
                             a job short of rounds, QUEUE_FULL with the queue unchanged, a
                             push written as the held last record of the running job is
                             released, then the same descriptor again (one of the two
                             fits), BAD_DESCRIPTOR for JOB_WINDOWS of zero with ERR_FIRST
                             kept, statistics after a normal end, JOB_DONE on the pin
ring_full_before_push        75 beats for five jobs not yet pushed: 64 taken, 11 wait at
                             the source, BACKLOG reads 64, then every job decodes
stat_read_at_job_end         STAT_* read 24 times as the held last record of a job leaves;
                             each read returns the old or the new value
ctrl_requests_meet           LOAD, SWAP and PUSH in one write with no context
                             (BAD_DESCRIPTOR and SWAP_REJECTED in one cycle, ERR_FIRST 5),
                             LOAD and SWAP in one write (the load goes first, the swap is
                             rejected), a swap with no job running, LOAD, SWAP and PUSH
                             during a held load (three rejections, ERR_FIRST 5), a swap to
                             a table of another W that stays pending until the job ends,
                             LOAD and SWAP rejected while it is pending, a job pushed
                             meanwhile decoding on the new table, a CRC error, a framing
                             error job after a normal one (statistics of an error end),
                             and the pin for LOAD_DONE, SWAP_DONE, LOAD_ERROR, JOB_DONE and
                             JOB_ERROR with and without IRQ_ENABLE
conflict_commit_section      A commit-section bank conflict in a 3-window job must give an
                             error record with CODE 1 at window 0, then a 1-window job on
                             the same table, which has no fold, decodes normally
w1c_meets_load_done          25 loads whose last beat is released at 12 cycles before to
                             12 cycles after a W1C of LOAD_DONE. Steps must read, in
                             order, irq low then set again, irq never low with the bit
                             set (the meeting cycle), then cleared
w1c_meets_crc_error          The same sweep for a W1C of ERR_STATUS.CRC against a CRC
                             error, with ERR_FIRST naming HEADER before each step. The
                             meeting step must keep CRC set and ERR_FIRST at 6
reset_in_load_burst          Reset after 300 beats of a load
reset_in_decode              Reset 150 cycles after the last beat of a decoding job
reset_in_result_stall        Reset while a record waits on a held sink
reset_in_syndrome_beats      Reset after 5 beats of a job, with 40 % source stalls
stray_read_bursts            Read bursts of 1, 8 and 3 beats that no AR requested (RID 0,
                             RRESP OKAY), offered from four cycles after the release of
                             reset while no load runs. Every beat must be taken, the host
                             registers must show no error, and a load and a 3-window job
                             after four idle cycles must decode against the model
swap_at_window_boundary      Five swaps in one 8-window job, each written as the held
                             record of a window is released 0, 1, 2, 3 or 5 cycles later,
                             and the other table reloaded while the job decodes
framing_one_beat_*           One-beat rounds: TLAST lost on the first beat of a job, TLAST
                             lost on round 3, TUSER missing on the first beat. The job
                             queued behind the broken one must decode normally
===========================  ==============================================================

Each reset case asserts ``rst_n`` for 3 cycles with the sink held, then
offers a syndrome stream, an AXI4-Lite write and read, and a ready sink in
the first cycle after the release. It reads the reset values and decodes a
job from the beats that waited in the ring against the model.

A swap or push cannot be placed in the same cycle as a window boundary or
a job start from the ports, because the internal latency is not
specified. The testbench places them as close as it can: the request is
written at once and the held record, whose departure starts the next
window or job, is released a few cycles later. The swap cases use two
tables that decode the job alike, so the records do not depend on the
window where the swap lands, and the dump of the next job shows which
table is active. The race of a push with a job start is resolved by a
second push of the same descriptor, so exactly one enters the queue. These
cases check the outcome, not the order within one cycle.

3.6 Random Regression
---------------------

``dv/model/regress.py`` draws a case from a named seed. Its draws are
listed in the following table.

==================  ==================================================================
Draw                Values
==================  ==================================================================
Code                Hypergraph products of random 3x6 to 5x10 classical codes,
                    two-block quasi-cyclic [[72,12,6]] (and [[144,12,12]] in the large
                    build), random sparse checks of 32x64 to 100x200 (2-beat rounds)
Window              W from 1 or 2 to the build's limit or 8, C from 1 to W - 1,
                    20 % of tables without measurement errors (C up to W)
Tables              One or two per seed. The second is loaded while a run decodes,
                    then swapped in with no job running
Settings            ORDER from the seed, A 9..16 (20 %: 0..31), B 0..2 (20 %: 0..15),
                    LEGS 1, 2, 3, 4 or 6, caps 0..16, G_MIN and G_MAX (10 %:
                    G_MAX < G_MIN), SOL_TARGET 1..LEGS (30 %: 0..17)
Error rate          p = q of 0.001 to 0.015
Runs                1 to 4 jobs of 1 to 5 windows, dump on 30 % of jobs, a framing
                    fault on 12 % of the jobs that are not last in their run
Stalls              Source 0, 20, 50 or 80 %, sink 0, 30, 60 or 85 %
Host                IRQ_ENABLE, W1C clears of IRQ_STATUS and ERR_STATUS
Mid-job reads       In 70 % of runs the sink is held after the first record of a
                    job of three or more windows, and STATUS, STAT_*, IRQ_STATUS,
                    ERR_STATUS, ERR_FIRST, the irq pin and the settings registers are
                    read. Settings are rewritten there when it is the last job
==================  ==================================================================

After every run the case checks every record, STATUS, the statistics,
IRQ_STATUS, ERR_STATUS, ERR_FIRST and the irq pin against the model.

A job drawn without TUSER on its first beat directly behind a job with a
framing fault falls inside the discard of that fault (Lynton-BPD Interface
Specification, section 2.2), so its beats never start a job. When the
run's stream then leaves a job without beats, the generator sends that job
without its fault. When the stream still finds a later TUSER in time, the
fault is kept and the model's records follow the resynchronized stream.

The seeds of ``make test`` are the ``regress_*`` entries of
``dv/tests/cases/regress.json``, listed in ``dv/tests/top_cases.txt`` in one
block per order. The layered block writes ORDER = 0 to DEC_MODE. The seeds
run 331 windows in the small build (16 seeds) and 13 in the large build (2
seeds), as their generators count them, and three more seeds keep
failures of the long regression.

``make regress-long`` runs 200 seeds (``REGRESS_SEEDS``) of at least 24
windows each through ``dv/scripts/run_regress.sh``, alternating the orders,
and prints the windows run. Every seed runs the testbench with the seed name
``baseline``, because with other names the random initial state can leave
the internal reset low without a falling edge, and the ingest checker's
reset assertion then fails at the first edge of the power-on reset. A
failing seed becomes a named entry of ``regress.json`` and of
``top_cases.txt``, with a note of what it found. One run of
``make regress-long REGRESS_SEEDS=60``, with three cases at a time, ran
1,494 windows in 5 minutes 16 seconds, and 58 seeds passed. Seeds
``long_small_layered_35`` and ``long_small_flooding_28`` of that run found
one framing fault, which regress_small_layered_first_beat_framing,
regress_small_flooding_first_beat_framing and
framing_one_beat_first_lost_tlast keep. One run of ``make regress-long``
with its 200 seeds, on commit 8f7d15c, ran 4,985 windows and passed 199
cases in 54 minutes with two cases at a time. Seed
``long_small_flooding_038`` failed in generation, because it drew a missing
TUSER directly behind another framing fault. The generator was then fixed
as described above, and regress_small_flooding_tuser_after_discard keeps
that seed, whose 27 records matched in RTL. With the fixed generator, one
run of ``make regress-long`` on commit 955809e, with four cases at a time
beside a CI run and two syntheses, ran 5,012 windows and passed 200 of 200
cases in 24 minutes.

Seeds with the post-processor (``--osd`` of ``regress.py``, ``"osd": true``
in ``regress.json``) draw their tables at error rates of 0.012 to 0.04,
every cap from 1 to 6, and DEC_OSD from a stream of their own (ENABLE on
90 % of runs, radius 1 or 2, CS_ORDER 0 to 20, MAX_UNSAT 0 to 100). The
stream of a seed without it is unchanged, and its cases are the same as
before. They write and read DEC_OSD and read the two statistics of the
post-processor. Such a seed runs on past its window count, up to three
times that count, until the post-processor solves a window, and fails in
generation otherwise. ``make test`` runs four of them
(``regress_small_*_osd_juniper`` and ``regress_small_*_osd_larch``), and
``make regress-long`` adds 40 (``REGRESS_OSD_SEEDS``), named
``long_small_<order>_osd_<index>``. The four named seeds passed on commit
d9ba71f, where lbp_top contains the post-processor, with every record
matched against the bit-exact model (section 3.10). The first 20 seeds of
``make regress-long`` were generated and each has solved windows, but
``make regress-long`` has not yet run on that RTL.

3.7 Interrupted Loads and Swaps Against the Table Sections
----------------------------------------------------------

The cases of ``dv/tests/cases/loads.json`` check that the prior and
observable sections of a table reach the right context, at the right
position, whatever load or swap came before. Their generators are in
``dv/model/cases_loads.py``. A variable that no row checks keeps the sign of
its prior as its decision, so every such variable with a negative prior
enters the weight, the dump and the observable flips of every record (the
last window of a job over all of them, the others over those with the
commit flag set). The cases use this to see the words of these sections in
the records. Every image holds a distinct nonzero random mask at every
physical ID and random commit flags, and two images of a case differ in
every mask and flags word.

Two kinds of table are used. The weight-1 table has one address whose lane
k checks the variable of plane 0, bank k and entry 0 (R_d equal to the lane
count, W = C = 1), so the priors alone choose which masks enter the flips.
The decorated table is a compiled [[72,12,6]] window (W = 3, C = 1) whose
entries are permuted within every plane and bank, which keeps the bank rule
and spreads its 324 columns over all 16 sweep steps. Its free IDs take
random priors and flags, and every mask is redrawn. A word at a window
column enters the flips only when the decoded solution sets that column,
so these words are seen far less often than the others.

The cases are listed in the following table. All use the small build.

=====================  ==========================================================
Case                   Checks
=====================  ==========================================================
load_stop_sections     111 loads stopped by an RRESP error at every prior word of
                       steps 0, 1 and 15, every mask and the flags of step 2, the
                       last three masks and the flags of steps 0, 1, 8 and 15,
                       the first two masks of steps 1 and 15, the last segment
                       word and the trailer, and 6 loads that fail with PRIOR
                       errors in steps 0, 7 and 15, CRC errors in the flags of
                       steps 0 and 15, and LOAD_WORDS one short (HEADER).
                       After each, a job on the active weight-1 table shows it
                       untouched, and a good load of another table follows.
                       Three good tables rotate, so a context never receives the
                       table it held before
swap_last_window       SWAP written 40 to 184 cycles (every 16) and 200 to 320
                       cycles (every cycle) after the held first record of a
                       2-window job is released, on two decorated tables that
                       share the window's priors. The last window must report
                       with the old table and the next job with the new one.
                       The steps from 200 on must show irq, with only JOB_DONE
                       enabled, low after the write began and then high, so the
                       sweep crosses the end of the job
load_end_last_window   The job and tables of swap_last_window. The first record
                       is held while a load of the other table runs up to the
                       flags word of its last step, so the last window runs its
                       legs up to the capture. The last two beats are released
                       0 to 110 cycles (every cycle) after the record. The last
                       window must report with the active table and the next
                       job, after a swap, with the loaded one. The steps must
                       show irq, with only JOB_DONE enabled, low after the
                       release and then high
loads_while_decoding   Three rounds of a 90-window job on a decorated table,
                       during which the shadow receives a good load, a load
                       stopped in the observables and a second good load, back
                       to back. STATUS must still show the job running when the
                       last load ends, and the next round decodes on the table
                       loaded last
observable_positions   Eleven weight-1 tables, table t with negative priors where
                       bit t of the sweep index s x 64 + k is set, and the last
                       with every prior negative. A word at a wrong position or
                       step changes the set that one of the tables flips
=====================  ==========================================================

The case of ``dv/tests/cases/failed_loads.json`` checks the outcome of a
failed load that the Lynton-BPD Interface Specification, section 8.5, gives.
Its generator is ``family_failed_load`` in ``dv/model/cases_loads.py``, and
the model's ``ContextPair`` keeps the active and shadow contexts through
every load and swap of the case. A decorated [[72,12,6]] table (W = 3,
C = 1, 23 addresses) fails to load 14 times, and after each failure a SWAP
must raise SWAP_REJECTED, leave STATUS with the shadow invalid and no swap
pending, and a job must decode on the active table. A good load of a
weight-1 table (one address, W = C = 1) into the same context follows, then
a swap and a job whose records must match the model of that table alone.
Three weight-1 tables rotate, so the good load never repeats the context's
earlier table, and every other point first loads a good table into the
shadow, which the failed load must invalidate. The generator fails unless
the failed table's priors, masks and flags under the weight-1 rows would
change the records of every job that follows a failure. The failures are
listed in the following table.

========================  =======================================================
Case                      Failed loads
========================  =======================================================
failed_load_then_smaller  HEADER: MAGIC changed, C above W, L_IT of zero, WORDS
                          one above the image, LOAD_WORDS one short. PRIOR: -128
                          in the first prior word, in step 7 and in the last
                          byte of the last prior word. CRC: one bit flipped in a
                          reserved header word, a segment word, a prior word, a
                          mask of step 4, the flags word of the last step and
                          the trailer
========================  =======================================================

Three large-build forms are defined in the same files and are not listed in
``dv/tests/top_cases.txt``, because each takes several minutes of
large-build simulation.
observable_positions_large loads thirteen weight-1 tables, one for each bit
of the 4,096 sweep indices and one with every prior negative.
load_stop_large stops 20 loads by RRESP errors in the priors of step 63,
the last masks and flags of steps 0 and 63, the first masks of step 32, the
last segment word and the trailer, and fails two more with a PRIOR and a
CRC error. failed_load_then_smaller_large fails the decorated table six
times on the large build: WORDS one above the image, LOAD_WORDS one short,
-128 in the last prior byte, and CRC errors in a segment word, the flags
word of the last step and the trailer. ``make loads-large`` runs the three
outside CI. Each of the three passed in one run of
``dv/scripts/run_case.sh``, the first two at once. No run of
``make loads-large`` as a whole is recorded.

The fine ranges are placed from the current RTL. Its job ends about 258
cycles after the release in swap_last_window, where the legs of the last
window start at the release, and about 60 cycles after it in
load_end_last_window, where only the capture and the steps after it
remain. A design whose job ends outside a fine range fails the crossing
check instead of passing with a sweep that never met the end of the job.

Each check of these cases was seen to fail once on an expectation computed
from a faulty context (a changed mask, two exchanged masks, a shifted step,
the flags of another step, a lost prior word, an unwritten last group of a
step, and the last window of a swap or load step computed with the other
table), on copies of the generated cases that were not kept. Both crossing
checks were seen to fail on a fine range that ended before the job did.

3.8 Corner Cases of the Requirements
------------------------------------

Every corner case that the requirements name is created by a case of
``dv/tests/top_cases.txt``, and the case's generator fails when its
instance does not show the condition. The cases are listed in the
following table.

=============================  ===============================  ==============================================
Corner case                    Cases                            Condition checked on the generated instance
=============================  ===============================  ==============================================
Zero syndrome                  zero_syndrome and its layered    Every detector of the job is 0, and every
                               variant                          record converges in one iteration with
                                                                weight 0 and no flips
Rows of weight 1 and 32        row_weight_1_32,                 The iteration section holds rows of weight 1
                               row_weight_single_group and      and of weight 32, in one row group for the
                               their layered variants,          second case. weight_limit_rows holds 192 rows
                               weight_limit_rows                of weight 32
Equal min1 and min2            equal_minima and its layered     The model meets rows whose two least
                               variant                          magnitudes are equal, and the records of both
                                                                settings change when the check node keeps
                                                                min2 above min1 on a tie, so the tie reaches
                                                                the records
Zero and saturated priors      prior_zero_saturated and its     The window's columns hold priors of 0, +127
                               layered variant,                 and -127, the model saturates Q to 8 bits,
                               posterior_saturation             and a window converges.
                                                                posterior_saturation saturates P at +/-2047
Unsatisfiable window           unsatisfiable and its layered    Windows 1 and 2 have syndromes outside the
                               variant                          column space of H and report FAILED with
                                                                UNSAT above 0 and the dump of the best
                                                                candidate. In one failed window the best
                                                                comes from a leg after the first, and in one
                                                                from a leg before the last
Swap with a window in flight   swap_in_flight and its layered   The swap is written while the job decodes
under result backpressure      variant,                         under 85 % sink stalls, and STATUS must show
                               swap_at_window_boundary          the job still running once SWAP_DONE is set.
                                                                swap_at_window_boundary writes its swaps
                                                                while a record is held at the sink
=============================  ===============================  ==============================================

3.9 Hand-Written Cases
----------------------

Three cases of ``dv/tests/top_cases.txt`` are scripts written by hand
under ``dv/tests/cases/tb_selftest``, without the model, and
``dv/scripts/run_case.sh`` copies them instead of generating them. They
are listed in the following table. All use the small build.

==============================  ============================================================
Case                            Checks
==============================  ============================================================
tb_selftest/reg_reset           Reset values of the registers and the irq pin, settings
                                written away from reset, a reset followed by an access in
                                the first cycle after it, and a one-cycle reset
tb_selftest/reg_access          Unmapped offsets read as zero and ignore writes, CTRL reads
                                as zero, read-only registers ignore writes, read-write
                                fields, partial strobes, and no interrupt with every cause
                                enabled
tb_selftest/load_header_error   A table header with a wrong magic number, placed 128 bytes
                                below a 4 KB boundary, gives the HEADER error, LOAD_ERROR
                                and the irq pin, which W1C writes then clear
==============================  ============================================================

The expected BUILD value of reg_reset is typed into its script with
revision 0x01. The RTL reports revision 0x10, and the case fails at that
read when run with ``dv/scripts/run_case.sh``.

3.10 Post-Processor
-------------------

The cases of ``dv/tests/cases/osd.json`` (``dv/model/cases_osd.py``) set
DEC_OSD.ENABLE, read DEC_OSD back after writing it, and read STAT_OSD_RUN
and STAT_OSD_SAT with the other statistics at every job end. Every case
runs in both orders, its layered variant listed in
``dv/tests/top_cases.txt``, except osd_large, which runs the flooding order
at the large build.

For every record of a case the generator decodes the window again with
ENABLE clear and checks the post-processor's work apart from the model's
own code. It counts the unsatisfied rows and the marks of every variable
row by row, ranks the marked variables by (class, k_v, sweep index), and
requires the model's local columns to be the first 64 of that ranking. It
checks consistency, pivots, candidates, metrics and the choice against the
GF(2) reference of ``osd_vectors.py``, and the record's OSD code and, for
code 3, its solution against e + d. Records with codes 0, 1, 2 and 4 up to
the first solved window of a job must equal the records with ENABLE clear
but for the OSD field. The condition of each case is listed in the
following table. Its generator fails when the instance does not show it.

==========================  ==========================================================================
Case                        Condition checked on the generated instance
==========================  ==========================================================================
osd_solves                  Windows that fail every leg at CAP[0] = 2 are solved (code 3, CONVERGED,
                            UNSAT 0, SOLUTIONS 0)
osd_chain_marks             The chain c0{v1}, c1{v1,v2}, c2{v2,v3}, c3{v3}, with v1 and v3 in a second
                            row of weight 1, where one iteration leaves {v1, v3} and U = {c1, c2}.
                            Beside it, x sits in 12 rows of U and takes 12 radius-1 marks (and 12
                            radius-2 marks at radius 2). Both radii solve the window with v2 and x
                            flipped and x a local column, and marks that keep only their parity, as
                            a one-bit mark written through an adder would, change the records
osd_cheap_radius2           93 radius-2 variables of flip cost 0 against two radius-1 variables of
                            cost 15. The window is solved, and a ranking without the class changes
                            the records
osd_uncovered_row           66 radius-1 variables, 64 of cost 0 on two rows of U, so the third row of
                            U has no local column. The window is inconsistent (code 2), and leaving out
                            the all-zero row changes the records
osd_weight_one_leg          One leg. Solved windows follow a failed window whose candidate and
                            reported solution both differ from e + d in bits and in weight
osd_weight_two_legs         Two legs. In a solved window the best is leg 0, and leg 1's candidate
                            differs from e + d in bits, weight and unsatisfied count
osd_equal_keys              16 legs of CAP 1 and strength 127 saturate 93 radius-2 posteriors at
                            2,047, so the ranks 64 and 65 share class and cost. Ties broken by
                            physical ID instead of sweep index change the records
osd_radius_one_two          The same window is inconsistent at radius 1 and solved at radius 2
osd_order_one               A solved window chooses an order-1 candidate of smaller dw than OSD-0
osd_inconsistent            A window with code 2
osd_skipped                 With OSD_MAX_UNSAT 3, a window above it is skipped (code 1) and others
                            run. The job is repeated with MAX_UNSAT 0, which counts as 1, and
                            CS_ORDER 31, which counts as 16
osd_zero_syndrome           A zero syndrome: every record converges in one iteration with code 0,
                            and STAT_OSD_RUN is 0
osd_unsatisfiable           Windows 1 and 2 have syndromes outside the column space of H and are
                            inconsistent, so they report FAILED with the best candidate of the legs
osd_row_weight_1_32         The local system of a post-processed window holds a row of weight 1
                            and a row of weight 32
osd_backpressure_dump       The dump is on, the sink stalls 70 % of cycles and holds the record of
                            the window before a solved one for 1,500 cycles, so that window's APPLY
                            must wait for the dump
osd_swap_running            Three swaps, with the other table reloaded between them, are written
                            while a job of eight windows decodes under 60 % sink stalls, and at least
                            six of its windows are post-processed. Both tables give the job the same
                            records, and a later job's dump shows the second table active
osd_reset_steps             Ten resets of a window solved by the post-processor, each followed by
                            an access in the first cycle, the reset values (DEC_OSD 0x40100100,
                            STAT_OSD_RUN and STAT_OSD_SAT 0) and a reload, then a clean job
osd_bank_conflict           A job whose windows the post-processor solves on a good table ends, on a
                            table with a bank conflict, in one error record with OSD code 0 and the
                            CONFLICT error. The same job then runs on the good table
osd_framing                 The next job's TUSER arrives in round 12 of a job of four windows, while
                            its complete windows decode, and a window among them is solved by the
                            post-processor. Its records come before the framing record, and the
                            next job, also with solved windows, decodes normally
osd_settings_mid_job        DEC_OSD is cleared (and read back) 200 cycles after the last beat of a
                            job whose windows are solved, under 50 % sink stalls. The job keeps its
                            copy, and the same job pushed next runs without the post-processor
osd_large                   Large build: windows of the [[144,12,12]] code that fail at CAP[0] = 2
                            are solved
==========================  ==========================================================================

The cycle in which the legs of a window end is not visible at the ports,
and the model has no cycle timing. osd_reset_steps therefore estimates it
as 40 cycles after the last syndrome beat plus L_IT + 24 cycles for each
iteration and for the evaluation pass, and resets at 20 cycles before
that estimate and at 30, 80, 140, 210, 290, 380, 480, 600 and 750 cycles
after it. The offsets are meant to spread the resets over the steps of the
post-processor, but which step each one meets has not been observed.

On commit d9ba71f, where lbp_top contains the post-processor, the 40
cases of the small build and the four regression seeds of section 3.6
passed, each run with ``bash dv/scripts/run_case.sh NAME small`` on a
testbench built with ``LBP_COVERAGE=0``. Every record matched the
bit-exact model, and the 44 cases were taken out of
``dv/tests/known_failing.txt`` on that commit. osd_large passed the same
way at the large build on commit a8b3a17, whose RTL is that of d9ba71f.

The plane search of the compiler (section 6.1) changed the placement of
three tables, and with it the physical IDs and memory strengths of their
variables. The generators of osd_equal_keys and unsatisfiable then failed
their own checks, because the new tables no longer reached what the cases
are for: ties broken by physical ID gave the same records as ties broken
by sweep index, and no failed window of unsatisfiable had its best leg
before the last. No simulation had run. The compile seed of osd_equal_keys
(now osd_equal_keys_layout) and the job seed of unsatisfiable (now
unsatisfiable_strengths) were changed until both checks held again, and
both cases passed in both orders on commit faa0607 with the new seeds.

Before the wiring, the scripts were run with a generator changed, outside
the project, to expect the records of ENABLE clear and zero in the two
statistics of the post-processor, and to leave out every read of DEC_OSD.
All 40 cases of the small build and osd_large passed that way on commit
dae952c, the small ones in about 50 seconds of simulation in all, without
coverage, so their script flow (holds, swaps, resets, reloads) runs on the
testbench. The post-processor adds at most a few hundred cycles to each
post-processed window of these small tables. Generating the 41 cases and the four regression seeds of the
post-processor took about 360 seconds of CPU time in all, 3 to 16 seconds
each, without the table cache.

4. Model Self-Checks
====================

``PYTHONPATH=. python3 -m dv.model.selftest`` is the job model/selftest of
``make test`` (also run alone by ``make test-model``). It ends with a line of
the form ``N passed, M failed`` and exits non-zero on any failure. It holds
32 checks. The 25 checks of decoding, tables and records are listed in the
following table, and the 7 checks of the post-processor in section 4.1.

===========================================  ============================================================
Check                                        Method
===========================================  ============================================================
crc_against_bitwise_reference                CRC-32 of the image against a bitwise IEEE 802.3 loop
rounding_half_away_from_zero                 rnd(x / 16) and rnd(x / 128) against exact fractions
check_node_against_brute_force               Every R' against the minimum over the other edges, and
                                             against the scanning rule, for weights 1 to 32 with ties
lfsr_and_strength_mapping                    LFSR draws against a scalar reference, G_MAX < G_MIN
settings_registers_and_latching              Register packing, SOL_TARGET and CAP rules
codes_commute_and_count_logicals             The X and Z checks and logicals of the [[72,12,6]] and
                                             [[144,12,12]] codes commute and each encodes 12 qubits,
                                             a hypergraph product has n - rank(H_X) - rank(H_Z)
                                             logical operators, and the observables of a random
                                             sparse code are independent of its checks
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
short_section_end_order                      In 1,200 random address, group and layer patterns of 5 and
                                             6 addresses with random failed rows, the cycle model of the
                                             end-of-iteration decision (section 3.4) never lets the end of
                                             iteration i + 1 leave TF before the end of i reaches the
                                             checker. The patterns must make early starts, ends at TF by
                                             that check, ends leaving TF in its cycle and waits on
                                             failing iterations
batch_equals_single_decodes                  Batched decoding equals decoding one window at a time, in
                                             both orders
zero_syndrome_converges                      One iteration, no flips, LAST on the last record only
single_errors_corrected                      Every single data and measurement error of a BB code
                                             window, in four regions of a 3-window job
image_round_trip                             Rows, fold rows, priors, masks and commit flags after
                                             compile and parse, bank rule, injected conflict
check_field_width_of_each_build              CHECK is read in log2(CHECKS) bits. Bits 9:8 set in every
                                             lane of a small image leave every CHECK as it was, and of
                                             bits 10:9 set in a large image only bit 9 is read
group_first_opens_a_group                    A GROUP_FIRST on the second address of a group starts the
                                             group there, and its rows keep only the later edges
compiled_tables_follow_segment_rules         Group markers, lengths of 1 to 32, ROW_VALID and CHECK
                                             per row, empty lanes, bank rule and LAYER_LAST, read
                                             from the image words, and each rule caught on a broken
                                             image
circulant_window_placed_evenly               Balanced two-block codes of circulants of 64 and 48 in
                                             windows of two rounds, compiled without hints: every row
                                             at ceil(weight / 8) a plane, groups of one segment for
                                             64, and the rows and bank rule after parse
weight_limit_code_fits_the_small_build       A random code of rows of weight 32 and columns of weight
                                             12 with 6,144 edges fits 256 addresses, uses groups of
                                             more than 4 segments and keeps its rows
shared_variable_groups_decode_alike          Groups that share variables and groups chosen by the
                                             compiler hold the same rows and decode 4 jobs alike
loader_errors                                Header fields, LOAD_WORDS, prior -128, CRC and RRESP, and
                                             a shadow left invalid by a failed load over a good one
framing_errors                               Lost TLAST, extra TLAST and early TUSER outcomes
gf2check_passes_model_and_catches_faults     Model records pass, and wrong flips, unsatisfied count,
                                             weight or solution bits fail
float_and_fixed_agree_when_easy              Same decisions on 60 windows at p = q = 0.001, in both
                                             orders
===========================================  ============================================================

4.1 Post-Processor Models
-------------------------

Both models run the post-processor of the Lynton-BPD Interface
Specification, sections 4.7 to 4.10, in ``decode_window`` after the
selection of the last leg, one window at a time. The bit-exact model ranks
the marked variables by the fixed-point posterior of the last leg and
weighs candidates by the loaded priors. The float64 model runs the same
steps, with flip costs taken from its float posterior and dw and weights
from its float LLRs. Its dw is summed exactly (``math.fsum``), because
equal priors are common and rounding in the order of summation would
otherwise decide ties between candidates of equal dw. The model's
elimination reduces each local row by the basis row of its lowest set
column as the rows arrive, and solves the pivots by back substitution.

The reference in ``osd_vectors.py`` is written apart from the model and
uses galois. A column is a pivot when the rank of the columns up to it
exceeds the rank of the columns before it. The system is consistent when
[A | r] has the rank of A. Every candidate is solved from the reduced
echelon form of [A_P | r | A_t ...], and the choice is made by brute force
over the 1 + m candidates. The checks of the post-processor are listed in
the following table. They use fixed named seeds.

===========================================  ============================================================
Check                                        Method
===========================================  ============================================================
osd_settings_and_register_rules              DEC_OSD reset value and fields, CS_ORDER above 16 taken as
                                             16, MAX_UNSAT of 0 taken as 1 and above 64 as 64
sweep_index_inverts_sweep_order              The sweep index of every physical ID of both builds is
                                             64 s + k of its sweep position
local_systems_against_galois                 Pivots and consistency of 36 random local systems against
                                             the echelon form of [A | r], and the pivots of 18 of them
                                             against the rank test as well: consistent,
                                             inconsistent, rank-deficient and all-zero rows with r = 1,
                                             1 to 768 rows, 1 to 64 columns, and the same results after
                                             the rows are shuffled. On consistent systems, every
                                             candidate solves the system and equals the reference, and
                                             dw and the choice match brute force, with equal metrics
                                             reached
osd_vector_file_round_trip                   Vector records read back, and their reference pivots,
                                             consistency and solutions equal the model's
post_processor_against_reference             Failed windows of the [[72,12,6]] code at p = q = 0.03,
                                             both radii, orders 0, 3 and 16, one and two legs and both
                                             models: the code, reported solution, unsatisfied count and
                                             weight against a scalar reference of the marks, ranking
                                             and local rows with the galois reference. Codes 0 to 3
                                             must occur
post_processor_hand_cases                    A row that holds a variable twice (codes 4, and 3 with an
                                             unsatisfied count above 0), a row of U left without a
                                             local column, more than 64 cheap radius-2 variables behind
                                             the radius-1 ones, equal keys ranked by sweep index in
                                             both builds, and float candidates of equal real dw tied
post_processed_records_pass_gf2              Jobs of 3 windows with the post-processor pass
                                             ``gf2check`` against the same jobs run with it disabled,
                                             STAT_OSD_RUN and STAT_OSD_SAT, and a changed solution bit,
                                             code or SOLUTIONS fails
===========================================  ============================================================

``gf2check.check_job`` checks the OSD field of every record. Codes 5 to 7,
a nonzero code on an error record or with satisfying legs, and code 3 with
H e' + s nonzero fail. The last rule holds only for tables in which no row
holds a variable twice, which is true of every table that the compiler
writes. Given the records of the same job with the
post-processor disabled, it also requires, up to the first solved window,
every other record to equal its counterpart except for the OSD field, and
the solved window to keep LEGS, ITERATIONS and SOLUTIONS, to rank strictly
ahead of its counterpart and to differ from it only within the radius of
its unsatisfied checks.

``PYTHONPATH=. python3 -m dv.model.osd_vectors FILE --count N --seed NAME``
writes N random local systems with their reference results to FILE, for
the osd_core unit testbench. The record format is given in the docstring of
``write_vectors``. Vector files are written into the build folder before
each run (section 1.1) and are not committed.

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
both models. The layered order uses one layer for each of the table's 27 row
groups (``layers="groups"``), not the compiler's default, which plans
layers against the throughput target. The float model takes the
unquantized LLRs as priors. The error rates are 0.01, 0.015 and 0.02.

Every job is decoded twice by each model in each order, by BP alone and by
BP with the post-processor at the reset values of DEC_OSD (radius 2,
OSD_CS_ORDER 16 and OSD_MAX_UNSAT 64). The rule is applied to both pairs,
and the target concerns the pair with the post-processor. The command also
prints the number of windows of every OSD code for each order and model.

``make accuracy`` runs 20,000 jobs at each rate, with the same instances for
every order and model. ``python3 -m dv.model.accuracy --small`` runs 300
jobs at each rate as a quick check. Neither CI nor any make target runs
it, and its verdict is not the target's measurement. The counts do not
depend on the number of worker processes.

The counts of one run of the ``make accuracy`` command with
``--workers 2`` added, on commit 1d3a1eb, are given in the following
table. The models and ``accuracy.py`` are the same in every later commit
that this plan names. Every rate meets the target in both orders, for BP
alone and for BP with the post-processor. The run took 43 minutes on a
shared machine. The BP counts equal those of the earlier run made before
the post-processor was added to the models.

=========  =========  ========  ========  =============  =============  ========
Order      Decoder    p = q     Jobs      Fixed failed   Float failed   Limit
=========  =========  ========  ========  =============  =============  ========
Flooding   BP         0.010     20,000    456            451            521.65
Flooding   BP         0.015     20,000    1,499          1,499          1,726.85
Flooding   BP         0.020     20,000    3,557          3,527          4,059.05
Flooding   BP+OSD     0.010     20,000    324            333            385.95
Flooding   BP+OSD     0.015     20,000    1,114          1,134          1,307.10
Flooding   BP+OSD     0.020     20,000    2,629          2,614          3,009.10
Layered    BP         0.010     20,000    268            264            306.60
Layered    BP         0.015     20,000    1,004          1,003          1,156.45
Layered    BP         0.020     20,000    2,648          2,625          3,021.75
Layered    BP+OSD     0.010     20,000    244            240            279.00
Layered    BP+OSD     0.015     20,000    900            907            1,046.05
Layered    BP+OSD     0.020     20,000    2,283          2,291          2,637.65
=========  =========  ========  ========  =============  =============  ========

The windows of each OSD code in the same run are given in the following
table, for the fixed-point model (the float64 model differs by less than
10 %). No window was skipped or gave code 4.

=========  =========  ========  ===================  ===========  ======
Order      p = q      Windows   Not run (code 0)     Code 2       Code 3
=========  =========  ========  ===================  ===========  ======
Flooding   0.010      60,000    57,896               16           2,088
Flooding   0.015      60,000    54,800               120          5,080
Flooding   0.020      60,000    49,983               572          9,445
Layered    0.010      60,000    58,308               3            1,689
Layered    0.015      60,000    55,965               69           3,966
Layered    0.020      60,000    52,313               398          7,289
=========  =========  ========  ===================  ===========  ======

The post-processor removes about 10 % to 30 % of the logical failures of
BP alone in these runs, and the layered order fails about 10 % to 45 %
less often than the flooding order, with and without it, in both models.

5.1 Accuracy Instances in RTL
-----------------------------

``make accuracy-rtl`` runs the first two chunks of 250 jobs of every error
rate of the accuracy run through the RTL, drawn exactly as
``dv/model/accuracy.py`` draws them (same code, table, priors, seeds and
settings), and compares every record with the bit-exact model.
``ACCURACY_ORDERS`` names the orders (both by default) and ``ACCURACY_JOBS``
the jobs a rate (500 by default). Each chunk is one case of
``dv/scripts/run_regress.sh`` on the small build.

Each order was run once, with ``make accuracy-rtl ACCURACY_ORDERS=flooding``
and ``make accuracy-rtl ACCURACY_ORDERS=layered``. The results are listed in
the following table. Every record of the 4,500 windows of each order matched
the model, so the RTL's logical failures equal the model's. The command
does not run the float64 model, so the table has no float64 count.

=========  =========  ====  ================  =============
Order      p = q      Jobs  Records matched   Fixed failed
=========  =========  ====  ================  =============
Flooding   0.010      500   1,500 of 1,500    9
Flooding   0.015      500   1,500 of 1,500    42
Flooding   0.020      500   1,500 of 1,500    102
Layered    0.010      500   1,500 of 1,500    7
Layered    0.015      500   1,500 of 1,500    30
Layered    0.020      500   1,500 of 1,500    76
=========  =========  ====  ================  =============

The flooding run took 2 minutes 45 seconds and the layered run 1 minute
26 seconds.

Each order also runs its chunks with the post-processor at the settings of
the accuracy run (cases ``accuracy_<order>_osd_p<rate>_chunk<n>``), with
DEC_OSD written and the two statistics of the post-processor read after
every group of jobs. The generator of such a chunk fails when no window of
it is solved by the post-processor. Their generation was checked on one
chunk (layered, p = 0.02, 250 jobs, 96 windows solved, 8 inconsistent, 32
failed jobs, which equals the model count of the accuracy run). They have
not yet run on the RTL that contains the post-processor, and
``make accuracy-rtl`` has not been run since it was wired in.
``ACCURACY_OSD=0`` leaves them out, and ``REGRESS_OSD_SEEDS=0`` leaves the
seeds of section 3.6 with the post-processor out of ``make regress-long``.

6. Compiled Lengths
===================

6.1 Method
----------

Slot i of a segment is wired to plane i, so a row needs as many segments as
its most crowded plane. The compiler first gives every column a plane by a
greedy pass and moves columns out of the most crowded plane of each row.
It then refines the planes by exchanges. A column in the most crowded
plane of a row above ceil(weight / 8) is swapped with the best of about a
hundred columns drawn from a plane that the row has room in, every
candidate scored at once, so the plane loads stay as they are.

A tabu search (``spread_planes``) then works on the targets alone. A plane
of a row costs 2e - 1 for e variables above the row's target.
Where the planes have room, each step makes the best move of any column
that sits in a crowded plane of one of its rows, and no row may take more
than one variable above its target in a plane. Where the window fills
every plane, each step is a swap. A crowded column of one row, drawn at
random, moves into a plane that the row has room in, and the column of
that plane that costs least moves back. A row may then take two variables
above its target, because swaps limited to one get stuck. A moved column
may not return to the plane it left for a number of steps that grows with
the count of crowded columns (or rows, for swaps). A row that enters more
crowded than these limits may stay as crowded, but no more. The search stops when every row
meets its target, after max(20,000, edges) steps, or after a quarter of
that without a better placement. Its best placement is kept only when it
leaves fewer rows above their targets and no row more crowded than on
entry. The search draws from a fixed seed, so a code compiles to the same
table every time. The bank search below never moves a column into a plane
where one of its rows would pass both its target and its count after
placement. The rows that stay above their target are counted in
section 6.4, and the Lynton-BPD Microarchitecture, section 7.4, counts the
codes for which no even placement is expected.

A large table without plane hints whose placement leaves rows above their
targets gets a second attempt. Its second
refinement asks the target only of the rows that meet it and of the
5 x LANES rows closest to it, and lets every other row with a target below
4 take one more variable a plane at eight times the cost. A group shortens
only when all of its rows meet their target, so this trades many rows
just above it for whole groups. The attempts are ranked first by whether
their iteration meets the 128-cycle target in the cycle model of
section 6.3, then by their rows above their targets, then by their period,
and the first is kept.

A window whose rounds repeat one check matrix built of circulant blocks is
placed from its blocks instead, without hints. The compiler takes the
largest block size b, a multiple of 8, at which every block of that matrix
is circulant. Column k of column block J then takes plane
(s_J + a x k) mod 8, where the odd multiplier a and the shifts s_J are
chosen so that every row stays within ceil(weight / 8), every choice being
tried for up to four column blocks. The measurement columns of each
detector are placed along the rounds by a dynamic program over the rows
that hold them. The rows of one row block whose indices are equal modulo 8
then have the same plane counts, and the groups take them LANES at a time.
When b is a multiple of 8 x LANES, column k also takes bank
(k / 8) mod LANES, and each group holds rows of one round. Such a group
meets every term of its rows in one plane and in LANES different banks, so
it packs in ceil(weight / 8) segments. Otherwise the search described below
places the banks. The placement is taken only when it leaves no iteration
row above its target, and every other window goes to the search above.
Looking for the blocks takes at most 0.5 s for a large window.

Rows of equal segment count are put in one group, and a group prefers rows
that share no variable with it. In a window of several rounds the groups
keep to one round when that needs no extra group, so that a group shares
variables only with groups of its own round and of the rounds next to it.

A group of S segments can be packed exactly when no row holds more than S
variables of one plane and no bank of a plane carries more than S of the
group's edges, a shared variable counting once for every row that holds it.
The addresses then come from an edge colouring of lanes against banks in
each plane, so a variable shared by two rows of a group is placed at two
different addresses. A search over the plane and bank of every column and
over the rows of every group brings the loads within these limits. A group
that the search cannot fit is lengthened by one segment. For tables of more
than 64 addresses a second pass then tries to shorten one group at a time,
the least loaded first, and keeps a shorter group only when the search fits
every group again.

A code generator that knows the structure of its code can fix the plane and
bank of every column and the rows of every group (the compile options
``plane_hint``, ``bank_hint`` and ``group_rows``). The compiler then only
orders the groups and cuts the layers. The balanced two-block and
hypergraph-product codes of section 7 are compiled this way.

Every edge takes one of the 8 x LANES slots of an address, so the iteration
section needs at least edges / (8 x LANES) addresses, which is the bound
given below. A variable held by k rows also needs k addresses.

6.2 Layers and Group Order
--------------------------

In the layered order a read waits while a write of the same variable by an
earlier layer is pending, and the last layer of an iteration is followed by
the first layer of the next. The ``layers`` option of ``compile_window``
sets the layer boundaries. The values are listed in the following table.
LAYER_LAST is set on the last address of the iteration section in every
case.

==============  ==================================================================
Value           Layers
==============  ==================================================================
None            The default policy below
"groups"        One layer for every row group
"single"        One layer for the whole iteration
List of sizes   The number of row groups of each layer, in table order
==============  ==================================================================

The default policy orders the groups and cuts the layers in one greedy
pass. A group starts a new layer when every group of an earlier layer that
shares a variable with it was issued at least its own length plus 6
addresses before, the wrap to the next iteration included. Otherwise it
joins the current layer if its reads do not wait there either, and failing
both it goes where the shortfall is least. Twelve passes, each from another
first group and each also tried with every layer's shortest group last and
with every layer sorted longest first, are run through the cycle model of
section 6.3, with every group reading all its variables at each of its
addresses. The plans whose iteration meets the 128-cycle target come
first, then the one with the most layers, then the one with the fewest
holds. The best order is also cut evenly into more layers where the
target allows, so a table whose holds fit the target is cut into as many
layers as it can take.

Where the table holds, the compiler first shortens the iteration wrap by
repacking the last and the first group of the iteration (``shorten_wrap``).
A group of n segments writes a variable n + 6 cycles after it reads it, and
without holds the segments of the groups fill OUT one a cycle, so a
variable read in segment j of the last group and in segment i of the first
makes the first group wait 7 + j - i cycles. The segment in which a
variable is read is its colour in the edge colouring of its plane, so the
compiler colours both groups again with the shared variables early in the
last group and late in the first. Each colour is a perfect matching of
lanes to banks of least cost, taken in turn after the lane-bank graph is
padded to a regular one, so the bank rule is kept. The compiler keeps the
smallest bound on j - i that every plane meets. A one-layer table also
tries the three pairs of groups that share the fewest variables as the last
and first groups. The new order and slots are kept only when the cycle
model shows a faster iteration.

Where a layer boundary still holds, the compiler reorders the slots of each
plane across the addresses of the groups next to it. Slots whose variables
the next layer reads go early, and slots whose variables the previous layer
wrote go late. A plane's slots move between addresses as a whole, so the
bank rule is kept. The new order is kept only when the cycle model shows
fewer holds.

A code whose groups all share variables, such as a random code at the
weight limits, gets one layer and holds only at the wrap. A window of
several rounds gets layers of groups from rounds that share no variable,
and a boundary costs nothing when the groups on both sides are far enough
apart.

6.3 Hold Model
--------------

The compiler's cycle model (``simulate_layered`` in ``compiler.py``) issues
the iteration section again and again and applies the issue and hold rules
of the Lynton-BPD Microarchitecture, section 5:

* a segment reaches HZ three cycles after TF, and a hold at HZ freezes TF
  to HZ;
* a segment passes HZ unless a variable that it reads for the first time in
  its layer (every variable, for the first segment of a layer) was read
  earlier and that write has not landed before the cycle;
* segment k of a group whose last segment passed HZ in cycle t leaves OUT
  at t + 5 + k, or one cycle after the segment before it left if that is
  later, and is written at WB two cycles after OUT;
* TF issues nothing while 64 segments are between TF and WB.

The period of an iteration runs from the HZ read of address 0 to that of
the next iteration, and its holds are the hold cycles in between.
``Compiled.expected_holds(n)`` returns the periods and the holds of a run
of n iterations, and ``Compiled.timing`` those of a run of three.

Because write-back drains in read order at one segment a cycle, a group's
writes are late by as many cycles as an earlier group is longer than it,
less the hold cycles since that group's last read, taking the earlier
group that gives the most. The hold at the wrap of a one-layer iteration
is therefore up to 6 cycles plus the longest group, less what the
repacking of section 6.2 saves.

6.4 Results
-----------

The figures of this section were printed by ``make lengths``, which runs
the following commands. On a machine shared with about 20 other jobs on 8
cores, the run took 16 minutes for the small build and 61 minutes for the
large build, of which 5 and 18 minutes were CPU time. A later run on
commit ed17a6c, under a load of about 14 jobs, took about 11 and 12
minutes and printed every figure as listed. Each command exits non-zero
when a table breaks the specification's limit of 256 iteration addresses
or 512 addresses in total. The period column is the steady iteration
period of the compiler's cycle model in layered order, a model figure.

.. code-block:: sh

   PYTHONPATH=. python3 -m dv.model.compiler --build small
   PYTHONPATH=. python3 -m dv.model.compiler --build large

The random codes at the weight limits fill the build's edges in a window of
one round. The ``sparse`` codes have rows of weight 32 and columns of
weight 12, and the ``limits`` codes spread the row weights from 16 to 32 and
the column weights from 3 to 12. Their lengths are listed in the following
table. The Lengthened column counts the groups that the search lengthened.

=====  ===================================  ======  ======  ====  =====  ==========  ======  ======
Build  Code and seed                        Edges   Groups  L_IT  Bound  Lengthened  Layers  Period
=====  ===================================  ======  ======  ====  =====  ==========  ======  ======
Small  sparse_192x512_w32/weight_limit_0    6,144   24      121   96     1           1       127
Small  sparse_192x512_w32/weight_limit_1    6,144   24      122   96     1           1       129
Small  sparse_192x512_w32/weight_limit_2    6,144   24      122   96     2           1       129
Large  sparse_768x2048_w32/weight_limit_0   24,576  24      120   96     0           1       127
Large  sparse_768x2048_w32/weight_limit_1   24,576  24      120   96     0           1       127
Large  sparse_768x2048_w32/weight_limit_2   24,576  24      120   96     0           1       127
Large  limits_1024x4096/limits_0            24,576  32      115   96     1           1       122
Large  limits_1024x4096/limits_1            24,576  32      113   96     0           1       120
Large  limits_1024x4096/limits_2            24,576  32      113   96     1           1       120
=====  ===================================  ======  ======  ====  =====  ==========  ======  ======

Every table fits the limit of 256 iteration addresses. Rows of weight 32
are the hardest to place, because a row fits 4 segments only when each of
its planes holds exactly 4 of its variables, which few random rows allow.
In the ``sparse`` codes nearly every row keeps 5 variables in one plane
(750 to 760 of 768 in the large build), so every large group is 5 segments
long and L_IT is 120. With the repacking at the wrap (section 6.2) the
wrap holds 7 cycles, so the model's period is 127 cycles, one below the
target of 128. The ``limits`` codes keep 98 to 117 of their 1,024 rows
above ceil(weight / 8), and their periods are 120 to 122 cycles.
The small build has no period target, and its ``sparse`` tables take 127
to 129 cycles.

The large ``sparse`` codes have no group of 4 segments because of the
plane rule. A random placement gives a row of weight 32 exactly 4
variables in every plane with a probability of about 2^-15, against about
2^-4.2 for at most 5 in every plane. Over 2,048 columns every variable
sits in 12 rows, so moving it to another plane changes the counts of 11
other rows, most of them already at 5 in some plane, and the refinement
balances only 8 to 18 rows exactly, never the 32 rows of a group. The period
therefore rests on the wrap, where the first group waits 7 + j - i cycles
for a variable read in segment j of the last group and segment i of the
first. With groups of 5 segments, the repacking reaches j <= i for every
shared variable but not j < i, so the wrap holds 7 cycles and 24 groups of
5 take 120 + 7 = 127 cycles. The same rows over 4,096 columns (the w32 code
of section 7) put every variable in 6 rows. There 7 of the 24 groups are 4
segments long, L_IT is 113, and the period is 119 cycles.

The tables that the top-level cases load are listed in the following table,
one row for each distinct table, named by the first case that loads it. All
fit.

======================================  =====  ======  ====  =====  ====  ======  ======
Table                                   Rows   Edges   L_IT  Bound  L_CM  Layers  Period
======================================  =====  ======  ====  =====  ====  ======  ======
backpressure                            216    1,692   38    27     5     11      119
bank_conflict_abort                     216    1,692   38    27     5     11      116
cap_one_capture                         216    1,692   38    27     5     11      116
cap_satisfying                          216    1,692   38    27     5     11      115
dense_observables                       216    1,692   37    27     5     11      118
equal_minima                            216    1,692   39    27     5     11      119
queue_full_race                         108    828     18    13     5     14      118
ring_full_before_push                   216    1,692   37    27     5     11      118
stat_read_at_job_end                    108    828     17    13     5     14      115
ctrl_requests_meet                      144    1,116   25    18     5     13      119
conflict_commit_section                 216    1,692   39    27     5     11      120
w1c_meets_load_done                     72     540     12    9      5     9       77
w1c_meets_crc_error                     72     540     12    9      5     9       77
reset_in_load_burst                     216    1,692   39    27     5     11      117
reset_in_decode                         216    1,692   38    27     5     11      115
reset_in_result_stall                   216    1,692   39    27     5     11      118
reset_in_syndrome_beats                 216    1,692   38    27     5     11      118
swap_at_window_boundary                 216    1,692   37    27     5     11      118
framing_one_beat_first_lost_tlast       144    1,116   25    18     5     13      120
failed_load_then_smaller                108    828     18    13     5     14      111
flooding_sequence                       216    1,692   38    27     5     11      119
fold_job                                144    1,116   25    18     5     14      122
framing_lost_tlast                      256    1,920   43    30     16    11      118
layered_boundary_read                   144    1,116   40    18     5     20      142
layered_boundary_wrap                   144    1,116   40    18     5     10      103
layered_flip_after_satisfying           216    1,692   38    27     5     11      115
layered_one_group                       216    1,692   38    27     5     11      115
layered_shared_rows                     144    1,116   36    18     5     9       92
layered_short_section                   12     76      5     2      0     2       11
layered_short_linked                    12     76      5     2      0     2       22
layered_short_split                     28     80      5     2      0     4       27
layered_short_boundary                  16     63      6     1      0     1       10
layered_single_layer                    216    1,692   37    27     5     1       44
loader_errors                           216    1,692   39    27     5     11      121
swap_last_window                        108    828     18    13     5     14      110
loads_while_decoding                    108    828     18    13     5     14      113
mixed_segments                          48     835     15    14     0     1       24
multi_leg_strengths                     216    1,692   39    27     5     11      118
phenom_random_a                         216    1,692   38    27     5     11      119
phenom_random_b                         216    1,692   38    27     5     11      119
phenom_random_hgp                       120    816     15    13     3     15      106
phenom_random_sparse                    256    1,984   44    31     8     10      118
prior_zero_saturated                    36     216     6     4      0     5       42
reset_mid_traffic                       216    1,692   39    27     5     11      121
reset_mid_traffic, spare                216    1,692   37    27     5     11      119
row_weight_1_32                         22     160     6     3      0     3       30
row_weight_single_group                 8      39      4     1      0     1       11
posterior_saturation                    17     63      12    1      0     3       42
shared_variable_group                   144    1,116   36    18     5     2       36
single_error_commit                     216    1,692   38    27     5     11      118
ring_wait_latency                       108    828     20    13     5     14      120
swap_in_flight                          216    1,692   37    27     5     11      118
swap_in_flight, second                  216    1,692   37    27     5     11      118
unsatisfiable                           36     216     6     4      0     5       42
weight_limit_rows                       192    6,144   121   96     0     1       128
zero_syndrome                           216    1,692   37    27     5     11      115
failed_load_then_smaller_large (large)  108    828     6     4      2     4       36
large_phenom_random (large)             1,024  24,576  115   96     8     1       122
large_phenom_qc (large)                 1,024  24,320  96    95     8     32      96
large_smoke (large)                     1,024  24,576  118   96     0     1       124
======================================  =====  ======  ====  =====  ====  ======  ======

The windows of the [[72,12,6]] code have rows of weight 7 and 8, which would
take one segment each. From 25 to 39 of their 216 rows keep two variables
in one plane, and several groups are lengthened for the bank rule, so these
tables take 37 to 39 addresses. Their iteration is far below the target,
so the default policy of section 6.2 cuts them into 11 layers, and the
holds at the boundaries bring their periods to 115 to 121 cycles. The
other small windows of several rounds are cut alike into 9 to 15 layers.
layered_single_layer keeps one layer by its options and takes 44 cycles,
and layered_boundary_read and layered_boundary_wrap are cut by their own
options (section 3.4). shared_variable_group needs 2 segments in every
group, because each group holds variables shared by two of its rows, and
its fixed groups are cut into two layers without a hold.
posterior_saturation needs 12 addresses for one variable held by 12 rows.

The two tables above were printed before the tabu search of section 6.1
was added. On commit 7683d05, the small half of ``make lengths``
(``python3 -m dv.model.compiler --build small``) printed the 57 small
tables again, and ``make perf-model`` and the compiles of the large cases
gave the large figures. The large half of ``make lengths`` was not run
again. The small tables hold 791 rows above their targets, against 1,357
before, and 10 of them have none, against 6 (framing_lost_tlast,
prior_zero_saturated and the two w1c tables are new). Their L_IT rose in
11 tables and fell in 17 by 1 to 3 addresses. The large figures are listed
in the following table.

=======================  ==============  ==============  ===========  ===========
Table                    Rows above      L_IT            Period       Compile (s)
                         before, after   before, after   before,      before,
                                                         after        after
=======================  ==============  ==============  ===========  ===========
``make perf`` random     80, 68          113, 113        120, 120     150, 409
``make perf`` w32        535, 535        113, 113        119, 119     127, 223
``make perf`` w32c12     754, 754        120, 120        127, 127     134, 141
large_phenom_random      168, 129        115, 115        122, 123     228, 232
large_smoke              698, 698        118, 118        124, 124     259, 233
=======================  ==============  ==============  ===========  ===========

The figures before were taken on commit 1d3a1eb, and those of the two
cases on both commits, by compiling each table as its case or
``make perf`` does, outside the make targets. The compile times were
taken on a machine loaded about three times over and vary with the load. The small tables took 537 s together against
168 s before.

The large-build windows are compiled without hints. In large_phenom_random,
grouping the rows by round would share about 30 % of their edges inside
groups, so its groups mix rounds and form one layer. The rows of
large_smoke all have weight 24 and need exactly 3 variables in every plane
to fit 3 segments. Of its 1,024 rows, 698 keep 4 in some plane, so most of
its groups are 4 segments long, and with the repacked wrap the model's
period is 124 cycles. This is the regular (6,24) code of review finding
1.7.

A placement that gives every row of large_smoke 3 variables in each plane
is unlikely to exist. Its 4,096 columns have at most 8^4,096 (about
10^3,699) placements, and a random placement puts exactly 3 of a row's 24
variables in every plane with a probability of about 7.8 x 10^-5. If the
1,024 rows were independent, the expected number of placements that meet
every row would be about 10^-506. The same count gives about 10^-1,622 for
the w32c12 code of section 7, but about 10^227 for the w32 code and
10^1,182 for the random code. Placements that meet every row may therefore
exist for those two codes, and the search does not reach them.

large_phenom_qc holds the balanced two-block code of section 7.2. Its
blocks are circulants of 256, so it is placed from its blocks
(section 6.1). Every row has 3 variables in each plane, the 32 groups are
3 segments long and cut into 32 layers without a hold, and the model's
period is 96 cycles, the same as that of the qc code of section 7, which
is compiled with its layout.

7. Performance
==============

7.1 Targets and Definitions
---------------------------

The throughput and latency targets of the requirements are measured on the
large build at its maximum size. They are listed in the following table.

==========  =========================================================  =============
Figure      Target                                                     Make target
==========  =========================================================  =============
Iteration   At most 128 cycles for one layered iteration               ``make perf``
Latency     At most 2,400 cycles for a window of one 16-iteration leg  ``make perf``
OSD cycles  At most 2,048 cycles added by the post-processor           ``make perf``
            (section 7.6)
==========  =========================================================  =============

The iteration period is counted by ``lbp_perf_monitor``, a testbench
module that is bound into ``lbp_sched`` in both testbench builds. An
iteration starts in the cycle in which address 0 of the iteration section
is read at HZ: ``sch_valid_hz`` high, ``sch_stall`` low, the mode field of
``sch_ctl_hz`` ITER and the HZ address zero. The scheduler has no HZ
address, so the monitor keeps its own copy of ``sch_addr_pc``, loaded in
every cycle with ``sch_stall`` low. The period runs to the same event of the
next iteration of the same leg, where the leg starts with the FIRST_IT
control bit. A leg of n iterations therefore has n - 1 periods. The mean
and the worst are taken over the periods of the first window's leg, and
the worst must meet the target. The monitor also counts the cycles with
``sch_stall`` high in each period (holds) and reports the order from the
FLOODING control bit.

The window latency is counted by the scoreboard from the acceptance of the
window's last syndrome beat to the acceptance of the last beat of its
record, the same definition as STAT_LATENCY in the Lynton-BPD Interface
Specification, section 9. The sink is always ready, the dump is off,
LEGS = 1 and CAP[0] = 16, and the syndrome is drawn (from a named seed)
until the model shows that the first window runs its leg to the cap
without converging. The job has two windows and every beat is queued at
once. The first window is measured, so the decoder is idle when its last
beat arrives and its record follows every step of the path: window
assembly, the init sweep, 16 iterations, the update sweep, the capture,
the evaluation pass, the leg-end sweep and selection, the commit pass over
the commit section and the observable sweep, and the record beats.

7.2 Codes and Runs
------------------

Six codes fill the edges of the large build. They are listed in the
following table.

==========  ==========================================================  ======  =======  ======
Code        Window                                                      Checks  Columns  Edges
==========  ==========================================================  ======  =======  ======
random      Random checks (``limits_1024x4096``), row weights 16 to     1,024   4,096    24,576
            32, column weights 3 to 12, one round without measurement
            errors, p = 0.09
qc          Balanced two-block quasi-cyclic code (``qcb_256_w22``),     1,024   3,072    24,320
            circulants of 256 with 12 and 10 terms, k = 2, window of
            W = 4 and C = 2 rounds with measurement errors,
            p = q = 0.06
w32         Random checks (``sparse_768x4096_w32``), every row of       768     4,096    24,576
            weight 32, every column of weight 6, one round without
            measurement errors, p = 0.09
hgp         Balanced hypergraph product (``hgpb_768``) of a 16 x 16     1,024   4,096    24,320
            and a 16 x 32 code, 256 checks of weight 22 and 768
            columns a round, k = 90, window of W = 4 and C = 2 rounds
            with measurement errors, p = q = 0.06
w32c12      Random checks (``sparse_768x2048_w32``), every row of       768     2,048    24,576
            weight 32, every column of weight 12, one round without
            measurement errors, p = 0.09
qcnohint    The table of the top-level case large_phenom_qc, which      1,024   3,072    24,320
            holds the balanced two-block code (``qcb_256_w22``) with
            the case's code and table seeds, compiled without hints,
            window of W = 4 and C = 2 rounds, p = q = 0.06
==========  ==========================================================  ======  =======  ======

A window of a two-block code has two data columns and one measurement
column for every check of a round, so the check limit is reached at 3,072
columns. The terms of the qc code are drawn so that every row has three
variables in each plane (``two_block_balanced`` in ``codes.py``), and its
table is compiled with the plane, bank and group layout of its circulants.
A group then holds the rows of one round with one residue modulo 8, and
every bank of a plane carries three of its edges.

The hgp code is the hypergraph product of h1 (16 x 16) and h2 (16 x 32),
both drawn so that the planes come out even (``hypergraph_product_balanced``
in ``codes.py``). h1 holds two 8 x 8 blocks of row and column weight 6,
one on its even rows and columns and one on its odd. Every row of h2 takes
two columns of each block of four, and rows 2i and 2i + 1 split each block
between them. A first-block column is placed by its column of h2, a
second-block column by its row of h1, and the measurement column of a
check goes to one of the two planes that its column of h1 leaves free, so
every check has three variables in each plane. A group holds, in one
round, the 32 checks whose column of h1 lies in {2j, 2j + 1} and whose row
of h2 lies in {2i, 2i + 1}, with i = j + s modulo 8 for the group's shift
s. Its rows share no variable, and every bank of a plane carries three of
its edges. The random, w32 and w32c12 codes are compiled without hints,
with the plane refinement budget raised to 8 steps an edge. The w32c12
code is the large ``sparse`` code of section 6.4 with its own seeds. The
qcnohint code is compiled as a host would compile a code at run time,
with no hint and the default budget, so it gets the table that
large_phenom_qc loads, and the compiler places it from its circulant
blocks (section 6.1).

Every code is run in the layered order (DEC_MODE.ORDER = 0) and in the
flooding order (ORDER = 1) by the full form. The short form runs the
random and qc codes in both orders, and the w32, hgp, w32c12 and qcnohint
codes in the layered order only. A layered run passes when its records match
the model, the monitor reports the layered order, STAT_HOLDS equals the
holds that the compiler's cycle model gives for the job, the worst period
is within its target and the latency within its bound. A flooding run has
no target but must complete with its records matched and both figures
present. A run that fails, a missing figure or an unparsed log fails the
command.

Both forms check STAT_HOLDS in the same way. After the job, the case
reads it and compares it exactly with the sum, over the job's windows, of
the holds of a run of the window's iterations in the cycle model of
section 6.3, so the short form compares the holds of its legs of two
iterations. The check was seen to fail: with its expected value lowered
by one, the layered short case of the random code stops with a read
mismatch of STAT_HOLDS.

The commands are listed in the following table. ``make test`` runs the
short form as one job a code (top/perf_short_random, top/perf_short_qc,
top/perf_short_w32 and top/perf_short_hgp), placed by the longest-first
job order of section 11 like every other job, and the other commands run
outside it. The w32c12 and qcnohint codes run in ``make perf``,
``make perf-short`` and ``make perf-model`` but not in ``make test``.
``PERF_CODES`` picks the codes of each (for example ``PERF_CODES=w32,hgp``).
The times of the random and qc codes were taken on a shared machine, those
of the w32 and hgp codes on the same machine under a load of about 25 jobs
on 8 cores, those of the w32c12 code under a load of about 20 jobs, and
those of the qcnohint code under a load of about 14 jobs, without the
build of the large testbench.

=====================  ====================================================  ===============  ===============  ======  ========
Command                Runs                                                  random and qc    w32 and hgp      w32c12  qcnohint
=====================  ====================================================  ===============  ===============  ======  ========
``make perf``          Full form: CAP[0] = 16, all six codes, both orders    5 to 8 min       28 and 14 min    17 min  3 min
``make perf-short``    Short form: CAP[0] = 2, random and qc in both          5 to 7 min       24 and 5 min    12 min  2 min
                       orders, w32, hgp, w32c12 and qcnohint in the
                       layered order
``make perf-model``    The compiler's figures and the hold model check only  2 to 4 min       21 and 3 min     4 min   1 min
=====================  ====================================================  ===============  ===============  ======  ========

Most of a run is the table compile, the load and the model, so the short
form saves only the simulated iterations. It runs in ``make test`` because
the full form adds about eight minutes of large-build simulation to one
CI job for the random and qc codes alone. The w32 table takes the longest
compile (about 21 minutes under the load above), and its flooding run and
those of the hgp and w32c12 codes are left to the full form because they
have no target. The short form checks one period against 128 cycles
and the latency against 608 cycles. Of the full budget, 2,400 - 16 x 128 = 352
cycles are left for the steps outside the iterations, and the short bound
keeps them and allows 128 cycles for each of its two iterations
(352 + 2 x 128). The report is written to ``build/perf/<form>/report.txt``.

Before any run, the command checks the cycle model against timings worked
by hand from the Lynton-BPD Microarchitecture, section 5.7: a dependent
read of segment k of a 3-segment group by the next layer, and the same read
within one layer, each followed by the wrap (``hold_model_problems`` in
``perf.py``). A mismatch fails the command.

7.3 Results
-----------

The figures of the full form of ``make perf`` are listed in the following
table. The random and w32 rows come from one run with
``PERF_CODES=random,w32`` and the w32c12 rows from a run with
``PERF_CODES=w32c12``, both with the repacked wrap of section 6.2. The qc
and hgp rows come from earlier runs on the same RTL. Their tables have no
hold, so the repacking leaves them as they were. The qcnohint rows come
from a run with ``PERF_CODES=qcnohint`` on commit ed17a6c, whose RTL is the
same. RTL figures come from simulation of the large build, and the model
figures from the compiler's cycle model of section 6.3 (also printed by
``make perf-model``). Every layered row meets both targets, and STAT_HOLDS
matched the model's holds in every layered run.

========  ========  ======  ====  ======  ======  ======  =====  =======
Code      Order     Source  L_IT  Layers  Mean    Worst   Holds  Latency
========  ========  ======  ====  ======  ======  ======  =====  =======
random    layered   RTL     113   1       120     120     7      2,209
qc        layered   RTL     96    32      96      96      0      1,814
w32       layered   RTL     113   1       119     119     6      2,198
hgp       layered   RTL     96    32      96      96      0      1,814
w32c12    layered   RTL     120   1       127     127     7      2,333
qcnohint  layered   RTL     96    32      96      96      0      1,814
random    layered   model   113   1       120     120     7      2,209
qc        layered   model   96    32      96      96      0      1,814
w32       layered   model   113   1       119     119     6      2,198
hgp       layered   model   96    32      96      96      0      1,814
w32c12    layered   model   120   1       127     127     7      2,333
qcnohint  layered   model   96    32      96      96      0      1,814
random    flooding  RTL     113   1       151     151     0      2,674
qc        flooding  RTL     96    32      132     132     0      2,354
w32       flooding  RTL     113   1       151     151     0      2,678
hgp       flooding  RTL     96    32      132     132     0      2,354
w32c12    flooding  RTL     120   1       158     158     0      2,798
qcnohint  flooding  RTL     96    32      132     132     0      2,354
========  ========  ======  ====  ======  ======  ======  =====  =======

The model's latency is the flooding RTL latency with its 15 periods
replaced by the model's, and it equals the RTL's in every code.

The Mean and Worst columns are iteration periods in cycles, and Holds
counts the hold cycles of one period.

A flooding iteration of these tables takes 36 to 38 cycles more than its
length, for the drain of the pipeline and the update sweep of 16 cycles
that follow every flooding iteration. In the random, w32 and w32c12 tables
every group shares variables with every other group, so the compiler keeps
one layer and the tables hold only at the wrap. Without the repacking of
section 6.2 the wrap would hold about 6 cycles plus the longest group of 5
segments (section 6.3). With it the wrap holds 7 cycles in the random and
w32c12 tables and 6 in the w32 table, where 7 of the 24 groups are 4
segments long. The w32c12 table has 24 groups of 5 segments, so its period
of 127 cycles is one below the target (section 6.4). The qc, hgp and
qcnohint tables are cut into 32 one-group layers whose neighbours do not
wait on each other's writes, and the model shows no hold.

The short form was run once a code, with the command of the ``make test``
job top/perf_short_<code> (``--out build/perf_<code>``) for the random, qc,
w32 and hgp codes and the same command for the w32c12 code, which
``make test`` does not run. It is the command of ``make perf-short`` with
another output folder. The qcnohint code was run with
``PERF_CODES=qcnohint make perf-short`` on commit ed17a6c. Every run passed
with STAT_HOLDS matched. The
layered figures are listed in the following table, one period and the
latency against 608 cycles.

========  ======  =====  =======
Code      Period  Holds  Latency
========  ======  =====  =======
random    120     7      529
qc        96      0      470
w32       119     6      532
hgp       96      0      470
w32c12    127     7      555
qcnohint  96      0      470
========  ======  =====  =======

7.4 Review Findings
-------------------

The findings of the Lynton-BPD Design Review that these runs measure are
listed in the following table.

======  ==================================================  ==========================================
Review  What was measured                                   Status
======  ==================================================  ==========================================
1.7     Holds of random codes at the weight limits whose    RTL, with the repacked wrap: the random
        groups all share variables, against the 128-cycle   code holds 7 cycles a period and takes
        iteration                                           120, the w32 code holds 6 and takes 119,
                                                            and the w32c12 code, every row of weight
                                                            32 and every column of weight 12, holds 7
                                                            and takes 127, one below the target.
                                                            Model: large_smoke takes 124. The table of
                                                            large_phenom_qc, compiled without hints,
                                                            is placed from its circulant blocks and
                                                            takes 96 in RTL (qcnohint)
2.1     An iteration of 32 groups of 3 segments with        RTL: the qc, hgp and qcnohint tables have
        dependent neighbours, cut into layers               32 layers, no hold and 96 cycles a period
1.10    Window latency with every step of the path          RTL, layered order: 2,209, 1,814,
        counted, the evaluation pass included               2,198, 1,814, 2,333 and 1,814 cycles
                                                            against 2,400
======  ==================================================  ==========================================

7.5 Large-Build Cases
---------------------

Two top-level cases of ``make test`` decode random phenomenological
windows on the large build at its maximum size against the model, in
both orders (the layered variants are the ``name:layered`` lines of
``dv/tests/top_cases.txt``). They are listed in the following table.

===================  =============================================================
Case                 Window
===================  =============================================================
large_phenom_random  Random checks ``limits_256x768`` (row weights 14 to 30,
                     column weights 3 to 12) in a window of W = 4 and C = 2
                     rounds, 1,024 checks, 4,096 columns and 24,576 edges
large_phenom_qc      The balanced two-block code of section 7.2 in the same window
                     shape, 1,024 checks, 3,072 columns and 24,320 edges
===================  =============================================================

Both run one job of three windows at p = q = 0.004 with two legs of at most
8 iterations, memory strengths and the dump. Their tables are compiled
without hints. They share the large testbench build with large_smoke.
Their CPU and wall time in each run of ``make test`` is written to
``build/job_seconds.txt``.

7.6 Post-Processor Added Cycles
-------------------------------

The post-processor may add at most 2,048 cycles to a window at the large
build's maximum size, with a radius of 2 and OSD_CS_ORDER 16 (Lynton-BPD
Interface Specification, section 9). The step that it adds, from the
selection after the last leg to the start of the commit, is not visible at
the ports, so ``make perf`` measures it as the difference of two window
latencies. The same window is sent as a job of one window with ENABLE clear
and then, after that job has ended, as a second job with ENABLE set. Both
records are matched against the model, the sink is always ready and the
dump is off, so the two records differ in the post-processor's cycles only.

The window is one round of the w32c12 table (768 rows of weight 32, 2,048
columns of weight 12, 24,576 edges) with OSD_MAX_UNSAT 64 and one leg of one
iteration. Windows that fail a 16-iteration leg of this code leave about
300 rows unsatisfied in the model, far above OSD_MAX_UNSAT, and are
skipped, so the leg is cut to one iteration. Of 24 draws at p = q = 0.01
the generator takes the window that the post-processor solves with 64
local columns and the most unsatisfied rows. It has 52 rows in U, marks
every one of the 2,048 columns (1,136 at radius 1), and its local system
has 441 rows. The same case then decodes a window that converges in a
16-iteration leg after 8 iterations, once with ENABLE clear and once with
it set, and the two latencies must be equal (Lynton-BPD Interface
Specification, section 9). The run fails when the records do not match,
when a latency is missing, when the difference is 0 or less (the RTL did
not post-process), when it is above 2,048, or when the converging window's
latencies differ. ``make perf`` runs it in both
orders and ``make perf-short`` in the layered order. ``make test`` does not
run it.

Before lbp_top contained the post-processor, one
``make perf-short PERF_CODES=osd`` on commit 48ef65f failed at the first
read of DEC_OSD, as it should. The case was also run on that RTL, layered, with a generator
changed outside the project to expect the records of ENABLE clear and no
read-back of DEC_OSD. It passed. The failing window gave a latency of 428
cycles in both jobs and the converging window 1,255 cycles in both, so the
measurement reads every figure and would report 0 added cycles, which
fails.

``make perf PERF_CODES=osd`` on commit d9ba71f, with the post-processor in
lbp_top, passed in both orders. The failing window (\|U\| = 52, \|L\| =
64, 441 local rows, 2,048 marked variables) reported after 428 cycles
with ENABLE clear and 1,903 with it set, 1,475 cycles added, and the
converging window after 1,255 cycles (layered) and 1,451 (flooding) in
both jobs. The run took 14 minutes layered, with the build of the large
testbench, and 3 minutes flooding.

8. Formal Proofs
================

8.1 Method
----------

``make formal`` runs ``dv/formal/run_formal.sh``, which starts every
SymbiYosys task of ``dv/formal``, at most three at a time and never more
than the machine has cores (``FORMAL_JOBS``), and cuts each one at 600
seconds (``FORMAL_TIMEOUT``). The run fails on a
missing tool (sby, yosys, yosys-smtbmc, yosys-abc, yices-smt2 or bitwuzla), on
a task without a status file, on a time-out and on any status other than
PASS.

Each task reads the unit or units named in the table below and a harness
module (``<name>_formal.sv``) with Yosys (read_slang). The harness instantiates the unit, drives its inputs
freely under assumptions that restate the rules of its neighbours, and
states every property as an immediate assertion in a clocked block, the
form that the Yosys front end takes. Reset is asserted in the first cycle
only. A reference model in the harness (a queue of the words pushed, the
load window, the open AXI requests) gives the expected values.

The units keep the sizes of the small build (``rtl/include/small``) except
where the following table gives others. A queue of width 3 proves the same
order as a wider one, because the control logic never looks at the data.

=======================  ===========================================================
Task                     Unit and sizes
=======================  ===========================================================
lbp_fifo_flops, _ram     lbp_fifo, WIDTH 3, DEPTH 4, flops and RAM storage
lbp_vpu_out_queue        lbp_vpu_out_queue, WIDTH 3, DEPTH 4
lbp_cnp                  lbp_cnp (one lane), queue heads free at the ports
lbp_vpu                  lbp_vpu with the posterior planes and the sweep left free
lbp_vpu_bank             lbp_vpu_bank, 16 entries
lbp_vpu_sweep_position   lbp_vpu_sweep_position
lbp_vpu_interlock        lbp_vpu_bank with the pre-check, hazard register and stall
                         of lbp_vpu rebuilt in the harness, 4 segments in flight,
                         two entries (the entries of a bank are symmetric), the
                         other planes as a free extra stall
lbp_ctx_store            lbp_ctx_store, RAM wrappers with free read data
lbp_edge_mem             lbp_edge_mem, at most 64 segments in flight, each leaving OUT
                         at least five cycles after HZ, one tracked segment of any
                         number below 255
lbp_loader               lbp_loader, AXI memory model of in-order bursts, and beats
                         of no burst, with any RLAST, while no load runs
lbp_host                 lbp_host with the job queue (4 entries)
lbp_commit               lbp_commit with its record FIFO
lbp_ingest_prove         lbp_ingest, tables with 1 <= C <= W and W x R_D <= CHECKS,
                         one tracked push followed from acceptance to release
lbp_ingest_cover         as above with R_D 8, W 32, C 1, zero data and a beat
                         offered every cycle
lbp_sched_prove          lbp_sched, L_IT of 1 to 256, L_CM up to 512 - L_IT, caps of
                         0 to 255, table descriptors, conflicts and check results
                         free, hazards of at most 3 cycles, one tracked segment
lbp_sched_emem_store     lbp_sched and lbp_edge_mem with RAM stubs under the rebuilt
                         interlock pre-check, L_IT of at most 3, caps of at most 2,
                         a table model of 7 variables
lbp_sched_emem_hold,     lbp_sched and the rebuilt interlock, sizes as above, the
_pass                    edge memory replaced by a free conflict input
lbp_queue_bound          lbp_sched with every group at CN2 of at most 32 segments
lbp_synd_check           lbp_synd_check at 4 lanes and 16 checks, otherwise the
                         reduced build, table, decisions and syndrome free
lbp_sol_select           lbp_sol_select, priors, candidate bits and unsatisfied
                         counts free, sweeps of at most 16 steps, any number of
                         legs
lbp_lfsr_lanes_gamma     lbp_lfsr_lanes with a free seed and range at each load,
_after_load              lane 63 checked
lbp_leg_ctrl_window,     lbp_leg_ctrl with the LFSR lanes free and its neighbours
_progress, _converged    as in section 4.1 of the Lynton-BPD Microarchitecture
lbp_leg_ctrl_cover       as the window task with LEGS 2, SOL_TARGET 1, caps 1 and 2
lbp_leg_ctrl_osd         as the window task, with DEC_OSD's enable and every net
                         from lbp_osd free (the other tasks hold them disabled)
lbp_converged_sched      lbp_sched with the syndrome checker replaced by a model of
                         its iteration result (a free failure per row, on record
                         two cycles after RX), holds of at most 3 cycles,
                         sections up to the full size
lbp_converged_commit     lbp_commit with its record FIFO, selector values free
lbp_converged_select     lbp_sol_select and lbp_commit together
=======================  ===========================================================

The converged flag is proved in four parts that meet at stated
interfaces. The scheduler part shows that a layered run ends converged
only on a clean check of its last iteration. The leg controller part
assumes the scheduler's pass rules and shows that a leg is offered to the
selector as satisfying only after a converged run (or with the
unsatisfied count of its evaluation pass). The selector and commit parts
assume one request a leg after a complete sweep and no second window end
before its release, and show that a CONVERGED record comes from a window
with a satisfying leg. The syndrome checker part shows that a count of 0
means every row's parity is 0, which the other parts take as the meaning
of a clean check.

A proof in mode prove is complete. It uses abc pdr, or k-induction with
smtbmc (yices or bitwuzla, as the task's file names) at the depth given. Where the induction needed them, the
harness adds invariants that tie the unit's state to the reference model,
and these are proved like the properties. A proof in mode bmc holds for the
number of cycles given after reset and says nothing beyond it. Where a
property bounds a wait, the partner's READY is assumed never to stay low
for more than three cycles in a row.

8.2 Results
-----------

The properties are listed in the following table with the bound checker
assertions that state them again in concurrent SVA for every Verilator run
of ``make test``. The bounded waits of the lbp_loader, lbp_host and
lbp_commit rows are proved under a fair partner, and the testbench
partners can hold READY low for longer. Each of those checkers therefore
counts the partner's READY-low run as the harness does, and claims the
bound only for a wait in which that run never exceeded three cycles. A
run that began before the wait counts in full. The proofs assume a fair
partner from reset, and the checkers look only at the wait itself. The
loader and commit checkers count the wait from the first cycle of VALID to
the handshake, so their bound adds to the proof only that a request is
never withdrawn. A cover point in each checker records a handshake after a
fair wait of at least one stalled cycle (c_ar_wait_fair of lbp_loader,
c_b_wait_fair, c_r_wait_fair and c_ar_wait_fair of lbp_host, and
c_out_wait_fair of lbp_commit). The verdicts and times are those
of the ``make formal`` of the eight-core CI run (section 11), in wall seconds
of each task, three tasks at a time. Rows of one task share its time.
Every row passed in that run. The lbp_loader task has been run alone since
its memory model takes stray beats, and passed in 1 second.

=========================  ===============================================  =====  =====  =========  ================================
Task                       Property                                         Mode   Depth  Time (s)   Checker assertion
=========================  ===============================================  =====  =====  =========  ================================
lbp_fifo_flops, _ram       Words leave in push order, none lost or          prove  pdr    8 / 5      a_out_order, a_count_step,
                           repeated, and OUT valid exactly while words are                           a_no_pop_empty
                           held
lbp_fifo_flops, _ram       IN ready rule, and a taken word frees the input  prove  pdr    8 / 5      a_ready_rule, a_ready_drained
lbp_fifo_flops, _ram       OUT valid and data held until ready              prove  pdr    8 / 5      a_out_hold, a_out_stable
lbp_vpu_out_queue          Segments leave OUT in push (read) order, none    prove  pdr    6          a_head_order
                           lost or repeated
lbp_vpu_out_queue          A stored segment reaches the head in one cycle   prove  pdr    6          a_head_next
lbp_cnp                    R' never takes -128                              prove  pdr    3          a_r_in_range
lbp_cnp                    Row min1 never above min2                        prove  pdr    3          a_row_min_order
lbp_vpu                    Q8 never takes -128                              prove  1      4          a_q8_range
lbp_vpu_bank               A written posterior never takes -2,048           prove  2      2          a_post_range
lbp_vpu_sweep_position     The swept posterior never takes -2,048           prove  4      1          a_post_range
lbp_vpu_interlock          No read passes HZ while a write of its entry     prove  3      1          a_no_overtake, a_hazard_exact
                           from an earlier layer is pending
lbp_ctx_store              A swap happens only on a request with both busy  prove  3      2 (d)      a_swap_cause, a_swap_pulse
                           signals and leg_win_done low, and swap_done
                           marks it
lbp_ctx_store              The loader's writes reach only the shadow        prove  3      2          a_write_invalid_shadow,
                           context (segment, descriptor, prior and                                   a_swap_no_load
                           observable RAMs, geometry)
lbp_ctx_store              Engine and commit reads reach only the active    prove  3      2          a_read_valid, a_obs_read_valid
                           context
lbp_edge_mem               The route queue pushes exactly the ITER reads    prove  5      19         a_push_is_iter_read,
                           at HZ, and the write routing used at WX is the                            a_route_order
                           one pushed by the same segment
lbp_edge_mem               The conflict flag, the bank read enables at PC   prove  5      19 (d)     a_conflict_reg_valid,
                           and HZ and the RX slot valids are zero while                              a_bank_en_pc_reg_valid,
                           the scheduler's valid of their stage is low                               a_bank_en_hz_reg_valid,
                                                                                                     a_slot_valid_rx_reg_valid
lbp_loader                 AR valid and fields held until ready, fixed      prove  4      1          a_ar_hold, a_ar_fixed, a_ar_page
                           size, burst and ID, no 4 KB crossing
lbp_loader                 AR waits at most 3 cycles under fair arready,    prove  4      1          a_ar_hold, a_ar_bound,
                           at most 4 bursts outstanding, R always ready                              a_outstanding, a_r_ready
lbp_loader                 Shadow writes fall strictly between inval and    prove  4      1          a_write_in_load, a_set_in_load,
                           set, one end per load                                                     a_write_busy, a_end_one
lbp_host                   B and R held until ready, one request open on    prove  4      4          a_b_hold, a_r_hold, a_one_aw,
                           each channel, B after AW and W, R after AR                                a_one_w, a_one_ar,
                                                                                                     a_b_after_both, a_r_after_ar
lbp_host                   B within 4 cycles of AW and W, R within 3 of     prove  4      4          a_b_bound, a_r_bound,
                           AR, AR waits at most 4, under fair ready                                  a_ar_bound, a_b_hold, a_r_hold
lbp_host                   Every queued descriptor starts one job, in push  prove  4      4          a_job_order, a_start_pulse
                           order
lbp_commit                 Result beat and TLAST held until TREADY, a wait  prove  4      2          a_out_hold, a_out_stable,
                           of at most 3 cycles under fair TREADY                                     a_out_bound
lbp_commit                 No record beat is pushed into a full FIFO        prove  4      2          a_push_room
lbp_ingest_prove           Ring never holds more than 64 beats, no beat     prove  4      19         a_backlog_range, a_no_overflow,
                           overwritten, TREADY rule, TREADY low in reset                             a_ready_rule, a_reset_ready
lbp_ingest_prove           The reader reads only stored beats, and the      prove  4      19         a_read_stored, a_read_in_ring,
                           tail never passes the newest beat                                         a_tail_forward
lbp_ingest_prove           Every ring read is at the reference place: the   prove  4      19         a_read_order
                           first window at the oldest beat, each later
                           window C rounds on, beats in order
lbp_ingest_prove           A read returns the word pushed at that place,    prove  4      19         a_read_data
                           and a pushed beat stays in the ring until the
                           tail passes it, also when the ring is full
lbp_ingest_prove           A beat leaves the ring unread only in a          prove  4      19         a_release_read, a_reader_stopped
                           discard, and the reader is idle after a framing
                           error and after the last window of a job
lbp_sched_prove            ITER reads at HZ walk addresses 0 to L_IT - 1    prove  2      35         a_walk_range, a_read_in_sequence
                           and wrap
lbp_sched_prove            Segments leave OUT in read order with their      prove  2      35         a_out_ctl_order
                           control word, none without a read
lbp_sched_prove            WB addresses and control words in read order     prove  2      35         a_wb_order, a_wb_wrap
lbp_sched_prove            At most 64 segments between HZ and WB            prove  2      35         a_flight_bound
lbp_sched_prove            An ITER pass writes as many segments as it       prove  2      35         a_written_once
                           reads
lbp_sched_prove            sch_stall_iter and sch_stall_scan equal their    prove  2      35 (d)     a_stall_iter_term,
                           terms of the pass and HZ registers, and the TF                            a_stall_scan_term, a_issue_terms
                           read formed from the issue terms is the
                           scheduler's issue
lbp_sched_emem_store       The message store is never read at an address    prove  2      20         a_read_after_write
                           that holds an edge before the earlier write
                           there lands (a write in the same cycle counts
                           as landed), outside passes cut short by a stop
lbp_sched_emem_hold        A hold lasts at most 9 cycles at this size (3 +  prove  10     34         a_hold_bound (69 cycles)
                           1 + 2 + 2 + 1, section 5.7 of the Lynton-BPD
                           Microarchitecture), within the 69 of the full
                           size
lbp_sched_emem_pass        No pass stays busy beyond 104 cycles at this     prove  2      17         a_pass_length
                           size, with the hold bound above
lbp_queue_bound_prove      The OUT queue holds at most 34 segments and the  prove  3      2          a_queue_bound, a_route_bound
                           route queue at most 36 while every group has at
                           most 32 segments (section 2.5 of the Lynton-BPD
                           Microarchitecture)
lbp_synd_check_prove       After every row result, so after every layer     prove  2      2          a_unsat_exact
                           and iteration, the unsatisfied count equals the
                           number of rows since the clear whose parity
                           (decision bits of the valid slots XOR the
                           syndrome bit of the check) is 1, saturated at
                           the check count
lbp_synd_check_prove       A count of 0, a match and an early stop mean     prove  2      2          a_match_zero, a_stop_zero
                           that every counted row had parity 0
lbp_synd_check_prove       The OUTPUT-pass fold equals the XOR of the       prove  2      2          a_fold_exact
                           decision parities of the rows into their
                           checks, with several lanes on one check
lbp_synd_check_prove       The iteration named is that of the latest row    prove  2      2          a_iter_exact, a_syn_bit
                           result, its failure flag the OR over its rows,
                           and the syndrome bit at RX that of the row's
                           check
lbp_sol_select_prove       The best weight is the exact sum of the priors   prove  3      23         a_weight_sum
                           of the set candidate bits over the leg-end
                           sweep
lbp_sol_select_prove       A leg replaces the best exactly when it ranks    prove  3      23         a_flip_better, a_best_ranked
                           strictly better by (unsatisfied count, weight),
                           so a tie keeps the earlier leg
lbp_sol_select_prove       With a satisfying leg the best is the lightest   prove  3      23         a_best_lightest, a_best_ranked
                           satisfying one. An unsatisfying best holds only
                           while no satisfying leg exists, ranked by
                           unsatisfied count, then weight
lbp_sol_select_prove       The found count equals the satisfying legs, and  prove  3      23         a_found_count, a_done_bound
                           a decision comes within 5 cycles of a request
lbp_sol_select_prove       A best with 0 unsatisfied checks means a         prove  3      23         a_converged_select
                           satisfying leg of this window was decided
lbp_leg_ctrl_window        At most LEGS selections a window, at most        prove  3      2          a_legs_within_limit,
                           CAP[l] flooding ITER passes in leg l or one                               a_run_within_cap,
                           layered run with that cap, and the reported                               a_legs_reported
                           LEGS equals the selections
lbp_leg_ctrl_window        A sweep starts in a leg only while fewer than    prove  3      2          a_sweeps_per_leg
                           its ITER passes + 2 have started
lbp_leg_ctrl_window        The report follows the decision that brings the  prove  3      2          a_stop_at_target,
                           found count to SOL_TARGET, and none follows one                           a_continue_below_target
                           below it while legs are left
lbp_leg_ctrl_window        Exactly one report for every window taken, and   prove  3      2          a_done_in_window, a_pass_idle
                           passes only while the scheduler is idle
lbp_leg_ctrl_window        The take that the ingest forms from              prove  3      2 (d)      a_take_terms
                           leg_take_ready, leg_take_error, the window
                           flags and the swap request is the controller's
                           own
lbp_leg_ctrl_window        The sweeper and the scheduler are idle in every  prove  3      2 (a)      a_sweep_start_quiet
                           cycle of the preparation state, under the
                           assumed commit term (the INIT sweep keeps its
                           guard)
lbp_leg_ctrl_progress      Sweeps of at most 16 steps, and an open window   prove  pdr    8          a_sweep_length,
                           with nothing pending never goes 8 cycles                                  a_sweep_next_step,
                           without a request, sweep step or report                                   a_window_progress
lbp_converged_sched_prove  A layered run ends converged only when the end   prove  3      23         a_converged_checked
                           marker of its last iteration has passed the
                           checker with no failed row of that iteration on
                           record
lbp_leg_ctrl_converged     A selection request without an evaluation pass   prove  pdr    8          a_converged_legs,
                           follows a converged run and carries 0                                     a_eval_not_converged,
                           unsatisfied checks, and an evaluation pass                                a_snap_converged
                           follows only a run that did not converge
lbp_leg_ctrl_osd           The hand-over to the post-processor starts       prove  pdr    92 (c, d)  a_osd_start_cause,
                           exactly after the last leg's selection with no                            a_osd_start_taken, a_osd_quiet,
                           solution and the post-processor enabled. Until                            a_osd_report_hand_back,
                           the hand-back leg_osd_active and leg_ctx_busy                             a_osd_code_not_run
                           are high and the controller's own requests are
                           idle, and the report follows the hand-back in
                           the next cycle with its outcome, or OSD code 0
                           on an error record or a window not handed over
lbp_lfsr_lanes_gamma_afte  The strength of lane 63 after a seed load is     bmc    5      232 (b)    p_gamma_spec, h_digits, h_bias
r_load                     G_MIN + floor(u x span / 256) for every draw u
                           and every range
lbp_converged_commit_prov  A record has CONVERGED set exactly when its      prove  3      2          a_converged_commit,
e                          window had no error and the best unsatisfied                              a_converged_exact,
                           count was 0 at the window end, and never on an                            a_converged_error,
                           error record                                                              a_converged_fields
lbp_converged_select_prov  A CONVERGED record comes from a window in which  prove  3      3          a_converged_select,
e                          a satisfying leg was decided (selector and                                a_converged_commit
                           commit unit together)
=========================  ===============================================  =====  =====  =========  ================================


The row marked (a) was added after that run, and the row marked (b) is
described below. The time of the row marked (c) is from a run of
``dv/formal/run_formal.sh lbp_leg_ctrl`` on commit 19c57ce, in which the
five tasks of the file passed. Its time is the window
task's wall time in a run of ``dv/formal/run_formal.sh lbp_leg_ctrl`` on
commit 9ee4f3f, on a shared machine, in which the four tasks of the file
passed. The rows marked (d) state properties that their harness did not
hold in the run that gave their times, and every task that holds them
passed in the run recorded in commit 91d0e70.

The task lbp_lfsr_lanes_gamma_after_load checks lane 63's strength
against G_MIN + floor(u x span / 256), computed in the harness from its
draw and from the latched range with a plain multiply, together with the
Booth digits (h_digits) and the bias (h_bias). It is a bounded check of
depth 5 with bitwuzla, which took 232 s in a run of ``dv/formal/run_formal.sh
lbp_lfsr_lanes`` on commit 4dda51c on a shared machine. The
range registers change only at a seed load, and the load's seed and
range are free, so the first draw after it reaches every draw value and
every range, and the check covers the Booth arithmetic of that lane in
full. It is not an induction proof, and the other 63 lanes are separate
copies of the same logic that it does not check. A copy of the lanes
with the span sign-extended into the top Booth digit (wrong only for a
span of 256) failed the task at step 3, and was not committed. Attempts
that did not finish were:

* the same property by induction (depth 2, bitwuzla) on lane 63, stopped
  after 351 s;
* the draws of lanes 62 and 63 against plain per-lane LFSRs by induction
  (depth 2, yices), with the stream history and zero-lane helpers, cut at
  the 900 s limit;
* the 64-lane draws task and the strengths of all 64 lanes as a depth-5
  bounded check, stopped after 153 s and cut at 300 s.

The sharing of the LFSR sequences therefore has no proof. It is checked in
simulation by the lfsr and lanes_scale cases of the engine control test,
by a_gamma_range of the bound checker, and through the records of the
top-level cases with more than one leg, which the model decodes with the
specified strengths.

Ten of the 23 task files also hold cover tasks (eleven in all), which show
that the behaviour of their harness is reachable under the same
assumptions. The other thirteen files have none. Each cover task is listed in the following table with its depth and
what it reaches, and every cover statement of each task was reached in the
same run.

=============================  =============  =========  ============================================================
Task                           Depth          Time (s)   Reached
=============================  =============  =========  ============================================================
lbp_sched_cover                22             25         A read at the wrap, a pass of two iterations written back
                                                         and a tracked segment at WB, also in an aborted pass
lbp_sched_emem_cover_store     15             45         A store read at address 0 right after a hold, with no write
                                                         pending
lbp_sched_emem_cover_progress  18             23         A hold of 9 cycles, the bound at this size, and a run
                                                         draining after holds
lbp_queue_bound_reach          44 (from 40)   4          Both queues at their bound
lbp_ingest_cover               68 (from 65)   11         A read of a full ring, and of the tracked beat while the
                                                         ring is full
lbp_synd_check_cover           16             3          A fold of two rows onto one check, three failing rows
                                                         counted, an iteration clean after a failing one, and a match
                                                         during a stall
lbp_sol_select_cover           16             6          A tie kept, a satisfying leg replacing an unsatisfying best,
                                                         a decision at its latest cycle and a second satisfying leg
                                                         without a flip
lbp_leg_ctrl_cover             60             62         A framing report, a run abort, a snapshot capture, a
                                                         converged window stopped at the target with a leg left and a
                                                         finished evaluation pass
lbp_converged_sched_cover      24             21         An early go past a held end marker, the end marker of i
                                                         arriving while i + 1 is decided, and a converged end after
                                                         it
lbp_converged_commit_cover     30             40         Converged, failed and error records, and a converged window
                                                         end
lbp_converged_select_cover     34             54         Converged, failed and error records, and a converged record
                                                         kept from an earlier leg
=============================  =============  =========  ============================================================

8.3 Properties Not Proved
-------------------------

The following properties are not proved by ``make formal``. They remain
checked in simulation by the assertions named.

=========================================  ====================================================
Property                                   Reason
=========================================  ====================================================
Store order in a pass cut short by a stop  The interlock is off after a stop, by design, and
                                           the composition finds a read that overtakes a pending
                                           write when a conflict ends an iteration of at least
                                           6 addresses. a_read_after_write exempts the reads
                                           made while the scheduler's stop is set, from the
                                           cycle after the stop to the next pass request,
                                           because the interlock is off over exactly those
                                           cycles. No case makes such a read, so the
                                           exemption is not covered
Iteration count after a stop               A segment issued in the cycle of a stop can belong to
                                           the next iteration without being counted. It occurs
                                           only in aborted passes, which end in an error record
Syndrome checker at 8 lanes                The induction did not finish in 200 seconds, also
                                           with the count or the fold properties left out. It
                                           is proved at 4 lanes, and every lane has the same
                                           logic
Syndrome checker in a pass cut short by a  The harness places no stop marks at RX. Such passes
stop                                       end in an error record
No evaluation pass aborts                  Argued in section 4.1 of the Lynton-BPD
                                           Microarchitecture and assumed by the leg controller
                                           proofs (a_eval_no_abort). A proof would need the
                                           scheduler, edge memory, context store and interlock
                                           pre-check over two passes
Host settings in range and held for a job  Assumed by the leg controller proofs
                                           (a_settings_range, a_settings_stable). The lbp_host
                                           proof does not state them
Observable read copies of the commit unit  The lbp_commit harness reads the copy of the first
                                           group RAM only. a_obs_copies checks every copy
                                           against the sweep registers
=========================================  ====================================================

9. Gate-Level Simulation
========================

``make gls`` runs ``dv/scripts/run_gls.sh`` on the netlist of the whole
small build that ``make synth SYNTH_RUNS=small:lbp_top`` writes, with the
ASAP7 cell models of the OpenROAD flow and the macro models of
``rtl/common/macro_models``. Both checks below run in Icarus Verilog. The
script fails on a missing netlist, model or tool, a failed build, a failed
check or a log without its closing line.

9.1 Reset from Unknown State
----------------------------

``dv/tb/tb_gls_reset.sv`` runs the netlist in Icarus Verilog, in which
every net, flip-flop and RAM word starts at X. Neither the cell models nor
the macro models have an initial value. rst_n is low from time zero for 8
cycles with every input idle, and every control output is sampled in the
last cycle of reset and in each of the 4 cycles after rst_n rises. The
controls and their reset values (section 2.6 and the port table of the
Lynton-BPD Interface Specification) are listed in the following table.

=================================================  ===========================================
Outputs                                            Expected
=================================================  ===========================================
m_res_tvalid, s_axil_bvalid, s_axil_rvalid,        0 in every sampled cycle
m_axi_arvalid, irq
s_axil_bresp, s_axil_rresp                         0 (OKAY) in every sampled cycle
s_syn_tready, s_axil_awready, s_axil_wready,       0 in reset and in the first cycle after it,
s_axil_arready, m_axi_rready                       then 0 or 1 (never unknown)
=================================================  ===========================================

The log also counts the unknown bits of three data outputs, which come
from registers without reset and show that the run started from X.

9.2 Top-Level Test on the Netlist
---------------------------------

``dv/tb/tb_gls_top.sv`` replays one case directory of section 2 on the
netlist. The case is fold_job by default (``GLS_CASE`` names another case
of the small build). It loads a 1,670-word table, decodes one job of 8
windows, nearly every one of which folds committed corrections into the
next, and expects 8 records of 152 beats. The bench reads the same files
as the Verilator testbench and runs the commands write, read, poll, mem,
stream, wait_stream, expect, wait_records, idle and stat_timing of section
2.1, with the statistics of section 2.2. Any other command, and any line
of the script or of a case file that does not parse, fails the run.

The bus models are fixed, without random stalls. Every input changes at
the falling clock edge and every output is sampled 100 ps before the rising
edge, so the zero-delay netlist and the bench never race. The table memory
serves bursts in order, the first beat 4 cycles after the address and the
rest without gaps. The syndrome source offers its beats back to back, the
result sink holds TREADY low in one cycle of every four, and the AXI4-Lite
master starts the address, data and response channels together.

The run fails at the first of the following events:

- a result beat (TLAST and 64 data bits, with X counted as a mismatch)
  that differs from the next expected beat, or one with no expected beat
  left
- an unknown value on a ready, a valid or irq from the third cycle after
  reset
- an AXI4 burst with ARSIZE other than 3, ARBURST other than INCR, ARID
  other than 0 or an unknown address or length
- an AXI4-Lite response other than OKAY, or read data with an unknown bit
- a register read or statistic that differs from the script
- a record that ends before the last syndrome beat of its window
- the cycle watchdog (200,000 cycles, ``GLS_MAX_CYCLES``)

After the script the bench waits for every expected record and then 500
cycles for extra ones. The script accepts the log only if the closing line
and one matched line per record name every record of the case's expect
files, and the case has at least two records. The same bench first runs
the case on the RTL with the macro models, which checks the bench and the
case before the netlist run.

The Verilator testbench of section 1 is not used for this test, because
the one attempt to build it on the netlist was stopped before it
finished.

9.3 Results
-----------

The results of ``make gls`` on the netlist of
``make synth SYNTH_RUNS=small:lbp_top`` (804,428 cells, 68,939 flip-flops,
238 macros) are listed in the following table. Times are wall-clock times
on a machine shared with layout runs.

=======================  =========================================================================
Check                    Result
=======================  =========================================================================
Reset from X             Passed. Every control was 0 in reset and in the first cycle after it,
                         and every ready was 1 from the second cycle on. The Icarus build took
                         1 min 43 s at most 7.9 GB and the run 1 min 13 s at 3.0 GB
Top-level test, RTL      Passed. fold_job, 8 records of 152 beats in 4,080 cycles, 1 min 10 s
Top-level test, netlist  Passed. fold_job, 8 records of 152 beats in 4,080 cycles. The log
                         matches the RTL run's line for line, so every record, poll result and
                         statistic came in the same cycle. The Icarus build took 2 min 28 s at
                         most 7.9 GB and the run 29 min 50 s at 3.0 GB
=======================  =========================================================================

10. Coverage
============

10.1 Method
-----------

Code coverage is taken from Verilator's line coverage
(``--coverage-line``) and the cover points from its user coverage
(``--coverage-user``), both built into the testbenches that ``make test``
runs. Every unit run writes ``coverage/<seed>.dat`` in its build folder
under ``build/unit``, and every top-level run, the short performance runs
included, writes ``coverage/<folder>.<seed>.dat`` under ``build/top_small``
or ``build/top_large``, named after its case folder under ``build`` (for
example ``cases_zero_syndrome.baseline.dat``). ``make coverage`` runs ``make test``, merges the
files with ``verilator_coverage --write`` and reads the merged file with
``dv/scripts/coverage.py``. Mutant runs build with the same coverage
flags, but their data is not merged.

The figures cover every file under ``rtl/`` except the macro simulation
models in ``rtl/common/macro_models``. Counts are summed over instances,
over both builds and over every unit and top-level run. The two measures
are defined as follows:

- A line is a source line of a statement block, and it is hit when a block
  that contains it has run in any instance.
- A branch is one arm of a decision, and it is hit when the arm has been
  taken. The arms are the two arms of an ``if`` (an implied ``else``
  included), each arm of an ``if``-``else if`` chain, each ``case`` item,
  and each arm of a conditional operator that Verilator instruments.

The target is 90% of lines and 90% of branches over ``rtl/`` as a whole.
``make coverage`` fails when either is below its target, when any cover
point has a count of zero without a waiver, when a data file that a run
of the test lists or a started run should have written is missing or
cannot be parsed, when an exclusion matches no coverage point, and when a
waived cover point has been hit. Exclusions and waivers are listed, each
with its reason, in ``dv/coverage/exclusions.txt``, one line or one block
of lines at a time.

The line counters of the testbench and unit testbench files are turned off
by ``dv/coverage/testbench.vlt``, and the bound checkers keep theirs
because they hold the cover points. The figures of sections 10.2 and 10.4
come from the ``make coverage`` of the release CI run on commit 9ca045a
(section 11).


10.2 Results
------------

The figures of the following table come from the ``make coverage`` of
``bash .ci/run`` on a clean clone of commit a372d1a (section 11), which
merged the data files of its ``make test``. Lines and branches are
counted as hit over total, after the exclusions of section 10.3.

=================================  ===========  ======  ===========  ======
File                                     Lines       %     Branches       %
=================================  ===========  ======  ===========  ======
rtl/common/lbp_fifo.v                    37/37   100.0        18/18   100.0
rtl/common/lbp_ram_1p.v                  18/18   100.0        10/10   100.0
rtl/common/lbp_ram_2p.v                  24/24   100.0        16/16   100.0
rtl/common/lbp_rst_sync.v                  5/5   100.0          2/2   100.0
rtl/core/lbp_cnp.v                       79/79   100.0        43/43   100.0
rtl/core/lbp_cnp_array.v                 17/17   100.0          6/6   100.0
rtl/core/lbp_commit.v                  168/168   100.0        59/59   100.0
rtl/core/lbp_commit_obs.v                23/23   100.0          7/7   100.0
rtl/core/lbp_crc32.v                     17/17   100.0          4/4   100.0
rtl/core/lbp_ctx_store.v                 80/80   100.0        45/45   100.0
rtl/core/lbp_edge_mem.v                110/110   100.0        42/42   100.0
rtl/core/lbp_host.v                    212/212   100.0        97/97   100.0
rtl/core/lbp_host_axil.v                 34/34   100.0        21/21   100.0
rtl/core/lbp_host_stats.v              113/113   100.0        33/33   100.0
rtl/core/lbp_host_status.v               20/20   100.0          8/8   100.0
rtl/core/lbp_ingest.v                  150/150   100.0        57/57   100.0
rtl/core/lbp_ingest_window.v               4/4   100.0          4/4   100.0
rtl/core/lbp_leg_ctrl.v                239/241    99.2      116/118    98.3
rtl/core/lbp_lfsr_lanes.v                68/68   100.0        16/16   100.0
rtl/core/lbp_loader.v                  253/253   100.0        94/94   100.0
rtl/core/lbp_osd.v                     164/164   100.0        89/89   100.0
rtl/core/lbp_osd_collect.v               56/56   100.0        19/19   100.0
rtl/core/lbp_osd_eliminate.v             26/26   100.0        13/13   100.0
rtl/core/lbp_osd_index.v                 34/34   100.0        10/10   100.0
rtl/core/lbp_osd_metric.v                46/46   100.0        14/14   100.0
rtl/core/lbp_osd_select.v              313/316    99.1      108/109    99.1
rtl/core/lbp_osd_solve.v                 84/84   100.0        26/26   100.0
rtl/core/lbp_sched.v                   223/223   100.0        85/85   100.0
rtl/core/lbp_sol_select.v              112/112   100.0        45/45   100.0
rtl/core/lbp_synd_check.v                95/95   100.0        33/33   100.0
rtl/core/lbp_vpu.v                     123/123   100.0        75/75   100.0
rtl/core/lbp_vpu_bank.v                  68/68   100.0        45/45   100.0
rtl/core/lbp_vpu_out_queue.v             17/17   100.0          9/9   100.0
rtl/core/lbp_vpu_rx_slot.v                 4/4   100.0          2/2   100.0
rtl/core/lbp_vpu_sweep.v                 33/33   100.0          2/2   100.0
rtl/core/lbp_vpu_sweep_position.v        27/27   100.0        13/13   100.0
rtl/ (macro models excluded)       3,096/3,101    99.8  1,286/1,289    99.8
=================================  ===========  ======  ===========  ======

Files that hold only declarations, continuous assignments and instances
(``lbp_top``, ``lbp_vpu_plane`` and ``lbp_vpu_wx_bank``, among others)
have no line or branch points and are not listed.

The points not hit are listed in ``build/coverage/missed.txt``. In the
leg controller they are the capture of a scheduler abort while the
post-processor runs (``osd_abort_code_q``) and the branch that reports
it in the same cycle. No top-level case aborts a post-processor pass
through the scheduler. In ``lbp_osd_select`` they are the ``default``
arm of the state case, which no legal state reaches.

10.3 Exclusions
---------------

The exclusions of ``dv/coverage/exclusions.txt`` fall into the groups
of the following table.

=================================  ==============================================  ===========================================
Group                              Lines                                           Reason
=================================  ==============================================  ===========================================
Constant functions                 ``tile_width``, ``tile_depth``,                 Evaluated at elaboration only, to set
                                   ``tile_footprint``, ``tile_cost`` and           parameters, so no simulation runs them
                                   ``best_tile_kind`` of both RAM wrappers,
                                   ``member_words`` of ``lbp_ctx_store``,
                                   ``position_id`` of ``lbp_vpu_sweep`` and
                                   ``top_bit`` of ``lbp_lfsr_lanes``
Counter saturation                 ``sat_add`` of ``lbp_host_stats``               A 32-bit statistics counter saturates only
                                                                                   after 2^32 counts
=================================  ==============================================  ===========================================

10.4 Cover Points
-----------------

The 62 cover points of the engine are written as cover properties in
twelve bound checkers, most in a group titled "Cover points" and some
beside the assertions they support. The checkers of the post-processor's
column selector and index writer add seven more, which count in the
osd_select unit runs only (section 1.1). The point c_prep_wait of the
engine control testbench counts in the engine_ctrl runs only. It was
waived when the table was measured and is not listed in it. Points of
``lbp_top_checker`` look across units and count in top-level runs only,
while every other point counts in the unit runs as well. Their counts
are listed in the following table, from the same ``make coverage`` as
section 10.2.

=============================================  ===========================================================================  ============
Point                                          Event                                                                        Count
=============================================  ===========================================================================  ============
lbp_ingest_checker.c_zero_syndrome             A window taken with an all-zero syndrome                                     414
lbp_cnp_array_checker.c_row_weight_1           A row of weight 1                                                            9,225
lbp_cnp_array_checker.c_row_weight_32          A row of weight 32                                                           15,380
lbp_cnp_array_checker.c_equal_minima           Equal min1 and min2, below 127, read at FN                                   447,484
lbp_top_checker.c_prior_zero                   A zero prior read by an init sweep step                                      16,432
lbp_top_checker.c_prior_saturated              A prior of +127 or -127 read by an init sweep step                           5,790
lbp_sol_select_checker.c_unsatisfiable         A window that ends with no satisfying leg                                    475
lbp_top_checker.c_swap_in_flight_backpressure  A swap pending while a window is in flight and the result stream is stalled  4
lbp_sched_checker.c_abort_conflict             A pass aborted with code 1 (bank conflict)                                   48
lbp_sched_checker.c_abort_watchdog             A pass aborted with code 2 (watchdog)                                        6
lbp_ingest_checker.c_framing_window            A window taken with a framing error (code 3)                                 1,614
lbp_host_checker.c_err_conflict                ERR_STATUS.CONFLICT raised                                                   6
lbp_host_checker.c_err_watchdog                ERR_STATUS.WATCHDOG raised                                                   3
lbp_host_checker.c_err_framing                 ERR_STATUS.FRAMING raised                                                    17
lbp_host_checker.c_err_queue_full              ERR_STATUS.QUEUE_FULL raised                                                 8
lbp_host_checker.c_err_bad_descriptor          ERR_STATUS.BAD_DESCRIPTOR raised                                             13
lbp_host_checker.c_err_header                  ERR_STATUS.HEADER raised                                                     45
lbp_host_checker.c_err_prior                   ERR_STATUS.PRIOR raised                                                      28
lbp_host_checker.c_err_crc                     ERR_STATUS.CRC raised                                                        84
lbp_host_checker.c_err_rresp                   ERR_STATUS.RRESP raised                                                      127
lbp_host_checker.c_err_swap_rejected           ERR_STATUS.SWAP_REJECTED raised                                              34
lbp_host_checker.c_err_load_rejected           ERR_STATUS.LOAD_REJECTED raised                                              8
lbp_sched_checker.c_conflict_iteration         A bank conflict in a pass of the legs                                        41
lbp_sched_checker.c_conflict_commit            A bank conflict in the pass over the commit section                          7
lbp_edge_mem_checker.c_conflict                A conflict flagged with a segment at PC                                      207
lbp_top_checker.c_sixteen_legs                 A window that runs 16 legs                                                   2
lbp_top_checker.c_stop_on_solutions            A window that ends before its last leg on the solution count                 203
lbp_sol_select_checker.c_satisfied             A window that ends with a satisfying leg                                     2,809
lbp_sched_checker.c_hold_layer_boundary        An interlock hold of the first group of a layer                              137,305
lbp_sched_checker.c_hold_iteration_wrap        An interlock hold of the first group of an iteration                         11,693
lbp_vpu_checker.c_shared_read_one_layer        A read of a variable that a read of the same layer still holds               32,380
lbp_sched_checker.c_flight_limit               The flight limit of 64 segments reached in a pass                            450
lbp_vpu_checker.c_out_queue_max                The OUT queue holds 34 segments, its bound                                   3,015
lbp_edge_mem_checker.c_route_queue_max         The route queue holds 36 segments, its bound                                 2,822
lbp_cnp_array_checker.c_segq_full              The segment queue of a lane full                                             24,976
lbp_ingest_checker.c_ring_full                 The syndrome ring full with a beat offered                                   117,269
lbp_host_checker.c_job_queue_full              The job queue holds 4 descriptors                                            2,588
lbp_host_checker.c_irq_job_done                IRQ cause JOB_DONE                                                           977
lbp_host_checker.c_irq_job_error               IRQ cause JOB_ERROR                                                          26
lbp_host_checker.c_irq_load_done               IRQ cause LOAD_DONE                                                          624
lbp_host_checker.c_irq_load_error              IRQ cause LOAD_ERROR                                                         284
lbp_host_checker.c_irq_swap_done               IRQ cause SWAP_DONE                                                          561
lbp_top_checker.c_load_during_decode           A load started while a job decodes                                           128
lbp_top_checker.c_swap_window_boundary         A swap taken between windows of a running job                                72
lbp_ctx_store_checker.c_swap_waited            A swap that waited for the readers and was then taken                        138
lbp_cnp_array_checker.c_fn_and_first_merge     FN of a row in the cycle the next row merges                                 972,256
lbp_cnp_array_checker.c_row_pop_after_fn       A row popped at OUT right after its FN                                       818,600
lbp_loader_checker.c_full_burst                A 256-beat read burst                                                        6,654
lbp_loader_checker.c_page_split                A burst shortened at a 4 KB boundary                                         203
lbp_loader_checker.c_four_outstanding          Four read bursts outstanding                                                 1,510,913
lbp_loader_checker.c_rresp_error               A read beat with an error response                                           145
lbp_ingest_checker.c_read_ring_full            A ring read while the ring holds 64 beats                                    12,478
lbp_leg_ctrl_checker.c_converged_leg           A selection request after a converged run, with no evaluation pass           2,576
lbp_leg_ctrl_checker.c_eval_done               An evaluation pass finished                                                  708
lbp_leg_ctrl_checker.c_gamma_draw              A memory-mixing sweep step with G_MIN below G_MAX                            15,328
lbp_leg_ctrl_checker.c_stop_before_last_leg    A window stopped at SOL_TARGET with legs left                                252
lbp_loader_checker.c_ar_wait_fair              AR taken after a fair wait of at least one stalled cycle                     1,414
lbp_host_checker.c_b_wait_fair                 B taken after a fair wait of two or more cycles                              347
lbp_host_checker.c_r_wait_fair                 R taken after a fair wait of at least one stalled cycle                      79,862
lbp_host_checker.c_ar_wait_fair                AR taken after waiting while a read response was held                        54
lbp_commit_checker.c_out_wait_fair             A result beat taken after a fair wait of at least one stalled cycle          3,019
lbp_edge_mem_checker.c_padding_read            An ITER segment with no valid slot that read the message store               708
=============================================  ===========================================================================  ============

Every point was reached in that run, in which no point was waived. The points
c_err_watchdog, c_out_queue_max and c_route_queue_max are reached by the
runs named below (the three host unit runs, and the two queue_depth runs
with the five emem_vpu unit runs).

The OUT queue of ``lbp_vpu`` and the route queue of ``lbp_edge_mem`` are 64
segments deep, but a table within the row-group limit of the Interface
Specification, section 5.4, fills them to at most 34 and 36 segments
(Lynton-BPD Microarchitecture, section 2.5). Their points therefore count
the bound, which is the reachable maximum, and not the depth. The OUT queue
is built as one queue per plane, and ``lbp_vpu_checker`` counts the
segments of the whole queue and asserts that every plane queue holds the
same count (a_planes_in_step). The case
queue_depth reaches both bounds in flooding order and in its layered
variant, with two row groups of 32 addresses that issue back to back. In
the coverage files that ``make test`` writes for the two runs, the OUT
point counts 1,505 and 1,462 cycles and the route point 1,419 and 1,376.
The emem_vpu unit test also reaches both, with a group of 32 segments
followed by groups of 1 and 2.

Every run of ``make test`` asserts the bounds (a_queue_bound in
``lbp_vpu_checker``, a_route_bound in ``lbp_edge_mem_checker``) while every
row group read since the queue was last empty has at most 32 segments and
OUT has popped by the scheduler's rule. That rule pops one segment in every
cycle in which a segment waits whose group's last segment passed HZ five or
more cycles before. The checkers follow the rule themselves, because the
unit testbench of the two units pops with random gaps, and the two points
count only while it holds.

``make formal`` proves both bounds by k-induction at depth 3 (task
lbp_queue_bound_prove) on ``lbp_sched``, whose pop and group logic set
them, with both queue counts rebuilt in the harness. The OUT queue count
takes its push from a copy of the CN1 push register of ``lbp_vpu``, and the
route queue count takes every ITER read at HZ, as the lbp_edge_mem task
proves for the queue itself (a_push_is_iter_read). The proof assumes that
every row group counted at CN2 has at most 32 segments, which every table
within the limit meets, because the group bits reach CN2 as they were at
DEC or with the end mark of a fatal stop added. The harness also states,
and the proof checks, the invariants that the induction needs: the flight
count equals the segments in the stages, the segments waiting for OUT equal
the ready count, the group at FN, the open group and the segment at CN2,
and every segment in flight belongs to the running pass. Task
lbp_queue_bound_reach reaches both bounds at step 42 of one flooding pass
over two groups of 32 addresses, so the bounds are exact. With a
group longer than 32 addresses, which breaks the specification's rule, the
queues can hold up to 64 segments, and only their depth is asserted then
(section 12).

The host unit test ends one job with each of the codes 1 to 3 from its
stand-in engine, which, like the commit unit, holds the job's error flag
and code from one job end to the next. For each job it checks the
ERR_STATUS bit, ERR_FIRST, JOB_DONE and JOB_ERROR in IRQ_STATUS and the
irq pin, with JOB_ERROR alone enabled, against values written from the
specification, and a following job without an error must raise none of
them while the previous job's flag is still held. ERR_STATUS.WATCHDOG is
raised once in each of its three runs. No legal table raises the watchdog
error at the top level (Interface Specification, section 7.3), and the
watchdog abort itself is counted in the engine_ctrl unit test of
``lbp_sched`` (``c_abort_watchdog``).

10.5 Mutants
------------

``make mutants`` runs ``dv/mutants/run_mutants.sh`` on the rows of
``dv/mutants/mutants.csv``. The rows are deliberate test bugs, each one
line of RTL with its old and new text, its kind (control or data) and the
unit test that must catch it. They were drawn by ``dv/mutants/draw.py``,
which picks the lines with shuf and one fault for each line from a fixed
list of operators. The seed names and unit shares of the draws were not
recorded, so the table cannot be drawn again from them. Rows whose lines
moved were re-pointed by hand. A later draw only adds rows, and a row
leaves the table only when it does not build or its line is gone. The
table held 30 rows on commit 8f7d15c, and row M11 has left it since,
because its line, the reset of the scheduler's WB address register, was
removed with that register. The table now holds 29 rows, and in the RTL
of commit d0daae3 every row's line holds exactly its old text.

Each mutant is applied to a copy of ``rtl/`` and ``dv/`` under
``build/mutants/<id>``, and its unit test is built and run on the baseline
seed with ``dv/scripts/run_unit.sh``. A mutant is killed when the test
fails, by a check of the testbench, an assertion or the testbench's cycle
watchdog. A build error is no kill. A mutant that survives fails the run
unless its row is proved equivalent by eqy or waived with a reason, and
at most two rows may be waived.

For a row whose waiver column begins with "Proved equivalent by eqy",
``dv/mutants/apply.py`` runs eqy on the module of the row's file, with the
unmutated module as gold and the mutated copy as gate. Both are read with
the include folders of the row's unit test (the small build) and compared
as one partition by the sat strategy, which runs temporal induction to a
depth of 10. The row counts as equivalent only when eqy reports PASS. A
FAIL, an UNKNOWN, an error, a missing eqy or a run longer than 900 s fails
``make mutants``.

The rows that no test kills are listed in the following table.

===  ================================  ==========================================  =====================================================
Row  Line                              Mutation                                    Disposition
===  ================================  ==========================================  =====================================================
M18  ``lbp_vpu.v``, line 402           Load enable of the CN1 Q registers          Waived. The registers are also loaded in cycles
                                       ``sch_valid_rx || rx_iter`` instead of      whose value no unit reads. ``lbp_cnp`` takes
                                       ``&&``                                      ``vpu_q8_cn1`` only with ``sch_valid_cn1``, which
                                                                                   the scheduler sets from RX valid and ITER mode one
                                                                                   cycle before, and the OUT queue push keeps the
                                                                                   unmutated condition
M28  ``lbp_sol_select.v``, line 163    Sign fill of ``part`` STEP_W + PART_W bits  Proved equivalent by eqy. The wider fill is
                                       wide instead of STEP_W - PART_W             truncated to STEP_W bits, so the value is
                                                                                   unchanged
M31  ``lbp_vpu_sweep.v``, line 106     Reset value of ``mix_sw1_q`` 1              Waived. ``mix_sw1_q`` acts only through the
                                       instead of 0                                posterior write enable at SW3, which a bank uses
                                                                                   only with its ``sw_en``. The reset value reaches
                                                                                   that enable two cycles after reset together with a
                                                                                   clear ``valid_sw3_q``, as the mix of any invalid
                                                                                   step does
===  ================================  ==========================================  =====================================================

eqy was not run on M18 and M31. Each mutated module differs from the
original at its own ports (``vpu_q8_cn1`` in cycles without
``sch_valid_cn1``, ``sw_post_we_sw3`` in the second cycle after reset),
and only the logic that reads those ports masks the difference, so a proof
of the module alone cannot pass. The two reasons were checked by reading
the mutated lines and every reader of the mutated signals, the bound
checkers and the ``emem_vpu`` unit testbench included.

Run outside ``make mutants`` on the mutant of M27, which the
``engine_ctrl`` test kills, the same eqy configuration found no proof
within 10 induction steps and reported FAIL after 946 s, so the check does
not pass a mutant that changes the module. Within ``make mutants`` that
run would have met the 900 s limit, which fails the run as well.

The following table gives the result of one run of
``nice -n 10 env LBP_JOBS=2 make mutants`` on commit 31abd6b, on the
shared development machine (8 cores under a load average of 14 to 22),
with the build cache that an earlier run had filled.

==============================  ====  ============
Result                          Rows  Rows listed
==============================  ====  ============
Killed                          27
Proved equivalent by eqy        1     M28
Waived                          2     M18, M31
Survived without a waiver       0
Build error                     0
Line gone                       0
==============================  ====  ============

The run passed in 614 s of wall time and 452 s of CPU time
(``/usr/bin/time``), and 871 of its 877 C++ compiles hit the cache. The
eqy proof of M28 took 23 s (19 s of CPU time). The earlier run of the
same command, started with an empty cache under a load average of 16 to
40, gave the same result in 2,632 s of wall time and 1,380 s of CPU time.

lbp_osd's share of mutants, M33 to M35, was drawn once on commit b6cde78
with ``python3 dv/mutants/draw.py osd_share lbp_osd=osd_seq:3`` and is held
back from the table, and so from ``make mutants`` and CI. M35, the reset
value of ``first_sw0_q``, survives the osd_seq test. It is believed
equivalent, but no eqy proof of it fits in memory yet, and a waiver would
be a third beside M18 and M31, over the limit of two. The share joins the
table once M35 is proved. Runs of eqy on the selector by hand, under a
memory cap of 4.5 GB, did not prove it: the configuration of ``apply.py``
stopped at the cap in the fifth induction step, and a partition holding
the tags and every reader of them failed k-induction at depth 8 from an
unreachable state and gave no result from PDR after 23 minutes.

The eqy check of ``apply.py`` cannot fail on a register whose only
difference is its reset value. Its configuration (one merged partition,
the sat strategy, depth 10) passed a one-register module whose reset value
is 0 in the original and 1 in the copy, while the sby strategy (smtbmc
with Yices) failed the same pair, as it should. The eqy PASS of M28 is
therefore no proof. The reason of M28, a sign fill truncated to STEP_W
bits, holds by reading the line, so M28 stands as a row without a kill or
a valid proof beside the two waivers. A sound configuration, the sby
strategy with eqy's own partitions, proved 81 of the 2,284 partitions of
lbp_sol_select in about 2 minutes with 6 jobs under load, far beyond the
900 s limit of ``apply.py`` for the whole module, and it has not been run
to the end.

11. CI Time
===========

``bash .ci/run`` runs ``make lint`` and ``make elab`` together, then
``make test``, ``make coverage`` on the data of that ``make test``,
``make formal`` and ``make mutants``, and prints the wall and CPU time of
each target. The following measures keep it short:

- Every Verilator build compiles its C++ through ccache, with the cache in
  ``build/ccache``, and ``.ci/run`` installs ccache when it is missing.
  The unit testbenches share the objects of Verilator's run-time library,
  the further seeds of a unit test reuse its build, and a mutant copy
  compiles again only the files that its changed line alters.
- The small top-level testbench is compiled at -O1 instead of the default
  -Os, and the unit testbenches at -O0. The large top-level testbench and
  the ``emem_vpu`` unit testbench are compiled at -O0 by their file lists.
- Mutants are built with the flags of ``make test``, coverage counters
  included, so that their unchanged files hit the cache.
- ``dv/model/compiler.py`` keeps every table that it compiles in
  ``build/tables`` when ``LBP_TABLE_CACHE`` names that folder, which
  ``run_tests.sh`` does. A table is named by a hash of the compiler's
  arguments and of the model sources, and a second case that needs it
  reads it, or waits while another job compiles it. A case and its layered
  variant use one table, as do the cases of the ``single_error``,
  ``framing`` and ``framing_one_beat`` families. The generated case
  directories are the same with and without the cache.
- ``run_tests.sh`` starts the two top-level builds beside the unit tests
  and the longest jobs first, by the CPU time of each job in the last run
  (``build/job_seconds.txt``) or else in ``dv/tests/job_seconds.txt``. It
  runs as many jobs at once as the machine has cores, at most one for each
  1.5 GB of available memory, and each top-level build uses the same
  number of compile jobs.

The time of CI was measured on commit 584c50c by
``env -i PATH=$PATH HOME=$(mktemp -d) CI=true /usr/bin/time -v bash .ci/run``
on a clean clone, in two runs. The eight-core run had the machine to
itself, because the layout jobs on it were stopped (SIGSTOP) for the run.
The two-core run was confined to two cores by a cpuset that no other
process used, while the other six cores ran layout jobs. The wall and CPU
time of each target, as ``.ci/run`` prints them, and of the whole run, as
``/usr/bin/time`` gives it, are listed in the following table.

================  ==============  ==============  ==============  ==============
Target            8 cores, wall   8 cores, CPU    2 cores, wall   2 cores, CPU
================  ==============  ==============  ==============  ==============
make lint elab    166 s           352 s           162 s           306 s
make test         1,131 s         8,728 s         4,208 s         8,269 s
make coverage     5 s             5 s             5 s             5 s
make formal       216 s           657 s           335 s           659 s
make mutants      170 s           793 s           334 s           641 s
bash .ci/run      28.2 min        10,538 s        84.1 min        9,883 s
================  ==============  ==============  ==============  ==============

Both runs passed, with 147 tests passed and none failed, 27 mutants killed
and the 2 waived ones surviving. The eight-core run meets the aim of 30
minutes, and the two-core run does not.

The same command on a clean clone of commit 9ca045a, the release CI run
whose figures sections 8.2 and 10 quote where they name it, passed in 82.2
minutes with 10,135 s of CPU time, on eight cores shared with layout,
synthesis and gate-level runs. It gave lint and elab 224 s, ``make test``
4,331 s (146 tests passed and none failed), ``make coverage`` 4 s,
``make formal`` 190 s (42 tasks passed) and ``make mutants`` 178 s (27
killed, M28 proved equivalent by eqy, M18 and M31 waived). Because of the
load, its times are not comparable with those of the table.

The same command on a clean clone of commit 955809e passed in 28.2 minutes
with 5,734 s of CPU time, on eight cores shared with two syntheses and
``make regress-long``. It gave lint and elab 188 s, ``make test`` 1,148 s
(150 tests passed and none failed), ``make coverage`` 3 s, ``make formal``
263 s (every task passed) and ``make mutants`` 88 s (26 killed, one proved
equivalent by eqy, two waived, none surviving, of the 29 rows). The same command
on a clean clone of commit 038d200, which adds the three-sweep column
selector and a coverage exclusion, passed in 19.6 minutes beside two
layout runs, with lint and elab 105 s, ``make test`` 721 s (150 tests
passed and none failed), ``make coverage`` 4 s, ``make formal`` 250 s and
``make mutants`` 94 s with the same outcome. The whole run was not
repeated on two cores. The tests added since commit 584c50c
were timed alone on two cores (``taskset``) on the same RTL, as listed in
the following table.

===================================================  ==========  ==========
Test (two cores)                                     Wall        CPU
===================================================  ==========  ==========
osd_core, seed baseline, with its build and vectors  88 s        88 s
osd_select, seed baseline, with its build            34 s        34 s
lbp_lfsr_lanes_gamma_after_load (``make formal``)    197 s       197 s
===================================================  ==========  ==========

``make test`` runs each of the two unit tests with three seeds on one
build, and osd_select also at the large build.

With the post-processor in lbp_top, ``bash .ci/run`` on a clean clone of
commit 4fe7f99 with an empty HOME passed in 24.8 minutes on eight cores,
beside a layout run for its first 10 minutes: lint and elab 152 s,
``make test`` 913 s and 6,626 CPU seconds (198 tests passed and none
failed), ``make coverage`` 4 s, ``make formal`` 240 s (every task passed)
and ``make mutants`` 181 s (26 killed, M28 reported equivalent by eqy, two
waived, of the 29 rows; section 10.5 explains why the eqy verdict is no
proof). The run was not repeated on two cores. ``make test`` alone needs
at least 55 minutes there by its CPU time.

On the RTL in which every unit forms its terms from its neighbours'
registers (Microarchitecture, section 6.7), ``bash .ci/run`` on a clean
clone of commit 842487a with an empty HOME passed in 31.5 minutes on
eight cores shared with two layout streams and other runs: lint and elab
174 s, ``make test`` 1,309 s and 6,301 CPU seconds (199 tests passed and
none failed), ``make coverage`` 4 s (99.8% of lines and branches),
``make formal`` 230 s (every task passed) and ``make mutants`` 169 s (26
killed, M28 reported equivalent by eqy, two waived). It was not run on two
cores.

``bash .ci/run`` on a clean clone of commit a372d1a with an empty HOME
passed in 24.5 minutes on eight cores shared with two layout runs and a
synthesis run: lint and elab 123 s, ``make test`` 961 s and 5,937 CPU
seconds (199 tests passed and none failed), ``make coverage`` 4 s
(3,096 of 3,101 lines and 1,286 of 1,289 branches, section 10.2),
``make formal`` 236 s (every task passed) and ``make mutants`` 143 s
(26 killed, M28 reported equivalent by eqy, two waived). Its peak resident
memory was 3.3 GB. It was not run on two cores.

12. Open Items
==============

The following table lists what is not checked, or is checked only in
part, and why.

=========================================  ====================================================
Item                                       Reason
=========================================  ====================================================
Watchdog abort (code 2)                    A legal table holds a read for at most 69 cycles,
                                           so no top-level case can raise it. The engine_ctrl
                                           unit test forces a 129-cycle hazard, and the host
                                           unit test ends a job with code 2 from its stand-in
                                           engine
OUT and route queues above their bound     Only a row group longer than 32 addresses, which
                                           breaks the specification's rule, takes them past
                                           34 and 36 segments. No case loads such a table,
                                           and only the 64-entry depth is asserted for it
                                           (section 10.4)
Random codes with every row of weight 32   Met with one cycle of margin: the ``w32c12`` code
and every column of weight 12              takes 127 cycles in RTL (``make perf``), because its
                                           groups stay 5 segments long under the plane rule
                                           and only the repacked wrap hold is shorter
                                           (section 6.4)
Converged decision after an early go       Fixed in the scheduler (section 5.5 of the Lynton-BPD
in layered order                           Microarchitecture) and proved (lbp_converged_sched).
                                           The layered_short_section case of the engine_ctrl
                                           unit test failed on the RTL before the fix. The
                                           layered_short cases
                                           make such early starts from the ports and pass, the
                                           tightest with the end of i + 1 leaving TF in the
                                           cycle in which that of i reaches the checker. No run
                                           of the cycle model has it leave earlier, so the
                                           fault is not shown from the ports (section 3.4)
Message store read at an address with      Not an RTL fault. Such an address reads no posterior
no valid slot                              entry, so its store read of i + 1 can pass HZ before
                                           the write of i lands, and in the first window after
                                           reset it can return a word never written. Its R is
                                           never used and its write stores zeros (section 5.3
                                           of the Lynton-BPD Microarchitecture).
                                           a_read_after_write exempts a segment with no valid
                                           slot, and a_r_rx_range checks valid slots only,
                                           after layered_padded_address had failed on both (the
                                           second with seed name birch). That the R is unused
                                           is checked by a_padding_invalid_rx,
                                           a_padding_no_write_back, a_empty_segment_row_kept,
                                           a_empty_segment_row_start and a_invalid_slot_r_zero
                                           in the checkers of lbp_edge_mem and lbp_cnp_array.
                                           Each fired on a one-line fault in a copy of the RTL
Same-cycle order of PUSH and job start,    Not placeable from the ports (section 3.5). The
SWAP and window boundary                   outcomes are checked, not the order
Next capture waits for a held record       Internal, and seen only as records that stay in
                                           order under held and stalled sinks
Load cases on the large build              Run by ``make loads-large``, not by ``make test``,
                                           because each takes several minutes of simulation
                                           (section 3.7)
Table words at window columns              Seen in the records only when the decoded solution
                                           sets the column (section 3.7)
Formal proofs not closed                   The syndrome checker at 8 lanes, passes cut short by
                                           a stop, the evaluation pass abort and the commit
                                           unit's observable read copies (section 8.3)
Bounded waits in simulation                The checkers claim the fair-partner bounds of
                                           lbp_loader, lbp_host and lbp_commit only over waits
                                           in which the partner's READY stayed low for at most
                                           three cycles in a row. Nothing is assumed about the
                                           cycles before the wait, where the proofs assume
                                           fairness from reset (section 8.2)
Post-processor in the long runs            The 40 seeds of ``make regress-long`` and the chunks
                                           of ``make accuracy-rtl`` with the post-processor
                                           have not yet run on the RTL that contains it
                                           (sections 3.6 and 5.1)
lbp_osd's share of mutants                 Held back until M35 is proved equivalent
                                           (section 10.5)
=========================================  ====================================================
