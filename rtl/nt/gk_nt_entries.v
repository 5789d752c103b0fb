// ============================================================================
// gk_nt_entries.v : NT entry state, replacement choice and grant
// ============================================================================
`include "gk_defs.vh"

module gk_nt_entries #(
    parameter ENTRIES = `GK_NT_ENTRIES,
    parameter SLOT_W  = `GK_NT_W,
    parameter BANKS   = `GK_BANKS,
    parameter ENTRY_W = `GK_TRK_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Entry state
    // ------------------------------------------------------------------------
    output wire [ENTRIES-1:0] entry_valid,
    output wire [ENTRIES-1:0] entry_dirty,
    output wire [ENTRIES-1:0] entry_poison,
    output wire [ENTRIES-1:0] entry_pin,
    output wire [ENTRIES-1:0] entry_leave,
    output wire [ENTRIES-1:0] entry_changed,
    output wire [ENTRIES-1:0] entry_busy,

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
    // The granted fill, for the compare keys and the payload copies
    // ------------------------------------------------------------------------
    output wire                    grant_valid,
    output wire [`GK_SSADDR_W-1:0] grant_ssaddr,
    output wire [  `GK_PART_W-1:0] grant_part,

    // ------------------------------------------------------------------------
    // Probes of the leaving table at T4
    // ------------------------------------------------------------------------
    input  wire [BANKS*`GK_SSADDR_W-1:0] probe_ssaddr,
    output wire [             BANKS-1:0] leaving_match,
    output wire [      BANKS*SLOT_W-1:0] leaving_slot,
    output wire [             BANKS-1:0] leaving_sector_match,
    output wire [      BANKS*SLOT_W-1:0] leaving_sector_slot,

    // ------------------------------------------------------------------------
    // Visits at T5 and the walk hold
    // ------------------------------------------------------------------------
    input  wire [BANKS*SLOT_W-1:0] maint_slot,
    input  wire                    maint_visit0,
    input  wire                    maint_valid0,
    input  wire [       BANKS-1:0] maint_dirty,
    input  wire [       BANKS-1:0] maint_poison,
    input  wire [       BANKS-1:0] maint_take,
    input  wire [       BANKS-1:0] maint_clean,
    input  wire [       BANKS-1:0] maint_inval,
    output wire                    walk_visit,
    output wire                    hold_valid,
    output wire [      SLOT_W-1:0] hold_slot,

    // ------------------------------------------------------------------------
    // Completions
    // ------------------------------------------------------------------------
    input wire               done_valid,
    input wire [ENTRY_W-1:0] done_entry,
    input wire               rdo_done_valid,
    input wire [ SLOT_W-1:0] rdo_done_slot,
    input wire               written_valid,
    input wire [ SLOT_W-1:0] written_slot,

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

  integer               slot;
  integer               bank;

  // ==========================================================================
  // Entries
  // ==========================================================================
  // An entry displaced or cleaned with dirty or poisoned data sets leave_reg
  // until its read-out ends, and the state it takes afterwards waits in the
  // new_* fields. A displaced entry takes the address of the incoming
  // subsector at once and its old address moves to the leaving table, so
  // lookups of either subsector see the entry busy until the read-out has
  // taken the data and its write-back record guards far memory. The compare
  // keys of the entries are kept in gk_nt_match.
  reg     [ENTRIES-1:0] valid_reg;
  reg     [ENTRIES-1:0] dirty_reg;
  reg     [ENTRIES-1:0] poison_reg;
  reg     [ENTRIES-1:0] pin_reg;
  reg     [ENTRIES-1:0] fill_pin_reg;
  reg     [ENTRIES-1:0] leave_reg;
  reg     [ENTRIES-1:0] changed_reg;
  reg     [ENTRIES-1:0] new_valid_reg;
  reg     [ENTRIES-1:0] new_dirty_reg;
  reg     [ENTRIES-1:0] new_poison_reg;
  reg     [ENTRY_W-1:0] owner_reg      [0:ENTRIES-1];
  wire    [ENTRIES-1:0] use_pending;
  wire                  use_full;

  wire    [ENTRIES-1:0] hold_hot;

  assign entry_valid   = valid_reg;
  assign entry_dirty   = dirty_reg;
  assign entry_poison  = poison_reg;
  assign entry_pin     = pin_reg;
  assign entry_leave   = leave_reg;
  assign entry_changed = changed_reg;
  assign entry_busy    = pin_reg | leave_reg | use_pending | hold_hot | {ENTRIES{use_full}};
  assign idle          = ~|(pin_reg | leave_reg | use_pending);

  // ==========================================================================
  // Leaving table
  // ==========================================================================
  // The old subsector of a displaced dirty or poisoned entry, held until the
  // read-out of its slot ends. The grant of such a victim waits while every
  // table entry is in use.
  localparam LEAVING = 4;
  localparam SUB_W = `GK_SUB_W;

  reg     [ LEAVING-1:0] leaving_valid_reg;
  reg     [  SLOT_W-1:0] leaving_slot_reg                  [0:LEAVING-1];
  reg     [SSADDR_W-1:0] leaving_addr_reg                  [0:LEAVING-1];
  reg     [ LEAVING-1:0] leaving_free_pick;
  reg     [ LEAVING-1:0] leaving_done;
  integer                leaving;

  wire                   leaving_full = &leaving_valid_reg;

  always @(*) begin
    leaving_free_pick = {LEAVING{1'b0}};
    for (leaving = LEAVING - 1; leaving >= 0; leaving = leaving - 1) begin
      if (!leaving_valid_reg[leaving]) begin
        leaving_free_pick = {LEAVING{1'b0}};
        leaving_free_pick[leaving] = 1'b1;
      end
    end
    for (leaving = 0; leaving < LEAVING; leaving = leaving + 1) begin
      leaving_done[leaving] = rdo_done_valid && leaving_valid_reg[leaving] &&
          (leaving_slot_reg[leaving] == rdo_done_slot);
    end
  end

  // Probes of the old subsectors, answered in the same cycle
  reg [BANKS*LEAVING-1:0] leaving_hits;
  reg [BANKS*LEAVING-1:0] leaving_sector_hits;
  reg [     SSADDR_W-1:0] probe_addr;
  reg                     same_sector;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      probe_addr = probe_ssaddr[bank*SSADDR_W+:SSADDR_W];
      for (leaving = 0; leaving < LEAVING; leaving = leaving + 1) begin
        same_sector = leaving_valid_reg[leaving] &&
            (leaving_addr_reg[leaving][SSADDR_W-1:SUB_W] == probe_addr[SSADDR_W-1:SUB_W]);
        leaving_sector_hits[bank*LEAVING+leaving] = same_sector;
        leaving_hits[bank*LEAVING+leaving] = same_sector &&
            (leaving_addr_reg[leaving][SUB_W-1:0] == probe_addr[SUB_W-1:0]);
      end
    end
  end

  genvar gbank;
  generate
    for (gbank = 0; gbank < BANKS; gbank = gbank + 1) begin : g_probe
      reg                  left_sector_match;
      reg     [SLOT_W-1:0] left_sector_slot;
      reg     [SLOT_W-1:0] hit_slot;
      integer              pick;

      always @(*) begin
        hit_slot = SLOT_NONE;
        for (pick = 0; pick < LEAVING; pick = pick + 1) begin
          if (leaving_hits[gbank*LEAVING+pick]) begin
            hit_slot = hit_slot | leaving_slot_reg[pick];
          end
        end
      end

      always @(*) begin
        left_sector_match = 1'b0;
        left_sector_slot  = SLOT_NONE;
        for (pick = LEAVING - 1; pick >= 0; pick = pick - 1) begin
          if (leaving_sector_hits[gbank*LEAVING+pick]) begin
            left_sector_match = 1'b1;
            left_sector_slot  = leaving_slot_reg[pick];
          end
        end
      end

      assign leaving_match[gbank] = |leaving_hits[gbank*LEAVING+:LEAVING];
      assign leaving_slot[gbank*SLOT_W+:SLOT_W] = hit_slot;
      assign leaving_sector_match[gbank] = left_sector_match;
      assign leaving_sector_slot[gbank*SLOT_W+:SLOT_W] = left_sector_slot;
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
  //
  // One rank tree serves both: it leaves the current candidate out, and the
  // first candidate is the better of its result and the current candidate,
  // whose rank is carried along in cand_rank. A candidate chosen as a free
  // entry carries no rank, because an invalid entry becomes valid only
  // through a grant, which pins it.
  reg                        oldest_valid_reg;
  reg  [         SLOT_W-1:0] oldest_slot_reg;
  reg  [         SLOT_W-1:0] oldest_rank_reg;
  reg                        other_valid_reg;
  reg  [         SLOT_W-1:0] other_slot_reg;
  reg  [         SLOT_W-1:0] other_rank_reg;
  reg                        granted_reg;
  reg                        granted;
  wire [        ENTRIES-1:0] one_hot = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  wire                       cand_valid = granted_reg ? other_valid_reg : oldest_valid_reg;
  wire [         SLOT_W-1:0] cand_slot = granted_reg ? other_slot_reg : oldest_slot_reg;
  wire [         SLOT_W-1:0] cand_rank = granted_reg ? other_rank_reg : oldest_rank_reg;
  wire [        ENTRIES-1:0] cand_onehot = cand_valid ? (one_hot << cand_slot) : {ENTRIES{1'b0}};
  wire [SSADDR_W+PART_W-1:0] victim_payload;

  wire [        ENTRIES-1:0] open_vec = ~pin_reg & ~leave_reg & ~use_pending & ~hold_hot;
  wire [        ENTRIES-1:0] free_vec = ~valid_reg & open_vec;
  wire [        ENTRIES-1:0] lru_vec = valid_reg & open_vec;
  wire                       cand_free = cand_valid && free_vec[cand_slot];
  wire                       cand_lru = cand_valid && lru_vec[cand_slot];
  wire                       free_found;
  wire [         SLOT_W-1:0] free_slot;
  wire                       lru_found;
  wire [         SLOT_W-1:0] lru_slot;
  wire [         SLOT_W-1:0] lru_rank;

  gk_prio_enc #(
      .N    (ENTRIES),
      .IDX_W(SLOT_W)
  ) u_free (
      .in   (free_vec & ~cand_onehot),
      .valid(free_found),
      .idx  (free_slot)
  );

  reg  [       BANKS-1:0] use_valid;
  reg  [BANKS*SLOT_W-1:0] use_slot;
  reg                     oldest_valid;
  reg                     oldest_kept;
  reg  [      SLOT_W-1:0] oldest_slot;
  reg  [      SLOT_W-1:0] oldest_rank;
  wire [    2*SLOT_W-1:0] aged_rank;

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
      .exclude     (cand_onehot),
      .oldest_valid(lru_found),
      .oldest_slot (lru_slot),
      .oldest_rank (lru_rank),
      .follow_rank ({lru_rank, oldest_rank}),
      .follow_next (aged_rank)
  );

  // A free entry wins by the lowest number, then the oldest valid one
  always @(*) begin
    oldest_kept = 1'b0;
    if (cand_free && (!free_found || (cand_slot < free_slot))) begin
      oldest_kept  = 1'b1;
      oldest_valid = 1'b1;
      oldest_slot  = cand_slot;
      oldest_rank  = cand_rank;
    end else if (free_found) begin
      oldest_valid = 1'b1;
      oldest_slot  = free_slot;
      oldest_rank  = lru_rank;
    end else if (cand_lru && (!lru_found || (cand_rank < lru_rank))) begin
      oldest_kept  = 1'b1;
      oldest_valid = 1'b1;
      oldest_slot  = cand_slot;
      oldest_rank  = cand_rank;
    end else begin
      oldest_valid = lru_found;
      oldest_slot  = lru_slot;
      oldest_rank  = lru_rank;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_valid_reg <= 1'b0;
      oldest_slot_reg  <= SLOT_NONE;
      oldest_rank_reg  <= SLOT_NONE;
      other_valid_reg  <= 1'b0;
      other_slot_reg   <= SLOT_NONE;
      other_rank_reg   <= SLOT_NONE;
      granted_reg      <= 1'b0;
    end else begin
      oldest_valid_reg <= oldest_valid;
      oldest_slot_reg  <= oldest_slot;
      oldest_rank_reg  <= aged_rank[0+:SLOT_W];
      other_valid_reg  <= free_found || lru_found;
      other_slot_reg   <= free_found ? free_slot : lru_slot;
      other_rank_reg   <= aged_rank[SLOT_W+:SLOT_W];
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
  // dropped, and a dirty one while the leaving table is full. Nothing is granted
  // while the LRU use queue is full.
  wire victim_dirty = valid_reg[cand_slot] && (dirty_reg[cand_slot] || poison_reg[cand_slot]);

  reg [`GK_BANK_W-1:0] rotate_reg;
  reg cand_blocked;
  reg [`GK_BANK_W-1:0] grant_bank;
  reg [`GK_BANK_W-1:0] scan;

  always @(*) begin
    cand_blocked = !cand_valid || pin_reg[cand_slot] || leave_reg[cand_slot] ||
        use_pending[cand_slot] || hold_hot[cand_slot] || use_full ||
        (valid_reg[cand_slot] && !(&hint_ready)) ||
        (victim_dirty && leaving_full);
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
  assign grant_wb_ssaddr = victim_payload[PART_W+:SSADDR_W];
  assign grant_wb_poison = poison_reg[cand_slot];
  assign grant_valid     = granted;
  assign grant_ssaddr    = fill_ssaddr[grant_bank*SSADDR_W+:SSADDR_W];
  assign grant_part      = fill_part[grant_bank*PART_W+:PART_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      rotate_reg <= {`GK_BANK_W{1'b0}};
    end else if (granted) begin
      rotate_reg <= grant_bank + 1'b1;
    end
  end

  // ==========================================================================
  // Victim payload
  // ==========================================================================
  // Address and partition are kept in RAMs for the readers that name one
  // entry, and the flops hold only the compare key. The victim RAM is read
  // each cycle at the oldest valid entry that the tree finds, and the next
  // candidate is either that entry, a free entry whose payload is not used,
  // or the current candidate, whose payload is kept. The tree leaves out
  // the candidate, the only entry a grant writes, so no read meets a write
  // of its own entry. The free entry is left out of the read address to
  // keep it off the rank tree's critical path.
  localparam PAYLOAD_W = SSADDR_W + PART_W;

  wire [PAYLOAD_W-1:0] grant_payload = {grant_ssaddr, grant_part};
  wire [PAYLOAD_W-1:0] victim_read;
  reg [PAYLOAD_W-1:0] victim_kept_reg;
  reg victim_fresh_reg;

  assign victim_payload = victim_fresh_reg ? victim_read : victim_kept_reg;

  gk_ram_1r1w #(
      .WIDTH    (PAYLOAD_W),
      .DEPTH    (ENTRIES),
      .ADDR_W   (SLOT_W),
      .FLOP_BITS(0)
  ) u_victim (
      .clk  (clk),
      .re   (1'b1),
      .raddr(lru_slot),
      .rdata(victim_read),
      .we   (granted),
      .waddr(cand_slot),
      .wdata(grant_payload)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      victim_fresh_reg <= 1'b0;
    end else begin
      victim_fresh_reg <= granted || !oldest_kept;
    end
  end

  always @(posedge clk) begin
    victim_kept_reg <= victim_payload;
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
  // Walk hold
  // ==========================================================================
  // A walk visit that could act but takes nothing holds its entry, because
  // a stream of hits from other banks could otherwise keep the entry busy
  // at every retry. A held entry reads busy to every lookup, fill and other
  // visit, so the walk's retry no longer waits on lookups in T5 and goes in
  // once the accesses already on the entry have ended. Walk visits carry
  // the maintenance engine's entry numbers, the top two, which no lookup
  // uses. The hold moves with the next walk visit and lapses after
  // HOLD_CYCLES cycles without one, which frees the entry of a last visit
  // that was out of scope.
  localparam HOLD_CYCLES = 32;
  localparam AGE_W = 5;
  localparam integer HOLD_LAST_I = HOLD_CYCLES - 1;
  localparam integer MAINT_ENTRY_I = `GK_TRK - 2;
  localparam [AGE_W-1:0] HOLD_LAST = HOLD_LAST_I[AGE_W-1:0];
  localparam [ENTRY_W-1:0] MAINT_ENTRY = MAINT_ENTRY_I[ENTRY_W-1:0];

  reg hold_valid_reg;
  reg [SLOT_W-1:0] hold_slot_reg;
  reg [AGE_W-1:0] hold_age_reg;

  assign walk_visit = maint_visit0 && (take_entry[0+:ENTRY_W] >= MAINT_ENTRY) &&
      (maint_clean[0] || maint_inval[0]);
  wire walk_acts = maint_valid0 &&
      (maint_inval[0] || (maint_clean[0] && (maint_dirty[0] || maint_poison[0])));
  wire hold_lapse = hold_valid_reg && !walk_visit && (hold_age_reg == HOLD_LAST);

  assign hold_hot   = hold_valid_reg ? (one_hot << hold_slot_reg) : {ENTRIES{1'b0}};
  assign hold_valid = hold_valid_reg;
  assign hold_slot  = hold_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_slot_reg  <= SLOT_NONE;
      hold_age_reg   <= {AGE_W{1'b0}};
    end else if (walk_visit) begin
      hold_valid_reg <= walk_acts && !maint_take[0];
      hold_slot_reg  <= maint_slot[0+:SLOT_W];
      hold_age_reg   <= {AGE_W{1'b0}};
    end else begin
      if (hold_lapse) begin
        hold_valid_reg <= 1'b0;
      end
      hold_age_reg <= hold_age_reg + 1'b1;
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  // Every event names its entry by a one-hot vector, and each state bit
  // takes the last event that writes it in the order below: read-out end,
  // hits, grant, visits and poison.
  wire [ENTRIES-1:0] grant_hot = granted ? cand_onehot : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] rdo_hot = rdo_done_valid ? (one_hot << rdo_done_slot) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] poison_hot = poison_valid ? (one_hot << poison_slot) : {ENTRIES{1'b0}};
  wire [  BANKS-1:0] maint_wb = maint_dirty | maint_poison;
  wire               grant_write = fill_write[grant_bank];
  reg  [ENTRIES-1:0] done_hot;
  reg  [ENTRIES-1:0] take_hot;
  reg  [ENTRIES-1:0] take_write_hot;
  reg  [ENTRIES-1:0] take_full_hot;
  reg  [ENTRIES-1:0] clean_hot;
  reg  [ENTRIES-1:0] clean_keep_hot;
  reg  [ENTRIES-1:0] inval_hot;
  reg  [ENTRIES-1:0] bank_hot;

  always @(*) begin
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      done_hot[slot] = done_valid && pin_reg[slot] && !fill_pin_reg[slot] &&
          (owner_reg[slot] == done_entry);
    end
    take_hot       = {ENTRIES{1'b0}};
    take_write_hot = {ENTRIES{1'b0}};
    take_full_hot  = {ENTRIES{1'b0}};
    clean_hot      = {ENTRIES{1'b0}};
    clean_keep_hot = {ENTRIES{1'b0}};
    inval_hot      = {ENTRIES{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_hot = take_valid[bank] ? (one_hot << t5_slot[bank*SLOT_W+:SLOT_W]) : {ENTRIES{1'b0}};
      take_hot = take_hot | bank_hot;
      if (take_write[bank]) begin
        take_write_hot = take_write_hot | bank_hot;
      end
      if (take_write[bank] && take_full[bank]) begin
        take_full_hot = take_full_hot | bank_hot;
      end
      bank_hot = maint_take[bank] ? (one_hot << maint_slot[bank*SLOT_W+:SLOT_W]) : {ENTRIES{1'b0}};
      if (maint_clean[bank] && maint_wb[bank]) begin
        clean_hot = clean_hot | bank_hot;
        if (!maint_inval[bank] && !maint_poison[bank]) begin
          clean_keep_hot = clean_keep_hot | bank_hot;
        end
      end else if (maint_inval[bank]) begin
        inval_hot = inval_hot | bank_hot;
      end
    end
  end

  // A read-out end applies the state waiting for a leaving entry, and a
  // displacing grant or a clean with data to write back starts one
  wire [ENTRIES-1:0] rdo_apply = rdo_hot & leave_reg;
  wire [ENTRIES-1:0] grant_leave = victim_dirty ? grant_hot : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] grant_place = victim_dirty ? {ENTRIES{1'b0}} : grant_hot;
  wire [ENTRIES-1:0] grant_dirty = grant_write ? grant_place : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] grant_new_dirty = grant_write ? grant_leave : {ENTRIES{1'b0}};

  // A fill that lost its far data leaves its entry poisoned, as the tag
  // fix-up does for a way. The fill pins the entry until the store has
  // written it, so the slot cannot have been granted again.
  wire [ENTRIES-1:0] poison_later = poison_hot & leave_reg & ~rdo_hot;
  wire [ENTRIES-1:0] poison_now = poison_hot & ~poison_later;

  wire [ENTRIES-1:0] valid_next = ((valid_reg & ~rdo_apply) | (new_valid_reg & rdo_apply) |
      grant_place) & ~inval_hot;
  wire [ENTRIES-1:0] dirty_next = (((dirty_reg & ~rdo_apply) | (new_dirty_reg & rdo_apply) |
      take_write_hot) & ~grant_place) | grant_dirty;
  wire [ENTRIES-1:0] poison_next = (((poison_reg & ~rdo_apply) | (new_poison_reg & rdo_apply)) &
      ~take_full_hot & ~grant_place) | poison_now;
  // A read fill's tracker entry is done when its far read is issued, and
  // the entry number may be taken again meanwhile. Its slot is therefore
  // unpinned by the store's write of the slot and never by a completion.
  wire [ENTRIES-1:0] written_hot = written_valid ? (one_hot << written_slot) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] fill_done_hot = written_hot & fill_pin_reg;
  wire [ENTRIES-1:0] grant_read = grant_write ? {ENTRIES{1'b0}} : grant_hot;

  wire [ENTRIES-1:0] pin_next = (pin_reg & ~done_hot & ~fill_done_hot) | take_hot | grant_hot;
  wire [ENTRIES-1:0] fill_pin_next = (fill_pin_reg & ~fill_done_hot) | grant_read;
  wire [ENTRIES-1:0] leave_next = (leave_reg & ~rdo_hot) | grant_leave | clean_hot;
  wire [ENTRIES-1:0] new_valid_next = (new_valid_reg & ~clean_hot) | grant_leave | clean_keep_hot;
  wire [ENTRIES-1:0] new_dirty_next = (new_dirty_reg & ~grant_leave & ~clean_hot) | grant_new_dirty;
  wire [ENTRIES-1:0] new_poison_next = (new_poison_reg & ~grant_leave & ~clean_hot) | poison_later;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {ENTRIES{1'b0}};
      dirty_reg      <= {ENTRIES{1'b0}};
      poison_reg     <= {ENTRIES{1'b0}};
      pin_reg        <= {ENTRIES{1'b0}};
      fill_pin_reg   <= {ENTRIES{1'b0}};
      leave_reg      <= {ENTRIES{1'b0}};
      changed_reg    <= {ENTRIES{1'b0}};
      new_valid_reg  <= {ENTRIES{1'b0}};
      new_dirty_reg  <= {ENTRIES{1'b0}};
      new_poison_reg <= {ENTRIES{1'b0}};
    end else begin
      valid_reg      <= valid_next;
      dirty_reg      <= dirty_next;
      poison_reg     <= poison_next;
      pin_reg        <= pin_next;
      fill_pin_reg   <= fill_pin_next;
      leave_reg      <= leave_next;
      changed_reg    <= grant_place | inval_hot;
      new_valid_reg  <= new_valid_next;
      new_dirty_reg  <= new_dirty_next;
      new_poison_reg <= new_poison_next;
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (use_valid[bank]) begin
        owner_reg[use_slot[bank*SLOT_W+:SLOT_W]] <= take_entry[bank*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // A leaving table entry is taken by a displacing grant and freed when the
  // read-out of its slot ends
  always @(posedge clk) begin
    if (!rst_n) begin
      leaving_valid_reg <= {LEAVING{1'b0}};
    end else begin
      for (leaving = 0; leaving < LEAVING; leaving = leaving + 1) begin
        if (leaving_done[leaving]) begin
          leaving_valid_reg[leaving] <= 1'b0;
        end
        if (granted && victim_dirty && leaving_free_pick[leaving]) begin
          leaving_valid_reg[leaving] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (leaving = 0; leaving < LEAVING; leaving = leaving + 1) begin
      if (granted && victim_dirty && leaving_free_pick[leaving]) begin
        leaving_slot_reg[leaving] <= cand_slot;
        leaving_addr_reg[leaving] <= grant_wb_ssaddr;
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
    hint_sector <= grant_wb_ssaddr[`GK_SUB_W+:`GK_SECTOR_W];
    hint_part   <= victim_payload[0+:PART_W];
  end

endmodule
