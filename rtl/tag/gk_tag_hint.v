// ============================================================================
// gk_tag_hint.v : temporality hint table slice of one bank
// ============================================================================
`include "gk_defs.vh"

module gk_tag_hint (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Initialization walk
    // ------------------------------------------------------------------------
    input wire                        clear_valid,
    input wire [`GK_HINT_SLICE_W-1:0] clear_index,

    // ------------------------------------------------------------------------
    // Update at main-array eviction
    // ------------------------------------------------------------------------
    input wire                    update_valid,
    input wire [`GK_SECTOR_W-1:2] update_sector,
    input wire [  `GK_PART_W-1:0] update_part,
    input wire                    update_nt,

    // ------------------------------------------------------------------------
    // Return to temporal when an NT buffer entry is displaced
    // ------------------------------------------------------------------------
    input wire                    displace_valid,
    input wire [`GK_SECTOR_W-1:2] displace_sector,
    input wire [  `GK_PART_W-1:0] displace_part,

    // ------------------------------------------------------------------------
    // Probe, answered the next cycle
    // ------------------------------------------------------------------------
    input  wire                    probe_valid,
    input  wire [`GK_SECTOR_W-1:2] probe_sector,
    input  wire [  `GK_PART_W-1:0] probe_part,
    output wire                    probe_nt
);

  // ==========================================================================
  // Index hash
  // ==========================================================================
  // Sector address bit i is PA[i+12]: PA[23:14] ^ PA[33:24] ^ PA[43:34] ^
  // {PA[47:44], partition, 2'b00}. PA[13:12] selects the slice, so the
  // sector ports start at bit 2.
  function [`GK_HINT_SLICE_W-1:0] hint_index;
    input [`GK_SECTOR_W-1:2] sector;
    input [`GK_PART_W-1:0] part;
    begin
      hint_index = sector[11:2] ^ sector[21:12] ^ sector[31:22] ^ {sector[35:32], part, 2'b00};
    end
  endfunction

  // ==========================================================================
  // Table
  // ==========================================================================
  // A displacement write waits in a register for a cycle with no eviction
  // update. A second one arriving meanwhile replaces it, which only loses a
  // placement hint.
  reg                         displace_pend_reg;
  reg  [`GK_HINT_SLICE_W-1:0] displace_index_reg;

  wire                        displace_write = displace_pend_reg && !clear_valid && !update_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      displace_pend_reg <= 1'b0;
    end else if (displace_valid) begin
      displace_pend_reg <= 1'b1;
    end else if (displace_write) begin
      displace_pend_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (displace_valid) begin
      displace_index_reg <= hint_index(displace_sector, displace_part);
    end
  end

  wire write_enable = clear_valid || update_valid || displace_write;
  wire [`GK_HINT_SLICE_W-1:0] write_index = clear_valid ? clear_index : update_valid ? hint_index(
      update_sector, update_part
  ) : displace_index_reg;
  wire write_value = !clear_valid && update_valid && update_nt;

  gk_ram_1r1w #(
      .WIDTH (1),
      .DEPTH (1 << `GK_HINT_SLICE_W),
      .ADDR_W(`GK_HINT_SLICE_W)
  ) u_table (
      .clk  (clk),
      .re   (probe_valid),
      .raddr(hint_index(probe_sector, probe_part)),
      .rdata(probe_nt),
      .we   (write_enable),
      .waddr(write_index),
      .wdata(write_value)
  );

endmodule
