// ============================================================================
// gk_nt_lru.v : true LRU order of the NT buffer entries
// ============================================================================
`include "gk_defs.vh"

module gk_nt_lru #(
    parameter ENTRIES = `GK_NT_ENTRIES,
    parameter SLOT_W  = `GK_NT_W,
    parameter USES    = `GK_BANKS,
    parameter QUEUE   = 8,
    parameter QUEUE_W = 3
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Uses, queued in port order
    // ------------------------------------------------------------------------
    input  wire [       USES-1:0] use_valid,
    input  wire [USES*SLOT_W-1:0] use_slot,
    output wire [    ENTRIES-1:0] use_pending,
    output reg                    use_full,

    // ------------------------------------------------------------------------
    // Oldest candidate, and the oldest one other than the excluded slot
    // ------------------------------------------------------------------------
    input  wire [ENTRIES-1:0] candidates,
    input  wire [ SLOT_W-1:0] exclude_slot,
    output wire               oldest_valid,
    output wire [ SLOT_W-1:0] oldest_slot,
    output wire               other_valid,
    output wire [ SLOT_W-1:0] other_slot
);

  localparam COUNT_W = QUEUE_W + 1;
  localparam [SLOT_W-1:0] NEWEST = {SLOT_W{1'b1}};
  localparam [COUNT_W-1:0] ROOM = QUEUE - USES;

  integer               entry;
  integer               use_index;

  // ==========================================================================
  // Use queue
  // ==========================================================================
  // Up to one use per port arrives in a cycle and two leave it, so the ranks
  // are read through two indexes. use_full is raised while the queue could
  // not take a use from every port in the next cycle, and the tags then
  // report every entry busy. A queued entry is pinned or reported busy until
  // its use is applied, so the late update never changes which candidate is
  // oldest.
  reg     [ SLOT_W-1:0] queue_reg   [0:QUEUE-1];
  reg     [QUEUE_W-1:0] head_reg;
  reg     [COUNT_W-1:0] count_reg;
  reg     [ENTRIES-1:0] pending_reg;
  reg     [COUNT_W-1:0] push_count;
  reg     [QUEUE_W-1:0] push_offset [ 0:USES-1];

  always @(*) begin
    push_count = {COUNT_W{1'b0}};
    for (use_index = 0; use_index < USES; use_index = use_index + 1) begin
      push_offset[use_index] = push_count[QUEUE_W-1:0];
      push_count = push_count + {{(COUNT_W - 1) {1'b0}}, use_valid[use_index]};
    end
  end

  wire [QUEUE_W-1:0] second_index = head_reg + 1'b1;
  wire apply_first = (count_reg != {COUNT_W{1'b0}});
  wire apply_second = (count_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire [SLOT_W-1:0] first_slot = queue_reg[head_reg];
  wire [SLOT_W-1:0] second_slot = queue_reg[second_index];
  wire [COUNT_W-1:0] pop_count = {
    {(COUNT_W - 2) {1'b0}}, apply_second, apply_first && !apply_second
  };
  wire [COUNT_W-1:0] count_next = count_reg + push_count - pop_count;
  wire [QUEUE_W-1:0] tail = head_reg + count_reg[QUEUE_W-1:0];

  always @(posedge clk) begin
    for (use_index = 0; use_index < USES; use_index = use_index + 1) begin
      if (use_valid[use_index]) begin
        queue_reg[tail+push_offset[use_index]] <= use_slot[use_index*SLOT_W+:SLOT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg    <= {QUEUE_W{1'b0}};
      count_reg   <= {COUNT_W{1'b0}};
      use_full    <= 1'b0;
      pending_reg <= {ENTRIES{1'b0}};
    end else begin
      head_reg  <= head_reg + pop_count[QUEUE_W-1:0];
      count_reg <= count_next;
      use_full  <= count_next > ROOM;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if ((apply_first && (first_slot == entry[SLOT_W-1:0])) ||
            (apply_second && (second_slot == entry[SLOT_W-1:0]))) begin
          pending_reg[entry] <= 1'b0;
        end
        for (use_index = 0; use_index < USES; use_index = use_index + 1) begin
          if (use_valid[use_index] &&
              (use_slot[use_index*SLOT_W+:SLOT_W] == entry[SLOT_W-1:0])) begin
            pending_reg[entry] <= 1'b1;
          end
        end
      end
    end
  end

  assign use_pending = pending_reg;

  // ==========================================================================
  // Ranks
  // ==========================================================================
  // rank_reg holds a permutation of the entry numbers, 0 for the least
  // recently used entry. Reset gives the order of the entry numbers.
  reg [SLOT_W-1:0] rank_reg[0:ENTRIES-1];
  reg [SLOT_W-1:0] rank_next[0:ENTRIES-1];
  reg [1:0] older_count;

  wire [SLOT_W-1:0] first_rank = rank_reg[first_slot];
  wire [SLOT_W-1:0] second_rank = rank_reg[second_slot];
  wire use_first = apply_first && !(apply_second && (first_slot == second_slot));

  // The second use is the newer. Every other entry moves down past the used
  // entries that were older.
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      older_count = {1'b0, use_first && (first_rank < rank_reg[entry])} +
          {1'b0, apply_second && (second_rank < rank_reg[entry])};
      rank_next[entry] = rank_reg[entry] - {{(SLOT_W - 2) {1'b0}}, older_count};
      if (use_first && (first_slot == entry[SLOT_W-1:0])) begin
        rank_next[entry] = apply_second ? NEWEST - 1'b1 : NEWEST;
      end
      if (apply_second && (second_slot == entry[SLOT_W-1:0])) begin
        rank_next[entry] = NEWEST;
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
  // Oldest candidates
  // ==========================================================================
  // Two trees of rank compares, one level per slot bit: lane 0 over every
  // candidate and lane 1 without the excluded slot. Ranks are distinct, so no
  // two candidates tie.
  localparam TOP = SLOT_W - 1;
  localparam LANES = 2;

  wire [ENTRIES-1:0] exclude_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << exclude_slot;

  genvar lane;
  genvar level;
  genvar node;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (level = 0; level <= TOP; level = level + 1) begin : g_level
        localparam NODES = ENTRIES >> level;

        wire [       NODES-1:0] valid;
        wire [NODES*SLOT_W-1:0] rank;
        wire [NODES*SLOT_W-1:0] slot;

        if (level == 0) begin : g_leaf
          for (node = 0; node < NODES; node = node + 1) begin : g_node
            localparam [SLOT_W-1:0] SLOT = node;
            if (lane == 0) begin : g_all
              assign valid[node] = candidates[node];
            end else begin : g_other
              assign valid[node] = candidates[node] && !exclude_onehot[node];
            end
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

      wire take_low = g_level[TOP].valid[0] && (!g_level[TOP].valid[1] ||
          (g_level[TOP].rank[0+:SLOT_W] < g_level[TOP].rank[SLOT_W+:SLOT_W]));
      wire pick_valid = |g_level[TOP].valid;
      wire [SLOT_W-1:0] pick_slot = take_low ? g_level[TOP].slot[0+:SLOT_W] :
          g_level[TOP].slot[SLOT_W+:SLOT_W];
    end
  endgenerate

  assign oldest_valid = g_lane[0].pick_valid;
  assign oldest_slot  = g_lane[0].pick_slot;
  assign other_valid  = g_lane[1].pick_valid;
  assign other_slot   = g_lane[1].pick_slot;

endmodule
