// ============================================================================
// lbp_host_status.v : interrupt status and sticky error registers
// ============================================================================

module lbp_host_status #(
    parameter IRQ_W  = 5,
    parameter ERRS_W = 11
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [ IRQ_W-1:0] irq_event,
    input  wire [ IRQ_W-1:0] irq_clear,
    input  wire [ IRQ_W-1:0] irq_enable_next,
    output wire [ IRQ_W-1:0] irq_status,
    output wire              irq,
    input  wire [ERRS_W-1:0] err_event,
    input  wire [ERRS_W-1:0] err_clear,
    output wire [ERRS_W-1:0] err_status,
    output wire [       3:0] err_first
);

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  reg  [IRQ_W-1:0] irq_status_q;
  reg              irq_q;
  wire [IRQ_W-1:0] irq_status_next;

  // An event wins over a W1C write of the same bit in the same cycle
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq_status = irq_status_q;
  assign irq        = irq_q;

  // --------------------------------------------------------------------------
  // Errors
  // --------------------------------------------------------------------------
  reg     [ERRS_W-1:0] err_status_q;
  reg     [       3:0] err_first_q;
  reg     [       3:0] err_event_code;
  wire    [ERRS_W-1:0] err_kept;
  integer              err_bit;

  // Lowest index wins among errors of one cycle
  always @(*) begin
    err_event_code = 4'd0;
    for (err_bit = ERRS_W - 1; err_bit >= 0; err_bit = err_bit - 1) begin
      if (err_event[err_bit]) begin
        err_event_code = err_bit[3:0] + 4'd1;
      end
    end
  end

  assign err_kept = err_status_q & ~err_clear;

  // ERR_FIRST restarts whenever the bits left after this cycle's write are
  // all zero, so a new error that meets the clearing write becomes first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= {ERRS_W{1'b0}};
      err_first_q  <= 4'd0;
    end else begin
      err_status_q <= err_kept | err_event;
      if (err_kept == {ERRS_W{1'b0}}) begin
        err_first_q <= err_event_code;
      end
    end
  end

  assign err_status = err_status_q;
  assign err_first  = err_first_q;

endmodule
