# Lynton-BPD

Lynton-BPD is a real-time belief-propagation syndrome decoder for quantum
LDPC codes. Detector rounds arrive on AXI4-Stream, the block decodes
sliding windows with 8-bit normalized min-sum over a code table loaded at
run time, and it returns one record of logical-observable flips per window.
The RTL is Verilog-2005 and the testbench SystemVerilog.

```
               AXI4-Lite                 AXI4 read
                   |                         |
              +----+-----+             +-----+-----+      +-------------+
    irq <-----| lbp_host |-- load ---->| lbp_loader|----->|lbp_ctx_store|
              +----+-----+             +-----------+      | active and  |
                   | job, settings                        | shadow      |
                   v                                      +------+------+
  syndrome   +------------+  window  +--------------+  segments  |
  stream --->| lbp_ingest |--------->| lbp_leg_ctrl |<-----------+
             +------------+          |  lbp_sched   |-------------------+
                   ^                 +------+-------+     window end    |
                   |                        | issue                     |
                   |     +-------------+----+-------+---------------+   |
                   |     |lbp_edge_mem | lbp_vpu    | lbp_cnp_array |   |
                   |     +-------------+-+--------+-+---------------+   |
                   |                     | bits   | candidates          |
                   | fold   +------------v---+  +-v--------------+      |
                   +--------| lbp_synd_check |  | lbp_sol_select |      |
                            +----------------+  +-------+--------+      |
                                                        | best          |
                              +-------------------------v-+             |
                              |        lbp_commit         |<------------+
                              +-------------+-------------+
                                            |
                                            v
                                      result stream
```

The boxes are the unit instances of `rtl/lbp_top.v`, named by module
(`u_host` is lbp_host, and so on), with lbp_leg_ctrl and lbp_sched in one
box. The arrows are the main data paths. The reset synchronizer
`u_rst_sync` is not drawn.

## Features

- Two builds from one source: large (4,096 variables, 1,024 checks,
  32 lanes, 256 edges a cycle) and small (1,024 variables, 256 checks,
  8 lanes, 64 edges a cycle), selected by `rtl/lbp_large.f` or
  `rtl/lbp_small.f`.
- Syndrome ingest of rounds of any width up to the window size, with a
  64-beat ring, sliding windows with commit and buffer regions, and the
  fold of committed corrections into the next window.
- Normalized min-sum with 8-bit messages, 12-bit posteriors and
  round-half-away-from-zero arithmetic as the specification fixes it.
- Layered iterations with layers set by the table, interleaved without a
  drain at layer boundaries or at the iteration wrap, and a posterior
  interlock that holds a read only for a write of an earlier layer.
  Flooding iterations as the second order.
- Up to 16 legs a window with per-leg caps, memory strengths from
  per-window LFSR lanes, and selection of the lightest satisfying solution.
- Observable flips from a per-variable observable mask, and an optional
  solution dump.
- Code tables loaded over AXI4 into a shadow context with CRC-32 and limit
  checks, swapped at a window boundary.
- AXI4-Lite registers, a 4-entry job queue, level interrupt, sticky error
  status and per-job statistics.
- A localized ordered-statistics (OSD) post-processor for windows that no
  leg solves. It marks the variables of the unsatisfied checks and their
  neighbours, takes up to 64 of them by flip cost as local columns, solves
  the local GF(2) system for OSD-0 and an order-1 sweep, and ranks the
  lightest correction against the best candidate of the legs. DEC_OSD sets
  it up, the record's OSD field gives its outcome, and STAT_OSD_RUN and
  STAT_OSD_SAT count the windows it ran on and solved. It is disabled at
  reset, and while it is disabled the block decodes as release 1.0 did,
  record for record (Lynton-BPD Interface Specification, section 9).

The block is specified in the Lynton-BPD Interface Specification
(`doc/interface.rst`). Its units are described in the Lynton-BPD
Microarchitecture (`doc/microarchitecture.rst`), the faults found by the
review of the plan in the Lynton-BPD Design Review
(`doc/design_review.rst`) and the tests in the Lynton-BPD Verification
Plan (`doc/verification.rst`). Software includes the register header
`sw/include/lbp_regs.h`.

## Building and testing

The following tools must be on `PATH`. The versions are those installed
on the development machine.

| Tool | Version | Used by |
|---|---|---|
| Verilator | 5.052 | `make lint`, `make test`, `make coverage`, `make mutants` |
| Verible (`verible-verilog-format`) | a head build, no release number | `make lint` |
| slang | 11.0.0 | `make lint` |
| Yosys with its built-in read_slang | 0.69 | `make elab`, `make formal`, `make synth` |
| SymbiYosys with Yices and Bitwuzla | 0.68, 2.7.0 and 0.8.2 | `make formal` |
| eqy (Yosys equivalence checker) | a head build (3bee46b), no release number | `make mutants` |
| GNU make, git, flock, ccache and GNU time (`/usr/bin/time`) | make 4.4.1, ccache 4.11.2 | every target and `.ci/run` |
| Python 3 with NumPy, SciPy and galois | 3.11, 2.4.6, 1.17.1 and 0.4.13 | the model, the case generator, the vectors of the osd_core unit test and `make perf` |
| OpenROAD flow scripts with the ASAP7 platform, in `$FLOW_HOME` | 26Q2 | `make synth`, `make pnr`, `make gls` |
| Icarus Verilog | 13.0 | `make gls` |

The EDA tools and the OpenROAD flow are expected on the machine, and
`.ci/run` and the scripts stop with a message naming a tool that is
missing. `.ci/run` installs ccache and GNU time with apt-get where they are
missing and the Python packages with pip, which can also be done by hand
(as root):

```
apt-get update && apt-get install -y ccache time
python3 -m pip install numpy scipy galois
```

The make targets are listed below. Every target writes under `build/`,
and `make clean` removes it.

```
make lint          # Verible format check, then Verilator -Wall and slang on both builds
                   # and on each post-processor block (rtl/core/lbp_osd_*.v) alone
make elab          # Yosys elaboration checks on both builds
make test          # unit, model and top-level tests, both orders, both builds
make test-unit     # the unit testbenches of dv/unit only
make test-model    # the self-check of the Python model only
make test-top      # the top-level cases and the short performance runs only
make coverage      # make test, then line, branch and cover point figures
make formal        # SymbiYosys proofs at small sizes
make mutants       # the deliberate one-line test bugs of dv/mutants/mutants.csv
make perf          # throughput and latency at the large build's maximum size
make perf-short    # the short form of make perf (make test runs it without w32c12 and qcnohint)
make perf-model    # the compiler's cycle figures and hold model check, no RTL
make accuracy      # fixed-point against float64 model, 20,000 jobs a rate
make accuracy-rtl  # 500 of the accuracy jobs a rate through the RTL
make regress-long  # 200 random regression seeds, about 4,800 windows, and 40 with the post-processor
make loads-large   # the load and observable cases at the large build's size
make engine-large  # the engine control unit test at the large build's size
make lengths       # compiled table lengths at the weight limits
make synth         # ORFS synthesis and slow-corner timing
make pnr           # ORFS placement and routing, unit by unit
make gls           # netlist reset from X and one top-level test on the netlist
```

`make test` prints one line for each failed test and a summary, and fails
when any test outside `dv/tests/known_failing.txt` fails. Logs are written
to `build/results/`. One top-level case of `dv/tests/top_cases.txt` is run
on its own with `bash dv/scripts/run_case.sh NAME [small|large]`, for
example `bash dv/scripts/run_case.sh zero_syndrome small` or
`bash dv/scripts/run_case.sh zero_syndrome:layered small` for the layered
order. The first case builds the top-level testbench of its build, which
takes several minutes, with as many compile jobs as `LBP_BUILD_JOBS` gives
(every core by default). `LBP_COVERAGE=0` builds it without coverage,
about four times faster (Verification Plan, section 10.1), and a later
`make test` then builds it again. One
unit test is run with `bash dv/scripts/run_unit.sh NAME`, where NAME is a
folder of `dv/unit`. When that folder holds a `generate.sh` (osd_core), the
script runs it after the build and before the testbench, to write the
test's inputs into the build folder.

The following variables limit the load that the targets put on a shared
machine.

| Variable | Default | Effect |
|---|---|---|
| `LBP_JOBS` | every core, at most one per 1.5 GB of free memory | Tests run at once by `make test` and its parts, and mutants by `make mutants` (4 for `make regress-long` and `make accuracy-rtl`) |
| `LBP_BUILD_JOBS` | `LBP_JOBS` in `make test`, every core in `run_case.sh` | Compile jobs of each top-level testbench build |
| `FORMAL_JOBS` | 3, or fewer on a machine of fewer cores | Proofs run at once by `make formal` |
| `SYNTH_JOBS`, `PNR_CORES` | 1 and 3 | Flows run at once by `make synth`, and cores of each `make pnr` run |
| `PERF_CODES` | `random,qc,w32,hgp,w32c12,qcnohint,osd` | Codes of `make perf`, `make perf-short` and `make perf-model` |
| `SYNTH_RUNS`, `PNR_RUNS` | the runs of Synthesis and Layout below | Runs of `make synth` and `make pnr`, for example `small:lbp_loader` |
| `PNR_STEP` | empty | `ports` stops every `make pnr` run after synthesis and its port-path check (see Layout) |
| `REGRESS_OSD_SEEDS`, `ACCURACY_OSD` | 40 and 1 | Seeds with the post-processor in `make regress-long`, and whether `make accuracy-rtl` runs its chunks with the post-processor as well (0 leaves either out) |

