// ============================================================================
// gk_tracker_formal.sv : proof harness for gk_tracker at four entries
// ============================================================================
`include "gk_defs.vh"

// ============================================================================
// Environment and properties, bound inside the tracker
// ============================================================================
// The environment is constrained as follows. Reset is asserted in the first
// cycle only and the initialization walk is over. Reserves always sum to at
// most the entry count, and in the bound proof they may change in any cycle,
// as a commit changes them. A port loads a piece only under a token of its partition and holds
// the presented piece until it is taken. A bank searches each lookup it has
// accepted once, at T3, and decides it exactly three cycles later. It
// decides CHAIN only for a lookup issued without the head flag,
// and lets such a lookup own only when no other entry of its sector is
// chained. Completions name dispatched entries. Banks may drop lk_ready at
// will. Every property is proved by k-induction.
module gk_tracker_props #(
    parameter NUM_SP   = 2,
    parameter NUM_PART = 2,
    parameter ENTRIES  = 4,
    parameter ENTRY_W  = 2,
    parameter BANKS    = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_busy,
    input logic [NUM_PART*`GK_RESERVE_W-1:0] cfg_reserve,
    input logic [                NUM_SP-1:0] sp_req_valid,
    input logic [                NUM_SP-1:0] sp_req_ready,
    input logic [     NUM_SP*`GK_PART_W-1:0] sp_req_part,
    input logic [                 BANKS-1:0] lk_valid,
    input logic [                 BANKS-1:0] lk_ready,
    input logic [         BANKS*ENTRY_W-1:0] lk_entry,
    input logic [                 BANKS-1:0] lk_head,
    input logic [                 BANKS-1:0] srch_valid,
    input logic [         BANKS*ENTRY_W-1:0] srch_entry,
    input logic [    BANKS*`GK_SECTOR_W-1:0] srch_sector,
    input logic [               BANKS*3-1:0] carry_found,
    input logic [       BANKS*3*ENTRY_W-1:0] carry_tail,
    input logic [                 BANKS-1:0] dec_valid,
    input logic [         BANKS*ENTRY_W-1:0] dec_entry,
    input logic [       BANKS*`GK_DEC_W-1:0] dec_kind,
    input logic [    BANKS*`GK_SSADDR_W-1:0] dec_ssaddr,
    input logic [      BANKS*`GK_PART_W-1:0] dec_part,
    input logic                              done_valid,
    input logic [               ENTRY_W-1:0] done_entry,
    input logic [               ENTRIES-1:0] entry_valid,
    input logic [               ENTRIES-1:0] entry_head,
    input logic [               ENTRIES-1:0] entry_chained,
    input logic [               ENTRIES-1:0] entry_has_next,
    input logic [       ENTRIES*ENTRY_W-1:0] entry_next,
    input logic [             ENTRIES*3-1:0] entry_state,
    input logic [  ENTRIES*`GK_SECTOR_W-1:0] entry_sector,
    input logic [    ENTRIES*`GK_PART_W-1:0] entry_part,
    input logic [  NUM_PART*(ENTRY_W+1)-1:0] held,
    input logic [                 BANKS-1:0] apply_valid,
    input logic [         BANKS*ENTRY_W-1:0] apply_entry,
    input logic [       BANKS*`GK_DEC_W-1:0] apply_kind,
    input logic [                 BANKS-1:0] apply_found,
    input logic [         BANKS*ENTRY_W-1:0] apply_tail,
    input logic [      BANKS*`GK_SECTOR_W-1:0] apply_sector,
    input logic [        BANKS*`GK_PART_W-1:0] apply_part,
    input logic [                 BANKS-1:0] cand_valid,
    input logic [         BANKS*ENTRY_W-1:0] cand_entry,
    input logic [               ENTRIES-1:0] entry_due
);

  localparam SSADDR_W = `GK_SSADDR_W;
  localparam SUB_W = `GK_SUB_W;
  localparam SECTOR_W = `GK_SECTOR_W;
  localparam PART_W = `GK_PART_W;
  localparam RES_W = `GK_RESERVE_W;
  localparam DEC_W = `GK_DEC_W;
  localparam BOUND = 3 * NUM_SP + 1;
  localparam WAIT_W = 5;

  localparam [2:0] ST_BUSY = 3'd5;


  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first)
      assume (!rst_n);
      else assume (rst_n);
    assume (!init_busy);
  end

  // ==========================================================================
  // Reserves fit in the entries
  // ==========================================================================
  // They may change in any cycle in the bound proof. Chains do not read
  // them, so the exclusivity proof holds them fixed to keep its search small.
  reg [NUM_PART*RES_W-1:0] reserve_prev;
  always @(posedge clk) reserve_prev <= cfg_reserve;

  integer             reserve_index;
  reg     [RES_W+1:0] reserve_sum;
  always @(*) begin
    reserve_sum = 0;
    for (reserve_index = 0; reserve_index < NUM_PART; reserve_index = reserve_index + 1) begin
      reserve_sum = reserve_sum + cfg_reserve[reserve_index*RES_W+:RES_W];
    end
    assume (reserve_sum <= ENTRIES);
