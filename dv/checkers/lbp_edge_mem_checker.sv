// ============================================================================
// lbp_edge_mem_checker.sv : bound assertions for lbp_edge_mem
// ============================================================================

module lbp_edge_mem_checker (
    clk,
    rst_n,
    sch_stall,
    sch_valid_pc,
    sch_addr_pc,
    sch_valid_hz,
    sch_ctl_hz,
    sch_valid_out,
    sch_addr_wx,
    sch_valid_wb,
    cnp_r_out,
    emem_conflict,
    emem_bank_rd_en_pc,
    emem_bank_rd_en_hz,
    emem_bank_wr_en_wx,
    emem_slot_valid_rx,
    emem_r_rx,
    route_push,
    route_pop,
    route_plane_push,
    route_plane_read,
    msg_lane_rd_en,
    msg_lane_wr_en,
    msg_lane_rd_addr,
    msg_lane_wr_addr,
    msg_r_wb_q,
    msg_read_rx_q,
    route_en_hz,
    route_lane_hz,
    route_entry_hz,
    slot_valid_hz,
    emem_bank_wr_lane_wx,
    emem_bank_wr_entry_wx,
    lane_valid_out,
    lane_valid_wx,
    plane_valid_wx,
    sch_valid_rx,
    conflict_pc_q,
    bank_en_pc_q,
    slot_valid_rx_q,
    sch_stopped
);