The test command used by continuous integration is `bash .ci/run`. It
installs the packages above and runs `make lint elab` (the two at once), `make test`,
`make coverage`, `make formal` and `make mutants`, printing the wall and
CPU time of each. It runs `make coverage` as `make -o test coverage`, so
that the coverage figures are read from the data that its `make test`
wrote and the simulations run once. `make test` includes the short form
of the performance run. `make perf`, `make perf-model`, `make accuracy`,
`make accuracy-rtl`, `make regress-long`, `make loads-large`,
`make engine-large`, `make lengths`, `make synth`, `make pnr` and
`make gls` run outside CI.
The last three need the OpenROAD flow in `$FLOW_HOME`, and `make gls`
needs Icarus Verilog and the netlist of
`make synth SYNTH_RUNS=small:lbp_top`.

## Measured results

The runs of the sign-off targets for release 1.0 are listed in the
following table, with their results and misses. The runs outside CI were
made on commit 8f7d15c, and the CI targets on commit 9ca045a. The RTL of
the two differs only in the removal of the register slice that no module
instantiated and in a narrower lint waiver, so no netlist differs. Later
commits changed the regression generator (one case added, run alone and
passed) and the documents.

| Make target | Commit | Result |
|---|---|---|
| `make lint` | 9ca045a | Passed: Verible format, Verilator -Wall and slang on both builds |
| `make elab` | 9ca045a | Passed on both builds |
| `make test` | 9ca045a | Passed: 146 tests passed, 0 failed, none listed as known failing (72 minutes beside layout and synthesis runs) |
| `make coverage` | 9ca045a | Passed: lines 2,104 of 2,104 (100.0%), branches 897 of 898 (99.9%), all 62 cover points hit (Verification Plan, section 10) |
| `make formal` | 9ca045a | Passed: 42 tasks of 22 task files, every one PASS (3 minutes) |
| `make mutants` | 9ca045a | Passed: 30 rows, 27 killed, 1 proved equivalent by eqy, 2 waived with their reasons, none surviving (3 minutes) |
| `make perf` | 8f7d15c | Passed, every code in one run, figures below (78 minutes) |
| `make accuracy` | 8f7d15c | Passed in both orders, counts below. Run as its command with `--workers 3` instead of every core, which does not change the counts (36 minutes) |
| `make accuracy-rtl` | 8f7d15c | Passed, 12 of 12 cases in both orders, every record matched the model (flooding 9, 42 and 102 failed jobs, layered 7, 30 and 76) (23 minutes) |
| `make regress-long` | 8f7d15c | Failed: 199 of 200 cases passed over 4,985 windows (54 minutes). Seed long_small_flooding_038 failed in its generator, which is fixed since, and the seed now passes as a named case of `make test` (Known issues) |
| `make synth` | 8f7d15c | Missed: every path of the small build meets 450 MHz (worst 224.4 ps), and every large unit but lbp_vpu, whose unit run misses by 204.7 ps on the path from its input port `sch_valid_out` through the OUT queue's read enable to the queue's bypass flip-flops (2,049 failing endpoints, the 2,048 bypass data bits and the bypass hit flag). A whole large-build run, which would have timed this path in context, did not finish (see Synthesis, 2 hours 23 minutes with `SYNTH_JOBS=1`) |
| `make pnr` | several | Missed: twelve runs signed off, and lbp_leg_ctrl, lbp_commit, lbp_edge_mem and lbp_ctx_store not (each run is in the table of `make pnr` runs below) |
| `make gls` | 8f7d15c | Passed on the netlist of this `make synth` run: from X, every control output known out of reset; fold_job's 8 records matched the model (38 minutes, at most 7.9 GB) |

The times are wall times on a shared machine of 8 cores.

Since release 1.0 the OUT pop of the engine has moved onto registered
copies of an early OUT valid, with one OUT queue per plane, lbp_vpu and
lbp_sched have lost their unused ports and registers, the memory-strength
lanes share their LFSRs, the compiler places circulant codes evenly and
spreads the rows of other codes by a tabu search, and the
post-processor has been specified, modelled, written and wired into
lbp_top in both builds, and every unit forms the terms that it takes from
other units from their registers, so that no unit has a path from an
input port to an output port (Lynton-BPD Microarchitecture, section 6.7).
The runs made since are listed in the following table. Each names its
commit. The post-processor was wired into lbp_top at commit 2e9a623, and
the port-path change is commit 91d0e70.