`ifdef GK_PROVE_EXCLUSIVE
    if (!first) assume (cfg_reserve == reserve_prev);
`endif
  end

  // ==========================================================================
  // Bank model: decisions only for accepted lookups, owners only without a chain
  // ==========================================================================
  reg [  ENTRIES-1:0] in_lookup;
  reg [  ENTRIES-1:0] issued_head;
  reg [ENTRIES*2-1:0] lookup_bank;

  integer track_bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_lookup <= 0;
    end else begin
      for (track_bank = 0; track_bank < BANKS; track_bank = track_bank + 1) begin
        if (dec_valid[track_bank]) in_lookup[dec_entry[track_bank*ENTRY_W+:ENTRY_W]] <= 1'b0;
      end
      for (track_bank = 0; track_bank < BANKS; track_bank = track_bank + 1) begin
        if (lk_valid[track_bank] && lk_ready[track_bank]) begin
          in_lookup[lk_entry[track_bank*ENTRY_W+:ENTRY_W]]        <= 1'b1;
          issued_head[lk_entry[track_bank*ENTRY_W+:ENTRY_W]]      <= lk_head[track_bank];
          lookup_bank[lk_entry[track_bank*ENTRY_W+:ENTRY_W]*2+:2] <= track_bank[1:0];
        end
      end
    end
  end

  function automatic logic [SECTOR_W-1:0] sector_of(input integer index);
    sector_of = entry_sector[index*SECTOR_W+:SECTOR_W];
  endfunction

  // An entry is in a chain once the registered decision of its bank is
  // applied: a release takes it out and a chain or replay puts it in
  function automatic logic applied_to(input integer index, input integer bank);
    applied_to = apply_valid[bank] && apply_entry[bank*ENTRY_W+:ENTRY_W] == index;
  endfunction

  function automatic logic chained_after(input integer index);
    integer bank;
    logic [DEC_W-1:0] applied_kind;
    chained_after = entry_chained[index];
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      applied_kind = apply_kind[bank*DEC_W+:DEC_W];
      if (applied_to(index, bank)) begin
        chained_after = (applied_kind == `GK_DEC_CHAIN) || (applied_kind == `GK_DEC_REPLAY);
      end
    end
  endfunction

  function automatic logic chain_other(input integer index);
    integer other;
    chain_other = 1'b0;
    for (other = 0; other < ENTRIES; other = other + 1) begin
      if (other != index && chained_after(other) && sector_of(other) == sector_of(index)) begin
        chain_other = 1'b1;
      end
    end
  endfunction

  // A lookup searches at T3 once it is in the bank and is decided at T6,
  // exactly three cycles later, because the bank does not stall from T3 on
  reg [          ENTRIES-1:0] searched;
  reg [          3*BANKS-1:0] stage_valid;
  reg [3*BANKS*ENTRY_W-1:0] stage_entry;

  integer search_bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      searched    <= 0;
      stage_valid <= 0;
    end else begin
      stage_valid <= {stage_valid[2*BANKS-1:0], srch_valid};
      for (search_bank = 0; search_bank < BANKS; search_bank = search_bank + 1) begin
        if (dec_valid[search_bank]) searched[dec_entry[search_bank*ENTRY_W+:ENTRY_W]] <= 1'b0;
      end
      for (search_bank = 0; search_bank < BANKS; search_bank = search_bank + 1) begin
        if (srch_valid[search_bank]) searched[srch_entry[search_bank*ENTRY_W+:ENTRY_W]] <= 1'b1;
      end
    end
    stage_entry <= {stage_entry[2*BANKS*ENTRY_W-1:0], srch_entry};
  end

  reg [ENTRY_W-1:0] searching;
  always @(*) begin
    for (search_bank = 0; search_bank < BANKS; search_bank = search_bank + 1) begin
      searching = srch_entry[search_bank*ENTRY_W+:ENTRY_W];
      if (srch_valid[search_bank]) begin
        assume (in_lookup[searching] && !searched[searching]);
        assume (lookup_bank[searching*2+:2] == search_bank[1:0]);
        assume (srch_sector[search_bank*SECTOR_W+:SECTOR_W] == sector_of(searching));
      end
      assume (dec_valid[search_bank] == stage_valid[2*BANKS+search_bank]);
      if (dec_valid[search_bank]) begin
        assume (dec_entry[search_bank*ENTRY_W+:ENTRY_W] ==
                stage_entry[(2*BANKS+search_bank)*ENTRY_W+:ENTRY_W]);
      end
    end
  end

  integer               dec_bank;
  reg     [ENTRY_W-1:0] decided;
  reg     [  DEC_W-1:0] kind;
  always @(*) begin
    for (dec_bank = 0; dec_bank < BANKS; dec_bank = dec_bank + 1) begin
      decided = dec_entry[dec_bank*ENTRY_W+:ENTRY_W];
      kind    = dec_kind[dec_bank*DEC_W+:DEC_W];
      if (dec_valid[dec_bank]) begin
        assume (in_lookup[decided] && lookup_bank[decided*2+:2] == dec_bank[1:0]);
        assume (dec_ssaddr[dec_bank*SSADDR_W+SUB_W+:SECTOR_W] == sector_of(decided));
        assume (dec_part[dec_bank*PART_W+:PART_W] == entry_part[decided*PART_W+:PART_W]);
        if (kind == `GK_DEC_CHAIN)
          assume (!issued_head[decided]);
          else if (!issued_head[decided]) assume (!chain_other(decided));
      end
    end
    if (done_valid) assume (entry_state[done_entry*3+:3] == ST_BUSY);
  end

  // ==========================================================================
  // Exclusivity: at most one head per sector
  // ==========================================================================
`ifdef GK_PROVE_EXCLUSIVE
  integer left;
  integer right;
  always @(*) begin
    if (!first) begin
      for (left = 0; left < ENTRIES; left = left + 1) begin
        for (right = left + 1; right < ENTRIES; right = right + 1) begin
          assert (!(entry_valid[left] && entry_head[left] && entry_valid[right] &&
                    entry_head[right] && sector_of(left) == sector_of(right)));
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Chain shape and lookup consistency, which make both proofs inductive
  // ==========================================================================
  // Every chain has one head, one tail and no cycle, every waiting entry has
  // one predecessor, and a lookup in flight matches its entry.
  function automatic [2:0] state_of(input integer index);
    state_of = entry_state[index*3+:3];
  endfunction

  function automatic [ENTRY_W-1:0] next_of(input integer index);
    next_of = entry_next[index*ENTRY_W+:ENTRY_W];
  endfunction

  // A waiting entry is reached from its sector's head along the links
  function automatic logic reached(input integer index);
    integer               start;
    integer               step;
    logic   [ENTRY_W-1:0] cursor;
    logic                 open;
    reached = 1'b0;
    for (start = 0; start < ENTRIES; start = start + 1) begin
      if (entry_valid[start] && entry_head[start] && sector_of(start) == sector_of(index)) begin
        cursor = start[ENTRY_W-1:0];
        open   = 1'b1;
        for (step = 0; step < ENTRIES; step = step + 1) begin
          if (open && entry_has_next[cursor]) begin
            cursor = next_of(cursor);
            if (cursor == index[ENTRY_W-1:0]) reached = 1'b1;
          end else begin
            open = 1'b0;
          end
        end
      end
    end
  endfunction

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_ISSUE = 3'd1;
  localparam [2:0] ST_LOOKUP = 3'd2;
  localparam [2:0] ST_CHAIN = 3'd3;
  localparam [2:0] ST_REPLAY = 3'd4;

  integer             member;
  integer             other;
  integer             slot;
  reg     [ENTRY_W:0] members;
  reg     [ENTRY_W:0] links;
  reg     [ENTRY_W:0] heads;
  reg     [ENTRY_W:0] parents;
  reg     [      2:0] slots;

  always @(*) begin
    if (!first) begin
      for (member = 0; member < ENTRIES; member = member + 1) begin
        assert (entry_valid[member] == (state_of(member) != ST_FREE));
`ifdef GK_PROVE_EXCLUSIVE
        assert (state_of(member) <= ST_BUSY);
        if (entry_head[member]) begin
          assert (state_of(member) == ST_ISSUE || state_of(member) == ST_LOOKUP ||
                  state_of(member) == ST_REPLAY);
        end
        if (state_of(member) == ST_ISSUE || state_of(member) == ST_REPLAY) begin
          assert (entry_head[member]);
        end
        if (entry_has_next[member]) begin
          assert (entry_chained[member]);
          assert (next_of(member) != member);
          assert (state_of(next_of(member)) == ST_CHAIN);
          assert (sector_of(next_of(member)) == sector_of(member));
        end

        members = 0;
        links   = 0;
        heads   = 0;
        parents = 0;
        for (other = 0; other < ENTRIES; other = other + 1) begin
          if (entry_chained[other] && sector_of(other) == sector_of(member)) begin
            members = members + 1'b1;
            if (entry_has_next[other]) links = links + 1'b1;
            if (entry_head[other]) heads = heads + 1'b1;
          end
          if (entry_chained[other] && entry_has_next[other] && next_of(other) == member) begin
            parents = parents + 1'b1;
          end
        end
        if (entry_chained[member]) begin
          assert (members == links + 1'b1);
          assert (heads == 1);
        end
        assert (parents == ((entry_valid[member] && state_of(member) == ST_CHAIN) ? 1 : 0));
        if (entry_valid[member] && state_of(member) == ST_CHAIN) assert (reached(member));
`endif

        slots = 0;
        for (slot = 0; slot < BANKS; slot = slot + 1) begin
          if (lk_valid[slot] && lk_entry[slot*ENTRY_W+:ENTRY_W] == member) begin
            slots = slots + 1'b1;
            assert (lk_head[slot] == entry_head[member]);
            assert (entry_sector[member*SECTOR_W+:2] == slot[1:0]);
          end
        end
        for (slot = 0; slot < BANKS; slot = slot + 1) begin
          if (applied_to(member, slot)) slots = slots + 1'b1;
        end
        assert (slots + in_lookup[member] == ((entry_valid[member] && state_of(
            member
        ) == ST_LOOKUP) ? 1 : 0));
        if (in_lookup[member]) begin
          assert (issued_head[member] == entry_head[member]);
          assert (lookup_bank[member*2+:2] == entry_sector[member*SECTOR_W+:2]);
        end
      end
    end
  end

  // ==========================================================================
  // Registered decisions match their lookups
  // ==========================================================================
  // A registered decision belongs to a valid entry of its bank in lookup,
  // carries its sector and partition, and a found tail is the one chained
  // entry of the sector without a successor.
  integer             stage;
  integer             tail_other;
  reg     [ENTRY_W-1:0] staged;
  reg     [ENTRY_W-1:0] staged_tail;
  reg     [  DEC_W-1:0] staged_kind;
  always @(*) begin
    if (!first) begin
      for (stage = 0; stage < BANKS; stage = stage + 1) begin
        staged      = apply_entry[stage*ENTRY_W+:ENTRY_W];
        staged_tail = apply_tail[stage*ENTRY_W+:ENTRY_W];
        staged_kind = apply_kind[stage*DEC_W+:DEC_W];
        if (apply_valid[stage]) begin
          assert (entry_valid[staged] && state_of(staged) == ST_LOOKUP);
          assert (entry_sector[staged*SECTOR_W+:2] == stage[1:0]);
          assert (apply_sector[stage*SECTOR_W+:SECTOR_W] == sector_of(staged));
          assert (apply_part[stage*PART_W+:PART_W] == entry_part[staged*PART_W+:PART_W]);
`ifdef GK_PROVE_EXCLUSIVE
          if (staged_kind == `GK_DEC_CHAIN) assert (!entry_head[staged]);
          if (apply_found[stage]) begin
            assert (staged_kind == `GK_DEC_CHAIN);
            assert (staged_tail != staged);
            assert (entry_valid[staged_tail] && entry_chained[staged_tail]);
            assert (!entry_has_next[staged_tail]);
            assert (sector_of(staged_tail) == sector_of(staged));
          end else if (staged_kind == `GK_DEC_CHAIN || !entry_head[staged]) begin
            for (tail_other = 0; tail_other < ENTRIES; tail_other = tail_other + 1) begin
              if (tail_other != staged && sector_of(tail_other) == sector_of(staged)) begin
                assert (!entry_chained[tail_other]);
              end
            end
          end
