// ============================================================================
// gk_fill_slots.v : write-back records and near read-out issue
// ============================================================================
`include "gk_defs.vh"

module gk_fill_slots #(
    parameter SLOTS   = `GK_WB_RECORDS,
    parameter SLOT_W  = `GK_WB_RECORD_W,
    parameter NUM_NP  = `GK_NUM_NP,
    parameter BANKS   = `GK_BANKS,
    parameter SET_W   = `GK_SET_W,
    parameter WAYS    = `GK_WAYS,
    parameter WAY_W   = `GK_WAY_W,
    parameter NEAR_AW = `GK_NEAR_AW,
    parameter DEPTH   = `GK_FE_CREDITS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Hazard compares against the bank queue entries
    // ------------------------------------------------------------------------
    input  wire [BANKS*DEPTH*`GK_SSADDR_W-1:0] entry_ssaddr,
    output reg  [             BANKS*DEPTH-1:0] entry_raw,

    // ------------------------------------------------------------------------
    // Allocation
    // ------------------------------------------------------------------------
    output wire                    free_valid,
    input  wire                    alloc_valid,
    input  wire [`GK_SECTOR_W-1:0] alloc_sector,
    input  wire [       WAY_W-1:0] alloc_way,
    input  wire [    `GK_SUBS-1:0] alloc_mask,
    input  wire [    `GK_SUBS-1:0] alloc_poison,
    input  wire [  `GK_PART_W-1:0] alloc_part,
    input  wire                    alloc_nt,
    input  wire [    `GK_NT_W-1:0] alloc_nt_slot,
    output wire [      SLOT_W-1:0] alloc_idx,

    // ------------------------------------------------------------------------
    // Read-out issue
    // ------------------------------------------------------------------------
    input  wire                      rdo_buf_valid,
    input  wire [`GK_FILL_BUF_W-1:0] rdo_buf,
    output wire                      rdo_take,
    output wire [        SLOT_W-1:0] rdo_slot,
    output wire [     `GK_SUB_W-1:0] rdo_sub,
    output wire [  `GK_SECTOR_W-1:0] rdo_sector,
    output wire [    `GK_PART_W-1:0] rdo_part,
    output wire                      rdo_poison,
    output wire                      nrd_valid,
    input  wire                      nrd_ready,
    output wire [       NEAR_AW-1:0] nrd_addr,
    output wire [`GK_FILL_BUF_W-1:0] nrd_buf,
    output wire                      nrd_nt,
    output wire [      `GK_NT_W-1:0] nrd_nt_slot,

    // ------------------------------------------------------------------------
    // Read-out and far write completion
    // ------------------------------------------------------------------------
    input wire [          NUM_NP-1:0] rdo_done_valid,
    input wire [   NUM_NP*SLOT_W-1:0] rdo_done_slot,
    input wire [NUM_NP*`GK_SUB_W-1:0] rdo_done_sub,
    input wire                        far_done_valid,
    input wire [          SLOT_W-1:0] far_done_slot,
    input wire [       `GK_SUB_W-1:0] far_done_sub,

    // ------------------------------------------------------------------------
    // Slot state for the buffers
    // ------------------------------------------------------------------------
    output wire [             SLOTS-1:0] slot_dep_clear,
    output reg  [             SLOTS-1:0] slot_rdo_busy,
    output wire [SLOTS*`GK_SECTOR_W-1:0] slot_sector,
    output wire [             SLOTS-1:0] slot_rel_pend,
    input  wire [             SLOTS-1:0] slot_rel_clear,

    // ------------------------------------------------------------------------
    // Record search
    // ------------------------------------------------------------------------
    input  wire [    BANKS*SET_W-1:0] srch_set,
    input  wire [BANKS*`GK_SUB_W-1:0] srch_sub,
    output reg  [     BANKS*WAYS-1:0] busy_ways,
    output reg  [     BANKS*WAYS-1:0] busy_sub,

    output wire [SLOTS-1:0] live,
    output wire             idle
);

  localparam BANK_W = `GK_BANK_W;
  localparam SUB_W = `GK_SUB_W;
  localparam SECTOR_W = `GK_SECTOR_W;
  localparam PART_W = `GK_PART_W;
  localparam NT_W = `GK_NT_W;
  localparam FIELD_W = PART_W + `GK_SUBS + NT_W;

  // ==========================================================================
  // Slot state
  // ==========================================================================
  // Sector and way stay in flops because the hazard compare and the record
  // search look at every slot at once. The rest of the record is in a RAM.
  reg     [   SLOTS-1:0] live_reg;
  reg     [   SLOTS-1:0] nt_reg;
  reg     [   SLOTS-1:0] rel_reg;
  reg     [SECTOR_W-1:0] sector_reg     [0:SLOTS-1];
  reg     [   WAY_W-1:0] way_reg        [0:SLOTS-1];
  reg     [`GK_SUBS-1:0] todo_reg       [0:SLOTS-1];
  reg     [`GK_SUBS-1:0] out_reg        [0:SLOTS-1];
  reg     [`GK_SUBS-1:0] far_reg        [0:SLOTS-1];

  // Far write order within a sector
  reg     [   SLOTS-1:0] tail_reg;
  reg     [   SLOTS-1:0] link_valid_reg;
  reg     [  SLOT_W-1:0] link_reg       [0:SLOTS-1];
  reg     [   SLOTS-1:0] resolve_reg;

  reg     [   SLOTS-1:0] freeing;
  reg     [   SLOTS-1:0] has_todo;

  integer                slot;
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      freeing[slot]  = live_reg[slot] && !rel_reg[slot] && (todo_reg[slot] == {`GK_SUBS{1'b0}}) &&
          (out_reg[slot] == {`GK_SUBS{1'b0}}) && (far_reg[slot] == {`GK_SUBS{1'b0}});
      has_todo[slot] = live_reg[slot] && (todo_reg[slot] != {`GK_SUBS{1'b0}});
    end
  end

  genvar index;
  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : g_flat
      assign slot_sector[index*SECTOR_W+:SECTOR_W] = sector_reg[index];
    end
  endgenerate

  assign slot_dep_clear = ~link_valid_reg & ~resolve_reg;
  assign slot_rel_pend  = rel_reg;
  assign live           = live_reg;
  assign idle           = ~|live_reg;

  // ==========================================================================
  // Free slot choice
  // ==========================================================================
  gk_prio_enc #(
      .N    (SLOTS),
      .IDX_W(SLOT_W)
  ) u_free_enc (
      .in   (~live_reg),
      .valid(free_valid),
      .idx  (alloc_idx)
  );

  // ==========================================================================
  // Record fields
  // ==========================================================================
  wire [FIELD_W-1:0] field_rdata;
  wire               load_nrd;
  wire [ SLOT_W-1:0] pick_slot;

  gk_ram_1r1w #(
      .WIDTH    (FIELD_W),
      .DEPTH    (SLOTS),
      .ADDR_W   (SLOT_W),
      .FLOP_BITS(256)
  ) u_fields (
      .clk  (clk),
      .re   (load_nrd),
      .raddr(pick_slot),
      .rdata(field_rdata),
      .we   (alloc_valid),
      .waddr(alloc_idx),
      .wdata({alloc_part, alloc_poison, alloc_nt_slot})
  );

  wire [        PART_W-1:0] field_part = field_rdata[FIELD_W-1-:PART_W];
  wire [      `GK_SUBS-1:0] field_poison = field_rdata[NT_W+:`GK_SUBS];
  wire [          NT_W-1:0] field_nt_slot = field_rdata[NT_W-1:0];

  // ==========================================================================
  // Read-out choice
  // ==========================================================================
  reg                       nrd_valid_reg;
  reg  [       NEAR_AW-1:0] nrd_addr_reg;
  reg  [`GK_FILL_BUF_W-1:0] nrd_buf_reg;
  reg  [        SLOT_W-1:0] nrd_slot_reg;
  reg                       nrd_nt_reg;

  wire                      pick_valid;
  wire                      sub_valid;
  wire [         SUB_W-1:0] pick_sub;
  wire [         SLOTS-1:0] pick_grant;

  assign load_nrd = (!nrd_valid_reg || nrd_ready) && pick_valid && rdo_buf_valid;

  gk_rr_arb #(
      .N    (SLOTS),
      .IDX_W(SLOT_W)
  ) u_rdo_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (has_todo),
      .advance  (load_nrd),
      .grant    (pick_grant),
      .grant_idx(pick_slot)
  );

  assign pick_valid = |pick_grant;

  gk_prio_enc #(
      .N    (`GK_SUBS),
      .IDX_W(SUB_W)
  ) u_sub_enc (
      .in   (todo_reg[pick_slot]),
      .valid(sub_valid),
      .idx  (pick_sub)
  );

  wire [SECTOR_W-1:0] pick_sector = sector_reg[pick_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      nrd_valid_reg <= 1'b0;
      nrd_addr_reg  <= {NEAR_AW{1'b0}};
      nrd_buf_reg   <= {`GK_FILL_BUF_W{1'b0}};
      nrd_slot_reg  <= {SLOT_W{1'b0}};
      nrd_nt_reg    <= 1'b0;
    end else if (load_nrd) begin
      nrd_valid_reg <= 1'b1;
      nrd_addr_reg  <= {pick_sector[SET_W-1:0], way_reg[pick_slot], pick_sub, 8'd0};
      nrd_buf_reg   <= rdo_buf;
      nrd_slot_reg  <= pick_slot;
      nrd_nt_reg    <= nt_reg[pick_slot];
    end else if (nrd_ready) begin
      nrd_valid_reg <= 1'b0;
    end
  end

  // The RAM is read only on a load, so its output holds with the request.
  // Partition and poison reach the buffer table one cycle after the take.
  assign rdo_take    = load_nrd;
  assign rdo_slot    = pick_slot;
  assign rdo_sub     = pick_sub;
  assign rdo_sector  = pick_sector;
  assign rdo_part    = field_part;
  assign rdo_poison  = field_poison[nrd_addr_reg[8+:SUB_W]];
  assign nrd_valid   = nrd_valid_reg;
  assign nrd_addr    = nrd_addr_reg;
  assign nrd_buf     = nrd_buf_reg;
  assign nrd_nt      = nrd_nt_reg;
  assign nrd_nt_slot = field_nt_slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_rdo_busy[slot] = has_todo[slot] || (nrd_valid_reg && (nrd_slot_reg == slot[SLOT_W-1:0]));
    end
  end

  // ==========================================================================
  // Link resolution
  // ==========================================================================
  // A new record finds the tail of its sector in the cycle after its
  // allocation, when every older record is live in the table whichever
  // bank dispatched it. Its far writes wait until then.
  reg                resolve_valid_reg;
  reg [  SLOT_W-1:0] resolve_idx_reg;
  reg [SECTOR_W-1:0] resolve_sector_reg;
  reg [   SLOTS-1:0] tail_match;
  reg [  SLOT_W-1:0] tail_idx;

  always @(*) begin
    tail_idx = {SLOT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      tail_match[slot] = resolve_valid_reg && live_reg[slot] && tail_reg[slot] &&
          (resolve_idx_reg != slot[SLOT_W-1:0]) && (sector_reg[slot] == resolve_sector_reg);
      if (tail_match[slot]) begin
        tail_idx = tail_idx | slot[SLOT_W-1:0];
      end
    end
  end

  wire link_found = |(tail_match & ~freeing);

  always @(posedge clk) begin
    if (!rst_n) begin
      resolve_valid_reg  <= 1'b0;
      resolve_idx_reg    <= {SLOT_W{1'b0}};
      resolve_sector_reg <= {SECTOR_W{1'b0}};
    end else begin
      resolve_valid_reg <= alloc_valid;
      if (alloc_valid) begin
        resolve_idx_reg    <= alloc_idx;
        resolve_sector_reg <= alloc_sector;
      end
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================
  reg     [`GK_SUBS-1:0] todo_next[0:SLOTS-1];
  reg     [`GK_SUBS-1:0] out_next [0:SLOTS-1];
  reg     [`GK_SUBS-1:0] far_next [0:SLOTS-1];
  reg     [   SLOTS-1:0] rel_next;
  integer                port;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      todo_next[slot] = todo_reg[slot];
      out_next[slot]  = out_reg[slot];
      far_next[slot]  = far_reg[slot];
      rel_next[slot]  = rel_reg[slot] && !slot_rel_clear[slot];

      if (load_nrd && sub_valid && (pick_slot == slot[SLOT_W-1:0])) begin
        todo_next[slot][pick_sub] = 1'b0;
        out_next[slot][pick_sub]  = 1'b1;
      end

      for (port = 0; port < NUM_NP; port = port + 1) begin
        if (rdo_done_valid[port] && (rdo_done_slot[port*SLOT_W+:SLOT_W] == slot[SLOT_W-1:0])) begin
          out_next[slot][rdo_done_sub[port*SUB_W+:SUB_W]] = 1'b0;
          rel_next[slot] = 1'b1;
        end
      end

      if (far_done_valid && (far_done_slot == slot[SLOT_W-1:0])) begin
        far_next[slot][far_done_sub] = 1'b0;
      end

      if (alloc_valid && (alloc_idx == slot[SLOT_W-1:0])) begin
        todo_next[slot] = alloc_mask;
        out_next[slot]  = {`GK_SUBS{1'b0}};
        far_next[slot]  = alloc_mask;
        rel_next[slot]  = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg       <= {SLOTS{1'b0}};
      nt_reg         <= {SLOTS{1'b0}};
      rel_reg        <= {SLOTS{1'b0}};
      tail_reg       <= {SLOTS{1'b0}};
      link_valid_reg <= {SLOTS{1'b0}};
      resolve_reg    <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        todo_reg[slot] <= {`GK_SUBS{1'b0}};
        out_reg[slot]  <= {`GK_SUBS{1'b0}};
        far_reg[slot]  <= {`GK_SUBS{1'b0}};
        link_reg[slot] <= {SLOT_W{1'b0}};
      end
    end else begin
      rel_reg <= rel_next;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        todo_reg[slot] <= todo_next[slot];
        out_reg[slot]  <= out_next[slot];
        far_reg[slot]  <= far_next[slot];

        if (link_valid_reg[slot] && freeing[link_reg[slot]]) begin
          link_valid_reg[slot] <= 1'b0;
        end
        if (tail_match[slot]) begin
          tail_reg[slot] <= 1'b0;
        end
        if (resolve_valid_reg && (resolve_idx_reg == slot[SLOT_W-1:0])) begin
          resolve_reg[slot]    <= 1'b0;
          link_valid_reg[slot] <= link_found;
          link_reg[slot]       <= tail_idx;
        end

        if (freeing[slot]) begin
          live_reg[slot] <= 1'b0;
          tail_reg[slot] <= 1'b0;
        end
        if (alloc_valid && (alloc_idx == slot[SLOT_W-1:0])) begin
          live_reg[slot]       <= 1'b1;
          nt_reg[slot]         <= alloc_nt;
          tail_reg[slot]       <= 1'b1;
          link_valid_reg[slot] <= 1'b0;
          resolve_reg[slot]    <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      sector_reg[alloc_idx] <= alloc_sector;
      way_reg[alloc_idx]    <= alloc_way;
    end
  end

  // ==========================================================================
  // Hazard compares
  // ==========================================================================
  // Far pending covers a subsector from allocation until its far write is
  // acknowledged, so a refetch waits for the newest data to reach far
  // memory. An entry that waits on this holds a set of its own bank, so each
  // slot is compared only with the queue entries of its sector's bank.
  integer                       place;
  reg     [         BANK_W-1:0] slot_bank;
  reg     [SECTOR_W-BANK_W-1:0] entry_upper;
  reg     [          SUB_W-1:0] entry_sub;
  always @(*) begin
    entry_raw = {BANKS * DEPTH{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_bank = sector_reg[slot][BANK_W-1:0];
      for (place = 0; place < DEPTH; place = place + 1) begin
        entry_upper = entry_ssaddr[(slot_bank*DEPTH+place)*`GK_SSADDR_W+SUB_W+BANK_W+:SECTOR_W-BANK_W];
        entry_sub = entry_ssaddr[(slot_bank*DEPTH+place)*`GK_SSADDR_W+:SUB_W];
        if (live_reg[slot] && (sector_reg[slot][SECTOR_W-1:BANK_W] == entry_upper) &&
            far_reg[slot][entry_sub]) begin
          entry_raw[slot_bank*DEPTH+place] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Record search
  // ==========================================================================
  // A read-out from the NT buffer holds no near location. A bank searches
  // only sets of its own, so each record is compared with the search of its
  // set's bank alone.
  integer                bank;
  reg     [`GK_SUBS-1:0] near_busy;
  reg     [    WAYS-1:0] way_bit;
  reg     [  BANK_W-1:0] record_bank;
  reg                    record_hit;
  reg                    record_sub_hit;
  always @(*) begin
    busy_ways = {BANKS * WAYS{1'b0}};
    busy_sub  = {BANKS * WAYS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      near_busy = todo_reg[slot] | out_reg[slot];
      way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << way_reg[slot];
      record_bank = sector_reg[slot][BANK_W-1:0];
      record_hit = live_reg[slot] && !nt_reg[slot] && (near_busy != {`GK_SUBS{1'b0}}) &&
          (sector_reg[slot][SET_W-1:0] == srch_set[record_bank*SET_W+:SET_W]);
      record_sub_hit = record_hit && near_busy[srch_sub[record_bank*SUB_W+:SUB_W]];
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (record_bank == bank[BANK_W-1:0]) begin
          if (record_hit) begin
            busy_ways[bank*WAYS+:WAYS] = busy_ways[bank*WAYS+:WAYS] | way_bit;
          end
          if (record_sub_hit) begin
            busy_sub[bank*WAYS+:WAYS] = busy_sub[bank*WAYS+:WAYS] | way_bit;
          end
        end
      end
    end
  end

endmodule