| Make target | Commit | Result |
|---|---|---|
| `bash .ci/run` (`make lint elab test coverage formal mutants`) | 955809e | Passed in 28.2 minutes beside two syntheses and a regression: 150 tests passed, 0 failed, coverage passed, every formal task passed, mutants 26 killed, 1 proved equivalent, 2 waived, none surviving (Verification Plan, section 11) |
| `bash .ci/run` | 038d200 | Passed in 19.6 minutes beside two layout runs, with the same counts |
| `bash .ci/run` | 4fe7f99 | Passed in 24.8 minutes with an empty HOME on a clean clone, beside a layout run for its first 10 minutes: lint and elab 152 s, `make test` 198 passed and 0 failed in 913 s, coverage 99.8% of lines and branches with every cover point hit or waived, `make formal` 240 s, `make mutants` 181 s (26 killed, M28 reported equivalent by eqy, 2 waived; see Known issues on the eqy check). Later commits change documents and `dv/tests/job_seconds.txt` only |
| `bash .ci/run` | eb006b0, 75e6581 | Failed. On eb006b0 `make test` failed in three case generators whose checks no longer held on the tables of the plane search (osd_equal_keys in both orders and unsatisfiable), fixed by new seeds on 75e6581 (Verification Plan, section 3.10). On 75e6581 `make coverage` failed on two exclusions whose lines had moved and three cover points of the large build's selector checker, fixed on 4fe7f99 |
| `make test` | d9ba71f | Passed on a clean clone with `LBP_JOBS=3`: 198 passed, 0 failed (44 minutes beside layout and synthesis runs) |
| `make mutants` | 75e6581 | Passed with `LBP_JOBS=2` (629 s) |
| `make regress-long` | 955809e | Passed: 200 of 200 cases over 5,012 windows (24 minutes) |
| `make synth SYNTH_RUNS=large:lbp_top` | 955809e | Met: the whole large build, 3,009,636 cells, 222,174 flip-flops, 615 macros, 539,860 um2, worst setup slack 176.2 ps (see Synthesis, about 60 minutes) |
| `make synth SYNTH_RUNS=large:lbp_vpu` | 955809e | Met: 2,489,640 cells, 166,058 flip-flops, 32 macros, 288,547 um2, worst setup slack 206.3 ps (see Synthesis, about 35 minutes) |
| `make synth SYNTH_RUNS="small:lbp_leg_ctrl large:lbp_leg_ctrl"` | c566c3d | Met 450 MHz with 619.4 ps (small) and 596.7 ps (large): 25,036 cells small and 24,910 large, down from 46,325 and 47,064 on commit c9b730f (Lynton-BPD Microarchitecture, section 6.3) |
| `make accuracy` (its command with `--workers 2`) | 1d3a1eb | Passed in both orders, for BP alone and for BP with the post-processor, counts below (43 minutes) |
| `make perf` with `PERF_CODES=qcnohint` | ed17a6c | Passed: the table of large_phenom_qc, compiled without hints, in both orders, figures below (13 minutes, of which 9 for the build of the large testbench) |
| `make perf-model` | 7683d05 | Passed, with the tabu plane search: model periods of 120 (random), 96 (qc), 119 (w32), 96 (hgp), 127 (w32c12) and 96 (qcnohint) cycles, L_IT 113, 96, 113, 96, 120 and 96, the same as before it. Rows above ceil(w / 8) fell from 80 to 68 in the random code and stayed at 535 (w32) and 754 (w32c12) (Verification Plan, section 6.4) |
| `make perf` with `PERF_CODES=random,w32c12` | 1aa14ec | Passed on the tables of the plane search, both orders, 16 iterations: layered mean and worst 120 and 120 cycles, latency 2,209 (random), 127 and 127, latency 2,333 (w32c12), flooding 151 and 158 cycles, latency 2,674 and 2,798, the same figures as on the earlier tables (22 minutes with the build of the large testbench). The w32 table compiles word for word as before, so it was not run |
| `make test-model` | 7683d05, 1aa14ec, 11ba314 | Passed: 33 self-checks, among them general_window_placed_evenly |
| `bash dv/scripts/run_case.sh NAME small` | 7683d05 | Passed, each run alone on a testbench built with `LBP_COVERAGE=0`: zero_syndrome, backpressure, fold_job, phenom_random_sparse, weight_limit_rows, layered_shared_rows, zero_syndrome:layered, phenom_random_a:layered and bank_conflict_abort |
| `bash dv/scripts/run_case.sh NAME small` | 1aa14ec, dd9809a (same tables) | Passed, each run alone on the same testbench: conflict_commit_section, layered_boundary_read, layered_boundary_wrap, shared_variable_group, swap_in_flight, ring_wait_latency, failed_load_then_smaller, framing_lost_tlast and reset_in_decode |
| `bash dv/scripts/run_case.sh NAME large` | 7683d05, 1aa14ec | Passed, each run alone on a testbench built with `LBP_COVERAGE=0`: large_phenom_random (7683d05, 19 minutes with the build) and large_smoke (1aa14ec) |
| `bash dv/scripts/run_case.sh NAME large` | 11ba314 | Passed on the testbench of the `make perf` run above: large_phenom_random:layered and large_smoke:layered |
| `make perf PERF_CODES=osd` | d9ba71f | Passed in both orders: 1,475 cycles added by the post-processor (bound 2,048), and the same latency for a converging window with ENABLE clear and set (17 minutes with the build of the large testbench) |
| `make synth SYNTH_RUNS="large:lbp_vpu large:lbp_sched small:lbp_sched"` | a8b3a17 | Met 450 MHz at the slow corner before placement: large lbp_vpu 2,707,037 cells, 167,015 flip-flops, 32 macros, 309,449 um2, +131.6 ps; lbp_sched 6,932 cells, +453.7 ps in both builds (40 minutes, at most 8.9 GB) |
| `make synth SYNTH_RUNS="small:lbp_osd:part"` and `SYNTH_RUNS="large:lbp_osd:part"` | copy of af5b3af, with the seven modules of lbp_osd added to the file lists | Met 450 MHz at the slow corner: 77,484 cells, 13,641 flip-flops and +263.5 ps (small), 102,012 cells, 17,315 flip-flops and +332.7 ps (large), over the specification's limit of 100,000 cells (Lynton-BPD Microarchitecture, section 8.11) |
| `bash dv/scripts/run_case.sh osd_large large` | a8b3a17 | Passed on a testbench built with `LBP_COVERAGE=0`, every record matched the model (RTL of d9ba71f) |
| `bash dv/scripts/run_unit.sh engine_ctrl` | fd03235 | Passed on the baseline seed |
| `bash dv/scripts/run_unit.sh osd_seq` | d9ba71f | Passed |
| `bash dv/scripts/run_unit.sh emem_vpu baseline marks` | d9ba71f | Passed: the marks variant, taken out of `dv/tests/known_failing.txt` |
| `bash dv/scripts/run_case.sh NAME small` | d9ba71f | Passed, each run on a testbench built with `LBP_COVERAGE=0`, every record matched the bit-exact model: the 44 small cases of the post-processor, that is osd_solves, osd_chain_marks, osd_cheap_radius2, osd_uncovered_row, osd_weight_one_leg, osd_weight_two_legs, osd_equal_keys, osd_radius_one_two, osd_order_one, osd_inconsistent, osd_skipped, osd_zero_syndrome, osd_unsatisfiable, osd_row_weight_1_32, osd_backpressure_dump, osd_swap_running, osd_reset_steps, osd_bank_conflict, osd_framing and osd_settings_mid_job in both orders, and regress_small_flooding_osd_juniper, regress_small_flooding_osd_larch, regress_small_layered_osd_juniper and regress_small_layered_osd_larch. All 44 were taken out of `dv/tests/known_failing.txt` |
| `make mutants` | 3fe45fe | Passed on the RTL of the port-path change: 26 killed, M28 reported equivalent by eqy, 2 waived, none surviving (503 s, `LBP_JOBS=4`) |
| `make test` | 3fe45fe | 183 passed and 15 failed with `LBP_JOBS=4` beside layout runs (1,136 s). The 13 large-build tests failed because the large testbench did not build on a machine without ccache (fixed in commit 520e83e), and two small cases because `run_top.sh` was edited while they ran. All 15 passed when run again alone on the same RTL (the 11 cases with `run_case.sh`, the four short performance runs with `dv.model.perf --form short`) |
| Port traces of 35 top-level cases, `LBP_PORT_TRACE` | 96fcd6b and 91d0e70 | Identical, line for line, in every case (33 small cases in both orders, among them the stall-heavy layered, conflict, swap, load, reset, statistics and post-processor cases, and large_smoke in both orders): the port-path change moves no port event by a cycle |
| `make perf` | 91d0e70 | Passed, every code in one run, with the same iteration and latency figures as release 1.0 and 1,466 cycles added by the post-processor on the current `osd` table (59 minutes beside layout runs) |
| `make synth SYNTH_RUNS="large:lbp_vpu large:lbp_edge_mem large:lbp_ctx_store large:lbp_osd"` and `SYNTH_RUNS="large:lbp_sched large:lbp_synd_check large:lbp_leg_ctrl large:lbp_sol_select large:lbp_host large:lbp_ingest large:lbp_commit"` | 91d0e70 | Met 450 MHz at the slow corner before placement in every unit whose RTL the port-path change touched, with no input-to-output path (see Synthesis). The port check of lbp_vpu, stopped with the earlier script, was run again alone with the script of commit d174594 (6.5 minutes at 8.6 GB) |
| `make synth SYNTH_RUNS=small:lbp_top` | 9fde80e | Met 450 MHz at the slow corner before placement, the whole small build on the RTL of the port-path change: 912,594 cells, 82,889 flip-flops, 238 macros, 162,727 um2, worst setup slack 177.6 ps (see Synthesis, 15 minutes at most 3.3 GB) |
| `make synth SYNTH_RUNS="small:lbp_cnp_array small:lbp_osd small:lbp_vpu"` | 85dee7e | Met 450 MHz at the slow corner before placement, with 607.2, 370.3 and 331.1 ps, and no input-to-output path, `rst_n` timed for the check (see Synthesis, 13 minutes) |
| `make synth SYNTH_RUNS="large:lbp_sched large:lbp_loader large:lbp_host large:lbp_sol_select large:lbp_synd_check large:lbp_commit large:lbp_ingest large:lbp_leg_ctrl large:lbp_cnp_array large:lbp_edge_mem large:lbp_ctx_store large:lbp_osd"` | 83b070d | Met 450 MHz at the slow corner before placement, worst 206.7 ps (lbp_osd), and no input-to-output path but the permitted ones from `rst_n` (3 in lbp_host, 1 each in lbp_ingest and lbp_loader), `rst_n` timed for the check (27 minutes) |
| `make synth SYNTH_RUNS=large:lbp_vpu` | 085e151 | Met 450 MHz at the slow corner before placement with the figures of commit 91d0e70 (2,686,612 cells, 96.1 ps), and no input-to-output path, `rst_n` timed for the check (26 minutes) |
| `bash .ci/run` | 842487a | Passed in 31.5 minutes with an empty HOME on a clean clone, on eight cores shared with two layout streams: lint and elab 174 s, `make test` 199 passed and 0 failed in 1,309 s, coverage 99.8% of lines and branches, `make formal` 230 s, `make mutants` 169 s (26 killed, M28 reported equivalent by eqy, 2 waived). Later commits change documents only (Verification Plan, section 11) |
| `bash .ci/run` | a372d1a | Passed in 24.5 minutes with an empty HOME on a clean clone, beside two layout runs and a synthesis run: lint and elab 123 s, `make test` 199 passed and 0 failed in 961 s, coverage 3,096 of 3,101 lines and 1,286 of 1,289 branches, `make formal` 236 s, `make mutants` 143 s (26 killed, M28 reported equivalent by eqy, 2 waived). Later commits change documents only (Verification Plan, sections 10.2 and 11) |
| `bash .ci/run` | 0d7b8de | Passed in 45.8 minutes with an empty HOME on a clean clone, on eight cores shared with up to three layout runs: lint and elab 259 s, `make test` 199 passed and 0 failed in 1,823 s, coverage 3,096 of 3,101 lines and 1,286 of 1,289 branches, `make formal` 407 s, `make mutants` 227 s (26 killed, 1 equivalent, 2 waived). Later commits change the floorplan script of lbp_ctx_store and the README only |

The runs of `make pnr` are listed in the following table, by unit, with
the commit whose RTL each was made on. Earlier attempts whose commit is
not recorded are marked "earlier". The times are wall times.

