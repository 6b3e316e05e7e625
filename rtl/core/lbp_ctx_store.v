// ============================================================================
// lbp_ctx_store.v : active and shadow code contexts
// ============================================================================

module lbp_ctx_store (
    clk,
    rst_n,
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
    ldr_obs_data,
    host_swap_req,
    leg_ctx_busy,
    cmt_ctx_busy,
    ctx_swap_done,
    ctx_shadow_valid,
    ctx_active_valid,
    ctx_geom_match,
    ctx_r_d,
    ctx_w,
    ctx_c,
    ctx_l_it,
    ctx_l_cm,
    sch_ctx_rd_tf,
    sch_addr_tf,
    ctx_seg_dec,
    ctx_desc_dec,
    leg_sweep_valid_sw0,
    leg_sweep_step_sw0,
    ctx_prior_sw1,
    cmt_obs_rd,
    cmt_obs_step,
    ctx_obs_mask,
    ctx_commit_flags
);

  // The shared include files define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam integer PRIOR_W = LBP_SWEEP_VARS * LBP_MSG_W;
  localparam integer MASKS_W = LBP_SWEEP_VARS * LBP_OBS;
  localparam integer CONTEXTS = 2;

  input wire clk;
  input wire rst_n;

  input wire ldr_shadow_inval;
  input wire ldr_shadow_set;
  input wire ldr_geom_wr;
  input wire [10:0] ldr_geom_r_d;
  input wire [7:0] ldr_geom_w;
  input wire [7:0] ldr_geom_c;
  input wire [8:0] ldr_geom_l_it;
  input wire [8:0] ldr_geom_l_cm;
  input wire ldr_desc_wr;
  input wire [LBP_SEG_ADDR_W-1:0] ldr_desc_addr;
  input wire [LBP_DESC_W-1:0] ldr_desc_data;
  input wire ldr_seg_wr;
  input wire [LBP_SEG_ADDR_W-1:0] ldr_seg_addr;
  input wire [LBP_LANE_W-1:0] ldr_seg_lane;
  input wire [LBP_SEG_W-1:0] ldr_seg_data;
  input wire ldr_prior_wr;
  input wire [LBP_SWEEP_W-1:0] ldr_prior_step;
  input wire [PRIOR_W-1:0] ldr_prior_data;
  input wire ldr_obs_wr;
  input wire [LBP_SWEEP_W-1:0] ldr_obs_step;
  input wire [6:0] ldr_obs_pos;
  input wire [63:0] ldr_obs_data;

  input wire host_swap_req;
  input wire leg_ctx_busy;
  input wire cmt_ctx_busy;
  output wire ctx_swap_done;
  output wire ctx_shadow_valid;
  output wire ctx_active_valid;
  output wire ctx_geom_match;
  output wire [10:0] ctx_r_d;
  output wire [7:0] ctx_w;
  output wire [7:0] ctx_c;
  output wire [8:0] ctx_l_it;
  output wire [8:0] ctx_l_cm;

  input wire sch_ctx_rd_tf;
  input wire [LBP_SEG_ADDR_W-1:0] sch_addr_tf;
  output wire [SEGS_W-1:0] ctx_seg_dec;
  output wire [LBP_DESC_W-1:0] ctx_desc_dec;

  input wire leg_sweep_valid_sw0;
  input wire [LBP_SWEEP_W-1:0] leg_sweep_step_sw0;
  output wire [PRIOR_W-1:0] ctx_prior_sw1;

  input wire cmt_obs_rd;
  input wire [LBP_SWEEP_W-1:0] cmt_obs_step;
  output wire [MASKS_W-1:0] ctx_obs_mask;
  output wire [63:0] ctx_commit_flags;

  // --------------------------------------------------------------------------
  // Context select, valid flags and swap
  // --------------------------------------------------------------------------
  reg  [CONTEXTS-1:0] ctx_valid_q;
  reg                 ctx_active_q;
  reg                 ctx_out_sel_q;
  reg                 ctx_swap_done_q;
  wire                ctx_shadow;
  wire                ctx_swap;

  assign ctx_shadow = ~ctx_active_q;

  // The host holds the request, and the swap waits for a cycle with no reader
  assign ctx_swap   = host_swap_req & ~leg_ctx_busy & ~cmt_ctx_busy & ctx_valid_q[ctx_shadow];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q     <= {CONTEXTS{1'b0}};
      ctx_active_q    <= 1'b0;
      ctx_out_sel_q   <= 1'b0;
      ctx_swap_done_q <= 1'b0;
    end else begin
      ctx_out_sel_q   <= ctx_active_q;
      ctx_swap_done_q <= ctx_swap;
      if (ctx_swap) begin
        ctx_active_q              <= ctx_shadow;
        ctx_valid_q[ctx_active_q] <= 1'b0;
      end else if (ldr_shadow_inval) begin
        ctx_valid_q[ctx_shadow] <= 1'b0;
      end else if (ldr_shadow_set) begin
        ctx_valid_q[ctx_shadow] <= 1'b1;
      end
    end
  end

  assign ctx_swap_done    = ctx_swap_done_q;
  assign ctx_shadow_valid = ctx_valid_q[ctx_shadow];
  assign ctx_active_valid = ctx_valid_q[ctx_active_q];

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------
  // The RAM wrappers hold their output while no read is made, which keeps
  // the segment words and descriptor steady while the scheduler stalls.
  wire seg_rd;
  wire prior_rd;
  wire obs_rd;

  assign seg_rd   = ctx_active_valid & sch_ctx_rd_tf;
  assign prior_rd = ctx_active_valid & leg_sweep_valid_sw0;
  assign obs_rd   = ctx_active_valid & cmt_obs_rd;

  // --------------------------------------------------------------------------
  // Context storage
  // --------------------------------------------------------------------------
  wire [CONTEXTS*SEGS_W-1:0] all_seg_data;
  wire [CONTEXTS*LBP_DESC_W-1:0] all_desc_data;
  wire [CONTEXTS*PRIOR_W-1:0] all_prior_data;
  wire [CONTEXTS*MASKS_W-1:0] all_mask_data;
  wire [CONTEXTS*64-1:0] all_flag_data;
  wire [CONTEXTS*11-1:0] all_r_d;
  wire [CONTEXTS*8-1:0] all_w;
  wire [CONTEXTS*8-1:0] all_c;
  wire [CONTEXTS*9-1:0] all_l_it;
  wire [CONTEXTS*9-1:0] all_l_cm;

  genvar ctx;
  genvar lane;
  genvar pos;

  generate
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin : g_ctx
      wire        is_shadow;
      wire        is_active;
      reg  [10:0] geom_r_d_q;
      reg  [ 7:0] geom_w_q;
      reg  [ 7:0] geom_c_q;
      reg  [ 8:0] geom_l_it_q;
      reg  [ 8:0] geom_l_cm_q;

      // Only the shadow is written and only the active one is read, so
      // every RAM has a single port.
      assign is_shadow = ctx_shadow == ctx;
      assign is_active = ctx_active_q == ctx;

      // Geometry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          geom_r_d_q  <= 11'd0;
          geom_w_q    <= 8'd0;
          geom_c_q    <= 8'd0;
          geom_l_it_q <= 9'd0;
          geom_l_cm_q <= 9'd0;
        end else if (ldr_geom_wr && is_shadow) begin
          geom_r_d_q  <= ldr_geom_r_d;
          geom_w_q    <= ldr_geom_w;
          geom_c_q    <= ldr_geom_c;
          geom_l_it_q <= ldr_geom_l_it;
          geom_l_cm_q <= ldr_geom_l_cm;
        end
      end

      assign all_r_d[ctx*11+:11] = geom_r_d_q;
      assign all_w[ctx*8+:8]     = geom_w_q;
      assign all_c[ctx*8+:8]     = geom_c_q;
      assign all_l_it[ctx*9+:9]  = geom_l_it_q;
      assign all_l_cm[ctx*9+:9]  = geom_l_cm_q;

      // Segment words, one RAM per lane
      for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_lane
        wire seg_we;

        assign seg_we = is_shadow & ldr_seg_wr & (ldr_seg_lane == lane);

        lbp_ram_1p #(
            .WIDTH(LBP_SEG_W),
            .DEPTH(LBP_SEG_ADDRS)
        ) u_seg_ram (
            .clk  (clk),
            .en   (seg_we | (is_active & seg_rd)),
            .we   (seg_we),
            .addr (is_shadow ? ldr_seg_addr : sch_addr_tf),
            .wdata(ldr_seg_data),
            .rdata(all_seg_data[ctx*SEGS_W+lane*LBP_SEG_W+:LBP_SEG_W])
        );
      end

      // Group descriptors
      wire desc_we;

      assign desc_we = is_shadow & ldr_desc_wr;

      lbp_ram_1p #(
          .WIDTH(LBP_DESC_W),
          .DEPTH(LBP_SEG_ADDRS)
      ) u_desc_ram (
          .clk  (clk),
          .en   (desc_we | (is_active & seg_rd)),
          .we   (desc_we),
          .addr (is_shadow ? ldr_desc_addr : sch_addr_tf),
          .wdata(ldr_desc_data),
          .rdata(all_desc_data[ctx*LBP_DESC_W+:LBP_DESC_W])
      );

      // Priors, one sweep step a word
      wire prior_we;

      assign prior_we = is_shadow & ldr_prior_wr;

      lbp_ram_1p #(
          .WIDTH(PRIOR_W),
          .DEPTH(LBP_SWEEP_STEPS)
      ) u_prior_ram (
          .clk  (clk),
          .en   (prior_we | (is_active & prior_rd)),
          .we   (prior_we),
          .addr (is_shadow ? ldr_prior_step : leg_sweep_step_sw0),
          .wdata(ldr_prior_data),
          .rdata(all_prior_data[ctx*PRIOR_W+:PRIOR_W])
      );

      // Observable masks, one RAM per sweep position, and commit flags
      for (pos = 0; pos <= LBP_SWEEP_VARS; pos = pos + 1) begin : g_obs
        wire obs_we;
        wire [63:0] obs_rdata;

        assign obs_we = is_shadow & ldr_obs_wr & (ldr_obs_pos == pos);

        lbp_ram_1p #(
            .WIDTH(64),
            .DEPTH(LBP_SWEEP_STEPS)
        ) u_obs_ram (
            .clk  (clk),
            .en   (obs_we | (is_active & obs_rd)),
            .we   (obs_we),
            .addr (is_shadow ? ldr_obs_step : cmt_obs_step),
            .wdata(ldr_obs_data),
            .rdata(obs_rdata)
        );

        if (pos < LBP_SWEEP_VARS) begin : g_mask
          assign all_mask_data[ctx*MASKS_W+pos*LBP_OBS+:LBP_OBS] = obs_rdata;
        end else begin : g_flags
          assign all_flag_data[ctx*64+:64] = obs_rdata;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outputs of the active context
  // --------------------------------------------------------------------------
  assign ctx_seg_dec = ctx_out_sel_q ? all_seg_data[SEGS_W+:SEGS_W] : all_seg_data[0+:SEGS_W];
  assign ctx_desc_dec = ctx_out_sel_q ? all_desc_data[LBP_DESC_W+:LBP_DESC_W] :
      all_desc_data[0+:LBP_DESC_W];
  assign ctx_prior_sw1 = ctx_out_sel_q ? all_prior_data[PRIOR_W+:PRIOR_W] :
      all_prior_data[0+:PRIOR_W];
  assign ctx_obs_mask = ctx_out_sel_q ? all_mask_data[MASKS_W+:MASKS_W] : all_mask_data[0+:MASKS_W];
  assign ctx_commit_flags = ctx_out_sel_q ? all_flag_data[64+:64] : all_flag_data[0+:64];

  assign ctx_r_d = ctx_active_q ? all_r_d[11+:11] : all_r_d[0+:11];
  assign ctx_w = ctx_active_q ? all_w[8+:8] : all_w[0+:8];
  assign ctx_c = ctx_active_q ? all_c[8+:8] : all_c[0+:8];
  assign ctx_l_it = ctx_active_q ? all_l_it[9+:9] : all_l_it[0+:9];
  assign ctx_l_cm = ctx_active_q ? all_l_cm[9+:9] : all_l_cm[0+:9];

  // A geometry change has to wait for the end of a job
  assign ctx_geom_match = (all_r_d[0+:11] == all_r_d[11+:11]) & (all_w[0+:8] == all_w[8+:8]) &
      (all_c[0+:8] == all_c[8+:8]);

endmodule