`endif
        end
      end
    end
  end

  // ==========================================================================
  // Carried search results match the entries
  // ==========================================================================
  // The tail found at T3 and carried to T6 is in every cycle the one
  // chained entry of the lookup's sector, other than the lookup's own entry,
  // that has no successor.
`ifdef GK_PROVE_EXCLUSIVE
  integer             carry_bank;
  integer             carry_stage;
  integer             carry_other;
  reg     [ENTRY_W-1:0] carried;
  reg     [ENTRY_W-1:0] carried_tail;
  reg                   carried_found;
  always @(*) begin
    if (!first) begin
      for (carry_stage = 0; carry_stage < 3; carry_stage = carry_stage + 1) begin
        for (carry_bank = 0; carry_bank < BANKS; carry_bank = carry_bank + 1) begin
          carried       = stage_entry[(carry_stage*BANKS+carry_bank)*ENTRY_W+:ENTRY_W];
          carried_found = carry_found[carry_bank*3+carry_stage];
          carried_tail  = carry_tail[(carry_bank*3+carry_stage)*ENTRY_W+:ENTRY_W];
          if (stage_valid[carry_stage*BANKS+carry_bank]) begin
            assert (in_lookup[carried] && searched[carried]);
            if (carried_found) begin
              assert (carried_tail != carried);
              assert (entry_chained[carried_tail] && !entry_has_next[carried_tail]);
              assert (sector_of(carried_tail) == sector_of(carried));
            end
            for (carry_other = 0; carry_other < ENTRIES; carry_other = carry_other + 1) begin
              if (carry_other != carried && entry_chained[carry_other] &&
                  !entry_has_next[carry_other] && sector_of(carry_other) == sector_of(carried)) begin
                assert (carried_found);
              end
            end
          end
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Picked entries wait to be issued
  // ==========================================================================
  integer             pick_bank;
  reg     [ENTRY_W-1:0] picked;
  always @(*) begin
    if (!first) begin
      for (pick_bank = 0; pick_bank < BANKS; pick_bank = pick_bank + 1) begin
        picked = cand_entry[pick_bank*ENTRY_W+:ENTRY_W];
        if (cand_valid[pick_bank]) begin
          assert (entry_valid[picked] && entry_sector[picked*SECTOR_W+:2] == pick_bank[1:0]);
          assert (state_of(picked) == ST_ISSUE ||
                  (state_of(picked) == ST_REPLAY && entry_due[picked]));
        end
      end
    end
  end

  // ==========================================================================
  // Reserved-tracker bound
  // ==========================================================================
  // Every presented piece, whatever its partition and the reserves, is taken
  // within BOUND cycles of a run in which every bank takes a lookup, because
  // a loaded piece always finds a free entry. A cycle in which some bank
  // stalls starts the count again, so the proof covers every state that the
  // run can start from.