| Make target | Commit | Result |
|---|---|---|
| `make pnr PNR_RUNS=small:lbp_sol_select` | 91d0e70 | Met under the port reference, after the port-path check passed (14 minutes on two cores, see Layout) |
| `make pnr PNR_RUNS=small:lbp_loader` | before 8f7d15c | Met from the clock port (75 minutes on one core). The script was edited while the flow ran, so it stopped after the flow without its summary, and the figures were read from the same reports by `syn/pnr_report.py` |
| `make pnr PNR_RUNS=small:lbp_loader` | a07a765 | Met under the port reference, after the port-path check passed (20 minutes on one core, see Layout) |
| Port-path check of small lbp_sched, with the per-output search of the earlier `syn/port_paths.tcl` | 96fcd6b | Failed: paths from `vpu_hazard_hz`, `osd_hold_hz`, `chk_iter_fail`, `chk_iter_id` and `ctx_desc_dec` |
| `make pnr PNR_STEP=ports PNR_RUNS=small:lbp_sched` | RTL of 96fcd6b, scripts of 3694976 | Failed, as it should before the port-path change: 5 paths, from `vpu_hazard_hz` to `sch_stall` and `sch_ctx_rd_tf` and from `ctx_desc_dec` to `sch_ctl_dec` (the worst path to each output) |
| `make pnr PNR_STEP=ports` | 06fa0be | Passed: every one of the 16 default runs read its constraints, and the 11 units of `lbp_top` among them had no input-to-output path but the 5 permitted ones from `rst_n` (3 in lbp_host, 1 each in lbp_ingest and lbp_loader). The 5 submodules of lbp_vpu are not searched (8 minutes on one core) |
| `make pnr PNR_RUNS=small:lbp_sched` | d0daae3 | Met (20 minutes) |
| `make pnr PNR_RUNS=small:lbp_sched` | 91d0e70 | Met under the port reference, after the port-path check found no path (18 minutes on two cores, see Layout) |
| `make pnr PNR_RUNS=small:lbp_host` | 91d0e70 | Met under the port reference, after the port-path check passed (31 minutes on two cores, see Layout) |
| `make pnr PNR_RUNS=small:lbp_vpu_sweep_position` | before 8f7d15c | Met from the clock port |
| `make pnr PNR_RUNS=small:lbp_vpu_sweep_position` | a07a765 | Met under the port reference, after its constraints read (6 minutes on one core, see Layout) |
| `make pnr PNR_RUNS=small:lbp_vpu_rx_slot` | 91d0e70 | Met under the virtual clock, after its constraints read (2 minutes on two cores, see Layout). An earlier run under the port reference did not read its constraints (OpenSTA Error 130 on the empty register list) |
| `make pnr PNR_RUNS=small:lbp_vpu_wx_bank` | 47bbb32 | Met under the virtual clock, after its constraints read (6 minutes on two cores, see Layout). An earlier run under the port reference did not read its constraints (OpenSTA Error 130 on the empty register list) |
| `make pnr PNR_RUNS="small:lbp_bogus small:lbp_vpu_wx_bank"` | 3694976 | Failed on the unknown top in synthesis, as it should. The WX bank select met with the figures of its 47bbb32 run, and the summary lists it alone |
| `make pnr PNR_RUNS=small:lbp_vpu_out_queue` | earlier | Met for the whole queue (512 bits, 8 tiles), before the queue was split by plane (82 minutes). An attempt from the clock port ran out of hold buffers (RSZ-0060, 1,083 hold endpoints on register-file write pins) |
| `make pnr PNR_RUNS=small:lbp_vpu_out_queue` | edc4eab | Met: one plane's OUT queue under the port reference (6 minutes on one core, see Layout) |
| `make pnr PNR_RUNS=reduced:lbp_vpu_plane` | before 8f7d15c | Met from the clock port (50 minutes on one core, at most 3.3 GB) |
| `make pnr PNR_RUNS=reduced:lbp_vpu_plane` | a07a765 | Met under the port reference, after its constraints read (30 minutes on one core, at most 3.3 GB, see Layout). A first run on the same commit was stopped in its floorplan to free memory for another run |
| `make pnr PNR_RUNS=small:lbp_synd_check` | 91d0e70 | Met under the port reference, after the port-path check passed (25 minutes on two cores, see Layout) |
| `make pnr PNR_RUNS=small:lbp_cnp_array` | earlier | Stopped: from the clock port its hold repair ran out of buffers (RSZ-0060) |
| `make pnr PNR_RUNS=small:lbp_cnp_array` | e39a7d4 | Met under the port reference (see Layout), resumed from the global routing of an earlier attempt whose detailed router was killed for memory. The detailed router then took 104 minutes on two cores, at most 7.3 GB |
| `make pnr PNR_RUNS=small:lbp_ingest` | 8f7d15c | Met with the port reference of commit 9ca045a (109 minutes on two cores). A first run from the clock port stopped in clock-tree synthesis, its hold repair out of buffers (RSZ-0060, -74 ps after 4,333 hold buffers) |
| `make pnr PNR_RUNS=small:lbp_ingest` | 91d0e70 | Met under the port reference, after the port-path check passed (see Layout). A first run went through placement, clock-tree synthesis and global routing in 7 minutes and was stopped for time in the first optimization pass of the detailed router (3,388 violations at 30%). The second resumed from that global routing on three cores, and its detailed router took 18 minutes at most 7.2 GB and left no violation |
| `make pnr PNR_RUNS=small:lbp_leg_ctrl` | earlier | Not finished: the attempts before the strength lanes were shared (46,629 cells) were killed for memory or stopped in the detailed router, which needed about 13 GB |
| `make pnr PNR_RUNS=small:lbp_leg_ctrl` | d0daae3 | Met with the shared strength lanes (51 minutes) |
| `make pnr PNR_RUNS=small:lbp_leg_ctrl` | 91d0e70 | Met under the port reference, after the port-path check passed (54 minutes on two cores, see Layout) |
| `make pnr PNR_RUNS=small:lbp_commit` | earlier | Four attempts stopped: in pin placement, in the hold repair of clock-tree synthesis from the clock port (RSZ-0060, 1,191 endpoints, -169 ps), and twice in the detailed router, killed for memory or stopped for time |
| `make pnr PNR_RUNS=small:lbp_commit` | 4b36b0e | Met in the sixth attempt. The fifth was stopped in the first pass of the detailed router with 2,845 violations. The sixth resumed from its global routing on four cores, and the detailed router took 50 minutes at most 12.9 GB and left no violation after its fifth pass |
| `make pnr PNR_RUNS=small:lbp_commit` | 91d0e70 | Met under the port reference, after the port-path check passed (see Layout). A first run went through placement, clock-tree synthesis and global routing in 14 minutes and was stopped for time in the first optimization pass of the detailed router (1,817 violations at 90%). The second resumed from that global routing on three cores, and its detailed router took 22 minutes at most 12.7 GB and left no violation |
| `make pnr PNR_RUNS=small:lbp_edge_mem` | earlier | Three attempts from the clock port stopped: in detailed placement beside its register files (DPL-0036, 2 um halo), in macro placement with a 15 um halo (MPL-0065, the halos did not fit the core), and, with an 8 um halo and a 30% core, in the hold repair of clock-tree synthesis (RSZ-0060, 5,460 endpoints, worst -244 ps) |
| `make pnr PNR_RUNS=small:lbp_edge_mem` | 8f7d15c | Not finished: with the port reference, through clock-tree synthesis and global routing with no setup or hold violation left after repair, then stopped in the detailed router for time |
| `make pnr PNR_RUNS=small:lbp_edge_mem` | c9b730f | Not finished. On four cores the detailed router was killed for memory at 15.8 GB beside other runs. Resumed from global routing on two cores, its first pass left 8,040 violations after 30 minutes at about 15.5 GB, and it was stopped in the second pass (6,000 violations) to free memory for synthesis. Resumed again from that global routing on three cores, the first pass again left 8,040 violations, and the flow was killed for memory at 16.3 GB in the second pass (6,000 violations at 30%) beside test runs. The lbp_edge_mem RTL of this commit is earlier than the current one |
| `make pnr PNR_RUNS=small:lbp_edge_mem` | 06fa0be | Met under the port reference, after the port-path check passed (see Layout): 55 minutes on three cores, of which 42 in the detailed router (4 of them held until a synthesis run had finished) at most 16.4 GB, whose passes left 8,122, 1,119, 794, 23, 2, 1, 1 and 0 violations |
| `make pnr PNR_RUNS=small:lbp_ctx_store` | earlier | Two attempts stopped: in the power grid (PDN-0179, a 1 um channel between two of its 199 macros, 2 um halo), and, with a 3 um halo and a 25% core (a 442 um die), in global placement after macro placement (50 minutes) and the power grid, because it could not finish in the time left |
| `make pnr PNR_RUNS=small:lbp_ctx_store` | a8b3a17 | Not finished: with the port reference, on two cores, through macro placement, global placement, clock-tree synthesis (3,171 hold endpoints repaired with 8,338 buffers, no setup violation) and global routing in about 80 minutes, then killed for memory at 13.5 GB at the start of the detailed router beside a CI run |
| `make pnr PNR_RUNS=small:lbp_ctx_store` | 06fa0be | Failed in global routing (GRT-0116): 4,546 overflows left after its 30 extra iterations (91 minutes, at most 3.2 GB). Clock-tree synthesis before it left 4 endpoints with setup violations, worst -117.3 ps at the output port `ctx_obs_mask[1108]`, on a path from an observable RAM's read data over a 742 ps wire (placement parasitics), and repaired the hold of 2,125 endpoints with 4,074 buffers. The port-path check passed (113 minutes in all on three cores) |
| `make pnr PNR_RUNS=small:lbp_ctx_store` with `CORE_UTILIZATION = 15` for lbp_ctx_store in `syn/config.mk` (a change not kept) | a372d1a | Stopped in global routing, after clock-tree synthesis had left 6 endpoints with setup violations, worst -389.2 ps at the output port `ctx_prior_sw1[420]` (a 570 um die, whose wires from the RAM outputs to the ports are longer than at 25%) |
| `make pnr PNR_RUNS=small:lbp_ctx_store` with the pins on M5 and M7 (top and bottom) and M4 and M6 (sides) for lbp_ctx_store in `syn/config.mk` (a change not kept) | 1f1d6d7 | Failed in global routing (GRT-0116) with 4,802 overflows left, 2,343 of them on M6, after clock-tree synthesis had left one setup violation of -88.6 ps at `ctx_obs_mask[3084]` (2 hours 48 minutes on three cores). Pin placement put 3,006 of the 4,096 `ctx_obs_mask` pins on the left edge, beside the two columns of register files that the macro placer had formed there |
| `make pnr PNR_RUNS=small:lbp_ctx_store` with a 30% core for lbp_ctx_store (a change not kept) | 1f1d6d7 | Failed in macro placement (MPL-0040, 12 minutes) |
| `make pnr PNR_RUNS=small:lbp_ctx_store` with the register files in rows along the bottom and top of the core, group by group (a floorplan script not kept), and the pins of the run before | 1f1d6d7 | Failed in global routing (GRT-0116) with 860 overflows left, all within 60 um of one spot of the bottom edge (x 340 to 400 um), where the observable write data runs along the rows. Clock-tree synthesis left no setup violation (worst 164.3 ps), but its hold repair stopped with 2,971 endpoints found and a worst hold slack of -183.0 ps at the write data of a segment RAM (RSZ-0064) (about 85 minutes on two cores) |
| `make pnr PNR_RUNS=small:lbp_ctx_store` | RTL of 1f1d6d7, settings of bd76c94 | Not finished. With the register files in rows column by column (`syn/ctx_store_macros.tcl`), clock-tree synthesis left no setup violation (worst 15.7 ps after repairing 2 endpoints) and repaired the hold of 3,883 endpoints with 7,873 buffers (worst 20.0 ps), and global routing ended with no overflow (63,608 nets, 26 minutes). The detailed router was killed for memory early in its first pass on three cores, at 10.6 GB beside the router of lbp_osd_select. On six cores it had 16.0 GB at the start of its first pass, with 3 GB left on the machine beside `bash .ci/run`, and was stopped. On two cores it failed early in its first pass (DRT-0255: no path for 5 nets in routing boxes of the top row of register files, x 127.7 to 131.7 um, y 422.9 to 434.9 um) after 28 minutes, at most 18.2 GB. That row sat 6 nm off the M4 track grid, so 6,450 of the 15,450 signal pins of the register files lay between two tracks. About 1 hour 50 minutes to the end of global routing on two and three cores |
| `make pnr PNR_RUNS=small:lbp_osd` | 1f1d6d7 | Not finished: the whole unit (77,987 cells after synthesis) passed placement, clock-tree synthesis (4 setup endpoints repaired, worst 28.6 ps after repair, 1,202 hold buffers) and global routing with no overflow (81,773 nets). The detailed router was killed for memory at 17.2 GB at 20% of its first pass, beside other runs, after it had grown from 8.6 GB at 10% (1 hour 42 minutes on two cores) |
| `make pnr PNR_RUNS=reduced:lbp_vpu` | 1f1d6d7 | Not finished: the whole unit at the reduced size (210,071 cells after synthesis) passed placement, clock-tree synthesis with no setup violation (worst 239.5 ps, 562 hold endpoints repaired) and global routing with no overflow (207,312 nets). The detailed router was killed for memory at 24.4 GB beside one other run of about 3 GB, after it had reached 19.1 GB at 10% of its first pass (2 hours 20 minutes on three cores) |
| `make pnr PNR_RUNS="small:lbp_osd_collect small:lbp_osd_metric small:lbp_osd_index"` | 1f1d6d7 | Met, each after its port-path check and with the sign-off checks of commit 0802741 (about 57, 16 and 12 minutes on two cores beside other runs, the detailed routers at most 3.5 GB) |
| `make pnr PNR_RUNS=small:lbp_osd_solve` | 1f1d6d7, with the 10% core of commit bd76c94 | Met with the sign-off checks of commit 0802741 (95 minutes on two cores beside other runs, the detailed router at most 7.5 GB). A first run with a 40% core failed in pin placement (PPL-0024, 4,316 pins for 2,564 positions), as did one of lbp_osd_eliminate (4,295 pins for 3,472) |
| `make pnr PNR_RUNS=small:lbp_osd_select` | 1f1d6d7 | Not finished: through global routing and the first pass of the detailed router (9,648 violations left, 12.5 GB). A first attempt was killed for memory beside other runs, the second was stopped in the second pass to free memory for lbp_ctx_store, and a third, on four cores, at 40% of its first pass (9.9 GB) to leave memory for lbp_osd_eliminate |
| `make pnr PNR_RUNS=small:lbp_osd_eliminate` | 1f1d6d7, with the 20% core of commit bd76c94 | Met with the sign-off checks of commit 0802741 (1 hour 49 minutes on two cores, of which its detailed router was held stopped for 40 minutes while lbp_ctx_store routed; the router at most 10.0 GB) |

