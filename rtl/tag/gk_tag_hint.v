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
    input  wire                    displace_valid,
    input  wire [`GK_SECTOR_W-1:2] displace_sector,
    input  wire [  `GK_PART_W-1:0] displace_part,
    output wire                    displace_ready,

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
  // Pending displacements
  // ==========================================================================
  // A displacement is held until a cycle with no clear and no eviction
  // update. Every held displacement writes temporal, so they leave in any
  // order. An eviction update of the same entry is newer and replaces it.
  // The source may send one more after displace_ready falls, because its
  // hint register is one cycle behind the grant, so ready leaves two free.
  localparam PENDING = 4;
  localparam [2:0] READY_LIMIT = PENDING - 1;
  localparam INDEX_W = `GK_HINT_SLICE_W;

  reg     [PENDING-1:0] pend_valid_reg;
  reg     [INDEX_W-1:0] pend_index_reg                                              [0:PENDING-1];
  reg     [PENDING-1:0] pend_free_pick;
  reg     [PENDING-1:0] pend_write_pick;
  reg     [        2:0] pend_count;
  integer               entry;

  wire    [INDEX_W-1:0] displace_index = hint_index(displace_sector, displace_part);
  wire    [INDEX_W-1:0] update_index = hint_index(update_sector, update_part);
  wire                  port_free = !clear_valid && !update_valid;
  wire                  displace_write = |pend_valid_reg && port_free;

  // Lowest free and lowest held entries
  always @(*) begin
    pend_free_pick  = {PENDING{1'b0}};
    pend_write_pick = {PENDING{1'b0}};
    pend_count      = 3'd0;
    for (entry = PENDING - 1; entry >= 0; entry = entry - 1) begin
      if (!pend_valid_reg[entry]) begin
        pend_free_pick = {PENDING{1'b0}};
        pend_free_pick[entry] = 1'b1;
      end
      if (pend_valid_reg[entry]) begin
        pend_write_pick = {PENDING{1'b0}};
        pend_write_pick[entry] = 1'b1;
      end
      pend_count = pend_count + {2'd0, pend_valid_reg[entry]};
    end
  end

  assign displace_ready = pend_count < READY_LIMIT;

  reg [INDEX_W-1:0] pend_write_index;

  always @(*) begin
    pend_write_index = {INDEX_W{1'b0}};
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      if (pend_write_pick[entry]) begin
        pend_write_index = pend_write_index | pend_index_reg[entry];
      end
    end
  end

  wire displace_push = displace_valid && !(update_valid && (update_index == displace_index));

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {PENDING{1'b0}};
    end else begin
      for (entry = 0; entry < PENDING; entry = entry + 1) begin
        if ((displace_write && pend_write_pick[entry]) ||
            (update_valid && (pend_index_reg[entry] == update_index))) begin
          pend_valid_reg[entry] <= 1'b0;
        end
        if (displace_push && pend_free_pick[entry]) begin
          pend_valid_reg[entry] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      if (displace_push && pend_free_pick[entry]) begin
        pend_index_reg[entry] <= displace_index;
      end
    end
  end

  // ==========================================================================
  // Table write
  // ==========================================================================
  wire write_enable = clear_valid || update_valid || displace_write;
  wire [INDEX_W-1:0] write_index = clear_valid ? clear_index :
      update_valid ? update_index : pend_write_index;
  wire write_value = !clear_valid && update_valid && update_nt;

  // ==========================================================================
  // Recent writes
  // ==========================================================================
  // The probe is answered from the table as it was five cycles before T5.
  // The newest write to the entry since then, or a displacement still
  // waiting, decides instead, so a piece sees the hint written by the piece
  // ahead of it. A held displacement is newer than every write in the
  // history, because an update of its entry would have replaced it.
  localparam HISTORY = 6;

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
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      if (pend_valid_reg[entry] && (pend_index_reg[entry] == recheck_index)) begin
        recheck_hit = 1'b1;
        recheck_nt  = 1'b0;
      end
    end
    if (displace_valid && (displace_index == recheck_index)) begin
      recheck_hit = 1'b1;
      recheck_nt  = 1'b0;
    end
    if (write_enable && (write_index == recheck_index)) begin
      recheck_hit = 1'b1;
      recheck_nt  = write_value;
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
