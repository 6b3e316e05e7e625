// ============================================================================
// lbp_sched_checker.sv : bound assertions for the layer scheduler
// ============================================================================

module lbp_sched_checker #(
    parameter int CTL_W        = 8,
    parameter int ADDR_W       = 9,
    parameter int CODE_W       = 4,
    parameter int PLANES       = 8,
    parameter int FLIGHT_DEPTH = 64,
    parameter int CAP_W        = 8,
    parameter int SECT_W       = 9,
    parameter int HOLD_W       = 8,
    parameter int HOLD_LIMIT   = 128
) (
    input logic              clk,
    input logic              rst_n,
    input logic              host_cfg_flooding,
    input logic [SECT_W-1:0] ctx_l_it,
    input logic [SECT_W-1:0] ctx_l_cm,
    input logic              leg_pass_req,
    input logic [       2:0] leg_pass_mode,
    input logic [ CAP_W-1:0] leg_pass_cap,
    input logic              leg_osd_active,
    input logic              osd_pass_req,
    input logic [       2:0] osd_pass_mode,
    input logic              cmt_pass_req,
    input logic              emem_conflict,
    input logic [PLANES-1:0] vpu_hazard_hz,
    input logic              osd_hold_hz,
    input logic              chk_iter_fail,
    input logic [       1:0] chk_iter_id,
    input logic              sch_issue_free,
    input logic              sch_issue_decide,
    input logic [       1:0] sch_issue_id,
    input logic [ADDR_W-1:0] sch_addr_tf,
    input logic              sch_stall_iter,
    input logic              sch_stall_scan,
    input logic              sch_stall,
    input logic              sch_pass_start,
    input logic              sch_valid_dec,
    input logic              sch_valid_pc,
    input logic [ADDR_W-1:0] sch_addr_pc,
    input logic              sch_valid_hz,
    input logic [ CTL_W-1:0] sch_ctl_hz,
    input logic              sch_valid_rx,
    input logic [ CTL_W-1:0] sch_ctl_rx,
    input logic              sch_valid_cn1,
    input logic              sch_valid_cn2,
    input logic [ CTL_W-1:0] sch_ctl_cn2,
    input logic              sch_valid_fn,
    input logic              sch_valid_out_early,
    input logic              sch_valid_out,
    input logic [ CTL_W-1:0] sch_ctl_out,
    input logic              sch_valid_wx,
    input logic [ADDR_W-1:0] sch_addr_wx,
    input logic              sch_valid_wb,
    input logic [ CTL_W-1:0] sch_ctl_wb,
    input logic              sch_busy,
    input logic              sch_pass_done,
    input logic              sch_pass_abort,
    input logic [CODE_W-1:0] sch_abort_code,
    input logic [ CAP_W-1:0] sch_run_iters,
    input logic              sch_run_converged,
    input logic              sch_hold_cycle,
    input logic              sch_aborting,
    input logic [HOLD_W-1:0] hold_count_q,
    input logic              flight_full,
    input logic              issue_go,
    input logic              pass_flood_q,
    input logic [       2:0] pass_mode_q,
    input logic              pass_abort_q
);

  // Control word fields, as in the shared definitions
  localparam int CTL_GRP_LAST = 5;
  localparam int CTL_PASS_LAST = 6;
  localparam logic [CTL_W-1:0] CTL_END_MARK = (1 << CTL_GRP_LAST) | (1 << CTL_PASS_LAST);
  localparam int CTL_GRP_FIRST = 4;
  localparam int CTL_LAYER_END = 7;
  localparam int CTL_FLOODING = 8;
  localparam int CTL_ITER_START = 9;
  localparam int CTL_ITER_END = 10;
  localparam int CTL_LAYER_START = 11;
  localparam logic [2:0] MODE_ITER = 3'd0;
  localparam logic [2:0] MODE_EVAL = 3'd1;
  localparam logic [2:0] MODE_OUTPUT = 3'd2;
  localparam logic [2:0] MODE_MARK_NEAR = 3'd3;
  localparam logic [2:0] MODE_MARK_FAR = 3'd4;
  localparam logic [2:0] MODE_SCAN = 3'd5;

  // Modes whose segments are written back at WB
  function automatic logic write_mode(logic [2:0] mode);
    return mode == MODE_ITER || mode == MODE_MARK_NEAR || mode == MODE_MARK_FAR;
  endfunction

  function automatic logic osd_mode(logic [2:0] mode);
    return mode == MODE_MARK_NEAR || mode == MODE_MARK_FAR || mode == MODE_SCAN;
  endfunction

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [CTL_W-1:0]  ctl;
  } segment_t;

  // HZ and WB addresses, rebuilt from PC and WX
  logic [ADDR_W-1:0] addr_hz;
  logic [ADDR_W-1:0] addr_wb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_hz <= '0;
      addr_wb <= '0;
    end else begin
      if (!sch_stall) addr_hz <= sch_addr_pc;
      addr_wb <= sch_addr_wx;
    end
  end

  // Counters, read by testbenches to confirm the checker is bound
  int unsigned passes_checked;
  int unsigned writes_checked;

  // --------------------------------------------------------------------------
  // Requests and passes
  // --------------------------------------------------------------------------
  // Leg requests come from lbp_osd while it holds the window
  logic       leg_req;
  logic [2:0] leg_mode;
  logic       pass_open;

  assign leg_req  = leg_pass_req || (leg_osd_active && osd_pass_req);
  assign leg_mode = leg_osd_active ? osd_pass_mode : leg_pass_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open      <= 1'b0;
      passes_checked <= 0;
    end else if (sch_pass_start) begin
      pass_open <= 1'b1;
    end else if (sch_pass_done) begin
      pass_open      <= 1'b0;
      passes_checked <= passes_checked + 1;
    end
  end

  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) leg_req || cmt_pass_req |-> !sch_busy)
  else $error("pass requested while the scheduler is busy");

  a_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(leg_req && cmt_pass_req))
  else $error("leg and commit pass requests in one cycle");

  a_leg_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      leg_req |-> leg_mode == MODE_ITER || leg_mode == MODE_EVAL || osd_mode(leg_mode))
  else $error("leg pass with mode %0d", leg_mode);

  a_start_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) sch_pass_start |-> $past(
      leg_req || cmt_pass_req
  ) && !pass_open)
  else $error("pass start without a request");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_done |-> pass_open && !sch_pass_start)
  else $error("pass done outside a pass");

  a_busy_open :
  assert property (@(posedge clk) disable iff (!rst_n) sch_busy == pass_open || sch_pass_start)
  else $error("sch_busy does not cover the pass");

  a_abort_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_abort |-> sch_pass_done && sch_abort_code != '0)
  else $error("abort without done or code");

  a_issue_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_go |-> (pass_open || sch_pass_start) && !sch_stall)
  else $error("segment read outside a pass or during a stall");

  // --------------------------------------------------------------------------
  // Fatal stop: no read after a conflict until the pass ends
  // --------------------------------------------------------------------------
  logic stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else if (sch_pass_start || sch_pass_done) begin
      stopped <= 1'b0;
    end else if (pass_open && emem_conflict && sch_valid_pc) begin
      stopped <= 1'b1;
    end
  end

  // The stop is registered: a segment may still be issued in the cycle of
  // the conflict, none after it
  a_no_issue_after_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !issue_go)
  else $error("segment issued after a bank conflict");

  a_conflict_aborts :
  assert property (@(posedge clk) disable iff (!rst_n) sch_pass_done && stopped |-> sch_pass_abort)
  else $error("pass with a bank conflict ended without abort");

  // --------------------------------------------------------------------------
  // Stall and issue terms sent to the other units
  // --------------------------------------------------------------------------
  // Every unit that stalls or reads the table at TF forms the stall and the
  // issue from these terms, so each must match the scheduler's own
  a_stall_iter_term :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_stall_iter == (!pass_flood_q && pass_mode_q == MODE_ITER && sch_valid_hz &&
      !pass_abort_q))
  else $error("interlock term %0b against its flags", sch_stall_iter);

  a_stall_scan_term :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_stall_scan == (pass_mode_q == MODE_SCAN && sch_valid_hz && !pass_abort_q))
  else $error("collector hold term %0b against its flags", sch_stall_scan);

  a_issue_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_go == ((sch_issue_free || (sch_issue_decide && chk_iter_fail &&
      chk_iter_id == sch_issue_id)) && !sch_stall))
  else $error("TF read %0b against the issue terms", issue_go);

  // --------------------------------------------------------------------------
  // Stage valids
  // --------------------------------------------------------------------------
  // A stall is the interlock of a layered ITER segment or the collector
  // hold of a SCAN segment
  a_stall_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_stall |-> sch_valid_hz &&
      (sch_ctl_hz[2:0] == MODE_ITER && !sch_ctl_hz[CTL_FLOODING] && |vpu_hazard_hz ||
       sch_ctl_hz[2:0] == MODE_SCAN && osd_hold_hz))
  else $error("stall without a layered hazard or a SCAN hold at HZ");

  a_scan_hold_only_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_stall && sch_ctl_hz[2:0] != MODE_ITER |-> sch_ctl_hz[2:0] == MODE_SCAN)
  else $error("stall of a %0d segment", sch_ctl_hz[2:0]);

  // The hold lasts exactly while the collector asks for it, up to a stop
  a_scan_hold_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_hz && sch_ctl_hz[2:0] == MODE_SCAN && !sch_aborting |-> sch_stall == osd_hold_hz)
  else $error("SCAN stall %0b with collector hold %0b", sch_stall, osd_hold_hz);

  // The watchdog counts every stall cycle, whatever its cause
  a_watchdog_counts_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_stall && int'(hold_count_q) < HOLD_LIMIT |=> int'(hold_count_q) == $past(
      int'(hold_count_q)
  ) + 1)
  else $error("stall cycle not counted by the watchdog");

  a_watchdog_trips_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_stall && int'(hold_count_q) == HOLD_LIMIT |-> sch_aborting)
  else $error("stall past the watchdog limit without a stop");

  a_dec_follows_tf :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      sch_stall
  ) |-> sch_valid_dec == $past(
      issue_go
  ))
  else $error("DEC valid does not follow the TF read");

  a_rx_follows_hz :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_rx == $past(
      sch_valid_hz && !sch_stall
  ))
  else $error("RX valid does not follow HZ");

  a_cn1_iter_only :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_cn1 == $past(
      sch_valid_rx && write_mode(sch_ctl_rx[2:0])
  ))
  else $error("CN1 valid for a bit-mode segment or missing");

  a_cn2_follows :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_cn2 == $past(sch_valid_cn1))
  else $error("CN2 valid does not follow CN1");

  // A fatal stop can close a group whose last segment has left CN2
  a_fn_after_cn2 :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      sch_valid_cn2 && sch_ctl_cn2[CTL_GRP_LAST]
  ) |-> sch_valid_fn)
  else $error("no FN in the cycle after CN2 of a group's last segment");

  a_fn_cause :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_fn |-> $past(
      sch_valid_cn2 && sch_ctl_cn2[CTL_GRP_LAST]
  ) || $past(
      sch_aborting
  ))
  else $error("FN without the last segment of a group");

  a_wx_follows :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_wx == $past(sch_valid_out))
  else $error("WX valid does not follow OUT");

  a_wb_follows :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_wb == $past(sch_valid_wx))
  else $error("WB valid does not follow WX");

  // --------------------------------------------------------------------------
  // OUT drain: one segment a cycle, only once its group has passed FN
  // --------------------------------------------------------------------------
  // Segments past CN2 belong to the next FN. A segment at CN2 in an FN
  // cycle belongs to the group after it.
  int open_segs;
  int final_segs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_segs  <= 0;
      final_segs <= 0;
    end else begin
      if (sch_valid_fn) begin
        open_segs <= int'(sch_valid_cn2);
      end else begin
        open_segs <= open_segs + int'(sch_valid_cn2);
      end
      final_segs <= final_segs - int'(sch_valid_out) + (sch_valid_fn ? open_segs : 0);
    end
  end

  a_fn_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_fn |-> open_segs > 0)
  else $error("FN of a group with no segment");

  // final_segs takes a group after its FN cycle, so a segment may leave
  // from then on, and must leave if every older one has left
  a_pop_after_fn :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_out |-> final_segs > 0)
  else $error("segment popped before its group passed FN");

  a_pop_when_final :
  assert property (@(posedge clk) disable iff (!rst_n) final_segs > 0 |-> sch_valid_out)
  else $error("final segment left waiting");

  // --------------------------------------------------------------------------
  // Write order equals read order
  // --------------------------------------------------------------------------
  segment_t              in_flight  [$];
  logic     [ADDR_W-1:0] addr_rx;
  logic                  wb_aborted;
  int                    out_index;

  assign out_index = int'(sch_valid_wx) + int'(sch_valid_wb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_aborted <= 1'b0;
    end else if (sch_pass_start) begin
      wb_aborted <= 1'b0;
    end else if (sch_aborting) begin
      wb_aborted <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sch_valid_hz && !sch_stall) begin
      addr_rx <= addr_hz;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight.delete();
      writes_checked <= 0;
    end else begin
      // The segment at OUT is the oldest one not yet at WX or WB
      if (sch_valid_out) begin
        a_out_ctl_order :
        assert (in_flight.size() > out_index &&
                                  (in_flight[out_index].ctl & ~CTL_END_MARK) ==
                                  (sch_ctl_out & ~CTL_END_MARK))
        else $error("OUT control word %02h out of read order", sch_ctl_out);
      end
      if (sch_valid_wb) begin
        a_wb_has_read :
        assert (in_flight.size() > 0)
        else $error("write-back with no segment in flight");
        if (in_flight.size() > 0) begin
          // The marks of a fatal stop may be added after RX
          a_wb_order :
          assert (in_flight[0].addr == addr_wb &&
                               (in_flight[0].ctl & ~CTL_END_MARK) == (sch_ctl_wb & ~CTL_END_MARK) &&
                               (in_flight[0].ctl & ~sch_ctl_wb) == '0 &&
                               (wb_aborted || in_flight[0].ctl == sch_ctl_wb))
          else
            $error(
                "write-back of address %0d ctl %02h, expected address %0d ctl %02h",
                addr_wb,
                sch_ctl_wb,
                in_flight[0].addr,
                in_flight[0].ctl
            );
          void'(in_flight.pop_front());
          writes_checked <= writes_checked + 1;
        end
      end
      if (sch_valid_rx && write_mode(sch_ctl_rx[2:0])) begin
        in_flight.push_back('{addr: addr_rx, ctl: sch_ctl_rx});
      end
    end
  end

  // Segments between HZ and WB: those queued since RX, plus RX and HZ now
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight.size() + int'(sch_valid_rx && write_mode(sch_ctl_rx[2:0])) +
      int'(sch_valid_hz && write_mode(sch_ctl_hz[2:0])) <= FLIGHT_DEPTH)
  else $error("more than %0d segments between HZ and WB", FLIGHT_DEPTH);

  // --------------------------------------------------------------------------
  // Runs of the layered order
  // --------------------------------------------------------------------------
  // Issue and write-back are counted per pass. A run goes on to iteration
  // i + 1 only while iteration i has a failed row on record and is below
  // the cap, so no segment follows ITER_END of a converged iteration.
  logic              pass_run;
  logic [       2:0] pass_mode;
  int                pass_cap;
  int                tf_count;
  int                tf_iter;
  int                wb_count;
  int                wb_next;
  int                l_it;
  int                l_cm;
  int                rx_ends;
  logic              pass_aborted;

  assign l_it = int'(ctx_l_it);
  assign l_cm = int'(ctx_l_cm);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_run     <= 1'b0;
      pass_mode    <= MODE_ITER;
      pass_cap     <= 1;
      tf_count     <= 0;
      tf_iter      <= 0;
      wb_count     <= 0;
      wb_next      <= 0;
      rx_ends      <= 0;
      pass_aborted <= 1'b0;
    end else begin
      if ((leg_req || cmt_pass_req) && !sch_busy) begin
        pass_run     <= leg_req && leg_mode == MODE_ITER && !host_cfg_flooding;
        pass_mode    <= leg_req ? leg_mode : MODE_OUTPUT;
        pass_cap     <= (leg_pass_cap == '0) ? 1 : int'(leg_pass_cap);
        tf_count     <= 0;
        tf_iter      <= 0;
        wb_count     <= 0;
        wb_next      <= 0;
        rx_ends      <= 0;
        pass_aborted <= 1'b0;
      end else begin
        if (issue_go) begin
          tf_count <= tf_count + 1;
          if (int'(sch_addr_tf) == 0) tf_iter <= tf_iter + 1;
        end
        if (sch_valid_wb) begin
          wb_count <= wb_count + 1;
          wb_next  <= (int'(addr_wb) == l_it - 1) ? 0 : int'(addr_wb) + 1;
        end
        if (sch_valid_rx && sch_ctl_rx[2:0] == MODE_ITER && sch_ctl_rx[CTL_ITER_END]) begin
          rx_ends <= rx_ends + 1;
        end
        if (sch_aborting) pass_aborted <= 1'b1;
      end
    end
  end

  a_run_go_on_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_go && !sch_pass_start && pass_run && sch_addr_tf == '0 |->
      chk_iter_fail && chk_iter_id == {1'b1, tf_iter[0]} && tf_iter < pass_cap)
  else $error("iteration %0d issued after iteration %0d without a recorded failure",
              tf_iter + 1, tf_iter);

  a_walk_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_go && !sch_pass_start |-> pass_mode == MODE_OUTPUT ?
      int'(sch_addr_tf) >= l_it && int'(sch_addr_tf) < l_it + l_cm : int'(sch_addr_tf) < l_it)
  else $error("segment address %0d outside its section", sch_addr_tf);

  a_written_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_done && write_mode(pass_mode) |-> tf_count == wb_count)
  else $error("%0d ITER or MARK segments issued, %0d written", tf_count, wb_count);

  a_issue_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_mode(pass_mode) |-> tf_count - wb_count <= FLIGHT_DEPTH)
  else $error("%0d segments issued and not written", tf_count - wb_count);

  a_wb_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_wb |-> int'(addr_wb) == wb_next && int'(addr_wb) < l_it)
  else $error("write-back address %0d, expected %0d", addr_wb, wb_next);

  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_done && !sch_pass_abort && pass_mode == MODE_ITER |->
      int'(sch_run_iters) == (pass_run ? tf_iter : 1) &&
      tf_count == int'(sch_run_iters) * l_it && int'(sch_run_iters) <= pass_cap)
  else $error("run of %0d iterations issued %0d segments", sch_run_iters, tf_count);

  a_run_capped :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_done && !sch_pass_abort && pass_run && !sch_run_converged |->
      int'(sch_run_iters) == pass_cap)
  else $error("run ended unconverged after %0d of %0d iterations", sch_run_iters, pass_cap);

  // A run ends converged only on the result of its own last iteration:
  // the ITER_END of that iteration passed RX two cycles before the
  // decision, and the checker then names that iteration with no failed row
  a_converged_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(sch_run_converged) |-> $past(rx_ends, 2) == int'(sch_run_iters) &&
      $past(chk_iter_id == {1'b1, sch_run_iters[0]} && !chk_iter_fail))
  else $error("run converged after %0d iterations on the result of another iteration",
              sch_run_iters);

  // The post-processor passes walk the iteration section once and are not
  // runs
  a_osd_pass_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_done && !sch_pass_abort && osd_mode(pass_mode) |->
      tf_count == l_it && tf_iter == 1 && int'(sch_run_iters) == 1 && !sch_run_converged)
  else $error("post-processor pass issued %0d segments in %0d walks", tf_count, tf_iter);

  a_osd_no_wb_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_wb |-> write_mode(sch_ctl_wb[2:0]))
  else $error("write-back of a %0d segment", sch_ctl_wb[2:0]);

  a_converged_run_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_done && sch_run_converged |-> pass_run && !sch_pass_abort)
  else $error("converged flag outside a layered run");

  // The units copy the OUT valid from its early form
  a_out_early :
  assert property (@(posedge clk) disable iff (!rst_n) sch_valid_out == $past(sch_valid_out_early))
  else $error("OUT valid does not follow its early form");

  // Iteration and layer marks at HZ
  a_iter_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_hz && sch_ctl_hz[2:0] == MODE_ITER |->
      sch_ctl_hz[CTL_ITER_START] == (addr_hz == '0) &&
      sch_ctl_hz[CTL_ITER_END] == (int'(addr_hz) == l_it - 1))
  else $error("iteration marks %02h at address %0d", sch_ctl_hz, addr_hz);

  a_bit_mode_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_hz && sch_ctl_hz[2:0] != MODE_ITER |->
      !sch_ctl_hz[CTL_ITER_START] && !sch_ctl_hz[CTL_ITER_END] && !sch_ctl_hz[CTL_LAYER_START])
  else $error("iteration marks on a bit-mode segment");

  a_wrap_layer_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_hz && sch_ctl_hz[CTL_ITER_START] |-> sch_ctl_hz[CTL_LAYER_START])
  else $error("address 0 without LAYER_START");

  a_layer_end_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_hz && sch_ctl_hz[CTL_LAYER_END] |-> sch_ctl_hz[CTL_GRP_LAST])
  else $error("LAYER_END inside a group");

  a_layer_start_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_hz && sch_ctl_hz[CTL_LAYER_START] && !sch_ctl_hz[CTL_ITER_START] |->
      sch_ctl_hz[CTL_GRP_FIRST] || pass_aborted)
  else $error("LAYER_START inside a group at address %0d", addr_hz);

  // --------------------------------------------------------------------------
  // Pass length
  // --------------------------------------------------------------------------
  // Every cycle of a pass issues at TF, holds at HZ, finds the flight full,
  // waits for the decision of a layered run or drains after the last issue.
  // A decision comes at most 6 cycles after ITER_END is issued, and the
  // drain takes at most 3 cycles to leave the front, 8 from RX to the pass
  // end and one for each older segment. The counts cover the cycles before
  // the current one, so a pass that hangs fails as soon as it passes them.
  localparam int WAIT_LIMIT = 6;
  localparam int DRAIN_LIMIT = 3 + 8 + FLIGHT_DEPTH - 1;

  int pass_cycles;
  int pass_issues;
  int pass_stalls;
  int pass_full;
  int pass_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_cycles <= 0;
      pass_issues <= 0;
      pass_stalls <= 0;
      pass_full   <= 0;
      pass_ends   <= 0;
    end else if (!sch_busy) begin
      pass_cycles <= 0;
      pass_issues <= 0;
      pass_stalls <= 0;
      pass_full   <= 0;
      pass_ends   <= 0;
    end else begin
      pass_cycles <= pass_cycles + 1;
      pass_issues <= pass_issues + int'(issue_go);
      pass_stalls <= pass_stalls + int'(sch_stall);
      pass_full   <= pass_full + int'(flight_full && !sch_stall && !issue_go);
      pass_ends   <= pass_ends + int'(issue_go && pass_run && int'(sch_addr_tf) == l_it - 1);
    end
  end

  a_pass_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_busy |-> pass_cycles <= pass_issues + pass_stalls + pass_full + WAIT_LIMIT * pass_ends +
      DRAIN_LIMIT)
  else $error("pass busy for %0d cycles after %0d issues, %0d holds, %0d full, %0d iterations",
              pass_cycles, pass_issues, pass_stalls, pass_full, pass_ends);

  // --------------------------------------------------------------------------
  // Hold statistics and reset values
  // --------------------------------------------------------------------------
  // The pulse trails the interlock stall by one cycle, and a collector hold
  // is not counted. In the first cycle after reset the past stall is the
  // one sampled in reset, which is low.
  a_hold_cycle_follows :
  assert property (@(posedge clk) disable iff (!rst_n) sch_hold_cycle == $past(
      sch_stall && sch_ctl_hz[2:0] == MODE_ITER
  ))
  else $error("hold statistics pulse does not follow the interlock stall");

  // The flops are only known to be reset from the second sampled edge in
  // reset, because the simulation starts with the reset already low.
  int unsigned reset_edges = 0;

  always_ff @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  // The watchdog count runs only while a pass holds
  a_hold_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !sch_busy |-> hold_count_q == '0)
  else $error("watchdog count away from zero with no pass");

  a_reset_outputs :
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |->
      !sch_busy && !sch_pass_start && !sch_valid_dec && !sch_valid_pc && !sch_valid_hz &&
      !sch_valid_rx && !sch_valid_fn && !sch_valid_out && !sch_valid_wx && !sch_valid_wb &&
      !sch_hold_cycle && !sch_stall && !sch_stall_iter && !sch_stall_scan && sch_ctl_wb == '0 &&
      !sch_valid_out_early)
  else $error("scheduler output away from its reset value during reset");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Pass owner: the commit section or the legs
  logic commit_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pass <= 1'b0;
    end else if (cmt_pass_req) begin
      commit_pass <= 1'b1;
    end else if (leg_req) begin
      commit_pass <= 1'b0;
    end
  end

  c_conflict_iteration : cover property (@(posedge clk) disable iff (!rst_n)
      pass_open && !stopped && emem_conflict && sch_valid_pc && !commit_pass);
  c_conflict_commit : cover property (@(posedge clk) disable iff (!rst_n)
      pass_open && !stopped && emem_conflict && sch_valid_pc && commit_pass);
  c_abort_conflict : cover property (@(posedge clk) disable iff (!rst_n)
      sch_pass_done && sch_pass_abort && sch_abort_code == CODE_W'(1));
  c_abort_watchdog : cover property (@(posedge clk) disable iff (!rst_n)
      sch_pass_done && sch_pass_abort && sch_abort_code == CODE_W'(2));

  // Interlock holds at the start of a layer and at the iteration wrap
  c_hold_layer_boundary : cover property (@(posedge clk) disable iff (!rst_n)
      sch_stall && sch_ctl_hz[CTL_LAYER_START] && !sch_ctl_hz[CTL_ITER_START]);
  c_hold_iteration_wrap : cover property (@(posedge clk) disable iff (!rst_n)
      sch_stall && sch_ctl_hz[CTL_ITER_START]);

  c_scan_hold : cover property (@(posedge clk) disable iff (!rst_n)
      sch_stall && sch_ctl_hz[2:0] == MODE_SCAN);
  c_mark_write : cover property (@(posedge clk) disable iff (!rst_n)
      sch_valid_wb && sch_ctl_wb[2:0] == MODE_MARK_FAR);

  c_flight_limit : cover property (@(posedge clk) disable iff (!rst_n) sch_busy && flight_full);

endmodule
