// ============================================================================
// lbp_vpu_interlock_formal.sv : formal harness of the layered interlock
// ============================================================================

// One posterior bank with the pre-check, hazard register and stall wiring
// of the posterior unit. Segments arrive at PC with a free choice of entry
// and layer start, leave HZ unless stalled, and are written back in read
// order at free times, as the OUT queue does.
module lbp_vpu_interlock_formal #(
    parameter int ENTRY_W = 4,
    parameter int FLIGHT  = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               new_valid,
    input logic               new_read,
    input logic [ENTRY_W-1:0] new_entry,
    input logic               new_layer_start,
    input logic               other_hazard,
    input logic               wb_go
);

  `include "lbp_build.vh"

  localparam int LAYER_W = 3;
  localparam int SLOT_W = $clog2(FLIGHT);

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // PC and HZ stages
  logic               pc_valid;
  logic               pc_read;
  logic [ENTRY_W-1:0] pc_entry;
  logic               pc_layer_start;
  logic [LAYER_W-1:0] pc_layer;
  logic               hz_valid;
  logic               hz_read_en;
  logic [ENTRY_W-1:0] hz_entry;
  logic               hz_layer_start;
  logic [LAYER_W-1:0] hz_layer;
  logic [LAYER_W-1:0] issue_layer;
  logic               hazard_q;
  logic               stall;
  logic               hz_go;
  logic               check_en;
  logic [ENTRY_W-1:0] check_entry;
  logic               check_layer_start;
  logic               pc_busy;

  // The other planes' hazards stall too, but only while a segment sits at HZ
  lbp_stall u_stall (
      .stall_iter(hz_valid),
      .stall_scan(1'b0),
      .hazard    ({{(LBP_PLANES - 2) {1'b0}}, other_hazard, hazard_q}),
      .scan_hold (1'b0),
      .stall     (stall)
  );

  assign hz_go             = hz_valid && !stall;
  assign check_en          = stall ? hz_valid && hz_read_en : pc_valid && pc_read;
  assign check_entry       = stall ? hz_entry : pc_entry;
  assign check_layer_start = stall ? hz_layer_start : pc_layer_start;

  // In-flight segments, oldest first, each with its entry and layer
  logic [ENTRY_W-1:0] flight_entry[FLIGHT];
  logic [LAYER_W-1:0] flight_layer[FLIGHT];
  logic               flight_read [FLIGHT];
  logic [ SLOT_W-1:0] flight_head;
  logic [   SLOT_W:0] flight_count;
  logic               wb_pop;
  logic               wb_en;
  logic [ENTRY_W-1:0] wb_entry;
  logic [ SLOT_W+1:0] in_pipe;

  assign wb_pop   = wb_go && flight_count != 0;
  assign wb_en    = wb_pop && flight_read[flight_head];
  assign wb_entry = flight_entry[flight_head];
  assign in_pipe  = (SLOT_W + 2)'(flight_count) + (SLOT_W + 2)'(pc_valid) + (SLOT_W + 2)'(hz_valid);

  // The scheduler keeps the flight limit by holding TF. Entries are
  // symmetric in the bank, so two of them stand for all.
  always @(*) begin
    if (new_valid) assume (in_pipe < FLIGHT);
    assume (new_entry < 2);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pc_valid     <= 1'b0;
      hz_valid     <= 1'b0;
      issue_layer  <= '0;
      flight_head  <= '0;
      flight_count <= '0;
      hazard_q     <= 1'b0;
    end else begin
      hazard_q <= pc_busy;
      if (!stall) begin
        pc_valid       <= new_valid;
        pc_read        <= new_read;
        pc_entry       <= new_entry;
        pc_layer_start <= new_layer_start;
        pc_layer       <= issue_layer + LAYER_W'(new_valid && new_layer_start);
        if (new_valid && new_layer_start) issue_layer <= issue_layer + 1'b1;
        hz_valid       <= pc_valid;
        hz_read_en     <= pc_read;
        hz_entry       <= pc_entry;
        hz_layer_start <= pc_layer_start;
        hz_layer       <= pc_layer;
      end
      if (hz_go) begin
        flight_entry[SLOT_W'(flight_head + flight_count[SLOT_W-1:0])] <= hz_entry;
        flight_layer[SLOT_W'(flight_head + flight_count[SLOT_W-1:0])] <= hz_layer;
        flight_read[SLOT_W'(flight_head + flight_count[SLOT_W-1:0])]  <= hz_read_en;
      end
      if (wb_pop) flight_head <= flight_head + 1'b1;
      flight_count <= flight_count + (SLOT_W + 1)'(hz_go) - (SLOT_W + 1)'(wb_pop);
    end
  end

  // Bank under test, layered order, no sweeps
  logic [        11:0] hz_post;
  logic                hz_snap;
  logic                hz_cand;
  logic                hz_best;
  logic [16*12-1:0]    post_all;
  logic [        15:0] cand_all;
  logic [        15:0] best_all;

  lbp_vpu_bank dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hz_entry      (hz_entry),
      .hz_read       (hz_go && hz_read_en),
      .hz_count      (hz_go && hz_read_en),
      .hz_layered    (1'b1),
      .hz_layer_start(hz_layer_start),
      .hz_layer_clear(hz_go && hz_layer_start),
      .hz_tag        (2'd1),
      .hz_post       (hz_post),
      .hz_snap       (hz_snap),
      .hz_cand       (hz_cand),
      .hz_best       (hz_best),
      .hz_near       (),
      .hz_index      (),
      .pc_en         (check_en),
      .pc_entry      (check_entry),
      .pc_layer_start(check_layer_start),
      .pc_busy       (pc_busy),
      .wb_en         (wb_en),
      .wb_entry      (wb_entry),
      .wb_layered    (1'b1),
      .wb_step       (9'd0),
      .wb_mark       (1'b0),
      .wb_far        (1'b0),
      .idx_en        (1'b0),
      .idx_entry     (4'd0),
      .idx_col       (6'd0),
      .upd_en        (1'b0),
      .upd_entry     (4'd0),
      .sw_en         (1'b0),
      .sw_entry      (4'd0),
      .sw_init       (1'b0),
      .sw_post_we    (1'b0),
      .sw_post       (12'd0),
      .sw_cand_we    (1'b0),
      .sw_cand       (1'b0),
      .cap_en        (1'b0),
      .cap_snap      (1'b0),
      .cap_tag       (2'd0),
      .best_sel      (1'b0),
      .post_all      (post_all),
      .cand_all      (cand_all),
      .best_all      (best_all),
      .field_all     ()
  );

  // Layer of the last segment that passed HZ
  logic [LAYER_W-1:0] last_layer;

  always @(posedge clk) begin
    if (!rst_n) last_layer <= '0;
    else if (hz_go) last_layer <= hz_layer;
  end

  // Invariants that close the induction: COUNT is the number of pending
  // reads of the entry, and a set OPEN means every one of them belongs to
  // the last layer read
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    logic [SLOT_W:0] pending_reads;
    logic            pending_old;

    always @(*) begin
      pending_reads = '0;
      pending_old   = 1'b0;
      for (int slot = 0; slot < FLIGHT; slot++) begin
        if (slot < flight_count && flight_read[SLOT_W'(flight_head + slot)] &&
            flight_entry[SLOT_W'(flight_head + slot)] == entry) begin
          pending_reads = pending_reads + 1'b1;
          if (flight_layer[SLOT_W'(flight_head + slot)] != last_layer) pending_old = 1'b1;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        p_count_pending : assert (dut.g_entry[entry].count_q == 4'(pending_reads));
        if (dut.g_entry[entry].open_q) p_open_layer : assert (!pending_old);
      end
    end
  end

  // Invariants of the harness pipeline: layers never decrease from WB to TF
  logic [LAYER_W-1:0] hz_step;
  logic [LAYER_W-1:0] pc_step;

  assign hz_step = hz_layer - last_layer;
  assign pc_step = pc_layer - (hz_valid ? hz_layer : last_layer);

  always @(posedge clk) begin
    if (rst_n) begin
      if (hz_valid) p_hz_layer : assert (hz_step <= 1 && hz_step == LAYER_W'(hz_layer_start));
      if (pc_valid) p_pc_layer : assert (pc_step <= 1 && pc_step == LAYER_W'(pc_layer_start));
      p_issue_layer : assert (issue_layer == (pc_valid ? pc_layer : hz_valid ? hz_layer : last_layer));
      p_flight_room : assert (in_pipe <= FLIGHT);
      if (flight_count != 0) begin
        p_flight_tail : assert (flight_layer[SLOT_W'(flight_head + flight_count[SLOT_W-1:0] - 1'b1)] ==
                                last_layer);
      end
      p_entries : assert ((!hz_valid || hz_entry < 2) && (!pc_valid || pc_entry < 2));
    end
  end

  for (genvar slot = 0; slot < FLIGHT; slot++) begin : g_order
    always @(posedge clk) begin
      if (rst_n && slot < flight_count) begin
        p_flight_layer : assert (LAYER_W'(last_layer - flight_layer[SLOT_W'(flight_head + slot)]) <
                                 LAYER_W'(FLIGHT));
        p_flight_entry : assert (flight_entry[SLOT_W'(flight_head + slot)] < 2);
      end
      if (rst_n && slot + 1 < flight_count) begin
        p_flight_sorted : assert (LAYER_W'(flight_layer[SLOT_W'(flight_head + slot + 1)] -
                                           flight_layer[SLOT_W'(flight_head + slot)]) <= 1);
      end
    end
  end

  // A read that passes HZ finds no pending write of its entry from an
  // earlier layer
  for (genvar slot = 0; slot < FLIGHT; slot++) begin : g_slot
    logic               pending;
    logic [LAYER_W-1:0] age;

    assign pending = slot < flight_count && flight_read[SLOT_W'(flight_head + slot)] &&
        flight_entry[SLOT_W'(flight_head + slot)] == hz_entry;
    assign age = hz_layer - flight_layer[SLOT_W'(flight_head + slot)];

    always @(posedge clk) begin
      if (rst_n && hz_go && hz_read_en && pending) p_no_overtake : assert (age == '0);
    end
  end

endmodule
