// ============================================================================
// gk_tag_victim.v : victim class and pseudo-LRU way choice
// ============================================================================
`include "gk_defs.vh"

module gk_tag_victim #(
    parameter WAYS     = `GK_WAYS,
    parameter WAY_W    = `GK_WAY_W,
    parameter NUM_PART = `GK_NUM_PART
) (
    input  wire [           WAYS-1:0] present,
    input  wire [WAYS*`GK_PART_W-1:0] owner,
    input  wire [           WAYS-1:0] waymask,
    input  wire [     `GK_PART_W-1:0] part,
    input  wire [       NUM_PART-1:0] over_max,
    input  wire [       NUM_PART-1:0] at_max,
    input  wire [       NUM_PART-1:0] above_min,
    input  wire [       NUM_PART-1:0] below_min,
    input  wire [           WAYS-2:0] plru,
    input  wire                       prefer_valid,
    input  wire [          WAY_W-1:0] prefer_way,
    output wire                       found,
    output wire [          WAY_W-1:0] way
);

  // ==========================================================================
  // Per-way classes
  // ==========================================================================
  function class_bit;
    input [NUM_PART-1:0] classes;
    input [`GK_PART_W-1:0] index;
    integer p;
    begin
      class_bit = 1'b0;
      for (p = 0; p < NUM_PART; p = p + 1) begin
        if (index == p[`GK_PART_W-1:0]) begin
          class_bit = classes[p];
        end
      end
    end
  endfunction

  // Busy ways in the mask stay candidates, and a lookup whose chosen way is
  // busy waits for it. The caller leaves ways with an unissued fill out.
  wire [WAYS-1:0] candidate = waymask;
  reg [WAYS-1:0] invalid_ways;
  reg [WAYS-1:0] over_ways;
  reg [WAYS-1:0] own_ways;
  reg [WAYS-1:0] other_ways;

  integer w;
  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      invalid_ways[w] = candidate[w] && !present[w];
      over_ways[w] = candidate[w] && present[w] &&
          class_bit(over_max, owner[w*`GK_PART_W+:`GK_PART_W]);
      own_ways[w] = candidate[w] && present[w] && (owner[w*`GK_PART_W+:`GK_PART_W] == part);
      other_ways[w] = candidate[w] && present[w] && (owner[w*`GK_PART_W+:`GK_PART_W] != part) &&
          class_bit(above_min, owner[w*`GK_PART_W+:`GK_PART_W]);
    end
  end

  // ==========================================================================
  // Class order
  // ==========================================================================
  // A requester below its minimum takes from partitions above theirs before
  // giving up one of its own sectors.
  wire            starved = class_bit(below_min, part);
  wire [WAYS-1:0] third = starved ? other_ways : own_ways;
  wire [WAYS-1:0] fourth = starved ? own_ways : other_ways;
  reg  [WAYS-1:0] chosen_class;

  // A requester at its maximum replaces only its own sectors
  wire            capped = class_bit(at_max, part);

  always @(*) begin
    if (capped) begin
      chosen_class = own_ways;
    end else if (|invalid_ways) begin
      chosen_class = invalid_ways;
    end else if (|over_ways) begin
      chosen_class = over_ways;
    end else if (|third) begin
      chosen_class = third;
    end else begin
      chosen_class = fourth;
    end
  end

  // ==========================================================================
  // Way within the class
  // ==========================================================================
  wire [WAY_W-1:0] plru_way;

  gk_tag_plru_pick #(
      .WAYS (WAYS),
      .WAY_W(WAY_W)
  ) u_pick (
      .plru      (plru),
      .candidates(chosen_class),
      .found     (found),
      .way       (plru_way)
  );

  // A miss that holds the lock on a way keeps it while the way stays in the
  // chosen class, so accesses to other ways of the set cannot move its wait
  assign way = (prefer_valid && chosen_class[prefer_way]) ? prefer_way : plru_way;

endmodule
