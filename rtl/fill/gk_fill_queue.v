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
    input wire                      in_wait,

    // ------------------------------------------------------------------------
    // Offered entry and pop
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
    output wire                      head_raw,
    input  wire                      pop,
    output wire                      credit,
    output wire                      wait_credit,

    // ------------------------------------------------------------------------
    // Far-memory holds
    // ------------------------------------------------------------------------
    input  wire                          hold_limit,
    input  wire                          hold_record,
    output wire [DEPTH*`GK_SSADDR_W-1:0] entry_ssaddr,
    input  wire [             DEPTH-1:0] entry_raw,
    output wire                          raw_wait,

    // ------------------------------------------------------------------------
    // Record search
    // ------------------------------------------------------------------------
    input  wire [    SET_W-1:0] srch_set,
    input  wire [`GK_SUB_W-1:0] srch_sub,
    output reg  [     WAYS-1:0] busy_ways,
    output reg  [     WAYS-1:0] busy_sub,
    output reg  [     WAYS-1:0] wait_ways,

    // ------------------------------------------------------------------------
    // Sector search
    // ------------------------------------------------------------------------
    input  wire [`GK_SECTOR_W-1:0] srch_sector,
    output wire                    sector_held,

    output wire empty
);

  // ==========================================================================
  // Storage
  // ==========================================================================
  localparam SUB_W = `GK_SUB_W;
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam SECTOR_W = `GK_SECTOR_W;
  localparam OP_W = `GK_FE_OP_W;

  reg     [         DEPTH-1:0] valid_reg;
  reg     [         PTR_W-1:0] offer_reg;
  reg                          offer_valid_reg;
  reg                          credit_reg;
  reg                          wait_credit_reg;
  reg     [         DEPTH-1:0] raw_reg;
  reg     [         DEPTH-1:0] counts_limit_reg;
  reg     [         DEPTH-1:0] waits_raw_reg;
  reg     [         DEPTH-1:0] wait_reg;

  // Bit i*DEPTH+j of older_reg is set when entry i came before entry j. Bit
  // j*DEPTH+i of after_reg is set when entry j names a sector of the older
  // entry i and must not pass it.
  reg     [   DEPTH*DEPTH-1:0] older_reg;
  reg     [   DEPTH*DEPTH-1:0] after_reg;

  reg     [       ENTRY_W-1:0] entry_mem        [0:DEPTH-1];
  reg     [   `GK_FE_OP_W-1:0] op_mem           [0:DEPTH-1];
  reg     [  `GK_SSADDR_W-1:0] ssaddr_mem       [0:DEPTH-1];
  reg     [    `GK_PART_W-1:0] part_mem         [0:DEPTH-1];
  reg     [               1:0] port_mem         [0:DEPTH-1];
  reg     [`GK_PORT_TAG_W-1:0] tag_mem          [0:DEPTH-1];
  reg     [    `GK_BEAT_W-1:0] first_mem        [0:DEPTH-1];
  reg     [    `GK_BEAT_W-1:0] last_mem         [0:DEPTH-1];
  reg     [         WAY_W-1:0] way_mem          [0:DEPTH-1];
  reg                          wb_valid_mem     [0:DEPTH-1];
  reg     [  `GK_SECTOR_W-1:0] wb_sector_mem    [0:DEPTH-1];
  reg     [      `GK_SUBS-1:0] wb_mask_mem      [0:DEPTH-1];
  reg     [      `GK_SUBS-1:0] wb_poison_mem    [0:DEPTH-1];
  reg     [    `GK_PART_W-1:0] wb_part_mem      [0:DEPTH-1];
  reg     [      `GK_NT_W-1:0] nt_slot_mem      [0:DEPTH-1];

  integer                      slot;
  integer                      other;

  // ==========================================================================
  // Hold classes
  // ==========================================================================
  // A buffered pop that carries a write-back, and a write-around, count
  // against the fill limit. Fills, NT fills and write-arounds wait for a
  // live write-back of their subsector.
  function automatic [OP_W-1:0] base_op;
    input [OP_W-1:0] op;
    begin
      base_op = op;
      base_op[`GK_FE_NT_BIT] = 1'b0;
    end
  endfunction

  wire [OP_W-1:0] in_base = base_op(in_op);
  wire in_wb = in_valid && in_wb_valid && (|in_wb_mask);
  wire in_fill = (in_base == `GK_FE_READ_FILL) || (in_base == `GK_FE_WRITE_FILL);
  wire in_around = in_op == `GK_FE_WRITE_AROUND;
  wire in_buffered = (in_base == `GK_FE_WRITE_HIT) || (in_base == `GK_FE_WRITE_FULL) || in_around;
  wire in_limit = in_buffered && (in_wb || in_around);
  wire in_far = in_fill || in_around;

  // ==========================================================================
  // Free place and sector order
  // ==========================================================================
  wire free_valid;
  wire [PTR_W-1:0] free_idx;

  gk_prio_enc #(
      .N    (DEPTH),
      .IDX_W(PTR_W)
  ) u_free (
      .in   (~valid_reg),
      .valid(free_valid),
      .idx  (free_idx)
  );

  wire             do_pop = pop && valid_reg[offer_reg];
  wire             do_push = in_valid && free_valid;
  reg  [DEPTH-1:0] push_place;
  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      push_place[slot] = do_push && (free_idx == slot[PTR_W-1:0]);
    end
  end

  // A new dispatch names the sector it moves and the sector it writes back.
  // It keeps behind every queued entry that names one of them.
  wire [SECTOR_W-1:0] in_sector = in_ssaddr[SSADDR_W-1:SUB_W];
  reg  [   DEPTH-1:0] in_after;
  reg  [SECTOR_W-1:0] queued_sector;
  reg                 queued_wb;
  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      queued_sector = ssaddr_mem[slot][SSADDR_W-1:SUB_W];
      queued_wb = wb_valid_mem[slot];
      in_after[slot] = valid_reg[slot] &&
          ((in_sector == queued_sector) || (in_wb && (in_wb_sector == queued_sector)) ||
           (queued_wb && (in_sector == wb_sector_mem[slot])) ||
           (in_wb && queued_wb && (in_wb_sector == wb_sector_mem[slot])));
    end
  end

  assign empty       = ~|valid_reg;
  assign credit      = credit_reg;
  assign wait_credit = wait_credit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {DEPTH{1'b0}};
      credit_reg      <= 1'b0;
      wait_credit_reg <= 1'b0;
      older_reg       <= {DEPTH * DEPTH{1'b0}};
      after_reg       <= {DEPTH * DEPTH{1'b0}};
    end else begin
      credit_reg      <= do_pop;
      wait_credit_reg <= do_pop && wait_reg[offer_reg];
      if (do_pop) begin
        valid_reg[offer_reg] <= 1'b0;
      end

      // An order bit of a left entry is cleared a cycle late, before its
      // place can be taken again
      after_reg <= after_reg & {DEPTH{valid_reg}};
      if (do_push) begin
        valid_reg[free_idx] <= 1'b1;
      end
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        for (other = 0; other < DEPTH; other = other + 1) begin
          if (push_place[slot]) begin
            older_reg[slot*DEPTH+other] <= 1'b0;
            after_reg[slot*DEPTH+other] <= in_after[other];
          end else if (push_place[other]) begin
            older_reg[slot*DEPTH+other] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      entry_mem[free_idx]        <= in_entry;
      op_mem[free_idx]           <= in_op;
      ssaddr_mem[free_idx]       <= in_ssaddr;
      part_mem[free_idx]         <= in_part;
      port_mem[free_idx]         <= in_port;
      tag_mem[free_idx]          <= in_tag;
      first_mem[free_idx]        <= in_beat_first;
      last_mem[free_idx]         <= in_beat_last;
      way_mem[free_idx]          <= in_way;
      wb_valid_mem[free_idx]     <= in_wb;
      wb_sector_mem[free_idx]    <= in_wb_sector;
      wb_mask_mem[free_idx]      <= in_wb_mask;
      wb_poison_mem[free_idx]    <= in_wb_poison;
      wb_part_mem[free_idx]      <= in_wb_part;
      nt_slot_mem[free_idx]      <= in_nt_slot;
      counts_limit_reg[free_idx] <= in_limit;
      waits_raw_reg[free_idx]    <= in_far;
      wait_reg[free_idx]         <= in_wait;
    end
  end

  // ==========================================================================
  // Offered entry
  // ==========================================================================
  // The offer is the oldest entry that waits for no far-memory condition and
  // shares no sector with an older entry, or the oldest entry when there is
  // none. It is chosen a cycle ahead from registers, so the pop decision
  // reads one entry, and the pop still checks every condition itself.
  reg [DEPTH-1:0] ready;
  reg [DEPTH-1:0] pick;
  reg [DEPTH-1:0] oldest;
  reg [PTR_W-1:0] offer_next;
  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      ready[slot] = valid_reg[slot] && !(counts_limit_reg[slot] && hold_limit) &&
          !(wb_valid_mem[slot] && hold_record) && !(waits_raw_reg[slot] && raw_reg[slot]) &&
          !(|(after_reg[slot*DEPTH+:DEPTH] & valid_reg));
    end
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      pick[slot]   = ready[slot];
      oldest[slot] = valid_reg[slot];
      for (other = 0; other < DEPTH; other = other + 1) begin
        if (older_reg[other*DEPTH+slot]) begin
          pick[slot]   = pick[slot] && !ready[other];
          oldest[slot] = oldest[slot] && !valid_reg[other];
        end
      end
    end
    if (!(|ready)) begin
      pick = oldest;
    end
    offer_next = offer_reg;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (pick[slot]) begin
        offer_next = slot[PTR_W-1:0];
      end
    end
  end

  // The hazard compare of an entry holds from the cycle after its place was
  // valid. An offer is only made of an entry that was valid when it was
  // chosen, so its compare is always in place.
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_reg       <= {PTR_W{1'b0}};
      offer_valid_reg <= 1'b0;
      raw_reg         <= {DEPTH{1'b0}};
    end else begin
      offer_reg       <= offer_next;
      offer_valid_reg <= |pick;
      raw_reg         <= entry_raw & valid_reg;
    end
  end

  genvar gslot;
  generate
    for (gslot = 0; gslot < DEPTH; gslot = gslot + 1) begin : g_entry
      assign entry_ssaddr[gslot*SSADDR_W+:SSADDR_W] = ssaddr_mem[gslot];
    end
  endgenerate

  assign raw_wait        = |(valid_reg & waits_raw_reg & raw_reg);

  assign head_valid      = offer_valid_reg && valid_reg[offer_reg];
  assign head_entry      = entry_mem[offer_reg];
  assign head_op         = op_mem[offer_reg];
  assign head_ssaddr     = ssaddr_mem[offer_reg];
  assign head_part       = part_mem[offer_reg];
  assign head_port       = port_mem[offer_reg];
  assign head_tag        = tag_mem[offer_reg];
  assign head_beat_first = first_mem[offer_reg];
  assign head_beat_last  = last_mem[offer_reg];
  assign head_way        = way_mem[offer_reg];
  assign head_wb_valid   = wb_valid_mem[offer_reg];
  assign head_wb_sector  = wb_sector_mem[offer_reg];
  assign head_wb_mask    = wb_mask_mem[offer_reg];
  assign head_wb_poison  = wb_poison_mem[offer_reg];
  assign head_wb_part    = wb_part_mem[offer_reg];
  assign head_nt_slot    = nt_slot_mem[offer_reg];
  assign head_raw        = raw_reg[offer_reg];

  // ==========================================================================
  // Record search
  // ==========================================================================
  // A queued poison read or NT buffer op touches no near location and is not
  // a record. A queued main-array fill is not yet issued to far memory.
  reg            moves_data;
  reg            main_fill;
  reg [WAYS-1:0] way_bit;
  always @(*) begin
    busy_ways = {WAYS{1'b0}};
    busy_sub  = {WAYS{1'b0}};
    wait_ways = {WAYS{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      moves_data = (op_mem[slot] != `GK_FE_NONE) && (op_mem[slot] != `GK_FE_POISON_READ) &&
          !op_mem[slot][`GK_FE_NT_BIT];
      main_fill = (op_mem[slot] == `GK_FE_READ_FILL) || (op_mem[slot] == `GK_FE_WRITE_FILL);
      way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << way_mem[slot];
      if (valid_reg[slot] && (ssaddr_mem[slot][`GK_SUB_W+:SET_W] == srch_set)) begin
        if (moves_data || (wb_valid_mem[slot] && !op_mem[slot][`GK_FE_NT_BIT])) begin
          busy_ways = busy_ways | way_bit;
        end
        if (main_fill) begin
          wait_ways = wait_ways | way_bit;
        end
        if ((moves_data && (ssaddr_mem[slot][`GK_SUB_W-1:0] == srch_sub)) ||
            (wb_valid_mem[slot] && !op_mem[slot][`GK_FE_NT_BIT] && wb_mask_mem[slot][srch_sub])) begin
          busy_sub = busy_sub | way_bit;
        end
      end
    end
  end


  // ==========================================================================
  // Sector search
  // ==========================================================================
  // A dispatch of a sector that a waiting entry names, as its sector or as
  // its write-back sector, would be ordered behind that entry
  reg [DEPTH-1:0] names_sector;
  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      names_sector[slot] = (ssaddr_mem[slot][SSADDR_W-1:SUB_W] == srch_sector) ||
          (wb_valid_mem[slot] && (wb_sector_mem[slot] == srch_sector));
    end
  end

  assign sector_held = |(valid_reg & wait_reg & names_sector);

endmodule
