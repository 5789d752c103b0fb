// ============================================================================
// gk_fill_queue.v : per-bank dispatch queue with record search
// ============================================================================
`include "gk_defs.vh"

module gk_fill_queue #(
    parameter DEPTH   = `GK_FE_CREDITS,
    parameter PTR_W   = 2,
    parameter SET_W   = `GK_SET_W,
    parameter WAYS    = `GK_WAYS,
    parameter WAY_W   = `GK_WAY_W,
    parameter ENTRY_W = `GK_TRK_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Dispatch in
    // ------------------------------------------------------------------------
    input wire                      in_valid,
    input wire [       ENTRY_W-1:0] in_entry,
    input wire [   `GK_FE_OP_W-1:0] in_op,
    input wire [  `GK_SSADDR_W-1:0] in_ssaddr,
    input wire [    `GK_PART_W-1:0] in_part,
    input wire [               1:0] in_port,
    input wire [`GK_PORT_TAG_W-1:0] in_tag,
    input wire [    `GK_BEAT_W-1:0] in_beat_first,
    input wire [    `GK_BEAT_W-1:0] in_beat_last,
    input wire [         WAY_W-1:0] in_way,
    input wire                      in_wb_valid,
    input wire [  `GK_SECTOR_W-1:0] in_wb_sector,
    input wire [      `GK_SUBS-1:0] in_wb_mask,
    input wire [      `GK_SUBS-1:0] in_wb_poison,
    input wire [    `GK_PART_W-1:0] in_wb_part,
    input wire [      `GK_NT_W-1:0] in_nt_slot,

    // ------------------------------------------------------------------------
    // Head and pop
    // ------------------------------------------------------------------------
    output wire                      head_valid,
    output wire [       ENTRY_W-1:0] head_entry,
    output wire [   `GK_FE_OP_W-1:0] head_op,
    output wire [  `GK_SSADDR_W-1:0] head_ssaddr,
    output wire [    `GK_PART_W-1:0] head_part,
    output wire [               1:0] head_port,
    output wire [`GK_PORT_TAG_W-1:0] head_tag,
    output wire [    `GK_BEAT_W-1:0] head_beat_first,
    output wire [    `GK_BEAT_W-1:0] head_beat_last,
    output wire [         WAY_W-1:0] head_way,
    output wire                      head_wb_valid,
    output wire [  `GK_SECTOR_W-1:0] head_wb_sector,
    output wire [      `GK_SUBS-1:0] head_wb_mask,
    output wire [      `GK_SUBS-1:0] head_wb_poison,
    output wire [    `GK_PART_W-1:0] head_wb_part,
    output wire [      `GK_NT_W-1:0] head_nt_slot,
    input  wire                      pop,
    output wire                      credit,

    // ------------------------------------------------------------------------
    // Record search
    // ------------------------------------------------------------------------
    input  wire [    SET_W-1:0] srch_set,
    input  wire [`GK_SUB_W-1:0] srch_sub,
    output reg  [     WAYS-1:0] busy_ways,
    output reg  [     WAYS-1:0] busy_sub,

    output wire empty
);

  // ==========================================================================
  // Storage
  // ==========================================================================
  reg [         DEPTH-1:0] valid_reg;
  reg [         PTR_W-1:0] wr_ptr_reg;
  reg [         PTR_W-1:0] rd_ptr_reg;
  reg                      credit_reg;

  reg [       ENTRY_W-1:0] entry_mem    [0:DEPTH-1];
  reg [   `GK_FE_OP_W-1:0] op_mem       [0:DEPTH-1];
  reg [  `GK_SSADDR_W-1:0] ssaddr_mem   [0:DEPTH-1];
  reg [    `GK_PART_W-1:0] part_mem     [0:DEPTH-1];
  reg [               1:0] port_mem     [0:DEPTH-1];
  reg [`GK_PORT_TAG_W-1:0] tag_mem      [0:DEPTH-1];
  reg [    `GK_BEAT_W-1:0] first_mem    [0:DEPTH-1];
  reg [    `GK_BEAT_W-1:0] last_mem     [0:DEPTH-1];
  reg [         WAY_W-1:0] way_mem      [0:DEPTH-1];
  reg                      wb_valid_mem [0:DEPTH-1];
  reg [  `GK_SECTOR_W-1:0] wb_sector_mem[0:DEPTH-1];
  reg [      `GK_SUBS-1:0] wb_mask_mem  [0:DEPTH-1];
  reg [      `GK_SUBS-1:0] wb_poison_mem[0:DEPTH-1];
  reg [    `GK_PART_W-1:0] wb_part_mem  [0:DEPTH-1];
  reg [      `GK_NT_W-1:0] nt_slot_mem  [0:DEPTH-1];

  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam integer PTR_MAX = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_TOP = PTR_MAX[PTR_W-1:0];

  wire do_pop = pop && valid_reg[rd_ptr_reg];

  assign empty  = ~|valid_reg;
  assign credit = credit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {DEPTH{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      credit_reg <= 1'b0;
    end else begin
      credit_reg <= do_pop;
      if (do_pop) begin
        valid_reg[rd_ptr_reg] <= 1'b0;
        rd_ptr_reg            <= (rd_ptr_reg == PTR_TOP) ? {PTR_W{1'b0}} : rd_ptr_reg + PTR_ONE;
      end
      if (in_valid) begin
        valid_reg[wr_ptr_reg] <= 1'b1;
        wr_ptr_reg            <= (wr_ptr_reg == PTR_TOP) ? {PTR_W{1'b0}} : wr_ptr_reg + PTR_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      entry_mem[wr_ptr_reg]     <= in_entry;
      op_mem[wr_ptr_reg]        <= in_op;
      ssaddr_mem[wr_ptr_reg]    <= in_ssaddr;
      part_mem[wr_ptr_reg]      <= in_part;
      port_mem[wr_ptr_reg]      <= in_port;
      tag_mem[wr_ptr_reg]       <= in_tag;
      first_mem[wr_ptr_reg]     <= in_beat_first;
      last_mem[wr_ptr_reg]      <= in_beat_last;
      way_mem[wr_ptr_reg]       <= in_way;
      wb_valid_mem[wr_ptr_reg]  <= in_wb_valid && (|in_wb_mask);
      wb_sector_mem[wr_ptr_reg] <= in_wb_sector;
      wb_mask_mem[wr_ptr_reg]   <= in_wb_mask;
      wb_poison_mem[wr_ptr_reg] <= in_wb_poison;
      wb_part_mem[wr_ptr_reg]   <= in_wb_part;
      nt_slot_mem[wr_ptr_reg]   <= in_nt_slot;
    end
  end

  // ==========================================================================
  // Head
  // ==========================================================================
  assign head_valid      = valid_reg[rd_ptr_reg];
  assign head_entry      = entry_mem[rd_ptr_reg];
  assign head_op         = op_mem[rd_ptr_reg];
  assign head_ssaddr     = ssaddr_mem[rd_ptr_reg];
  assign head_part       = part_mem[rd_ptr_reg];
  assign head_port       = port_mem[rd_ptr_reg];
  assign head_tag        = tag_mem[rd_ptr_reg];
  assign head_beat_first = first_mem[rd_ptr_reg];
  assign head_beat_last  = last_mem[rd_ptr_reg];
  assign head_way        = way_mem[rd_ptr_reg];
  assign head_wb_valid   = wb_valid_mem[rd_ptr_reg];
  assign head_wb_sector  = wb_sector_mem[rd_ptr_reg];
  assign head_wb_mask    = wb_mask_mem[rd_ptr_reg];
  assign head_wb_poison  = wb_poison_mem[rd_ptr_reg];
  assign head_wb_part    = wb_part_mem[rd_ptr_reg];
  assign head_nt_slot    = nt_slot_mem[rd_ptr_reg];

  // ==========================================================================
  // Record search
  // ==========================================================================
  // A queued poison read or NT buffer op touches no near location and is not
  // a record.
  integer            slot;
  reg                moves_data;
  reg     [WAYS-1:0] way_bit;
  always @(*) begin
    busy_ways = {WAYS{1'b0}};
    busy_sub  = {WAYS{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      moves_data = (op_mem[slot] != `GK_FE_NONE) && (op_mem[slot] != `GK_FE_POISON_READ) &&
          !op_mem[slot][`GK_FE_NT_BIT];
      way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << way_mem[slot];
      if (valid_reg[slot] && (ssaddr_mem[slot][`GK_SUB_W+:SET_W] == srch_set)) begin
        if (moves_data || (wb_valid_mem[slot] && !op_mem[slot][`GK_FE_NT_BIT])) begin
          busy_ways = busy_ways | way_bit;
        end
        if ((moves_data && (ssaddr_mem[slot][`GK_SUB_W-1:0] == srch_sub)) ||
            (wb_valid_mem[slot] && !op_mem[slot][`GK_FE_NT_BIT] && wb_mask_mem[slot][srch_sub])) begin
          busy_sub = busy_sub | way_bit;
        end
      end
    end
  end

endmodule
