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

  localparam COUNT_W = 3;
  localparam [SLOT_W-1:0] NEWEST = {SLOT_W{1'b1}};

  integer               entry;
  integer               touch;
  integer               later;

  // ==========================================================================
  // Ranks
  // ==========================================================================
  // rank_reg holds a permutation of the entry numbers, 0 for the least
  // recently used entry. Reset gives the order of the entry numbers.
  reg     [ SLOT_W-1:0] rank_reg    [0:ENTRIES-1];
  reg     [ SLOT_W-1:0] rank_next   [0:ENTRIES-1];
  reg     [TOUCHES-1:0] touch_use;
  reg     [ SLOT_W-1:0] touch_rank  [0:TOUCHES-1];
  reg     [ SLOT_W-1:0] touch_final [0:TOUCHES-1];
  reg     [COUNT_W-1:0] later_count;
  reg     [COUNT_W-1:0] older_count;

  // A slot used twice in a cycle counts once, at its last use
  always @(*) begin
    for (touch = 0; touch < TOUCHES; touch = touch + 1) begin
      touch_use[touch] = touch_valid[touch];
      for (later = touch + 1; later < TOUCHES; later = later + 1) begin
        if (touch_valid[later] &&
            (touch_slot[later*SLOT_W+:SLOT_W] == touch_slot[touch*SLOT_W+:SLOT_W])) begin
          touch_use[touch] = 1'b0;
        end
      end
    end
  end

  // Old rank of each used entry, and the rank it takes: the last use is the
  // newest
  always @(*) begin
    for (touch = 0; touch < TOUCHES; touch = touch + 1) begin
      touch_rank[touch] = rank_reg[touch_slot[touch*SLOT_W+:SLOT_W]];
      later_count = {COUNT_W{1'b0}};
      for (later = touch + 1; later < TOUCHES; later = later + 1) begin
        later_count = later_count + {{(COUNT_W - 1) {1'b0}}, touch_use[later]};
      end
      touch_final[touch] = NEWEST - {{(SLOT_W - COUNT_W) {1'b0}}, later_count};
    end
  end

  // Every other entry moves down past the used entries that were older
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      older_count = {COUNT_W{1'b0}};
      for (touch = 0; touch < TOUCHES; touch = touch + 1) begin
        if (touch_use[touch] && (touch_rank[touch] < rank_reg[entry])) begin
          older_count = older_count + 1'b1;
        end
      end
      rank_next[entry] = rank_reg[entry] - {{(SLOT_W - COUNT_W) {1'b0}}, older_count};
      for (touch = 0; touch < TOUCHES; touch = touch + 1) begin
        if (touch_use[touch] && (touch_slot[touch*SLOT_W+:SLOT_W] == entry[SLOT_W-1:0])) begin
          rank_next[entry] = touch_final[touch];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (!rst_n) begin
        rank_reg[entry] <= entry[SLOT_W-1:0];
      end else begin
        rank_reg[entry] <= rank_next[entry];
      end
    end
  end

  // ==========================================================================
  // Oldest candidate
  // ==========================================================================
  // A tree of rank compares, one level per slot bit. Ranks are distinct, so
  // no two candidates tie.
  localparam TOP = SLOT_W - 1;

  genvar level;
  genvar node;

  generate
    for (level = 0; level <= TOP; level = level + 1) begin : g_level
      localparam NODES = ENTRIES >> level;

      wire [       NODES-1:0] valid;
      wire [NODES*SLOT_W-1:0] rank;
      wire [NODES*SLOT_W-1:0] slot;

      if (level == 0) begin : g_leaf
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          localparam [SLOT_W-1:0] SLOT = node;
          assign valid[node]               = candidates[node];
          assign rank[node*SLOT_W+:SLOT_W] = rank_reg[node];
          assign slot[node*SLOT_W+:SLOT_W] = SLOT;
        end
      end else begin : g_pick
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire              left_valid = g_level[level-1].valid[2*node];
          wire              right_valid = g_level[level-1].valid[2*node+1];
          wire [SLOT_W-1:0] left_rank = g_level[level-1].rank[2*node*SLOT_W+:SLOT_W];
          wire [SLOT_W-1:0] right_rank = g_level[level-1].rank[(2*node+1)*SLOT_W+:SLOT_W];
          wire              take_left = left_valid && (!right_valid || (left_rank < right_rank));
          assign valid[node] = left_valid || right_valid;
          assign rank[node*SLOT_W+:SLOT_W] = take_left ? left_rank : right_rank;
          assign slot[node*SLOT_W+:SLOT_W] = take_left ?
              g_level[level-1].slot[2*node*SLOT_W+:SLOT_W] :
              g_level[level-1].slot[(2*node+1)*SLOT_W+:SLOT_W];
        end
      end
    end
  endgenerate

  wire take_low = g_level[TOP].valid[0] && (!g_level[TOP].valid[1] ||
      (g_level[TOP].rank[0+:SLOT_W] < g_level[TOP].rank[SLOT_W+:SLOT_W]));

  assign oldest_valid = |g_level[TOP].valid;
  assign oldest_slot  = take_low ? g_level[TOP].slot[0+:SLOT_W] : g_level[TOP].slot[SLOT_W+:SLOT_W];

endmodule
