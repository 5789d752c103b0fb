// ============================================================================
// gk_tracker_chk.sv : ownership, accounting and handshake checks for gk_tracker
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_chk #(
    parameter int NUM_SP   = 4,
    parameter int NUM_PART = 16,
    parameter int ENTRIES  = 128,
    parameter int ENTRY_W  = 7,
    parameter int SET_W    = 13,
    parameter int BANKS    = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_busy,
    input logic [NUM_PART*`GK_RESERVE_W-1:0] cfg_reserve,

    input logic [           NUM_SP-1:0] sp_req_valid,
    input logic [           NUM_SP-1:0] sp_req_ready,
    input logic [NUM_SP*`GK_PART_W-1:0] sp_req_part,
    input logic [  NUM_SP*NUM_PART-1:0] sp_port_ok,
    input logic [           NUM_SP-1:0] sp_load_valid,
    input logic [NUM_SP*`GK_PART_W-1:0] sp_load_part,
    input logic [   NUM_SP*ENTRY_W-1:0] pick_entry,

    input logic [               BANKS-1:0] lk_valid,
    input logic [               BANKS-1:0] lk_ready,
    input logic [       BANKS*ENTRY_W-1:0] lk_entry,
    input logic [      BANKS*`GK_OP_W-1:0] lk_op,
    input logic [               BANKS-1:0] lk_head,
    input logic [  BANKS*`GK_SSADDR_W-1:0] lk_ssaddr,
    input logic [    BANKS*`GK_PART_W-1:0] lk_part,
    input logic [             BANKS*2-1:0] lk_port,
    input logic [BANKS*`GK_PORT_TAG_W-1:0] lk_tag,
    input logic [    BANKS*`GK_BEAT_W-1:0] lk_beat_first,
    input logic [    BANKS*`GK_BEAT_W-1:0] lk_beat_last,
    input logic [               BANKS-1:0] lk_full,

    input logic [             BANKS-1:0] srch_valid,
    input logic [     BANKS*ENTRY_W-1:0] srch_entry,
    input logic [BANKS*`GK_SECTOR_W-1:0] srch_sector,

    input logic [             BANKS-1:0] dec_valid,
    input logic [     BANKS*ENTRY_W-1:0] dec_entry,
    input logic [   BANKS*`GK_DEC_W-1:0] dec_kind,
    input logic [BANKS*`GK_SSADDR_W-1:0] dec_ssaddr,
    input logic [  BANKS*`GK_PART_W-1:0] dec_part,
    input logic                          done_valid,
    input logic [           ENTRY_W-1:0] done_entry,

    input logic [             ENTRIES-1:0] entry_valid,
    input logic [             ENTRIES-1:0] entry_head,
    input logic [             ENTRIES-1:0] entry_chained,
    input logic [             ENTRIES-1:0] entry_has_next,
    input logic [     ENTRIES*ENTRY_W-1:0] entry_next,
    input logic [           ENTRIES*3-1:0] entry_state,
    input logic [ENTRIES*`GK_SECTOR_W-1:0] entry_sector,
    input logic [  ENTRIES*`GK_PART_W-1:0] entry_part,
    input logic [NUM_PART*(ENTRY_W+1)-1:0] held,
    input logic [            NUM_PART-1:0] part_held,
    input logic                            idle,

    input logic [          BANKS-1:0] apply_valid,
    input logic [  BANKS*ENTRY_W-1:0] apply_entry,
    input logic [BANKS*`GK_DEC_W-1:0] apply_kind,
    input logic [          BANKS-1:0] apply_found,
    input logic [  BANKS*ENTRY_W-1:0] apply_tail,
    input logic [        BANKS*3-1:0] carry_found,
    input logic [BANKS*3*ENTRY_W-1:0] carry_tail,

    input logic [NUM_SP*NUM_PART-1:0] sp_want,
    input logic [NUM_SP*NUM_PART-1:0] pool_rtok,
    input logic [         NUM_SP-1:0] pool_stok,

    input logic               payload_read_valid,
    input logic [ENTRY_W-1:0] payload_read_entry
);

  // ==========================================================================
  // Local names
  // ==========================================================================
  localparam int PART_W = `GK_PART_W;
  localparam int SSADDR_W = `GK_SSADDR_W;
  localparam int SUB_W = `GK_SUB_W;
  localparam int RES_W = `GK_RESERVE_W;
  localparam int COUNT_W = ENTRY_W + 1;
  localparam int BOUND = 3 * NUM_SP + 1;

  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_LOOKUP = 3'd2;
  localparam logic [2:0] ST_CHAIN = 3'd3;
  localparam logic [2:0] ST_BUSY = 3'd5;

  function automatic logic [SSADDR_W-SUB_W-1:0] sector_of(input int entry);
    return entry_sector[entry*(SSADDR_W-SUB_W)+:SSADDR_W-SUB_W];
  endfunction

  function automatic logic [2:0] state_of(input int entry);
    return entry_state[entry*3+:3];
  endfunction

  function automatic int unsigned reserve_of(input int part);
    return int'(cfg_reserve[part*RES_W+:RES_W]);
  endfunction

  // ==========================================================================
  // Independent occupancy model
  // ==========================================================================
  logic [        ENTRIES-1:0] allocated;
  logic [        ENTRIES-1:0] in_lookup;
  logic [        ENTRIES-1:0] allocated_next;
  logic [        ENTRIES-1:0] in_lookup_next;
  logic [          BANKS-1:0] lk_new;
  logic                       alloc_twice;
  logic                       free_twice;
  logic [          BANKS-1:0] dec_valid_prev;
  logic [  BANKS*ENTRY_W-1:0] dec_entry_prev;
  logic [BANKS*`GK_DEC_W-1:0] dec_kind_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) dec_valid_prev <= '0;
    else dec_valid_prev <= dec_valid;
    dec_entry_prev <= dec_entry;
    dec_kind_prev  <= dec_kind;
  end

  always_comb begin
    allocated_next = allocated;
    in_lookup_next = in_lookup;
    alloc_twice    = 1'b0;
    free_twice     = 1'b0;

    for (int sp = 0; sp < NUM_SP; sp++) begin
      if (sp_req_valid[sp] && sp_req_ready[sp]) begin
        automatic int entry = int'(pick_entry[sp*ENTRY_W+:ENTRY_W]);
        if (allocated_next[entry]) alloc_twice = 1'b1;
        allocated_next[entry] = 1'b1;
      end
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      if (lk_valid[bank] && lk_ready[bank]) begin
        in_lookup_next[lk_entry[bank*ENTRY_W+:ENTRY_W]] = 1'b1;
      end
    end

    // A decision takes effect on the entries one cycle after it is presented
    for (int bank = 0; bank < BANKS; bank++) begin
      if (dec_valid[bank]) begin
        in_lookup_next[dec_entry[bank*ENTRY_W+:ENTRY_W]] = 1'b0;
      end
      if (dec_valid_prev[bank]) begin
        automatic int entry = int'(dec_entry_prev[bank*ENTRY_W+:ENTRY_W]);
        if (dec_kind_prev[bank*`GK_DEC_W+:`GK_DEC_W] == `GK_DEC_STREAM) begin
          if (!allocated[entry]) free_twice = 1'b1;
          allocated_next[entry] = 1'b0;
        end
      end
    end

    // Completions of the maintenance engine's entry numbers are ignored
    if (done_valid && (int'(done_entry) < ENTRIES)) begin
      if (!allocated[done_entry]) free_twice = 1'b1;
      allocated_next[done_entry] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      in_lookup <= '0;
    end else begin
      allocated <= allocated_next;
      in_lookup <= in_lookup_next;
    end
  end

  // A lookup is new in its first cycle on lk_*
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_lk_new
    logic presented;
    always_ff @(posedge clk) begin
      if (!rst_n) presented <= 1'b0;
      else presented <= lk_valid[bank] && !lk_ready[bank];
    end
    assign lk_new[bank] = lk_valid[bank] && !presented;
  end

  // ==========================================================================
  // Allocation and release
  // ==========================================================================
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_twice);

  a_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !free_twice);

  a_valid_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid == allocated);

  a_done_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && (int'(done_entry) < ENTRIES) |-> state_of(
      int'(done_entry)
  ) == ST_BUSY);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle == (allocated == '0));

  // ==========================================================================
  // Payload reads
  // ==========================================================================
  // A payload read names an allocated entry and never the entry that a port
  // writes in the same cycle, so the RAM's old-word behaviour on a
  // same-address write is never seen.
  logic read_meets_write;

  always_comb begin
    read_meets_write = 1'b0;
    for (int sp = 0; sp < NUM_SP; sp++) begin
      if (sp_req_valid[sp] && sp_req_ready[sp] &&
          pick_entry[sp*ENTRY_W+:ENTRY_W] == payload_read_entry) begin
        read_meets_write = 1'b1;
      end
    end
  end

  a_payload_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_read_valid |-> allocated[payload_read_entry]);

  a_payload_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) payload_read_valid |-> !read_meets_write);

  // ==========================================================================
  // Lookups and decisions
  // ==========================================================================
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_lookup
    wire [  ENTRY_W-1:0] entry = lk_entry[bank*ENTRY_W+:ENTRY_W];
    wire [  ENTRY_W-1:0] dec = dec_entry[bank*ENTRY_W+:ENTRY_W];
    wire [`GK_DEC_W-1:0] kind = dec_kind[bank*`GK_DEC_W+:`GK_DEC_W];

    a_lk_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lk_valid[bank] && !lk_ready[bank] |=> lk_valid[bank]);

    a_lk_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        lk_valid[bank] && !lk_ready[bank] |=> $stable(
        lk_entry[bank*ENTRY_W+:ENTRY_W]
    ) && $stable(
        lk_ssaddr[bank*SSADDR_W+:SSADDR_W]
    ) && $stable(
        lk_head[bank]
    ) && $stable(
        lk_op[bank*`GK_OP_W+:`GK_OP_W]
    ) && $stable(
        lk_part[bank*PART_W+:PART_W]
    ) && $stable(
        lk_tag[bank*`GK_PORT_TAG_W+:`GK_PORT_TAG_W]
    ) && $stable(
        lk_port[bank*2+:2]
    ) && $stable(
        lk_full[bank]
    ) && $stable(
        lk_beat_first[bank*`GK_BEAT_W+:`GK_BEAT_W]
    ) && $stable(
        lk_beat_last[bank*`GK_BEAT_W+:`GK_BEAT_W]
    ));

    a_lk_not_in_lookup :
    assert property (@(posedge clk) disable iff (!rst_n)
        lk_new[bank] |-> !in_lookup[entry] && allocated[entry]);

    a_lk_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        lk_valid[bank] |-> lk_ssaddr[bank*SSADDR_W+SUB_W+:2] == bank[1:0]);

    a_dec_in_lookup :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[bank] |-> in_lookup[dec] && state_of(
        int'(dec)
    ) == ST_LOOKUP);

    a_chain_not_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[bank] && kind == `GK_DEC_CHAIN |-> !entry_head[dec]);

    a_dec_sector :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[bank] |-> dec_ssaddr[bank*SSADDR_W+SUB_W+:SSADDR_W-SUB_W] == sector_of(
        int'(dec)
    ));

    a_dec_part :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[bank] |-> dec_part[bank*PART_W+:PART_W] == entry_part[int'(dec)*PART_W+:PART_W]);
  end

  // ==========================================================================
  // Searches and decisions
  // ==========================================================================
  // The bank does not stall from T3 to T6, so every search is decided three
  // cycles later with the same entry and sector, and nothing else is
  // decided. A registered CHAIN decision links behind the one chained entry
  // of its sector without a successor, or finds none.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_search
    localparam int SECTOR_W = SSADDR_W - SUB_W;

    logic [         2:0] searched;
    logic [ ENTRY_W-1:0] searched_entry [3];
    logic [SECTOR_W-1:0] searched_sector[3];

    always_ff @(posedge clk) begin
      if (!rst_n) searched <= '0;
      else searched <= {searched[1:0], srch_valid[bank]};
      searched_entry[0]  <= srch_entry[bank*ENTRY_W+:ENTRY_W];
      searched_sector[0] <= srch_sector[bank*SECTOR_W+:SECTOR_W];
      for (int stage = 1; stage < 3; stage++) begin
        searched_entry[stage]  <= searched_entry[stage-1];
        searched_sector[stage] <= searched_sector[stage-1];
      end
    end

    a_search_decided :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[bank] == searched[2] && (dec_valid[bank] -> dec_entry[bank*ENTRY_W+:ENTRY_W] ==
        searched_entry[2] && dec_ssaddr[bank*SSADDR_W+SUB_W+:SECTOR_W] == searched_sector[2]));

    wire [ENTRY_W-1:0] applied = apply_entry[bank*ENTRY_W+:ENTRY_W];
    wire [ENTRY_W-1:0] tail = apply_tail[bank*ENTRY_W+:ENTRY_W];
    logic tail_missed;

    always_comb begin
      tail_missed = 1'b0;
      for (int other = 0; other < ENTRIES; other++) begin
        if (other != int'(applied) && entry_chained[other] && !entry_has_next[other] && sector_of(
                other
            ) == sector_of(
                int'(applied)
            )) begin
          tail_missed = 1'b1;
        end
      end
    end

    // Each carried tail is in every cycle the one a search would find
    for (genvar stage = 0; stage < 3; stage++) begin : g_carried
      wire [ENTRY_W-1:0] own = searched_entry[stage];
      wire [ENTRY_W-1:0] carried = carry_tail[(bank*3+stage)*ENTRY_W+:ENTRY_W];
      wire found = carry_found[bank*3+stage];
      logic exists;

      always_comb begin
        exists = 1'b0;
        for (int other = 0; other < ENTRIES; other++) begin
          if (other != int'(own) && entry_chained[other] && !entry_has_next[other] && sector_of(
                  other
              ) == searched_sector[stage]) begin
            exists = 1'b1;
          end
        end
      end

      a_carried_found :
      assert property (@(posedge clk) disable iff (!rst_n) searched[stage] |-> found == exists);

      a_carried_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          searched[stage] && found |-> carried != own && entry_chained[carried] &&
          !entry_has_next[carried] && sector_of(
          int'(carried)
      ) == searched_sector[stage]);
    end

    a_link_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        apply_valid[bank] && apply_found[bank] |-> tail != applied && entry_chained[tail] &&
        !entry_has_next[tail] && sector_of(
        int'(tail)
    ) == sector_of(
        int'(applied)
    ));

    a_link_none :
    assert property (@(posedge clk) disable iff (!rst_n)
        apply_valid[bank] && apply_kind[bank*`GK_DEC_W+:`GK_DEC_W] == `GK_DEC_CHAIN &&
        !apply_found[bank] |-> !tail_missed);
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================
  function automatic logic other_head(input int entry);
    for (int other = 0; other < ENTRIES; other++) begin
      if (other != entry && entry_valid[other] && entry_head[other] && sector_of(
              other
          ) == sector_of(
              entry
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Checked when an entry becomes head, so every pair is seen at least once
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_owner
    logic head_seen;
    always_ff @(posedge clk) begin
      if (!rst_n) head_seen <= 1'b0;
      else head_seen <= entry_valid[entry] && entry_head[entry];
    end

    a_one_head_per_sector :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[entry] && entry_head[entry] && !head_seen |-> !other_head(
        entry
    ));

    a_head_is_chained :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_head[entry] |-> entry_chained[entry] && state_of(
        entry
    ) != ST_BUSY && state_of(
        entry
    ) != ST_FREE);
  end

  // ==========================================================================
  // Chains: nothing lost or duplicated
  // ==========================================================================
  // Every chain is walked from its head. A waiting entry must be met exactly
  // once, in the chain of its own sector, and no walk may run past the
  // number of entries, which would mean a cycle.
  logic [ENTRIES-1:0] chain_met;
  logic [ENTRIES-1:0] chain_met_twice;
  logic [ENTRIES-1:0] chain_wrong_sector;
  logic               chain_cycle;

  always_comb begin
    chain_met          = '0;
    chain_met_twice    = '0;
    chain_wrong_sector = '0;
    chain_cycle        = 1'b0;
    for (int head = 0; head < ENTRIES; head++) begin
      if (entry_valid[head] && entry_head[head]) begin
        automatic int cursor = head;
        automatic int steps = 0;
        while (entry_has_next[cursor] && steps <= ENTRIES) begin
          cursor = int'(entry_next[cursor*ENTRY_W+:ENTRY_W]);
          steps++;
          if (chain_met[cursor]) chain_met_twice[cursor] = 1'b1;
          chain_met[cursor] = 1'b1;
          if (sector_of(cursor) != sector_of(head)) chain_wrong_sector[cursor] = 1'b1;
        end
        if (steps > ENTRIES) chain_cycle = 1'b1;
      end
    end
  end

  a_chain_no_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_cycle);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_chain
    wire waiting = entry_valid[entry] && state_of(entry) == ST_CHAIN;

    a_chain_waiting_met_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting |-> chain_met[entry] && !chain_met_twice[entry] && !chain_wrong_sector[entry]);

    a_chain_met_is_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) chain_met[entry] |-> waiting);
  end

  // ==========================================================================
  // Claims, shortfall and tokens
  // ==========================================================================
  // A partition claims its entries, its pieces loaded at the ports and not
  // yet allocated, and its reserve tokens at the ports. Loaded pieces are
  // counted here from the port handshakes, and tokens are read from the
  // pool's token bits.
  int unsigned model_held   [NUM_PART];
  int unsigned model_loaded [NUM_PART];
  int unsigned model_claim  [NUM_PART];
  int unsigned model_wanting[NUM_PART];
  int unsigned claim_sum;
  int unsigned shared_held;
  int          shortfall;
  int unsigned excess;
  int unsigned reserve_sum;
  logic        reserve_fits;
  int unsigned load_delta   [NUM_PART];
  int unsigned accept_delta [NUM_PART];

  always_comb begin
    excess      = 0;
    reserve_sum = 0;
    claim_sum   = 0;
    shared_held = 0;
    shortfall   = 0;
    for (int sp = 0; sp < NUM_SP; sp++) begin
      if (pool_stok[sp]) shared_held++;
    end
    for (int part = 0; part < NUM_PART; part++) begin
      model_held[part] = 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (allocated[entry] && int'(entry_part[entry*PART_W+:PART_W]) == part) begin
          model_held[part]++;
        end
      end
      model_claim[part]   = model_held[part] + model_loaded[part];
      model_wanting[part] = 0;
      for (int sp = 0; sp < NUM_SP; sp++) begin
        if (pool_rtok[sp*NUM_PART+part]) model_claim[part]++;
        if (sp_want[sp*NUM_PART+part]) model_wanting[part]++;
      end
      claim_sum += model_claim[part];
      reserve_sum += reserve_of(part);
      shortfall += int'((reserve_of(
          part
      ) > model_claim[part]) ? reserve_of(
          part
      ) : model_claim[part]);
      if (model_held[part] > reserve_of(part)) excess += model_held[part] - reserve_of(part);
    end
    shortfall += int'(shared_held) - ENTRIES;
    reserve_fits = (reserve_sum <= ENTRIES);
  end

  always_comb begin
    for (int part = 0; part < NUM_PART; part++) begin
      load_delta[part]   = 0;
      accept_delta[part] = 0;
      for (int sp = 0; sp < NUM_SP; sp++) begin
        if (sp_load_valid[sp] && int'(sp_load_part[sp*PART_W+:PART_W]) == part) load_delta[part]++;
        if (sp_req_valid[sp] && sp_req_ready[sp] && int'(sp_req_part[sp*PART_W+:PART_W]) == part) begin
          accept_delta[part]++;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < NUM_PART; part++) begin
      if (!rst_n) model_loaded[part] <= 0;
      else model_loaded[part] <= model_loaded[part] + load_delta[part] - accept_delta[part];
    end
  end

  for (genvar part = 0; part < NUM_PART; part++) begin : g_held
    a_held_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(held[part*COUNT_W+:COUNT_W]) == model_held[part]);

    // The far regulator's view lags the count by one cycle
    logic held_before;
    always_ff @(posedge clk) held_before <= rst_n && (model_held[part] != 0);

    a_part_held :
    assert property (@(posedge clk) disable iff (!rst_n) part_held[part] == held_before);
  end

  // No token is given beyond the unclaimed entries
  a_claims_fit :
  assert property (@(posedge clk) disable iff (!rst_n) claim_sum + shared_held <= ENTRIES);

  // Entries beyond the reserves never grow past the shared pool
  a_shared_within_pool :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_fits && $stable(
      cfg_reserve
  ) && excess > $past(
      excess
  ) && $past(
      shortfall
  ) <= 0 |-> excess <= ENTRIES - reserve_sum);

  // A short pool holds no shared token from the next edge and gives one
  // only once the shortfall is below zero
  a_short_no_shared :
  assert property (@(posedge clk) disable iff (!rst_n) shortfall > 0 |=> pool_stok == '0);

  for (genvar sp = 0; sp < NUM_SP; sp++) begin : g_shared_issue
    a_shared_given_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !pool_stok[sp] ##1 pool_stok[sp] |-> $past(
        shortfall
    ) < 0);
  end

  // Between commits a positive shortfall never rises
  a_shortfall_falls :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      cfg_reserve
  ) && $past(
      shortfall
  ) > 0 |-> shortfall <= $past(
      shortfall
  ));

  // Shared-token progress: a port that wants a partition without holding
  // its token gets one within SHARED_WAIT cycles in a row in which an entry
  // of the shared part is free or held as a spare shared token at another
  // port (one that holds the reserve token of every partition it wants). A
  // change of the reserves starts the count again.
  localparam int SHARED_WAIT = 2 * NUM_SP;

  logic [NUM_PART*RES_W-1:0] reserve_prev;
  logic [        NUM_SP-1:0] spare_shared;

  always_ff @(posedge clk) reserve_prev <= cfg_reserve;

  always_comb begin
    for (int sp = 0; sp < NUM_SP; sp++) begin
      spare_shared[sp] = pool_stok[sp] &&
          !(|(sp_want[sp*NUM_PART+:NUM_PART] & ~pool_rtok[sp*NUM_PART+:NUM_PART]));
    end
  end

  for (genvar sp = 0; sp < NUM_SP; sp++) begin : g_shared_wait
    for (genvar part = 0; part < NUM_PART; part++) begin : g_part
      int unsigned shared_waited;

      always_ff @(posedge clk) begin
        if (!rst_n || init_busy || !sp_want[sp*NUM_PART+part] || sp_port_ok[sp*NUM_PART+part] ||
            cfg_reserve != reserve_prev ||
            !(shortfall < 0 || |(spare_shared & ~(NUM_SP'(1) << sp)))) begin
          shared_waited <= 0;
        end else begin
          shared_waited <= shared_waited + 1;
        end
      end

      a_shared_progress :
      assert property (@(posedge clk) disable iff (!rst_n) shared_waited <= SHARED_WAIT);
    end
  end

  // A short pool gives at most one reserve token per cycle
  logic [NUM_SP*NUM_PART-1:0] rtok_prev;
  always_ff @(posedge clk) rtok_prev <= pool_rtok;

  a_short_one_token :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      shortfall
  ) > 0 |-> $onehot0(
      pool_rtok & ~rtok_prev
  ));

  // ==========================================================================
  // Reserved-tracker bound
  // ==========================================================================
  // Tokens: a port that wanted p in the last cycle, while the pool was not
  // short and p's reserve had room for every wanting port, holds a token of
  // p. With the port's registered want this is the two token cycles of the
  // specification's bound.
  for (genvar sp = 0; sp < NUM_SP; sp++) begin : g_token
    a_load_token :
    assert property (@(posedge clk) disable iff (!rst_n) sp_load_valid[sp] |->
        int'(sp_load_part[sp*PART_W+:PART_W]) < NUM_PART &&
        sp_port_ok[sp*NUM_PART+int'(sp_load_part[sp*PART_W+:PART_W])]);

    for (genvar part = 0; part < NUM_PART; part++) begin : g_part
      a_token_given :
      assert property (@(posedge clk) disable iff (!rst_n || init_busy)
          sp_want[sp*NUM_PART+part] && shortfall <= 0 &&
          model_claim[part] + model_wanting[part] <= reserve_of(
          part
      ) |=> sp_port_ok[sp*NUM_PART+part]);
    end
  end

  // Allocation: every presented piece is taken within BOUND = 3 * NUM_SP + 1
  // cycles in which every bank takes a lookup (13 cycles in the large build,
  // 7 in the small build), whatever the reserves and their changes. The
  // bank arbiter rotates over three classes (waiting heads, the oldest due
  // replay, port requests) and then over ports, so a held port request wins
  // within 3 * NUM_SP grants, and a loaded piece always has an entry. The
  // wait behind the slave port's weighted round robin is measured by the
  // port unit test against the specification's reserved-tracker bound.
  for (genvar sp = 0; sp < NUM_SP; sp++) begin : g_bound
    int unsigned waited;

    always_ff @(posedge clk) begin
      if (!rst_n || init_busy || !sp_req_valid[sp] || sp_req_ready[sp]) begin
        waited <= 0;
      end else if (&lk_ready) begin
        waited <= waited + 1;
      end
    end

    a_reserved_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= BOUND);
  end

endmodule

bind gk_tracker gk_tracker_chk #(
    .NUM_SP  (NUM_SP),
    .NUM_PART(NUM_PART),
    .ENTRIES (ENTRIES),
    .ENTRY_W (ENTRY_W),
    .SET_W   (SET_W),
    .BANKS   (BANKS)
) u_tracker_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_busy         (init_busy),
    .cfg_reserve       (cfg_reserve),
    .sp_req_valid      (sp_req_valid),
    .sp_req_ready      (sp_req_ready),
    .sp_req_part       (sp_req_part),
    .sp_port_ok        (sp_port_ok),
    .sp_load_valid     (sp_load_valid),
    .sp_load_part      (sp_load_part),
    .pick_entry        (pick_entry),
    .lk_valid          (lk_valid),
    .lk_ready          (lk_ready),
    .lk_entry          (lk_entry),
    .lk_op             (lk_op),
    .lk_head           (lk_head),
    .lk_ssaddr         (lk_ssaddr),
    .lk_part           (lk_part),
    .lk_port           (lk_port),
    .lk_tag            (lk_tag),
    .lk_beat_first     (lk_beat_first),
    .lk_beat_last      (lk_beat_last),
    .lk_full           (lk_full),
    .srch_valid        (srch_valid),
    .srch_entry        (srch_entry),
    .srch_sector       (srch_sector),
    .dec_valid         (dec_valid),
    .dec_entry         (dec_entry),
    .dec_kind          (dec_kind),
    .dec_ssaddr        (dec_ssaddr),
    .dec_part          (dec_part),
    .done_valid        (done_valid),
    .done_entry        (done_entry),
    .entry_valid       (entry_valid),
    .entry_head        (entry_head),
    .entry_chained     (entry_chained),
    .entry_has_next    (entry_has_next),
    .entry_next        (entry_next),
    .entry_state       (entry_state),
    .entry_sector      (entry_sector),
    .entry_part        (entry_part),
    .held              (held),
    .part_held         (part_held),
    .idle              (idle),
    .apply_valid       (apply_valid),
    .apply_entry       (apply_entry),
    .apply_kind        (apply_kind),
    .apply_found       (apply_found),
    .apply_tail        (apply_tail),
    .carry_found       (carry_found),
    .carry_tail        (carry_tail),
    .sp_want           (sp_want),
    .pool_rtok         (u_pool.rtok_reg),
    .pool_stok         (u_pool.stok_reg),
    .payload_read_valid(u_wake.read_valid),
    .payload_read_entry(u_wake.read_entry)
);
