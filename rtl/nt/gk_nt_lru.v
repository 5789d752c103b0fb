// ============================================================================
// gk_nt_lru.v : true LRU order of the NT buffer entries
// ============================================================================
`include "gk_defs.vh"

module gk_nt_lru #(
    parameter ENTRIES = `GK_NT_ENTRIES,
    parameter SLOT_W  = `GK_NT_W,
    parameter TOUCHES = `GK_BANKS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Uses, applied in port order
    // ------------------------------------------------------------------------
    input wire [       TOUCHES-1:0] touch_valid,
    input wire [TOUCHES*SLOT_W-1:0] touch_slot,

    // ------------------------------------------------------------------------
    // Oldest entry among the candidates
    // ------------------------------------------------------------------------
    input  wire [ENTRIES-1:0] candidates,
    output wire               oldest_valid,
    output wire [ SLOT_W-1:0] oldest_slot
);

  // ==========================================================================
  // Age matrix
  // ==========================================================================
  // older_reg[i][j] is set when entry i was used before entry j. Reset gives
  // the order of the entry numbers, so the matrix is a total order from the
  // first cycle.
  reg     [ENTRIES-1:0] older_reg [0:ENTRIES-1];
  reg     [ENTRIES-1:0] older_next[0:ENTRIES-1];

  integer               row;
  integer               touch;

  always @(*) begin
    for (row = 0; row < ENTRIES; row = row + 1) begin
      older_next[row] = older_reg[row];
    end
    for (touch = 0; touch < TOUCHES; touch = touch + 1) begin
      if (touch_valid[touch]) begin
        for (row = 0; row < ENTRIES; row = row + 1) begin
          if (row[SLOT_W-1:0] == touch_slot[touch*SLOT_W+:SLOT_W]) begin
            older_next[row] = {ENTRIES{1'b0}};
          end else begin
            older_next[row][touch_slot[touch*SLOT_W+:SLOT_W]] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (row = 0; row < ENTRIES; row = row + 1) begin
      if (!rst_n) begin
        older_reg[row] <= {ENTRIES{1'b1}} << (row + 1);
      end else begin
        older_reg[row] <= older_next[row];
      end
    end
  end

  // ==========================================================================
  // Oldest candidate
  // ==========================================================================
  reg [ENTRIES-1:0] oldest;

  always @(*) begin
    for (row = 0; row < ENTRIES; row = row + 1) begin
      oldest[row] = candidates[row] &&
          ((older_reg[row] | ~candidates | ({{(ENTRIES - 1) {1'b0}}, 1'b1} << row)) ==
           {ENTRIES{1'b1}});
    end
  end

  gk_prio_enc #(
      .N    (ENTRIES),
      .IDX_W(SLOT_W)
  ) u_oldest (
      .in   (oldest),
      .valid(oldest_valid),
      .idx  (oldest_slot)
  );

endmodule
