// ============================================================================
// lbp_vpu_rx_slot.v : read crossbar and Q = P - R of one slot
// ============================================================================

module lbp_vpu_rx_slot (
    plane_post,
    plane_bit,
    slot_bank,
    slot_valid,
    scan,
    message,
    slot_q,
    slot_bit
);

  // Shared include files, most of whose fields are not used here
  /* verilator lint_off UNUSEDPARAM */
  `include "lbp_build.vh"
  `include "lbp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire [LBP_BANKS*LBP_POST_W-1:0] plane_post;
  input wire [LBP_BANKS-1:0] plane_bit;
  input wire [LBP_BANK_W-1:0] slot_bank;
  input wire slot_valid;
  input wire scan;
  input wire [LBP_MSG_W-1:0] message;
  output wire [LBP_Q_W-1:0] slot_q;
  output wire slot_bit;

  // ==========================================================================
  // Bank select and Q
  // ==========================================================================
  wire [LBP_POST_W-1:0] post;

  assign post = plane_post[slot_bank*LBP_POST_W+:LBP_POST_W];

  assign slot_bit = plane_bit[slot_bank];

  // SCAN: {LOCAL and slot valid, INDEX} from the low bits of the P lane
  assign slot_q = scan ?
      {{(LBP_Q_W - LBP_D_INDEX_W - 1) {1'b0}}, post[LBP_D_INDEX_W] & slot_valid,
       post[LBP_D_INDEX_W-1:0]} :
      {post[LBP_POST_W-1], post} - {{(LBP_Q_W - LBP_MSG_W) {message[LBP_MSG_W-1]}}, message};

endmodule
