// ============================================================================
// lbp_loader.v : code table loader, AXI4 read master and parser
// ============================================================================

module lbp_loader (
    clk,
    rst_n,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arid,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rid,
    host_load_start,
    host_load_addr,
    host_load_words,
    ldr_busy,
    ldr_done,
    ldr_error,
    ldr_error_kind,
    ldr_shadow_inval,
    ldr_shadow_set,
    ldr_geom_wr,
    ldr_geom_r_d,
    ldr_geom_w,
    ldr_geom_c,
    ldr_geom_l_it,
    ldr_geom_l_cm,
    ldr_desc_wr,
    ldr_desc_addr,
    ldr_desc_data,
    ldr_seg_wr,
    ldr_seg_addr,
    ldr_seg_lane,
    ldr_seg_data,
    ldr_prior_wr,
    ldr_prior_step,
    ldr_prior_data,
    ldr_obs_wr,
    ldr_obs_step,
    ldr_obs_pos,
    ldr_obs_data
);

  // The shared include files define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [31:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arid;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [63:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  // Read data returns in order with ID 0, so the ID is not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] m_axi_rid;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire host_load_start;
  // Images are 8-byte aligned, so the low address bits are not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] host_load_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [19:0] host_load_words;

  output wire ldr_busy;
  output wire ldr_done;
  output wire ldr_error;
  output wire [LBP_LDERR_W-1:0] ldr_error_kind;
  output wire ldr_shadow_inval;
  output wire ldr_shadow_set;

  output wire ldr_geom_wr;
  output wire [10:0] ldr_geom_r_d;
  output wire [7:0] ldr_geom_w;
  output wire [7:0] ldr_geom_c;
  output wire [8:0] ldr_geom_l_it;
  output wire [8:0] ldr_geom_l_cm;
  output wire ldr_desc_wr;
  output wire [LBP_SEG_ADDR_W-1:0] ldr_desc_addr;
  output wire [LBP_DESC_W-1:0] ldr_desc_data;
  output wire ldr_seg_wr;
  output wire [LBP_SEG_ADDR_W-1:0] ldr_seg_addr;
  output wire [LBP_LANE_W-1:0] ldr_seg_lane;
  output wire [LBP_SEG_W-1:0] ldr_seg_data;
  output wire ldr_prior_wr;
  output wire [LBP_SWEEP_W-1:0] ldr_prior_step;
  output wire [511:0] ldr_prior_data;
  output wire ldr_obs_wr;
  output wire [LBP_SWEEP_W-1:0] ldr_obs_step;
  output wire [6:0] ldr_obs_pos;
  output wire [63:0] ldr_obs_data;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer BURST_MAX = 256;
  localparam integer OUTSTANDING_MAX = 4;
  localparam integer PAGE_WORDS = 512;
  localparam integer PRIOR_WORDS = 8;
  localparam integer OBS_WORDS = LBP_OBS + 1;
  localparam integer SEG_STRIDE = 1 + 2 * LBP_LANES;
  localparam integer FIXED_WORDS = LBP_HEADER_WORDS + LBP_SWEEP_STEPS * (PRIOR_WORDS + OBS_WORDS) + 1;

  localparam [1:0] AXI_RESP_OKAY = 2'b00;
  localparam [2:0] AXI_SIZE_8 = 3'd3;
  localparam [1:0] AXI_BURST_INCR = 2'b01;

  localparam [9:0] PAGE_WORDS_V = PAGE_WORDS[9:0];
  localparam [8:0] BURST_MAX_V = BURST_MAX[8:0];
  localparam [2:0] OUTSTANDING_MAX_V = OUTSTANDING_MAX[2:0];
  localparam [2:0] OUTSTANDING_ONE = 3'd1;
  localparam [19:0] WORDS_ZERO = 20'd0;

  localparam [7:0] LANES_V = LBP_LANES[7:0];
  localparam [10:0] CHECKS_V = LBP_CHECKS[10:0];
  localparam [18:0] CHECKS_WIDE_V = LBP_CHECKS[18:0];
  localparam [13:0] WINDOW_BEATS_V = LBP_WINDOW_BEATS[13:0];
  localparam [9:0] ITER_ADDRS_V = LBP_ITER_ADDRS[9:0];
  localparam [9:0] SEG_ADDRS_V = LBP_SEG_ADDRS[9:0];
  localparam [31:0] FIXED_WORDS_V = FIXED_WORDS;
  localparam [31:0] SEG_STRIDE_V = SEG_STRIDE;
  localparam [7:0] PRIOR_REFUSED = 8'h80;

  localparam integer HDR_LAST = LBP_HEADER_WORDS - 1;
  localparam integer LANE_LAST_I = LBP_LANES - 1;
  localparam integer STEP_LAST_I = LBP_SWEEP_STEPS - 1;
  localparam integer PRIOR_LAST_I = PRIOR_WORDS - 1;
  localparam integer OBS_LAST_I = OBS_WORDS - 1;
  localparam [2:0] HDR_LAST_WORD = HDR_LAST[2:0];
  localparam [LBP_LANE_W-1:0] LANE_LAST = LANE_LAST_I[LBP_LANE_W-1:0];
  localparam [LBP_SWEEP_W-1:0] STEP_LAST = STEP_LAST_I[LBP_SWEEP_W-1:0];
  localparam [2:0] PRIOR_WORD_LAST = PRIOR_LAST_I[2:0];
  localparam [6:0] OBS_POS_LAST = OBS_LAST_I[6:0];

  // Parser states
  localparam [2:0] PS_HEADER = 3'd0;
  localparam [2:0] PS_SEG = 3'd1;
  localparam [2:0] PS_PRIOR = 3'd2;
  localparam [2:0] PS_OBS = 3'd3;
  localparam [2:0] PS_TRAILER = 3'd4;
  localparam [2:0] PS_SKIP = 3'd5;

  // --------------------------------------------------------------------------
  // Load control
  // --------------------------------------------------------------------------
  reg                    ldr_active_q;
  reg                    ldr_rresp_q;
  reg  [           19:0] ldr_load_words_q;
  reg  [LBP_LDERR_W-1:0] ldr_err_q;
  reg                    ldr_crc_pass_q;
  reg                    ldr_done_q;
  reg                    ldr_error_q;
  reg  [LBP_LDERR_W-1:0] ldr_error_kind_q;
  reg                    ldr_inval_q;
  reg                    ldr_set_q;
  wire                   ldr_start;
  wire                   ldr_finish;
  wire                   ldr_failed;

  assign ldr_start = host_load_start & ~ldr_active_q;

  // --------------------------------------------------------------------------
  // Read address channel
  // --------------------------------------------------------------------------
  reg  [28:0] ar_word_q;
  reg  [19:0] ar_left_q;
  reg         ar_valid_q;
  reg  [28:0] ar_addr_q;
  reg  [ 7:0] ar_len_q;
  reg  [ 2:0] ar_outstanding_q;
  reg  [ 8:0] ar_burst_words;
  wire [ 9:0] ar_page_words;
  wire        ar_issue;
  wire        ar_accept;
  wire        ar_idle;
  wire        r_accept;
  wire        r_burst_end;

  // Words up to the next 4 KB boundary, 1 to 512
  assign ar_page_words = PAGE_WORDS_V - {1'b0, ar_word_q[8:0]};

  always @(*) begin
    ar_burst_words = BURST_MAX_V;
    if (ar_page_words < {1'b0, BURST_MAX_V}) begin
      ar_burst_words = ar_page_words[8:0];
    end
    if (ar_left_q < {11'd0, ar_burst_words}) begin
      ar_burst_words = ar_left_q[8:0];
    end
  end

  // Every word of LOAD_WORDS is read, also after a header or prior error.
  // After an RRESP error no burst starts and the outstanding ones drain.
  assign ar_issue = ldr_active_q & ~ar_valid_q & (ar_left_q != WORDS_ZERO) &
      (ar_outstanding_q < OUTSTANDING_MAX_V) & ~ldr_rresp_q;
  assign ar_accept = ar_valid_q & m_axi_arready;
  assign r_accept = m_axi_rvalid & m_axi_rready;
  assign r_burst_end = r_accept & m_axi_rlast & (ar_outstanding_q != 3'd0);
  assign ar_idle = ~ar_valid_q & (ar_outstanding_q == 3'd0) &
      ((ar_left_q == WORDS_ZERO) | ldr_rresp_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_word_q        <= 29'd0;
      ar_left_q        <= WORDS_ZERO;
      ar_valid_q       <= 1'b0;
      ar_addr_q        <= 29'd0;
      ar_len_q         <= 8'd0;
      ar_outstanding_q <= 3'd0;
    end else begin
      if (ldr_start) begin
        ar_word_q <= host_load_addr[31:3];
        ar_left_q <= host_load_words;
      end else if (ar_issue) begin
        ar_word_q <= ar_word_q + {20'd0, ar_burst_words};
        ar_left_q <= ar_left_q - {11'd0, ar_burst_words};
      end

      if (ar_issue) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= ar_word_q;
        ar_len_q   <= ar_burst_words[7:0] - 8'd1;
      end else if (ar_accept) begin
        ar_valid_q <= 1'b0;
      end

      case ({
        ar_accept, r_burst_end
      })
        2'b10:   ar_outstanding_q <= ar_outstanding_q + OUTSTANDING_ONE;
        2'b01:   ar_outstanding_q <= ar_outstanding_q - OUTSTANDING_ONE;
        default: ar_outstanding_q <= ar_outstanding_q;
      endcase
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_araddr  = {ar_addr_q, 3'b000};
  assign m_axi_arlen   = ar_len_q;
  assign m_axi_arsize  = AXI_SIZE_8;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arid    = 4'd0;

  // Every beat is taken at once, so RREADY only follows the reset
  assign m_axi_rready  = rst_n;

  // --------------------------------------------------------------------------
  // Beat register
  // --------------------------------------------------------------------------
  reg        beat_valid_q;
  reg        beat_bad_q;
  reg [63:0] beat_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_bad_q   <= 1'b0;
    end else begin
      beat_valid_q <= r_accept & ldr_active_q;
      beat_bad_q   <= m_axi_rresp != AXI_RESP_OKAY;
    end
  end

  always @(posedge clk) begin
    if (r_accept) begin
      beat_data_q <= m_axi_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Header fields
  // --------------------------------------------------------------------------
  reg  [ 2:0] hdr_word_q;
  reg         hdr_id_bad_q;
  reg  [10:0] hdr_r_d_q;
  reg  [ 7:0] hdr_w_q;
  reg  [ 7:0] hdr_c_q;
  reg  [ 8:0] hdr_l_it_q;
  reg  [ 8:0] hdr_l_cm_q;
  reg  [31:0] hdr_words_q;

  // The checks run two to three cycles behind the fields. The reserved
  // words 4 to 7 give them time to settle before the verdict at word 7.
  reg         hdr_geom_bad_q;
  reg         hdr_size_bad_q;
  reg         hdr_len_bad_q;
  reg         hdr_words_bad_q;
  reg  [18:0] hdr_checks_q;
  reg  [13:0] hdr_beats_q;
  reg  [ 9:0] hdr_seg_total_q;
  reg  [31:0] hdr_img_words_q;
  wire [ 5:0] hdr_round_beats;
  wire [ 9:0] hdr_cm_room;
  wire        hdr_bad;

  assign hdr_round_beats = hdr_r_d_q[10:6] + {4'd0, hdr_r_d_q[5:0] != 6'd0};
  assign hdr_cm_room = SEG_ADDRS_V - {1'b0, hdr_l_it_q};
  assign hdr_bad = hdr_id_bad_q | hdr_geom_bad_q | hdr_size_bad_q | hdr_len_bad_q | hdr_words_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_geom_bad_q  <= 1'b0;
      hdr_size_bad_q  <= 1'b0;
      hdr_len_bad_q   <= 1'b0;
      hdr_words_bad_q <= 1'b0;
    end else begin
      hdr_geom_bad_q <= (hdr_r_d_q == 11'd0) | (hdr_r_d_q > CHECKS_V) | (hdr_w_q == 8'd0) |
          (hdr_c_q == 8'd0) | (hdr_c_q > hdr_w_q);
      hdr_size_bad_q <= (hdr_checks_q > CHECKS_WIDE_V) | (hdr_beats_q > WINDOW_BEATS_V);
      hdr_len_bad_q <= (hdr_l_it_q == 9'd0) | ({1'b0, hdr_l_it_q} > ITER_ADDRS_V) |
          ({1'b0, hdr_l_cm_q} > hdr_cm_room);
      hdr_words_bad_q <= (hdr_words_q != hdr_img_words_q) |
          (hdr_words_q != {12'd0, ldr_load_words_q});
    end
  end

  always @(posedge clk) begin
    hdr_checks_q    <= hdr_w_q * hdr_r_d_q;
    hdr_beats_q     <= hdr_w_q * hdr_round_beats;
    hdr_seg_total_q <= {1'b0, hdr_l_it_q} + {1'b0, hdr_l_cm_q};
    hdr_img_words_q <= FIXED_WORDS_V + SEG_STRIDE_V * {22'd0, hdr_seg_total_q};
  end

  // --------------------------------------------------------------------------
  // Parser
  // --------------------------------------------------------------------------
  reg     [               2:0] ps_state_q;
  reg     [LBP_SEG_ADDR_W-1:0] ps_addr_q;
  reg     [LBP_SEG_ADDR_W-1:0] ps_addr_last_q;
  reg                          ps_desc_q;
  reg     [    LBP_LANE_W-1:0] ps_lane_q;
  reg                          ps_high_q;
  reg     [   LBP_SWEEP_W-1:0] ps_step_q;
  reg     [               2:0] ps_prior_word_q;
  reg     [               6:0] ps_obs_pos_q;
  reg     [              63:0] ps_seg_low_q;
  reg     [             447:0] ps_prior_buf_q;
  wire                         ps_beat;
  wire                         ps_take;
  wire                         ps_prior_refused;
  wire    [              31:0] ldr_crc_value;
  wire                         ldr_crc_en;
  reg     [   LBP_LDERR_W-1:0] ps_err;
  reg     [               2:0] ps_state_next;
  integer                      byte_index;
  reg                          prior_refused;

  // Beats after an error or after the trailer are read and dropped
  assign ps_beat = beat_valid_q & (ps_state_q != PS_SKIP);
  assign ps_take = ps_beat & ~beat_bad_q;

  always @(*) begin
    prior_refused = 1'b0;
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
      if (beat_data_q[byte_index*8+:8] == PRIOR_REFUSED) begin
        prior_refused = 1'b1;
      end
    end
  end

  assign ps_prior_refused = prior_refused;

  // State transition and error of the beat at the parser
  always @(*) begin
    ps_state_next = ps_state_q;
    ps_err        = LBP_LDERR_NONE;
    if (ps_beat && beat_bad_q) begin
      ps_state_next = PS_SKIP;
      ps_err        = LBP_LDERR_RRESP;
    end else if (ps_take) begin
      case (ps_state_q)
        PS_HEADER: begin
          if (hdr_word_q == HDR_LAST_WORD) begin
            if (hdr_bad) begin
              ps_state_next = PS_SKIP;
              ps_err        = LBP_LDERR_HEADER;
            end else begin
              ps_state_next = PS_SEG;
            end
          end
        end
        PS_SEG: begin
          if (ps_high_q && ps_lane_q == LANE_LAST && ps_addr_q == ps_addr_last_q) begin
            ps_state_next = PS_PRIOR;
          end
        end
        PS_PRIOR: begin
          if (ps_prior_refused) begin
            ps_state_next = PS_SKIP;
            ps_err        = LBP_LDERR_PRIOR;
          end else if (ps_prior_word_q == PRIOR_WORD_LAST && ps_step_q == STEP_LAST) begin
            ps_state_next = PS_OBS;
          end
        end
        PS_OBS: begin
          if (ps_obs_pos_q == OBS_POS_LAST && ps_step_q == STEP_LAST) begin
            ps_state_next = PS_TRAILER;
          end
        end
        PS_TRAILER: begin
          ps_state_next = PS_SKIP;
          if (beat_data_q[31:0] != ldr_crc_value) begin
            ps_err = LBP_LDERR_CRC;
          end
        end
        default: begin
          ps_state_next = PS_SKIP;
        end
      endcase
    end
  end

  // Parser state and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_state_q      <= PS_SKIP;
      hdr_word_q      <= 3'd0;
      ps_addr_q       <= {LBP_SEG_ADDR_W{1'b0}};
      ps_addr_last_q  <= {LBP_SEG_ADDR_W{1'b0}};
      ps_desc_q       <= 1'b1;
      ps_lane_q       <= {LBP_LANE_W{1'b0}};
      ps_high_q       <= 1'b0;
      ps_step_q       <= {LBP_SWEEP_W{1'b0}};
      ps_prior_word_q <= 3'd0;
      ps_obs_pos_q    <= 7'd0;
      hdr_id_bad_q    <= 1'b0;
      hdr_r_d_q       <= 11'd0;
      hdr_w_q         <= 8'd0;
      hdr_c_q         <= 8'd0;
      hdr_l_it_q      <= 9'd0;
      hdr_l_cm_q      <= 9'd0;
      hdr_words_q     <= 32'd0;
    end else if (ldr_start) begin
      ps_state_q      <= PS_HEADER;
      hdr_word_q      <= 3'd0;
      ps_addr_q       <= {LBP_SEG_ADDR_W{1'b0}};
      ps_desc_q       <= 1'b1;
      ps_lane_q       <= {LBP_LANE_W{1'b0}};
      ps_high_q       <= 1'b0;
      ps_step_q       <= {LBP_SWEEP_W{1'b0}};
      ps_prior_word_q <= 3'd0;
      ps_obs_pos_q    <= 7'd0;
    end else begin
      ps_state_q <= ps_state_next;
      if (ps_take) begin
        case (ps_state_q)
          PS_HEADER: begin
            hdr_word_q <= hdr_word_q + 3'd1;
            case (hdr_word_q)
              3'd0: begin
                hdr_id_bad_q <= (beat_data_q[31:0] != LBP_TABLE_MAGIC) |
                    (beat_data_q[39:32] != LBP_TABLE_VERSION) | (beat_data_q[47:40] != LANES_V);
              end
              3'd1: begin
                hdr_r_d_q <= beat_data_q[10:0];
                hdr_w_q   <= beat_data_q[23:16];
                hdr_c_q   <= beat_data_q[31:24];
              end
              3'd2: begin
                hdr_l_it_q <= beat_data_q[8:0];
                hdr_l_cm_q <= beat_data_q[24:16];
              end
              3'd3: begin
                hdr_words_q <= beat_data_q[31:0];
              end
              3'd4: begin
                ps_addr_last_q <= hdr_seg_total_q[LBP_SEG_ADDR_W-1:0] - 1'b1;
              end
              default: begin
              end
            endcase
          end
          PS_SEG: begin
            if (ps_desc_q) begin
              ps_desc_q <= 1'b0;
            end else if (!ps_high_q) begin
              ps_high_q <= 1'b1;
            end else begin
              ps_high_q <= 1'b0;
              if (ps_lane_q == LANE_LAST) begin
                ps_lane_q <= {LBP_LANE_W{1'b0}};
                ps_desc_q <= 1'b1;
                ps_addr_q <= ps_addr_q + 1'b1;
              end else begin
                ps_lane_q <= ps_lane_q + 1'b1;
              end
            end
          end
          PS_PRIOR: begin
            ps_prior_word_q <= ps_prior_word_q + 3'd1;
            if (ps_prior_word_q == PRIOR_WORD_LAST) begin
              ps_step_q <= (ps_step_q == STEP_LAST) ? {LBP_SWEEP_W{1'b0}} : ps_step_q + 1'b1;
            end
          end
          PS_OBS: begin
            if (ps_obs_pos_q == OBS_POS_LAST) begin
              ps_obs_pos_q <= 7'd0;
              ps_step_q    <= ps_step_q + 1'b1;
            end else begin
              ps_obs_pos_q <= ps_obs_pos_q + 7'd1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Low half of a segment word and the first seven prior words of a step
  always @(posedge clk) begin
    if (ps_take && ps_state_q == PS_SEG && !ps_desc_q && !ps_high_q) begin
      ps_seg_low_q <= beat_data_q;
    end
    if (ps_take && ps_state_q == PS_PRIOR) begin
      ps_prior_buf_q <= {beat_data_q, ps_prior_buf_q[447:64]};
    end
  end

  // --------------------------------------------------------------------------
  // CRC
  // --------------------------------------------------------------------------
  assign ldr_crc_en = ps_take & (ps_state_q != PS_TRAILER);

  lbp_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .crc_init (ldr_start),
      .crc_en   (ldr_crc_en),
      .crc_data (beat_data_q),
      .crc_value(ldr_crc_value)
  );

  // --------------------------------------------------------------------------
  // Segment word conversion
  // --------------------------------------------------------------------------
  function [LBP_SEG_W-1:0] seg_convert;
    input [127:0] image_word;
    integer slot;
    reg [LBP_IMG_SLOT_W-1:0] image_slot;
    begin
      seg_convert = {LBP_SEG_W{1'b0}};
      for (slot = 0; slot < LBP_SLOTS; slot = slot + 1) begin
        image_slot = image_word[slot*LBP_IMG_SLOT_W+:LBP_IMG_SLOT_W];
        seg_convert[slot*LBP_SLOT_W+:LBP_SLOT_W] = {
          image_slot[LBP_IMG_VALID_BIT],
          image_slot[LBP_IMG_BANK_LSB+:LBP_BANK_W],
          image_slot[LBP_IMG_ENTRY_LSB+:LBP_ENTRY_W]
        };
      end
      seg_convert[LBP_SEG_CHECK_LSB+:LBP_CHECK_W] = image_word[LBP_IMG_CHECK_LSB+:LBP_CHECK_W];
      seg_convert[LBP_SEG_ROW_VALID] = image_word[LBP_IMG_ROW_VALID];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Shadow write port
  // --------------------------------------------------------------------------
  reg                       geom_wr_q;
  reg                       desc_wr_q;
  reg  [LBP_SEG_ADDR_W-1:0] desc_addr_q;
  reg  [    LBP_DESC_W-1:0] desc_data_q;
  reg                       seg_wr_q;
  reg  [LBP_SEG_ADDR_W-1:0] seg_addr_q;
  reg  [    LBP_LANE_W-1:0] seg_lane_q;
  reg  [     LBP_SEG_W-1:0] seg_data_q;
  reg                       prior_wr_q;
  reg  [   LBP_SWEEP_W-1:0] prior_step_q;
  reg  [             511:0] prior_data_q;
  reg                       obs_wr_q;
  reg  [   LBP_SWEEP_W-1:0] obs_step_q;
  reg  [               6:0] obs_pos_q;
  reg  [              63:0] obs_data_q;
  wire                      hdr_pass;

  assign hdr_pass = ps_take & (ps_state_q == PS_HEADER) & (hdr_word_q == HDR_LAST_WORD) & ~hdr_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geom_wr_q  <= 1'b0;
      desc_wr_q  <= 1'b0;
      seg_wr_q   <= 1'b0;
      prior_wr_q <= 1'b0;
      obs_wr_q   <= 1'b0;
    end else begin
      geom_wr_q <= hdr_pass;
      desc_wr_q <= ps_take & (ps_state_q == PS_SEG) & ps_desc_q;
      seg_wr_q <= ps_take & (ps_state_q == PS_SEG) & ~ps_desc_q & ps_high_q;
      prior_wr_q <= ps_take & (ps_state_q == PS_PRIOR) & (ps_prior_word_q == PRIOR_WORD_LAST) &
          ~ps_prior_refused;
      obs_wr_q <= ps_take & (ps_state_q == PS_OBS);
    end
  end

  always @(posedge clk) begin
    desc_addr_q  <= ps_addr_q;
    desc_data_q  <= beat_data_q[LBP_DESC_W-1:0];
    seg_addr_q   <= ps_addr_q;
    seg_lane_q   <= ps_lane_q;
    seg_data_q   <= seg_convert({beat_data_q, ps_seg_low_q});
    prior_step_q <= ps_step_q;
    prior_data_q <= {beat_data_q, ps_prior_buf_q};
    obs_step_q   <= ps_step_q;
    obs_pos_q    <= ps_obs_pos_q;
    obs_data_q   <= beat_data_q;
  end

  assign ldr_geom_wr    = geom_wr_q;
  assign ldr_geom_r_d   = hdr_r_d_q;
  assign ldr_geom_w     = hdr_w_q;
  assign ldr_geom_c     = hdr_c_q;
  assign ldr_geom_l_it  = hdr_l_it_q;
  assign ldr_geom_l_cm  = hdr_l_cm_q;
  assign ldr_desc_wr    = desc_wr_q;
  assign ldr_desc_addr  = desc_addr_q;
  assign ldr_desc_data  = desc_data_q;
  assign ldr_seg_wr     = seg_wr_q;
  assign ldr_seg_addr   = seg_addr_q;
  assign ldr_seg_lane   = seg_lane_q;
  assign ldr_seg_data   = seg_data_q;
  assign ldr_prior_wr   = prior_wr_q;
  assign ldr_prior_step = prior_step_q;
  assign ldr_prior_data = prior_data_q;
  assign ldr_obs_wr     = obs_wr_q;
  assign ldr_obs_step   = obs_step_q;
  assign ldr_obs_pos    = obs_pos_q;
  assign ldr_obs_data   = obs_data_q;

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------
  // The load ends once every requested beat has been taken and parsed. An
  // RRESP error on any beat is the one reported. Otherwise the first parse
  // error is reported, and a stream that ends before the trailer (LOAD_WORDS
  // below the header) counts as a header error.
  assign ldr_finish     = ldr_active_q & ~ldr_start & ar_idle & ~beat_valid_q;
  assign ldr_failed     = ldr_rresp_q | (ldr_err_q != LBP_LDERR_NONE) | ~ldr_crc_pass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldr_active_q     <= 1'b0;
      ldr_rresp_q      <= 1'b0;
      ldr_load_words_q <= WORDS_ZERO;
      ldr_err_q        <= LBP_LDERR_NONE;
      ldr_crc_pass_q   <= 1'b0;
      ldr_done_q       <= 1'b0;
      ldr_error_q      <= 1'b0;
      ldr_error_kind_q <= LBP_LDERR_NONE;
      ldr_inval_q      <= 1'b0;
      ldr_set_q        <= 1'b0;
    end else begin
      ldr_inval_q <= ldr_start;
      ldr_done_q  <= ldr_finish & ~ldr_failed;
      ldr_set_q   <= ldr_finish & ~ldr_failed;
      ldr_error_q <= ldr_finish & ldr_failed;

      if (ldr_start) begin
        ldr_active_q     <= 1'b1;
        ldr_rresp_q      <= 1'b0;
        ldr_load_words_q <= host_load_words;
        ldr_err_q        <= LBP_LDERR_NONE;
        ldr_crc_pass_q   <= 1'b0;
        ldr_error_kind_q <= LBP_LDERR_NONE;
      end else begin
        if (ldr_finish) begin
          ldr_active_q <= 1'b0;
          if (ldr_rresp_q) begin
            ldr_error_kind_q <= LBP_LDERR_RRESP;
          end else if (ldr_err_q != LBP_LDERR_NONE) begin
            ldr_error_kind_q <= ldr_err_q;
          end else if (!ldr_crc_pass_q) begin
            ldr_error_kind_q <= LBP_LDERR_HEADER;
          end
        end
        if (beat_valid_q && beat_bad_q) begin
          ldr_rresp_q <= 1'b1;
        end
        if (ldr_err_q == LBP_LDERR_NONE) begin
          ldr_err_q <= ps_err;
        end
        if (ps_take && ps_state_q == PS_TRAILER && ps_err == LBP_LDERR_NONE) begin
          ldr_crc_pass_q <= 1'b1;
        end
      end
    end
  end

  assign ldr_busy         = ldr_active_q;
  assign ldr_done         = ldr_done_q;
  assign ldr_error        = ldr_error_q;
  assign ldr_error_kind   = ldr_error_kind_q;
  assign ldr_shadow_inval = ldr_inval_q;
  assign ldr_shadow_set   = ldr_set_q;

endmodule
