// ============================================================================
// gk_tag_row_queue.v : coalescing tag row write queue with lookup
// ============================================================================
module gk_tag_row_queue #(
    parameter DEPTH   = 8,
    parameter INDEX_W = 3,
    parameter CNT_W   = 4,
    parameter ROW_W   = 11,
    parameter DATA_W    = 961,
    parameter FLOP_BITS = 4096
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // New rows from T5, push_early with the lookup and push_valid with its
    // decision
    // ------------------------------------------------------------------------
    input wire              push_early,
    input wire              push_valid,
    input wire [ ROW_W-1:0] push_row,
    input wire [DATA_W-1:0] push_data,

    // ------------------------------------------------------------------------
    // Forwarding lookup, asked at T1 and answered at T2
    // ------------------------------------------------------------------------
    input  wire              find_valid,
    input  wire [ ROW_W-1:0] find_row,
    output reg               find_hit,
    output wire [DATA_W-1:0] find_data,

    // ------------------------------------------------------------------------
    // Tag RAM write port
    // ------------------------------------------------------------------------
    input  wire              write_slot,
    output wire              write_valid,
    output wire [ ROW_W-1:0] write_row,
    output wire [DATA_W-1:0] write_data,

    output reg [CNT_W-1:0] count
);

  // ==========================================================================
  // Entries
  // ==========================================================================
  // A set has at most one entry, so a push for a queued set overwrites it.
  // Row indices are kept in flops and the rows themselves in a RAM whose
  // read register is the only copy that leaves the queue.
  reg     [  DEPTH-1:0] valid_reg;
  reg     [  ROW_W-1:0] row_reg          [0:DEPTH-1];
  reg                   staged_reg;
  reg     [INDEX_W-1:0] staged_index_reg;

  reg     [  DEPTH-1:0] push_match;
  reg     [  DEPTH-1:0] find_match;

  integer               e;
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      push_match[e] = valid_reg[e] && (row_reg[e] == push_row);
      find_match[e] = valid_reg[e] && (row_reg[e] == find_row);
    end
  end

  // ==========================================================================
  // Slot choice
  // ==========================================================================
  wire               free_found;
  wire [INDEX_W-1:0] free_index;
  wire [INDEX_W-1:0] match_index;
  wire               match_found;
  wire [INDEX_W-1:0] find_index;
  wire               find_found;

  gk_prio_enc #(
      .N    (DEPTH),
      .IDX_W(INDEX_W)
  ) u_free (
      .in   (~valid_reg),
      .valid(free_found),
      .idx  (free_index)
  );

  gk_prio_enc #(
      .N    (DEPTH),
      .IDX_W(INDEX_W)
  ) u_match (
      .in   (push_match),
      .valid(match_found),
      .idx  (match_index)
  );

  gk_prio_enc #(
      .N    (DEPTH),
      .IDX_W(INDEX_W)
  ) u_find (
      .in   (find_match),
      .valid(find_found),
      .idx  (find_index)
  );

  wire [INDEX_W-1:0] push_index = match_found ? match_index : free_index;
  wire push_fire = push_valid && (match_found || free_found);
  wire [DEPTH-1:0] push_mask = {{(DEPTH - 1) {1'b0}}, push_fire} << push_index;

  // The entry of the row in T5 is treated as pushed whatever the decision,
  // so the decision reaches only the RAM write and the valid bits
  wire early_hit = push_early && match_found;
  wire [DEPTH-1:0] early_mask = {{(DEPTH - 1) {1'b0}}, early_hit} << match_index;

  // ==========================================================================
  // Drain of the staged entry
  // ==========================================================================
  // The RAM read register holds one entry, staged. It is written to the tag
  // RAM in the next free slot unless a push may replace it since the read,
  // in which case the entry stays queued and is read again.
  wire staged_live = staged_reg && valid_reg[staged_index_reg];
  wire write_fire = write_slot && staged_live;
  wire staged_kept = early_hit && (match_index == staged_index_reg);
  wire [  DEPTH-1:0] drain_mask = {{(DEPTH - 1) {1'b0}}, write_fire && !staged_kept} <<
      staged_index_reg;

  assign write_valid = staged_live;
  assign write_row   = row_reg[staged_index_reg];

  // The read port serves the lookup first. Otherwise it stages an entry that
  // is neither written nor drained in this cycle, because a read of a word
  // written in the same cycle returns the old word.
  wire               find_read = find_valid && find_found;
  wire [  DEPTH-1:0] stage_candidates = valid_reg & ~early_mask & ~drain_mask;
  wire               stage_found;
  wire [INDEX_W-1:0] stage_index;

  gk_prio_enc #(
      .N    (DEPTH),
      .IDX_W(INDEX_W)
  ) u_stage (
      .in   (stage_candidates),
      .valid(stage_found),
      .idx  (stage_index)
  );

  wire               stage_read = !find_read && !(staged_live && !write_fire) && stage_found;
  wire               read_enable = find_read || stage_read;
  wire [INDEX_W-1:0] read_index = find_read ? find_index : stage_index;

  gk_ram_1r1w #(
      .WIDTH    (DATA_W),
      .DEPTH    (DEPTH),
      .ADDR_W   (INDEX_W),
      .FLOP_BITS(FLOP_BITS)
  ) u_rows (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_index),
      .rdata(find_data),
      .we   (push_fire),
      .waddr(push_index),
      .wdata(push_data)
  );

  assign write_data = find_data;

  // ==========================================================================
  // Update
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {DEPTH{1'b0}};
      staged_reg <= 1'b0;
      find_hit   <= 1'b0;
    end else begin
      valid_reg <= (valid_reg & ~drain_mask) | push_mask;
      if (read_enable) begin
        staged_reg <= !(push_fire && (push_index == read_index));
      end else if (staged_kept || write_fire) begin
        staged_reg <= 1'b0;
      end
      find_hit <= find_read;
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      staged_index_reg <= read_index;
    end
  end

  // The set number is written from push_early, because a matched entry
  // already holds it and a free one is still invalid, so the decision does
  // not reach these enables
  always @(posedge clk) begin
    if (push_early && (match_found || free_found)) begin
      row_reg[push_index] <= push_row;
    end
  end

  always @(*) begin
    count = {CNT_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      count = count + {{(CNT_W - 1) {1'b0}}, valid_reg[e]};
    end
  end

endmodule
