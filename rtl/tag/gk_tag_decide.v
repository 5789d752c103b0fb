// ============================================================================
// gk_tag_decide.v : T5 lookup decision and row update
// ============================================================================
`include "gk_defs.vh"

module gk_tag_decide #(
    parameter SET_W = `GK_SET_W,
    parameter WAYS  = `GK_WAYS,
    parameter WAY_W = `GK_WAY_W,
    parameter TAG_W = `GK_TAG_W
) (
    // ------------------------------------------------------------------------
    // Lookup
    // ------------------------------------------------------------------------
    input wire                  valid,
    input wire                  internal,
    input wire [  `GK_OP_W-1:0] op,
    input wire                  full,
    input wire [ `GK_SUB_W-1:0] sub,
    input wire [`GK_PART_W-1:0] part,
    input wire [     TAG_W-1:0] tag,
    input wire [     SET_W-1:0] set,

    // ------------------------------------------------------------------------
    // Set state, forwarded up to the lookup in T6
    // ------------------------------------------------------------------------
    input wire [WAYS*(TAG_W+`GK_PART_W+2*`GK_SUBS+1):0] row,
    input wire [                              WAYS-2:0] plru,
    input wire                                          hit,
    input wire [                             WAY_W-1:0] hit_way,
    input wire                                          victim_found,
    input wire [                             WAY_W-1:0] victim_way,
    input wire                                          victim_busy,
    input wire                                          victim_record,
    input wire                                          view_stale,

    // ------------------------------------------------------------------------
    // Victim lock
    // ------------------------------------------------------------------------
    input  wire way_locked,
    output wire lock_wait,
    output wire lock_keep,
    output wire lock_aim,

    // ------------------------------------------------------------------------
    // Hazards and resources
    // ------------------------------------------------------------------------
    input wire chain,
    input wire busy_sub,
    input wire stale,
    input wire has_errors,
    input wire has_lost,
    input wire err_block,
    input wire nr_credit_ok,
    input wire fe_credit_ok,
    input wire wait_credit_ok,
    input wire ordered,

    // ------------------------------------------------------------------------
    // NT buffer and hint
    // ------------------------------------------------------------------------
    input  wire                    nt_hit,
    input  wire                    nt_busy,
    input  wire                    miss_hint_nt,
    output wire                    nt_take,
    output wire                    nt_req,
    input  wire                    nt_grant,
    input  wire                    nt_wb,
    input  wire [`GK_SSADDR_W-1:0] nt_wb_ssaddr,
    input  wire                    nt_wb_poison,

    // ------------------------------------------------------------------------
    // Maintenance visit of one way
    // ------------------------------------------------------------------------
    input wire [WAY_W-1:0] maint_way,
    input wire             maint_in_scope,
    input wire             maint_busy,
    input wire             drop_busy,

    // ------------------------------------------------------------------------
    // Maintenance visit of one NT buffer entry
    // ------------------------------------------------------------------------
    input  wire                    maint_nt,
    input  wire                    nt_m_valid,
    input  wire                    nt_m_in_scope,
    input  wire                    nt_m_dirty,
    input  wire                    nt_m_poison,
    input  wire                    nt_m_busy,
    input  wire [`GK_SSADDR_W-1:0] nt_m_ssaddr,
    input  wire [  `GK_PART_W-1:0] nt_m_part,
    output wire                    nt_m_take,
    input  wire                    nt_sector_held,
    input  wire                    nt_flush_free,
    output wire                    flush,

    // ------------------------------------------------------------------------
    // Capacity approval
    // ------------------------------------------------------------------------
    output wire                  cap_req_valid,
    output wire                  cap_req_victim_valid,
    output wire [`GK_PART_W-1:0] cap_req_victim_part,
    input  wire                  cap_grant,

    // ------------------------------------------------------------------------
    // Decision
    // ------------------------------------------------------------------------
    output reg  [   `GK_DEC_W-1:0] dec_kind,
    output reg  [   `GK_RPL_W-1:0] dec_reason,
    output wire                    stream,
    output wire                    dispatch,
    output wire                    waits,
    output reg  [ `GK_FE_OP_W-1:0] fe_op,
    output wire [       WAY_W-1:0] action_way,
    output wire                    wb_valid,
    output wire [`GK_SECTOR_W-1:0] wb_sector,
    output wire [    `GK_SUBS-1:0] wb_mask,
    output wire [    `GK_SUBS-1:0] wb_poison,
    output wire [  `GK_PART_W-1:0] wb_part,
    output wire                    repend,
    output wire                    maint,
    output wire                    maint_retry,
    output wire                    maint_drop,
    output wire [  `GK_PART_W-1:0] maint_drop_part,
    output wire                    maint_announce,
    output wire                    clear_done,
    output wire                    fix_done,
    output wire                    fix_retry,

    // ------------------------------------------------------------------------
    // Updates
    // ------------------------------------------------------------------------
    output wire [WAYS*(TAG_W+`GK_PART_W+2*`GK_SUBS+1):0] row_next,
    output wire                                          row_write,
    output wire                                          patch_write,
    output wire [                             WAY_W-1:0] patch_way,
    output wire [         TAG_W+`GK_PART_W+2*`GK_SUBS:0] patch_bits,
    output wire                                          flag_clear,
    output wire                                          way_change,
    output wire                                          lost_change,
    output wire                                          err_load,
    output wire [                              WAYS-2:0] plru_next,
    output wire                                          plru_write,
    output wire                                          plru_touch_early,
    output wire                                          hint_write,
    output wire [                        `GK_PART_W-1:0] hint_part,
    output wire                                          hint_nt,

    // ------------------------------------------------------------------------
    // Monitor events
    // ------------------------------------------------------------------------
    output wire                  mon_hit,
    output wire                  mon_vsub_inc,
    output wire [`GK_PART_W-1:0] mon_vsub_inc_part,
    output wire                  mon_vsub_dec,
    output wire [`GK_PART_W-1:0] mon_vsub_dec_part,
    output wire [   `GK_SUB_W:0] mon_vsub_dec_count
);

  // ==========================================================================
  // Row fields
  // ==========================================================================
  localparam ID_W = TAG_W + `GK_PART_W;
  localparam ST_W = 2 * `GK_SUBS + 1;
  localparam WAY_BITS = ID_W + ST_W;
  localparam F_PART = TAG_W;
  localparam F_VALID = ID_W;
  localparam F_DIRTY = ID_W + `GK_SUBS;
  localparam F_REUSE = ID_W + 2 * `GK_SUBS;
  localparam FLAG_AT = WAYS * WAY_BITS;

  wire                  write = (op == `GK_OP_WRITE);
  wire                  port_op = (op == `GK_OP_READ) || write;
  wire [  `GK_SUBS-1:0] sub_bit = {{(`GK_SUBS - 1) {1'b0}}, 1'b1} << sub;
  wire                  set_poisoned = row[FLAG_AT];

  wire [  WAY_BITS-1:0] hit_bits = row[hit_way*WAY_BITS+:WAY_BITS];
  wire [  WAY_BITS-1:0] victim_bits = row[victim_way*WAY_BITS+:WAY_BITS];

  wire [  `GK_SUBS-1:0] hit_valid_subs = hit_bits[F_VALID+:`GK_SUBS];
  wire [  `GK_SUBS-1:0] hit_dirty_subs = hit_bits[F_DIRTY+:`GK_SUBS];
  wire                  sub_valid = hit_valid_subs[sub];
  wire                  sub_dirty = hit_dirty_subs[sub];
  wire                  sub_poisoned = !sub_valid && sub_dirty;

  wire [  `GK_SUBS-1:0] victim_valid_subs = victim_bits[F_VALID+:`GK_SUBS];
  wire [  `GK_SUBS-1:0] victim_dirty_subs = victim_bits[F_DIRTY+:`GK_SUBS];
  wire                  victim_present = |(victim_valid_subs | victim_dirty_subs);
  wire [`GK_PART_W-1:0] victim_owner = victim_bits[F_PART+:`GK_PART_W];

  // ==========================================================================
  // Maintenance visit
  // ==========================================================================
  wire [  WAY_BITS-1:0] maint_bits = row[maint_way*WAY_BITS+:WAY_BITS];
  wire [  `GK_SUBS-1:0] maint_valid_subs = maint_bits[F_VALID+:`GK_SUBS];
  wire [  `GK_SUBS-1:0] maint_dirty_subs = maint_bits[F_DIRTY+:`GK_SUBS];
  wire [`GK_PART_W-1:0] maint_owner = maint_bits[F_PART+:`GK_PART_W];
  wire                  maint_present = |(maint_valid_subs | maint_dirty_subs);
  wire                  maint_clean = (op == `GK_OP_CLEAN) || (op == `GK_OP_CLEAN_INVAL);
  wire                  maint_inval = (op == `GK_OP_INVAL) || (op == `GK_OP_CLEAN_INVAL);

  // Internal lookups: a poison clear (READ), a fix-up or a maintenance visit
  wire                  clear = valid && internal && (op == `GK_OP_READ);
  wire                  fixup = valid && internal && (op == `GK_OP_FIXUP);
  assign maint = valid && internal && !clear && !fixup;

  // Every write-back takes a wait credit as well
  wire wait_ok = fe_credit_ok && wait_credit_ok;

  wire maint_act = maint && !maint_nt && maint_present && maint_in_scope;
  wire maint_wb = maint_clean && (|maint_dirty_subs);
  wire maint_gone = maint_inval || (maint_valid_subs == {`GK_SUBS{1'b0}});

  // A dropped sector shares cap_drop with the ECC drain, so the visit waits
  // while the drain may report
  wire maint_block = maint_busy || stale || has_errors || err_block ||
      (maint_wb && !wait_ok) || (maint_gone && drop_busy);
  wire maint_do = maint_act && !maint_block;
  wire maint_dispatch = maint_do && maint_wb;

  // An NT buffer entry in scope is treated as a way of one subsector
  wire nt_visit = maint && maint_nt;
  wire nt_m_wb = maint_clean && (nt_m_dirty || nt_m_poison);
  wire nt_m_act = nt_visit && nt_m_valid && nt_m_in_scope && (maint_inval || nt_m_wb);
  wire nt_m_block = nt_m_busy || (nt_m_wb && !wait_ok);
  wire [`GK_SUBS-1:0] nt_m_bit = {{(`GK_SUBS - 1) {1'b0}}, 1'b1} << nt_m_ssaddr[`GK_SUB_W-1:0];


  assign maint_retry     = (maint_act && maint_block) || (nt_m_act && nt_m_block);
  assign maint_drop      = maint_do && maint_gone;
  assign maint_drop_part = maint_owner;

  // The announcement leaves out the blocking terms to stay early in T5. A
  // blocked visit then only narrows its partition's approvals for two cycles.
  assign maint_announce  = maint_act && maint_gone;

  reg [WAY_BITS-1:0] maint_new_bits;
  always @(*) begin
    maint_new_bits = maint_bits;
    maint_new_bits[F_DIRTY+:`GK_SUBS] = {`GK_SUBS{1'b0}};
    if (maint_inval) begin
      maint_new_bits[F_VALID+:`GK_SUBS] = {`GK_SUBS{1'b0}};
    end
  end

  // ==========================================================================
  // Fix-up of a subsector filled with lost data
  // ==========================================================================
  // The fill engine names the way and the sector, and holds the sector until
  // this row update is decided. The way is checked against the sector
  // because an uncorrectable identity word may have dropped it meanwhile.
  wire fix_match = maint_present && (maint_bits[0+:TAG_W] == tag);
  wire fix_do = fixup && !err_block && fix_match;
  wire fix_was_valid = maint_valid_subs[sub];

  assign fix_done  = fixup && !err_block;
  assign fix_retry = fixup && err_block;

  reg [WAY_BITS-1:0] fix_new_bits;
  always @(*) begin
    fix_new_bits = maint_bits;
    fix_new_bits[F_VALID+:`GK_SUBS] = maint_valid_subs & ~sub_bit;
    fix_new_bits[F_DIRTY+:`GK_SUBS] = maint_dirty_subs | sub_bit;
  end

  // ==========================================================================
  // Outcome before resources
  // ==========================================================================
  wire lookup = valid && !internal;
  wire open_path = lookup && !chain && !stale && port_op && !err_block;
  // In a poisoned set only a hit or a poisoned hit acts on its way. A
  // subsector miss there allocates nothing, like a sector miss.
  wire sub_held = sub_valid || sub_dirty;

  // The subsector is never both in the main array and in the NT buffer. A
  // buffered subsector of a present sector is absent in its way.
  wire nt_here = nt_hit && !(hit && sub_held);
  wire hit_path = open_path && hit && !nt_here && !busy_sub && !way_locked &&
      (sub_held || !set_poisoned);
  wire want_stream = hit_path && !write && sub_valid;
  wire want_hit_dispatch = hit_path && (write || !sub_valid);
  wire want_nt_access = open_path && nt_here && !nt_busy;
  wire want_around = open_path && !nt_here && set_poisoned && !(hit && (sub_held || busy_sub));
  wire sector_miss = open_path && !hit && !nt_here && !set_poisoned;

  // A miss waits for a busy victim instead of placing elsewhere, so where it
  // goes does not depend on when older transfers end
  wire main_miss = sector_miss && !miss_hint_nt;
  wire want_wait = main_miss && (view_stale || (victim_found && (victim_busy || way_locked)));
  wire want_place = main_miss && victim_found && !want_wait;
  wire want_install = want_place && !nt_sector_held;
  wire want_flush = want_place && nt_sector_held;
  wire want_nt_fill = sector_miss && (miss_hint_nt || (!victim_found && !view_stale));

  // Every waiting miss takes the lock or queues for it, and the holder
  // keeps the lock while it still waits for a way of the main array
  assign lock_wait = want_wait;
  assign lock_keep = !open_path || (main_miss && (victim_found || view_stale));
  assign lock_aim  = main_miss && victim_found && !view_stale;

  // ==========================================================================
  // Wait class and credits
  // ==========================================================================
  // A dispatch that the fill queue may hold for far memory also takes one of
  // the bank's wait credits: a fill, a write-around, one with a write-back,
  // and one ordered behind a waiting dispatch of its sector.
  wire hit_waits = ordered || (!sub_dirty && (!write || (!sub_valid && !full)));
  wire around_waits = ordered || write;
  wire install_waits = ordered || !(write && full) || (|victim_dirty_subs);
  wire hit_credit_ok = hit_waits ? wait_ok : fe_credit_ok;
  wire around_credit_ok = around_waits ? wait_ok : fe_credit_ok;
  wire install_credit_ok = install_waits ? wait_ok : fe_credit_ok;

  // NT buffer fills and every maintenance write-back are in the class
  assign waits = !((want_hit_dispatch && !hit_waits) || (want_around && !around_waits) ||
                   (want_nt_access && !ordered) || (want_install && !install_waits));

  // A sector is installed only when none of its subsectors is buffered. The
  // lookup writes back or drops one buffered subsector per pass and replays.
  wire flush_wb = nt_m_dirty || nt_m_poison;
  wire nt_flush = want_flush && nt_flush_free && nt_m_valid && !nt_m_busy && (!flush_wb || wait_ok);
  assign flush = nt_flush && flush_wb;

  assign nt_m_take = (nt_m_act && !nt_m_block) || nt_flush;
  wire nt_m_dispatch = nt_m_take && nt_m_wb;

  assign cap_req_valid        = want_install && install_credit_ok;
  assign cap_req_victim_valid = victim_present;
  assign cap_req_victim_part  = victim_owner;

  assign stream               = want_stream && nr_credit_ok;
  wire install = cap_req_valid && cap_grant;

  assign nt_take = want_nt_access && (ordered ? wait_ok : fe_credit_ok);
  assign nt_req  = want_nt_fill && wait_ok;
  wire nt_fill = nt_req && nt_grant;
  wire nt_op = nt_take || nt_fill;

  assign dispatch = (want_hit_dispatch && hit_credit_ok) || (want_around && around_credit_ok) ||
      install || nt_op || maint_dispatch || nt_m_dispatch || flush;

  // ==========================================================================
  // Decision kind
  // ==========================================================================
  always @(*) begin
    dec_kind   = `GK_DEC_REPLAY;
    dec_reason = `GK_RPL_RESOURCE;
    if (chain) begin
      dec_kind = `GK_DEC_CHAIN;
    end else if (stream) begin
      dec_kind = `GK_DEC_STREAM;
    end else if (dispatch && !flush) begin
      dec_kind = `GK_DEC_DISPATCH;
    end else if (open_path && nt_here) begin
      dec_reason = `GK_RPL_RESOURCE;
    end else if (open_path && hit && busy_sub) begin
      dec_reason = `GK_RPL_INFLIGHT;
    end else if (want_wait) begin
      dec_reason = (victim_record && !view_stale) ? `GK_RPL_INFLIGHT : `GK_RPL_RESOURCE;
    end else if (want_nt_fill || want_flush) begin
      dec_reason = `GK_RPL_RESOURCE;
    end else if (want_install || sector_miss) begin
      dec_reason = (want_install && !install_credit_ok) ? `GK_RPL_RESOURCE : `GK_RPL_CAPACITY;
    end
  end

  // ==========================================================================
  // Fill engine op
  // ==========================================================================
  always @(*) begin
    if (maint) begin
      fe_op = maint_nt ? `GK_FE_NT_CLEAN : `GK_FE_NONE;
    end else if (nt_here) begin
      fe_op = write ? `GK_FE_NT_WRITE_HIT : `GK_FE_NT_READ_HIT;
    end else if (want_flush) begin
      fe_op = `GK_FE_NT_CLEAN;
    end else if (want_nt_fill) begin
      fe_op = !write ? `GK_FE_NT_READ_FILL : full ? `GK_FE_NT_WRITE_FULL : `GK_FE_NT_WRITE_FILL;
    end else if (want_around) begin
      fe_op = write ? `GK_FE_WRITE_AROUND : `GK_FE_POISON_READ;
    end else if (!write) begin
      fe_op = (hit && sub_poisoned) ? `GK_FE_POISON_READ : `GK_FE_READ_FILL;
    end else if (hit && sub_valid) begin
      fe_op = `GK_FE_WRITE_HIT;
    end else if (full) begin
      fe_op = `GK_FE_WRITE_FULL;
    end else begin
      fe_op = (hit && sub_poisoned) ? `GK_FE_WRITE_HIT : `GK_FE_WRITE_FILL;
    end
  end

  assign action_way = maint ? maint_way : hit ? hit_way : victim_way;

  // ==========================================================================
  // Victim write-back
  // ==========================================================================
  // Poisoned subsectors (valid 0, dirty 1) are written back with poison.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAY_BITS-1:0] out_bits = maint ? maint_bits : victim_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`GK_SUBS-1:0] out_valid_subs = out_bits[F_VALID+:`GK_SUBS];
  wire [`GK_SUBS-1:0] out_dirty_subs = out_bits[F_DIRTY+:`GK_SUBS];

  // A displaced dirty or poisoned NT buffer entry is written back through a
  // record of one subsector, charged to the requester.
  wire [`GK_SUBS-1:0] nt_wb_bit = {{(`GK_SUBS - 1) {1'b0}}, 1'b1} << nt_wb_ssaddr[`GK_SUB_W-1:0];

  wire nt_entry_out = nt_visit || want_flush;

  assign wb_valid = (install && (|victim_dirty_subs)) || maint_dispatch || (nt_fill && nt_wb) ||
      nt_m_dispatch || flush;
  assign wb_sector = nt_fill ? nt_wb_ssaddr[`GK_SUB_W+:`GK_SECTOR_W] :
      nt_entry_out ? nt_m_ssaddr[`GK_SUB_W+:`GK_SECTOR_W] : {out_bits[0+:TAG_W], set};
  assign wb_mask = nt_fill ? nt_wb_bit : nt_entry_out ? nt_m_bit : out_dirty_subs;
  assign wb_poison = nt_fill ? (nt_wb_poison ? nt_wb_bit : {`GK_SUBS{1'b0}}) :
      nt_entry_out ? (nt_m_poison ? nt_m_bit : {`GK_SUBS{1'b0}}) :
      (out_dirty_subs & ~out_valid_subs);
  assign wb_part = nt_visit ? nt_m_part : maint ? maint_owner : part;

  // ==========================================================================
  // Way update
  // ==========================================================================
  wire acted = stream || dispatch;
  wire touch = acted && !maint && !want_around && !nt_op && (hit || install);
  wire sets_valid = dispatch && !want_around && ((fe_op == `GK_FE_READ_FILL) ||
                                                 (fe_op == `GK_FE_WRITE_FILL) ||
                                                 (fe_op == `GK_FE_WRITE_FULL));
  wire sets_dirty = dispatch && !want_around && !nt_op && !flush && write;

  wire [WAY_BITS-1:0] old_bits = hit ? hit_bits : victim_bits;
  reg [WAY_BITS-1:0] new_bits;

  always @(*) begin
    new_bits = old_bits;
    if (install) begin
      new_bits                     = {WAY_BITS{1'b0}};
      new_bits[0+:TAG_W]           = tag;
      new_bits[F_PART+:`GK_PART_W] = part;
    end
    if (sets_valid) begin
      new_bits[F_VALID+:`GK_SUBS] = new_bits[F_VALID+:`GK_SUBS] | sub_bit;
    end
    if (sets_dirty) begin
      new_bits[F_DIRTY+:`GK_SUBS] = new_bits[F_DIRTY+:`GK_SUBS] | sub_bit;
    end
    if (acted && hit && sub_valid) begin
      new_bits[F_REUSE] = 1'b1;
    end
  end

  wire own_change = touch && (new_bits != old_bits);

  // ==========================================================================
  // Row update
  // ==========================================================================
  // ECC repairs are written by every lookup that does not chain, so the bad
  // codewords leave the RAM with the first lookup that can report them.
  wire repair = valid && has_errors && !err_block && !(lookup && chain);

  // A port lookup changes its hit or victim way, a maintenance visit or a
  // fix-up the way it names, so one decision changes at most one way. The
  // way and its new bits travel on as a patch, which the younger lookups of
  // the set apply to their own copies of the row.
  assign flag_clear  = clear && set_poisoned && !err_block;
  assign patch_write = own_change || maint_do || fix_do;
  assign patch_way   = (maint_do || fix_do) ? maint_way : action_way;
  assign patch_bits  = fix_do ? fix_new_bits : maint_do ? maint_new_bits : new_bits;

  gk_tag_row_patch #(
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .WAY_BITS(WAY_BITS)
  ) u_patch (
      .row       (row),
      .apply     (1'b1),
      .way_write (patch_write),
      .way       (patch_way),
      .bits      (patch_bits),
      .flag_clear(flag_clear),
      .row_out   (row_next)
  );

  assign row_write   = patch_write || repair || flag_clear;
  assign way_change  = own_change || maint_drop;
  assign lost_change = repair && has_lost;
  assign err_load    = repair;
  assign repend      = clear && err_block;
  assign clear_done  = clear && !err_block;

  // ==========================================================================
  // Pseudo-LRU
  // ==========================================================================
  gk_tag_plru_update #(
      .WAYS (WAYS),
      .WAY_W(WAY_W)
  ) u_plru (
      .plru     (plru),
      .way      (action_way),
      .plru_next(plru_next)
  );

  // A subsector miss fills its way without an access to the pseudo-LRU bits
  assign plru_write = acted && !maint && !want_around && ((hit && sub_held) || install);

  // The same access with an install assumed granted, for victim choice in T4
  assign plru_touch_early = !maint &&
      ((hit && sub_held && (stream || (want_hit_dispatch && hit_credit_ok))) || cap_req_valid);

  // ==========================================================================
  // Hint and monitor
  // ==========================================================================
  // The hint entry is indexed by the victim sector, which is wb_sector.
  wire evict = install && victim_present;

  assign hint_write = evict;
  assign hint_part  = victim_owner;
  assign hint_nt    = !victim_bits[F_REUSE];

  // Valid subsectors are charged to the partition held in the way. A lookup
  // loses them by eviction, a maintenance visit by invalidation and a fix-up
  // by poisoning one subsector, and only one of these acts per cycle.
  wire maint_loss = maint_do && maint_inval;
  wire [`GK_SUBS-1:0] lost_subs = maint_loss ? maint_valid_subs :
                                  fix_do ? (maint_valid_subs & sub_bit) : victim_valid_subs;

  reg [`GK_SUB_W:0] valid_count;
  integer w;
  always @(*) begin
    valid_count = {(`GK_SUB_W + 1) {1'b0}};
    for (w = 0; w < `GK_SUBS; w = w + 1) begin
      valid_count = valid_count + {{`GK_SUB_W{1'b0}}, lost_subs[w]};
    end
  end

  assign mon_hit            = (hit && sub_held) || nt_here;
  assign mon_vsub_inc       = sets_valid && (install || !sub_valid);
  assign mon_vsub_inc_part  = install ? part : hit_bits[F_PART+:`GK_PART_W];
  assign mon_vsub_dec       = evict || maint_loss || (fix_do && fix_was_valid);
  assign mon_vsub_dec_part  = (maint_loss || fix_do) ? maint_owner : victim_owner;
  assign mon_vsub_dec_count = valid_count;

endmodule
