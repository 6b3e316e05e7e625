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
             +------------+          |  lbp_sched   |
                   ^ fold            +------+-------+
                   |                        | issue
                   |     +-------------+----+-------+---------------+
                   |     |lbp_edge_mem | lbp_vpu    | lbp_cnp_array |
                   |     +-------------+------------+---------------+
                   |            | bits                  |
                   |     +--------------+    +----------------+
                   |     |lbp_synd_check|    | lbp_sol_select |
                   |     +------+-------+    +-------+--------+
                   |            |                    |
                   |          +-v--------------------v-+
                   +----------|       lbp_commit       |---> result stream
                              +------------------------+
```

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
- Flooding iterations, up to 16 legs a window with per-leg caps, memory
  strengths from per-window LFSR lanes, and selection of the lightest
  satisfying solution.
- Observable flips from a per-variable observable mask, and an optional
  solution dump.
- Code tables loaded over AXI4 into a shadow context with CRC-32 and limit
  checks, swapped at a window boundary.
- AXI4-Lite registers, a 4-entry job queue, level interrupt, sticky error
  status and per-job statistics.

The specification is `doc/interface.rst`, the unit structure
`doc/microarchitecture.rst`, the review findings `doc/design_review.rst`
and the test plan `doc/verification.rst`. Software uses
`sw/include/lbp_regs.h`.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang and Python 3
with NumPy, SciPy and galois.

```
make lint     # Verilator -Wall and slang on both builds
make elab     # Yosys elaboration checks on both builds
make test     # unit, model and top-level tests
make mutants  # the 30 deliberate one-line test bugs of dv/mutants/mutants.csv
make accuracy # fixed-point against float64 model, 20,000 jobs a rate
make accuracy-rtl  # 500 of the accuracy jobs a rate through the RTL, each order
make regress-long  # 200 random regression seeds, about 4,800 windows
make lengths  # compiled table lengths at the weight limits
make synth    # ORFS synthesis and slow-corner timing of both builds
```

The test command used by continuous integration is `bash .ci/run`, which
installs the Python packages and runs `make lint elab test mutants`.
`make synth` needs the OpenROAD flow in `$FLOW_HOME` and is not part of CI.

## Measured results

The figures below are the requirements' targets and what has been measured
against them so far. Each names the make target that measured it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Accuracy | fixed-point failures at most 1.15 x float + 3, 20,000 instances at each of three rates | 456 vs 451, 1,499 vs 1,499, 3,557 vs 3,527 at p = 0.010, 0.015, 0.020: met | `make accuracy` |
| Throughput | one layered iteration in at most 128 cycles at large size | RTL: not measured, the layered order is not built and `make perf` fails on it. Compiler model: 124 cycles (random code, one layer) and 96 cycles (two-block code, 32 layers). RTL in flooding order, for information: 151 and 132 cycles | `make perf` |
| Latency | at most 2,400 cycles for one 16-iteration leg at large size | RTL: not measured in layered order. RTL in flooding order, for information: 2,741 and 2,421 cycles. Layered estimate from the model: about 2,336 and 1,881 cycles | `make perf` |

The throughput and latency figures come from the full form of `make perf`
(one 16-iteration leg, 5 to 8 minutes, not part of `make test`) on two
codes at the large build's maximum size. The definitions and the short
form (`make perf-short`) are in the verification plan, section 7.

The accuracy figures come from the bit-exact Python model of the decoder
against the float64 model on identical instances. The RTL matches the
bit-exact model on every top-level case of `make test`, but the 20,000
instances themselves were not simulated in RTL.

## Synthesis

`make synth` synthesizes the small build whole and the large build unit by
unit with the OpenROAD flow on ASAP7, and times the netlists with OpenSTA
at the slow corner. Arrays of 4,096 bits or more map to the platform's
fakeram and fakeregfile macros. The small build meets 450 MHz (2,222 ps)
with 122 ps of setup slack, in 1,370,167 cells, 204,366 flip-flops and
178 macros (`make synth`). Per-unit figures, the large build and the
timing of each pipeline stage are in Lynton-BPD Microarchitecture,
section 6.

## Known issues

- The layered order is specified but not built. DEC_MODE.ORDER is read
  back as written and every job decodes in flooding order.
- The throughput and latency targets are not measured, and coverage,
  formal and place-and-route flows are not set up yet.
- The watchdog error cannot be raised in flooding order, so no top-level
  case covers it (the scheduler's unit test does).
- The top-level tests print the latency of each window but do not compare
  STAT_LATENCY with it. The host and ingest unit tests check the parts.
- The order within one cycle of a push and a job start, or of a swap and a
  window boundary, cannot be placed from the ports and is not checked.
- Two paths of the large build fail timing in the unit runs of
  `make synth`, both on nets that are unbuffered before placement: the
  observable-mask RAM address in lbp_ctx_store (-4,769 ps, fanout 195) and
  the message-store address comparators in lbp_edge_mem (-162 ps, fanout
  65). Placement has not been run.
- The large lbp_vpu does not fit in memory as one synthesis run (Yosys was
  stopped at 12.9 GB), so `make synth` times only one posterior bank of it.
  Its crossbars, OUT stage and sweeps are timed in the small build only.
- In the small build the observable masks are flip-flops and take 146,855
  of the 204,366 flip-flops (`make synth`).
- The large-build variant of the engine control unit test builds in about
  16 minutes and is not run by `make test`.