No other run on the RTL that contains the post-processor is recorded.
In particular `make accuracy-rtl`, `make regress-long`, the whole large
build of `make synth` and `make gls` have not been run on it. The figures below are the requirements' targets and
what was measured against them.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Throughput | one layered iteration in at most 128 cycles at large size | RTL, layered order, mean and worst over a 16-iteration leg: 120 and 120 cycles on a random code at the limits, 119 and 119 on weight-32 rows over 4,096 columns, 127 and 127 on weight-32 rows with column weight 12 over 2,048 columns (`w32c12`) (random and `w32c12` again on the tables of the plane search, commit 1aa14ec), 96 and 96 on a windowed two-block code and on a windowed hypergraph-product code (32 layers each), 96 and 96 on the two-block code of large_phenom_qc compiled without hints (`qcnohint`, commit ed17a6c). The same figures for every code on commit 91d0e70: met | `make perf` |
| Latency | at most 2,400 cycles for one 16-iteration leg at large size | RTL, layered order: 2,209 cycles (random), 2,198 (weight 32), 2,333 (`w32c12`) (random and `w32c12` also on commit 1aa14ec), 1,814 (two-block), 1,814 (hypergraph product) and 1,814 (`qcnohint`, commit ed17a6c). The same figures for every code on commit 91d0e70: met | `make perf` |
| Accuracy | fixed-point failures at most 1.15 x float + 3, 20,000 instances at each of three rates | See the table below: met in both orders, for BP alone and for BP with the post-processor (model, commit 1d3a1eb) | `make accuracy` |
| Post-processor cycles | at most 2,048 cycles added to a window at large size, radius 2, order 16 (Lynton-BPD Interface Specification, section 9) | RTL, w32c12 table, radius 2, order 16, \|U\| = 52, \|L\| = 64, 441 local rows: 1,475 cycles added in each order (latency 1,903 with ENABLE set against 428 with it clear, one-iteration leg); a converging 16-iteration window takes 1,255 cycles (layered) and 1,451 (flooding) with ENABLE clear and set alike (commit d9ba71f), and 1,466 on the current table with 432 local rows, the converging window again 1,255 and 1,451 (commit 91d0e70): met | `make perf` |
| Clock | 450 MHz in ASAP7 | Slow corner, before placement: worst setup slack 224.4 ps (small build, whole, commit 8f7d15c), 176.2 ps (large build, whole, commit 955809e) and 206.3 ps (large lbp_vpu unit run, commit 955809e), and with the post-processor 131.6 ps (large lbp_vpu unit run, commit a8b3a17), +332.7 ps (large lbp_osd, copy of commit af5b3af), and on the current RTL 177.6 ps (small build, whole, commit 9fde80e), 96.1 ps (large lbp_vpu unit run, commit 91d0e70) and at least 206.7 ps in every other large unit synthesized again. The release run had missed by 204.7 ps in the large lbp_vpu unit run (see Synthesis). After placement and routing at the slow and fast corners: signed off in every layout run of the Layout section, but lbp_ctx_store and the column selector of lbp_osd have no signed-off layout on the current RTL, nor lbp_cnp_array on its own, and lbp_vpu and lbp_osd are laid out by their submodules only, and the whole large build has not been synthesized on it: partly met | `make synth`, `make pnr` |

The throughput and latency figures come from the full form of `make perf`
on the large build at 4,096 variables and 1,024 checks (768 checks for
the two weight-32 codes, over 2,048 columns for `w32c12`) and about 24,500
edges. For information, the same codes in flooding order take 151, 132,
151, 132 and 158 cycles an iteration (random, two-block, weight 32,
hypergraph product, `w32c12`) and 2,674, 2,354, 2,678, 2,354 and 2,798
cycles of latency, and `qcnohint` takes 132 and 2,354. The definitions,
the codes and the short form that `make test` runs (two iterations, with
its own bounds) are in the Verification Plan, section 7.

The accuracy counts of `make accuracy` (commit 1d3a1eb) are listed in
the following table. They come from the bit-exact Python model against
the float64 model on identical instances of the [[72,12,6]]
bivariate-bicycle code, by BP alone and by BP with the post-processor at
the reset values of DEC_OSD. The layered order uses one layer a row group.

| p = q | Flooding BP, fixed / float | Flooding BP+OSD, fixed / float | Layered BP, fixed / float | Layered BP+OSD, fixed / float |
|---|---|---|---|---|
| 0.010 | 456 / 451 | 324 / 333 | 268 / 264 | 244 / 240 |
| 0.015 | 1,499 / 1,499 | 1,114 / 1,134 | 1,004 / 1,003 | 900 / 907 |
| 0.020 | 3,557 / 3,527 | 2,629 / 2,614 | 2,648 / 2,625 | 2,283 / 2,291 |

## Synthesis

`make synth` synthesizes the small build whole and the large build unit by
unit with the OpenROAD flow on ASAP7 (Yosys with the slang front end), and
times the netlists with OpenSTA at the slow corner and 450 MHz (2,222 ps).
Arrays of 4,096 bits or more map to the platform's fakeram and
fakeregfile macros. In a unit run every port carries the SDC's 667 ps
input and output budget, and a whole run times every path between units
in context. Every unit run also runs `syn/port_paths.tcl` on its netlist,
which fails the run on a path from an input port to an output port of a
unit of `lbp_top` (see Layout). The default runs took 2 hours 23 minutes
with `SYNTH_JOBS=1` on a shared machine (commit 8f7d15c), the whole large
build about 60 minutes (commit 955809e) and the whole small build 15
minutes at most 3.3 GB (commit 9fde80e).

