// ============================================================================
// gk_fill_pending.v : fills waiting for far issue, one list per partition
// ============================================================================
`include "gk_defs.vh"

module gk_fill_pending #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter ENTRIES  = `GK_TRK,
    parameter ENTRY_W  = `GK_TRK_W,
    parameter BANKS    = `GK_BANKS,
    parameter SET_W    = `GK_SET_W,
    parameter WAYS     = `GK_WAYS,
    parameter WAY_W    = `GK_WAY_W,
    parameter DATA_W   = 64
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Fills from the dispatch queues, by tracker entry
    // ------------------------------------------------------------------------
    input wire                  push_valid,
    input wire [   ENTRY_W-1:0] push_entry,
    input wire [`GK_PART_W-1:0] push_part,
    input wire [     SET_W-1:0] push_set,
    input wire [ `GK_SUB_W-1:0] push_sub,
    input wire [     WAY_W-1:0] push_way,
    input wire                  push_guard,
    input wire [    DATA_W-1:0] push_data,

    // ------------------------------------------------------------------------
    // Issue of a partition's oldest fill, data one cycle later
    // ------------------------------------------------------------------------
    output wire [  NUM_PART-1:0] part_valid,
    input  wire                  pop_valid,
    input  wire [`GK_PART_W-1:0] pop_part,
    output reg                   out_valid,
    output reg  [   ENTRY_W-1:0] out_entry,
    output wire [    DATA_W-1:0] out_data,

    // ------------------------------------------------------------------------
    // Record search
    // ------------------------------------------------------------------------
    input  wire [    BANKS*SET_W-1:0] srch_set,
    input  wire [BANKS*`GK_SUB_W-1:0] srch_sub,
    output reg  [     BANKS*WAYS-1:0] busy_ways,
    output reg  [     BANKS*WAYS-1:0] busy_sub,

    output wire idle
);

  integer                 entry;
  integer                 part;
  integer                 bank;

  // ==========================================================================
  // Lists
  // ==========================================================================
  reg     [  ENTRIES-1:0] live_reg;
  reg     [  ENTRY_W-1:0] next_reg        [ 0:ENTRIES-1];
  reg     [    SET_W-1:0] set_reg         [ 0:ENTRIES-1];
  reg     [`GK_SUB_W-1:0] sub_reg         [ 0:ENTRIES-1];
  reg     [    WAY_W-1:0] way_reg         [ 0:ENTRIES-1];
  reg     [ NUM_PART-1:0] valid_reg;
  reg     [  ENTRY_W-1:0] head_reg        [0:NUM_PART-1];
  reg     [  ENTRY_W-1:0] tail_reg        [0:NUM_PART-1];

  reg     [  ENTRY_W-1:0] pop_entry;
  reg     [  ENTRY_W-1:0] push_tail;
  reg                     pop_last;
  reg                     push_list_valid;
  reg                     push_restart;

  always @(*) begin
    pop_entry       = {ENTRY_W{1'b0}};
    pop_last        = 1'b0;
    push_tail       = {ENTRY_W{1'b0}};
    push_list_valid = 1'b0;
    for (part = 0; part < NUM_PART; part = part + 1) begin
      if (pop_part == part[`GK_PART_W-1:0]) begin
        pop_entry = head_reg[part];
        pop_last  = (head_reg[part] == tail_reg[part]);
      end
      if (push_part == part[`GK_PART_W-1:0]) begin
        push_tail       = tail_reg[part];
        push_list_valid = valid_reg[part];
      end
    end
    push_restart = !push_list_valid || (pop_valid && (pop_part == push_part) && pop_last);
  end

  assign part_valid = valid_reg;
  assign idle       = ~|valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NUM_PART{1'b0}};
      live_reg  <= {ENTRIES{1'b0}};
      out_valid <= 1'b0;
      out_entry <= {ENTRY_W{1'b0}};
      for (part = 0; part < NUM_PART; part = part + 1) begin
        head_reg[part] <= {ENTRY_W{1'b0}};
        tail_reg[part] <= {ENTRY_W{1'b0}};
      end
    end else begin
      // The entry stays live until its record takes over the way
      out_valid <= pop_valid;
      if (out_valid) begin
        live_reg[out_entry] <= 1'b0;
      end
      if (pop_valid) begin
        out_entry <= pop_entry;
      end
      if (push_valid) begin
        live_reg[push_entry] <= push_guard;
      end

      // A push to a list that empties in the same cycle starts it again
      for (part = 0; part < NUM_PART; part = part + 1) begin
        if (pop_valid && (pop_part == part[`GK_PART_W-1:0])) begin
          head_reg[part] <= next_reg[pop_entry];
          if (pop_last) begin
            valid_reg[part] <= 1'b0;
          end
        end
        if (push_valid && (push_part == part[`GK_PART_W-1:0])) begin
          tail_reg[part]  <= push_entry;
          valid_reg[part] <= 1'b1;
          if (push_restart) begin
            head_reg[part] <= push_entry;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      set_reg[push_entry] <= push_set;
      sub_reg[push_entry] <= push_sub;
      way_reg[push_entry] <= push_way;
      if (!push_restart) begin
        next_reg[push_tail] <= push_entry;
      end
    end
  end

  // ==========================================================================
  // Fill fields
  // ==========================================================================
  // On register-file macros in both builds. The small build's 32 rows would
  // otherwise stay in flops with a 32-way read mux.
  gk_ram_1r1w #(
      .WIDTH    (DATA_W),
      .DEPTH    (ENTRIES),
      .ADDR_W   (ENTRY_W),
      .FLOP_BITS(1024)
  ) u_data (
      .clk  (clk),
      .re   (pop_valid),
      .raddr(pop_entry),
      .rdata(out_data),
      .we   (push_valid),
      .waddr(push_entry),
      .wdata(push_data)
  );

  // ==========================================================================
  // Record search
  // ==========================================================================
  // A waiting fill keeps its way busy exactly as a fill buffer does. An NT
  // fill holds no near location and is pushed without a guard. A bank
  // searches only sets of its own, so each row is compared with the search
  // of its set's bank alone.
  reg [`GK_BANK_W-1:0] row_bank;
  reg                  row_hit;
  reg                  row_sub_hit;
  reg [      WAYS-1:0] way_bit;
  always @(*) begin
    busy_ways = {BANKS * WAYS{1'b0}};
    busy_sub  = {BANKS * WAYS{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      row_bank = set_reg[entry][`GK_BANK_W-1:0];
      way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << way_reg[entry];
      row_hit = live_reg[entry] && (set_reg[entry] == srch_set[row_bank*SET_W+:SET_W]);
      row_sub_hit = row_hit && (sub_reg[entry] == srch_sub[row_bank*`GK_SUB_W+:`GK_SUB_W]);
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (row_bank == bank[`GK_BANK_W-1:0]) begin
          if (row_hit) begin
            busy_ways[bank*WAYS+:WAYS] = busy_ways[bank*WAYS+:WAYS] | way_bit;
          end
          if (row_sub_hit) begin
            busy_sub[bank*WAYS+:WAYS] = busy_sub[bank*WAYS+:WAYS] | way_bit;
          end
        end
      end
    end
  end

endmodule
