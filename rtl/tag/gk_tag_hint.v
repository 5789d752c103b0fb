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
    output wire                    probe_nt,

    // ------------------------------------------------------------------------
    // Recheck at T5 against the writes the probe did not see
    // ------------------------------------------------------------------------
    input  wire [`GK_SECTOR_W-1:2] recheck_sector,
    input  wire [  `GK_PART_W-1:0] recheck_part,
    output reg                     recheck_hit,
    output reg                     recheck_nt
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

  wire [`GK_HINT_SLICE_W-1:0] displace_index = hint_index(displace_sector, displace_part);

  always @(posedge clk) begin
    if (displace_valid) begin
      displace_index_reg <= displace_index;
    end
  end

  wire write_enable = clear_valid || update_valid || displace_write;
  wire [`GK_HINT_SLICE_W-1:0] write_index = clear_valid ? clear_index : update_valid ? hint_index(
      update_sector, update_part
  ) : displace_index_reg;
  wire write_value = !clear_valid && update_valid && update_nt;

  // ==========================================================================
  // Recent writes
  // ==========================================================================
  // The probe is answered from the table as it was five cycles before T5.
  // The newest write to the entry since then, or a displacement still
  // waiting, decides instead, so a piece sees the hint written by the piece
  // ahead of it.
  localparam HISTORY = 6;
  localparam INDEX_W = `GK_HINT_SLICE_W;

  reg     [HISTORY-1:0] history_valid_reg;
  reg     [HISTORY-1:0] history_value_reg;
  reg     [INDEX_W-1:0] history_index_reg [0:HISTORY-1];
  integer               age;

  always @(posedge clk) begin
    if (!rst_n) begin
      history_valid_reg <= {HISTORY{1'b0}};
    end else begin
      history_valid_reg <= {history_valid_reg[HISTORY-2:0], write_enable};
    end
  end

  always @(posedge clk) begin
    history_value_reg    <= {history_value_reg[HISTORY-2:0], write_value};
    history_index_reg[0] <= write_index;
    for (age = 1; age < HISTORY; age = age + 1) begin
      history_index_reg[age] <= history_index_reg[age-1];
    end
  end

  wire [INDEX_W-1:0] recheck_index = hint_index(recheck_sector, recheck_part);

  always @(*) begin
    recheck_hit = 1'b0;
    recheck_nt  = 1'b0;
    for (age = HISTORY - 1; age >= 0; age = age - 1) begin
      if (history_valid_reg[age] && (history_index_reg[age] == recheck_index)) begin
        recheck_hit = 1'b1;
        recheck_nt  = history_value_reg[age];
      end
    end
    if (displace_pend_reg && (displace_index_reg == recheck_index)) begin
      recheck_hit = 1'b1;
      recheck_nt  = 1'b0;
    end
    if (write_enable && (write_index == recheck_index)) begin
      recheck_hit = 1'b1;
      recheck_nt  = write_value;
    end
    if (displace_valid && (hint_index(displace_sector, displace_part) == recheck_index)) begin
      recheck_hit = 1'b1;
      recheck_nt  = 1'b0;
    end
  end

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
