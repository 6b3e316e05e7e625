// ============================================================================
// lbp_reg_slice_formal.sv : formal harness for lbp_reg_slice
// ============================================================================

module lbp_reg_slice_formal #(
    parameter int WIDTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  localparam int FAIR_LIMIT = 3;

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic             push;
  logic             pop;

  lbp_reg_slice #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Reset in the first cycle only
  logic started = 1'b0;
  logic opened = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    opened  <= rst_n;
  end

  always @(*) assume (rst_n == started);

  // Source holds an offered word
  logic             held_valid = 1'b0;
  logic [WIDTH-1:0] held_data;

  always @(posedge clk) begin
    held_valid <= rst_n && s_valid && !s_ready;
    held_data  <= s_data;
  end

  always @(*) if (held_valid) assume (s_valid && s_data == held_data);

  // Sink fairness: m_ready is never low for FAIR_LIMIT cycles in a row
  logic [1:0] sink_low = '0;

  always @(posedge clk) sink_low <= m_ready ? 2'd0 : sink_low + 2'd1;

  always @(*) assume (sink_low < FAIR_LIMIT || m_ready);

  // Reference queue of two words
  logic [WIDTH-1:0] model_data[2];
  logic [      1:0] model_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      case ({
        push, pop
      })
        2'b10: begin
          model_data[model_count[0]] <= s_data;
          model_count <= model_count + 2'd1;
        end
        2'b01: begin
          model_data[0] <= model_data[1];
          model_count   <= model_count - 2'd1;
        end
        2'b11: begin
          if (model_count == 2'd1) model_data[0] <= s_data;
          else begin
            model_data[0] <= model_data[1];
            model_data[1] <= s_data;
          end
        end
        default: ;
      endcase
    end
  end

  // Handshake waits
  logic             m_wait = 1'b0;
  logic [WIDTH-1:0] m_last;
  logic [      2:0] s_wait_cycles = '0;

  always @(posedge clk) begin
    m_wait        <= rst_n && m_valid && !m_ready;
    m_last        <= m_data;
    s_wait_cycles <= (rst_n && opened && s_valid && !s_ready) ? s_wait_cycles + 3'd1 : 3'd0;
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      p_count : assert (model_count <= 2);
      p_valid : assert (m_valid == (model_count != 0));
      p_data : assert (!m_valid || m_data == model_data[0]);
      p_ready : assert (!opened || s_ready == (model_count < 2));
      p_m_hold : assert (!m_wait || (m_valid && m_data == m_last));
      p_s_bound : assert (s_wait_cycles <= FAIR_LIMIT);
    end
  end

endmodule
