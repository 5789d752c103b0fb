// ============================================================================
// gk_nt_buffer_chk.sv : pin, replacement and slot write checks
// ============================================================================
module gk_nt_buffer_chk #(
    parameter int BANKS   = 4,
    parameter int ENTRIES = 64,
    parameter int SLOT_W  = 6,
    parameter int ADDR_W  = 40,
    parameter int LEAVING = 4,
    parameter int SUB_W   = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [          BANKS-1:0] fill_grant,
    input logic [         SLOT_W-1:0] grant_slot,
    input logic [          BANKS-1:0] hint_ready,
    input logic [          BANKS-1:0] take_valid,
    input logic [   BANKS*SLOT_W-1:0] t5_slot,
    input logic [   BANKS*ADDR_W-1:0] fill_ssaddr,
    input logic [         ADDR_W-1:0] addr_low_reg      [ENTRIES/2],
    input logic [         ADDR_W-1:0] addr_high_reg     [ENTRIES/2],
    input logic [        LEAVING-1:0] leaving_valid_reg,
    input logic [         SLOT_W-1:0] leaving_slot_reg  [  LEAVING],
    input logic [         ADDR_W-1:0] leaving_addr_reg  [  LEAVING],
    input logic [   BANKS*ADDR_W-1:0] probe_ssaddr,
    input logic [          BANKS-1:0] probe_match,
    input logic [   BANKS*SLOT_W-1:0] probe_slot,
    input logic [          BANKS-1:0] probe_sector_match,
    input logic [   BANKS*SLOT_W-1:0] probe_sector_slot,
    input logic [BANKS*ENTRIES/2-1:0] low_hits,
    input logic [BANKS*ENTRIES/2-1:0] high_hits,
    input logic [  BANKS*LEAVING-1:0] leaving_hits,
    input logic                       use_full,
    input logic [   BANKS*SLOT_W-1:0] maint_slot,
    input logic [          BANKS-1:0] maint_take,
    input logic [   BANKS*ADDR_W-1:0] probed_reg,
    input logic [        ENTRIES-1:0] valid_reg,
    input logic [        ENTRIES-1:0] dirty_reg,
    input logic [        ENTRIES-1:0] poison_reg,
    input logic [        ENTRIES-1:0] pin_reg,
    input logic [        ENTRIES-1:0] fill_pin_reg,
    input logic                       written_valid,
    input logic [         SLOT_W-1:0] written_slot,
    input logic [        ENTRIES-1:0] leave_reg,
    input logic [        ENTRIES-1:0] changed_reg,
    input logic [          BANKS-1:0] maint_busy,
    input logic [   BANKS*ADDR_W-1:0] maint_ssaddr,
    input logic [         ADDR_W-1:0] grant_wb_ssaddr,
    input logic                       victim_read_found,
    input logic [         SLOT_W-1:0] victim_read_slot,
    input logic [         SLOT_W-1:0] walk_read_reg,
    input logic                       walk_visit,
    input logic                       walk_acts,
    input logic                       hold_valid_reg,
    input logic [         SLOT_W-1:0] hold_slot_reg,
    input logic                       hold_lapse,
    input logic                       merge_valid,
    input logic [         SLOT_W+1:0] merge_row,
    input logic                       read_out_start,
    input logic [         SLOT_W-1:0] read_out_slot,
    input logic                       read_hit_start,
    input logic [         SLOT_W-1:0] read_hit_slot
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Keys and probe hits of both entry groups
  // ==========================================================================
  localparam int GROUP = ENTRIES / 2;

  logic [       ADDR_W-1:0] addr_reg   [ENTRIES];
  logic [BANKS*ENTRIES-1:0] probe_hits;

  always_comb begin
    for (int slot = 0; slot < GROUP; slot++) begin
      addr_reg[slot]       = addr_low_reg[slot];
      addr_reg[GROUP+slot] = addr_high_reg[slot];
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      probe_hits[bank*ENTRIES+:GROUP]       = low_hits[bank*GROUP+:GROUP];
      probe_hits[bank*ENTRIES+GROUP+:GROUP] = high_hits[bank*GROUP+:GROUP];
    end
  end

  // ==========================================================================
  // Replacement at one point
  // ==========================================================================
  assert property ($onehot0(fill_grant))
  else $error("NT buffer: more than one fill granted in a cycle");

  assert property ((|fill_grant) |-> !pin_reg[grant_slot] && !leave_reg[grant_slot])
  else $error("NT buffer: fill granted a pinned or leaving entry %0d", grant_slot);

  // The LRU use queue is never offered a use while it reports full
  assert property (use_full |-> !(|take_valid) && !(|fill_grant))
  else $error("NT buffer: hit or grant while the LRU use queue was full");

  // A displacement is granted only while every hint queue has room, so its
  // hint is never overwritten or dropped
  assert property ((|fill_grant) && valid_reg[grant_slot] |-> &hint_ready)
  else $error("NT buffer: entry %0d displaced while a hint queue was full", grant_slot);

  // A subsector is never placed in a second entry, counting the old
  // subsector of a leaving entry
  logic [ENTRIES-1:0] fill_present;
  logic [LEAVING-1:0] fill_moving;

  always_comb begin
    fill_present = '0;
    fill_moving  = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (fill_grant[bank]) begin
        for (int slot = 0; slot < ENTRIES; slot++) begin
          fill_present[slot] = valid_reg[slot] &&
              (addr_reg[slot] == fill_ssaddr[bank*ADDR_W+:ADDR_W]);
        end
        for (int leaving = 0; leaving < LEAVING; leaving++) begin
          fill_moving[leaving] = leaving_valid_reg[leaving] &&
              (leaving_addr_reg[leaving] == fill_ssaddr[bank*ADDR_W+:ADDR_W]);
        end
      end
    end
  end

  assert property (fill_present == '0 && fill_moving == '0)
  else
    $error(
        "NT buffer: fill of a subsector already held, entries %h, leaving %h",
        fill_present,
        fill_moving
    );

  // A leaving table entry belongs to one leaving entry
  generate
    for (genvar leaving = 0; leaving < LEAVING; leaving++) begin : g_leaving
      assert property (leaving_valid_reg[leaving] |-> leave_reg[leaving_slot_reg[leaving]])
      else
        $error(
            "NT buffer: leaving table entry %0d names slot %0d, which is not leaving",
            leaving,
            leaving_slot_reg[leaving]
        );

      for (genvar other = leaving + 1; other < LEAVING; other++) begin : g_other
        assert property (leaving_valid_reg[leaving] && leaving_valid_reg[other] |->
                         (leaving_slot_reg[leaving] != leaving_slot_reg[other]))
        else $error("NT buffer: leaving table entries %0d and %0d name one slot", leaving, other);
      end
    end
  endgenerate

  // ==========================================================================
  // Probes against a compare of every entry with every probe
  // ==========================================================================
  localparam int BANK_W = $clog2(BANKS);

  logic [BANKS-1:0] full_match;
  logic [BANKS-1:0] full_sector_match;
  logic [BANKS*SLOT_W-1:0] full_slot;
  logic [BANKS*SLOT_W-1:0] full_sector_slot;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [ADDR_W-1:0] probe;
      logic entry_sector;
      logic left_sector;
      logic [SLOT_W-1:0] left_slot;
      probe = probe_ssaddr[bank*ADDR_W+:ADDR_W];
      full_match[bank] = 1'b0;
      full_slot[bank*SLOT_W+:SLOT_W] = '0;
      entry_sector = 1'b0;
      left_sector = 1'b0;
      left_slot = '0;
      full_sector_slot[bank*SLOT_W+:SLOT_W] = '0;
      for (int slot = ENTRIES - 1; slot >= 0; slot--) begin
        if (valid_reg[slot] && addr_reg[slot][ADDR_W-1:SUB_W] == probe[ADDR_W-1:SUB_W]) begin
          entry_sector = 1'b1;
          full_sector_slot[bank*SLOT_W+:SLOT_W] = SLOT_W'(slot);
          if (addr_reg[slot][SUB_W-1:0] == probe[SUB_W-1:0]) begin
            full_match[bank] = 1'b1;
            full_slot[bank*SLOT_W+:SLOT_W] |= SLOT_W'(slot);
          end
        end
      end
      for (int leaving = LEAVING - 1; leaving >= 0; leaving--) begin
        if (leaving_valid_reg[leaving] &&
            leaving_addr_reg[leaving][ADDR_W-1:SUB_W] == probe[ADDR_W-1:SUB_W]) begin
          left_sector = 1'b1;
          left_slot   = leaving_slot_reg[leaving];
          if (leaving_addr_reg[leaving][SUB_W-1:0] == probe[SUB_W-1:0]) begin
            full_match[bank] = 1'b1;
            full_slot[bank*SLOT_W+:SLOT_W] |= leaving_slot_reg[leaving];
          end
        end
      end
      full_sector_match[bank] = entry_sector || left_sector;
      if (!entry_sector) full_sector_slot[bank*SLOT_W+:SLOT_W] = left_slot;
    end
  end

  generate
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_probe
      assert property ((probe_match[bank] == full_match[bank]) &&
                       (!full_match[bank] ||
                        (probe_slot[bank*SLOT_W+:SLOT_W] == full_slot[bank*SLOT_W+:SLOT_W])) &&
                       (probe_sector_match[bank] == full_sector_match[bank]) &&
                       (!full_sector_match[bank] ||
                        (probe_sector_slot[bank*SLOT_W+:SLOT_W] ==
                         full_sector_slot[bank*SLOT_W+:SLOT_W])))
      else $error("NT buffer: bank %0d probe differs from the compare of every entry", bank);

      // An NT fill carries an address of its own bank
      assert property (fill_grant[bank] |->
                       (fill_ssaddr[bank*ADDR_W+SUB_W+:BANK_W] == BANK_W'(bank)))
      else $error("NT buffer: bank %0d filled a subsector of another bank", bank);
    end
  endgenerate

  generate
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      // The probe slot is the OR of the matching slot numbers, so at most
      // one entry or leaving table entry may match a subsector
      assert property ($onehot0(
          {probe_hits[bank*ENTRIES+:ENTRIES], leaving_hits[bank*LEAVING+:LEAVING]}
      ))
      else $error("NT buffer: bank %0d probe matched more than one holder", bank);

      assert property (take_valid[bank] |->
                       valid_reg[t5_slot[bank*SLOT_W+:SLOT_W]] &&
                       !pin_reg[t5_slot[bank*SLOT_W+:SLOT_W]] &&
                       !leave_reg[t5_slot[bank*SLOT_W+:SLOT_W]])
      else $error("NT buffer: bank %0d took a hit on a busy or invalid entry", bank);

      assert property (take_valid[bank] && (|fill_grant) |->
                       (t5_slot[bank*SLOT_W+:SLOT_W] != grant_slot))
      else $error("NT buffer: bank %0d hit the entry granted to a fill", bank);

      // Every visit that acts sees the address held in the compare key
      assert property (maint_take[bank] |->
                       (maint_ssaddr[bank*ADDR_W+:ADDR_W] ==
                        addr_reg[maint_slot[bank*SLOT_W+:SLOT_W]]))
      else
        $error(
            "NT buffer: bank %0d acted on entry %0d with a stale address",
            bank,
            maint_slot[bank*SLOT_W+:SLOT_W]
        );

      // A bank other than 0 takes only the entry its last probe found by
      // sector, so the sector in its view is that probe's
      if (bank > 0) begin : g_visit
        assert property (maint_take[bank] |->
                         (addr_reg[maint_slot[bank*SLOT_W+:SLOT_W]][ADDR_W-1:SUB_W] ==
                          probed_reg[bank*ADDR_W+SUB_W+:ADDR_W-SUB_W]))
        else
          $error(
              "NT buffer: bank %0d took entry %0d of another sector",
              bank,
              maint_slot[bank*SLOT_W+:SLOT_W]
          );
      end

      for (genvar other = bank + 1; other < BANKS; other++) begin : g_other
        assert property (take_valid[bank] && take_valid[other] |->
                         (t5_slot[bank*SLOT_W+:SLOT_W] != t5_slot[other*SLOT_W+:SLOT_W]))
        else $error("NT buffer: banks %0d and %0d hit one entry in a cycle", bank, other);
      end
    end
  endgenerate

  // ==========================================================================
  // Payload RAMs
  // ==========================================================================
  // The victim RAM is read at the tree's choice, which leaves out the only
  // entry that a grant writes, and its word is the victim's address. With
  // no entry found the read address is not an entry and its word is unused.
  assert property ((|fill_grant) && victim_read_found |-> (victim_read_slot != grant_slot))
  else $error("NT buffer: victim RAM read of entry %0d while a grant writes it", grant_slot);

  assert property ((|fill_grant) && valid_reg[grant_slot] |->
                   (grant_wb_ssaddr == addr_reg[grant_slot]))
  else $error("NT buffer: victim address of entry %0d differs from its key", grant_slot);

  // A walk visit finds its view read at T4 with the entry number
  assert property (walk_visit |-> (walk_read_reg == maint_slot[0+:SLOT_W]))
  else $error("NT buffer: walk visit of entry %0d without its T4 read", maint_slot[0+:SLOT_W]);

  // ==========================================================================
  // Entry state
  // ==========================================================================
  // The leaving table and the rank carried with the candidate rely on an
  // invalid entry becoming valid only through a grant, which pins it
  logic [ENTRIES-1:0] grant_hot;

  assign grant_hot = (|fill_grant) ? (ENTRIES'(1) << grant_slot) : '0;

  assert property ((valid_reg & ~$past(valid_reg) & ~$past(grant_hot)) == '0)
  else $error("NT buffer: an entry of %h became valid without a grant", valid_reg);

  assert property ((valid_reg & ~$past(valid_reg) & ~pin_reg) == '0)
  else $error("NT buffer: an entry of %h became valid unpinned", valid_reg);

  // ==========================================================================
  // Walk hold
  // ==========================================================================
  // A held entry is taken only by the walk visit that holds it
  logic held_open;

  assign held_open = hold_valid_reg && !pin_reg[hold_slot_reg] && !leave_reg[hold_slot_reg] &&
      !changed_reg[hold_slot_reg];

  assert property (hold_valid_reg && (|fill_grant) |-> (grant_slot != hold_slot_reg))
  else $error("NT buffer: held entry %0d granted to a fill", hold_slot_reg);

  generate
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_hold
      assert property (hold_valid_reg && take_valid[bank] |->
                       (t5_slot[bank*SLOT_W+:SLOT_W] != hold_slot_reg))
      else $error("NT buffer: bank %0d took held entry %0d", bank, hold_slot_reg);

      if (bank == 0) begin : g_walk
        assert property (hold_valid_reg && maint_take[0] &&
                         (maint_slot[0+:SLOT_W] == hold_slot_reg) |-> walk_visit)
        else $error("NT buffer: bank 0 lookup visit took held entry %0d", hold_slot_reg);
      end else begin : g_visit
        assert property (!(hold_valid_reg && maint_take[bank] &&
                           (maint_slot[bank*SLOT_W+:SLOT_W] == hold_slot_reg)))
        else $error("NT buffer: bank %0d visit took held entry %0d", bank, hold_slot_reg);
      end
    end
  endgenerate

  // The walk visit of its held entry waits only for the accesses already on
  // the entry
  assert property (walk_visit && held_open && (maint_slot[0+:SLOT_W] == hold_slot_reg) |->
                   !maint_busy[0])
  else $error("NT buffer: walk visit of held entry %0d busy with no access on it", hold_slot_reg);

  // Once the held entry is free, the walk visits it within HOLD_CYCLES
  // cycles, the lapse time of a hold
  localparam int HOLD_CYCLES = 32;

  int open_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !held_open || walk_visit) open_cycles <= 0;
    else open_cycles <= open_cycles + 1;
  end

  assert property (open_cycles <= HOLD_CYCLES)
  else
    $error(
        "NT buffer: held entry %0d free for %0d cycles without a walk visit",
        hold_slot_reg,
        open_cycles
    );

  // A hold lapses only when the walk has moved on, so the next walk visit
  // names another entry
  logic              lapsed_valid;
  logic [SLOT_W-1:0] lapsed_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || walk_visit) begin
      lapsed_valid <= 1'b0;
    end else if (hold_lapse) begin
      lapsed_valid <= 1'b1;
      lapsed_slot  <= hold_slot_reg;
    end
  end

  assert property (walk_visit && lapsed_valid |-> (maint_slot[0+:SLOT_W] != lapsed_slot))
  else $error("NT buffer: walk returned to entry %0d after its hold lapsed", lapsed_slot);

  cover property (walk_visit && hold_valid_reg && (maint_slot[0+:SLOT_W] == hold_slot_reg) &&
                  maint_take[0]);

  // ==========================================================================
  // Slot data
  // ==========================================================================
  // A slot is written only by the access that pinned it, and never while a
  // read-out of it is pending (design review L3)
  assert property (merge_valid |-> pin_reg[merge_row[SLOT_W+1:2]] && !leave_reg[merge_row[SLOT_W+1:2]])
  else
    $error(
        "NT buffer: slot %0d written while unpinned or with a read-out pending",
        merge_row[SLOT_W+1:2]
    );

  assert property (read_out_start |-> leave_reg[read_out_slot])
  else $error("NT buffer: read-out of slot %0d that is not leaving", read_out_slot);

  assert property (read_hit_start |-> pin_reg[read_hit_slot])
  else $error("NT buffer: read hit of unpinned slot %0d", read_hit_slot);

  cover property (read_out_start);
  cover property (|fill_grant && valid_reg[grant_slot]);

  // ==========================================================================
  // Read fill pins
  // ==========================================================================
  // A read fill's slot is pinned from its grant until the store has written
  // it, whatever completions name its tracker entry meanwhile
  assert property ((fill_pin_reg & ~pin_reg) == '0)
  else $error("NT buffer: read fill slot unpinned while its fill pin is set");

  assert property (written_valid && fill_pin_reg[written_slot] |=> !pin_reg[$past(written_slot)])
  else $error("NT buffer: read fill slot %0d still pinned after its write", $past(written_slot));

  for (genvar gslot = 0; gslot < ENTRIES; gslot++) begin : g_fill_pin
    assert property (fill_pin_reg[gslot] && !(written_valid && (written_slot == gslot)) |=>
                     fill_pin_reg[gslot])
    else $error("NT buffer: read fill pin of slot %0d dropped without its write", gslot);
  end

  cover property (written_valid && fill_pin_reg[written_slot]);

  // ==========================================================================
  // Event counts, printed with +GK_NT_FIGURES
  // ==========================================================================
  longint fills = 0;
  longint displaced = 0;
  longint written_back = 0;
  longint hits = 0;
  longint held = 0;
  longint held_taken = 0;
  longint lapsed = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (walk_visit && walk_acts && !maint_take[0] &&
          !(hold_valid_reg && (maint_slot[0+:SLOT_W] == hold_slot_reg)))
        held <= held + 1;
      if (walk_visit && hold_valid_reg && (maint_slot[0+:SLOT_W] == hold_slot_reg) && maint_take[0])
        held_taken <= held_taken + 1;
      if (hold_lapse) lapsed <= lapsed + 1;
      if (|fill_grant) begin
        fills <= fills + 1;
        if (valid_reg[grant_slot]) displaced <= displaced + 1;
        if (valid_reg[grant_slot] && (dirty_reg[grant_slot] || poison_reg[grant_slot]))
          written_back <= written_back + 1;
      end
      hits <= hits + longint'($countones(take_valid));
    end
  end

  final begin
    if ($test$plusargs("GK_NT_FIGURES")) begin
      $display("GK_FIGURE %-28s %8d", "NT fills", fills);
      $display("GK_FIGURE %-28s %8d", "NT hits", hits);
      $display("GK_FIGURE %-28s %8d", "NT displacements", displaced);
      $display("GK_FIGURE %-28s %8d", "NT dirty write-backs", written_back);
      $display("GK_FIGURE %-28s %8d", "NT walk holds", held);
      $display("GK_FIGURE %-28s %8d", "NT held entries walked", held_taken);
      $display("GK_FIGURE %-28s %8d", "NT walk holds lapsed", lapsed);
    end
  end

endmodule

bind gk_nt_buffer gk_nt_buffer_chk #(
    .BANKS  (BANKS),
    .ENTRIES(`GK_NT_ENTRIES),
    .SLOT_W (`GK_NT_W),
    .ADDR_W (`GK_SSADDR_W)
) u_nt_buffer_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .fill_grant        (fill_grant),
    .grant_slot        (grant_slot),
    .hint_ready        (hint_ready),
    .take_valid        (take_valid),
    .t5_slot           (t5_slot),
    .fill_ssaddr       (fill_ssaddr),
    .probe_ssaddr      (probe_ssaddr),
    .probe_match       (probe_match),
    .probe_slot        (probe_slot),
    .probe_sector_match(probe_sector_match),
    .probe_sector_slot (probe_sector_slot),
    .addr_low_reg      (u_tags.u_match_low.addr_reg),
    .addr_high_reg     (u_tags.u_match_high.addr_reg),
    .leaving_valid_reg (u_tags.u_entries.leaving_valid_reg),
    .leaving_slot_reg  (u_tags.u_entries.leaving_slot_reg),
    .leaving_addr_reg  (u_tags.u_entries.leaving_addr_reg),
    .low_hits          (u_tags.u_match_low.probe_hits),
    .high_hits         (u_tags.u_match_high.probe_hits),
    .leaving_hits      (u_tags.u_entries.leaving_hits),
    .use_full          (u_tags.u_entries.use_full),
    .maint_slot        (maint_slot),
    .maint_take        (maint_take),
    .probed_reg        (u_tags.u_visit.probed_reg),
    .valid_reg         (u_tags.u_entries.valid_reg),
    .dirty_reg         (u_tags.u_entries.dirty_reg),
    .poison_reg        (u_tags.u_entries.poison_reg),
    .pin_reg           (u_tags.u_entries.pin_reg),
    .fill_pin_reg      (u_tags.u_entries.fill_pin_reg),
    .written_valid     (wb_valid),
    .written_slot      (u_store.wb_slot),
    .leave_reg         (u_tags.u_entries.leave_reg),
    .changed_reg       (u_tags.u_entries.changed_reg),
    .maint_busy        (maint_busy),
    .maint_ssaddr      (maint_ssaddr),
    .grant_wb_ssaddr   (grant_wb_ssaddr),
    .victim_read_found (u_tags.u_entries.lru_found),
    .victim_read_slot  (u_tags.u_entries.lru_slot),
    .walk_read_reg     (u_tags.u_visit.walk_read_reg),
    .walk_visit        (u_tags.u_entries.walk_visit),
    .walk_acts         (u_tags.u_entries.walk_acts),
    .hold_valid_reg    (u_tags.u_entries.hold_valid_reg),
    .hold_slot_reg     (u_tags.u_entries.hold_slot_reg),
    .hold_lapse        (u_tags.u_entries.hold_lapse),
    .merge_valid       (u_store.merge_valid_reg),
    .merge_row         (u_store.merge_row_reg),
    .read_out_start    (u_store.rq_pop),
    .read_out_slot     (u_store.rq_slot),
    .read_hit_start    (u_store.hq_pop),
    .read_hit_slot     (u_store.hq_slot)
);
