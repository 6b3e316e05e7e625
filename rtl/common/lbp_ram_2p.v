// ============================================================================
// lbp_ram_2p.v : one-read one-write RAM wrapper
// ============================================================================

module lbp_ram_2p #(
    parameter WIDTH       = 64,
    parameter DEPTH       = 128,
    parameter ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter SAME_BYPASS = 1,
    parameter READ_HOLD   = 1
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  localparam KIND_RF_128X64 = 0;
  localparam KIND_RF_64X64 = 1;
  localparam KIND_RF_32X46 = 2;

  // Placement halo on every side, 0.01 um steps
  localparam HALO = 200;

`ifdef LBP_SYNTH_MACROS
  // The layout flow refuses inferred memories above this size. An array of
  // exactly this size also goes to macros, which take less area than its
  // flip-flops.
  localparam INFER_MAX_BITS = 4096;
  localparam MAP_TO_MACROS = WIDTH * DEPTH >= INFER_MAX_BITS;
`else
  localparam MAP_TO_MACROS = 0;
`endif

  function integer tile_width(input integer kind);
    begin
      case (kind)
        KIND_RF_128X64: tile_width = 64;
        KIND_RF_64X64:  tile_width = 64;
        default:        tile_width = 46;
      endcase
    end
  endfunction

  function integer tile_depth(input integer kind);
    begin
      case (kind)
        KIND_RF_128X64: tile_depth = 128;
        KIND_RF_64X64:  tile_depth = 64;
        default:        tile_depth = 32;
      endcase
    end
  endfunction

  // Outline sizes are in 0.01 um steps and the result, halo included, is
  // in um^2
  function integer tile_footprint(input integer kind);
    integer size_x;
    integer size_y;
    begin
      case (kind)
        KIND_RF_128X64: begin
          size_x = 836;
          size_y = 3360;
        end
        KIND_RF_64X64: begin
          size_x = 836;
          size_y = 2800;
        end
        default: begin
          size_x = 608;
          size_y = 1680;
        end
      endcase
      tile_footprint = (size_x + 2 * HALO) * (size_y + 2 * HALO) / 10000;
    end
  endfunction

  function integer tile_cost(input integer kind, input integer width, input integer depth);
    integer columns;
    integer rows;
    begin
      columns   = (width + tile_width(kind) - 1) / tile_width(kind);
      rows      = (depth + tile_depth(kind) - 1) / tile_depth(kind);
      tile_cost = columns * rows * tile_footprint(kind);
    end
  endfunction

  // Pick the tile with the smallest placed area. Counting the halo makes
  // a few large macros win over many small ones of equal capacity.
  function integer best_tile_kind(input integer width, input integer depth);
    integer kind;
    begin
      best_tile_kind = KIND_RF_128X64;
      for (kind = KIND_RF_64X64; kind <= KIND_RF_32X46; kind = kind + 1) begin
        if (tile_cost(kind, width, depth) < tile_cost(best_tile_kind, width, depth)) begin
          best_tile_kind = kind;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Same-address bypass
  // --------------------------------------------------------------------------
  // The storage returns the old word when a read meets a write to the same
  // address, so the written word is kept here and replaces it. A user that
  // can never read and write one address in a cycle sets SAME_BYPASS to 0.
  wire [WIDTH-1:0] store_rd_data;

  generate
    if (SAME_BYPASS) begin : g_bypass
      reg              bypass_hit_q;
      reg  [WIDTH-1:0] bypass_data_q;
      wire             same_address;

      assign same_address = wr_en & (wr_addr == rd_addr);

      always @(posedge clk) begin
        if (rd_en) begin
          bypass_hit_q <= same_address;
        end
        if (rd_en && same_address) begin
          bypass_data_q <= wr_data;
        end
      end

      assign rd_data = bypass_hit_q ? bypass_data_q : store_rd_data;
    end else begin : g_direct
      assign rd_data = store_rd_data;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  genvar row;
  genvar col;

  generate
    if (MAP_TO_MACROS) begin : g_macro
      localparam TILE_KIND = best_tile_kind(WIDTH, DEPTH);
      localparam TILE_W = tile_width(TILE_KIND);
      localparam TILE_D = tile_depth(TILE_KIND);
      localparam TILE_AW = $clog2(TILE_D);
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam LINE_W = COLS * TILE_W;

      wire    [    TILE_AW-1:0] tile_rd_addr;
      wire    [    TILE_AW-1:0] tile_wr_addr;
      wire    [       ROWS-1:0] rd_row_hit;
      wire    [       ROWS-1:0] wr_row_hit;
      wire    [     LINE_W-1:0] line_wr_data;
      wire    [ROWS*LINE_W-1:0] tile_rd_data;
      reg     [       ROWS-1:0] rd_row_q;
      // Pad bits of the last tile column are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg     [     LINE_W-1:0] line_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */
      integer                   index;

      // Address split
      if (ADDR_W > TILE_AW) begin : g_split
        wire [ADDR_W-TILE_AW-1:0] rd_row;
        wire [ADDR_W-TILE_AW-1:0] wr_row;

        assign rd_row       = rd_addr[ADDR_W-1:TILE_AW];
        assign wr_row       = wr_addr[ADDR_W-1:TILE_AW];
        assign tile_rd_addr = rd_addr[TILE_AW-1:0];
        assign tile_wr_addr = wr_addr[TILE_AW-1:0];

        for (row = 0; row < ROWS; row = row + 1) begin : g_row
          localparam [ADDR_W-TILE_AW-1:0] ROW_INDEX = row;
          assign rd_row_hit[row] = rd_row == ROW_INDEX;
          assign wr_row_hit[row] = wr_row == ROW_INDEX;
        end
      end else if (ADDR_W == TILE_AW) begin : g_exact
        assign rd_row_hit   = 1'b1;
        assign wr_row_hit   = 1'b1;
        assign tile_rd_addr = rd_addr;
        assign tile_wr_addr = wr_addr;
      end else begin : g_extend
        assign rd_row_hit   = 1'b1;
        assign wr_row_hit   = 1'b1;
        assign tile_rd_addr = {{(TILE_AW - ADDR_W) {1'b0}}, rd_addr};
        assign tile_wr_addr = {{(TILE_AW - ADDR_W) {1'b0}}, wr_addr};
      end

      // Width padding
      if (LINE_W > WIDTH) begin : g_pad
        assign line_wr_data = {{(LINE_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_full
        assign line_wr_data = wr_data;
      end

      // Tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_tile_row
        wire tile_rd_en;
        wire tile_wr_en;

        assign tile_rd_en = rd_en & rd_row_hit[row];
        assign tile_wr_en = wr_en & wr_row_hit[row];

        for (col = 0; col < COLS; col = col + 1) begin : g_tile_col
          localparam RD_LSB = row * LINE_W + col * TILE_W;
          localparam WR_LSB = col * TILE_W;

          if (TILE_KIND == KIND_RF_128X64) begin : g_rf_128x64
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[RD_LSB+:TILE_W]),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (line_wr_data[WR_LSB+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end else if (TILE_KIND == KIND_RF_64X64) begin : g_rf_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[RD_LSB+:TILE_W]),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (line_wr_data[WR_LSB+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end else begin : g_rf_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[RD_LSB+:TILE_W]),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (line_wr_data[WR_LSB+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
        end
      end

      // Row select
      // The select is one-hot and masks every idle row, whose macro output
      // is undefined.
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row_hit;
        end
      end

      always @(*) begin
        line_rd_data = {LINE_W{1'b0}};
        for (index = 0; index < ROWS; index = index + 1) begin
          line_rd_data = line_rd_data |
              (tile_rd_data[index*LINE_W+:LINE_W] & {LINE_W{rd_row_q[index]}});
        end
      end

      // Output hold
      // A macro output is not trusted while its read port is idle, so the
      // last word read is kept here to hold rd_data until the next read. With
      // READ_HOLD at 0 the word is defined only in the cycle after a read.
      if (READ_HOLD) begin : g_hold
        reg             rd_fresh_q;
        reg [WIDTH-1:0] rd_hold_q;

        always @(posedge clk) begin
          rd_fresh_q <= rd_en;
          if (rd_fresh_q) begin
            rd_hold_q <= line_rd_data[WIDTH-1:0];
          end
        end

        assign store_rd_data = rd_fresh_q ? line_rd_data[WIDTH-1:0] : rd_hold_q;
      end else begin : g_fresh
        assign store_rd_data = line_rd_data[WIDTH-1:0];
      end
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] mem_rd_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          mem_rd_q <= mem[rd_addr];
        end
      end

      assign store_rd_data = mem_rd_q;
    end
  endgenerate

endmodule
