// ============================================================================
// lbp_sched_formal.sv : formal harness for lbp_sched
// ============================================================================

module lbp_sched_formal (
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
    track_pick
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int SECT_W = 9;
  localparam int ADDR_W = LBP_SEG_ADDR_W;
  localparam int CTL_W = LBP_CTL_W;
  localparam int CODE_W = LBP_ERR_CODE_W;
  localparam int CAP_W = LBP_CAP_W;
  localparam int ID_W = LBP_ITER_ID_W;
  localparam int COUNT_W = LBP_FLIGHT_W + 1;
  localparam int PTR_W = LBP_FLIGHT_W;
  localparam int FLIGHT = LBP_FLIGHT_DEPTH;
  localparam int TOTAL_W = 16;
  localparam logic [CTL_W-1:0] END_MARK = (1 << LBP_CTL_GRP_LAST) | (1 << LBP_CTL_PASS_LAST);
  localparam logic [CTL_W-1:0] KEEP = ~END_MARK;

  // Section lengths and caps. The proof takes every length of the
  // specification, and the cover task small ones that fit its depth.
`ifdef SMALL_SECTIONS
  localparam int IT_MAX = 3;
  localparam int SEG_MAX = 6;
  localparam int CAP_MAX = 2;
`else
  localparam int IT_MAX = LBP_ITER_ADDRS;
  localparam int SEG_MAX = LBP_SEG_ADDRS;
  localparam int CAP_MAX = (1 << CAP_W) - 1;
`endif

  input logic chk_iter_fail;
  input logic [ID_W-1:0] chk_iter_id;
  input logic track_pick;

  `include "lbp_sched_harness.svh"

  `include "lbp_sched_reference.svh"

  // One tracked segment, picked freely at its read at HZ. ahead counts the
  // segments read before it that have not left OUT.
  localparam logic [1:0] TRACK_NONE = 2'd0;
  localparam logic [1:0] TRACK_IN = 2'd1;
  localparam logic [1:0] TRACK_WX = 2'd2;
  localparam logic [1:0] TRACK_WB = 2'd3;

  logic [1:0] track_state = TRACK_NONE;
  logic [COUNT_W-1:0] track_ahead;
  logic [ADDR_W-1:0] track_addr;
  logic [CTL_W-1:0] track_ctl;
  logic track_pop;

  assign track_pop = track_state == TRACK_IN && sch_valid_out && track_ahead == '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_state <= TRACK_NONE;
    end else begin
      case (track_state)
        TRACK_NONE: begin
          if (hz_read && track_pick) begin
            track_state <= TRACK_IN;
            track_ahead <= segs_out - COUNT_W'(sch_valid_out);
            track_addr  <= sch_addr_hz;
            track_ctl   <= sch_ctl_hz;
          end
        end
        TRACK_IN: begin
          if (track_pop) track_state <= TRACK_WX;
          else if (sch_valid_out) track_ahead <= track_ahead - 1'b1;
        end
        TRACK_WX: track_state <= TRACK_WB;
        default: track_state <= TRACK_NONE;
      endcase
    end
  end

  function automatic logic same_ctl(input logic [CTL_W-1:0] seen, input logic [CTL_W-1:0] read);
    // The marks of a fatal stop may be added after HZ
    return (seen & KEEP) == (read & KEEP) && (read & ~seen) == '0;
  endfunction

  // ==========================================================================
  // Properties
  // ==========================================================================
  // ITER reads at HZ walk 0 .. L_IT - 1 and wrap, segments leave OUT and
  // reach WB in read order with their own control word and address, no
  // more than the flight limit sit between HZ and WB, and an ITER pass
  // writes every segment it reads
  always @(posedge clk) begin
    if (rst_n) begin
      if (hz_read) p_read_walk : assert (sch_addr_hz == hz_expected);
      if (sch_valid_out) p_out_has_read : assert (segs_out != '0);
      if (track_pop) p_out_order : assert (same_ctl(sch_ctl_out, track_ctl));
      if (track_state == TRACK_WB) begin
        p_wb_order : assert (sch_valid_wb && sch_addr_wb == track_addr &&
                             same_ctl(sch_ctl_wb, track_ctl));
      end
      p_flight_room : assert (8'(segs_out) + 8'(sch_valid_wx) + 8'(sch_valid_wb) <= FLIGHT);
      if (sch_pass_done && iter_pass) p_written_once : assert (issued == written);
    end
  end

  // The TF read that the context store forms from the issue terms is the
  // scheduler's own issue
  always @(posedge clk) begin
    if (rst_n) p_issue_terms : assert (sch_ctx_rd_tf == dut.issue_go);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Iteration ends written in this pass
  logic [1:0] ends_written = '0;

  always @(posedge clk) begin
    if (!rst_n || sch_pass_start) ends_written <= '0;
    else if (sch_valid_wb && sch_ctl_wb[LBP_CTL_ITER_END] && ends_written != 2'd3) begin
      ends_written <= ends_written + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_wrap_read : cover (hz_read && sch_addr_hz == '0 && issued != '0 && l_it_fixed == 3);
      c_two_iterations : cover (sch_pass_done && iter_pass && ends_written == 2'd2 &&
                                l_it_fixed == 3);
      c_track_wb : cover (track_state == TRACK_WB && track_addr == 2 && issued > 3);
      c_track_abort : cover (track_state == TRACK_WB && dut.pass_abort_q);
    end
  end

  // ==========================================================================
  // Invariants of the tracked segment
  // ==========================================================================
  logic [PTR_W-1:0] track_slot;
  logic [COUNT_W-1:0] track_stage;
  logic [9:0] track_expected;

  assign track_expected = (10'(dut.out_addr_q) + 10'(track_ahead)) % 10'(l_it_fixed);
  assign track_slot = dut.queue_rd_q + track_ahead[PTR_W-1:0];
  assign track_stage = track_ahead - queue_held;

  always @(posedge clk) begin
    if (rst_n) begin
      if (track_state != TRACK_NONE) p_track_pass : assert (iter_active);
      if (track_state == TRACK_IN) begin
        p_track_ahead : assert (track_ahead < segs_out);
        p_track_addr : assert (track_expected == 10'(track_addr));
        if (track_ahead < queue_held) begin
          p_track_queue : assert (same_ctl(dut.queue_ctl[track_slot], track_ctl));
        end else if (track_stage < COUNT_W'(sch_valid_cn2)) begin
          p_track_cn2 : assert (same_ctl(sch_ctl_cn2, track_ctl));
        end else if (track_stage < COUNT_W'(sch_valid_cn2) + COUNT_W'(sch_valid_cn1)) begin
          p_track_cn1 : assert (same_ctl(sch_ctl_cn1, track_ctl));
        end else begin
          p_track_rx : assert (sch_valid_rx && same_ctl(sch_ctl_rx, track_ctl));
        end
      end
      if (track_state == TRACK_WX) begin
        p_track_wx : assert (sch_valid_wx && sch_addr_wx == track_addr &&
                             same_ctl(sch_ctl_wx, track_ctl));
      end
    end
  end

endmodule
