// ============================================================================
// gk_tracker_pool.v : entry tokens, reserves and shared pool per partition
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_pool #(
    parameter NUM_SP   = `GK_NUM_SP,
    parameter NUM_PART = `GK_NUM_PART,
    parameter ENTRIES  = `GK_TRK,
    parameter ENTRY_W  = `GK_TRK_W,
    parameter RELEASES = `GK_BANKS + 1
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [NUM_PART*`GK_RESERVE_W-1:0] cfg_reserve,

    // ------------------------------------------------------------------------
    // Tokens to the slave ports and their use
    // ------------------------------------------------------------------------
    input  wire [  NUM_SP*NUM_PART-1:0] want,
    input  wire [           NUM_SP-1:0] load_valid,
    input  wire [NUM_SP*`GK_PART_W-1:0] load_part,
    output wire [  NUM_SP*NUM_PART-1:0] port_ok,

    // ------------------------------------------------------------------------
    // Presented requests and their acceptance
    // ------------------------------------------------------------------------
    input  wire [           NUM_SP-1:0] req_valid,
    input  wire [NUM_SP*`GK_PART_W-1:0] req_part,
    output reg  [           NUM_SP-1:0] eligible,
    output reg  [   NUM_SP*ENTRY_W-1:0] pick_entry,
    input  wire [           NUM_SP-1:0] accepted,

    // ------------------------------------------------------------------------
    // Entry occupancy
    // ------------------------------------------------------------------------
    input wire [            ENTRIES-1:0] entry_free,
    input wire [            ENTRIES-1:0] entry_freed,
    input wire [           RELEASES-1:0] release_valid,
    input wire [RELEASES*`GK_PART_W-1:0] release_part,

    // ------------------------------------------------------------------------
    // Partition status
    // ------------------------------------------------------------------------
    output wire [NUM_PART*(ENTRY_W+1)-1:0] held,
    output reg  [            NUM_PART-1:0] part_held
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam PART_W = `GK_PART_W;
  localparam RES_W = `GK_RESERVE_W;
  localparam COUNT_W = ENTRY_W + 1;
  localparam WIDE_W = (COUNT_W + 1 > RES_W) ? COUNT_W + 1 : RES_W;
  localparam SUM_W = WIDE_W + $clog2(NUM_PART) + 1;
  localparam SP_W = $clog2(NUM_SP + 1);
  localparam LOAD_W = $clog2(2 * NUM_SP + 1);
  localparam SP_IDX_W = (NUM_SP > 1) ? $clog2(NUM_SP) : 1;

  localparam integer ENTRIES_I = ENTRIES;
  localparam [SUM_W-1:0] ENTRIES_WIDE = ENTRIES_I[SUM_W-1:0];
  localparam [SP_W-1:0] SP_SAT = NUM_SP;
  localparam [PART_W:0] PART_LIMIT = NUM_PART;

  integer part_index;
  integer port_index;
  integer other_index;
  genvar part_gen;
  genvar port_gen;

  // ==========================================================================
  // Free entry picks, one per presented port in port order
  // ==========================================================================
  // The picks are registered. The next ones are the picks not taken this
  // cycle followed by free entries outside the picks, counting the entries
  // freed this cycle, so a port finds exactly as many picks as it would
  // from the entry states of the next cycle.
  localparam PICK_CNT_W = $clog2(NUM_SP + 1);
  localparam [PICK_CNT_W-1:0] PICK_MAX = NUM_SP;

  reg  [        NUM_SP-1:0] pick_valid_reg;
  reg  [NUM_SP*ENTRY_W-1:0] pick_index_reg;
  reg  [       ENTRIES-1:0] pick_mask;
  wire [       ENTRIES-1:0] free_avail;

  always @(*) begin
    pick_mask = {ENTRIES{1'b0}};
    for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
      if (pick_valid_reg[port_index]) begin
        pick_mask[pick_index_reg[port_index*ENTRY_W+:ENTRY_W]] = 1'b1;
      end
    end
  end

  assign free_avail = (entry_free | entry_freed) & ~pick_mask;

  // Free entries from both ends: the lowest and the highest, then the next
  // lowest and the next highest, each found past the ones before it
  localparam ENDS = (NUM_SP + 1) / 2;
  localparam CANDS = 2 * ENDS;

  // A prefix OR in log steps, so the two searches in series stay short
  function automatic [ENTRIES-1:0] lowest_bit;
    input [ENTRIES-1:0] vector;
    reg [ENTRIES-1:0] below;
    integer shift;
    begin
      below = vector << 1;
      for (shift = 1; shift < ENTRIES; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_bit = vector & ~below;
    end
  endfunction

  function automatic [ENTRIES-1:0] highest_bit;
    input [ENTRIES-1:0] vector;
    reg [ENTRIES-1:0] reversed;
    reg [ENTRIES-1:0] found;
    integer index;
    begin
      for (index = 0; index < ENTRIES; index = index + 1) begin
        reversed[index] = vector[ENTRIES-1-index];
      end
      found = lowest_bit(reversed);
      for (index = 0; index < ENTRIES; index = index + 1) begin
        highest_bit[index] = found[ENTRIES-1-index];
      end
    end
  endfunction

  function automatic [ENTRY_W-1:0] encode;
    input [ENTRIES-1:0] onehot;
    integer index;
    begin
      encode = {ENTRY_W{1'b0}};
      for (index = 0; index < ENTRIES; index = index + 1) begin
        if (onehot[index]) begin
          encode = encode | index[ENTRY_W-1:0];
        end
      end
    end
  endfunction

  reg [ENTRIES-1:0] low_left;
  reg [ENTRIES-1:0] high_left;
  reg [ENTRIES-1:0] low_hot;
  reg [ENTRIES-1:0] high_hot;
  reg [CANDS*ENTRY_W-1:0] cand_index;
  reg [CANDS-1:0] cand_ok;
  integer end_index;
  integer cand;

  always @(*) begin
    low_left  = free_avail;
    high_left = free_avail;
    for (end_index = 0; end_index < ENDS; end_index = end_index + 1) begin
      low_hot = lowest_bit(low_left);
      high_hot = highest_bit(high_left);
      cand_index[(2*end_index)*ENTRY_W+:ENTRY_W] = encode(low_hot);
      cand_index[(2*end_index+1)*ENTRY_W+:ENTRY_W] = encode(high_hot);
      low_left = low_left & ~low_hot;
      high_left = high_left & ~high_hot;
    end
    // A candidate repeats the one before it exactly when the free entries
    // have run out
    cand_ok[0] = |free_avail;
    for (cand = 1; cand < CANDS; cand = cand + 1) begin
      cand_ok[cand] = cand_ok[cand-1] &&
          (cand_index[cand*ENTRY_W+:ENTRY_W] != cand_index[(cand-1)*ENTRY_W+:ENTRY_W]);
    end
  end

  // A presented piece was loaded under a token, and no token is given
  // beyond the unclaimed entries, so a pick is always there for it
  reg [   SP_W-1:0] prior_total;
  reg               in_range;
  reg               pick_ok;
  reg [ENTRY_W-1:0] pick_sel;
  reg [ NUM_SP-1:0] pick_used;
  always @(*) begin
    eligible    = {NUM_SP{1'b0}};
    pick_entry  = {(NUM_SP * ENTRY_W) {1'b0}};
    pick_used   = {NUM_SP{1'b0}};
    prior_total = {SP_W{1'b0}};
    for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
      in_range = ({1'b0, req_part[port_index*PART_W+:PART_W]} < PART_LIMIT);
      pick_ok  = 1'b0;
      pick_sel = {ENTRY_W{1'b0}};
      for (other_index = 0; other_index < NUM_SP; other_index = other_index + 1) begin
        if (prior_total == other_index[SP_W-1:0]) begin
          pick_ok  = pick_valid_reg[other_index];
          pick_sel = pick_index_reg[other_index*ENTRY_W+:ENTRY_W];
        end
      end
      pick_entry[port_index*ENTRY_W+:ENTRY_W] = pick_sel;
      if (req_valid[port_index] && in_range && pick_ok) begin
        eligible[port_index] = 1'b1;
        for (other_index = 0; other_index < NUM_SP; other_index = other_index + 1) begin
          if (prior_total == other_index[SP_W-1:0] && accepted[port_index]) begin
            pick_used[other_index] = 1'b1;
          end
        end
        prior_total = prior_total + 1'b1;
      end
    end
  end

  // Next picks: untaken picks first, then free entries from both ends
  reg     [        NUM_SP-1:0] pick_valid_next;
  reg     [NUM_SP*ENTRY_W-1:0] pick_index_next;
  reg     [    PICK_CNT_W-1:0] fill_count;
  reg                          fill_take;
  reg     [       ENTRY_W-1:0] fill_index;
  integer                      slot_index;
  always @(*) begin
    pick_valid_next = {NUM_SP{1'b0}};
    pick_index_next = {(NUM_SP * ENTRY_W) {1'b0}};
    fill_count      = {PICK_CNT_W{1'b0}};
    for (other_index = 0; other_index < 2 * NUM_SP; other_index = other_index + 1) begin
      if (other_index < NUM_SP) begin
        fill_take  = pick_valid_reg[other_index] && !pick_used[other_index];
        fill_index = pick_index_reg[other_index*ENTRY_W+:ENTRY_W];
      end else begin
        fill_take  = cand_ok[other_index-NUM_SP];
        fill_index = cand_index[(other_index-NUM_SP)*ENTRY_W+:ENTRY_W];
      end
      for (slot_index = 0; slot_index < NUM_SP; slot_index = slot_index + 1) begin
        if (fill_take && (fill_count == slot_index[PICK_CNT_W-1:0])) begin
          pick_valid_next[slot_index] = 1'b1;
          pick_index_next[slot_index*ENTRY_W+:ENTRY_W] = fill_index;
        end
      end
      if (fill_take && (fill_count < PICK_MAX)) begin
        fill_count = fill_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
        pick_valid_reg[port_index] <= (port_index < ENTRIES);
        pick_index_reg[port_index*ENTRY_W+:ENTRY_W] <= port_index[ENTRY_W-1:0];
      end
    end else begin
      pick_valid_reg <= pick_valid_next;
      pick_index_reg <= pick_index_next;
    end
  end

  // ==========================================================================
  // Event counts per partition
  // ==========================================================================
  reg     [           SP_W-1:0] accept_count  [0:NUM_PART-1];
  reg     [           SP_W-1:0] load_count    [0:NUM_PART-1];
  reg     [        COUNT_W-1:0] release_count [0:NUM_PART-1];
  reg     [           SP_W-1:0] token_count   [0:NUM_PART-1];

  reg     [NUM_SP*NUM_PART-1:0] rtok_reg;
  reg     [         NUM_SP-1:0] stok_reg;
  reg     [           SP_W-1:0] stok_count;

  integer                       release_index;
  always @(*) begin
    for (part_index = 0; part_index < NUM_PART; part_index = part_index + 1) begin
      accept_count[part_index]  = {SP_W{1'b0}};
      load_count[part_index]    = {SP_W{1'b0}};
      release_count[part_index] = {COUNT_W{1'b0}};
      token_count[part_index]   = {SP_W{1'b0}};
      for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
        if (accepted[port_index] &&
            (req_part[port_index*PART_W+:PART_W] == part_index[PART_W-1:0])) begin
          accept_count[part_index] = accept_count[part_index] + 1'b1;
        end
        if (load_valid[port_index] &&
            (load_part[port_index*PART_W+:PART_W] == part_index[PART_W-1:0])) begin
          load_count[part_index] = load_count[part_index] + 1'b1;
        end
        if (rtok_reg[port_index*NUM_PART+part_index]) begin
          token_count[part_index] = token_count[part_index] + 1'b1;
        end
      end
      for (release_index = 0; release_index < RELEASES; release_index = release_index + 1) begin
        if (release_valid[release_index] &&
            (release_part[release_index*PART_W+:PART_W] == part_index[PART_W-1:0])) begin
          release_count[part_index] = release_count[part_index] + 1'b1;
        end
      end
    end
    stok_count = {SP_W{1'b0}};
    for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
      if (stok_reg[port_index]) begin
        stok_count = stok_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Held entries and loaded pieces not yet accepted
  // ==========================================================================
  reg [COUNT_W-1:0] held_reg  [0:NUM_PART-1];
  reg [ LOAD_W-1:0] loaded_reg[0:NUM_PART-1];

  always @(posedge clk) begin
    for (part_index = 0; part_index < NUM_PART; part_index = part_index + 1) begin
      if (!rst_n) begin
        held_reg[part_index]   <= {COUNT_W{1'b0}};
        loaded_reg[part_index] <= {LOAD_W{1'b0}};
      end else begin
        held_reg[part_index] <= held_reg[part_index]
                                - release_count[part_index]
                                + {{(COUNT_W - SP_W) {1'b0}}, accept_count[part_index]};
        loaded_reg[part_index] <= loaded_reg[part_index]
                                  + {{(LOAD_W - SP_W) {1'b0}}, load_count[part_index]}
                                  - {{(LOAD_W - SP_W) {1'b0}}, accept_count[part_index]};
      end
    end
  end

  generate
    for (part_gen = 0; part_gen < NUM_PART; part_gen = part_gen + 1) begin : g_held
      assign held[part_gen*COUNT_W+:COUNT_W] = held_reg[part_gen];
    end
  endgenerate

  // Partitions holding an entry, registered for the far regulator
  always @(posedge clk) begin
    for (part_index = 0; part_index < NUM_PART; part_index = part_index + 1) begin
      if (!rst_n) begin
        part_held[part_index] <= 1'b0;
      end else begin
        part_held[part_index] <= |held_reg[part_index];
      end
    end
  end

  // ==========================================================================
  // Room for new tokens
  // ==========================================================================
  // A partition claims its entries, its pieces loaded at the ports and its
  // reserve tokens. Shared tokens are charged to the shared part until used.
  // The pool is short when the unclaimed entries do not cover every unmet
  // reserve, which only a commit that raises reserves can cause.
  reg [WIDE_W-1:0] claimed        [0:NUM_PART-1];
  reg [  SP_W-1:0] reserve_room   [0:NUM_PART-1];
  reg [  SP_W-1:0] shared_room;
  reg [WIDE_W-1:0] reserve_wide;
  reg [WIDE_W-1:0] left_wide;
  reg [ SUM_W-1:0] taken;
  reg [ SUM_W-1:0] claim_sum;
  reg [ SUM_W-1:0] shared_left;
  reg              pool_short;
  reg              unclaimed_left;

  always @(*) begin
    taken     = {{(SUM_W - SP_W) {1'b0}}, stok_count};
    claim_sum = {{(SUM_W - SP_W) {1'b0}}, stok_count};
    for (part_index = 0; part_index < NUM_PART; part_index = part_index + 1) begin
      claimed[part_index] = {{(WIDE_W - COUNT_W) {1'b0}}, held_reg[part_index]}
                            + {{(WIDE_W - LOAD_W) {1'b0}}, loaded_reg[part_index]}
                            + {{(WIDE_W - SP_W) {1'b0}}, token_count[part_index]};
      claim_sum = claim_sum + {{(SUM_W - WIDE_W) {1'b0}}, claimed[part_index]};
      reserve_wide = {{(WIDE_W - RES_W) {1'b0}}, cfg_reserve[part_index*RES_W+:RES_W]};
      left_wide = (reserve_wide > claimed[part_index]) ? (reserve_wide - claimed[part_index])
                                                       : {WIDE_W{1'b0}};
      reserve_room[part_index] = (left_wide > {{(WIDE_W - SP_W) {1'b0}}, SP_SAT})
                                 ? SP_SAT : left_wide[SP_W-1:0];
      taken = taken + {{(SUM_W - WIDE_W) {1'b0}},
                       ((reserve_wide > claimed[part_index]) ? reserve_wide : claimed[part_index])};
    end
    shared_left = (ENTRIES_WIDE > taken) ? (ENTRIES_WIDE - taken) : {SUM_W{1'b0}};
    shared_room = (shared_left > {{(SUM_W - SP_W) {1'b0}}, SP_SAT}) ? SP_SAT : shared_left[SP_W-1:0];
    pool_short = (taken > ENTRIES_WIDE);
    unclaimed_left = (claim_sum < ENTRIES_WIDE);
  end

  // ==========================================================================
  // Token issue in rotating port order
  // ==========================================================================
  // Issue is decided from registers only. A port that uses a token in this
  // cycle gets the new one at the same edge, so a port can load every cycle.
  // Port counts are powers of two, so distances wrap in the index width.
  function automatic [SP_W-1:0] rank_of;
    input [NUM_SP-1:0] wanting;
    input [SP_IDX_W-1:0] start;
    input [SP_IDX_W-1:0] port;
    integer other;
    reg [SP_IDX_W-1:0] distance_port;
    reg [SP_IDX_W-1:0] distance_other;
    begin
      rank_of = {SP_W{1'b0}};
      distance_port = port - start;
      for (other = 0; other < NUM_SP; other = other + 1) begin
        distance_other = other[SP_IDX_W-1:0] - start;
        if (wanting[other] && distance_other < distance_port) begin
          rank_of = rank_of + 1'b1;
        end
      end
    end
  endfunction

  reg [       SP_IDX_W-1:0] rptr_reg       [0:NUM_PART-1];
  reg [       SP_IDX_W-1:0] sptr_reg;
  reg [NUM_SP*NUM_PART-1:0] rtok_room;
  reg [NUM_SP*NUM_PART-1:0] rtok_issue;
  reg [         NUM_SP-1:0] stok_issue;
  reg [         NUM_SP-1:0] shared_want;
  reg [         NUM_SP-1:0] stok_wait;
  reg [         NUM_SP-1:0] stok_need;
  reg [         NUM_SP-1:0] stok_reclaim;
  reg [         NUM_SP-1:0] want_part;
  reg [       NUM_PART-1:0] rtok_issue_any;
  reg [NUM_SP*NUM_PART-1:0] rtok_used;
  reg [         NUM_SP-1:0] stok_used;
  reg                       own_token;

  always @(*) begin
    for (part_index = 0; part_index < NUM_PART; part_index = part_index + 1) begin
      for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
        want_part[port_index] = want[port_index*NUM_PART+part_index];
      end
      for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
        rtok_room[port_index*NUM_PART+part_index] = want_part[port_index] &&
            (rank_of(want_part, rptr_reg[part_index], port_index[SP_IDX_W-1:0]) <
             reserve_room[part_index]);
      end
    end

    // Short pool: one reserve token per cycle, lowest port and partition
    // first, and only into an unclaimed entry
    if (pool_short) begin
      rtok_issue = unclaimed_left ? (rtok_room & (~rtok_room + 1'b1)) : {(NUM_SP * NUM_PART) {1'b0}};
    end else begin
      rtok_issue = rtok_room;
    end
    for (part_index = 0; part_index < NUM_PART; part_index = part_index + 1) begin
      rtok_issue_any[part_index] = 1'b0;
      for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
        rtok_issue_any[part_index] = rtok_issue_any[part_index] ||
                                     rtok_issue[port_index*NUM_PART+part_index];
      end
    end

    // A port wants a shared token for a partition whose reserve token it
    // neither holds nor is given. Idle ports get shared tokens only while no
    // port waits for one. With the shared room used up, idle ports could
    // otherwise hold the whole shared part, so their tokens are taken back.
    for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
      shared_want[port_index] = |(want[port_index*NUM_PART+:NUM_PART] &
                                  ~rtok_reg[port_index*NUM_PART+:NUM_PART] &
                                  ~rtok_issue[port_index*NUM_PART+:NUM_PART]);
    end
    stok_wait = shared_want & ~stok_reg;
    stok_need = (|stok_wait) ? shared_want : (shared_want | ~stok_reg);
    for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
      stok_issue[port_index] = stok_need[port_index] &&
          (rank_of(stok_need, sptr_reg, port_index[SP_IDX_W-1:0]) < shared_room);
    end
    stok_reclaim = ((shared_room == {SP_W{1'b0}}) && (|stok_wait)) ? (stok_reg & ~shared_want)
                                                                   : {NUM_SP{1'b0}};
  end

  // A load spends the reserve token of its partition when the port holds
  // one, and the shared token otherwise
  always @(*) begin
    rtok_used = {(NUM_SP * NUM_PART) {1'b0}};
    stok_used = {NUM_SP{1'b0}};
    for (port_index = 0; port_index < NUM_SP; port_index = port_index + 1) begin
      own_token = 1'b0;
      for (part_index = 0; part_index < NUM_PART; part_index = part_index + 1) begin
        if (load_valid[port_index] &&
            load_part[port_index*PART_W+:PART_W] == part_index[PART_W-1:0] &&
            rtok_reg[port_index*NUM_PART+part_index]) begin
          rtok_used[port_index*NUM_PART+part_index] = 1'b1;
          own_token = 1'b1;
        end
      end
      stok_used[port_index] = load_valid[port_index] && !own_token;
    end
  end

  // Reserve tokens of a partition that a port no longer wants are taken
  // back. A shared token stays at an idle port, so the first piece of a
  // burst loads without waiting for a token, until another port waits for
  // it or the pool is short.
  always @(posedge clk) begin
    if (!rst_n) begin
      rtok_reg <= {(NUM_SP * NUM_PART) {1'b0}};
      stok_reg <= {NUM_SP{1'b0}};
      sptr_reg <= {SP_IDX_W{1'b0}};
    end else begin
      rtok_reg <= (rtok_reg & ~rtok_used & want) | rtok_issue;
      stok_reg <= pool_short ? {NUM_SP{1'b0}} : ((stok_reg & ~stok_used & ~stok_reclaim) | stok_issue);
      if (|stok_issue) begin
        sptr_reg <= sptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (part_index = 0; part_index < NUM_PART; part_index = part_index + 1) begin
      if (!rst_n) begin
        rptr_reg[part_index] <= {SP_IDX_W{1'b0}};
      end else if (rtok_issue_any[part_index]) begin
        rptr_reg[part_index] <= rptr_reg[part_index] + 1'b1;
      end
    end
  end

  generate
    for (port_gen = 0; port_gen < NUM_SP; port_gen = port_gen + 1) begin : g_ok
      assign port_ok[port_gen*NUM_PART+:NUM_PART] =
          rtok_reg[port_gen*NUM_PART+:NUM_PART] | {NUM_PART{stok_reg[port_gen]}};
    end
  endgenerate

endmodule