`ifdef GK_PROVE_BOUND
  reg     [WAIT_W-1:0] waited[0:NUM_SP-1];
  integer              wait_port;

  always @(posedge clk) begin
    for (wait_port = 0; wait_port < NUM_SP; wait_port = wait_port + 1) begin
      if (!rst_n || !sp_req_valid[wait_port] || sp_req_ready[wait_port] || !(&lk_ready))
        waited[wait_port] <= 0;
      else if (waited[wait_port] != {WAIT_W{1'b1}})
        waited[wait_port] <= waited[wait_port] + 1'b1;
    end
  end

  // The held counts match the entries, so the claims are sound
  integer             held_part;
  integer             held_entry;
  reg     [ENTRY_W:0] held_count;
  always @(*) begin
    if (!first) begin
      for (wait_port = 0; wait_port < NUM_SP; wait_port = wait_port + 1) begin
        assert (waited[wait_port] <= BOUND);
      end
      for (held_part = 0; held_part < NUM_PART; held_part = held_part + 1) begin
        held_count = 0;
        for (held_entry = 0; held_entry < ENTRIES; held_entry = held_entry + 1) begin
          if (entry_valid[held_entry] && entry_part[held_entry*PART_W+:PART_W] == held_part) begin
            held_count = held_count + 1'b1;
          end
        end
        assert (held[held_part*(ENTRY_W+1)+:ENTRY_W+1] == held_count);
      end
      for (held_entry = 0; held_entry < ENTRIES; held_entry = held_entry + 1) begin
        if (entry_valid[held_entry]) assert (entry_part[held_entry*PART_W+:PART_W] < NUM_PART);
      end
    end
  end
`endif

