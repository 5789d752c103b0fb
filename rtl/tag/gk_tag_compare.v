// ============================================================================
// gk_tag_compare.v : tag bank T4 compare and victim choice
// ============================================================================
`include "gk_defs.vh"

module gk_tag_compare #(
    parameter SET_W    = `GK_SET_W,
    parameter WAYS     = `GK_WAYS,
    parameter WAY_W    = `GK_WAY_W,
    parameter NUM_PART = `GK_NUM_PART,
    parameter ENTRY_W  = `GK_TRK_W,
    parameter INFO_W   = 80,
    parameter DROW_W   = 961,
    parameter ROOM_W   = 3
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration and capacity margins
    // ------------------------------------------------------------------------
    input wire [  NUM_PART*WAYS-1:0] cfg_waymask,
    input wire [NUM_PART*ROOM_W-1:0] cap_room_min,
    input wire [NUM_PART*ROOM_W-1:0] cap_room_max,
    input wire [   `GK_SECTOR_W-1:0] mreq_lo,
    input wire [   `GK_SECTOR_W-1:0] mreq_hi,

    // ------------------------------------------------------------------------
    // T3 stage and search answers
    // ------------------------------------------------------------------------
    input wire                t3_valid,
    input wire [  INFO_W-1:0] t3_info,
    input wire [  DROW_W-1:0] t3_row_data,
    input wire [ 15*WAYS+1:0] t3_err,
    input wire [    WAYS-2:0] t3_plru,
    input wire                t3_hint,
    input wire [    WAYS-1:0] fsrch_busy_ways,
    input wire [    WAYS-1:0] fsrch_wait_ways,
    input wire [    WAYS-1:0] fsrch_busy_sub,
    input wire                fsrch_sector_held,
    input wire                srch_chain,
    input wire                ntp_match,
    input wire [`GK_NT_W-1:0] ntp_slot,

    // ------------------------------------------------------------------------
    // Lookups ahead: T5, T6 and the first shadow
    // ------------------------------------------------------------------------
    input wire                        t5_plru_touch,
    input wire [            WAYS-2:0] t5_plru_next,
    input wire                        t6_charge_valid,
    input wire [      `GK_PART_W-1:0] t6_charge_part,
    input wire                        t6_charge_victim_valid,
    input wire [      `GK_PART_W-1:0] t6_charge_victim_part,
    input wire                        t6_valid,
    input wire [    `GK_SECTOR_W-1:0] t6_sector,
    input wire [            WAYS-1:0] t6_claim,
    input wire                        t6_row_fwd,
    input wire                        t6_patch_write,
    input wire [           WAY_W-1:0] t6_patch_way,
    input wire [ (DROW_W-1)/WAYS-1:0] t6_patch_bits,
    input wire                        t6_flag_clear,
    input wire                        t6_plru_fwd,
    input wire [            WAYS-2:0] t6_plru_data,
    input wire                        shadow_valid,
    input wire [SET_W-`GK_BANK_W-1:0] shadow_row,
    input wire [    `GK_SECTOR_W-1:0] shadow_sector,
    input wire                        shadow_dispatch,
    input wire [           WAY_W-1:0] shadow_way,
    input wire                        t6_waiting,
    input wire                        t6_wb_named,
    input wire [    `GK_SECTOR_W-1:0] t6_wb_sector,
    input wire                        shadow_waiting,
    input wire                        shadow_wb_named,
    input wire [    `GK_SECTOR_W-1:0] shadow_wb_sector,

    // ------------------------------------------------------------------------
    // Victim lock
    // ------------------------------------------------------------------------
    input wire                        lock_valid,
    input wire [SET_W-`GK_BANK_W-1:0] lock_row,
    input wire [           WAY_W-1:0] lock_way,
    input wire [         ENTRY_W-1:0] lock_entry,

    // ------------------------------------------------------------------------
    // T5 stage
    // ------------------------------------------------------------------------
    output wire                    t4_valid,
    output wire [`GK_SSADDR_W-1:0] t4_ssaddr,
    output reg                     t5_valid_reg,
    output reg  [      INFO_W-1:0] t5_info_reg,
    output reg  [      DROW_W-1:0] t5_row_reg,
    output reg  [     15*WAYS+1:0] t5_err_reg,
    output reg  [        WAYS-2:0] t5_plru_reg,
    output reg                     t5_hit_reg,
    output reg  [       WAY_W-1:0] t5_hit_way_reg,
    output reg                     t5_victim_found_reg,
    output reg  [       WAY_W-1:0] t5_victim_way_reg,
    output reg                     t5_victim_busy_reg,
    output reg                     t5_victim_record_reg,
    output reg                     t5_view_stale_reg,
    output reg  [        WAYS-1:0] t5_busy_sub_reg,
    output reg                     t5_chain_reg,
    output reg  [             2:0] t5_same_row_reg,
    output reg  [             2:0] t5_same_sector_reg,
    output reg                     t5_mscope_reg,
    output reg                     t5_mbusy_reg,
    output reg                     t5_cap_req_reg,
    output reg                     t5_cap_victim_valid_reg,
    output reg  [  `GK_PART_W-1:0] t5_cap_victim_part_reg,
    output reg                     t5_hint_reg,
    output reg                     t5_nt_match_reg,
    output reg  [    `GK_NT_W-1:0] t5_nt_slot_reg,
    output reg                     t5_lost_seen_reg,
    output reg                     t5_ordered_reg,
    output reg                     t5_t6_name_reg
);

  `include "gk_tag_info.vh"

  // ==========================================================================
  // Field views
  // ==========================================================================
  reg                     t4_valid_reg;
  reg  [      INFO_W-1:0] t4_info_reg;
  reg  [      DROW_W-1:0] t4_row_reg;
  reg  [       ERR_W-1:0] t4_err_reg;
  reg  [      PLRU_W-1:0] t4_plru_reg;
  reg                     t4_hint_reg;

  wire [       ROW_W-1:0] t3_row = t3_info[I_ROW+:ROW_W];
  wire [       ROW_W-1:0] t4_row = t4_info_reg[I_ROW+:ROW_W];
  wire [       ROW_W-1:0] t5_row = t5_info_reg[I_ROW+:ROW_W];
  wire [       ROW_W-1:0] t6_row = t6_sector[`GK_BANK_W+:ROW_W];

  wire [`GK_SECTOR_W-1:0] t4_sector = t4_info_reg[I_SECTOR+:`GK_SECTOR_W];
  wire [`GK_SECTOR_W-1:0] t5_sector = t5_info_reg[I_SECTOR+:`GK_SECTOR_W];

  wire [  `GK_PART_W-1:0] t4_part = t4_info_reg[I_PART+:`GK_PART_W];
  wire [       TAG_W-1:0] t4_tag = t4_info_reg[I_SECTAG+:TAG_W];

  wire                    t5_internal = t5_info_reg[I_INTERNAL];
  wire [       WAY_W-1:0] t4_mway = t4_info_reg[I_TAG+:WAY_W];
  wire [       WAY_W-1:0] t5_mway = t5_info_reg[I_TAG+:WAY_W];
  wire [             1:0] t4_mkind = t4_info_reg[I_PORT+:2];
  wire                    t5_maint = t5_internal && (t5_info_reg[I_OP+:`GK_OP_W] != `GK_OP_READ);

  assign t4_valid  = t4_valid_reg;
  assign t4_ssaddr = t4_info_reg[I_SSADDR+:`GK_SSADDR_W];

  // ==========================================================================
  // T4 registers
  // ==========================================================================
  wire t3_snoop = t6_row_fwd && (t6_row == t3_row);
  wire t3_plru_snoop = t6_plru_fwd && (t6_row == t3_row);
  wire [DROW_W-1:0] t3_set_row;

  gk_tag_row_patch #(
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .WAY_BITS(WAY_BITS)
  ) u_t3_patch (
      .row       (t3_row_data),
      .apply     (t3_snoop),
      .way_write (t6_patch_write),
      .way       (t6_patch_way),
      .bits      (t6_patch_bits),
      .flag_clear(t6_flag_clear),
      .row_out   (t3_set_row)
  );

  // A patched row must come from the same read as the patch's own row. A
  // lost word that only this read shows may be newer than that row, so it
  // is remembered and the lookup is blocked at T5.
  function lost_word;
    input [ERR_W-1:0] errors;
    begin
      lost_word = (|errors[2*WAYS+:2*WAYS]) || errors[4*WAYS+1];
    end
  endfunction

  reg  t4_lost_seen_reg;
  wire t3_lost = lost_word(t3_err);
  wire t4_lost = t4_lost_seen_reg || lost_word(t4_err_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      t4_valid_reg <= 1'b0;
    end else begin
      t4_valid_reg <= t3_valid;
    end
  end

  always @(posedge clk) begin
    t4_info_reg <= t3_info;
    t4_row_reg <= t3_set_row;
    t4_lost_seen_reg <= t3_snoop && t3_lost;
    t4_err_reg <= t3_snoop ? {ERR_W{1'b0}} : t3_err;
    t4_plru_reg <= t3_plru_snoop ? t6_plru_data : t3_plru;
    t4_hint_reg <= t3_hint;
  end

  // ==========================================================================
  // T4: compare and victim choice
  // ==========================================================================
  wire t4_snoop = t6_row_fwd && (t6_row == t4_row);
  wire [DROW_W-1:0] t4_set_row;

  gk_tag_row_patch #(
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .WAY_BITS(WAY_BITS)
  ) u_t4_patch (
      .row       (t4_row_reg),
      .apply     (t4_snoop),
      .way_write (t6_patch_write),
      .way       (t6_patch_way),
      .bits      (t6_patch_bits),
      .flag_clear(t6_flag_clear),
      .row_out   (t4_set_row)
  );

  wire [ERR_W-1:0] t4_set_err = t4_snoop ? {ERR_W{1'b0}} : t4_err_reg;
  wire [PLRU_W-1:0] t4_set_plru = (t6_plru_fwd && (t6_row == t4_row)) ? t6_plru_data : t4_plru_reg;

  // Victim choice also sees the pseudo-LRU touch of the lookup in T5. It is
  // taken before that lookup's capacity approval is known, and T5 keeps the
  // bits without it, so a refused lookup leaves no trace in the array.
  wire t4_plru_ahead = t5_valid_reg && (t5_row == t4_row) && t5_plru_touch;
  wire [PLRU_W-1:0] t4_pick_plru = t4_plru_ahead ? t5_plru_next : t4_set_plru;

  reg [WAYS-1:0] t4_present;
  reg [WAYS-1:0] t4_match;
  reg [WAYS*`GK_PART_W-1:0] t4_owner;

  integer w;
  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      t4_present[w] = |t4_set_row[w*WAY_BITS+F_VALID+:2*`GK_SUBS];
      t4_match[w] = t4_present[w] && (t4_set_row[w*WAY_BITS+:TAG_W] == t4_tag);
      t4_owner[w*`GK_PART_W+:`GK_PART_W] = t4_set_row[w*WAY_BITS+TAG_W+:`GK_PART_W];
    end
  end

  wire             t4_hit;
  wire [WAY_W-1:0] t4_hit_way;

  gk_prio_enc #(
      .N    (WAYS),
      .IDX_W(WAY_W)
  ) u_hit_way (
      .in   (t4_match),
      .valid(t4_hit),
      .idx  (t4_hit_way)
  );

  // Lookups ahead in the same set
  wire t4_ahead_t5 = t5_valid_reg && (t5_row == t4_row);
  wire t4_ahead_t6 = t6_valid && (t6_row == t4_row);
  wire t4_ahead_s1 = shadow_valid && (shadow_row == t4_row);

  // Locked way. The holder is the only port lookup that may act on it, so a
  // lookup of the set in T5 that is not the holder will replay and does not
  // keep the way busy for the holder.
  wire [WAYS-1:0] one = {{(WAYS - 1) {1'b0}}, 1'b1};
  wire [ENTRY_W-1:0] t4_entry = t4_info_reg[I_ENTRY+:ENTRY_W];
  wire t4_port = t4_valid_reg && !t4_info_reg[I_INTERNAL];
  wire t4_lock_set = t4_port && lock_valid && (lock_row == t4_row);
  wire t4_holder = t4_lock_set && (lock_entry == t4_entry);
  wire t4_locked = t4_lock_set && (lock_entry != t4_entry);
  wire [WAYS-1:0] lock_bit = one << lock_way;
  wire [WAYS-1:0] t5_claim_kept = t4_holder ? ~lock_bit : {WAYS{1'b1}};

  // Busy ways: live records, and ways that lookups ahead in the set claim or
  // dispatched too recently for the record search to have seen
  wire [WAYS-1:0] t5_claim = ({WAYS{t5_hit_reg}} & (one << t5_hit_way_reg)) |
                             ({WAYS{t5_victim_found_reg}} & (one << t5_victim_way_reg));
  wire [WAYS-1:0] t4_busy = fsrch_busy_ways |
                            ({WAYS{t4_ahead_t5 && !t5_internal}} & t5_claim & t5_claim_kept) |
                            ({WAYS{t4_ahead_t5 && t5_maint}} & (one << t5_mway)) |
                            ({WAYS{t4_ahead_t6}} & t6_claim) |
                            ({WAYS{t4_ahead_s1 && shadow_dispatch}} &
                             (one << shadow_way)) |
                            ({WAYS{t4_locked}} & lock_bit);

  wire t4_victim_found;
  wire [WAY_W-1:0] t4_victim_way;

  // ==========================================================================
  // T4: capacity classes
  // ==========================================================================
  // The registered margins miss this bank's charge in T6 and its request in
  // T5. Both are added here, the request as if it will be granted.
  wire [`GK_PART_W-1:0] t5_part = t5_info_reg[I_PART+:`GK_PART_W];
  wire t5_cap_own = t5_cap_victim_valid_reg && (t5_cap_victim_part_reg == t5_part);
  wire t6_cap_own = t6_charge_victim_valid && (t6_charge_victim_part == t6_charge_part);
  wire t5_cap_ahead = t5_valid_reg && t5_cap_req_reg && !t5_cap_own;
  wire t6_cap_ahead = t6_charge_valid && !t6_cap_own;

  reg [NUM_PART-1:0] t4_over_max;
  reg [NUM_PART-1:0] t4_at_max;
  reg [NUM_PART-1:0] t4_above_min;
  reg [NUM_PART-1:0] t4_below_min;
  reg [ROOM_W+1:0] t4_gain;
  reg [ROOM_W+1:0] t4_room_min;
  reg [ROOM_W+1:0] t4_room_max;

  function [ROOM_W+1:0] widen_room;
    input [ROOM_W-1:0] room;
    begin
      widen_room = {{2{room[ROOM_W-1]}}, room};
    end
  endfunction

  integer p;
  always @(*) begin
    for (p = 0; p < NUM_PART; p = p + 1) begin
      t4_gain = {(ROOM_W + 2) {1'b0}};
      if (t6_cap_ahead && (t6_charge_part == p[`GK_PART_W-1:0])) begin
        t4_gain = t4_gain + 1'b1;
      end
      if (t6_cap_ahead && t6_charge_victim_valid &&
          (t6_charge_victim_part == p[`GK_PART_W-1:0])) begin
        t4_gain = t4_gain - 1'b1;
      end
      if (t5_cap_ahead && (t5_part == p[`GK_PART_W-1:0])) begin
        t4_gain = t4_gain + 1'b1;
      end
      if (t5_cap_ahead && t5_cap_victim_valid_reg &&
          (t5_cap_victim_part_reg == p[`GK_PART_W-1:0])) begin
        t4_gain = t4_gain - 1'b1;
      end
      t4_room_min     = widen_room(cap_room_min[p*ROOM_W+:ROOM_W]) + t4_gain;
      t4_room_max     = widen_room(cap_room_max[p*ROOM_W+:ROOM_W]) - t4_gain;
      t4_over_max[p]  = t4_room_max[ROOM_W+1];
      t4_at_max[p]    = t4_room_max[ROOM_W+1] || (t4_room_max == {(ROOM_W + 2) {1'b0}});
      t4_above_min[p] = !t4_room_min[ROOM_W+1] && (t4_room_min != {(ROOM_W + 2) {1'b0}});
      t4_below_min[p] = t4_room_min[ROOM_W+1];
    end
  end

  // ==========================================================================
  // T4: maintenance scope
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAY_BITS-1:0] t4_mbits = t4_set_row[t4_mway*WAY_BITS+:WAY_BITS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`GK_SECTOR_W-1:0] t4_msector = {t4_mbits[0+:TAG_W], t4_info_reg[I_SECTOR+:SET_W]};
  wire [`GK_PART_W-1:0] t4_mowner = t4_mbits[TAG_W+:`GK_PART_W];
  wire [WAYS-1:0] t4_owner_mask = cfg_waymask[t4_mowner*WAYS+:WAYS];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PART-1:0] t4_owner_over = t4_over_max >> t4_mowner;
  /* verilator lint_on UNUSEDSIGNAL */
  reg t4_mscope;

  always @(*) begin
    case (t4_mkind)
      SCOPE_RANGE: t4_mscope = (t4_msector >= mreq_lo) && (t4_msector <= mreq_hi);
      SCOPE_PART:  t4_mscope = (t4_mowner == t4_part);
      SCOPE_ALL:   t4_mscope = 1'b1;
      default:     t4_mscope = !t4_owner_mask[t4_mway] || t4_owner_over[0];
    endcase
  end

  // A way whose fill is not yet issued is no candidate, because that fill
  // may wait for far-memory tokens without limit. Other busy ways stay.
  gk_tag_victim #(
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .NUM_PART(NUM_PART)
  ) u_victim (
      .present     (t4_present),
      .owner       (t4_owner),
      .waymask     (cfg_waymask[t4_part*WAYS+:WAYS] & ~fsrch_wait_ways),
      .part        (t4_part),
      .over_max    (t4_over_max),
      .at_max      (t4_at_max),
      .above_min   (t4_above_min),
      .below_min   (t4_below_min),
      .plru        (t4_pick_plru),
      .prefer_valid(t4_holder),
      .prefer_way  (lock_way),
      .found       (t4_victim_found),
      .way         (t4_victim_way)
  );

  // ==========================================================================
  // T4: busy victim and stale view
  // ==========================================================================
  // A victim held by a record waits for a record release of the set. One
  // claimed only by a lookup ahead in the pipeline retries after a short
  // delay, because no release may follow.
  wire [WAYS-1:0] t4_record_ways = fsrch_busy_ways |
                                   ({WAYS{t4_ahead_s1 && shadow_dispatch}} & (one << shadow_way));
  wire t4_victim_busy = t4_victim_found && t4_busy[t4_victim_way];
  wire t4_victim_record = t4_victim_found && t4_record_ways[t4_victim_way];

  // The lookup in T5 is undecided, and victim choice assumes its install
  // and sees no row change. When it may install or drop a way, a sector
  // miss behind it decides nothing and replays. A miss with the lock holder
  // right behind it in its set waits instead, so that the holder's view is
  // never stale from a port install.
  wire t3_holder = t3_valid && !t3_info[I_INTERNAL] && lock_valid &&
      (lock_entry == t3_info[I_ENTRY+:ENTRY_W]);
  wire t4_yield = t4_port && (lock_entry != t4_entry) && t3_holder && (t3_row == t4_row);
  wire t4_view_stale = (t4_ahead_t5 && ((!t5_internal && t5_cap_req_reg) || t5_maint)) || t4_yield;

  // ==========================================================================
  // T4: order behind waiting dispatches
  // ==========================================================================
  // The sector search saw the fill queue as it was at T3. The waiting
  // dispatches that have left T6 since are compared here. The lookup in T5
  // is compared by sector alone, internal ones included, and its class is
  // known at T5.
  wire t4_t6_named = t6_waiting && ((t6_sector == t4_sector) ||
                                    (t6_wb_named && (t6_wb_sector == t4_sector)));
  wire t4_s1_named = shadow_waiting && ((shadow_sector == t4_sector) ||
                                        (shadow_wb_named && (shadow_wb_sector == t4_sector)));
  wire t4_ordered = fsrch_sector_held || t4_t6_named || t4_s1_named;

  // ==========================================================================
  // T4: capacity request for T5
  // ==========================================================================
  // Every lookup that may install at T5 asks, so that the approval at T5
  // depends on registers only. A miss hinted non-temporal never installs.
  wire t4_port_op = (t4_info_reg[I_OP+:`GK_OP_W] == `GK_OP_READ) ||
                    (t4_info_reg[I_OP+:`GK_OP_W] == `GK_OP_WRITE);
  wire t4_cap_req = t4_valid_reg && !t4_info_reg[I_INTERNAL] && t4_port_op && !t4_hit &&
                    t4_victim_found && !t4_victim_busy && !t4_view_stale &&
                    !t4_set_row[DROW_W-1] && !t4_hint_reg && (t4_info_reg[I_HEAD] || !srch_chain);

  always @(posedge clk) begin
    if (!rst_n) begin
      t5_valid_reg <= 1'b0;
    end else begin
      t5_valid_reg <= t4_valid_reg;
    end
  end

  always @(posedge clk) begin
    t5_info_reg <= t4_info_reg;
    t5_row_reg <= t4_set_row;
    t5_err_reg <= t4_set_err;
    t5_plru_reg <= t4_set_plru;
    t5_hit_reg <= t4_hit;
    t5_hit_way_reg <= t4_hit_way;
    t5_victim_found_reg <= t4_victim_found;
    t5_victim_way_reg <= t4_victim_way;
    t5_victim_busy_reg <= t4_victim_busy;
    t5_victim_record_reg <= t4_victim_record;
    t5_view_stale_reg <= t4_view_stale;
    t5_busy_sub_reg <= fsrch_busy_sub;
    t5_chain_reg <= srch_chain;
    t5_same_row_reg <= {t4_ahead_s1, t4_ahead_t6, t4_ahead_t5};
    t5_same_sector_reg <= {
      t4_ahead_s1 && (shadow_sector == t4_sector),
      t4_ahead_t6 && (t6_sector == t4_sector),
      t4_ahead_t5 && !t5_internal && (t5_sector == t4_sector)
    };
    t5_mscope_reg <= t4_mscope;
    t5_mbusy_reg <= t4_busy[t4_mway];
    t5_cap_req_reg <= t4_cap_req;
    t5_cap_victim_valid_reg <= t4_present[t4_victim_way];
    t5_cap_victim_part_reg <= t4_owner[t4_victim_way*`GK_PART_W+:`GK_PART_W];
    t5_hint_reg <= t4_hint_reg;
    t5_nt_match_reg <= ntp_match;
    t5_nt_slot_reg <= ntp_slot;
    t5_lost_seen_reg <= t4_lost_seen_reg || (t4_snoop && t4_lost);
    t5_ordered_reg <= t4_ordered;
    t5_t6_name_reg <= t4_ahead_t5 && (t5_sector == t4_sector);
  end

endmodule