The results of `make synth` are listed in the following table. The rows
of commit 8f7d15c come from the release run of the default runs, and the
others from runs that `SYNTH_RUNS` names. The RTL of commits 9fde80e and
85dee7e is that of commit 91d0e70, the current RTL.

| Build | Run | Commit | Cells | Flip-flops | Macros | Area (um2) | Worst setup slack |
|---|---|---|---|---|---|---|---|
| Small | whole | 8f7d15c | 804,239 | 68,946 | 238 | 148,213 | 224.4 ps |
| Large | sum of the 12 unit runs | 8f7d15c | 3,036,018 | 223,918 | 615 | 542,291 | -204.7 ps |
| Large | lbp_vpu, the largest unit | 8f7d15c | 2,478,769 | 165,888 | 32 | 286,496 | -204.7 ps |
| Large | whole (`SYNTH_RUNS=large:lbp_top`) | 955809e | 3,009,636 | 222,174 | 615 | 539,860 | 176.2 ps |
| Large | lbp_vpu (`SYNTH_RUNS=large:lbp_vpu`) | 955809e | 2,489,640 | 166,058 | 32 | 288,547 | 206.3 ps |
| Small | whole (`SYNTH_RUNS=small:lbp_top`) | 9fde80e | 912,594 | 82,889 | 238 | 162,727 | 177.6 ps |

The negative slack of commit 8f7d15c is on a path from an input port of
lbp_vpu, `sch_valid_out`, that lbp_vpu no longer has (see Measured
results). In the whole large build of commit 955809e the worst path runs
from the sweep step register of lbp_vpu to the SW2 register of
lbp_sol_select, and the OUT queue paths have 1,208.4 ps. Per-unit figures
and the slack of every pipeline stage are in the Lynton-BPD
Microarchitecture, section 6.

The whole small build on the current RTL meets 450 MHz at the slow corner
before placement. Its worst path runs from a sweep register of lbp_vpu
(`upd_entry_sw1`) to the SW2 register of lbp_sol_select (177.6 ps), and
the worst within lbp_vpu ends at a posterior entry (282.6 ps). Its units
are listed in the following table, with the worst slack at the unit's
own endpoints.

| Unit | Cells | Flip-flops | Macros | Area (um2) | Worst setup slack |
|---|---|---|---|---|---|
| lbp_host | 9,619 | 1,927 | 0 | 1,438 | 901.8 ps |
| lbp_loader | 5,649 | 1,482 | 0 | 973 | 846.0 ps |
| lbp_ctx_store | 28,010 | 5,679 | 199 | 45,654 | 1065.2 ps |
| lbp_ingest | 20,337 | 3,206 | 1 | 2,984 | 868.3 ps |
| lbp_sched | 6,890 | 1,033 | 0 | 905 | 1246.6 ps |
| lbp_edge_mem | 22,874 | 4,904 | 24 | 9,688 | 1302.0 ps |
| lbp_vpu | 663,531 | 45,471 | 8 | 77,721 | 282.6 ps |
| lbp_cnp_array | 21,775 | 1,778 | 6 | 4,037 | 1020.0 ps |
| lbp_synd_check | 11,218 | 620 | 0 | 1,298 | 1348.8 ps |
| lbp_leg_ctrl | 25,374 | 726 | 0 | 3,182 | 805.7 ps |
| lbp_sol_select | 5,493 | 1,210 | 0 | 937 | 177.6 ps |
| lbp_commit | 14,314 | 1,210 | 0 | 2,028 | 1287.5 ps |
| lbp_osd | 77,505 | 13,641 | 0 | 11,882 | 327.4 ps |

The unit runs on the current RTL are listed in the following table. The
large runs are those of
`make synth SYNTH_RUNS="large:lbp_vpu large:lbp_edge_mem large:lbp_ctx_store large:lbp_osd"`
on commit 91d0e70, and the small ones those of
`make synth SYNTH_RUNS="small:lbp_cnp_array small:lbp_osd small:lbp_vpu"`
on commit 85dee7e. The last column gives the paths from an input port to
an output port that `syn/port_paths.tcl` found, with `rst_n` timed for
the check. In the large build it was run again by `make synth` on commit
83b070d for every unit but lbp_vpu and on commit 085e151 for lbp_vpu,
with the same timing figures.

| Build | Run | Cells | Flip-flops | Macros | Area (um2) | Worst setup slack | Input-to-output paths |
|---|---|---|---|---|---|---|---|
| Large | lbp_vpu | 2,686,612 | 168,295 | 32 | 306,427 | 96.1 ps | 0 |
| Large | lbp_edge_mem | 143,257 | 22,496 | 104 | 46,690 | 391.8 ps | 0 |
| Large | lbp_ctx_store | 55,525 | 11,849 | 457 | 160,681 | 938.9 ps | 0 |
| Large | lbp_osd | 101,739 | 17,315 | 0 | 15,349 | 206.7 ps | 0 |
| Small | lbp_vpu | 674,739 | 45,471 | 8 | 79,013 | 331.1 ps | 0 |
| Small | lbp_cnp_array | 22,424 | 1,778 | 6 | 4,112 | 607.2 ps | 0 |
| Small | lbp_osd | 77,987 | 13,641 | 0 | 11,913 | 370.3 ps | 0 |

The worst path of the large lbp_vpu runs from the sweep step register to
a posterior entry. The interlock terms at PC, which take the stall that
lbp_vpu forms itself, have 423.5 ps. lbp_osd is over the specification's
limit of 100,000 cells in the large build (Lynton-BPD Microarchitecture,
section 8.11). The whole large build has not been synthesized on the
current RTL.

## Layout

`make pnr` takes the small build through placement and routing unit by
unit with the stock OpenROAD flow on ASAP7, from the same `syn/config.mk`
and `syn/constraint.sdc` as `make synth`, to the final report at the slow
(WC) and fast (BC) corners and 450 MHz. The whole small build has 912,594
cells (see Synthesis), far past 40,000, so it is laid out unit by unit.
Every unit but lbp_vpu and lbp_osd is under 40,000 cells (see the tables
below) and is laid out as its own top at the small build's sizes, which
are those of the test chip.

lbp_vpu and lbp_osd are laid out by their submodules. Whole runs of both
pass placement, clock-tree synthesis and global routing, but their
detailed routers need more memory than the 24 GB of the machine they ran
on: the small lbp_osd (77,987 cells) was killed at 17.2 GB and the
reduced lbp_vpu (210,071 cells) at 24.4 GB, both early in the first pass
(see the runs of `make pnr` in Measured results). lbp_vpu cannot be
reduced below 40,000 cells without changing its structure, because its
64-position sweep alone has 97,087 cells at any size
(`make synth SYNTH_RUNS="reduced:lbp_vpu small:lbp_vpu_sweep"`, recorded
in commits ce4e624 and a971d82). Its runs are the posterior plane at the
reduced size (8 banks of 2 entries, with the bank ports, write-back and
sweep read of the small build), one sweep position, the OUT queue, one
read slot and one write select at the small size. Each of these is the
logic of section 6 of the Lynton-BPD Microarchitecture with its
small-build depth, and the reduced plane differs from the small one only
in its entry select (2 to 1 instead of 16 to 1). The OUT queue is laid
out at the width of one plane's queue inside lbp_vpu (64 bits, one
register-file tile), which `syn/config.mk` passes as its top parameters.
lbp_osd is laid out by its six blocks at the small size: the column
selector, the index writer, the row collector, the eliminator, the
solver and the metric. The selector is the largest, with 40,874 cells
after synthesis (`make synth` of the six blocks as parts, commit
1f1d6d7). The logic that each unit keeps outside these submodules (the
crossbars, interlock and sweep wiring of lbp_vpu, and the sequencer and
APPLY sweep of lbp_osd) is not laid out (Known issues).

In a unit run every port carries the SDC's 667 ps budget, so paths to and
from ports are budgets. A unit run with a register times its port delays
from the clock pin of one of its own flip-flops (the port reference,
`LBP_PORT_REFERENCE` in `syn/config.mk`). In the whole design a unit's
inputs come from flip-flops of other units on the same clock tree, so
launch and capture across a unit port both sit at the tree's insertion
delay. Timed from the clock port, an input path is launched about that
delay (about 220 ps at WC) too early, which is optimistic for setup and
pessimistic for hold, and an output path the reverse, so the reference is
the better model for every unit. From the clock port, the inputs of the
OUT queue, lbp_cnp_array, lbp_commit, lbp_edge_mem and lbp_ingest, which
load registers directly, need more hold buffers than the flow may insert
(RSZ-0060). A unit without a register (the read slot and the WX bank
select) has no clock port and is timed against a virtual clock of the
same period with the same port delays.