endmodule

bind gk_tracker gk_tracker_props #(
    .NUM_SP  (NUM_SP),
    .NUM_PART(NUM_PART),
    .ENTRIES (ENTRIES),
    .ENTRY_W (ENTRY_W),
    .BANKS   (BANKS)
) u_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_busy     (init_busy),
    .cfg_reserve   (cfg_reserve),
    .sp_req_valid  (sp_req_valid),
    .sp_req_ready  (sp_req_ready),
    .sp_req_part   (sp_req_part),
    .lk_valid      (lk_valid),
    .lk_ready      (lk_ready),
    .lk_entry      (lk_entry),
    .lk_head       (lk_head),
    .srch_valid    (srch_valid),
    .srch_entry    (srch_entry),
    .srch_sector   (srch_sector),
    .carry_found   (carry_found),
    .carry_tail    (carry_tail),
    .dec_valid     (dec_valid),
    .dec_entry     (dec_entry),
    .dec_kind      (dec_kind),
    .dec_ssaddr    (dec_ssaddr),
    .dec_part      (dec_part),
    .done_valid    (done_valid),
    .done_entry    (done_entry),
    .entry_valid   (entry_valid),
    .entry_head    (entry_head),
    .entry_chained (entry_chained),
    .entry_has_next(entry_has_next),
    .entry_next    (entry_next),
    .entry_state   (entry_state),
    .entry_sector  (entry_sector),
    .entry_part    (entry_part),
    .held          (held),
    .apply_valid   (apply_valid),
    .apply_entry   (apply_entry),
    .apply_kind    (apply_kind),
    .apply_found   (apply_found),
    .apply_tail    (apply_tail),
    .apply_sector  (apply_sector),
    .apply_part    (apply_part),
    .cand_valid    (cand_valid),
    .cand_entry    (cand_entry),
    .entry_due     (entry_due)
);

