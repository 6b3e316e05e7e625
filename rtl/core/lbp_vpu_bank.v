// ============================================================================
// lbp_vpu_bank.v : one posterior bank of sixteen variables
// ============================================================================

module lbp_vpu_bank #(
    parameter TAG_W = 2
) (
    clk,
    rst_n,
    hz_entry,
    hz_update,
    hz_set_pending,
    hz_tag,
    hz_post,
    hz_snap,
    hz_cand,
    hz_best,
    pc_entry,
    pc_pending,
    wb_en,
    wb_entry,
    wb_flooding,
    wb_value,
    upd_en,
    upd_entry,
    sw_en,
    sw_entry,
    sw_init,
    sw_post_we,
    sw_post,
    cap_en,
    cap_layered,
    cap_tag,
    best_sel,
    post_all,
    cand_all,
    best_all
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POST_MAX_W = LBP_DELTA_W + 1;

  localparam signed [POST_MAX_W-1:0] SUM_POST_MAX = LBP_POST_MAX[POST_MAX_W-1:0];
  localparam signed [POST_MAX_W-1:0] SUM_POST_MIN = -SUM_POST_MAX;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [LBP_ENTRY_W-1:0] hz_entry;
  input wire hz_update;
  input wire hz_set_pending;
  input wire [TAG_W-1:0] hz_tag;
  output wire [LBP_POST_W-1:0] hz_post;
  output wire hz_snap;
  output wire hz_cand;
  output wire hz_best;
  input wire [LBP_ENTRY_W-1:0] pc_entry;
  output wire pc_pending;
  input wire wb_en;
  input wire [LBP_ENTRY_W-1:0] wb_entry;
  input wire wb_flooding;
  input wire [LBP_POST_W-1:0] wb_value;
  input wire upd_en;
  input wire [LBP_ENTRY_W-1:0] upd_entry;
  input wire sw_en;
  input wire [LBP_ENTRY_W-1:0] sw_entry;
  input wire sw_init;
  input wire sw_post_we;
  input wire [LBP_POST_W-1:0] sw_post;
  input wire cap_en;
  input wire cap_layered;
  input wire [TAG_W-1:0] cap_tag;
  input wire best_sel;
  output wire [LBP_ENTRIES*LBP_POST_W-1:0] post_all;
  output wire [LBP_ENTRIES-1:0] cand_all;
  output wire [LBP_ENTRIES-1:0] best_all;

  // --------------------------------------------------------------------------
  // Saturation of P + D
  // --------------------------------------------------------------------------
  function [LBP_POST_W-1:0] sat_post;
    input signed [POST_MAX_W-1:0] value;
    begin
      if (value > SUM_POST_MAX) begin
        sat_post = SUM_POST_MAX[LBP_POST_W-1:0];
      end else if (value < SUM_POST_MIN) begin
        sat_post = SUM_POST_MIN[LBP_POST_W-1:0];
      end else begin
        sat_post = value[LBP_POST_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Entries
  // ==========================================================================
  wire [LBP_ENTRIES-1:0] entry_pending;
  wire [LBP_ENTRIES-1:0] entry_snap;
  wire [LBP_ENTRIES-1:0] entry_sol0;
  wire [LBP_ENTRIES-1:0] entry_sol1;

  genvar entry;

  generate
    for (entry = 0; entry < LBP_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [LBP_ENTRY_W-1:0] ENTRY_ID = entry;

      reg  [ LBP_POST_W-1:0] post_q;
      reg  [LBP_DELTA_W-1:0] sum_q;
      reg                    pending_q;
      reg  [      TAG_W-1:0] tag_q;
      reg                    snap_q;
      reg                    sol0_q;
      reg                    sol1_q;

      wire                   hit_hz;
      wire                   hit_wb;
      wire                   hit_upd;
      wire                   hit_sw;
      wire                   stale;
      wire                   cap_bit;
      wire [ POST_MAX_W-1:0] post_plus_sum;
      wire [LBP_DELTA_W-1:0] sum_plus_delta;

      assign hit_hz = hz_update & (hz_entry == ENTRY_ID);
      assign hit_wb = wb_en & (wb_entry == ENTRY_ID);
      assign hit_upd = upd_en & (upd_entry == ENTRY_ID);
      assign hit_sw = sw_en & (sw_entry == ENTRY_ID);
      assign stale = tag_q != hz_tag;

      assign post_plus_sum = {{(POST_MAX_W - LBP_POST_W) {post_q[LBP_POST_W-1]}}, post_q} +
          {sum_q[LBP_DELTA_W-1], sum_q};
      assign sum_plus_delta = sum_q +
          {{(LBP_DELTA_W - LBP_POST_W) {wb_value[LBP_POST_W-1]}}, wb_value};

      // Layered capture keeps the snapshot of every variable read in the
      // current iteration and takes the sign of P for every other one
      assign cap_bit = (cap_layered && tag_q == cap_tag) ? snap_q : post_q[LBP_POST_W-1];

      // Posterior and flooding sum
      always @(posedge clk) begin
        if (hit_sw && sw_post_we) begin
          post_q <= sw_post;
        end else if (hit_upd) begin
          post_q <= sat_post(post_plus_sum);
        end else if (hit_wb && !wb_flooding) begin
          post_q <= wb_value;
        end

        if (hit_sw || hit_upd) begin
          sum_q <= {LBP_DELTA_W{1'b0}};
        end else if (hit_wb && wb_flooding) begin
          sum_q <= sum_plus_delta;
        end
      end

      // Interlock and convergence state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
          tag_q     <= {TAG_W{1'b0}};
          snap_q    <= 1'b0;
        end else if (hit_sw && sw_init) begin
          pending_q <= 1'b0;
          tag_q     <= {TAG_W{1'b0}};
          snap_q    <= 1'b0;
        end else begin
          if (hit_hz && hz_set_pending) begin
            pending_q <= 1'b1;
          end else if (hit_wb) begin
            pending_q <= 1'b0;
          end
          if (hit_hz && stale) begin
            tag_q  <= hz_tag;
            snap_q <= post_q[LBP_POST_W-1];
          end
        end
      end

      // Solution arrays; the capture writes the one not named by best_sel
      always @(posedge clk) begin
        if (cap_en && best_sel) begin
          sol0_q <= cap_bit;
        end
        if (cap_en && !best_sel) begin
          sol1_q <= cap_bit;
        end
      end

      assign post_all[entry*LBP_POST_W+:LBP_POST_W] = post_q;
      assign entry_pending[entry] = pending_q;
      assign entry_snap[entry] = stale ? post_q[LBP_POST_W-1] : snap_q;
      assign entry_sol0[entry] = sol0_q;
      assign entry_sol1[entry] = sol1_q;
    end
  endgenerate

  // ==========================================================================
  // Read ports
  // ==========================================================================
  assign cand_all   = best_sel ? entry_sol0 : entry_sol1;
  assign best_all   = best_sel ? entry_sol1 : entry_sol0;

  assign hz_post    = post_all[hz_entry*LBP_POST_W+:LBP_POST_W];
  assign hz_snap    = entry_snap[hz_entry];
  assign hz_cand    = cand_all[hz_entry];
  assign hz_best    = best_all[hz_entry];
  assign pc_pending = entry_pending[pc_entry];

endmodule
