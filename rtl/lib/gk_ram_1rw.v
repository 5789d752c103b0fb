// ============================================================================
// gk_ram_1rw.v : one-port RAM wrapper
// ============================================================================
module gk_ram_1rw #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 64,
    parameter ADDR_W     = 6,
    parameter HOLD       = 1,
    parameter FLOP_BITS  = 4096,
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
  // Implementation choice
  // ==========================================================================
`ifdef SYNTHESIS
  localparam MACROS = 1;
`elsif GK_RAM_MACROS
  localparam MACROS = 1;
`else
  localparam MACROS = 0;
`endif
  localparam USE_MACRO = MACROS && (WIDTH * DEPTH > FLOP_BITS);

  generate
    if (USE_MACRO) begin : g_macro

      // ======================================================================
      // ASAP7 macro tiles
      // ======================================================================
      gk_ram_1rw_tiles #(
          .WIDTH     (WIDTH),
          .DEPTH     (DEPTH),
          .ADDR_W    (ADDR_W),
          .HOLD      (HOLD),
          .FULL_DEPTH(FULL_DEPTH)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );

    end else begin : g_flop

      // ======================================================================
      // Register array
      // ======================================================================
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;

`ifndef SYNTHESIS
      // Random start state, or zeros with +gk_ram_zero
      integer word_index;
      integer bit_index;
      reg zero_fill;
      reg [31:0] random_word;
      reg [WIDTH-1:0] fill_word;
      initial begin
        zero_fill   = $test$plusargs("gk_ram_zero");
        random_word = 32'd0;
        for (word_index = 0; word_index <= DEPTH; word_index = word_index + 1) begin
          for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
            if (bit_index % 32 == 0 && !zero_fill) begin
              random_word = $urandom;
            end
            fill_word[bit_index] = random_word[bit_index%32];
          end
          if (word_index < DEPTH) begin
            mem[word_index] = fill_word;
          end else begin
            rdata_reg = fill_word;
          end
        end
      end
`endif

    end
  endgenerate

endmodule
