// ============================================================================
// gk_tag_resolve.v : tag bank T5 decision and T6 outputs
// ============================================================================
`include "gk_defs.vh"

module gk_tag_resolve #(
    parameter SET_W   = `GK_SET_W,
    parameter WAYS    = `GK_WAYS,
    parameter WAY_W   = `GK_WAY_W,
    parameter ENTRY_W = `GK_TRK_W,
    parameter INFO_W  = 80,
    parameter DROW_W  = 961,
    parameter MAINT_ENTRY = `GK_TRK - 2
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // T5 stage
    // ------------------------------------------------------------------------
    input wire                  t5_valid_reg,
    input wire [    INFO_W-1:0] t5_info_reg,
    input wire [    DROW_W-1:0] t5_row_reg,
    input wire [   15*WAYS+1:0] t5_err_reg,
    input wire [      WAYS-2:0] t5_plru_reg,
    input wire                  t5_hit_reg,
    input wire [     WAY_W-1:0] t5_hit_way_reg,
    input wire                  t5_victim_found_reg,
    input wire [     WAY_W-1:0] t5_victim_way_reg,
    input wire                  t5_victim_busy_reg,
    input wire                  t5_victim_record_reg,
    input wire                  t5_view_stale_reg,
    input wire [      WAYS-1:0] t5_busy_sub_reg,
    input wire                  t5_chain_reg,
    input wire [           2:0] t5_same_row_reg,
    input wire [           2:0] t5_same_sector_reg,
    input wire                  t5_mscope_reg,
    input wire                  t5_mbusy_reg,
    input wire                  t5_cap_req_reg,
    input wire                  t5_cap_victim_valid_reg,
    input wire [`GK_PART_W-1:0] t5_cap_victim_part_reg,
    input wire                  t5_hint_reg,
    input wire                  t5_lost_seen_reg,
    input wire                  t5_ordered_reg,
    input wire                  t5_t6_name_reg,

    // ------------------------------------------------------------------------
    // NT buffer access, placement and maintenance visit
    // ------------------------------------------------------------------------
    input  wire                    nt_hit,
    input  wire                    nt_busy,
    output wire                    nt_take,
    output wire                    nt_req,
    input  wire                    nt_grant,
    input  wire                    nt_wb,
    input  wire [`GK_SSADDR_W-1:0] nt_wb_ssaddr,
    input  wire                    nt_wb_poison,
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

    // ------------------------------------------------------------------------
    // Capacity approval, credits and error reporting room
    // ------------------------------------------------------------------------
    output wire                  cap_req_valid,
    output wire [`GK_PART_W-1:0] cap_req_part,
    output wire                  cap_req_victim_valid,
    output wire [`GK_PART_W-1:0] cap_req_victim_part,
    input  wire                  cap_grant,
    output wire                  cap_charge_valid,
    output wire [`GK_PART_W-1:0] cap_charge_part,
    output wire                  cap_charge_victim_valid,
    output wire [`GK_PART_W-1:0] cap_charge_victim_part,
    output wire                  cap_announce_valid,
    output wire [`GK_PART_W-1:0] cap_announce_part,
    output wire                  cap_announce_any,
    input  wire                  nr_credit,
    input  wire                  fe_credit,
    input  wire                  fe_wait_credit,
    input  wire                  err_busy,
    output wire                  repend,

    // ------------------------------------------------------------------------
    // T6 state for the front, compare stage and error drain
    // ------------------------------------------------------------------------
    output wire                        t5_plru_touch,
    output wire [            WAYS-2:0] t5_plru_next,
    output reg                         t6_valid_reg,
    output wire [    `GK_SECTOR_W-1:0] t6_sector,
    output reg  [            WAYS-1:0] t6_claim_reg,
    output wire                        push_valid,
    output wire [          DROW_W-1:0] push_data,
    output reg                         t6_row_write_reg,
    output reg                         t6_patch_write_reg,
    output reg  [           WAY_W-1:0] t6_patch_way_reg,
    output reg  [ (DROW_W-1)/WAYS-1:0] t6_patch_bits_reg,
    output reg                         t6_flag_clear_reg,
    output reg                         t6_plru_write_reg,
    output reg  [            WAYS-2:0] t6_plru_reg,
    output reg                         t6_hint_write_reg,
    output reg  [      `GK_PART_W-1:0] t6_hint_part_reg,
    output reg                         t6_hint_nt_reg,
    output reg                         t6_err_load_reg,
    output reg  [         15*WAYS+1:0] t6_err_reg,
    output wire                        t6_mdrop,
    output reg  [      `GK_PART_W-1:0] t6_mdrop_part_reg,
    output reg                         shadow_valid_reg,
    output reg  [SET_W-`GK_BANK_W-1:0] shadow_row_reg,
    output reg  [    `GK_SECTOR_W-1:0] shadow_sector_reg,
    output wire                        shadow_dispatch,
    output wire [           WAY_W-1:0] shadow_way,
    output wire                        t6_waiting,
    output wire                        t6_wb_named,
    output wire [    `GK_SECTOR_W-1:0] t6_wb_sector,
    output reg                         shadow_waiting_reg,
    output reg                         shadow_wb_named_reg,
    output reg  [    `GK_SECTOR_W-1:0] shadow_wb_sector_reg,

    // ------------------------------------------------------------------------
    // Victim lock
    // ------------------------------------------------------------------------
    output reg                        lock_valid_reg,
    output reg [SET_W-`GK_BANK_W-1:0] lock_row_reg,
    output reg [           WAY_W-1:0] lock_way_reg,
    output reg [         ENTRY_W-1:0] lock_entry_reg,

    // ------------------------------------------------------------------------
    // Decision, dispatches, monitor events and maintenance response (T6)
    // ------------------------------------------------------------------------
    output wire                      dec_valid,
    output wire [       ENTRY_W-1:0] dec_entry,
    output wire [     `GK_DEC_W-1:0] dec_kind,
    output wire [     `GK_RPL_W-1:0] dec_reason,
    output wire                      nr_valid,
    output wire [         SET_W-1:0] nr_set,
    output wire [         WAY_W-1:0] nr_way,
    output wire [     `GK_SUB_W-1:0] nr_sub,
    output wire [    `GK_BEAT_W-1:0] nr_beat_first,
    output wire [    `GK_BEAT_W-1:0] nr_beat_last,
    output wire [               1:0] nr_port,
    output wire [`GK_PORT_TAG_W-1:0] nr_tag,
    output wire                      fe_valid,
    output wire [       ENTRY_W-1:0] fe_entry,
    output wire [   `GK_FE_OP_W-1:0] fe_op,
    output wire [  `GK_SSADDR_W-1:0] fe_ssaddr,
    output wire [    `GK_PART_W-1:0] fe_part,
    output wire [               1:0] fe_port,
    output wire [`GK_PORT_TAG_W-1:0] fe_tag,
    output wire [    `GK_BEAT_W-1:0] fe_beat_first,
    output wire [    `GK_BEAT_W-1:0] fe_beat_last,
    output wire [         WAY_W-1:0] fe_way,
    output wire                      fe_wb_valid,
    output wire [  `GK_SECTOR_W-1:0] fe_wb_sector,
    output wire [      `GK_SUBS-1:0] fe_wb_mask,
    output wire [      `GK_SUBS-1:0] fe_wb_poison,
    output wire [    `GK_PART_W-1:0] fe_wb_part,
    output wire                      fe_wait,
    output wire                      mon_valid,
    output wire [    `GK_PART_W-1:0] mon_part,
    output wire                      mon_hit,
    output wire                      mon_miss,
    output wire                      mon_vsub_inc,
    output wire [    `GK_PART_W-1:0] mon_vsub_inc_part,
    output wire                      mon_vsub_dec,
    output wire [    `GK_PART_W-1:0] mon_vsub_dec_part,
    output wire [       `GK_SUB_W:0] mon_vsub_dec_count,
    output wire                      spclr_done,
    output wire                      fix_done,
    output wire                      fix_retry,
    output wire                      mrsp_valid,
    output wire                      mrsp_retry,
    output wire [         SET_W-1:0] mrsp_set,
    output wire [         WAY_W-1:0] mrsp_way
);

  `include "gk_tag_info.vh"

  // ==========================================================================
  // T6 registers and the two shadows that follow it
  // ==========================================================================
  reg [INFO_W-1:0] t6_info_reg;
  reg [`GK_DEC_W-1:0] t6_kind_reg;
  reg [`GK_RPL_W-1:0] t6_reason_reg;
  reg t6_stream_reg;
  reg t6_dispatch_reg;
  reg t6_wait_reg;
  reg [`GK_FE_OP_W-1:0] t6_fe_op_reg;
  reg [WAY_W-1:0] t6_way_reg;
  reg t6_maint_reg;
  reg t6_flush_reg;
  reg t6_mretry_reg;
  reg t6_mdrop_reg;
  reg [`GK_PART_W-1:0] t6_wb_part_reg;
  reg t6_wb_valid_reg;
  reg [`GK_SECTOR_W-1:0] t6_wb_sector_reg;
  reg [`GK_SUBS-1:0] t6_wb_mask_reg;
  reg [`GK_SUBS-1:0] t6_wb_poison_reg;
  reg t6_way_change_reg;
  reg t6_lost_change_reg;
  reg t6_mon_hit_reg;
  reg t6_mon_vsub_inc_reg;
  reg [`GK_PART_W-1:0] t6_mon_vsub_inc_part_reg;
  reg t6_mon_vsub_dec_reg;
  reg [`GK_PART_W-1:0] t6_mon_vsub_dec_part_reg;
  reg [`GK_SUB_W:0] t6_mon_vsub_dec_count_reg;
  reg t6_clear_done_reg;
  reg t6_fix_done_reg;
  reg t6_fix_retry_reg;

  reg [2*`GK_SUB_W-1:0] shadow_sub_reg;
  reg [1:0] shadow_holds_reg;
  reg [1:0] shadow_dispatch_reg;
  reg [2*WAY_W-1:0] shadow_way_reg;
  reg [2*`GK_SUBS-1:0] shadow_wb_mask_reg;

  // ==========================================================================
  // Field views
  // ==========================================================================
  wire [ROW_W-1:0] t6_row = t6_info_reg[I_ROW+:ROW_W];
  assign t6_sector = t6_info_reg[I_SECTOR+:`GK_SECTOR_W];
  wire [`GK_SUB_W-1:0] t5_sub = t5_info_reg[I_SUB+:`GK_SUB_W];
  wire [`GK_PART_W-1:0] t5_part = t5_info_reg[I_PART+:`GK_PART_W];
  wire [TAG_W-1:0] t5_tag = t5_info_reg[I_SECTAG+:TAG_W];
  wire t5_internal = t5_info_reg[I_INTERNAL];
  wire t6_internal = t6_info_reg[I_INTERNAL];
  wire t6_lookup = t6_valid_reg && !t6_internal;
  wire [WAY_W-1:0] t5_mway = t5_info_reg[I_TAG+:WAY_W];
  wire t5_maint = t5_internal && (t5_info_reg[I_OP+:`GK_OP_W] != `GK_OP_READ);

  wire t6_plru_fwd = t6_valid_reg && t6_plru_write_reg;
  wire t6_row_fwd = t6_valid_reg && t6_row_write_reg;
  wire [WAYS-1:0] one = {{(WAYS - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // T5: forwarding from T6 and the hit recheck
  // ==========================================================================
  // Bit 0 of the same-row flags now names the lookup in T6, bit 1 the first
  // shadow and bit 2 the second.
  wire t5_snoop = t6_row_fwd && t5_same_row_reg[0];
  wire [DROW_W-1:0] t5_set_row;
  wire [ERR_W-1:0] t5_set_err = t5_snoop ? {ERR_W{1'b0}} : t5_err_reg;

  gk_tag_row_patch #(
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .WAY_BITS(WAY_BITS)
  ) u_t5_patch (
      .row       (t5_row_reg),
      .apply     (t5_snoop),
      .way_write (t6_patch_write_reg),
      .way       (t6_patch_way_reg),
      .bits      (t6_patch_bits_reg),
      .flag_clear(t6_flag_clear_reg),
      .row_out   (t5_set_row)
  );

  // A lost word in this lookup's own read that the row written by T6 does
  // not account for may have struck between the two reads. The patch would
  // then be applied to a different row, so the lookup is blocked and reads
  // the row again.
  wire t5_snoop_lost = t5_lost_seen_reg || (t5_snoop && (|t5_err_reg[2*WAYS+:2*WAYS] ||
                                                         t5_err_reg[4*WAYS+1]));
  wire [PLRU_W-1:0] t5_set_plru = (t6_plru_fwd && t5_same_row_reg[0]) ? t6_plru_reg : t5_plru_reg;

  // The lookup in T6 changed at most one way, and only that way can turn
  // this lookup's hit into a miss or its miss into a hit.
  wire t5_way_changed = t5_snoop && t6_way_change_reg;
  wire t5_hit = t5_way_changed ?
      (t5_same_sector_reg[0] || (t5_hit_reg && (t5_hit_way_reg != t6_way_reg))) : t5_hit_reg;
  wire [WAY_W-1:0] t5_hit_way = (t5_way_changed && t5_same_sector_reg[0]) ? t6_way_reg :
                                t5_hit_way_reg;
  wire t5_stale = t5_snoop && t6_lost_change_reg;

  // Records on the hit subsector, including dispatches made since the search.
  // Poison reads, write-arounds and NT buffer ops touch no near location and
  // leave none.
  wire t6_record = t6_valid_reg && t6_dispatch_reg && !t6_fe_op_reg[`GK_FE_NT_BIT] &&
      (t6_wb_valid_reg || (!t6_internal && (t6_fe_op_reg != `GK_FE_POISON_READ) &&
                           (t6_fe_op_reg != `GK_FE_WRITE_AROUND)));

  function own_record;
    input dispatched;
    input [WAY_W-1:0] way;
    input [`GK_SUB_W-1:0] sub;
    input [`GK_SUBS-1:0] wb_mask;
    input [WAY_W-1:0] hit_way;
    input [`GK_SUB_W-1:0] hit_sub;
    begin
      own_record = dispatched && (way == hit_way) && ((sub == hit_sub) || wb_mask[hit_sub]);
    end
  endfunction

  wire t5_busy_sub = t5_busy_sub_reg[t5_hit_way] || (t5_same_row_reg[0] && own_record(
      t6_record,
      t6_way_reg,
      t6_info_reg[I_SUB+:`GK_SUB_W],
      t6_wb_valid_reg ? t6_wb_mask_reg : {`GK_SUBS{1'b0}},
      t5_hit_way,
      t5_sub
  )) || (t5_same_row_reg[1] && own_record(
      shadow_dispatch_reg[0],
      shadow_way_reg[0+:WAY_W],
      shadow_sub_reg[0+:`GK_SUB_W],
      shadow_wb_mask_reg[0+:`GK_SUBS],
      t5_hit_way,
      t5_sub
  )) || (t5_same_row_reg[2] && own_record(
      shadow_dispatch_reg[1],
      shadow_way_reg[WAY_W+:WAY_W],
      shadow_sub_reg[`GK_SUB_W+:`GK_SUB_W],
      shadow_wb_mask_reg[`GK_SUBS+:`GK_SUBS],
      t5_hit_way,
      t5_sub
  ));

  // Chains the tracker cannot see yet: older lookups of the sector that
  // chained or replayed in the last three cycles
  wire t6_holds = t6_lookup && ((t6_kind_reg == `GK_DEC_CHAIN) || (t6_kind_reg == `GK_DEC_REPLAY));
  wire t5_chain = t5_valid_reg && !t5_internal && !t5_info_reg[I_HEAD] &&
      (t5_chain_reg || (t5_same_sector_reg[0] && t6_holds) ||
       (t5_same_sector_reg[1] && shadow_holds_reg[0]) ||
       (t5_same_sector_reg[2] && shadow_holds_reg[1]));

  // Waiting dispatches that the sector search could not see. The ones two
  // and three lookups ahead were compared at T4, and the one in T6 is
  // compared here, from registers.
  assign t6_waiting   = t6_valid_reg && t6_dispatch_reg && t6_wait_reg;
  assign t6_wb_named  = t6_waiting && t6_wb_valid_reg;
  assign t6_wb_sector = t6_wb_sector_reg;
  wire [`GK_SECTOR_W-1:0] t5_sector = t5_info_reg[I_SECTOR+:`GK_SECTOR_W];
  wire t5_ordered = t5_ordered_reg ||
      (t6_waiting && (t5_t6_name_reg || (t6_wb_valid_reg && (t6_wb_sector_reg == t5_sector))));

  // ==========================================================================
  // T5: locked way
  // ==========================================================================
  // A lock handed on keeps its row and way until the new holder's next pass,
  // so the holder is known by its entry alone.
  wire [ROW_W-1:0] t5_row = t5_info_reg[I_ROW+:ROW_W];
  wire [ENTRY_W-1:0] t5_entry = t5_info_reg[I_ENTRY+:ENTRY_W];
  wire t5_port = t5_valid_reg && !t5_internal;
  wire t5_lock_set = t5_port && lock_valid_reg && (lock_row_reg == t5_row);
  wire t5_holder = t5_port && lock_valid_reg && (lock_entry_reg == t5_entry);
  wire t5_locked_set = t5_lock_set && !t5_holder;
  wire [WAY_W-1:0] t5_target_way = t5_hit ? t5_hit_way : t5_victim_way_reg;
  wire t5_way_locked = t5_locked_set && (t5_hit || t5_victim_found_reg) &&
      (t5_target_way == lock_way_reg);

  // ==========================================================================
  // T5: credits and error reporting room
  // ==========================================================================
  reg [`GK_CREDIT_W-1:0] nr_credits_reg;
  reg [`GK_CREDIT_W-1:0] fe_credits_reg;
  reg [`GK_CREDIT_W-1:0] wait_credits_reg;

  wire t5_has_errors = |t5_set_err[0+:4*WAYS+2];
  wire t5_has_lost = |t5_set_err[2*WAYS+:2*WAYS] || t5_set_err[4*WAYS+1];
  wire t5_err_block = t5_has_errors && (err_busy || (t6_valid_reg && t6_err_load_reg));

  // ==========================================================================
  // T5: decision
  // ==========================================================================
  wire [`GK_DEC_W-1:0] decide_kind;
  wire [`GK_RPL_W-1:0] decide_reason;
  wire decide_stream;
  wire decide_dispatch;
  wire decide_waits;
  wire [`GK_FE_OP_W-1:0] decide_fe_op;
  wire [WAY_W-1:0] decide_way;
  wire decide_wb_valid;
  wire [`GK_SECTOR_W-1:0] decide_wb_sector;
  wire [`GK_SUBS-1:0] decide_wb_mask;
  wire [`GK_SUBS-1:0] decide_wb_poison;
  wire [`GK_PART_W-1:0] decide_wb_part;
  wire decide_maint;
  wire decide_flush;
  wire decide_maint_retry;
  wire decide_maint_drop;
  wire [`GK_PART_W-1:0] decide_maint_drop_part;
  wire decide_maint_announce;
  wire [DROW_W-1:0] decide_row;
  wire decide_row_write;
  wire decide_patch_write;
  wire [WAY_W-1:0] decide_patch_way;
  wire [WAY_BITS-1:0] decide_patch_bits;
  wire decide_flag_clear;
  wire decide_way_change;
  wire decide_lost_change;
  wire decide_err_load;
  wire [PLRU_W-1:0] decide_plru;
  wire decide_plru_touch;
  wire decide_cap_want;
  wire decide_victim_valid;
  wire [`GK_PART_W-1:0] decide_victim_part;

  // The approval was asked for at T4 with the victim seen there. It is used
  // only if T5 still sees that victim, so a grant never covers another
  // partition's sector.
  wire cap_match = t5_cap_req_reg && (t5_cap_victim_valid_reg == decide_victim_valid) &&
      (!decide_victim_valid || (t5_cap_victim_part_reg == decide_victim_part));
  wire cap_use = cap_grant && cap_match;
  wire decide_plru_write;
  wire decide_hint_write;
  wire [`GK_PART_W-1:0] decide_hint_part;
  wire decide_hint_nt;
  wire decide_mon_hit;
  wire decide_mon_vsub_inc;
  wire [`GK_PART_W-1:0] decide_mon_vsub_inc_part;
  wire decide_mon_vsub_dec;
  wire [`GK_PART_W-1:0] decide_mon_vsub_dec_part;
  wire [`GK_SUB_W:0] decide_mon_vsub_dec_count;
  wire decide_clear_done;
  wire decide_fix_done;
  wire decide_fix_retry;
  wire decide_lock_wait;
  wire decide_lock_keep;
  wire decide_lock_aim;

  gk_tag_decide #(
      .SET_W(SET_W),
      .WAYS (WAYS),
      .WAY_W(WAY_W),
      .TAG_W(TAG_W)
  ) u_decide (
      .valid               (t5_valid_reg),
      .internal            (t5_internal),
      .op                  (t5_info_reg[I_OP+:`GK_OP_W]),
      .full                (t5_info_reg[I_FULL]),
      .sub                 (t5_sub),
      .part                (t5_part),
      .tag                 (t5_tag),
      .set                 (t5_info_reg[I_SECTOR+:SET_W]),
      .row                 (t5_set_row),
      .plru                (t5_set_plru),
      .hit                 (t5_hit),
      .hit_way             (t5_hit_way),
      .victim_found        (t5_victim_found_reg),
      .victim_way          (t5_victim_way_reg),
      .victim_busy         (t5_victim_busy_reg),
      .victim_record       (t5_victim_record_reg),
      .view_stale          (t5_view_stale_reg),
      .way_locked          (t5_way_locked),
      .lock_wait           (decide_lock_wait),
      .lock_keep           (decide_lock_keep),
      .lock_aim            (decide_lock_aim),
      .chain               (t5_chain),
      .busy_sub            (t5_busy_sub),
      .stale               (t5_stale),
      .has_errors          (t5_has_errors),
      .has_lost            (t5_has_lost),
      .err_block           (t5_err_block || t5_snoop_lost),
      .nr_credit_ok        (nr_credits_reg != {`GK_CREDIT_W{1'b0}}),
      .fe_credit_ok        (fe_credits_reg != {`GK_CREDIT_W{1'b0}}),
      .wait_credit_ok      (wait_credits_reg != {`GK_CREDIT_W{1'b0}}),
      .ordered             (t5_ordered),
      .nt_hit              (nt_hit),
      .nt_busy             (nt_busy),
      .miss_hint_nt        (t5_hint_reg),
      .nt_take             (nt_take),
      .nt_req              (nt_req),
      .nt_grant            (nt_grant),
      .nt_wb               (nt_wb),
      .nt_wb_ssaddr        (nt_wb_ssaddr),
      .nt_wb_poison        (nt_wb_poison),
      .maint_way           (t5_mway),
      .maint_in_scope      (t5_mscope_reg),
      .maint_busy          (t5_mbusy_reg),
      .drop_busy           (err_busy || (t6_valid_reg && t6_err_load_reg)),
      .maint_nt            (t5_info_reg[I_HEAD]),
      .nt_m_valid          (nt_m_valid),
      .nt_m_in_scope       (nt_m_in_scope),
      .nt_m_dirty          (nt_m_dirty),
      .nt_m_poison         (nt_m_poison),
      .nt_m_busy           (nt_m_busy),
      .nt_m_ssaddr         (nt_m_ssaddr),
      .nt_m_part           (nt_m_part),
      .nt_m_take           (nt_m_take),
      .nt_sector_held      (nt_sector_held),
      .nt_flush_free       (nt_flush_free),
      .flush               (decide_flush),
      .cap_req_valid       (decide_cap_want),
      .cap_req_victim_valid(decide_victim_valid),
      .cap_req_victim_part (decide_victim_part),
      .cap_grant           (cap_use),
      .dec_kind            (decide_kind),
      .dec_reason          (decide_reason),
      .stream              (decide_stream),
      .dispatch            (decide_dispatch),
      .waits               (decide_waits),
      .fe_op               (decide_fe_op),
      .action_way          (decide_way),
      .wb_valid            (decide_wb_valid),
      .wb_sector           (decide_wb_sector),
      .wb_mask             (decide_wb_mask),
      .wb_poison           (decide_wb_poison),
      .wb_part             (decide_wb_part),
      .maint               (decide_maint),
      .maint_retry         (decide_maint_retry),
      .maint_drop          (decide_maint_drop),
      .maint_drop_part     (decide_maint_drop_part),
      .maint_announce      (decide_maint_announce),
      .clear_done          (decide_clear_done),
      .fix_done            (decide_fix_done),
      .fix_retry           (decide_fix_retry),
      .repend              (repend),
      .row_next            (decide_row),
      .row_write           (decide_row_write),
      .patch_write         (decide_patch_write),
      .patch_way           (decide_patch_way),
      .patch_bits          (decide_patch_bits),
      .flag_clear          (decide_flag_clear),
      .way_change          (decide_way_change),
      .lost_change         (decide_lost_change),
      .err_load            (decide_err_load),
      .plru_next           (decide_plru),
      .plru_write          (decide_plru_write),
      .plru_touch_early    (decide_plru_touch),
      .hint_write          (decide_hint_write),
      .hint_part           (decide_hint_part),
      .hint_nt             (decide_hint_nt),
      .mon_hit             (decide_mon_hit),
      .mon_vsub_inc        (decide_mon_vsub_inc),
      .mon_vsub_inc_part   (decide_mon_vsub_inc_part),
      .mon_vsub_dec        (decide_mon_vsub_dec),
      .mon_vsub_dec_part   (decide_mon_vsub_dec_part),
      .mon_vsub_dec_count  (decide_mon_vsub_dec_count)
  );

  // ==========================================================================
  // Capacity request, charge and early pseudo-LRU touch
  // ==========================================================================
  reg t6_charge_reg;
  reg t6_charge_victim_valid_reg;
  reg [`GK_PART_W-1:0] t6_charge_victim_part_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t6_charge_reg <= 1'b0;
    end else begin
      t6_charge_reg <= decide_cap_want && cap_use;
    end
  end

  always @(posedge clk) begin
    t6_charge_victim_valid_reg <= decide_victim_valid;
    t6_charge_victim_part_reg  <= decide_victim_part;
  end

  assign cap_req_valid           = t5_valid_reg && t5_cap_req_reg;
  assign cap_req_part            = t5_part;
  assign cap_req_victim_valid    = t5_cap_victim_valid_reg;
  assign cap_req_victim_part     = t5_cap_victim_part_reg;
  assign cap_charge_valid        = t6_charge_reg;
  assign cap_charge_part         = t6_info_reg[I_PART+:`GK_PART_W];
  assign cap_charge_victim_valid = t6_charge_victim_valid_reg;
  assign cap_charge_victim_part  = t6_charge_victim_part_reg;

  assign t5_plru_touch           = t5_valid_reg && decide_plru_touch;
  assign t5_plru_next            = decide_plru;

  // Drops announced at T5. An ECC drop is reported by the drain some cycles
  // later and its partition is not known here, so every take is held from
  // the decision until the drain is empty.
  wire t6_err_loading = t6_valid_reg && t6_err_load_reg;
  assign cap_announce_valid = t5_valid_reg && decide_maint_announce;
  assign cap_announce_part  = decide_maint_drop_part;
  assign cap_announce_any   = (t5_valid_reg && t5_has_lost) || t6_err_loading || err_busy;

  // ==========================================================================
  // Victim lock and waiters
  // ==========================================================================
  // A waiting miss takes the free lock or is marked as a waiter. The holder's
  // last decision hands the lock to the next waiter after it in entry order,
  // and the new holder binds its own row and way at its next pass.
  localparam integer ENTRIES = 1 << ENTRY_W;

  reg [ENTRIES-1:0] waiting_reg;
  wire [ENTRIES-1:0] entry_bit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << t5_entry;

  wire t5_waits = t5_port && (decide_kind == `GK_DEC_REPLAY) && decide_lock_wait;
  wire t5_keeps = (decide_kind == `GK_DEC_REPLAY) && decide_lock_keep;
  wire lock_release = t5_holder && !t5_keeps;
  wire lock_move = t5_holder && t5_keeps && decide_lock_aim;
  wire lock_take = !lock_valid_reg && t5_waits;
  wire waiter_join = lock_valid_reg && !t5_holder && t5_waits;
  wire waiter_leave = t5_port && !t5_keeps;

  // Next waiter in rotating order from the holder
  wire [ENTRIES-1:0] later_waiting = waiting_reg & (({ENTRIES{1'b1}} << lock_entry_reg) << 1);
  wire later_found;
  wire [ENTRY_W-1:0] later_entry;
  wire any_waiting;
  wire [ENTRY_W-1:0] first_entry;

  gk_prio_enc #(
      .N    (ENTRIES),
      .IDX_W(ENTRY_W)
  ) u_later_waiter (
      .in   (later_waiting),
      .valid(later_found),
      .idx  (later_entry)
  );

  gk_prio_enc #(
      .N    (ENTRIES),
      .IDX_W(ENTRY_W)
  ) u_first_waiter (
      .in   (waiting_reg),
      .valid(any_waiting),
      .idx  (first_entry)
  );

  wire [ENTRY_W-1:0] next_holder = later_found ? later_entry : first_entry;
  wire handoff = lock_release && any_waiting;
  wire [ENTRIES-1:0] handoff_bit = {{(ENTRIES - 1) {1'b0}}, handoff} << next_holder;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_valid_reg <= 1'b0;
      waiting_reg    <= {ENTRIES{1'b0}};
    end else begin
      if (lock_release) begin
        lock_valid_reg <= any_waiting;
      end else if (lock_take) begin
        lock_valid_reg <= 1'b1;
      end
      waiting_reg <= (waiting_reg | ({ENTRIES{waiter_join}} & entry_bit)) &
          ~({ENTRIES{waiter_leave}} & entry_bit) & ~handoff_bit;
    end
  end

  always @(posedge clk) begin
    if (lock_take) begin
      lock_entry_reg <= t5_entry;
    end else if (handoff) begin
      lock_entry_reg <= next_holder;
    end
    if (lock_take || lock_move) begin
      lock_row_reg <= t5_row;
      lock_way_reg <= t5_victim_way_reg;
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      nr_credits_reg   <= `GK_NR_CREDITS;
      fe_credits_reg   <= `GK_FE_CREDITS;
      wait_credits_reg <= `GK_FE_WAIT_CREDITS;
    end else begin
      nr_credits_reg <= nr_credits_reg - {{(`GK_CREDIT_W - 1) {1'b0}}, decide_stream} +
                        {{(`GK_CREDIT_W - 1) {1'b0}}, nr_credit};
      fe_credits_reg <= fe_credits_reg - {{(`GK_CREDIT_W - 1) {1'b0}}, decide_dispatch} +
                        {{(`GK_CREDIT_W - 1) {1'b0}}, fe_credit};
      wait_credits_reg <= wait_credits_reg -
          {{(`GK_CREDIT_W - 1) {1'b0}}, decide_dispatch && decide_waits} +
          {{(`GK_CREDIT_W - 1) {1'b0}}, fe_wait_credit};
    end
  end

  // ==========================================================================
  // Row push at the end of T5
  // ==========================================================================
  // The new row goes to the write queue from T5, so T6 keeps only the patch
  // for the younger lookups of the set.
  assign push_valid = t5_valid_reg && decide_row_write;
  assign push_data  = decide_row;

  // ==========================================================================
  // T6
  // ==========================================================================
  wire [WAYS-1:0] t5_claim_final = ({WAYS{t5_hit}} & (one << t5_hit_way)) |
                                   ({WAYS{t5_victim_found_reg}} & (one << t5_victim_way_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      t6_valid_reg <= 1'b0;
    end else begin
      t6_valid_reg <= t5_valid_reg;
    end
  end

  always @(posedge clk) begin
    t6_info_reg <= t5_info_reg;
    t6_kind_reg <= decide_kind;
    t6_reason_reg <= decide_reason;
    t6_stream_reg <= decide_stream;
    t6_dispatch_reg <= decide_dispatch;
    t6_wait_reg <= decide_waits;
    t6_fe_op_reg <= decide_fe_op;
    t6_way_reg <= decide_way;
    t6_claim_reg <= t5_maint ? (one << t5_mway) :
        (t5_internal || nt_take || nt_req || decide_flush || !(decide_stream || decide_dispatch)) ?
        {WAYS{1'b0}} : t5_claim_final;
    t6_maint_reg <= decide_maint;
    t6_flush_reg <= decide_flush;
    t6_mretry_reg <= decide_maint_retry;
    t6_mdrop_reg <= decide_maint_drop;
    t6_mdrop_part_reg <= decide_maint_drop_part;
    t6_wb_part_reg <= decide_wb_part;
    t6_wb_valid_reg <= decide_wb_valid;
    t6_wb_sector_reg <= decide_wb_sector;
    t6_wb_mask_reg <= decide_wb_mask;
    t6_wb_poison_reg <= decide_wb_poison;
    t6_row_write_reg <= decide_row_write;
    t6_patch_write_reg <= decide_patch_write;
    t6_patch_way_reg <= decide_patch_way;
    t6_patch_bits_reg <= decide_patch_bits;
    t6_flag_clear_reg <= decide_flag_clear;
    t6_way_change_reg <= decide_way_change;
    t6_lost_change_reg <= decide_lost_change;
    t6_err_load_reg <= decide_err_load;
    t6_err_reg <= t5_set_err;
    t6_plru_write_reg <= decide_plru_write;
    t6_plru_reg <= decide_plru;
    t6_hint_write_reg <= decide_hint_write;
    t6_hint_part_reg <= decide_hint_part;
    t6_hint_nt_reg <= decide_hint_nt;
    t6_mon_hit_reg <= decide_mon_hit;
    t6_mon_vsub_inc_reg <= decide_mon_vsub_inc;
    t6_mon_vsub_inc_part_reg <= decide_mon_vsub_inc_part;
    t6_mon_vsub_dec_reg <= decide_mon_vsub_dec;
    t6_mon_vsub_dec_part_reg <= decide_mon_vsub_dec_part;
    t6_mon_vsub_dec_count_reg <= decide_mon_vsub_dec_count;
    t6_clear_done_reg <= decide_clear_done;
    t6_fix_done_reg <= decide_fix_done;
    t6_fix_retry_reg <= decide_fix_retry;
  end

  // Shadows of the two lookups that left T6
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_reg    <= 1'b0;
      shadow_holds_reg    <= 2'b00;
      shadow_dispatch_reg <= 2'b00;
      shadow_waiting_reg  <= 1'b0;
    end else begin
      shadow_valid_reg    <= t6_lookup || t6_record;
      shadow_holds_reg    <= {shadow_holds_reg[0], t6_holds};
      shadow_dispatch_reg <= {shadow_dispatch_reg[0], t6_record};
      shadow_waiting_reg  <= t6_waiting;
    end
  end

  always @(posedge clk) begin
    shadow_row_reg <= t6_row;
    shadow_sub_reg <= {shadow_sub_reg[0+:`GK_SUB_W], t6_info_reg[I_SUB+:`GK_SUB_W]};
    shadow_way_reg <= {shadow_way_reg[0+:WAY_W], t6_way_reg};
    shadow_wb_mask_reg <= {
      shadow_wb_mask_reg[0+:`GK_SUBS], t6_wb_valid_reg ? t6_wb_mask_reg : {`GK_SUBS{1'b0}}
    };
    shadow_sector_reg <= t6_sector;
    shadow_wb_named_reg <= t6_wb_named;
    shadow_wb_sector_reg <= t6_wb_sector_reg;
  end

  // A write-back ahead of an install is sent under a maintenance entry
  // number, because the lookup itself replays and its entry must not see
  // the completion. It is not counted as a hit or a miss.
  localparam integer MAINT_ENTRY_I = MAINT_ENTRY;
  wire [ENTRY_W-1:0] t6_fe_entry = t6_flush_reg ? MAINT_ENTRY_I[ENTRY_W-1:0] :
      t6_info_reg[I_ENTRY+:ENTRY_W];
  wire t6_counted = t6_dispatch_reg && !t6_flush_reg;

  // ==========================================================================
  // Outputs to the tracker, schedulers and fill engine
  // ==========================================================================
  assign dec_valid          = t6_lookup;
  assign dec_entry          = t6_info_reg[I_ENTRY+:ENTRY_W];
  assign dec_kind           = t6_kind_reg;
  assign dec_reason         = t6_reason_reg;

  assign nr_valid           = t6_lookup && t6_stream_reg;
  assign nr_set             = t6_info_reg[I_SECTOR+:SET_W];
  assign nr_way             = t6_way_reg;
  assign nr_sub             = t6_info_reg[I_SUB+:`GK_SUB_W];
  assign nr_beat_first      = t6_info_reg[I_FIRST+:`GK_BEAT_W];
  assign nr_beat_last       = t6_info_reg[I_LAST+:`GK_BEAT_W];
  assign nr_port            = t6_info_reg[I_PORT+:2];
  assign nr_tag             = t6_info_reg[I_TAG+:`GK_PORT_TAG_W];

  assign fe_valid           = t6_valid_reg && t6_dispatch_reg;
  assign fe_entry           = t6_fe_entry;
  assign fe_op              = t6_fe_op_reg;
  assign fe_ssaddr          = t6_info_reg[I_SSADDR+:`GK_SSADDR_W];
  assign fe_part            = t6_info_reg[I_PART+:`GK_PART_W];
  assign fe_port            = t6_info_reg[I_PORT+:2];
  assign fe_tag             = t6_info_reg[I_TAG+:`GK_PORT_TAG_W];
  assign fe_beat_first      = t6_info_reg[I_FIRST+:`GK_BEAT_W];
  assign fe_beat_last       = t6_info_reg[I_LAST+:`GK_BEAT_W];
  assign fe_way             = t6_way_reg;
  assign fe_wb_valid        = t6_wb_valid_reg;
  assign fe_wb_sector       = t6_wb_sector_reg;
  assign fe_wb_mask         = t6_wb_mask_reg;
  assign fe_wb_poison       = t6_wb_poison_reg;
  assign fe_wb_part         = t6_wb_part_reg;
  assign fe_wait            = t6_wait_reg;

  assign mrsp_valid         = t6_valid_reg && t6_maint_reg;
  assign mrsp_retry         = t6_mretry_reg;
  assign mrsp_set           = t6_info_reg[I_SECTOR+:SET_W];
  assign mrsp_way           = t6_info_reg[I_TAG+:WAY_W];

  assign mon_valid          = t6_lookup && (t6_stream_reg || t6_counted);
  assign mon_part           = t6_info_reg[I_PART+:`GK_PART_W];
  assign mon_hit            = mon_valid && t6_mon_hit_reg;
  assign mon_miss           = mon_valid && !t6_mon_hit_reg;
  assign mon_vsub_inc       = mon_valid && t6_mon_vsub_inc_reg;

  // Valid-subsector changes, charged to the partition held in the way
  assign mon_vsub_inc_part  = t6_mon_vsub_inc_part_reg;
  assign mon_vsub_dec       = t6_valid_reg && t6_mon_vsub_dec_reg;
  assign mon_vsub_dec_part  = t6_mon_vsub_dec_part_reg;
  assign mon_vsub_dec_count = t6_mon_vsub_dec_count_reg;

  // The clear and the fix-up are complete once their row update is queued,
  // because every later lookup of the set reads the queue or the forward
  assign spclr_done         = t6_valid_reg && t6_clear_done_reg;
  assign fix_done           = t6_valid_reg && t6_fix_done_reg;
  assign fix_retry          = t6_valid_reg && t6_fix_retry_reg;

  wire t6_mdrop_valid = t6_valid_reg && t6_mdrop_reg;
  assign t6_mdrop        = t6_mdrop_valid;
  assign shadow_dispatch = shadow_dispatch_reg[0];
  assign shadow_way      = shadow_way_reg[0+:WAY_W];

endmodule
