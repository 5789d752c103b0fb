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
    // Oldest candidate other than the excluded entry, and the ranks that two
    // followed entries take at the next edge
    // ------------------------------------------------------------------------
    input  wire [ ENTRIES-1:0] candidates,
    input  wire [ ENTRIES-1:0] exclude,
    output wire                oldest_valid,
    output wire [  SLOT_W-1:0] oldest_slot,
    output wire [  SLOT_W-1:0] oldest_rank,
    input  wire [2*SLOT_W-1:0] follow_rank,
    output wire [2*SLOT_W-1:0] follow_next
);

  localparam COUNT_W = QUEUE_W + 1;
  localparam [SLOT_W-1:0] NEWEST = {SLOT_W{1'b1}};
  localparam [COUNT_W-1:0] ROOM = QUEUE - USES;

  integer               entry;
  integer               use_index;

  // ==========================================================================
  // Use queue
  // ==========================================================================
  // Up to one use per port arrives in a cycle and one leaves it, so the
  // ranks are read through one index. The NT store serves one access at a
  // time, so uses arrive far slower than that on average. use_full is raised
  // while the queue could not take a use from every port in the next cycle,
  // and the tags then report every entry busy. A queued entry is pinned and
  // reported busy until its use is applied, so the late update never changes
  // which candidate is oldest.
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

  wire               apply = (count_reg != {COUNT_W{1'b0}});
  wire [ SLOT_W-1:0] apply_slot = queue_reg[head_reg];
  wire [COUNT_W-1:0] count_next = count_reg + push_count - {{(COUNT_W - 1) {1'b0}}, apply};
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
      head_reg  <= head_reg + {{(QUEUE_W - 1) {1'b0}}, apply};
      count_reg <= count_next;
      use_full  <= count_next > ROOM;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (apply && (apply_slot == entry[SLOT_W-1:0])) begin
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
  // recently used entry. Reset gives the order of the entry numbers. The
  // used entry takes the newest rank and every entry above it moves down.
  reg [SLOT_W-1:0] rank_reg[0:ENTRIES-1];
  reg [SLOT_W-1:0] rank_next[0:ENTRIES-1];

  wire [SLOT_W-1:0] apply_rank = rank_reg[apply_slot];

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      rank_next[entry] = rank_reg[entry] - {{(SLOT_W - 1) {1'b0}},
                                            apply && (apply_rank < rank_reg[entry])};
      if (apply && (apply_slot == entry[SLOT_W-1:0])) begin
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

  // An entry that is not used keeps its order among the others
  genvar follow;
  generate
    for (follow = 0; follow < 2; follow = follow + 1) begin : g_follow
      wire [SLOT_W-1:0] rank = follow_rank[follow*SLOT_W+:SLOT_W];
      assign follow_next[follow*SLOT_W+:SLOT_W] = rank - {{(SLOT_W - 1) {1'b0}},
                                                          apply && (apply_rank < rank)};
    end
  endgenerate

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
          assign valid[node]               = candidates[node] && !exclude[node];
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
  assign oldest_rank  = take_low ? g_level[TOP].rank[0+:SLOT_W] : g_level[TOP].rank[SLOT_W+:SLOT_W];

endmodule