`include "lbp_build.vh"
`include "lbp_defs.vh"

  localparam int PBANKS = LBP_PLANES * LBP_BANKS;
  localparam int MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;

  input logic clk;
  input logic rst_n;
  input logic sch_stall;
  input logic sch_valid_pc;
  input logic [LBP_SEG_ADDR_W-1:0] sch_addr_pc;
  input logic sch_valid_hz;
  input logic [LBP_CTL_W-1:0] sch_ctl_hz;
  input logic sch_valid_out;
  input logic [LBP_SEG_ADDR_W-1:0] sch_addr_wx;
  input logic sch_valid_wb;
  input logic [MSGS_W-1:0] cnp_r_out;
  input logic emem_conflict;
  input logic [PBANKS-1:0] emem_bank_rd_en_pc;
  input logic [PBANKS-1:0] emem_bank_rd_en_hz;
  input logic [PBANKS-1:0] emem_bank_wr_en_wx;
  input logic [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  input logic [MSGS_W-1:0] emem_r_rx;
  input logic route_push;
  input logic route_pop;
  input logic [LBP_PLANES-1:0] route_plane_push;
  input logic [LBP_PLANES-1:0] route_plane_read;
  input logic [LBP_LANES-1:0] msg_lane_rd_en;
  input logic [LBP_LANES-1:0] msg_lane_wr_en;
  input logic [LBP_LANES*LBP_ITER_ADDR_W-1:0] msg_lane_rd_addr;
  input logic [LBP_LANES*LBP_ITER_ADDR_W-1:0] msg_lane_wr_addr;
  input logic [MSGS_W-1:0] msg_r_wb_q;
  input logic msg_read_rx_q;
  input logic [PBANKS-1:0] route_en_hz;
  input logic [PBANKS*LBP_LANE_W-1:0] route_lane_hz;
  input logic [PBANKS*LBP_ENTRY_W-1:0] route_entry_hz;
  input logic [LBP_LANE_SLOTS-1:0] slot_valid_hz;
  input logic [PBANKS*LBP_LANE_W-1:0] emem_bank_wr_lane_wx;
  input logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_wr_entry_wx;
  input logic [LBP_LANES-1:0] lane_valid_out;
  input logic [LBP_LANES-1:0] lane_valid_wx;
  input logic [LBP_PLANES-1:0] plane_valid_wx;
  // The scheduler's RX valid, taken from the design above this unit
  input logic sch_valid_rx;
  input logic conflict_pc_q;
  input logic [PBANKS-1:0] bank_en_pc_q;
  input logic [LBP_LANE_SLOTS-1:0] slot_valid_rx_q;
  // The scheduler's stop, high from the cycle after a conflict or watchdog
  // stop until the next pass request
  input logic sch_stopped;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic bit has_min_message(input logic [MSGS_W-1:0] word);
    for (int slot = 0; slot < LBP_LANE_SLOTS; slot++) begin
      if (word[slot*LBP_MSG_W+:LBP_MSG_W] == 8'h80) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [MSGS_W-1:0] valid_messages(input logic [MSGS_W-1:0] word,
                                                      input logic [LBP_LANE_SLOTS-1:0] valid);
    for (int slot = 0; slot < LBP_LANE_SLOTS; slot++) begin
      if (!valid[slot]) word[slot*LBP_MSG_W+:LBP_MSG_W] = '0;
    end
    return word;
  endfunction

  logic hz_go;
  logic hz_iter;
  logic hz_write;
  logic hz_first_it;
  logic hz_pass_last;

  // Segment addresses at HZ and WB, as the scheduler drives them
  logic [LBP_SEG_ADDR_W-1:0] addr_hz;
  logic [LBP_SEG_ADDR_W-1:0] addr_wb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_hz <= '0;
      addr_wb <= '0;
    end else begin
      if (!sch_stall) addr_hz <= sch_addr_pc;
      addr_wb <= sch_addr_wx;
    end
  end

  assign hz_go        = sch_valid_hz && !sch_stall;
  assign hz_iter      = sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER;
  assign hz_write     = hz_iter || sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_MARK_NEAR ||
      sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_MARK_FAR;
  assign hz_first_it  = sch_ctl_hz[LBP_CTL_FIRST_IT];
  assign hz_pass_last = sch_ctl_hz[LBP_CTL_PASS_LAST];

  // ==========================================================================
  // Messages never reach -128
  // ==========================================================================
  // Only the R of a valid slot is used. An address with no valid slot can be
  // read before any write, so its word may still hold its power-up value.
  a_r_rx_range : assert property (@(posedge clk) disable iff (!rst_n)
      !has_min_message(valid_messages(emem_r_rx, emem_slot_valid_rx)));
  a_r_out_range : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_out |-> !has_min_message(cnp_r_out));
  a_r_store_range : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_wb |-> !has_min_message(msg_r_wb_q));

  // ==========================================================================
  // Message store ports
  // ==========================================================================
  // Every lane port reads only for a segment leaving HZ in ITER mode outside
  // the first iteration, and writes only at WB, all lanes together. The
  // accounting below checks that only ITER segments write.
  a_store_read_cause : assert property (@(posedge clk) disable iff (!rst_n)
      msg_lane_rd_en == {LBP_LANES{hz_go && hz_iter && !hz_first_it}});
  a_store_write_cause : assert property (@(posedge clk) disable iff (!rst_n)
      msg_lane_wr_en == '0 || msg_lane_wr_en == {LBP_LANES{sch_valid_wb}});
  a_store_read_range : assert property (@(posedge clk) disable iff (!rst_n)
      hz_go && hz_iter |-> int'(addr_hz) < LBP_ITER_ADDRS);
  a_store_write_range : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_wb |-> int'(addr_wb) < LBP_ITER_ADDRS);

  // Every lane copy of the store addresses matches the segment's address
  a_store_read_addr : assert property (@(posedge clk) disable iff (!rst_n)
      msg_lane_rd_en != '0 |->
      msg_lane_rd_addr == {LBP_LANES{addr_hz[LBP_ITER_ADDR_W-1:0]}});
  a_store_write_addr : assert property (@(posedge clk) disable iff (!rst_n)
      msg_lane_wr_en != '0 |->
      msg_lane_wr_addr == {LBP_LANES{addr_wb[LBP_ITER_ADDR_W-1:0]}});
  a_first_it_zero : assert property (@(posedge clk) disable iff (!rst_n)
      !msg_read_rx_q |-> emem_r_rx == '0);

  // ==========================================================================
  // Routing qualifiers
  // ==========================================================================
  a_conflict_valid : assert property (@(posedge clk) disable iff (!rst_n)
      emem_conflict |-> sch_valid_pc);
  a_rd_pc_valid : assert property (@(posedge clk) disable iff (!rst_n)
      !sch_valid_pc |-> emem_bank_rd_en_pc == '0);
  a_rd_hz_valid : assert property (@(posedge clk) disable iff (!rst_n)
      !sch_valid_hz |-> emem_bank_rd_en_hz == '0);

  // The outputs above are these registers, ungated. Each register is loaded
  // under the stall from the same valid as the scheduler's stage valid, and
  // both reset to zero.
  a_conflict_reg_valid : assert property (@(posedge clk) disable iff (!rst_n)
      !sch_valid_pc |-> !conflict_pc_q);
  a_bank_en_pc_reg_valid : assert property (@(posedge clk) disable iff (!rst_n)
      !sch_valid_pc |-> bank_en_pc_q == '0);
  a_bank_en_hz_reg_valid : assert property (@(posedge clk) disable iff (!rst_n)
      !sch_valid_hz |-> route_en_hz == '0);
  a_slot_valid_rx_reg_valid : assert property (@(posedge clk) disable iff (!rst_n)
      !sch_valid_rx |-> slot_valid_rx_q == '0);

  a_push_is_iter_read : assert property (@(posedge clk) disable iff (!rst_n)
      route_push == (hz_go && hz_write));
  a_push_every_plane : assert property (@(posedge clk) disable iff (!rst_n)
      route_plane_push == {LBP_PLANES{route_push}});
  a_pop_read_every_plane : assert property (@(posedge clk) disable iff (!rst_n)
      route_pop |-> route_plane_read == {LBP_PLANES{1'b1}});
  a_pop_is_out : assert property (@(posedge clk) disable iff (!rst_n) route_pop == sch_valid_out);

  // The routing used at WX is the one pushed at HZ by the same segment
  typedef logic [PBANKS*(1+LBP_LANE_W+LBP_ENTRY_W)-1:0] route_t;

  route_t route_model[$];
  route_t route_expected;
  logic   route_expected_valid;
  logic   padding_model[$];
  logic   padding_wx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_model.delete();
      padding_model.delete();
      route_expected_valid <= 1'b0;
      padding_wx <= 1'b0;
    end else begin
      route_expected_valid <= route_pop && route_model.size() != 0;
      padding_wx <= route_pop && padding_model.size() != 0 && padding_model[0];
      if (route_pop && route_model.size() != 0) route_expected <= route_model.pop_front();
      if (route_pop && padding_model.size() != 0) void'(padding_model.pop_front());
      if (route_push) begin
        route_model.push_back({route_en_hz, route_lane_hz, route_entry_hz});
        padding_model.push_back(slot_valid_hz == '0);
      end
    end
  end

  a_route_order : assert property (@(posedge clk) disable iff (!rst_n)
      route_expected_valid |->
      {emem_bank_wr_en_wx, emem_bank_wr_lane_wx, emem_bank_wr_entry_wx} == route_expected);

  // ==========================================================================
  // Edge accounting
  // ==========================================================================
  // Segments are written in read order, once each. A segment with a valid
  // slot is read only after the earlier write at its address has landed. A
  // segment with no valid slot is not held by the interlock and its R is
  // never used (checked below), so it may overtake that write. A read made
  // after a stop is exempt too, because the interlock is off from the cycle
  // after the stop to the end of the pass. Reads and writes are
  // counted per segment address and lane for every pass, and the counts are
  // compared when the last segment of the pass is written. A pass starts at
  // address 0 and walks the addresses in order. A pass cut short by an abort
  // is dropped from the counts once its issued segments have been written.
  // MARK segments are written back in read order too, but they neither read
  // nor write the store and are not held by the interlock, so they are kept
  // out of the counts.
  typedef struct packed {
    logic [LBP_ITER_ADDR_W-1:0] addr;
    logic                       pass_last;
    logic                       parity;
    logic                       mark;
  } read_t;

  read_t                        flight     [$];
  int                           reads      [2][LBP_ITER_ADDRS][LBP_LANES];
  int                           writes     [2][LBP_ITER_ADDRS][LBP_LANES];
  int                           outstanding[LBP_ITER_ADDRS];
  int                           last_addr;
  bit                           last_was_pass_last;
  bit                           pass_parity;
  bit                           aborted    [2];
  bit                           err_order;
  bit                           err_sequence;
  bit                           err_read_busy;
  bit                           err_flight;
  bit                           err_count;
  bit                           err_orphan;
  bit                           err_store;
  read_t                        head;

  function automatic bit parity_in_flight(input bit parity);
    foreach (flight[index]) begin
      if (flight[index].parity == parity) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void clear_counts(input bit parity);
    foreach (reads[parity][addr, lane]) begin
      reads[parity][addr][lane]  = 0;
      writes[parity][addr][lane] = 0;
    end
    aborted[parity] = 1'b0;
  endfunction

  initial begin
    err_order     = 1'b0;
    err_sequence  = 1'b0;
    err_read_busy = 1'b0;
    err_flight    = 1'b0;
    err_count     = 1'b0;
    err_orphan    = 1'b0;
    err_store     = 1'b0;
  end

  // Bookkeeping model, updated in order within the cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight.delete();
      foreach (reads[parity, addr, lane]) begin
        reads[parity][addr][lane]  = 0;
        writes[parity][addr][lane] = 0;
      end
      foreach (outstanding[addr]) outstanding[addr] = 0;
      aborted[0]         = 1'b0;
      aborted[1]         = 1'b0;
      last_addr          = -1;
      last_was_pass_last = 1'b1;
      pass_parity        = 1'b0;
      err_order          = 1'b0;
      err_sequence       = 1'b0;
      err_read_busy      = 1'b0;
      err_flight         = 1'b0;
      err_count          = 1'b0;
      err_orphan         = 1'b0;
      err_store          = 1'b0;
    end else begin
      err_order     = 1'b0;
      err_sequence  = 1'b0;
      err_read_busy = 1'b0;
      err_flight    = 1'b0;
      err_count     = 1'b0;
      err_orphan    = 1'b0;
      err_store     = 1'b0;

      // Write at WB: the oldest segment in flight
      if (!sch_valid_wb && msg_lane_wr_en != '0) err_store = 1'b1;
      if (sch_valid_wb) begin
        if (flight.size() == 0) begin
          err_orphan = 1'b1;
        end else if (flight[0].mark) begin
          head = flight.pop_front();
          if (head.addr != addr_wb[LBP_ITER_ADDR_W-1:0]) err_order = 1'b1;
          if (msg_lane_wr_en != '0) err_store = 1'b1;
        end else begin
          head = flight.pop_front();
          if (head.addr != addr_wb[LBP_ITER_ADDR_W-1:0]) err_order = 1'b1;
          if (msg_lane_wr_en != {LBP_LANES{1'b1}}) err_store = 1'b1;
          outstanding[head.addr]--;
          for (int lane = 0; lane < LBP_LANES; lane++) begin
            if (msg_lane_wr_en[lane]) writes[head.parity][head.addr][lane]++;
          end
          if (head.pass_last) begin
            for (int addr = 0; addr < LBP_ITER_ADDRS; addr++) begin
              for (int lane = 0; lane < LBP_LANES; lane++) begin
                if (reads[head.parity][addr][lane] > 1 ||
                    reads[head.parity][addr][lane] != writes[head.parity][addr][lane] ||
                    (addr <= int'(head.addr) && reads[head.parity][addr][lane] != 1)) begin
                  err_count = 1'b1;
                end
              end
            end
            clear_counts(head.parity);
          end else if (aborted[head.parity] && !parity_in_flight(head.parity)) begin
            clear_counts(head.parity);
          end
        end
      end

      // Read at HZ, after any write of this cycle
      if (hz_go && hz_iter) begin
        if (addr_hz != 0 && (last_was_pass_last || int'(addr_hz) != last_addr + 1)) begin
          err_sequence = 1'b1;
        end
        if (outstanding[addr_hz[LBP_ITER_ADDR_W-1:0]] != 0 && slot_valid_hz != '0 &&
            !sch_stopped) begin
          err_read_busy = 1'b1;
        end
        if (addr_hz == 0 && !last_was_pass_last) begin
          aborted[pass_parity] = 1'b1;
          if (!parity_in_flight(pass_parity)) clear_counts(pass_parity);
          pass_parity = !pass_parity;
        end
        outstanding[addr_hz[LBP_ITER_ADDR_W-1:0]]++;
        for (int lane = 0; lane < LBP_LANES; lane++) begin
          reads[pass_parity][addr_hz[LBP_ITER_ADDR_W-1:0]][lane]++;
        end
        flight.push_back('{addr: addr_hz[LBP_ITER_ADDR_W-1:0], pass_last: hz_pass_last,
                           parity: pass_parity, mark: 1'b0});
        last_addr          = int'(addr_hz);
        last_was_pass_last = hz_pass_last;
        if (hz_pass_last) pass_parity = !pass_parity;
      end

      if (hz_go && hz_write && !hz_iter) begin
        flight.push_back('{addr: addr_hz[LBP_ITER_ADDR_W-1:0], pass_last: hz_pass_last,
                           parity: pass_parity, mark: 1'b1});
      end

      if (flight.size() > LBP_FLIGHT_DEPTH) err_flight = 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  a_write_in_read_order : assert property (@(posedge clk) disable iff (!rst_n) !err_order);
  a_write_has_read : assert property (@(posedge clk) disable iff (!rst_n) !err_orphan);
  a_read_in_sequence : assert property (@(posedge clk) disable iff (!rst_n) !err_sequence);
  a_read_after_write : assert property (@(posedge clk) disable iff (!rst_n) !err_read_busy);
  a_flight_depth : assert property (@(posedge clk) disable iff (!rst_n) !err_flight);
  a_edges_once_per_pass : assert property (@(posedge clk) disable iff (!rst_n) !err_count);
  a_store_iter_only : assert property (@(posedge clk) disable iff (!rst_n) !err_store);

  // ==========================================================================
  // R of a segment with no valid slot
  // ==========================================================================
  // The reads that a_read_after_write lets pass an earlier write are those
  // of segments with no valid slot at HZ, such as an address whose every
  // lane is padding. Their R goes to the posterior unit beside the slot
  // valids, where Q = P - R feeds the check-node lanes and R' - R the write
  // crossbar. Every slot must arrive at RX marked invalid, so that the
  // check-node lanes leave it out of their rows, and no posterior bank may
  // take the segment's write-back at WX.
  logic padding_rx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      padding_rx <= 1'b0;
    end else begin
      padding_rx <= hz_go && hz_write && slot_valid_hz == '0;
    end
  end

  a_padding_invalid_rx : assert property (@(posedge clk) disable iff (!rst_n)
      padding_rx |-> emem_slot_valid_rx == '0);
  a_padding_no_write_back : assert property (@(posedge clk) disable iff (!rst_n)
      padding_wx |-> emem_bank_wr_en_wx == '0);

  // ==========================================================================
  // Route queue occupancy
  // ==========================================================================
  // Bound of the Lynton-BPD Microarchitecture, section 2.5, while every row
  // group read since the queue was last empty has at most LBP_MAX_ROW_SEGS
  // segments and OUT has popped by the rule of lbp_sched. A group is counted
  // at HZ up to its GRP_LAST, or until the queue is empty, which a group cut
  // short by a fatal stop reaches without a GRP_LAST at HZ. The unit
  // testbench of lbp_edge_mem pops with gaps, so the rule is checked here
  // and the bound applies only while it holds.
  localparam int ROUTE_BOUND = LBP_MAX_ROW_SEGS + 4;
  localparam int FN_DELAY = 4;

  logic pop_expected;
  int   route_held;
  int   group_run;
  int   group_next;
  int   closing [FN_DELAY];
  int   ready_model;
  logic long_group;
  logic pops_off;

  assign group_next = (route_held == 0 ? 0 : group_run) + 1;

  // A group reaches FN four cycles after its last segment passes HZ, and
  // OUT pops in every cycle in which a segment of a group past FN waits
  assign pop_expected = ready_model != 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_held  <= 0;
      group_run   <= 0;
      ready_model <= 0;
      long_group  <= 1'b0;
      pops_off    <= 1'b0;
      for (int stage = 0; stage < FN_DELAY; stage++) closing[stage] <= 0;
    end else begin
      route_held <= route_held + int'(route_push) - int'(route_pop);
      if (route_push) begin
        group_run <= sch_ctl_hz[LBP_CTL_GRP_LAST] ? 0 : group_next;
      end
      closing[0] <= route_push && sch_ctl_hz[LBP_CTL_GRP_LAST] ? group_next : 0;
      for (int stage = 1; stage < FN_DELAY; stage++) closing[stage] <= closing[stage-1];
      if (route_held == 0) begin
        ready_model <= closing[FN_DELAY-1];
      end else begin
        ready_model <= ready_model + closing[FN_DELAY-1] - int'(route_pop && pop_expected);
      end

      if (route_push && group_next > LBP_MAX_ROW_SEGS) begin
        long_group <= 1'b1;
      end else if (route_held == 0) begin
        long_group <= 1'b0;
      end
      if (route_pop != pop_expected) begin
        pops_off <= 1'b1;
      end else if (route_held == 0) begin
        pops_off <= 1'b0;
      end
    end
  end

  a_route_depth : assert property (@(posedge clk) disable iff (!rst_n)
      route_held <= LBP_FLIGHT_DEPTH);
  a_route_bound : assert property (@(posedge clk) disable iff (!rst_n)
      !long_group && !pops_off |-> route_held <= ROUTE_BOUND);

  // ==========================================================================
  // Lane and plane copies of the OUT and WX valids
  // ==========================================================================
  logic valid_wx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_wx <= 1'b0;
    end else begin
      valid_wx <= sch_valid_out;
    end
  end

  a_lane_out_copy : assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_out == {LBP_LANES{sch_valid_out}});
  a_lane_wx_copy : assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_wx == {LBP_LANES{valid_wx}});
  a_plane_wx_copy : assert property (@(posedge clk) disable iff (!rst_n)
      plane_valid_wx == {LBP_PLANES{valid_wx}});

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_route_queue_max : cover property (@(posedge clk) disable iff (!rst_n)
      !long_group && !pops_off && route_held == ROUTE_BOUND);
  c_conflict : cover property (@(posedge clk) disable iff (!rst_n) emem_conflict && sch_valid_pc);
  c_padding_read : cover property (@(posedge clk) disable iff (!rst_n)
      padding_rx && msg_read_rx_q);

endmodule
