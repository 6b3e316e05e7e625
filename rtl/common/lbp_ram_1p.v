// ============================================================================
// lbp_ram_1p.v : single-port RAM wrapper
// ============================================================================

module lbp_ram_1p #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  // fakeram7_64x256 is not offered because ten fakeram7_64x28 tiles always
  // take less placed area.
  localparam KIND_128X64 = 0;
  localparam KIND_2048X39 = 1;
  localparam KIND_256X256 = 2;
  localparam KIND_256X32 = 3;
  localparam KIND_256X34 = 4;
  localparam KIND_64X21 = 5;
  localparam KIND_64X25 = 6;
  localparam KIND_64X28 = 7;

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
        KIND_128X64:  tile_width = 64;
        KIND_2048X39: tile_width = 39;
        KIND_256X256: tile_width = 256;
        KIND_256X32:  tile_width = 32;
        KIND_256X34:  tile_width = 34;
        KIND_64X21:   tile_width = 21;
        KIND_64X25:   tile_width = 25;
        default:      tile_width = 28;
      endcase
    end
  endfunction

  function integer tile_depth(input integer kind);
    begin
      case (kind)
        KIND_128X64:  tile_depth = 128;
        KIND_2048X39: tile_depth = 2048;
        KIND_256X256: tile_depth = 256;
        KIND_256X32:  tile_depth = 256;
        KIND_256X34:  tile_depth = 256;
        default:      tile_depth = 64;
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
        KIND_128X64: begin
          size_x = 1672;
          size_y = 2160;
        end
        KIND_2048X39: begin
          size_x = 2033;
          size_y = 16660;
        end
        KIND_256X256: begin
          size_x = 3325;
          size_y = 8400;
        end
        KIND_256X32: begin
          size_x = 836;
          size_y = 4200;
        end
        KIND_256X34: begin
          size_x = 893;
          size_y = 4200;
        end
        KIND_64X21: begin
          size_x = 551;
          size_y = 1120;
        end
        KIND_64X25: begin
          size_x = 1311;
          size_y = 600;
        end
        default: begin
          size_x = 1463;
          size_y = 600;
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
      best_tile_kind = KIND_128X64;
      for (kind = KIND_2048X39; kind <= KIND_64X28; kind = kind + 1) begin
        if (tile_cost(kind, width, depth) < tile_cost(best_tile_kind, width, depth)) begin
          best_tile_kind = kind;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  wire read;

  assign read = en & ~we;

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

      wire    [    TILE_AW-1:0] tile_addr;
      wire    [       ROWS-1:0] row_hit;
      wire    [     LINE_W-1:0] line_wdata;
      wire    [ROWS*LINE_W-1:0] tile_rdata;
      reg     [       ROWS-1:0] rd_row_q;
      reg                       rd_fresh_q;
      reg     [      WIDTH-1:0] rd_hold_q;
      // Pad bits of the last tile column are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg     [     LINE_W-1:0] line_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      integer                   index;

      // Address split
      if (ADDR_W > TILE_AW) begin : g_split
        wire [ADDR_W-TILE_AW-1:0] addr_row;

        assign addr_row  = addr[ADDR_W-1:TILE_AW];
        assign tile_addr = addr[TILE_AW-1:0];

        for (row = 0; row < ROWS; row = row + 1) begin : g_row
          localparam [ADDR_W-TILE_AW-1:0] ROW_INDEX = row;
          assign row_hit[row] = addr_row == ROW_INDEX;
        end
      end else if (ADDR_W == TILE_AW) begin : g_exact
        assign row_hit   = 1'b1;
        assign tile_addr = addr;
      end else begin : g_extend
        assign row_hit   = 1'b1;
        assign tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, addr};
      end

      // Width padding
      if (LINE_W > WIDTH) begin : g_pad
        assign line_wdata = {{(LINE_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign line_wdata = wdata;
      end

      // Tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_tile_row
        wire tile_ce;

        assign tile_ce = en & row_hit[row];

        for (col = 0; col < COLS; col = col + 1) begin : g_tile_col
          localparam RD_LSB = row * LINE_W + col * TILE_W;
          localparam WR_LSB = col * TILE_W;

          if (TILE_KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_tile (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (line_wdata[WR_LSB+:TILE_W]),
                .rd_out (tile_rdata[RD_LSB+:TILE_W])
            );
          end else if (TILE_KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (line_wdata[WR_LSB+:TILE_W]),
                .rd_out (tile_rdata[RD_LSB+:TILE_W])
            );
          end else if (TILE_KIND == KIND_256X256) begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (line_wdata[WR_LSB+:TILE_W]),
                .rd_out (tile_rdata[RD_LSB+:TILE_W])
            );
          end else if (TILE_KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_tile (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (line_wdata[WR_LSB+:TILE_W]),
                .rd_out (tile_rdata[RD_LSB+:TILE_W])
            );
          end else if (TILE_KIND == KIND_256X34) begin : g_256x34
            fakeram7_256x34 u_tile (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (line_wdata[WR_LSB+:TILE_W]),
                .rd_out (tile_rdata[RD_LSB+:TILE_W])
            );
          end else if (TILE_KIND == KIND_64X21) begin : g_64x21
            fakeram7_64x21 u_tile (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (line_wdata[WR_LSB+:TILE_W]),
                .rd_out (tile_rdata[RD_LSB+:TILE_W])
            );
          end else if (TILE_KIND == KIND_64X25) begin : g_64x25
            fakeram7_64x25 u_tile (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (line_wdata[WR_LSB+:TILE_W]),
                .rd_out (tile_rdata[RD_LSB+:TILE_W])
            );
          end else begin : g_64x28
            fakeram7_64x28 u_tile (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (line_wdata[WR_LSB+:TILE_W]),
                .rd_out (tile_rdata[RD_LSB+:TILE_W])
            );
          end
        end
      end

      // Row select
      // The select is one-hot and masks every idle row, whose macro output
      // is undefined.
      always @(posedge clk) begin
        if (read) begin
          rd_row_q <= row_hit;
        end
      end

      always @(*) begin
        line_rdata = {LINE_W{1'b0}};
        for (index = 0; index < ROWS; index = index + 1) begin
          line_rdata = line_rdata | (tile_rdata[index*LINE_W+:LINE_W] & {LINE_W{rd_row_q[index]}});
        end
      end

      // Output hold
      // A macro output is not trusted in a write or idle cycle, so the last
      // word read is kept here to hold rdata until the next read.
      always @(posedge clk) begin
        rd_fresh_q <= read;
        if (rd_fresh_q) begin
          rd_hold_q <= line_rdata[WIDTH-1:0];
        end
      end

      assign rdata = rd_fresh_q ? line_rdata[WIDTH-1:0] : rd_hold_q;
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] mem_rd_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (read) begin
          mem_rd_q <= mem[addr];
        end
      end

      assign rdata = mem_rd_q;
    end
  endgenerate

endmodule
