// ============================================================================
// gk_fill_fixup.v : tag fix-up of subsectors filled with lost data
// ============================================================================
`include "gk_defs.vh"

module gk_fill_fixup #(
    parameter WAY_W = `GK_WAY_W,
    parameter BUFS  = `GK_FILL_BUFS,
    parameter BUF_W = `GK_FILL_BUF_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Buffers waiting for a fix-up
    // ------------------------------------------------------------------------
    input  wire [        BUFS-1:0] fix_pend,
    input  wire                    alloc_valid,
    input  wire [       BUF_W-1:0] alloc_buf,
    input  wire [`GK_SSADDR_W-1:0] alloc_ssaddr,
    input  wire [       WAY_W-1:0] alloc_way,
    output wire                    fix_clear,
    output wire [       BUF_W-1:0] fix_clear_buf,

    // ------------------------------------------------------------------------
    // Request to the tag banks
    // ------------------------------------------------------------------------
    output wire                    fix_valid,
    input  wire                    fix_ready,
    output wire [`GK_SSADDR_W-1:0] fix_ssaddr,
    output wire [       WAY_W-1:0] fix_way,
    input  wire                    fix_done,

    output wire idle
);

  localparam SSADDR_W = `GK_SSADDR_W;

  // ==========================================================================
  // One fix-up at a time
  // ==========================================================================
  // Far data errors are rare, so fix-ups are sent one after the other. The
  // buffer keeps its subsector busy until the bank has decided the row
  // update, so no later lookup of the sector can read the subsector valid.
  reg              request_reg;
  reg              wait_reg;
  reg  [BUF_W-1:0] buf_reg;

  wire             pick_valid;
  wire [BUF_W-1:0] pick;

  gk_prio_enc #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_pick (
      .in   (fix_pend),
      .valid(pick_valid),
      .idx  (pick)
  );

  wire start = pick_valid && !request_reg && !wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= 1'b0;
      wait_reg    <= 1'b0;
      buf_reg     <= {BUF_W{1'b0}};
    end else begin
      if (start) begin
        request_reg <= 1'b1;
        buf_reg     <= pick;
      end else if (request_reg && fix_ready) begin
        request_reg <= 1'b0;
        wait_reg    <= 1'b1;
      end else if (wait_reg && fix_done) begin
        wait_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Fix-up address
  // ==========================================================================
  // Written when the buffer is allocated and read when its fix-up starts.
  // The output holds until the next start, which comes after fix_done.
  gk_ram_1r1w #(
      .WIDTH    (SSADDR_W + WAY_W),
      .DEPTH    (BUFS),
      .ADDR_W   (BUF_W),
      .FLOP_BITS(1024)
  ) u_fields (
      .clk  (clk),
      .re   (start),
      .raddr(pick),
      .rdata({fix_ssaddr, fix_way}),
      .we   (alloc_valid),
      .waddr(alloc_buf),
      .wdata({alloc_ssaddr, alloc_way})
  );

  assign fix_valid     = request_reg;
  assign fix_clear     = wait_reg && fix_done;
  assign fix_clear_buf = buf_reg;
  assign idle          = !request_reg && !wait_reg;

endmodule
