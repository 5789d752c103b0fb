// ============================================================================
// gk_ram_1rw_tiles.v : one-port RAM built from ASAP7 SRAM macros
// ============================================================================
module gk_ram_1rw_tiles #(
    parameter WIDTH      = 1184,
    parameter DEPTH      = 2048,
    parameter ADDR_W     = 11,
    parameter HOLD       = 1,
    parameter FULL_DEPTH = 0
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // ==========================================================================
  // Macro table
  // ==========================================================================
  // The macro with the lowest total cost is used, cost being the tile count
  // times the footprint with a 2 um halo on every side (um^2, rounded).
  // FULL_DEPTH keeps to macros at least DEPTH deep, so the tiles form one
  // row and the read data needs no row mux.
  //
  //   kind  macro              depth  width  cost
  //   0     fakeram7_2048x39    2048     39  4151
  //   1     fakeram7_256x256     256    256  3278
  //   2     fakeram7_64x256       64    256  1892
  //   3     fakeram7_256x34      256     34   595
  //   4     fakeram7_256x32      256     32   569
  //   5     fakeram7_128x64      128     64   530
  //   6     fakeram7_64x28        64     28   186
  //   7     fakeram7_64x25        64     25   171
  //   8     fakeram7_64x21        64     21   145
  localparam KINDS = 9;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0:       macro_depth = 2048;
        1:       macro_depth = 256;
        2:       macro_depth = 64;
        3:       macro_depth = 256;
        4:       macro_depth = 256;
        5:       macro_depth = 128;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0:       macro_width = 39;
        1:       macro_width = 256;
        2:       macro_width = 256;
        3:       macro_width = 34;
        4:       macro_width = 32;
        5:       macro_width = 64;
        6:       macro_width = 28;
        7:       macro_width = 25;
        default: macro_width = 21;
      endcase
    end
  endfunction

  function integer macro_cost;
    input integer kind;
    begin
      case (kind)
        0:       macro_cost = 4151;
        1:       macro_cost = 3278;
        2:       macro_cost = 1892;
        3:       macro_cost = 595;
        4:       macro_cost = 569;
        5:       macro_cost = 530;
        6:       macro_cost = 186;
        7:       macro_cost = 171;
        default: macro_cost = 145;
      endcase
    end
  endfunction

  function integer tile_cost;
    input integer kind;
    begin
      tile_cost = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * macro_cost(kind);
      if (FULL_DEPTH && (macro_depth(kind) < DEPTH)) begin
        tile_cost = 32'h7fffffff;
      end
    end
  endfunction

  function integer best_kind;
    input integer unused;
    integer kind;
    begin
      best_kind = unused * 0;
      for (kind = 1; kind < KINDS; kind = kind + 1) begin
        if (tile_cost(kind) < tile_cost(best_kind)) begin
          best_kind = kind;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Tiling
  // ==========================================================================
  localparam KIND = best_kind(0);
  localparam MACRO_DEPTH = macro_depth(KIND);
  localparam MACRO_WIDTH = macro_width(KIND);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;

  wire [  MACRO_AW-1:0] macro_addr;
  wire [     ROW_W-1:0] row_sel;
  wire [     PAD_W-1:0] wdata_pad;
  wire [ROWS*PAD_W-1:0] tile_rdata;

  generate
    if (ADDR_W > MACRO_AW) begin : g_addr_split
      assign macro_addr = addr[MACRO_AW-1:0];
      assign row_sel    = addr[ADDR_W-1:MACRO_AW];
    end else if (ADDR_W == MACRO_AW) begin : g_addr_exact
      assign macro_addr = addr;
      assign row_sel    = {ROW_W{1'b0}};
    end else begin : g_addr_short
      assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      assign row_sel    = {ROW_W{1'b0}};
    end

    if (PAD_W > WIDTH) begin : g_wdata_pad
      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_wdata_exact
      assign wdata_pad = wdata;
    end
  endgenerate

  // ==========================================================================
  // Macro array
  // ==========================================================================
  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_ce = en && (row_sel == row);
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        wire [MACRO_WIDTH-1:0] tile_wd = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] tile_rd;
        assign tile_rdata[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;
        case (KIND)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
          6: begin : g_64x28
            fakeram7_64x28 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
          default:
          begin : g_64x21
            fakeram7_64x21 u_macro (
                .rd_out (tile_rd),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wd),
                .clk    (clk),
                .ce_in  (row_ce)
            );
          end
        endcase
      end
    end
  endgenerate

  // ==========================================================================
  // Read data hold
  // ==========================================================================
  // A macro output is undefined after a write or an idle cycle, so the word
  // read is kept in hold_reg and rdata switches to it one cycle after a read.
  // read_reg and read_row_reg have no reset because the array has none. They
  // are known after the first cycle with en known. With HOLD at 0 rdata is
  // valid only in the cycle after the read, and the hold register is left out.
  reg  [ROW_W-1:0] read_row_reg;

  wire [WIDTH-1:0] read_word = tile_rdata[read_row_reg*PAD_W+:WIDTH];

  always @(posedge clk) begin
    if (en && !we) begin
      read_row_reg <= row_sel;
    end
  end

  generate
    if (HOLD) begin : g_hold
      reg             read_reg;
      reg [WIDTH-1:0] hold_reg;

      always @(posedge clk) begin
        read_reg <= en && !we;
        if (read_reg) begin
          hold_reg <= read_word;
        end
      end

      assign rdata = read_reg ? read_word : hold_reg;

    end else begin : g_direct
      assign rdata = read_word;
    end
  endgenerate

endmodule
