// ============================================================================
// lbp_edge_mem.v : message store, bank routing and conflict check
// ============================================================================

module lbp_edge_mem (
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
    cnp_r_out,
    emem_conflict,
    emem_bank_rd_en_pc,
    emem_bank_rd_entry_pc,
    emem_bank_rd_en_hz,
    emem_bank_rd_entry_hz,
    emem_slot_bank_hz,
    emem_slot_valid_rx,
    emem_r_rx,
    emem_bank_wr_en_wx,
    emem_bank_wr_lane_wx,
    emem_bank_wr_entry_wx
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PBANKS = LBP_PLANES * LBP_BANKS;
  localparam integer SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam integer MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam integer WORD_W = LBP_SLOTS * LBP_MSG_W;
  localparam integer ROUTE_W = 1 + LBP_LANE_W + LBP_ENTRY_W;
  localparam integer PLANE_QUEUE_W = LBP_BANKS * ROUTE_W;
  localparam integer QUEUE_DEPTH = LBP_FLIGHT_DEPTH;
  localparam integer QUEUE_PTR_W = LBP_FLIGHT_W;

  localparam integer QUEUE_COUNT_W = QUEUE_PTR_W + 1;

  localparam [QUEUE_PTR_W-1:0] QUEUE_PTR_ONE = 1;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_COUNT_ZERO = 0;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_COUNT_ONE = 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire sch_stall_iter;
  input wire sch_stall_scan;
  input wire [LBP_PLANES-1:0] vpu_hazard_hz;
  input wire osd_hold_hz;
  input wire sch_valid_dec;
  input wire [LBP_CTL_MODE_W-1:0] sch_mode_dec;
  input wire sch_valid_pc;
  input wire [LBP_SEG_ADDR_W-1:0] sch_addr_pc;
  input wire sch_valid_hz;
  input wire [LBP_CTL_W-1:0] sch_ctl_hz;
  input wire sch_valid_out_early;
  input wire sch_valid_out;
  input wire [LBP_SEG_ADDR_W-1:0] sch_addr_wx;
  input wire sch_valid_wb;
  input wire [SEGS_W-1:0] ctx_seg_dec;
  input wire [MSGS_W-1:0] cnp_r_out;
  output wire emem_conflict;
  output wire [PBANKS-1:0] emem_bank_rd_en_pc;
  output wire [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_pc;
  output wire [PBANKS-1:0] emem_bank_rd_en_hz;
  output wire [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_hz;
  output wire [LBP_LANE_SLOTS*LBP_BANK_W-1:0] emem_slot_bank_hz;
  output wire [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  output wire [MSGS_W-1:0] emem_r_rx;
  output wire [PBANKS-1:0] emem_bank_wr_en_wx;
  output wire [PBANKS*LBP_LANE_W-1:0] emem_bank_wr_lane_wx;
  output wire [PBANKS*LBP_ENTRY_W-1:0] emem_bank_wr_entry_wx;

  // Only ITER segments reach the store, and their addresses lie in the
  // iteration section, so the top address bit is never used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs;
  assign unused_inputs = &{1'b0, sch_addr_pc[LBP_SEG_ADDR_W-1:LBP_ITER_ADDR_W],
                           sch_addr_wx[LBP_SEG_ADDR_W-1:LBP_ITER_ADDR_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Stall
  // --------------------------------------------------------------------------
  wire sch_stall;

  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (vpu_hazard_hz),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  // --------------------------------------------------------------------------
  // Two or more set bits, as a balanced tree
  // --------------------------------------------------------------------------
  function many_hits;
    input [LBP_LANES-1:0] hits;
    reg     [LBP_LANES-1:0] any_level;
    reg     [LBP_LANES-1:0] many_level;
    integer                 width;
    integer                 index;
    begin
      any_level  = hits;
      many_level = {LBP_LANES{1'b0}};
      for (width = LBP_LANES >> 1; width >= 1; width = width >> 1) begin
        for (index = 0; index < width; index = index + 1) begin
          many_level[index] = many_level[2*index] | many_level[2*index+1] |
              (any_level[2*index] & any_level[2*index+1]);
          any_level[index] = any_level[2*index] | any_level[2*index+1];
        end
      end
      many_hits = many_level[0];
    end
  endfunction

  // ==========================================================================
  // DEC: slot fields and per-plane bank routing
  // ==========================================================================
  wire                                  hz_go;
  wire                                  hz_iter;
  wire                                  hz_first_it;

  wire [            LBP_LANE_SLOTS-1:0] dec_slot_valid;
  wire [ LBP_LANE_SLOTS*LBP_BANK_W-1:0] dec_slot_bank;
  wire [LBP_LANE_SLOTS*LBP_ENTRY_W-1:0] dec_slot_entry;
  wire [                    PBANKS-1:0] dec_bank_en;
  wire [                    PBANKS-1:0] dec_bank_many;
  wire [         PBANKS*LBP_LANE_W-1:0] dec_bank_lane;
  wire [        PBANKS*LBP_ENTRY_W-1:0] dec_bank_entry;
  wire                                  dec_conflict;

  genvar lane;
  genvar slot;
  genvar plane;
  genvar bank;

  generate
    for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_dec_lane
      for (slot = 0; slot < LBP_SLOTS; slot = slot + 1) begin : g_dec_slot
        localparam integer FIELD_LSB = lane * LBP_SEG_W + slot * LBP_SLOT_W;
        localparam integer INDEX = lane * LBP_SLOTS + slot;

        assign dec_slot_valid[INDEX] = ctx_seg_dec[FIELD_LSB+LBP_SLOT_VALID];
        assign dec_slot_bank[INDEX*LBP_BANK_W+:LBP_BANK_W] =
            ctx_seg_dec[FIELD_LSB+LBP_SLOT_BANK_LSB+:LBP_BANK_W];
        assign dec_slot_entry[INDEX*LBP_ENTRY_W+:LBP_ENTRY_W] = ctx_seg_dec[FIELD_LSB+:LBP_ENTRY_W];
      end
    end

    // Slot i of every lane belongs to plane i
    for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_route_plane
      for (bank = 0; bank < LBP_BANKS; bank = bank + 1) begin : g_route_bank
        localparam integer PB = plane * LBP_BANKS + bank;
        localparam [LBP_BANK_W-1:0] BANK_ID = bank;

        wire    [  LBP_LANES-1:0] hits;
        reg     [ LBP_LANE_W-1:0] hit_lane;
        reg     [LBP_ENTRY_W-1:0] hit_entry;
        integer                   index;

        for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_hit
          localparam integer SLOT_INDEX = lane * LBP_SLOTS + plane;
          assign hits[lane] = dec_slot_valid[SLOT_INDEX] &
              (dec_slot_bank[SLOT_INDEX*LBP_BANK_W+:LBP_BANK_W] == BANK_ID);
        end

        // Lane and entry of the hit; a conflict ORs several and is flagged
        always @(*) begin
          hit_lane  = {LBP_LANE_W{1'b0}};
          hit_entry = {LBP_ENTRY_W{1'b0}};
          for (index = 0; index < LBP_LANES; index = index + 1) begin
            hit_lane = hit_lane | ({LBP_LANE_W{hits[index]}} & index[LBP_LANE_W-1:0]);
            hit_entry = hit_entry | ({LBP_ENTRY_W{hits[index]}} &
                dec_slot_entry[(index*LBP_SLOTS+plane)*LBP_ENTRY_W+:LBP_ENTRY_W]);
          end
        end

        assign dec_bank_en[PB] = |hits;
        assign dec_bank_many[PB] = many_hits(hits);
        assign dec_bank_lane[PB*LBP_LANE_W+:LBP_LANE_W] = hit_lane;
        assign dec_bank_entry[PB*LBP_ENTRY_W+:LBP_ENTRY_W] = hit_entry;
      end
    end
  endgenerate

  assign dec_conflict = |dec_bank_many;

  // ==========================================================================
  // PC and HZ: routing registers, held while stalled
  // ==========================================================================
  reg                                 conflict_pc_q;
  reg [                   PBANKS-1:0] bank_en_pc_q;
  reg [        PBANKS*LBP_LANE_W-1:0] bank_lane_pc_q;
  reg [       PBANKS*LBP_ENTRY_W-1:0] bank_entry_pc_q;
  reg [           LBP_LANE_SLOTS-1:0] slot_valid_pc_q;
  reg [LBP_LANE_SLOTS*LBP_BANK_W-1:0] slot_bank_pc_q;

  reg [                   PBANKS-1:0] bank_en_hz_q;
  reg [        PBANKS*LBP_LANE_W-1:0] bank_lane_hz_q;
  reg [       PBANKS*LBP_ENTRY_W-1:0] bank_entry_hz_q;
  reg [           LBP_LANE_SLOTS-1:0] slot_valid_hz_q;
  reg [LBP_LANE_SLOTS*LBP_BANK_W-1:0] slot_bank_hz_q;

  // Enables and the conflict flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conflict_pc_q   <= 1'b0;
      bank_en_pc_q    <= {PBANKS{1'b0}};
      slot_valid_pc_q <= {LBP_LANE_SLOTS{1'b0}};
      bank_en_hz_q    <= {PBANKS{1'b0}};
      slot_valid_hz_q <= {LBP_LANE_SLOTS{1'b0}};
    end else if (!sch_stall) begin
      conflict_pc_q   <= sch_valid_dec & dec_conflict;
      bank_en_pc_q    <= dec_bank_en & {PBANKS{sch_valid_dec}};
      slot_valid_pc_q <= dec_slot_valid & {LBP_LANE_SLOTS{sch_valid_dec}};
      bank_en_hz_q    <= bank_en_pc_q & {PBANKS{sch_valid_pc}};
      slot_valid_hz_q <= slot_valid_pc_q & {LBP_LANE_SLOTS{sch_valid_pc}};
    end
  end

  // Lanes, entries and banks
  always @(posedge clk) begin
    if (!sch_stall && sch_valid_dec) begin
      bank_lane_pc_q  <= dec_bank_lane;
      bank_entry_pc_q <= dec_bank_entry;
      slot_bank_pc_q  <= dec_slot_bank;
    end
    if (!sch_stall && sch_valid_pc) begin
      bank_lane_hz_q  <= bank_lane_pc_q;
      bank_entry_hz_q <= bank_entry_pc_q;
      slot_bank_hz_q  <= slot_bank_pc_q;
    end
  end

  assign emem_conflict         = conflict_pc_q;
  assign emem_bank_rd_en_pc    = bank_en_pc_q;
  assign emem_bank_rd_entry_pc = bank_entry_pc_q;
  assign emem_bank_rd_en_hz    = bank_en_hz_q;
  assign emem_bank_rd_entry_hz = bank_entry_hz_q;
  assign emem_slot_bank_hz     = slot_bank_hz_q;

  // ==========================================================================
  // RX: slot valid
  // ==========================================================================
  reg [LBP_LANE_SLOTS-1:0] slot_valid_rx_q;

  assign hz_go       = sch_valid_hz & ~sch_stall;
  assign hz_iter     = sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER;
  assign hz_first_it = sch_ctl_hz[LBP_CTL_FIRST_IT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_rx_q <= {LBP_LANE_SLOTS{1'b0}};
    end else begin
      slot_valid_rx_q <= slot_valid_hz_q & {LBP_LANE_SLOTS{hz_go}};
    end
  end

  assign emem_slot_valid_rx = slot_valid_rx_q;

  // ==========================================================================
  // Message store, one two-port bank per lane
  // ==========================================================================
  // A segment in the first iteration of a leg makes no read at all, so no
  // word is read before this leg has written it and R is forced to zero.
  wire                                 msg_rd_en_hz;
  wire                                 msg_wr_en_wb;
  wire [                   MSGS_W-1:0] msg_rd_data_rx;
  wire [                LBP_LANES-1:0] msg_lane_rd_en;
  wire [                LBP_LANES-1:0] msg_lane_wr_en;
  wire [LBP_LANES*LBP_ITER_ADDR_W-1:0] msg_lane_rd_addr;
  wire [LBP_LANES*LBP_ITER_ADDR_W-1:0] msg_lane_wr_addr;
  wire                                 dec_iter;
  reg                                  msg_read_rx_q;
  reg                                  store_iter_q;
  reg  [                   MSGS_W-1:0] msg_r_wx_q;
  reg  [                   MSGS_W-1:0] msg_r_wb_q;

  assign dec_iter     = sch_mode_dec == LBP_MODE_ITER;
  assign msg_rd_en_hz = hz_go & hz_iter & ~hz_first_it;
  assign msg_wr_en_wb = sch_valid_wb & store_iter_q;

  // Segments at WB all belong to the pass whose segments last passed DEC,
  // because a pass starts only after the last write-back of the one before.
  // The store takes the writes of ITER passes alone, and MARK passes only
  // write their marks into the posterior banks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_iter_q <= 1'b0;
    end else if (sch_valid_dec) begin
      store_iter_q <= dec_iter;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_read_rx_q <= 1'b0;
    end else begin
      msg_read_rx_q <= msg_rd_en_hz;
    end
  end

  // Every lane loads its own copy of the HZ and WB addresses a stage early,
  // and its own copies of the OUT and WX valids for its word of R'. One net
  // to the pins of every lane RAM or to every R' register is too slow, and
  // the keep attribute stops synthesis from merging the copies back into it.
  wire [LBP_LANES-1:0] lane_valid_out;
  wire [LBP_LANES-1:0] lane_valid_wx;

  generate
    for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_store
      reg [LBP_ITER_ADDR_W-1:0] rd_addr_hz_q;
      reg [LBP_ITER_ADDR_W-1:0] wr_addr_wb_q;
      reg                       valid_out_q;
      reg                       valid_wx_q;

      (* keep *)
      always @(posedge clk) begin
        if (!sch_stall) begin
          rd_addr_hz_q <= sch_addr_pc[LBP_ITER_ADDR_W-1:0];
        end
      end

      (* keep *)
      always @(posedge clk) begin
        wr_addr_wb_q <= sch_addr_wx[LBP_ITER_ADDR_W-1:0];
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_out_q <= 1'b0;
        end else begin
          valid_out_q <= sch_valid_out_early;
        end
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_wx_q <= 1'b0;
        end else begin
          valid_wx_q <= valid_out_q;
        end
      end

      assign lane_valid_out[lane] = valid_out_q;
      assign lane_valid_wx[lane]  = valid_wx_q;

      // R' from OUT through WX to WB
      always @(posedge clk) begin
        if (lane_valid_out[lane]) begin
          msg_r_wx_q[lane*WORD_W+:WORD_W] <= cnp_r_out[lane*WORD_W+:WORD_W];
        end
        if (lane_valid_wx[lane]) begin
          msg_r_wb_q[lane*WORD_W+:WORD_W] <= msg_r_wx_q[lane*WORD_W+:WORD_W];
        end
      end

      assign msg_lane_rd_en[lane] = msg_rd_en_hz;
      assign msg_lane_wr_en[lane] = msg_wr_en_wb;
      assign msg_lane_rd_addr[lane*LBP_ITER_ADDR_W+:LBP_ITER_ADDR_W] = rd_addr_hz_q;
      assign msg_lane_wr_addr[lane*LBP_ITER_ADDR_W+:LBP_ITER_ADDR_W] = wr_addr_wb_q;

      lbp_ram_2p #(
          .WIDTH(WORD_W),
          .DEPTH(LBP_ITER_ADDRS)
      ) u_store (
          .clk    (clk),
          .rd_en  (msg_lane_rd_en[lane]),
          .rd_addr(msg_lane_rd_addr[lane*LBP_ITER_ADDR_W+:LBP_ITER_ADDR_W]),
          .rd_data(msg_rd_data_rx[lane*WORD_W+:WORD_W]),
          .wr_en  (msg_lane_wr_en[lane]),
          .wr_addr(msg_lane_wr_addr[lane*LBP_ITER_ADDR_W+:LBP_ITER_ADDR_W]),
          .wr_data(msg_r_wb_q[lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

  assign emem_r_rx = msg_rd_data_rx & {MSGS_W{msg_read_rx_q}};

  // ==========================================================================
  // Write routing queue, from HZ to OUT
  // ==========================================================================
  // Every ITER and MARK segment leaves HZ with its routing, and OUT pops segments in
  // read order. The RAM read at OUT delivers the routing at WX.
  wire                     dec_mark;
  wire                     dec_write;
  wire                     route_push;
  wire                     route_pop;
  wire [   LBP_PLANES-1:0] route_plane_push;
  wire [   LBP_PLANES-1:0] route_plane_read;
  wire [   LBP_PLANES-1:0] plane_valid_wx;
  wire [QUEUE_COUNT_W-1:0] route_count_next;
  reg                      route_push_pc_q;
  reg  [QUEUE_COUNT_W-1:0] route_count_q;
  reg  [  QUEUE_PTR_W-1:0] route_wr_ptr_q;
  reg  [  QUEUE_PTR_W-1:0] route_rd_ptr_q;

  assign dec_mark   = (sch_mode_dec == LBP_MODE_MARK_NEAR) | (sch_mode_dec == LBP_MODE_MARK_FAR);
  assign dec_write  = dec_iter | dec_mark;
  assign route_push = route_plane_push[0];
  assign route_pop  = sch_valid_out;

  // The write-back bit (ITER or MARK) follows the segment from DEC as the
  // scheduler's control word does, so each plane can push from a register
  // of its own. The HZ valid still gates the push, so the queue follows
  // sch_valid_hz exactly.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_push_pc_q <= 1'b0;
    end else if (!sch_stall) begin
      route_push_pc_q <= sch_valid_dec & dec_write;
    end
  end

  // Segments held, for the read enables
  assign route_count_next = route_count_q + (route_push ? QUEUE_COUNT_ONE : QUEUE_COUNT_ZERO) -
      (route_pop ? QUEUE_COUNT_ONE : QUEUE_COUNT_ZERO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_count_q <= QUEUE_COUNT_ZERO;
    end else begin
      route_count_q <= route_count_next;
    end
  end

  // One queue RAM per plane, each with its own kept enable registers,
  // because one net on the enables of every queue macro leaves no margin in
  // the large build. A plane reads in every cycle that starts with a segment
  // held. The popped segment is always among them, and other reads are
  // ignored. The bank write enables at WX are gated with the plane's own
  // copy of the WX valid.
  generate
    for (plane = 0; plane < LBP_PLANES; plane = plane + 1) begin : g_queue
      wire [PLANE_QUEUE_W-1:0] push_data;
      wire [PLANE_QUEUE_W-1:0] head_wx;
      reg                      push_hz_q;
      reg                      read_q;
      reg                      valid_wx_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          push_hz_q <= 1'b0;
        end else if (!sch_stall) begin
          push_hz_q <= route_push_pc_q & sch_valid_pc;
        end
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_q <= 1'b0;
        end else begin
          read_q <= route_count_next != QUEUE_COUNT_ZERO;
        end
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_wx_q <= 1'b0;
        end else begin
          valid_wx_q <= sch_valid_out;
        end
      end

      assign route_plane_push[plane] = push_hz_q & sch_valid_hz & ~sch_stall;
      assign route_plane_read[plane] = read_q;
      assign plane_valid_wx[plane]   = valid_wx_q;

      for (bank = 0; bank < LBP_BANKS; bank = bank + 1) begin : g_pack_bank
        localparam integer PB = plane * LBP_BANKS + bank;

        assign push_data[bank*ROUTE_W+:ROUTE_W] = {
          bank_en_hz_q[PB],
          bank_lane_hz_q[PB*LBP_LANE_W+:LBP_LANE_W],
          bank_entry_hz_q[PB*LBP_ENTRY_W+:LBP_ENTRY_W]
        };

        assign emem_bank_wr_en_wx[PB] = head_wx[bank*ROUTE_W+LBP_LANE_W+LBP_ENTRY_W] & plane_valid_wx[plane];
        assign emem_bank_wr_lane_wx[PB*LBP_LANE_W+:LBP_LANE_W] =
            head_wx[bank*ROUTE_W+LBP_ENTRY_W+:LBP_LANE_W];
        assign emem_bank_wr_entry_wx[PB*LBP_ENTRY_W+:LBP_ENTRY_W] =
            head_wx[bank*ROUTE_W+:LBP_ENTRY_W];
      end

      lbp_ram_2p #(
          .WIDTH(PLANE_QUEUE_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_route_queue (
          .clk    (clk),
          .rd_en  (route_plane_read[plane]),
          .rd_addr(route_rd_ptr_q),
          .rd_data(head_wx),
          .wr_en  (route_plane_push[plane]),
          .wr_addr(route_wr_ptr_q),
          .wr_data(push_data)
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_wr_ptr_q <= {QUEUE_PTR_W{1'b0}};
      route_rd_ptr_q <= {QUEUE_PTR_W{1'b0}};
    end else begin
      if (route_push) begin
        route_wr_ptr_q <= route_wr_ptr_q + QUEUE_PTR_ONE;
      end
      if (route_pop) begin
        route_rd_ptr_q <= route_rd_ptr_q + QUEUE_PTR_ONE;
      end
    end
  end

endmodule
