// ============================================================================
// lbp_queue_bound_formal.sv : OUT and route queue occupancy bound
// ============================================================================

module lbp_queue_bound_formal (
    clk,
    rst_n,
    host_cfg_flooding,
    ctx_l_it,
    ctx_l_cm,
    leg_pass_req,
    leg_pass_mode,
    leg_pass_first_iter,
    leg_pass_cap,
    cmt_pass_req,
    ctx_desc_dec,
    emem_conflict,
    vpu_hazard_hz,
    osd_hold_hz,
    chk_iter_fail,
    chk_iter_id
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int SECT_W = 9;
  localparam int ADDR_W = LBP_SEG_ADDR_W;
  localparam int CTL_W = LBP_CTL_W;
  localparam int CODE_W = LBP_ERR_CODE_W;
  localparam int CAP_W = LBP_CAP_W;
  localparam int ID_W = LBP_ITER_ID_W;
  localparam int COUNT_W = 8;
  localparam int GROUP_MAX = LBP_MAX_ROW_SEGS;
  localparam int OUT_BOUND = GROUP_MAX + 2;
  localparam int ROUTE_BOUND = GROUP_MAX + 4;

  input logic clk;
  input logic rst_n;
  input logic host_cfg_flooding;
  input logic [SECT_W-1:0] ctx_l_it;
  input logic [SECT_W-1:0] ctx_l_cm;
  input logic leg_pass_req;
  input logic [LBP_CTL_MODE_W-1:0] leg_pass_mode;
  input logic leg_pass_first_iter;
  input logic [CAP_W-1:0] leg_pass_cap;
  input logic cmt_pass_req;
  input logic [LBP_DESC_W-1:0] ctx_desc_dec;
  input logic emem_conflict;
  input logic [LBP_PLANES-1:0] vpu_hazard_hz;
  input logic osd_hold_hz;
  input logic chk_iter_fail;
  input logic [ID_W-1:0] chk_iter_id;

  logic sch_issue_free;
  logic sch_issue_decide;
  logic [ID_W-1:0] sch_issue_id;
  logic [ADDR_W-1:0] sch_addr_tf;
  logic sch_stall_iter;
  logic sch_stall_scan;
  logic sch_stall;
  logic sch_pass_start;
  logic sch_valid_dec;
  logic [LBP_CTL_MODE_W-1:0] sch_mode_dec;
  logic sch_valid_pc;
  logic [CTL_W-1:0] sch_ctl_pc;
  logic [ADDR_W-1:0] sch_addr_pc;
  logic sch_valid_hz;
  logic [CTL_W-1:0] sch_ctl_hz;
  logic [ADDR_W-1:0] sch_addr_hz;
  logic sch_valid_rx;
  logic [CTL_W-1:0] sch_ctl_rx;
  logic sch_valid_cn1;
  logic [CTL_W-1:0] sch_ctl_cn1;
  logic sch_valid_cn2;
  logic [CTL_W-1:0] sch_ctl_cn2;
  logic sch_valid_fn;
  logic [CTL_W-1:0] sch_ctl_fn;
  logic sch_valid_out_early;
  logic sch_valid_out;
  logic [CTL_W-1:0] sch_ctl_out;
  logic sch_valid_wx;
  logic [CTL_W-1:0] sch_ctl_wx;
  logic [ADDR_W-1:0] sch_addr_wx;
  logic sch_valid_wb;
  logic [CTL_W-1:0] sch_ctl_wb;
  logic [ADDR_W-1:0] sch_addr_wb;
  logic sch_busy;
  logic sch_pass_done;
  logic sch_pass_abort;
  logic [CODE_W-1:0] sch_abort_code;
  logic [CAP_W-1:0] sch_run_iters;
  logic sch_run_converged;
  logic sch_hold_cycle;

  lbp_sched dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_cfg_flooding  (host_cfg_flooding),
      .ctx_l_it           (ctx_l_it),
      .ctx_l_cm           (ctx_l_cm),
      .leg_pass_req       (leg_pass_req),
      .leg_pass_mode      (leg_pass_mode),
      .leg_pass_first_iter(leg_pass_first_iter),
      .leg_pass_cap       (leg_pass_cap),
      .leg_osd_active     (1'b0),
      .osd_pass_req       (1'b0),
      .osd_pass_mode      (LBP_MODE_ITER),
      .cmt_pass_req       (cmt_pass_req),
      .ctx_desc_dec       (ctx_desc_dec),
      .emem_conflict      (emem_conflict),
      .vpu_hazard_hz      (vpu_hazard_hz),
      .osd_hold_hz        (osd_hold_hz),
      .chk_iter_fail      (chk_iter_fail),
      .chk_iter_id        (chk_iter_id),
      .sch_issue_free     (sch_issue_free),
      .sch_issue_decide   (sch_issue_decide),
      .sch_issue_id       (sch_issue_id),
      .sch_addr_tf        (sch_addr_tf),
      .sch_stall_iter     (sch_stall_iter),
      .sch_stall_scan     (sch_stall_scan),
      .sch_pass_start     (sch_pass_start),
      .sch_valid_dec      (sch_valid_dec),
      .sch_mode_dec       (sch_mode_dec),
      .sch_valid_pc       (sch_valid_pc),
      .sch_ctl_pc         (sch_ctl_pc),
      .sch_addr_pc        (sch_addr_pc),
      .sch_valid_hz       (sch_valid_hz),
      .sch_ctl_hz         (sch_ctl_hz),
      .sch_valid_rx       (sch_valid_rx),
      .sch_ctl_rx         (sch_ctl_rx),
      .sch_valid_cn1      (sch_valid_cn1),
      .sch_ctl_cn1        (sch_ctl_cn1),
      .sch_valid_cn2      (sch_valid_cn2),
      .sch_ctl_cn2        (sch_ctl_cn2),
      .sch_valid_fn       (sch_valid_fn),
      .sch_ctl_fn         (sch_ctl_fn),
      .sch_valid_out_early(sch_valid_out_early),
      .sch_valid_out      (sch_valid_out),
      .sch_ctl_out        (sch_ctl_out),
      .sch_valid_wx       (sch_valid_wx),
      .sch_ctl_wx         (sch_ctl_wx),
      .sch_addr_wx        (sch_addr_wx),
      .sch_valid_wb       (sch_valid_wb),
      .sch_ctl_wb         (sch_ctl_wb),
      .sch_busy           (sch_busy),
      .sch_pass_done      (sch_pass_done),
      .sch_pass_abort     (sch_pass_abort),
      .sch_abort_code     (sch_abort_code),
      .sch_run_iters      (sch_run_iters),
      .sch_run_converged  (sch_run_converged),
      .sch_hold_cycle     (sch_hold_cycle)
  );

  // Stall as the other units form it
  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (vpu_hazard_hz),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  // The scheduler keeps no HZ or WB address, so the harness rebuilds them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_addr_hz <= '0;
      sch_addr_wb <= '0;
    end else begin
      if (!sch_stall) sch_addr_hz <= sch_addr_pc;
      sch_addr_wb <= sch_addr_wx;
    end
  end

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  // One at a time to an idle scheduler, with the section lengths and the
  // order held through a pass
  logic [SECT_W-1:0] l_it_fixed;
  logic [SECT_W-1:0] l_cm_fixed;
  logic              flooding_fixed;

  always @(posedge clk) begin
    l_it_fixed     <= ctx_l_it;
    l_cm_fixed     <= ctx_l_cm;
    flooding_fixed <= host_cfg_flooding;
  end

  always @(*) begin
    assume (ctx_l_it >= 1 && ctx_l_it <= LBP_ITER_ADDRS);
    assume (ctx_l_cm <= LBP_SEG_ADDRS - ctx_l_it);
    if (started && sch_busy) begin
      assume (ctx_l_it == l_it_fixed && ctx_l_cm == l_cm_fixed);
      assume (host_cfg_flooding == flooding_fixed);
    end
    if (leg_pass_req || cmt_pass_req) assume (!sch_busy);
    assume (!(leg_pass_req && cmt_pass_req));
    if (leg_pass_req) begin
      assume (leg_pass_mode == LBP_MODE_ITER || leg_pass_mode == LBP_MODE_EVAL ||
              leg_pass_mode == LBP_MODE_MARK_NEAR || leg_pass_mode == LBP_MODE_MARK_FAR ||
              leg_pass_mode == LBP_MODE_SCAN);
    end
    if (cmt_pass_req) assume (ctx_l_cm != 0);
  end

  // ITER and MARK segments are written back, the other modes end at RX
  function automatic logic write_mode(input logic [LBP_CTL_MODE_W-1:0] mode);
    return mode == LBP_MODE_ITER || mode == LBP_MODE_MARK_NEAR || mode == LBP_MODE_MARK_FAR;
  endfunction

`ifdef CHECK_REACH
  // The witness is one flooding pass over two groups of GROUP_MAX
  // addresses, with no hold and no abort, which keeps the search short
  logic [ADDR_W-1:0] dec_addr;

  assign dec_addr = dut.addr_dec_q;

  always @(*) begin
    assume (host_cfg_flooding && !cmt_pass_req && !emem_conflict && vpu_hazard_hz == '0 &&
            !osd_hold_hz);
    assume (ctx_l_it == 2 * GROUP_MAX && leg_pass_mode == LBP_MODE_ITER);
    assume (ctx_desc_dec[LBP_DESC_FIRST] == (dec_addr == 0 || dec_addr == GROUP_MAX));
    assume (ctx_desc_dec[LBP_DESC_LAST] == (dec_addr == GROUP_MAX - 1 || dec_addr == 2 * GROUP_MAX - 1));
  end
`endif

  // --------------------------------------------------------------------------
  // Row groups of at most GROUP_MAX segments
  // --------------------------------------------------------------------------
  // Counted at CN2, where the scheduler counts them. The control word
  // reaches CN2 with the group bits it had at DEC, or with the end mark of a
  // fatal stop added, so a table within the row-group limit meets this. The
  // descriptors are otherwise free, and so are the hazard, conflict and
  // checker inputs.
  logic [5:0] group_run;

  always @(posedge clk) begin
    if (!rst_n || sch_pass_start) begin
      group_run <= '0;
    end else if (sch_valid_cn2) begin
      group_run <= sch_ctl_cn2[LBP_CTL_GRP_LAST] ? 6'd0 : group_run + 6'd1;
    end
  end

  always @(*) begin
    if (sch_valid_cn2 && group_run == GROUP_MAX - 1) assume (sch_ctl_cn2[LBP_CTL_GRP_LAST]);
  end

  // --------------------------------------------------------------------------
  // Queue occupancy
  // --------------------------------------------------------------------------
  // The OUT queue of lbp_vpu pushes at CN1 from a register of the RX valid,
  // and the route queue of lbp_edge_mem pushes every ITER and MARK read at
  // HZ (the lbp_edge_mem task proves a_push_is_iter_read). Both pop on
  // sch_valid_out.
  logic               rx_iter;
  logic               push_cn1;
  logic               route_push;
  logic [COUNT_W-1:0] out_held;
  logic [COUNT_W-1:0] route_held;

  assign rx_iter    = sch_valid_rx && write_mode(sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]);
  assign route_push = sch_valid_hz && !sch_stall && write_mode(sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]);

  always @(posedge clk) begin
    if (!rst_n) begin
      push_cn1   <= 1'b0;
      out_held   <= '0;
      route_held <= '0;
    end else begin
      push_cn1   <= rx_iter;
      out_held   <= out_held + COUNT_W'(push_cn1) - COUNT_W'(sch_valid_out);
      route_held <= route_held + COUNT_W'(route_push) - COUNT_W'(sch_valid_out);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants for the induction
  // --------------------------------------------------------------------------
  // Segments waiting for OUT: those of groups past FN (ready_count), the
  // group at FN, the open group's segments past CN2 and the one at CN2
  logic [COUNT_W-1:0] fn_held;
  logic [COUNT_W-1:0] waiting;
  logic [COUNT_W-1:0] staged;

  assign fn_held = sch_valid_fn ? COUNT_W'(dut.fn_segs_q) : '0;
  assign waiting = COUNT_W'(dut.ready_count_q) + fn_held + COUNT_W'(dut.group_segs_q) +
      COUNT_W'(sch_valid_cn2);

  // Every segment counted in flight sits in exactly one stage
  assign staged = COUNT_W'(sch_valid_dec) + COUNT_W'(sch_valid_pc) + COUNT_W'(sch_valid_hz) +
      COUNT_W'(sch_valid_rx) + COUNT_W'(sch_valid_cn1) + COUNT_W'(dut.bit_retire_rx1_q) +
      COUNT_W'(dut.bit_retire_rx2_q) + waiting + COUNT_W'(sch_valid_wx) + COUNT_W'(sch_valid_wb);

  // Every segment in flight belongs to the running pass, and only ITER and
  // MARK segments go past RX
  logic       iter_pass;
  logic [LBP_CTL_MODE_W-1:0] pass_mode;
  logic       modes_match;
  logic       iter_past_rx;
  logic       bits_past_rx;

  assign pass_mode = dut.pass_mode_q;
  assign iter_pass = write_mode(pass_mode);
  assign modes_match = (!sch_valid_dec || sch_mode_dec == pass_mode) &&
      (!sch_valid_pc || sch_ctl_pc[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == pass_mode) &&
      (!sch_valid_hz || sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == pass_mode) &&
      (!sch_valid_rx || sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == pass_mode);
  assign iter_past_rx = sch_valid_cn1 || waiting != '0 || sch_valid_wx || sch_valid_wb;
  assign bits_past_rx = dut.bit_retire_rx1_q || dut.bit_retire_rx2_q;

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef CHECK_BOUND
      p_out_bound : assert (out_held <= OUT_BOUND);
      p_route_bound : assert (route_held <= ROUTE_BOUND);

      p_flight_staged : assert (COUNT_W'(dut.flight_count_q) == staged);
      p_modes_match : assert (modes_match);
      p_iter_past_rx : assert (!iter_past_rx || iter_pass);
      p_bits_past_rx : assert (!bits_past_rx || !iter_pass);
      p_idle_empty : assert (sch_busy || (dut.flight_count_q == '0 && !dut.iss_active_q));
      p_start_open : assert (!sch_pass_start || dut.group_segs_q == '0);
      p_out_ready : assert (sch_valid_out == (dut.ready_count_q != '0));
      p_fn_closed : assert (!sch_valid_fn || dut.group_segs_q == '0);
      p_fn_size : assert (!sch_valid_fn || dut.fn_segs_q <= GROUP_MAX);
      p_open_size : assert (dut.group_segs_q <= group_run && group_run <= GROUP_MAX - 1);
      p_push_cn1 : assert (push_cn1 == sch_valid_cn1);
      p_out_waiting : assert (out_held == waiting);
      p_route_waiting : assert (route_held == waiting + COUNT_W'(sch_valid_cn1) + COUNT_W'(rx_iter));
`endif
`ifdef CHECK_REACH
      c_out_bound : cover (out_held == OUT_BOUND);
      c_route_bound : cover (route_held == ROUTE_BOUND);
`endif
    end
  end

endmodule