No unit that `lbp_top` instantiates has a path from an input port to an
output port, except from `rst_n` to the ready outputs of the block's own
AXI ports and through the reset synchronizer's clear pins (Lynton-BPD
Microarchitecture, section 6.7), so every path between two units crosses
exactly one unit port. After synthesis, each run reads
its constraints into OpenSTA with `syn/port_paths.tcl`, which fails the run
if the SDC does not read or, for a unit of `lbp_top`, lists every path
from an input port to an output port and fails on any other than those.
`make synth` runs the same check on every unit, so lbp_vpu and lbp_osd,
which are laid out by their submodules, are checked there. For the check,
`make synth` times `rst_n` as `make pnr` does, and the check fails where
`rst_n` is left a false path. The submodules of lbp_vpu and lbp_osd laid out alone are not checked for such paths, because their ports are nets inside their unit, whose paths through them the unit runs of `make synth` time whole, before placement only. A path that leaves a
unit through logic after its registers and enters the next through logic
before its registers is checked on each side against the other side's
30% share only, and no run checks that the other side keeps to it (Known
issues). `syn/pnr_report.py` reads the flow's reports of every run and
fails on a missing report or line, a clock slower than 450 MHz, an
unconstrained endpoint or port, an unrouted net, a router DRC violation
or negative slack. `syn/run_pnr.sh` makes the final report again in
every run, so a report left by an earlier attempt is never read, and
starts a run again from synthesis when a file under `rtl/` or a flow
setting is newer than its netlist. Without `PNR_RUNS` it first checks
that the default runs lay out every unit of `lbp_top`, lbp_vpu and
lbp_osd by each of their submodules listed in the script, and fails
before any flow starts otherwise.

Every run has a 40% core and a 2 um macro halo, except the six runs
listed in the following table, whose settings `syn/config.mk` gives.

| Run | Core utilization | Macro halo | Reason |
|---|---|---|---|
| small lbp_vpu_out_queue | 20% | 2 um | At 40% the core is too small for the register-file tile and its halo (MPL-0006) |
| small lbp_commit | 10% | 2 um | Its 4,447 port bits need more pin positions than a 40% die has (PPL-0024) |
| small lbp_edge_mem | 30% | 8 um by 2 um | With a 2 um halo the gaps between its register files are rows too short for tap cells (DPL-0036). The wider halos need more room than a 40% core has beside the cells (MPL-0065 with a 15 um halo) |
| small lbp_osd_eliminate | 20% | 2 um | Its 4,295 port bits need more pin positions than a 40% die has (PPL-0024) |
| small lbp_osd_solve | 10% | 2 um | Its 4,316 port bits need more pin positions than a 40% die has (PPL-0024) |
| small lbp_ctx_store | 25% (a 442 um die) | 3 um | With a 2 um halo the power grid cannot strap a 1 um channel between two of its 199 macros (PDN-0179). The core is sized to hold the wider halos. Its 103 register files are placed by `syn/ctx_store_macros.tcl` (below), and its pins go on M5 and M7 at the top and bottom and on M4 and M6 at the sides, twice the positions of one layer each |

The runs that have reached sign-off are listed in the following table.
Each was started by `make pnr` (`PNR_RUNS` naming the run) and meets
every sign-off condition. Slack is the worst over all paths at each
corner, with extracted parasitics. The commit column gives the commit
whose RTL the run was made on. Every run of each unit is listed with its
time in Measured results.

| Run | Commit | Cells | Flip-flops | Macros | Core area (um2) | Utilization | WC setup / hold slack (ps) | BC setup / hold slack (ps) | Router DRC | Routed nets |
|---|---|---|---|---|---|---|---|---|---|---|
| small lbp_sol_select | 91d0e70 | 6,594 | 1,210 | 0 | 2,315 | 44.3% | 652.0 / 26.7 | 1140.3 / 25.2 | 0 | 6,764 of 6,764 |
| small lbp_loader | a07a765 | 7,120 | 1,482 | 0 | 2,425 | 45.0% | 738.8 / 30.7 | 801.8 / 29.5 | 0 | 6,712 of 6,712 |
| small lbp_sched | 91d0e70 | 7,522 | 1,033 | 0 | 2,266 | 42.0% | 559.6 / 38.8 | 1102.8 / 23.3 | 0 | 7,082 of 7,082 |
| small lbp_host | 91d0e70 | 11,800 | 1,927 | 0 | 3,596 | 43.9% | 536.1 / 32.2 | 731.9 / 29.7 | 0 | 11,181 of 11,181 |
| small lbp_vpu_sweep_position | a07a765 | 2,651 | 67 | 0 | 545 | 46.4% | 303.5 / 76.7 | 617.1 / 51.2 | 0 | 2,931 of 2,931 |
| small lbp_vpu_rx_slot | 91d0e70 | 480 | 0 | 0 | 72 | 54.8% | 227.9 / 167.3 | 586.8 / 121.0 | 0 | 535 of 535 |
| small lbp_vpu_wx_bank | 47bbb32 | 228 | 0 | 0 | 28 | 64.9% | 451.5 / 169.7 | 702.7 / 123.0 | 0 | 265 of 265 |
| small lbp_vpu_out_queue, one plane | edc4eab | 1,276 | 150 | 1 | 1,693 | 21.9% | 997.5 / 32.6 | 1248.7 / 3.4 | 0 | 1,011 of 1,011 |
| reduced lbp_vpu_plane | a07a765 | 10,435 | 560 | 0 | 2,844 | 41.4% | 88.3 / 33.0 | 524.4 / 31.3 | 0 | 10,084 of 10,084 |
| small lbp_synd_check | 91d0e70 | 12,268 | 620 | 0 | 3,255 | 41.9% | 729.7 / 45.6 | 1159.5 / 29.4 | 0 | 12,081 of 12,081 |
| small lbp_cnp_array | e39a7d4 | 24,208 | 1,736 | 6 | 9,985 | 41.8% | 239.8 / 63.7 | 920.2 / 6.0 | 0 | 23,549 of 23,549 |
| small lbp_ingest | 91d0e70 | 21,632 | 3,206 | 1 | 7,474 | 41.9% | 449.6 / 29.6 | 808.4 / 31.9 | 0 | 20,849 of 20,849 |
| small lbp_leg_ctrl | 91d0e70 | 25,679 | 726 | 0 | 7,615 | 41.1% | 481.4 / 57.7 | 1118.6 / 37.0 | 0 | 24,753 of 24,753 |
| small lbp_edge_mem | 06fa0be | 37,659 | 4,904 | 24 | 32,676 | 32.5% | 514.9 / 43.5 | 1034.6 / 32.0 | 0 | 31,549 of 31,549 |
| small lbp_commit | 91d0e70 | 20,366 | 1,210 | 0 | 20,254 | 11.9% | 882.4 / 27.2 | 1214.5 / 32.3 | 0 | 22,249 of 22,249 |
| small lbp_osd_index | 1f1d6d7 | 1,917 | 26 | 0 | 303 | 55.6% | 846.8 / 36.9 | 1232.7 / 34.1 | 0 | 2,438 of 2,438 |
| small lbp_osd_metric | 1f1d6d7 | 6,447 | 520 | 0 | 1,869 | 44.1% | 769.7 / 37.1 | 1188.7 / 29.5 | 0 | 6,666 of 6,666 |
| small lbp_osd_collect | 1f1d6d7 | 8,315 | 1,120 | 0 | 2,646 | 43.2% | 666.4 / 31.0 | 775.9 / 34.4 | 0 | 8,156 of 8,156 |
| small lbp_osd_solve | 1f1d6d7 | 13,943 | 1,541 | 0 | 14,861 | 11.6% | 774.7 / 31.5 | 1146.6 / 30.1 | 0 | 14,226 of 14,226 |
| small lbp_osd_eliminate | 1f1d6d7 | 20,137 | 4,351 | 0 | 13,700 | 21.9% | 979.3 / 45.9 | 1294.4 / 39.2 | 0 | 18,265 of 18,265 |

The runs of commits edc4eab, 47bbb32, 91d0e70, a07a765, 06fa0be and
1f1d6d7 are on the RTL of the current commit. Only those of 1f1d6d7 ran
the clock and unconstrained-endpoint checks of the current scripts. The others stand for the RTL of their
commits. The current RTL of lbp_cnp_array differs from that of its run
in the post-processor's pass kinds and its queue pop, and it has not been
laid out to sign-off on its current RTL.

The detailed router of lbp_edge_mem needs about 16.4 GB on three cores,
that of lbp_commit 12.7 GB (three cores), that of lbp_ingest 7.2 GB
(three cores) and that of lbp_cnp_array 7.3 GB (two cores).

lbp_ctx_store (28,010 cells in the whole small build) has not reached
sign-off. Its 103 register files drive 4,672 output ports straight from
their read data. Left to the macro placer, they formed two columns at one
edge, whose pins crowded that edge: global routing failed with 4,546 and,
with the pins on two layers, 4,802 overflows, and output ports of
`ctx_obs_mask` missed setup by up to 117.3 ps. `syn/ctx_store_macros.tcl`
now places them before the macro placer runs, in two rows along the
bottom and top of the core, in pairs whose pin sides face a 16 um channel
to the die edge, and column by column, so the 46-bit slice of the write
data that the 13 tiles of one column share stays local. The macro placer
places the 96 segment RAMs around them. With this floorplan the run meets
setup and hold after clock-tree synthesis and global routing ends with no
overflow. Its detailed router then failed (DRT-0255) in the top row,
which sat off the M4 track grid of the tile pins, and it took 18.2 GB on
two cores and 16.0 GB at the start of its first pass on six (see the
runs of `make pnr` in Measured results). The script now places both rows
on that grid (commit 4a65611), and the layout has not been run again
since.

## Gate-level simulation