// ============================================================================
// Token accounting, bound inside the pool
// ============================================================================
// No token is given beyond the unclaimed entries, and the registered picks
// are as many free entries as there are, up to one per port, so a loaded piece
// always finds an entry. The loaded counts match the presented pieces. A
// short pool holds no shared token from the next edge, gives at most one
// reserve token per cycle, and its shortfall never rises until the reserves
// change. A port that has wanted p for a cycle while the pool was not short
// and p's reserve had room for every wanting port holds p's token. A port
// that wants p without its token gets one within 2 * NUM_SP cycles in which
// the reserves hold still and a shared entry is free or spare elsewhere.
module gk_tracker_pool_props #(
    parameter NUM_SP   = 2,
    parameter NUM_PART = 2,
    parameter ENTRIES  = 4,
    parameter ENTRY_W  = 2,
    parameter SP_W     = 2,
    parameter LOAD_W   = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_PART*`GK_RESERVE_W-1:0] cfg_reserve,
    input logic [           NUM_SP*NUM_PART-1:0] want,
    input logic [           NUM_SP*NUM_PART-1:0] port_ok,
    input logic [           NUM_SP*NUM_PART-1:0] rtok_reg,
    input logic [                    NUM_SP-1:0] stok_reg,
    input logic [  NUM_PART*(ENTRY_W+1)-1:0] held,
    input logic [                LOAD_W-1:0] loaded_reg      [0:NUM_PART-1],
    input logic [                   ENTRIES-1:0] entry_free,
    input logic [                    NUM_SP-1:0] pick_valid_reg,
    input logic [            NUM_SP*ENTRY_W-1:0] pick_index_reg,
    input logic [                    NUM_SP-1:0] req_valid,
    input logic [         NUM_SP*`GK_PART_W-1:0] req_part
);

  localparam RES_W = `GK_RESERVE_W;
  localparam PART_W = `GK_PART_W;
  localparam SHARED_WAIT = 2 * NUM_SP;

  // Registered picks are free, in range, distinct and as many as the free
  // entries allow
  integer       pick;
  integer       other_pick;
  reg     [7:0] pick_count;
  reg     [7:0] free_count;
  always @(*) begin
    if (rst_n) begin
      pick_count = 0;
      free_count = 0;
      for (pick = 0; pick < ENTRIES; pick = pick + 1) begin
        if (entry_free[pick]) free_count = free_count + 1;
      end
      for (pick = 0; pick < NUM_SP; pick = pick + 1) begin
        if (pick_valid_reg[pick]) begin
          pick_count = pick_count + 1;
          assert (pick_index_reg[pick*ENTRY_W+:ENTRY_W] < ENTRIES);
          assert (entry_free[pick_index_reg[pick*ENTRY_W+:ENTRY_W]]);
          for (other_pick = pick + 1; other_pick < NUM_SP; other_pick = other_pick + 1) begin
            if (pick_valid_reg[other_pick])
              assert (pick_index_reg[pick*ENTRY_W+:ENTRY_W] !=
                      pick_index_reg[other_pick*ENTRY_W+:ENTRY_W]);
          end
        end
      end
`ifdef GK_PROVE_BOUND
      assert (pick_count == ((free_count < NUM_SP) ? free_count : NUM_SP));
`endif
    end
  end

