// ============================================================================
// gk_popcount.v : count of set bits, log-depth adder tree
// ============================================================================
module gk_popcount #(
    parameter N     = 8,
    parameter CNT_W = 4
) (
    input  wire [    N-1:0] in,
    output wire [CNT_W-1:0] count
);

  // ==========================================================================
  // Tree geometry
  // ==========================================================================
  localparam LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam LEAVES = 1 << LEVELS;
  localparam NODES = 2 * LEAVES - 1;
  localparam ROOT = NODES - 1;

  // Level l starts at node 2*LEAVES - (2*LEAVES >> l)
  wire [NODES*CNT_W-1:0] node_count;

  genvar level;
  genvar node;
  generate
    // leaves
    for (node = 0; node < LEAVES; node = node + 1) begin : g_leaf
      if (node < N) begin : g_used
        assign node_count[node*CNT_W+:CNT_W] = {{(CNT_W - 1) {1'b0}}, in[node]};
      end else begin : g_pad
        assign node_count[node*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end
    end

    // pair sums
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam BASE = 2 * LEAVES - ((2 * LEAVES) >> level);
      localparam CHILD_BASE = 2 * LEAVES - ((2 * LEAVES) >> (level - 1));
      for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
        localparam LOW = CHILD_BASE + 2 * node;
        localparam HIGH = LOW + 1;
        assign node_count[(BASE+node)*CNT_W+:CNT_W] =
            node_count[LOW*CNT_W+:CNT_W] + node_count[HIGH*CNT_W+:CNT_W];
      end
    end
  endgenerate

  assign count = node_count[ROOT*CNT_W+:CNT_W];

endmodule