`make gls` runs the netlist of `make synth SYNTH_RUNS=small:lbp_top`, the
whole small build of 804,239 cells, in Icarus Verilog with the ASAP7 cell
models and the macro models. Started from X, the netlist leaves reset with
every control output known. It then passes the top-level case fold_job,
which loads a 1,670-word table and decodes one job of 8 windows.
`dv/tb/tb_gls_top.sv` replays the case's register writes, table image and
syndrome beats, and all 8 records matched the model, each in the same
cycle as on the RTL. In the release run on commit 8f7d15c the reset check
ran 1.7 minutes and the test 29.7 minutes, 38 minutes in all with the
builds, at most 7.9 GB (Verification Plan, section 9).

## Known issues

- The fault of the converged decision in layered order, found by a proof
  of the scheduler, is fixed. The engine control unit case
  layered_short_section shows it on the earlier RTL. No top-level case
  reaches it. The layered_short cases make early starts from the ports and
  pass, but in none does the end marker of iteration i + 1 leave TF before
  that of i reaches the checker (Verification Plan, section 3.4).
- lbp_ctx_store has not reached sign-off in layout, so `make pnr` fails
  on it. With the register-file rows of `syn/ctx_store_macros.tcl` (RTL
  of commit 1f1d6d7) it meets setup (15.7 ps) and hold (20.0 ps) after
  clock-tree synthesis and routes globally with no overflow. Its
  detailed router failed (DRT-0255) at pins of the top row of register
  files that lay off the M4 tracks, after taking up to 18.2 GB. The row
  placement is fixed (commit 4a65611), but the layout has not been run
  again, so whether it routes, and in how much memory, is not known (see
  Layout).
- lbp_cnp_array, which the post-processor changed, has not been laid out
  again here on its current RTL. Of the blocks of lbp_osd, the column
  selector has no signed-off run (see the runs of `make pnr` in Measured
  results), so `make pnr` has not passed for it.
- The sign-off checks of commit 0802741 (the clock period and the count
  of unconstrained endpoints and ports) ran only in the layout runs of
  commit 1f1d6d7. The runs of the other units were made with the earlier
  scripts and have not been made again.
- The loader does not check the column weight. A variable with more than
  15 edges wraps its interlock count, and the records of such a table are
  undefined (Lynton-BPD Interface Specification, section 10).
- lbp_vpu and lbp_osd are laid out by their submodules only. Whole runs
  of the reduced lbp_vpu and the small lbp_osd pass global routing, but
  their detailed routers were killed for memory at 24.4 and 17.2 GB on a
  24 GB machine (see Layout). The logic each unit keeps outside those
  submodules (the crossbars, interlock and sweep wiring of lbp_vpu, the
  sequencer and APPLY sweep of lbp_osd) is timed only before placement
  (`make synth`).
- The syndrome checker is proved at 4 lanes, not at the 8 of the small
  build, because the induction at 8 lanes did not finish in 200 seconds.
  The proofs leave out passes cut short by a stop, where the interlock is
  off and the iteration count can miss a segment. Such passes end in an
  error record. The assertion a_read_after_write exempts the reads made
  after a stop, when the interlock is off, and no case makes a read that
  passes an earlier write after a stop (a stop after a bank conflict in an
  iteration of at least 6 addresses), so the exemption is not covered.
  That no evaluation pass aborts is argued
  in the Lynton-BPD Microarchitecture, section 4.1, assumed by the leg
  controller proofs and asserted in simulation, but not proved
  (Verification Plan, section 8.3).
- Code coverage excludes two groups, listed in `dv/coverage/exclusions.txt`:
  the constant functions of the RAM wrappers, the context store, the
  sweep and the memory-strength lanes, which run at elaboration only, and
  the saturation of the 32-bit statistics counters. The leg controller's
  wait in its preparation state is no longer excluded. The prep_wait case
  of the engine_ctrl unit test reaches it only through a release during
  the commit unit's OUTPUT pass, which the commit unit of the whole design
  never makes (Lynton-BPD Microarchitecture, section 4.1). The case hits
  the point in the `make coverage` of the CI run on commit 4fe7f99.
- `bash .ci/run` took 28.2 minutes on eight idle cores and 84.1 minutes
  confined to two cores, on commit 584c50c (Verification Plan, section 11).
  On commit 4fe7f99, with the post-processor, it passed in 24.8 minutes
  on eight cores, but it has not been run on two cores since commit
  584c50c. `make test` alone took 6,626 CPU seconds in that run, so two
  cores need at least 55 minutes for it.
  The two-core time is far over the half-hour aim.
  Most of it is `make test`, whose large-build and short performance runs
  take the most time.
- No legal table can raise the watchdog error, so no top-level case covers
  it. The engine control unit test raises it (sched_hold and
  sched_throttle), and the host unit test checks
  the report of code 2 from a stand-in engine.
- The compiler must place at most ceil(w / 8) variables of a row of weight
  w in one plane wherever such a placement exists, and it does so only
  where its search finds one. Circulant codes are placed from their
  blocks. Other codes take a tabu search after the annealed refinement
  (Lynton-BPD Verification Plan, section 6.1), which on commit 7683d05
  brought the rows above their targets of the random code of `make perf`
  from 80 to 68, of large_phenom_random from 168 to 129, and of the 57
  small tables of the top-level cases from 1,357 to 791, but left 535 of
  the 768 rows of `w32`, 754 of the 768 of `w32c12` and 698 of the 1,024
  of large_smoke as they were. For large_smoke, `w32c12` and weight_limit_rows, a count
  over random codes of their shape finds an even placement in at most a
  fraction 2^-1089 of them (Lynton-BPD Microarchitecture, section 7.4),
  which is not a proof for the drawn matrices. For the other codes the
  count excludes nothing, and a planar code built with an even placement
  compiles with 21 rows above their targets, so the search can miss a
  placement that exists. Every code of `make perf` still meets the
  128-cycle target in the compiler's model. The small tables took 537 s
  to compile together against 168 s before, on a machine loaded about
  three times over (Verification Plan, section 6.4), which lengthens
  `make test`.
- The memory-strength lanes share two LFSRs and form the span product
  from Booth rows (Lynton-BPD Microarchitecture, section 4.2). Their
  arithmetic is checked exhaustively in simulation (the engine control
  case lanes_scale) and by a bounded check of one lane
  (lbp_lfsr_lanes_gamma_after_load), but the sharing of
  the LFSR sequences between lanes has no proof, because every induction
  tried ran out of time.
- By the seeding of the Interface Specification, section 4.6, the first
  draw after a seed load gives every lane the same strength except the lane
  whose seed is zero. This was so before the lanes were shared, and the
  specification is unchanged.
- lbp_osd misses the specification's limit of 100,000 cells in the large
  build by 1.7 %, with 101,739 cells
  (`make synth SYNTH_RUNS=large:lbp_osd` on commit 91d0e70), the best
  figure after two reworks of its largest blocks (Lynton-BPD
  Microarchitecture, section 8.11). The cells that the post-processor adds
  to lbp_vpu came to 217,397 in the large build, about five times the
  estimate, for a reason not traced. Those added to lbp_sol_select were
  not measured.
- By the post-processor's design, a window with more than 64 radius-1
  variables can leave an unsatisfied row without a local column, and it
  then ends as inconsistent (Lynton-BPD Design Review, section 10).
- OSD code 4 (solved but not ranked better) has no top-level case. It
  needs a row that names a variable twice, which the compiler cannot
  produce, so only the model's self-check post_processor_hand_cases
  reaches it (Lynton-BPD Verification Plan, section 4.1).
- The 40 seeds of the post-processor in `make regress-long` and the
  post-processor's chunks of `make accuracy-rtl` have not been run on the
  RTL that contains it.
- lbp_osd's share of mutants, M33 to M35, drawn once on commit b6cde78
  with `python3 dv/mutants/draw.py osd_share lbp_osd=osd_seq:3`, is held
  back from the mutant table and so from `make mutants` and CI. M35, the
  reset value of `first_sw0_q`, survives the osd_seq test. It is believed
  equivalent, but no eqy proof of it fits in memory yet, and with M18 and
  M31 already waived a waiver would be a third, over the limit of two
  waivers (Lynton-BPD Verification Plan, section 10.5).
- The mutant table has 29 rows. Row M11 left it because its line, the
  reset of the scheduler's WB address register, was removed with that
  register.
- The eqy check of `dv/mutants/apply.py` (one merged partition, sat
  strategy, depth 10) passes a register whose reset value differs between
  the original and the copy, so it cannot fail where it matters and the
  eqy PASS of M28 in `make mutants` is no proof. M28's reason holds by
  reading the line, so with M18 and M31 the table has three rows without
  a kill or a valid proof, against the requirements' two waivers. A sound
  configuration (the sby strategy) was not run to the end on M28
  (Lynton-BPD Verification Plan, section 10.5).
- No top-level case aborts a post-processor pass through the scheduler,
  so the leg controller's capture of that abort code is not covered
  (two lines and two branches, Verification Plan, section 10.2).
- The order within one cycle of a push and a job start, or of a swap and a
  window boundary, cannot be placed from the ports and is not checked.
- No unit has a path from an input port to an output port (see Layout),
  but many unit outputs are formed from the unit's own registers through
  logic, and many inputs pass through logic before a register. A path with
  logic on both sides of a port is checked by each unit run on its own
  side only, against the 30% that the SDC leaves the other side, and no
  unit run checks that the other side keeps to it. Only the whole-build
  runs of `make synth` time such paths, before placement only. On the
  current RTL the whole small build meets 450 MHz with 177.6 ps, and the
  whole large build has not been run (see Synthesis; Lynton-BPD
  Microarchitecture, section 6.7).