`ifdef GK_PROVE_BOUND
  integer                       part;
  integer                       port;
  reg     [               15:0] claim         [0:NUM_PART-1];
  reg     [               15:0] wanting       [0:NUM_PART-1];
  reg     [               15:0] presented;
  reg     [               15:0] claim_sum;
  reg     [               15:0] shared_held;
  reg     [               15:0] reserve_part;
  reg     [               15:0] short_total;
  reg                           short_now;
  reg                           started = 1'b0;
  reg     [NUM_SP*NUM_PART-1:0] want_prev;
  reg     [NUM_SP*NUM_PART-1:0] rtok_prev;
  reg     [         NUM_SP-1:0] stok_prev;
  reg     [NUM_SP*NUM_PART-1:0] ok_room_prev;
  reg     [ NUM_PART*RES_W-1:0] reserve_prev;
  reg     [               15:0] short_total_prev;
  reg                           short_prev;
  reg                           below_zero_prev;
  reg     [         NUM_SP-1:0] spare_shared;
  reg     [                3:0] shared_waited [0:NUM_SP*NUM_PART-1];

  // Shortfall plus ENTRIES, so that it stays unsigned
  always @(*) begin
    claim_sum   = 0;
    shared_held = 0;
    short_total = 0;
    for (port = 0; port < NUM_SP; port = port + 1) begin
      if (stok_reg[port]) shared_held = shared_held + 1;
    end
    for (part = 0; part < NUM_PART; part = part + 1) begin
      claim[part]   = held[part*(ENTRY_W+1)+:ENTRY_W+1] + loaded_reg[part];
      wanting[part] = 0;
      presented     = 0;
      reserve_part  = cfg_reserve[part*RES_W+:RES_W];
      for (port = 0; port < NUM_SP; port = port + 1) begin
        if (rtok_reg[port*NUM_PART+part]) claim[part] = claim[part] + 1;
        if (want[port*NUM_PART+part]) wanting[part] = wanting[part] + 1;
        if (req_valid[port] && req_part[port*PART_W+:PART_W] == part) presented = presented + 1;
      end
      claim_sum   = claim_sum + claim[part];
      short_total = short_total + ((reserve_part > claim[part]) ? reserve_part : claim[part]);
      if (rst_n) assert (loaded_reg[part] == presented);
    end
    short_total = short_total + shared_held;
    short_now   = (short_total > ENTRIES);
    if (rst_n) assert (claim_sum + shared_held <= ENTRIES);
  end

  always @(posedge clk) begin
    started          <= rst_n;
    want_prev        <= want;
    rtok_prev        <= rtok_reg;
    stok_prev        <= stok_reg;
    reserve_prev     <= cfg_reserve;
    short_total_prev <= short_total;
    short_prev       <= short_now;
    below_zero_prev  <= (short_total < ENTRIES);
    for (part = 0; part < NUM_PART; part = part + 1) begin
      for (port = 0; port < NUM_SP; port = port + 1) begin
        ok_room_prev[port*NUM_PART+part] <= want[port*NUM_PART+part] && !short_now &&
            (claim[part] + wanting[part] <= cfg_reserve[part*RES_W+:RES_W]);
      end
    end
  end

  // A shared token is spare at a port that holds the reserve token of every
  // partition it wants
  always @(*) begin
    for (port = 0; port < NUM_SP; port = port + 1) begin
      spare_shared[port] = stok_reg[port] &&
          !(|(want[port*NUM_PART+:NUM_PART] & ~rtok_reg[port*NUM_PART+:NUM_PART]));
    end
  end

  // Cycles in a row in which a port wants a partition without its token
  // while an entry of the shared part is free or held as a spare token at
  // another port. A change of the reserves starts the count again.
  always @(posedge clk) begin
    for (port = 0; port < NUM_SP; port = port + 1) begin
      for (part = 0; part < NUM_PART; part = part + 1) begin
        if (!rst_n || !want[port*NUM_PART+part] || port_ok[port*NUM_PART+part] ||
            (cfg_reserve != reserve_prev) ||
            !((short_total < ENTRIES) || |(spare_shared & ~(1 << port))))
          shared_waited[port*NUM_PART+part] <= 0;
        else if (shared_waited[port*NUM_PART+part] != 4'hf)
          shared_waited[port*NUM_PART+part] <= shared_waited[port*NUM_PART+part] + 1'b1;
      end
    end
  end

  integer new_tokens;
  always @(*) begin
    if (rst_n && started) begin
      // tokens given when the pool is not short and the reserve has room
      for (part = 0; part < NUM_PART; part = part + 1) begin
        for (port = 0; port < NUM_SP; port = port + 1) begin
          if (ok_room_prev[port*NUM_PART+part]) assert (port_ok[port*NUM_PART+part]);
        end
      end

      // a short pool
      new_tokens = 0;
      for (port = 0; port < NUM_SP * NUM_PART; port = port + 1) begin
        if (rtok_reg[port] && !rtok_prev[port]) new_tokens = new_tokens + 1;
      end
      if (short_prev) begin
        assert (stok_reg == 0);
        assert (new_tokens <= 1);
        if (cfg_reserve == reserve_prev) assert (short_total <= short_total_prev);
      end
      for (port = 0; port < NUM_SP; port = port + 1) begin
        if (stok_reg[port] && !stok_prev[port]) assert (below_zero_prev);
      end
      for (port = 0; port < NUM_SP * NUM_PART; port = port + 1) begin
        assert (shared_waited[port] <= SHARED_WAIT);
      end
    end
  end
`endif

endmodule

bind gk_tracker_pool gk_tracker_pool_props #(
    .NUM_SP  (NUM_SP),
    .NUM_PART(NUM_PART),
    .ENTRIES (ENTRIES),
    .ENTRY_W (ENTRY_W),
    .SP_W    (SP_W),
    .LOAD_W  (LOAD_W)
) u_pool_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_reserve   (cfg_reserve),
    .want          (want),
    .port_ok       (port_ok),
    .rtok_reg      (rtok_reg),
    .stok_reg      (stok_reg),
    .held          (held),
    .loaded_reg    (loaded_reg),
    .entry_free    (entry_free),
    .pick_valid_reg(pick_valid_reg),
    .pick_index_reg(pick_index_reg),
    .req_valid     (req_valid),
    .req_part      (req_part)
);

