// ============================================================================
// lbp_edge_mem_formal.sv : formal harness for lbp_edge_mem
// ============================================================================

module lbp_edge_mem_formal (
    clk,
    rst_n,
    sch_stall_iter,
    sch_stall_scan,
    vpu_hazard_hz,
    osd_hold_hz,
    sch_valid_dec,
    sch_mode_dec,
    sch_valid_pc,
    sch_addr_pc,
    sch_valid_hz,
    sch_ctl_hz,
    sch_valid_out_early,
    sch_valid_out,
    sch_addr_wx,
    sch_valid_wb,
    ctx_seg_dec,
    cnp_r_out
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int PBANKS = LBP_PLANES * LBP_BANKS;
  localparam int SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam int MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam int ROUTE_W = 1 + LBP_LANE_W + LBP_ENTRY_W;
  localparam int PLANE_QUEUE_W = LBP_BANKS * ROUTE_W;
  localparam int QUEUE_DEPTH = LBP_FLIGHT_DEPTH;
  localparam int PTR_W = LBP_FLIGHT_W;
  localparam int COUNT_W = PTR_W + 1;

  input logic clk;
  input logic rst_n;
  input logic sch_stall_iter;
  input logic sch_stall_scan;
  input logic [LBP_PLANES-1:0] vpu_hazard_hz;
  input logic osd_hold_hz;
  input logic sch_valid_dec;
  input logic [LBP_CTL_MODE_W-1:0] sch_mode_dec;
  input logic sch_valid_pc;
  input logic [LBP_SEG_ADDR_W-1:0] sch_addr_pc;
  input logic sch_valid_hz;
  input logic [LBP_CTL_W-1:0] sch_ctl_hz;
  input logic sch_valid_out_early;
  input logic sch_valid_out;
  input logic [LBP_SEG_ADDR_W-1:0] sch_addr_wx;
  input logic sch_valid_wb;
  input logic [SEGS_W-1:0] ctx_seg_dec;
  input logic [MSGS_W-1:0] cnp_r_out;

  logic emem_conflict;
  logic [PBANKS-1:0] emem_bank_rd_en_pc;
  logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_pc;
  logic [PBANKS-1:0] emem_bank_rd_en_hz;
  logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_hz;
  logic [LBP_LANE_SLOTS*LBP_BANK_W-1:0] emem_slot_bank_hz;
  logic [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  logic [MSGS_W-1:0] emem_r_rx;
  logic [PBANKS-1:0] emem_bank_wr_en_wx;
  logic [PBANKS*LBP_LANE_W-1:0] emem_bank_wr_lane_wx;
  logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_wr_entry_wx;

  lbp_edge_mem dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sch_stall_iter       (sch_stall_iter),
      .sch_stall_scan       (sch_stall_scan),
      .vpu_hazard_hz        (vpu_hazard_hz),
      .osd_hold_hz          (osd_hold_hz),
      .sch_valid_dec        (sch_valid_dec),
      .sch_mode_dec         (sch_mode_dec),
      .sch_valid_pc         (sch_valid_pc),
      .sch_addr_pc          (sch_addr_pc),
      .sch_valid_hz         (sch_valid_hz),
      .sch_ctl_hz           (sch_ctl_hz),
      .sch_valid_out_early  (sch_valid_out_early),
      .sch_valid_out        (sch_valid_out),
      .sch_addr_wx          (sch_addr_wx),
      .sch_valid_wb         (sch_valid_wb),
      .ctx_seg_dec          (ctx_seg_dec),
      .cnp_r_out            (cnp_r_out),
      .emem_conflict        (emem_conflict),
      .emem_bank_rd_en_pc   (emem_bank_rd_en_pc),
      .emem_bank_rd_entry_pc(emem_bank_rd_entry_pc),
      .emem_bank_rd_en_hz   (emem_bank_rd_en_hz),
      .emem_bank_rd_entry_hz(emem_bank_rd_entry_hz),
      .emem_slot_bank_hz    (emem_slot_bank_hz),
      .emem_slot_valid_rx   (emem_slot_valid_rx),
      .emem_r_rx            (emem_r_rx),
      .emem_bank_wr_en_wx   (emem_bank_wr_en_wx),
      .emem_bank_wr_lane_wx (emem_bank_wr_lane_wx),
      .emem_bank_wr_entry_wx(emem_bank_wr_entry_wx)
  );

  // The stall as the unit forms it from the free terms
  logic sch_stall;

  assign sch_stall = dut.sch_stall;

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Scheduler: DEC, PC and HZ advance together unless HZ stalls, OUT follows
  // its early valid, WX follows OUT, and the write-back bit (ITER or MARK)
  // travels with the segment. Every mode may come at DEC.
  function automatic logic write_mode(input logic [LBP_CTL_MODE_W-1:0] mode);
    return mode == LBP_MODE_ITER || mode == LBP_MODE_MARK_NEAR || mode == LBP_MODE_MARK_FAR;
  endfunction

  logic valid_pc_next = 1'b0;
  logic valid_hz_next = 1'b0;
  logic valid_rx_next = 1'b0;
  logic valid_out_next = 1'b0;
  logic valid_wx_next = 1'b0;
  logic sch_valid_wx;
  logic iter_pc;
  logic iter_hz;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pc_next <= 1'b0;
      valid_hz_next <= 1'b0;
      valid_rx_next <= 1'b0;
      valid_out_next <= 1'b0;
      valid_wx_next <= 1'b0;
    end else begin
      valid_rx_next <= sch_valid_hz && !sch_stall;
      valid_out_next <= sch_valid_out_early;
      valid_wx_next <= sch_valid_out;
      if (!sch_stall) begin
        valid_pc_next <= sch_valid_dec;
        valid_hz_next <= sch_valid_pc;
        iter_pc       <= write_mode(sch_mode_dec);
        iter_hz       <= iter_pc;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (sch_valid_pc == valid_pc_next && sch_valid_hz == valid_hz_next);
      assume (sch_valid_out == valid_out_next);
      if (sch_valid_hz) assume ((write_mode(sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W])) == iter_hz);
      if (sch_stall) assume (sch_valid_hz);
    end
  end

  // Segments in the queue: pushed at HZ, popped at OUT in order, at most
  // the flight depth, and never before five cycles after the push
  logic push;
  logic [COUNT_W-1:0] held = '0;
  logic [3:0] recent = '0;
  logic [COUNT_W-1:0] eligible;

  assign push     = sch_valid_hz && !sch_stall && write_mode(sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W]);
  assign eligible = held - COUNT_W'(recent[0]) - COUNT_W'(recent[1]) - COUNT_W'(recent[2]) -
      COUNT_W'(recent[3]);

  always @(posedge clk) begin
    if (!rst_n) begin
      held   <= '0;
      recent <= '0;
    end else begin
      held   <= held + COUNT_W'(push) - COUNT_W'(sch_valid_out);
      recent <= {recent[2:0], push};
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (sch_valid_out) assume (eligible != 0);
      if (sch_valid_hz && write_mode(sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W])) assume (held < QUEUE_DEPTH);
    end
  end

  // One tracked segment: the push numbered tracked_index, a register with
  // a free initial value that never changes
  logic [7:0] tracked_index;

  always @(posedge clk) tracked_index <= tracked_index;
  logic [7:0] pushes = '0;
  logic [7:0] pops = '0;
  logic tracked_in = 1'b0;
  logic tracked_out_wx = 1'b0;
  logic [PTR_W-1:0] tracked_slot;
  logic [LBP_PLANES*PLANE_QUEUE_W-1:0] tracked_route;
  logic [LBP_PLANES*PLANE_QUEUE_W-1:0] push_route;
  logic [LBP_PLANES*PLANE_QUEUE_W-1:0] wx_route;

  for (genvar plane = 0; plane < LBP_PLANES; plane++) begin : g_plane
    assign push_route[plane*PLANE_QUEUE_W+:PLANE_QUEUE_W] = dut.g_queue[plane].push_data;
    for (genvar bank = 0; bank < LBP_BANKS; bank++) begin : g_bank
      localparam int PB = plane * LBP_BANKS + bank;
      assign wx_route[PB*ROUTE_W+:ROUTE_W] = {
        dut.g_queue[plane].head_wx[bank*ROUTE_W+LBP_LANE_W+LBP_ENTRY_W],
        emem_bank_wr_lane_wx[PB*LBP_LANE_W+:LBP_LANE_W],
        emem_bank_wr_entry_wx[PB*LBP_ENTRY_W+:LBP_ENTRY_W]
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pushes         <= '0;
      pops           <= '0;
      tracked_in     <= 1'b0;
      tracked_out_wx <= 1'b0;
    end else begin
      pushes         <= pushes + 8'(push);
      pops           <= pops + 8'(sch_valid_out);
      tracked_out_wx <= sch_valid_out && pops == tracked_index;
      if (push && pushes == tracked_index) begin
        tracked_in    <= 1'b1;
        tracked_slot  <= dut.route_wr_ptr_q;
        tracked_route <= push_route;
      end else if (sch_valid_out && pops == tracked_index) begin
        tracked_in <= 1'b0;
      end
    end
  end

  always @(*) assume (pushes != 8'hff);

  assign sch_valid_wx = valid_wx_next;

  // Properties: the queue follows the reads at HZ, the routing used at WX
  // is the one pushed by the same segment, and the ungated PC, HZ and RX
  // outputs are zero while the scheduler's stage valid is low
  always @(posedge clk) begin
    if (rst_n) begin
      p_push_iter : assert (dut.route_push == push);
      p_count : assert (dut.route_count_q == held && held <= QUEUE_DEPTH);
      if (tracked_out_wx) p_route_order : assert (wx_route == tracked_route && sch_valid_wx);
      p_out_copies : assert (dut.lane_valid_out == {LBP_LANES{sch_valid_out}});
      p_wx_copies : assert (dut.lane_valid_wx == {LBP_LANES{sch_valid_wx}} &&
                            dut.plane_valid_wx == {LBP_PLANES{sch_valid_wx}});
      p_conflict_valid : assert (sch_valid_pc || !emem_conflict);
      p_rd_pc_valid : assert (sch_valid_pc || emem_bank_rd_en_pc == '0);
      p_rd_hz_valid : assert (sch_valid_hz || emem_bank_rd_en_hz == '0);
      p_slot_rx_valid : assert (valid_rx_next || emem_slot_valid_rx == '0);
    end
  end

  // Invariants that close the induction
  always @(posedge clk) begin
    if (rst_n) begin
      p_ptrs : assert (dut.route_wr_ptr_q == PTR_W'(dut.route_rd_ptr_q + held[PTR_W-1:0]) &&
                       8'(pushes - pops) == 8'(held) && pops <= pushes);
      p_tracked : assert (tracked_in == (pushes > tracked_index && pops <= tracked_index));
      if (tracked_in) begin
        p_tracked_slot : assert (PTR_W'(tracked_slot - dut.route_rd_ptr_q) ==
                                 PTR_W'(tracked_index - pops));
      end
      p_recent : assert (held >= COUNT_W'(recent[0]) + COUNT_W'(recent[1]) + COUNT_W'(recent[2]) +
                         COUNT_W'(recent[3]));
      p_push_pc : assert (dut.route_push_pc_q == (valid_pc_next && iter_pc) || !sch_valid_pc);
    end
  end

  // The store is written at WB only for segments of an ITER pass. A pass
  // starts after the last write-back of the one before, so the mode of the
  // last segment at DEC is that of every segment at WB.
  logic dec_iter_last = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) dec_iter_last <= 1'b0;
    else if (sch_valid_dec) dec_iter_last <= sch_mode_dec == LBP_MODE_ITER;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_store_iter : assert (dut.msg_wr_en_wb == (sch_valid_wb && dec_iter_last));
      p_store_mode : assert (dut.store_iter_q == dec_iter_last);
    end
  end

  for (genvar plane = 0; plane < LBP_PLANES; plane++) begin : g_stored
    always @(posedge clk) begin
      if (rst_n) begin
        p_read_flag : assert (dut.g_queue[plane].read_q == (held != 0));
        p_push_flag : assert (!sch_valid_hz || dut.g_queue[plane].push_hz_q == iter_hz);
        if (tracked_in) begin
          p_stored : assert (dut.g_queue[plane].u_route_queue.g_array.mem[tracked_slot] ==
                             tracked_route[plane*PLANE_QUEUE_W+:PLANE_QUEUE_W]);
        end
      end
    end
  end

endmodule
