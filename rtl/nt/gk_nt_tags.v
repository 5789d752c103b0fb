// ============================================================================
// gk_nt_tags.v : NT buffer entry state, probes and replacement
// ============================================================================
`include "gk_defs.vh"

module gk_nt_tags #(
    parameter ENTRIES = `GK_NT_ENTRIES,
    parameter SLOT_W  = `GK_NT_W,
    parameter BANKS   = `GK_BANKS,
    parameter ENTRY_W = `GK_TRK_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Probes at T4, answered in the same cycle
    // ------------------------------------------------------------------------
    input  wire [BANKS*`GK_SSADDR_W-1:0] probe_ssaddr,
    output wire [             BANKS-1:0] probe_match,
    output wire [      BANKS*SLOT_W-1:0] probe_slot,
    output wire [             BANKS-1:0] probe_sector_match,
    output wire [      BANKS*SLOT_W-1:0] probe_sector_slot,

    // ------------------------------------------------------------------------
    // Entry state seen at T5
    // ------------------------------------------------------------------------
    output wire [ENTRIES-1:0] state_valid,
    output wire [ENTRIES-1:0] state_busy,
    output wire [ENTRIES-1:0] state_changed,
    output wire [ENTRIES-1:0] state_poison,

    // ------------------------------------------------------------------------
    // Lookups at T5: matches, hits taken and fill requests
    // ------------------------------------------------------------------------
    input  wire [             BANKS-1:0] t5_match,
    input  wire [      BANKS*SLOT_W-1:0] t5_slot,
    input  wire [             BANKS-1:0] take_valid,
    input  wire [             BANKS-1:0] take_write,
    input  wire [             BANKS-1:0] take_full,
    input  wire [     BANKS*ENTRY_W-1:0] take_entry,
    input  wire [             BANKS-1:0] fill_req,
    input  wire [BANKS*`GK_SSADDR_W-1:0] fill_ssaddr,
    input  wire [  BANKS*`GK_PART_W-1:0] fill_part,
    input  wire [             BANKS-1:0] fill_write,
    output reg  [             BANKS-1:0] fill_grant,
    output wire [            SLOT_W-1:0] grant_slot,
    output wire                          grant_wb,
    output wire [      `GK_SSADDR_W-1:0] grant_wb_ssaddr,
    output wire                          grant_wb_poison,

    // ------------------------------------------------------------------------
    // Visits of one entry per bank at T5: maintenance, or the write-back of
    // a buffered subsector before its sector is installed
    // ------------------------------------------------------------------------
    input  wire [      BANKS*SLOT_W-1:0] maint_slot,
    input  wire [             BANKS-1:0] maint_visit,
    output reg  [             BANKS-1:0] maint_valid,
    output reg  [BANKS*`GK_SSADDR_W-1:0] maint_ssaddr,
    output reg  [  BANKS*`GK_PART_W-1:0] maint_part,
    output reg  [             BANKS-1:0] maint_dirty,
    output reg  [             BANKS-1:0] maint_poison,
    output reg  [             BANKS-1:0] maint_busy,
    input  wire [             BANKS-1:0] maint_take,
    input  wire [             BANKS-1:0] maint_clean,
    input  wire [             BANKS-1:0] maint_inval,

    // ------------------------------------------------------------------------
    // Completions
    // ------------------------------------------------------------------------
    input wire               done_valid,
    input wire [ENTRY_W-1:0] done_entry,
    input wire               rdo_done_valid,
    input wire [ SLOT_W-1:0] rdo_done_slot,

    // ------------------------------------------------------------------------
    // Far data of a fill that arrived with an error or poison
    // ------------------------------------------------------------------------
    input wire              poison_valid,
    input wire [SLOT_W-1:0] poison_slot,

    // ------------------------------------------------------------------------
    // Hint of a displaced sector, to the bank of its set
    // ------------------------------------------------------------------------
    output reg                     hint_valid,
    output reg  [`GK_SECTOR_W-1:0] hint_sector,
    output reg  [  `GK_PART_W-1:0] hint_part,
    input  wire [       BANKS-1:0] hint_ready,

    output wire idle
);

  localparam SSADDR_W = `GK_SSADDR_W;
  localparam PART_W = `GK_PART_W;
  localparam [SLOT_W-1:0] SLOT_NONE = {SLOT_W{1'b0}};

  integer slot;
  integer bank;

  // ==========================================================================
  // Entries
  // ==========================================================================
  // An entry displaced or cleaned with dirty or poisoned data keeps its old
  // address while leave_reg is set, so lookups of that subsector see it busy
  // until the read-out has taken the data and its write-back record guards
  // far memory. The state it takes afterwards waits in the new_* fields, and
  // the address of a displacing fill waits in a move entry.
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] dirty_reg;
  reg [ENTRIES-1:0] poison_reg;
  reg [ENTRIES-1:0] pin_reg;
  reg [ENTRIES-1:0] leave_reg;
  reg [ENTRIES-1:0] changed_reg;
  reg [ENTRIES-1:0] new_valid_reg;
  reg [ENTRIES-1:0] new_dirty_reg;
  reg [ENTRIES-1:0] new_poison_reg;
  reg [SSADDR_W-1:0] addr_reg[0:ENTRIES-1];
  reg [PART_W-1:0] part_reg[0:ENTRIES-1];
  reg [ENTRY_W-1:0] owner_reg[0:ENTRIES-1];
  wire [ENTRIES-1:0] use_pending;
  wire use_full;

  assign state_valid   = valid_reg;
  assign state_busy    = pin_reg | leave_reg | use_pending | {ENTRIES{use_full}};
  assign state_changed = changed_reg;
  assign state_poison  = poison_reg;
  assign idle          = ~|(pin_reg | leave_reg | use_pending);

  // ==========================================================================
  // Moves
  // ==========================================================================
  // A fill that displaces a dirty or poisoned entry parks its subsector
  // here until the read-out ends. The grant of such a victim waits while
  // every move entry is in use.
  localparam MOVES = 4;

  reg     [   MOVES-1:0] move_valid_reg;
  reg     [  SLOT_W-1:0] move_slot_reg               [0:MOVES-1];
  reg     [SSADDR_W-1:0] move_addr_reg               [0:MOVES-1];
  reg     [  PART_W-1:0] move_part_reg               [0:MOVES-1];
  reg     [   MOVES-1:0] move_free_pick;
  reg     [   MOVES-1:0] move_done;
  reg     [SSADDR_W-1:0] move_done_addr;
  reg     [  PART_W-1:0] move_done_part;
  integer                move;

  wire                   move_full = &move_valid_reg;

  always @(*) begin
    move_free_pick = {MOVES{1'b0}};
    for (move = MOVES - 1; move >= 0; move = move - 1) begin
      if (!move_valid_reg[move]) begin
        move_free_pick = {MOVES{1'b0}};
        move_free_pick[move] = 1'b1;
      end
    end
  end

  always @(*) begin
    move_done_addr = {SSADDR_W{1'b0}};
    move_done_part = {PART_W{1'b0}};
    for (move = 0; move < MOVES; move = move + 1) begin
      move_done[move] = rdo_done_valid && move_valid_reg[move] &&
          (move_slot_reg[move] == rdo_done_slot);
      if (move_done[move]) begin
        move_done_addr = move_done_addr | move_addr_reg[move];
        move_done_part = move_done_part | move_part_reg[move];
      end
    end
  end

  // ==========================================================================
  // Probes
  // ==========================================================================
  // A leaving entry also answers for the subsector that will take it, so a
  // lookup of that subsector sees it busy instead of placing a second copy
  // while the old data is read out. The sector match finds the buffered
  // subsectors of a sector about to be installed in the main array.
  localparam SUB_W = `GK_SUB_W;

  reg [BANKS*ENTRIES-1:0] probe_hits;
  reg [BANKS*ENTRIES-1:0] sector_hits;
  reg [  BANKS*MOVES-1:0] move_hits;
  reg [  BANKS*MOVES-1:0] move_sector_hits;
  reg [     SSADDR_W-1:0] probe_addr;
  reg                     same_sector;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      probe_addr = probe_ssaddr[bank*SSADDR_W+:SSADDR_W];
      for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
        same_sector = valid_reg[slot] &&
            (addr_reg[slot][SSADDR_W-1:SUB_W] == probe_addr[SSADDR_W-1:SUB_W]);
        sector_hits[bank*ENTRIES+slot] = same_sector;
        probe_hits[bank*ENTRIES+slot] = same_sector &&
            (addr_reg[slot][SUB_W-1:0] == probe_addr[SUB_W-1:0]);
      end
      for (move = 0; move < MOVES; move = move + 1) begin
        same_sector = move_valid_reg[move] &&
            (move_addr_reg[move][SSADDR_W-1:SUB_W] == probe_addr[SSADDR_W-1:SUB_W]);
        move_sector_hits[bank*MOVES+move] = same_sector;
        move_hits[bank*MOVES+move] = same_sector &&
            (move_addr_reg[move][SUB_W-1:0] == probe_addr[SUB_W-1:0]);
      end
    end
  end

  // A subsector is held by at most one entry or move entry, so its slot is
  // the OR of the matching slot numbers. The sector match takes the lowest
  // matching entry, and a move entry only when no entry matches.
  genvar gbank;
  generate
    for (gbank = 0; gbank < BANKS; gbank = gbank + 1) begin : g_probe
      wire              entry_sector_match;
      wire [SLOT_W-1:0] entry_sector_slot;

      gk_prio_enc #(
          .N    (ENTRIES),
          .IDX_W(SLOT_W)
      ) u_sector_enc (
          .in   (sector_hits[gbank*ENTRIES+:ENTRIES]),
          .valid(entry_sector_match),
          .idx  (entry_sector_slot)
      );

      reg                  moved_sector_match;
      reg     [SLOT_W-1:0] moved_sector_slot;
      reg     [SLOT_W-1:0] hit_slot;
      integer              pick;
      integer              index;

      always @(*) begin
        hit_slot = SLOT_NONE;
        for (index = 0; index < ENTRIES; index = index + 1) begin
          if (probe_hits[gbank*ENTRIES+index]) begin
            hit_slot = hit_slot | index[SLOT_W-1:0];
          end
        end
        for (pick = 0; pick < MOVES; pick = pick + 1) begin
          if (move_hits[gbank*MOVES+pick]) begin
            hit_slot = hit_slot | move_slot_reg[pick];
          end
        end
      end

      always @(*) begin
        moved_sector_match = 1'b0;
        moved_sector_slot  = SLOT_NONE;
        for (pick = MOVES - 1; pick >= 0; pick = pick - 1) begin
          if (move_sector_hits[gbank*MOVES+pick]) begin
            moved_sector_match = 1'b1;
            moved_sector_slot  = move_slot_reg[pick];
          end
        end
      end

      assign probe_slot[gbank*SLOT_W+:SLOT_W] = hit_slot;
      assign probe_sector_slot[gbank*SLOT_W+:SLOT_W] = entry_sector_match ? entry_sector_slot :
          moved_sector_slot;

      assign probe_match[gbank] = |{probe_hits[gbank*ENTRIES+:ENTRIES], move_hits[gbank*MOVES+:MOVES]};
      assign probe_sector_match[gbank] = entry_sector_match || moved_sector_match;
    end
  endgenerate

  // ==========================================================================
  // Replacement candidates for the next cycle
  // ==========================================================================
  // Both candidates are chosen from registered state only. The first is the
  // best entry now, the second the best other than this cycle's candidate,
  // which a grant takes. granted_reg selects between them in the next cycle,
  // so neither a visit nor a grant reaches the choice in the same cycle. An
  // entry taken, matched or visited this cycle is pinned, leaving or changed
  // in the next, and the grant then waits a cycle for a fresh candidate.
  reg                oldest_valid_reg;
  reg  [ SLOT_W-1:0] oldest_slot_reg;
  reg                other_valid_reg;
  reg  [ SLOT_W-1:0] other_slot_reg;
  reg                granted_reg;
  reg                granted;
  wire [ENTRIES-1:0] one_hot = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  wire               cand_valid = granted_reg ? other_valid_reg : oldest_valid_reg;
  wire [ SLOT_W-1:0] cand_slot = granted_reg ? other_slot_reg : oldest_slot_reg;
  wire [ENTRIES-1:0] cand_onehot = one_hot << cand_slot;

  wire [ENTRIES-1:0] open_vec = ~pin_reg & ~leave_reg & ~use_pending;
  wire [ENTRIES-1:0] free_vec = ~valid_reg & open_vec;
  wire [ENTRIES-1:0] lru_vec = valid_reg & open_vec;
  wire               free_found;
  wire [ SLOT_W-1:0] free_slot;
  wire               free_other_found;
  wire [ SLOT_W-1:0] free_other_slot;
  wire               lru_found;
  wire [ SLOT_W-1:0] lru_slot;
  wire               lru_other_found;
  wire [ SLOT_W-1:0] lru_other_slot;

  gk_prio_enc #(
      .N    (ENTRIES),
      .IDX_W(SLOT_W)
  ) u_free (
      .in   (free_vec),
      .valid(free_found),
      .idx  (free_slot)
  );

  gk_prio_enc #(
      .N    (ENTRIES),
      .IDX_W(SLOT_W)
  ) u_free_other (
      .in   (free_vec & ~cand_onehot),
      .valid(free_other_found),
      .idx  (free_other_slot)
  );

  reg [       BANKS-1:0] use_valid;
  reg [BANKS*SLOT_W-1:0] use_slot;

  gk_nt_lru #(
      .ENTRIES(ENTRIES),
      .SLOT_W (SLOT_W),
      .USES   (BANKS)
  ) u_lru (
      .clk         (clk),
      .rst_n       (rst_n),
      .use_valid   (use_valid),
      .use_slot    (use_slot),
      .use_pending (use_pending),
      .use_full    (use_full),
      .candidates  (lru_vec),
      .exclude_slot(cand_slot),
      .oldest_valid(lru_found),
      .oldest_slot (lru_slot),
      .other_valid (lru_other_found),
      .other_slot  (lru_other_slot)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_valid_reg <= 1'b0;
      oldest_slot_reg  <= SLOT_NONE;
      other_valid_reg  <= 1'b0;
      other_slot_reg   <= SLOT_NONE;
      granted_reg      <= 1'b0;
    end else begin
      oldest_valid_reg <= free_found || lru_found;
      oldest_slot_reg  <= free_found ? free_slot : lru_slot;
      other_valid_reg  <= free_other_found || lru_other_found;
      other_slot_reg   <= free_other_found ? free_other_slot : lru_other_slot;
      granted_reg      <= granted;
    end
  end

  // ==========================================================================
  // Grant
  // ==========================================================================
  // One fill per cycle is given the candidate, in rotating bank order. A
  // candidate that a lookup in T5 has matched is kept for that lookup, and
  // one taken by a visit is withheld. A visit that takes nothing must not
  // block, or a lookup that wants an NT fill and finds its own sector in
  // the LRU entry would replay forever. A valid candidate is withheld while
  // any bank's hint queue lacks room, so its displacement hint is never
  // dropped, and a dirty one while no move entry is free. Nothing is granted
  // while the LRU use queue is full.
  wire victim_dirty = valid_reg[cand_slot] && (dirty_reg[cand_slot] || poison_reg[cand_slot]);

  reg [`GK_BANK_W-1:0] rotate_reg;
  reg cand_blocked;
  reg [`GK_BANK_W-1:0] grant_bank;
  reg [`GK_BANK_W-1:0] scan;

  always @(*) begin
    cand_blocked = !cand_valid || pin_reg[cand_slot] || leave_reg[cand_slot] ||
        use_pending[cand_slot] || use_full || (valid_reg[cand_slot] && !(&hint_ready)) ||
        (victim_dirty && move_full);
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (t5_match[bank] && (t5_slot[bank*SLOT_W+:SLOT_W] == cand_slot)) begin
        cand_blocked = 1'b1;
      end
      if (maint_take[bank] && (maint_slot[bank*SLOT_W+:SLOT_W] == cand_slot)) begin
        cand_blocked = 1'b1;
      end
    end
    granted    = 1'b0;
    grant_bank = rotate_reg;
    fill_grant = {BANKS{1'b0}};
    for (bank = BANKS - 1; bank >= 0; bank = bank - 1) begin
      scan = rotate_reg + bank[`GK_BANK_W-1:0];
      if (fill_req[scan] && !cand_blocked) begin
        granted    = 1'b1;
        grant_bank = scan;
      end
    end
    if (granted) begin
      fill_grant[grant_bank] = 1'b1;
    end
  end

  assign grant_slot      = cand_slot;
  assign grant_wb        = victim_dirty;
  assign grant_wb_ssaddr = addr_reg[cand_slot];
  assign grant_wb_poison = poison_reg[cand_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      rotate_reg <= {`GK_BANK_W{1'b0}};
    end else if (granted) begin
      rotate_reg <= grant_bank + 1'b1;
    end
  end

  // ==========================================================================
  // LRU uses
  // ==========================================================================
  // A bank either takes a hit or is granted a fill in one cycle, never both.
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      use_valid[bank] = take_valid[bank] || fill_grant[bank];
      use_slot[bank*SLOT_W+:SLOT_W] = fill_grant[bank] ? cand_slot : t5_slot[bank*SLOT_W+:SLOT_W];
    end
  end

  // ==========================================================================
  // Visit view
  // ==========================================================================
  // Only bank 0 visits for maintenance and a bank writes back only entries of
  // its own sets, so a lower bank wins when two visits name one entry. The
  // other banks visit only the entry that their last probe found by sector,
  // so their view takes the sector from that probe and only the subsector
  // and partition from the entry. An entry whose address changed since the
  // probe is pinned, leaving or just changed, and the visit sees it busy.
  reg     [        SLOT_W-1:0] view_slot;
  reg     [BANKS*SSADDR_W-1:0] probed_reg;
  integer                      other;

  always @(posedge clk) begin
    probed_reg <= probe_ssaddr;
  end

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      view_slot = maint_slot[bank*SLOT_W+:SLOT_W];
      maint_valid[bank] = valid_reg[view_slot];
      if (bank == 0) begin
        maint_ssaddr[bank*SSADDR_W+:SSADDR_W] = addr_reg[view_slot];
      end else begin
        maint_ssaddr[bank*SSADDR_W+:SSADDR_W] = {
          probed_reg[bank*SSADDR_W+SUB_W+:SSADDR_W-SUB_W], addr_reg[view_slot][SUB_W-1:0]
        };
      end
      maint_part[bank*PART_W+:PART_W] = part_reg[view_slot];
      maint_dirty[bank] = dirty_reg[view_slot];
      maint_poison[bank] = poison_reg[view_slot];
      maint_busy[bank] = pin_reg[view_slot] || leave_reg[view_slot] || changed_reg[view_slot];
      for (other = 0; other < bank; other = other + 1) begin
        if (maint_visit[other] && (maint_slot[other*SLOT_W+:SLOT_W] == view_slot)) begin
          maint_busy[bank] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  wire [BANKS-1:0] maint_wb = maint_dirty | maint_poison;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {ENTRIES{1'b0}};
      dirty_reg      <= {ENTRIES{1'b0}};
      poison_reg     <= {ENTRIES{1'b0}};
      pin_reg        <= {ENTRIES{1'b0}};
      leave_reg      <= {ENTRIES{1'b0}};
      changed_reg    <= {ENTRIES{1'b0}};
      new_valid_reg  <= {ENTRIES{1'b0}};
      new_dirty_reg  <= {ENTRIES{1'b0}};
      new_poison_reg <= {ENTRIES{1'b0}};
    end else begin
      changed_reg <= {ENTRIES{1'b0}};

      // Accesses done
      for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
        if (done_valid && pin_reg[slot] && (owner_reg[slot] == done_entry)) begin
          pin_reg[slot] <= 1'b0;
        end
      end

      // Read-out of a leaving entry finished. A probe of either address stays
      // good: the fill that takes the entry still pins it, and a cleaned
      // entry keeps its address.
      if (rdo_done_valid && leave_reg[rdo_done_slot]) begin
        leave_reg[rdo_done_slot]  <= 1'b0;
        valid_reg[rdo_done_slot]  <= new_valid_reg[rdo_done_slot];
        dirty_reg[rdo_done_slot]  <= new_dirty_reg[rdo_done_slot];
        poison_reg[rdo_done_slot] <= new_poison_reg[rdo_done_slot];
      end

      // Hits
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (take_valid[bank]) begin
          pin_reg[t5_slot[bank*SLOT_W+:SLOT_W]] <= 1'b1;
          if (take_write[bank]) begin
            dirty_reg[t5_slot[bank*SLOT_W+:SLOT_W]] <= 1'b1;
          end
          if (take_write[bank] && take_full[bank]) begin
            poison_reg[t5_slot[bank*SLOT_W+:SLOT_W]] <= 1'b0;
          end
        end
      end

      // Fill
      if (granted) begin
        pin_reg[cand_slot] <= 1'b1;
        if (victim_dirty) begin
          leave_reg[cand_slot]      <= 1'b1;
          new_valid_reg[cand_slot]  <= 1'b1;
          new_dirty_reg[cand_slot]  <= fill_write[grant_bank];
          new_poison_reg[cand_slot] <= 1'b0;
        end else begin
          valid_reg[cand_slot]   <= 1'b1;
          dirty_reg[cand_slot]   <= fill_write[grant_bank];
          poison_reg[cand_slot]  <= 1'b0;
          changed_reg[cand_slot] <= 1'b1;
        end
      end

      // Visits
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (maint_take[bank]) begin
          if (maint_clean[bank] && maint_wb[bank]) begin
            leave_reg[maint_slot[bank*SLOT_W+:SLOT_W]] <= 1'b1;
            new_valid_reg[maint_slot[bank*SLOT_W+:SLOT_W]]  <= !maint_inval[bank] &&
                !maint_poison[bank];
            new_dirty_reg[maint_slot[bank*SLOT_W+:SLOT_W]] <= 1'b0;
            new_poison_reg[maint_slot[bank*SLOT_W+:SLOT_W]] <= 1'b0;
          end else if (maint_inval[bank]) begin
            valid_reg[maint_slot[bank*SLOT_W+:SLOT_W]]   <= 1'b0;
            changed_reg[maint_slot[bank*SLOT_W+:SLOT_W]] <= 1'b1;
          end
        end
      end

      // A fill that lost its far data leaves its entry poisoned, as the tag
      // fix-up does for a way. The fill pins the entry until it is done, so
      // the slot cannot have been granted again.
      if (poison_valid) begin
        if (leave_reg[poison_slot] && !(rdo_done_valid && (rdo_done_slot == poison_slot))) begin
          new_poison_reg[poison_slot] <= 1'b1;
        end else begin
          poison_reg[poison_slot] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (|move_done) begin
      addr_reg[rdo_done_slot] <= move_done_addr;
      part_reg[rdo_done_slot] <= move_done_part;
    end
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (take_valid[bank]) begin
        owner_reg[t5_slot[bank*SLOT_W+:SLOT_W]] <= take_entry[bank*ENTRY_W+:ENTRY_W];
      end
    end
    if (granted) begin
      owner_reg[cand_slot] <= take_entry[grant_bank*ENTRY_W+:ENTRY_W];
      if (!victim_dirty) begin
        addr_reg[cand_slot] <= fill_ssaddr[grant_bank*SSADDR_W+:SSADDR_W];
        part_reg[cand_slot] <= fill_part[grant_bank*PART_W+:PART_W];
      end
    end
  end

  // A move entry is taken by a displacing grant and freed when the read-out
  // of its slot ends
  always @(posedge clk) begin
    if (!rst_n) begin
      move_valid_reg <= {MOVES{1'b0}};
    end else begin
      for (move = 0; move < MOVES; move = move + 1) begin
        if (move_done[move]) begin
          move_valid_reg[move] <= 1'b0;
        end
        if (granted && victim_dirty && move_free_pick[move]) begin
          move_valid_reg[move] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (move = 0; move < MOVES; move = move + 1) begin
      if (granted && victim_dirty && move_free_pick[move]) begin
        move_slot_reg[move] <= cand_slot;
        move_addr_reg[move] <= fill_ssaddr[grant_bank*SSADDR_W+:SSADDR_W];
        move_part_reg[move] <= fill_part[grant_bank*PART_W+:PART_W];
      end
    end
  end

  // ==========================================================================
  // Displaced hint
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      hint_valid <= 1'b0;
    end else begin
      hint_valid <= granted && valid_reg[cand_slot];
    end
  end

  always @(posedge clk) begin
    hint_sector <= addr_reg[cand_slot][`GK_SUB_W+:`GK_SECTOR_W];
    hint_part   <= part_reg[cand_slot];
  end

endmodule
