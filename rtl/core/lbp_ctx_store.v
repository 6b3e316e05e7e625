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
    host_swap_pending,
    host_job_running,
    leg_ctx_busy,
    cmt_ctx_busy,
    leg_win_done,
    ctx_swap_done,
    ctx_shadow_valid,
    ctx_active_valid,
    ctx_geom_match,
    ctx_r_d,
    ctx_w,
    ctx_c,
    ctx_l_it,
    ctx_l_cm,
    sch_issue_free,
    sch_issue_decide,
    sch_issue_id,
    chk_iter_fail,
    chk_iter_id,
    sch_stall_iter,
    sch_stall_scan,
    vpu_hazard_hz,
    osd_hold_hz,
    sch_addr_tf,
    ctx_seg_dec,
    ctx_desc_dec,
    leg_sweep_valid_sw0,
    leg_sweep_step_sw0,
    leg_osd_active,
    osd_sweep_valid_sw0,
    osd_sweep_step_sw0,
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
  localparam integer CTX_STEP_W = LBP_SWEEP_W + 1;
  localparam integer CTX_STEPS = CONTEXTS * LBP_SWEEP_STEPS;

  // Segment writes: one registered address and word per pair of lanes
  localparam integer SEG_COPY_LANES = 2;
  localparam integer SEG_COPIES = LBP_LANES / SEG_COPY_LANES;

  // Observable table: 64 masks and the commit flags a step, five words to
  // a group RAM
  localparam integer OBS_WORD_W = 64;
  localparam integer OBS_WORDS = LBP_SWEEP_VARS + 1;
  localparam integer GROUP_WORDS = LBP_OBS_GROUP_WORDS;
  localparam integer GROUP_W = GROUP_WORDS * OBS_WORD_W;
  localparam integer OBS_GROUPS = LBP_OBS_GROUPS;
  localparam integer GATHER_W = (GROUP_WORDS - 1) * OBS_WORD_W;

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

  input wire host_swap_pending;
  input wire host_job_running;
  input wire leg_ctx_busy;
  input wire cmt_ctx_busy;
  input wire leg_win_done;
  output wire ctx_swap_done;
  output wire ctx_shadow_valid;
  output wire ctx_active_valid;
  output wire ctx_geom_match;
  output wire [10:0] ctx_r_d;
  output wire [7:0] ctx_w;
  output wire [7:0] ctx_c;
  output wire [8:0] ctx_l_it;
  output wire [8:0] ctx_l_cm;

  input wire sch_issue_free;
  input wire sch_issue_decide;
  input wire [LBP_ITER_ID_W-1:0] sch_issue_id;
  input wire chk_iter_fail;
  input wire [LBP_ITER_ID_W-1:0] chk_iter_id;
  input wire sch_stall_iter;
  input wire sch_stall_scan;
  input wire [LBP_PLANES-1:0] vpu_hazard_hz;
  input wire osd_hold_hz;
  input wire [LBP_SEG_ADDR_W-1:0] sch_addr_tf;
  output wire [SEGS_W-1:0] ctx_seg_dec;
  output wire [LBP_DESC_W-1:0] ctx_desc_dec;

  input wire leg_sweep_valid_sw0;
  input wire [LBP_SWEEP_W-1:0] leg_sweep_step_sw0;
  input wire leg_osd_active;
  input wire osd_sweep_valid_sw0;
  input wire [LBP_SWEEP_W-1:0] osd_sweep_step_sw0;
  output wire [PRIOR_W-1:0] ctx_prior_sw1;

  input wire [LBP_OBS_GROUPS-1:0] cmt_obs_rd;
  input wire [LBP_OBS_GROUPS*LBP_SWEEP_W-1:0] cmt_obs_step;
  output wire [MASKS_W-1:0] ctx_obs_mask;
  output wire [63:0] ctx_commit_flags;

  // --------------------------------------------------------------------------
  // Context select, valid flags and swap
  // --------------------------------------------------------------------------
  reg  [CONTEXTS-1:0] ctx_valid_q;
  reg                 ctx_active_q;
  reg                 ctx_out_sel_q;
  reg                 ctx_swap_done_q;
  wire                host_swap_req;
  wire                ctx_shadow;
  wire                ctx_swap;
  wire                ctx_active_next;

  assign ctx_shadow = ~ctx_active_q;

  // Swap request of the host
  assign host_swap_req = host_swap_pending & ~(host_job_running & ~ctx_geom_match);

  // The host holds the request, and the swap waits for a cycle with no
  // reader. The commit unit reads L_CM in the cycle of leg_win_done.
  assign ctx_swap = host_swap_req & ~leg_ctx_busy & ~cmt_ctx_busy & ~leg_win_done &
      ctx_valid_q[ctx_shadow];
  assign ctx_active_next = ctx_swap ? ctx_shadow : ctx_active_q;

  // The select copies below share this register's next state, and keep
  // stops synthesis from merging this register into one of them
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q     <= {CONTEXTS{1'b0}};
      ctx_active_q    <= 1'b0;
      ctx_out_sel_q   <= 1'b0;
      ctx_swap_done_q <= 1'b0;
    end else begin
      ctx_out_sel_q   <= ctx_active_q;
      ctx_swap_done_q <= ctx_swap;
      ctx_active_q    <= ctx_active_next;
      if (ctx_swap) begin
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
  wire                   sch_stall;
  wire                   sch_ctx_rd_tf;
  wire                   sweep_valid_sw0;
  wire [LBP_SWEEP_W-1:0] sweep_step_sw0;
  wire                   seg_rd;
  wire                   prior_rd;

  // Scheduler issue at TF
  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (vpu_hazard_hz),
      .scan_hold (osd_hold_hz),
      .stall     (sch_stall)
  );

  assign sch_ctx_rd_tf = (sch_issue_free | (sch_issue_decide & chk_iter_fail &
      (chk_iter_id == sch_issue_id))) & ~sch_stall;

  // Sweep of the leg controller or the post-processor
  assign sweep_valid_sw0 = leg_sweep_valid_sw0 | (leg_osd_active & osd_sweep_valid_sw0);
  assign sweep_step_sw0 = leg_osd_active ? osd_sweep_step_sw0 : leg_sweep_step_sw0;

  assign seg_rd = ctx_active_valid & sch_ctx_rd_tf;
  assign prior_rd = ctx_active_valid & sweep_valid_sw0;

  // --------------------------------------------------------------------------
  // Segment write stage
  // --------------------------------------------------------------------------
  // The loader's segment word goes to every lane RAM of both contexts, so it
  // is registered here in one copy per pair of lanes and written a cycle
  // later. The shadow is never read, so the extra cycle is not seen.
  reg  [                LBP_LANES-1:0] seg_wr_lane_q;
  wire [                LBP_LANES-1:0] seg_lane_hit;
  wire [SEG_COPIES*LBP_SEG_ADDR_W-1:0] seg_wr_addr;
  wire [     SEG_COPIES*LBP_SEG_W-1:0] seg_wr_data;

  genvar lane;
  genvar copy;

  for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_seg_hit
    localparam [LBP_LANE_W-1:0] LANE_INDEX = lane;
    assign seg_lane_hit[lane] = ldr_seg_wr & (ldr_seg_lane == LANE_INDEX);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_wr_lane_q <= {LBP_LANES{1'b0}};
    end else begin
      seg_wr_lane_q <= seg_lane_hit;
    end
  end

  for (copy = 0; copy < SEG_COPIES; copy = copy + 1) begin : g_seg_wr
    reg [LBP_SEG_ADDR_W-1:0] addr_q;
    reg [     LBP_SEG_W-1:0] data_q;

    always @(posedge clk) begin
      if (|seg_lane_hit[copy*SEG_COPY_LANES+:SEG_COPY_LANES]) begin
        addr_q <= ldr_seg_addr;
        data_q <= ldr_seg_data;
      end
    end

    assign seg_wr_addr[copy*LBP_SEG_ADDR_W+:LBP_SEG_ADDR_W] = addr_q;
    assign seg_wr_data[copy*LBP_SEG_W+:LBP_SEG_W] = data_q;
  end

  // --------------------------------------------------------------------------
  // Per-context storage
  // --------------------------------------------------------------------------
  wire [CONTEXTS*SEGS_W-1:0] all_seg_data;
  wire [CONTEXTS*LBP_DESC_W-1:0] all_desc_data;
  wire [CONTEXTS*11-1:0] all_r_d;
  wire [CONTEXTS*8-1:0] all_w;
  wire [CONTEXTS*8-1:0] all_c;
  wire [CONTEXTS*9-1:0] all_l_it;
  wire [CONTEXTS*9-1:0] all_l_cm;

  genvar ctx;
  genvar group;
  genvar word;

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
      // these RAMs have a single port.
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
      // Every lane keeps its own copy of the context select, so each address
      // mux drives the pins of one RAM only. Synthesis would merge the copies
      // and their muxes into one driver, so the copies carry keep.
      for (lane = 0; lane < LBP_LANES; lane = lane + 1) begin : g_lane
        localparam integer COPY = lane / SEG_COPY_LANES;

        reg  lane_shadow_q;
        wire seg_we;

        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            lane_shadow_q <= ctx == 1;
          end else begin
            lane_shadow_q <= ctx_active_next != ctx;
          end
        end

        assign seg_we = lane_shadow_q & seg_wr_lane_q[lane];

        lbp_ram_1p #(
            .WIDTH(LBP_SEG_W),
            .DEPTH(LBP_SEG_ADDRS)
        ) u_seg_ram (
            .clk  (clk),
            .en   (seg_we | (~lane_shadow_q & seg_rd)),
            .we   (seg_we),
            .addr (lane_shadow_q ? seg_wr_addr[COPY*LBP_SEG_ADDR_W+:LBP_SEG_ADDR_W] : sch_addr_tf),
            .wdata(seg_wr_data[COPY*LBP_SEG_W+:LBP_SEG_W]),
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
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Priors of both contexts
  // --------------------------------------------------------------------------
  // The context is the top address bit. A read names the active context and
  // a write the shadow, so the two never meet on one address. The RAM takes
  // the context from its own copy of the select, which keeps the macro pins
  // off the select that every other reader uses.
  reg                   prior_active_q;
  wire [CTX_STEP_W-1:0] prior_rd_addr;
  wire [CTX_STEP_W-1:0] prior_wr_addr;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_active_q <= 1'b0;
    end else begin
      prior_active_q <= ctx_active_next;
    end
  end

  assign prior_rd_addr = {prior_active_q, sweep_step_sw0};
  assign prior_wr_addr = {~prior_active_q, ldr_prior_step};

  lbp_ram_2p #(
      .WIDTH      (PRIOR_W),
      .DEPTH      (CTX_STEPS),
      .SAME_BYPASS(0)
  ) u_prior_ram (
      .clk    (clk),
      .rd_en  (prior_rd),
      .rd_addr(prior_rd_addr),
      .rd_data(ctx_prior_sw1),
      .wr_en  (ldr_prior_wr),
      .wr_addr(prior_wr_addr),
      .wr_data(ldr_prior_data)
  );

  // --------------------------------------------------------------------------
  // Observable table gather
  // --------------------------------------------------------------------------
  // The RAM wrapper writes whole words, so the first four words of a group
  // wait here and the group is written in the cycle after its last word.
  function [OBS_WORDS-1:0] member_words;
    input integer member;
    integer index;
    begin
      member_words = {OBS_WORDS{1'b0}};
      for (index = member; index < OBS_WORDS; index = index + GROUP_WORDS) begin
        member_words[index] = 1'b1;
      end
    end
  endfunction

  localparam [OBS_WORDS-1:0] LAST_WORDS = member_words(GROUP_WORDS - 1);

  wire [         OBS_WORDS-1:0] obs_word_hit;
  reg  [          GATHER_W-1:0] obs_gather_q;
  reg  [        OBS_WORD_W-1:0] obs_last_q;
  wire [           GROUP_W-1:0] obs_wr_data;
  wire [OBS_GROUPS*GROUP_W-1:0] all_obs_data;

  for (word = 0; word < OBS_WORDS; word = word + 1) begin : g_word
    localparam [6:0] POSITION = word;
    assign obs_word_hit[word] = ldr_obs_wr & (ldr_obs_pos == POSITION);
  end

  for (word = 0; word < GROUP_WORDS - 1; word = word + 1) begin : g_gather
    localparam [OBS_WORDS-1:0] MEMBERS = member_words(word);

    always @(posedge clk) begin
      if (|(obs_word_hit & MEMBERS)) begin
        obs_gather_q[word*OBS_WORD_W+:OBS_WORD_W] <= ldr_obs_data;
      end
    end
  end

  always @(posedge clk) begin
    if (|(obs_word_hit & LAST_WORDS)) begin
      obs_last_q <= ldr_obs_data;
    end
  end

  assign obs_wr_data = {obs_last_q, obs_gather_q};

  // --------------------------------------------------------------------------
  // Observable group RAMs
  // --------------------------------------------------------------------------
  // Every group RAM has its own registered controls, so no register drives
  // more than one RAM's address pins. The commit unit sends each group its
  // own copy of the read request in the cycle in which the read is made,
  // and keeps the swap gate closed in the cycle before, so the read takes
  // the context flags of that cycle. The flag copies would otherwise be
  // merged into one driver by synthesis, so they carry keep.
  wire [OBS_GROUPS-1:0] obs_rd;

  for (group = 0; group < OBS_GROUPS; group = group + 1) begin : g_obs
    localparam integer LAST_WORD = group * GROUP_WORDS + GROUP_WORDS - 1;

    reg                   wr_q;
    reg  [CTX_STEP_W-1:0] wr_addr_q;
    reg                   active_valid_d_q;
    reg                   active_d_q;
    wire [CTX_STEP_W-1:0] rd_addr;

    (* keep *)
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_valid_d_q <= 1'b0;
        active_d_q       <= 1'b0;
      end else begin
        active_valid_d_q <= ctx_active_valid;
        active_d_q       <= ctx_active_q;
      end
    end

    assign obs_rd[group] = active_valid_d_q & cmt_obs_rd[group];
    assign rd_addr = {active_d_q, cmt_obs_step[group*LBP_SWEEP_W+:LBP_SWEEP_W]};

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_q      <= 1'b0;
        wr_addr_q <= {CTX_STEP_W{1'b0}};
      end else begin
        wr_q <= obs_word_hit[LAST_WORD];
        if (obs_word_hit[LAST_WORD]) begin
          wr_addr_q <= {ctx_shadow, ldr_obs_step};
        end
      end
    end

    lbp_ram_2p #(
        .WIDTH      (GROUP_W),
        .DEPTH      (CTX_STEPS),
        .SAME_BYPASS(0),
        .READ_HOLD  (0)
    ) u_obs_ram (
        .clk    (clk),
        .rd_en  (obs_rd[group]),
        .rd_addr(rd_addr),
        .rd_data(all_obs_data[group*GROUP_W+:GROUP_W]),
        .wr_en  (wr_q),
        .wr_addr(wr_addr_q),
        .wr_data(obs_wr_data)
    );
  end

  assign ctx_obs_mask = all_obs_data[0+:MASKS_W];
  assign ctx_commit_flags = all_obs_data[MASKS_W+:OBS_WORD_W];

  // --------------------------------------------------------------------------
  // Outputs of the active context
  // --------------------------------------------------------------------------
  assign ctx_seg_dec = ctx_out_sel_q ? all_seg_data[SEGS_W+:SEGS_W] : all_seg_data[0+:SEGS_W];
  assign ctx_desc_dec = ctx_out_sel_q ? all_desc_data[LBP_DESC_W+:LBP_DESC_W] :
      all_desc_data[0+:LBP_DESC_W];

  assign ctx_r_d = ctx_active_q ? all_r_d[11+:11] : all_r_d[0+:11];
  assign ctx_w = ctx_active_q ? all_w[8+:8] : all_w[0+:8];
  assign ctx_c = ctx_active_q ? all_c[8+:8] : all_c[0+:8];
  assign ctx_l_it = ctx_active_q ? all_l_it[9+:9] : all_l_it[0+:9];
  assign ctx_l_cm = ctx_active_q ? all_l_cm[9+:9] : all_l_cm[0+:9];

  // A geometry change has to wait for the end of a job
  assign ctx_geom_match = (all_r_d[0+:11] == all_r_d[11+:11]) & (all_w[0+:8] == all_w[8+:8]) &
      (all_c[0+:8] == all_c[8+:8]);

endmodule