// ============================================================================
// Harness: four entries, two ports, two partitions, eight sectors
// ============================================================================
module gk_tracker_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_reserve,
    input logic [ 1:0] sp_req_valid,
    input logic [ 1:0] sp_req_write,
    input logic [ 5:0] sp_req_sector,
    input logic [ 1:0] sp_req_part,
    input logic [ 3:0] sp_want,
    input logic [ 1:0] sp_load_valid,
    input logic [ 1:0] sp_load_part,
    input logic [ 3:0] lk_ready,
    input logic [ 3:0] srch_valid,
    input logic [ 7:0] srch_entry,
    input logic [4*`GK_SECTOR_W-1:0] srch_sector,
    input logic [ 3:0] dec_valid,
    input logic [ 7:0] dec_entry,
    input logic [ 7:0] dec_kind,
    input logic [ 7:0] dec_reason,
    input logic [4*`GK_SSADDR_W-1:0] dec_ssaddr,
    input logic [4*`GK_PART_W-1:0] dec_part,
    input logic        done_valid,
    input logic [ 1:0] done_entry,
    input logic        rel_valid,
    input logic [ 2:0] rel_set
);

  localparam SSADDR_W = `GK_SSADDR_W;

  // Sector bits [2:0] are the bank and one more bit; all others are zero
  wire [2*SSADDR_W-1:0] ssaddr = {
    {(SSADDR_W - 7) {1'b0}},
    sp_req_sector[5:3],
    4'd0,
    {(SSADDR_W - 7) {1'b0}},
    sp_req_sector[2:0],
    4'd0
  };

  wire [3:0] sp_port_ok;
  wire [1:0] sp_req_ready;

  // Each port loads a piece only under a token of its partition and only
  // while nothing is presented, presents it from the next cycle, and holds
  // it until it is taken. Nothing is presented without a load.
  reg       first = 1'b1;
  reg [1:0] pending;
  reg [5:0] pending_sector;
  reg [1:0] pending_part;
  reg [1:0] pending_write;
  reg [1:0] loaded;
  reg [1:0] loaded_part;

  always @(posedge clk) begin
    first          <= 1'b0;
    pending        <= sp_req_valid & ~sp_req_ready;
    pending_sector <= sp_req_sector;
    pending_part   <= sp_req_part;
    pending_write  <= sp_req_write;
    loaded         <= rst_n ? sp_load_valid : 2'b00;
    loaded_part    <= sp_load_part;
  end

  integer sp;
  always @(*) begin
    for (sp = 0; sp < 2; sp = sp + 1) begin
      if (first || !rst_n) begin
        assume (!sp_req_valid[sp]);
        assume (!sp_load_valid[sp]);
      end else begin
        assume (sp_req_valid[sp] == (pending[sp] || loaded[sp]));
        if (pending[sp]) begin
          assume (sp_req_sector[sp*3+:3] == pending_sector[sp*3+:3]);
          assume (sp_req_part[sp] == pending_part[sp]);
          assume (sp_req_write[sp] == pending_write[sp]);
        end else if (loaded[sp]) begin
          assume (sp_req_part[sp] == loaded_part[sp]);
        end
        if (sp_load_valid[sp]) begin
          assume (!sp_req_valid[sp]);
          assume (sp_port_ok[sp*2+sp_load_part[sp]]);
        end
      end
    end
  end
  wire [3:0] lk_valid;
  wire [3:0] srch_chain;
  wire       idle;

  gk_tracker #(
      .NUM_SP  (2),
      .NUM_PART(2),
      .ENTRIES (4),
      .ENTRY_W (2),
      .SET_W   (3),
      .BANKS   (4)
  ) u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (1'b0),
      .cfg_reserve      (cfg_reserve),
      .sp_want          (sp_want),
      .sp_load_valid    (sp_load_valid),
      .sp_load_part     ({3'd0, sp_load_part[1], 3'd0, sp_load_part[0]}),
      .sp_port_ok       (sp_port_ok),
      .sp_req_valid     (sp_req_valid),
      .sp_req_ready     (sp_req_ready),
      .sp_req_write     (sp_req_write),
      .sp_req_ssaddr    (ssaddr),
      .sp_req_part      ({3'd0, sp_req_part[1], 3'd0, sp_req_part[0]}),
      .sp_req_tag       (14'd0),
      .sp_req_beat_first(4'd0),
      .sp_req_beat_last (4'd0),
      .sp_req_full      (2'd0),
      .lk_valid         (lk_valid),
      .lk_ready         (lk_ready),
      .lk_entry         (),
      .lk_op            (),
      .lk_head          (),
      .lk_ssaddr        (),
      .lk_part          (),
      .lk_port          (),
      .lk_tag           (),
      .lk_beat_first    (),
      .lk_beat_last     (),
      .lk_full          (),
      .srch_valid       (srch_valid),
      .srch_entry       (srch_entry),
      .srch_sector      (srch_sector),
      .srch_chain       (srch_chain),
      .dec_valid        (dec_valid),
      .dec_entry        (dec_entry),
      .dec_kind         (dec_kind),
      .dec_reason       (dec_reason),
      .dec_ssaddr       (dec_ssaddr),
      .dec_part         (dec_part),
      .done_valid       (done_valid),
      .done_entry       (done_entry),
      .rel_valid        (rel_valid),
      .rel_set          (rel_set),
      .part_held        (),
      .idle             (idle)
  );

endmodule
