// ============================================================================
// gk_ram_1r1w.v : two-port RAM wrapper, one read and one write
// ============================================================================
module gk_ram_1r1w #(
    parameter WIDTH     = 32,
    parameter DEPTH     = 64,
    parameter ADDR_W    = 6,
    parameter FLOP_BITS = 4096
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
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
      // ASAP7 register-file tiles
      // ======================================================================
      gk_ram_1r1w_tiles #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk  (clk),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata)
      );

    end else begin : g_flop

      // ======================================================================
      // Register array
      // ======================================================================
      // A read of the address written in the same cycle returns the old word,
      // as the register-file macros do.
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          rdata_reg <= mem[raddr];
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
