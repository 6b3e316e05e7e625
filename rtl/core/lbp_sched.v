// ============================================================================
// lbp_sched.v : layer scheduler, segment issue and stage control
// ============================================================================

module lbp_sched (
    clk,
    rst_n,
    host_cfg_flooding,
    ctx_l_it,
    ctx_l_cm,
    leg_pass_req,
    leg_pass_mode,
    leg_pass_first_iter,
    leg_pass_cap,
    leg_osd_active,
    osd_pass_req,
    osd_pass_mode,
    cmt_pass_req,
    ctx_desc_dec,
    emem_conflict,
    vpu_hazard_hz,
    osd_hold_hz,
    chk_iter_fail,
    chk_iter_id,
    sch_issue_free,
    sch_issue_decide,
    sch_issue_id,
    sch_addr_tf,
    sch_stall_iter,
    sch_stall_scan,
    sch_pass_start,
    sch_valid_dec,
    sch_mode_dec,
    sch_valid_pc,
    sch_ctl_pc,
    sch_addr_pc,
    sch_valid_hz,
    sch_ctl_hz,
    sch_valid_rx,
    sch_ctl_rx,
    sch_valid_cn1,
    sch_ctl_cn1,
    sch_valid_cn2,
    sch_ctl_cn2,
    sch_valid_fn,
    sch_ctl_fn,
    sch_valid_out_early,
    sch_valid_out,
    sch_ctl_out,
    sch_valid_wx,
    sch_ctl_wx,
    sch_addr_wx,
    sch_valid_wb,
    sch_ctl_wb,
    sch_busy,
    sch_pass_done,
    sch_pass_abort,
    sch_abort_code,
    sch_run_iters,
    sch_run_converged,
    sch_hold_cycle
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SECT_W = 9;
  localparam integer ADDR_W = LBP_SEG_ADDR_W;
  localparam integer CTL_W = LBP_CTL_W;
  localparam integer CODE_W = LBP_ERR_CODE_W;
  localparam integer QUEUE_DEPTH = LBP_FLIGHT_DEPTH;
  localparam integer QUEUE_PTR_W = LBP_FLIGHT_W;
  localparam integer COUNT_W = LBP_FLIGHT_W + 1;
  localparam integer HOLD_W = 8;
  localparam integer CAP_W = LBP_CAP_W;
  localparam integer ID_W = LBP_ITER_ID_W;

  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam [QUEUE_PTR_W-1:0] QUEUE_PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = LBP_FLIGHT_DEPTH[COUNT_W-1:0];
  localparam [HOLD_W-1:0] HOLD_ONE = 1;
  localparam [HOLD_W-1:0] HOLD_LIMIT = LBP_WATCHDOG_HOLD[HOLD_W-1:0];
  localparam [CAP_W-1:0] CAP_ONE = 1;

  // Marks that close the youngest issued segment on a fatal stop
  localparam [CTL_W-1:0] CTL_END_MARK = (1 << LBP_CTL_GRP_LAST) | (1 << LBP_CTL_PASS_LAST);

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire host_cfg_flooding;
  input wire [SECT_W-1:0] ctx_l_it;
  input wire [SECT_W-1:0] ctx_l_cm;
  input wire leg_pass_req;
  input wire [LBP_CTL_MODE_W-1:0] leg_pass_mode;
  input wire leg_pass_first_iter;
  input wire [CAP_W-1:0] leg_pass_cap;
  input wire leg_osd_active;
  input wire osd_pass_req;
  input wire [LBP_CTL_MODE_W-1:0] osd_pass_mode;
  input wire cmt_pass_req;
  input wire [LBP_DESC_W-1:0] ctx_desc_dec;
  input wire emem_conflict;
  input wire [LBP_PLANES-1:0] vpu_hazard_hz;
  input wire osd_hold_hz;
  input wire chk_iter_fail;
  input wire [ID_W-1:0] chk_iter_id;
  output wire sch_issue_free;
  output wire sch_issue_decide;
  output wire [ID_W-1:0] sch_issue_id;
  output wire [ADDR_W-1:0] sch_addr_tf;
  output wire sch_stall_iter;
  output wire sch_stall_scan;
  output wire sch_pass_start;
  output wire sch_valid_dec;
  output wire [LBP_CTL_MODE_W-1:0] sch_mode_dec;
  output wire sch_valid_pc;
  output wire [CTL_W-1:0] sch_ctl_pc;
  output wire [ADDR_W-1:0] sch_addr_pc;
  output wire sch_valid_hz;
  output wire [CTL_W-1:0] sch_ctl_hz;
  output wire sch_valid_rx;
  output wire [CTL_W-1:0] sch_ctl_rx;
  output wire sch_valid_cn1;
  output wire [CTL_W-1:0] sch_ctl_cn1;
  output wire sch_valid_cn2;
  output wire [CTL_W-1:0] sch_ctl_cn2;
  output wire sch_valid_fn;
  output wire [CTL_W-1:0] sch_ctl_fn;
  output wire sch_valid_out_early;
  output wire sch_valid_out;
  output wire [CTL_W-1:0] sch_ctl_out;
  output wire sch_valid_wx;
  output wire [CTL_W-1:0] sch_ctl_wx;
  output wire [ADDR_W-1:0] sch_addr_wx;
  output wire sch_valid_wb;
  output wire [CTL_W-1:0] sch_ctl_wb;
  output wire sch_busy;
  output wire sch_pass_done;
  output wire sch_pass_abort;
  output wire [CODE_W-1:0] sch_abort_code;
  output wire [CAP_W-1:0] sch_run_iters;
  output wire sch_run_converged;
  output wire sch_hold_cycle;

  // ==========================================================================
  // Pass requests
  // ==========================================================================
  reg                       pass_active_q;
  reg                       pass_start_q;
  reg  [LBP_CTL_MODE_W-1:0] pass_mode_q;
  reg                       pass_first_q;
  reg                       pass_flood_q;
  reg                       pass_run_q;
  reg                       pass_abort_q;
  reg  [        CODE_W-1:0] pass_code_q;

  wire                      leg_req;
  wire [LBP_CTL_MODE_W-1:0] leg_mode;
  wire                      req_any;
  wire                      req_accept;
  wire [LBP_CTL_MODE_W-1:0] req_mode;
  wire [        ADDR_W-1:0] req_base;
  wire [        SECT_W-1:0] req_len;
  wire [        ADDR_W-1:0] req_end;
  wire                      req_run;
  wire [         CAP_W-1:0] req_cap;

  // Leg requests come from lbp_osd while it holds the window
  assign leg_req    = leg_pass_req | (leg_osd_active & osd_pass_req);
  assign leg_mode   = leg_osd_active ? osd_pass_mode : leg_pass_mode;

  // Leg passes walk the iteration section, commit passes the commit section.
  // A layered ITER pass is a run that walks the section up to its cap.
  assign req_any    = leg_req | cmt_pass_req;
  assign req_accept = req_any & ~pass_active_q;
  assign req_mode   = leg_req ? leg_mode : LBP_MODE_OUTPUT;
  assign req_base   = leg_req ? {ADDR_W{1'b0}} : ctx_l_it;
  assign req_len    = leg_req ? ctx_l_it : ctx_l_cm;
  assign req_end    = req_base + req_len - ADDR_ONE;
  assign req_run    = leg_req & (leg_mode == LBP_MODE_ITER) & ~host_cfg_flooding;
  assign req_cap    = (leg_pass_cap == {CAP_W{1'b0}}) ? CAP_ONE : leg_pass_cap;

  // ==========================================================================
  // Issue, throttle and fatal stop
  // ==========================================================================
  reg                iss_active_q;
  reg  [ ADDR_W-1:0] iss_addr_q;
  reg  [ ADDR_W-1:0] iss_end_q;
  reg  [COUNT_W-1:0] flight_count_q;
  reg  [ HOLD_W-1:0] hold_count_q;
  reg                hold_cycle_q;
  reg                mark_now_q;

  reg  [  CTL_W-1:0] ctl_tf;
  reg                valid_dec_q;
  reg  [  CTL_W-1:0] ctl_dec_q;
  reg  [ ADDR_W-1:0] addr_dec_q;
  reg                layer_next_q;
  reg                valid_pc_q;
  reg  [  CTL_W-1:0] ctl_pc_q;
  reg  [ ADDR_W-1:0] addr_pc_q;
  reg                valid_hz_q;
  reg  [  CTL_W-1:0] ctl_hz_q;

  reg                valid_rx_q;
  reg  [  CTL_W-1:0] ctl_rx_q;
  reg                valid_cn1_q;
  reg                valid_cn2_q;
  reg  [COUNT_W-1:0] group_segs_q;

  wire               younger_hz;
  wire               younger_rx;
  wire               younger_cn1;
  wire               younger_cn2;
  wire               younger_fn;
  wire               flight_full;
  wire               hold_now;
  wire               watchdog_trip;
  wire               conflict_now;
  wire               fatal_now;
  wire               issue_want;
  wire               issue_go;
  wire               issue_last;
  wire               iter_mode;
  wire               mark_pc;
  wire               mark_hz;
  wire               mark_rx;
  wire               mark_cn1;
  wire               mark_cn2;
  wire               mark_fn;
  wire               mark_tail;

  // A segment in an earlier stage than the one named
  assign younger_hz  = valid_dec_q | valid_pc_q;
  assign younger_rx  = younger_hz | valid_hz_q;
  assign younger_cn1 = younger_rx | valid_rx_q;
  assign younger_cn2 = younger_cn1 | valid_cn1_q;
  assign younger_fn  = younger_cn2 | valid_cn2_q;

  assign flight_full = flight_count_q == COUNT_FULL;
  assign iter_mode   = pass_mode_q == LBP_MODE_ITER;

  // ==========================================================================
  // Iteration decision of a layered run
  // ==========================================================================
  // After ITER_END of iteration i the run waits at address 0. It goes on at
  // once when a row of i has already failed in the first cycle of the wait,
  // and otherwise decides once ITER_END of i has passed the checker, two
  // cycles after RX. Iteration i is named by {1, i[0]}, and the checker
  // names no iteration after a pass start.
  //
  // A hold at HZ with ITER_END of i at TF lets a row of i fail before that
  // ITER_END is issued, and after the early go a section of five addresses
  // issues ITER_END of i + 1 before that of i has passed the checker. The
  // end markers are therefore counted as they pass RX + 1, and only the
  // marker of the iteration being decided can end or continue the wait.
  reg              decide_q;
  reg              decide_first_q;
  reg              decided_q;
  reg  [CAP_W-1:0] run_iters_q;
  reg  [CAP_W-1:0] run_cap_q;
  reg              run_converged_q;
  reg              end_rx1_q;
  reg              end_rx2_q;
  reg  [CAP_W-1:0] end_iters_q;

  wire [ ID_W-1:0] iter_id;
  wire             iter_failed;
  wire             below_cap;
  wire             end_own;
  wire             decide_now;
  wire             run_next;
  wire             run_end;

  assign iter_id     = {1'b1, run_iters_q[0]};
  assign iter_failed = chk_iter_fail & (chk_iter_id == iter_id);
  assign below_cap   = run_iters_q < run_cap_q;
  assign end_own     = end_rx2_q & (end_iters_q == run_iters_q);
  assign decide_now  = decide_first_q | decided_q | end_own;
  assign run_next    = decide_q & iter_failed & below_cap & decide_now;
  assign run_end     = decide_q & end_own & ~(iter_failed & below_cap);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_rx1_q   <= 1'b0;
      end_rx2_q   <= 1'b0;
      end_iters_q <= {CAP_W{1'b0}};
    end else begin
      end_rx1_q <= valid_rx_q & (ctl_rx_q[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER) &
          ctl_rx_q[LBP_CTL_ITER_END];
      end_rx2_q <= end_rx1_q;
      if (req_accept) begin
        end_iters_q <= {CAP_W{1'b0}};
      end else if (end_rx1_q) begin
        end_iters_q <= end_iters_q + CAP_ONE;
      end
    end
  end

  // ==========================================================================
  // Stall and issue
  // ==========================================================================
  // The interlock applies to layered ITER passes only. A SCAN pass holds
  // HZ while the row collector cannot take the next group end. Both terms
  // are flip-flops loaded from the next state of the pass and HZ registers,
  // because every unit that stalls forms the stall from them.
  reg                       stall_iter_q;
  reg                       stall_scan_q;

  wire                      pass_flood_next;
  wire [LBP_CTL_MODE_W-1:0] pass_mode_next;
  wire                      pass_abort_next;
  wire                      valid_hz_next;
  wire                      sch_stall;
  wire                      interlock;

  assign pass_flood_next = req_accept ? host_cfg_flooding : pass_flood_q;
  assign pass_mode_next  = req_accept ? req_mode : pass_mode_q;
  assign pass_abort_next = ~req_accept & (pass_abort_q | fatal_now);
  assign valid_hz_next   = sch_stall ? valid_hz_q : valid_pc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_flood_q <= 1'b1;
      pass_mode_q  <= LBP_MODE_ITER;
      pass_abort_q <= 1'b0;
      valid_hz_q   <= 1'b0;
      stall_iter_q <= 1'b0;
      stall_scan_q <= 1'b0;
    end else begin
      pass_flood_q <= pass_flood_next;
      pass_mode_q <= pass_mode_next;
      pass_abort_q <= pass_abort_next;
      valid_hz_q <= valid_hz_next;
      stall_iter_q <= ~pass_flood_next & (pass_mode_next == LBP_MODE_ITER) & valid_hz_next &
          ~pass_abort_next;
      stall_scan_q <= (pass_mode_next == LBP_MODE_SCAN) & valid_hz_next & ~pass_abort_next;
    end
  end

  lbp_stall u_stall (
      .stall_iter(stall_iter_q),
      .stall_scan(stall_scan_q),
      .hazard    (vpu_hazard_hz),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  assign interlock     = stall_iter_q & (|vpu_hazard_hz);

  // A hold is a stall of either cause or a throttled issue. Once a pass is
  // aborted nothing holds, so every issued segment can drain.
  assign issue_want    = iss_active_q & (~decide_q | run_next);
  assign hold_now      = pass_active_q & ~pass_abort_q & (sch_stall | (issue_want & flight_full));
  assign watchdog_trip = hold_now & (hold_count_q == HOLD_LIMIT);
  assign conflict_now  = pass_active_q & ~pass_abort_q & emem_conflict & valid_pc_q;
  assign fatal_now     = conflict_now | watchdog_trip;

  // The stop is registered, so neither the stall nor the TF read depends on
  // the conflict or the watchdog in the same cycle. A segment may still be
  // issued in the cycle of the stop.
  assign issue_go      = issue_want & ~sch_stall & ~flight_full;
  assign issue_last    = iss_addr_q == iss_end_q;

  // In the cycle after a fatal stop the youngest issued segment closes its
  // group and the pass, so the truncated group reaches FN and drains like
  // any other. It is marked as it leaves its stage. When it already waits
  // for OUT, the open group gets its FN and the queue tail gets the marks.
  assign mark_pc       = mark_now_q & valid_dec_q;
  assign mark_hz       = mark_now_q & ~valid_dec_q & valid_pc_q;
  assign mark_rx       = mark_now_q & ~younger_hz & valid_hz_q;
  assign mark_cn1      = mark_now_q & ~younger_rx & valid_rx_q;
  assign mark_cn2      = mark_now_q & ~younger_cn1 & valid_cn1_q;
  assign mark_fn       = mark_now_q & ~younger_cn2 & valid_cn2_q;
  assign mark_tail     = mark_now_q & ~younger_fn & (group_segs_q != COUNT_ZERO);

  // Pass control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q   <= 1'b0;
      pass_start_q    <= 1'b0;
      pass_first_q    <= 1'b0;
      pass_run_q      <= 1'b0;
      mark_now_q      <= 1'b0;
      decide_first_q  <= 1'b0;
      decided_q       <= 1'b0;
      pass_code_q     <= LBP_JOB_OK;
      iss_active_q    <= 1'b0;
      iss_addr_q      <= {ADDR_W{1'b0}};
      iss_end_q       <= {ADDR_W{1'b0}};
      decide_q        <= 1'b0;
      run_iters_q     <= CAP_ONE;
      run_cap_q       <= CAP_ONE;
      run_converged_q <= 1'b0;
    end else begin
      decide_first_q <= 1'b0;
      if (issue_go || !decide_q) begin
        decided_q <= 1'b0;
      end else if (run_next) begin
        decided_q <= 1'b1;
      end

      pass_start_q <= req_accept;
      mark_now_q   <= fatal_now;
      if (req_accept) begin
        pass_active_q   <= 1'b1;
        pass_first_q    <= leg_req & leg_pass_first_iter;
        pass_run_q      <= req_run;
        pass_code_q     <= LBP_JOB_OK;
        iss_active_q    <= req_len != {SECT_W{1'b0}};
        iss_addr_q      <= req_base;
        iss_end_q       <= req_end;
        decide_q        <= 1'b0;
        run_iters_q     <= CAP_ONE;
        run_cap_q       <= req_run ? req_cap : CAP_ONE;
        run_converged_q <= 1'b0;
      end else begin
        if (sch_pass_done) begin
          pass_active_q <= 1'b0;
        end
        if (fatal_now) begin
          pass_code_q  <= conflict_now ? LBP_JOB_CONFLICT : LBP_JOB_WATCHDOG;
          iss_active_q <= 1'b0;
          decide_q     <= 1'b0;
        end else if (run_end) begin
          iss_active_q    <= 1'b0;
          decide_q        <= 1'b0;
          run_converged_q <= ~iter_failed;
        end else if (issue_go) begin
          if (decide_q) begin
            decide_q    <= 1'b0;
            run_iters_q <= run_iters_q + CAP_ONE;
          end
          if (issue_last && pass_run_q) begin
            iss_addr_q     <= {ADDR_W{1'b0}};
            decide_q       <= 1'b1;
            decide_first_q <= 1'b1;
            pass_first_q   <= 1'b0;
          end else if (issue_last) begin
            iss_active_q <= 1'b0;
          end else begin
            iss_addr_q <= iss_addr_q + ADDR_ONE;
          end
        end
      end
    end
  end

  // Watchdog and hold statistics
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= {HOLD_W{1'b0}};
      hold_cycle_q <= 1'b0;
    end else begin
      hold_cycle_q <= interlock;
      if (hold_now && !watchdog_trip) begin
        hold_count_q <= hold_count_q + HOLD_ONE;
      end else begin
        hold_count_q <= {HOLD_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // TF, DEC, PC and HZ
  // ==========================================================================
  // The last address of every walk closes a group, so a table without a
  // final GROUP_LAST still drains. LAYER_LAST counts only with GROUP_LAST,
  // because a boundary inside a group would make a segment wait for a write
  // that needs the segment itself to reach FN. Address 0 always starts a
  // layer, so the iteration wrap is a boundary whatever the table says.
  always @(*) begin
    ctl_tf                                   = {CTL_W{1'b0}};
    ctl_tf[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] = pass_mode_q;
    ctl_tf[LBP_CTL_FIRST_IT]                 = pass_first_q;
    ctl_tf[LBP_CTL_PASS_LAST]                = issue_last;
    ctl_tf[LBP_CTL_FLOODING]                 = pass_flood_q;
    ctl_tf[LBP_CTL_ITER_START]               = iter_mode & (iss_addr_q == {ADDR_W{1'b0}});
    ctl_tf[LBP_CTL_ITER_END]                 = iter_mode & issue_last;
    ctl_tf[LBP_CTL_LAYER_START]              = iter_mode & (iss_addr_q == {ADDR_W{1'b0}});
  end

  reg  [CTL_W-1:0] sch_ctl_dec;
  wire             dec_iter;
  wire             dec_group_last;
  wire             dec_layer_end;
  wire             dec_layer_start;

  assign dec_iter        = ctl_dec_q[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER;
  assign dec_group_last  = ctx_desc_dec[LBP_DESC_LAST] | ctl_dec_q[LBP_CTL_PASS_LAST];
  assign dec_layer_end   = ctx_desc_dec[LBP_DESC_LAYER] & ctx_desc_dec[LBP_DESC_LAST];
  assign dec_layer_start = ctl_dec_q[LBP_CTL_LAYER_START] | (layer_next_q & dec_iter);

  always @(*) begin
    sch_ctl_dec                      = ctl_dec_q;
    sch_ctl_dec[LBP_CTL_GRP_FIRST]   = ctx_desc_dec[LBP_DESC_FIRST];
    sch_ctl_dec[LBP_CTL_GRP_LAST]    = dec_group_last;
    sch_ctl_dec[LBP_CTL_LAYER_END]   = dec_layer_end;
    sch_ctl_dec[LBP_CTL_LAYER_START] = dec_layer_start;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_dec_q  <= 1'b0;
      ctl_dec_q    <= {CTL_W{1'b0}};
      addr_dec_q   <= {ADDR_W{1'b0}};
      layer_next_q <= 1'b0;
      valid_pc_q   <= 1'b0;
      ctl_pc_q     <= {CTL_W{1'b0}};
      addr_pc_q    <= {ADDR_W{1'b0}};
      ctl_hz_q     <= {CTL_W{1'b0}};
    end else if (!sch_stall) begin
      valid_dec_q <= issue_go;
      if (issue_go) begin
        ctl_dec_q  <= ctl_tf;
        addr_dec_q <= iss_addr_q;
      end

      if (req_accept) begin
        layer_next_q <= 1'b0;
      end else if (valid_dec_q) begin
        layer_next_q <= sch_ctl_dec[LBP_CTL_LAYER_END];
      end

      valid_pc_q <= valid_dec_q;
      ctl_pc_q   <= sch_ctl_dec | (mark_pc ? CTL_END_MARK : {CTL_W{1'b0}});
      addr_pc_q  <= addr_dec_q;

      ctl_hz_q   <= ctl_pc_q | (mark_hz ? CTL_END_MARK : {CTL_W{1'b0}});
    end
  end

  // The context store forms issue_go again from these register terms, the
  // checker's result and its own stall
  assign sch_issue_free   = iss_active_q & ~flight_full & ~decide_q;
  assign sch_issue_decide = iss_active_q & ~flight_full & decide_q & below_cap & decide_now;
  assign sch_issue_id     = iter_id;

  assign sch_addr_tf      = iss_addr_q;
  assign sch_stall_iter   = stall_iter_q;
  assign sch_stall_scan   = stall_scan_q;
  assign sch_pass_start   = pass_start_q;
  assign sch_valid_dec    = valid_dec_q;
  assign sch_mode_dec     = ctl_dec_q[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];
  assign sch_valid_pc     = valid_pc_q;
  assign sch_ctl_pc       = ctl_pc_q;
  assign sch_addr_pc      = addr_pc_q;
  assign sch_valid_hz     = valid_hz_q;
  assign sch_ctl_hz       = ctl_hz_q;

  // ==========================================================================
  // RX, CN1, CN2 and FN
  // ==========================================================================
  reg  [         CTL_W-1:0] ctl_cn1_q;
  reg  [         CTL_W-1:0] ctl_cn2_q;
  reg                       valid_fn_q;
  reg  [         CTL_W-1:0] ctl_fn_q;
  reg  [       COUNT_W-1:0] fn_segs_q;
  reg                       bit_retire_rx1_q;
  reg                       bit_retire_rx2_q;

  reg  [         CTL_W-1:0] queue_ctl        [0:QUEUE_DEPTH-1];
  reg  [   QUEUE_PTR_W-1:0] queue_wr_q;

  wire [LBP_CTL_MODE_W-1:0] rx_mode;
  wire                      rx_mark;
  wire                      rx_iter;
  wire [         CTL_W-1:0] ctl_cn2_end;
  wire                      last_cn2;
  wire [       COUNT_W-1:0] group_segs_cn2;
  wire [   QUEUE_PTR_W-1:0] queue_tail;
  wire [         CTL_W-1:0] ctl_tail_end;

  // Bit-mode segments end at RX, and MARK segments are written back like
  // ITER segments
  assign rx_mode        = ctl_rx_q[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];
  assign rx_mark        = (rx_mode == LBP_MODE_MARK_NEAR) | (rx_mode == LBP_MODE_MARK_FAR);
  assign rx_iter        = (rx_mode == LBP_MODE_ITER) | rx_mark;
  assign ctl_cn2_end    = ctl_cn2_q | (mark_fn ? CTL_END_MARK : {CTL_W{1'b0}});
  assign last_cn2       = ctl_cn2_end[LBP_CTL_GRP_LAST];
  assign group_segs_cn2 = group_segs_q + COUNT_ONE;
  assign queue_tail     = queue_wr_q - QUEUE_PTR_ONE;
  assign ctl_tail_end   = queue_ctl[queue_tail] | CTL_END_MARK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_rx_q       <= 1'b0;
      ctl_rx_q         <= {CTL_W{1'b0}};
      valid_cn1_q      <= 1'b0;
      ctl_cn1_q        <= {CTL_W{1'b0}};
      valid_cn2_q      <= 1'b0;
      ctl_cn2_q        <= {CTL_W{1'b0}};
      valid_fn_q       <= 1'b0;
      ctl_fn_q         <= {CTL_W{1'b0}};
      group_segs_q     <= COUNT_ZERO;
      fn_segs_q        <= COUNT_ZERO;
      bit_retire_rx1_q <= 1'b0;
      bit_retire_rx2_q <= 1'b0;
    end else begin
      valid_rx_q       <= valid_hz_q & ~sch_stall;
      ctl_rx_q         <= ctl_hz_q | (mark_rx ? CTL_END_MARK : {CTL_W{1'b0}});

      valid_cn1_q      <= valid_rx_q & rx_iter;
      ctl_cn1_q        <= ctl_rx_q | (mark_cn1 ? CTL_END_MARK : {CTL_W{1'b0}});
      valid_cn2_q      <= valid_cn1_q;
      ctl_cn2_q        <= ctl_cn1_q | (mark_cn2 ? CTL_END_MARK : {CTL_W{1'b0}});

      bit_retire_rx1_q <= valid_rx_q & ~rx_iter;
      bit_retire_rx2_q <= bit_retire_rx1_q;

      // Group size, counted at CN2 and handed to FN with the last segment
      valid_fn_q       <= (valid_cn2_q & last_cn2) | mark_tail;
      if (valid_cn2_q) begin
        if (last_cn2) begin
          group_segs_q <= COUNT_ZERO;
          fn_segs_q    <= group_segs_cn2;
          ctl_fn_q     <= ctl_cn2_end;
        end else begin
          group_segs_q <= group_segs_cn2;
        end
      end else if (mark_tail) begin
        group_segs_q <= COUNT_ZERO;
        fn_segs_q    <= group_segs_q;
        ctl_fn_q     <= ctl_tail_end;
      end
    end
  end

  assign sch_valid_rx  = valid_rx_q;
  assign sch_ctl_rx    = ctl_rx_q;
  assign sch_valid_cn1 = valid_cn1_q;
  assign sch_ctl_cn1   = ctl_cn1_q;
  assign sch_valid_cn2 = valid_cn2_q;
  assign sch_ctl_cn2   = ctl_cn2_q;
  assign sch_valid_fn  = valid_fn_q;
  assign sch_ctl_fn    = ctl_fn_q;

  // ==========================================================================
  // OUT drain
  // ==========================================================================
  // Segments wait in read order. ready_count holds the segments whose group
  // has passed FN and that have not left, and one leaves every cycle while
  // it is not zero.
  reg  [QUEUE_PTR_W-1:0] queue_rd_q;
  reg  [    COUNT_W-1:0] ready_count_q;
  reg                    out_valid_q;
  reg  [     ADDR_W-1:0] out_addr_q;
  reg                    valid_wx_q;
  reg  [      CTL_W-1:0] ctl_wx_q;
  reg  [     ADDR_W-1:0] addr_wx_q;
  reg                    valid_wb_q;
  reg  [      CTL_W-1:0] ctl_wb_q;

  wire [    COUNT_W-1:0] ready_add;
  wire [    COUNT_W-1:0] ready_sub;
  wire [    COUNT_W-1:0] ready_next;
  wire [      CTL_W-1:0] ctl_out;

  assign ready_add  = valid_fn_q ? fn_segs_q : COUNT_ZERO;
  assign ready_sub  = out_valid_q ? COUNT_ONE : COUNT_ZERO;
  assign ready_next = ready_count_q + ready_add - ready_sub;

  always @(posedge clk) begin
    if (valid_cn2_q) begin
      queue_ctl[queue_wr_q] <= ctl_cn2_end;
    end else if (mark_tail) begin
      queue_ctl[queue_tail] <= ctl_tail_end;
    end
  end

  // The head word is forced to zero while no segment leaves
  assign ctl_out = queue_ctl[queue_rd_q] & {CTL_W{out_valid_q}};

  // ITER passes start at address 0 and leave in read order, so the write
  // address counts the segments that have left and wraps with the run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q    <= {QUEUE_PTR_W{1'b0}};
      queue_rd_q    <= {QUEUE_PTR_W{1'b0}};
      ready_count_q <= COUNT_ZERO;
      out_valid_q   <= 1'b0;
      out_addr_q    <= {ADDR_W{1'b0}};
      valid_wx_q    <= 1'b0;
      ctl_wx_q      <= {CTL_W{1'b0}};
      addr_wx_q     <= {ADDR_W{1'b0}};
      valid_wb_q    <= 1'b0;
      ctl_wb_q      <= {CTL_W{1'b0}};
    end else begin
      if (valid_cn2_q) begin
        queue_wr_q <= queue_wr_q + QUEUE_PTR_ONE;
      end
      if (out_valid_q) begin
        queue_rd_q <= queue_rd_q + QUEUE_PTR_ONE;
      end
      ready_count_q <= ready_next;
      out_valid_q   <= sch_valid_out_early;

      if (req_accept) begin
        out_addr_q <= {ADDR_W{1'b0}};
      end else if (out_valid_q && out_addr_q == iss_end_q) begin
        out_addr_q <= {ADDR_W{1'b0}};
      end else if (out_valid_q) begin
        out_addr_q <= out_addr_q + ADDR_ONE;
      end

      valid_wx_q <= out_valid_q;
      ctl_wx_q   <= ctl_out;
      addr_wx_q  <= out_addr_q;
      valid_wb_q <= valid_wx_q;
      ctl_wb_q   <= ctl_wx_q;
    end
  end

  // The units with wide OUT loads register their own copies of the next
  // OUT valid, so this flip-flop drives none of them
  assign sch_valid_out_early = ready_next != COUNT_ZERO;
  assign sch_valid_out       = out_valid_q;
  assign sch_ctl_out         = ctl_out;
  assign sch_valid_wx        = valid_wx_q;
  assign sch_ctl_wx          = ctl_wx_q;
  assign sch_addr_wx         = addr_wx_q;
  assign sch_valid_wb        = valid_wb_q;
  assign sch_ctl_wb          = ctl_wb_q;

  // ==========================================================================
  // Segments in flight and pass end
  // ==========================================================================
  // A segment counts from TF until it retires: at WB for ITER and MARK, two
  // cycles after RX for the bit modes. Counting from TF bounds HZ to WB as well.
  wire flight_retire;
  wire pass_finish;

  assign flight_retire = valid_wb_q | bit_retire_rx2_q;
  assign pass_finish   = pass_active_q & ~pass_start_q & ~iss_active_q &
      (flight_count_q == COUNT_ZERO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_count_q <= COUNT_ZERO;
    end else if (issue_go && !flight_retire) begin
      flight_count_q <= flight_count_q + COUNT_ONE;
    end else if (!issue_go && flight_retire) begin
      flight_count_q <= flight_count_q - COUNT_ONE;
    end
  end

  assign sch_busy          = pass_active_q;
  assign sch_pass_done     = pass_finish;
  assign sch_pass_abort    = pass_finish & pass_abort_q;
  assign sch_abort_code    = pass_code_q;
  assign sch_run_iters     = run_iters_q;
  assign sch_run_converged = run_converged_q;
  assign sch_hold_cycle    = hold_cycle_q;

endmodule
