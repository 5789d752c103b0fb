// ============================================================================
// gk_tag_bank.v : six-stage tag lookup, compare and update
// ============================================================================
`include "gk_defs.vh"

module gk_tag_bank #(
    parameter BANK        = 0,
    parameter SET_W       = `GK_SET_W,
    parameter WAYS        = `GK_WAYS,
    parameter WAY_W       = `GK_WAY_W,
    parameter NUM_PART    = `GK_NUM_PART,
    parameter ENTRY_W     = `GK_TRK_W,
    parameter MAINT_ENTRY = `GK_TRK - 2,
    // Occupancy is counted in the capacity unit
    /* verilator lint_off UNUSEDPARAM */
    parameter OCC_W       = `GK_OCC_W,
    /* verilator lint_on UNUSEDPARAM */
    parameter ROOM_W      = 3
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_busy,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [NUM_PART*WAYS-1:0] cfg_waymask,

    // ------------------------------------------------------------------------
    // Lookup from the tracker (T1)
    // ------------------------------------------------------------------------
    input  wire                      lk_valid,
    output wire                      lk_ready,
    input  wire [       ENTRY_W-1:0] lk_entry,
    input  wire [      `GK_OP_W-1:0] lk_op,
    input  wire                      lk_head,
    input  wire [  `GK_SSADDR_W-1:0] lk_ssaddr,
    input  wire [    `GK_PART_W-1:0] lk_part,
    input  wire [               1:0] lk_port,
    input  wire [`GK_PORT_TAG_W-1:0] lk_tag,
    input  wire [    `GK_BEAT_W-1:0] lk_beat_first,
    input  wire [    `GK_BEAT_W-1:0] lk_beat_last,
    input  wire                      lk_full,

    // ------------------------------------------------------------------------
    // Tracker sector search (issued T3, answered T4)
    // ------------------------------------------------------------------------
    output wire                    srch_valid,
    output wire [     ENTRY_W-1:0] srch_entry,
    output wire [`GK_SECTOR_W-1:0] srch_sector,
    input  wire                    srch_chain,

    // ------------------------------------------------------------------------
    // Fill engine record search (issued T3, answered T4)
    // ------------------------------------------------------------------------
    output wire                    fsrch_valid,
    output wire [       SET_W-1:0] fsrch_set,
    output wire [   `GK_SUB_W-1:0] fsrch_sub,
    output wire [`GK_SECTOR_W-1:0] fsrch_sector,
    input  wire [        WAYS-1:0] fsrch_busy_ways,
    input  wire [        WAYS-1:0] fsrch_wait_ways,
    input  wire [        WAYS-1:0] fsrch_busy_sub,
    input  wire                    fsrch_sector_held,

    // ------------------------------------------------------------------------
    // Capacity margins (registered), approval (T5, from registers) and
    // charge (T6)
    // ------------------------------------------------------------------------
    input  wire [NUM_PART*ROOM_W-1:0] cap_room_min,
    input  wire [NUM_PART*ROOM_W-1:0] cap_room_max,
    output wire                       cap_req_valid,
    output wire [     `GK_PART_W-1:0] cap_req_part,
    output wire                       cap_req_victim_valid,
    output wire [     `GK_PART_W-1:0] cap_req_victim_part,
    input  wire                       cap_grant,
    output wire                       cap_charge_valid,
    output wire [     `GK_PART_W-1:0] cap_charge_part,
    output wire                       cap_charge_victim_valid,
    output wire [     `GK_PART_W-1:0] cap_charge_victim_part,
    output wire                       cap_drop_valid,
    output wire [     `GK_PART_W-1:0] cap_drop_part,
    output wire                       cap_announce_valid,
    output wire [     `GK_PART_W-1:0] cap_announce_part,
    output wire                       cap_announce_any,

    // ------------------------------------------------------------------------
    // Decision to the tracker (T6)
    // ------------------------------------------------------------------------
    output wire                 dec_valid,
    output wire [  ENTRY_W-1:0] dec_entry,
    output wire [`GK_DEC_W-1:0] dec_kind,
    output wire [`GK_RPL_W-1:0] dec_reason,

    // ------------------------------------------------------------------------
    // Read hit dispatch to the near scheduler (T6)
    // ------------------------------------------------------------------------
    output wire                      nr_valid,
    output wire [         SET_W-1:0] nr_set,
    output wire [         WAY_W-1:0] nr_way,
    output wire [     `GK_SUB_W-1:0] nr_sub,
    output wire [    `GK_BEAT_W-1:0] nr_beat_first,
    output wire [    `GK_BEAT_W-1:0] nr_beat_last,
    output wire [               1:0] nr_port,
    output wire [`GK_PORT_TAG_W-1:0] nr_tag,
    input  wire                      nr_credit,

    // ------------------------------------------------------------------------
    // Owner dispatch to the fill and eviction engine (T6)
    // ------------------------------------------------------------------------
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
    input  wire                      fe_credit,
    output wire [      `GK_NT_W-1:0] fe_nt_slot,
    output wire                      fe_wait,
    input  wire                      fe_wait_credit,

    // ------------------------------------------------------------------------
    // NT buffer probe (T4), state and decisions (T5)
    // ------------------------------------------------------------------------
    output wire [  `GK_SSADDR_W-1:0] ntp_ssaddr,
    input  wire                      ntp_match,
    input  wire [      `GK_NT_W-1:0] ntp_slot,
    input  wire                      ntp_sector_match,
    input  wire [      `GK_NT_W-1:0] ntp_sector_slot,
    input  wire [`GK_NT_ENTRIES-1:0] nt_state_valid,
    input  wire [`GK_NT_ENTRIES-1:0] nt_state_busy,
    input  wire [`GK_NT_ENTRIES-1:0] nt_state_changed,
    output wire                      nt_t5_match,
    output wire [      `GK_NT_W-1:0] nt_t5_slot,
    output wire [       ENTRY_W-1:0] nt_t5_entry,
    output wire                      nt_take,
    output wire                      nt_take_write,
    output wire                      nt_take_full,
    output wire                      nt_req,
    output wire [  `GK_SSADDR_W-1:0] nt_req_ssaddr,
    output wire [    `GK_PART_W-1:0] nt_req_part,
    output wire                      nt_req_write,
    input  wire                      nt_grant,
    input  wire [      `GK_NT_W-1:0] nt_grant_slot,
    input  wire                      nt_grant_wb,
    input  wire [  `GK_SSADDR_W-1:0] nt_grant_wb_ssaddr,
    input  wire                      nt_grant_wb_poison,
    input  wire                      hint_displace_valid,
    input  wire [  `GK_SECTOR_W-1:0] hint_displace_sector,
    input  wire [    `GK_PART_W-1:0] hint_displace_part,
    output wire                      hint_displace_ready,
    output wire [      `GK_NT_W-1:0] nt_maint_slot,
    output wire                      nt_maint_visit,
    input  wire                      nt_maint_valid,
    input  wire [  `GK_SSADDR_W-1:0] nt_maint_ssaddr,
    input  wire [    `GK_PART_W-1:0] nt_maint_part,
    input  wire                      nt_maint_dirty,
    input  wire                      nt_maint_poison,
    input  wire                      nt_maint_busy,
    output wire                      nt_maint_take,
    output wire                      nt_maint_clean,
    output wire                      nt_maint_inval,

    // ------------------------------------------------------------------------
    // Monitor events (T6)
    // ------------------------------------------------------------------------
    output wire                  mon_valid,
    output wire [`GK_PART_W-1:0] mon_part,
    output wire                  mon_hit,
    output wire                  mon_miss,
    output wire                  mon_vsub_inc,
    output wire [`GK_PART_W-1:0] mon_vsub_inc_part,
    output wire                  mon_vsub_dec,
    output wire [`GK_PART_W-1:0] mon_vsub_dec_part,
    output wire [   `GK_SUB_W:0] mon_vsub_dec_count,
    output wire                  mon_ecc_dec,
    output wire [`GK_PART_W-1:0] mon_ecc_dec_part,
    output wire [   `GK_SUB_W:0] mon_ecc_dec_count,

    // ------------------------------------------------------------------------
    // Tag ECC events
    // ------------------------------------------------------------------------
    output wire                      err_valid,
    output wire [`GK_ERR_KIND_W-1:0] err_kind,
    output wire [         SET_W-1:0] err_set,
    output wire [         WAY_W-1:0] err_way,
    input  wire                      spclr_valid,
    input  wire [         SET_W-1:0] spclr_set,
    output wire                      spclr_done,

    // ------------------------------------------------------------------------
    // Fix-up of subsectors filled with lost data
    // ------------------------------------------------------------------------
    input  wire                    fix_valid,
    output wire                    fix_ready,
    input  wire [`GK_SSADDR_W-1:0] fix_ssaddr,
    input  wire [       WAY_W-1:0] fix_way,
    output wire                    fix_done,

    // ------------------------------------------------------------------------
    // Maintenance visits (range and operation held for the whole walk)
    // ------------------------------------------------------------------------
    input  wire                    mreq_valid,
    output wire                    mreq_ready,
    input  wire [       SET_W-1:0] mreq_set,
    input  wire [       WAY_W-1:0] mreq_way,
    input  wire [    `GK_OP_W-1:0] mreq_op,
    input  wire [             1:0] mreq_scope,
    input  wire [  `GK_PART_W-1:0] mreq_part,
    input  wire [`GK_SECTOR_W-1:0] mreq_lo,
    input  wire [`GK_SECTOR_W-1:0] mreq_hi,
    input  wire                    mreq_nt,
    output wire                    mrsp_valid,
    output wire                    mrsp_retry,
    output wire [       SET_W-1:0] mrsp_set,
    output wire [       WAY_W-1:0] mrsp_way
);


  `include "gk_tag_info.vh"

  localparam INFO_W = I_INTERNAL + 1;
  localparam DROW_W = WAYS * WAY_BITS + 1;

  localparam integer MAINT_ENTRY_I = MAINT_ENTRY;
  localparam [ENTRY_W-1:0] MAINT_ENTRY_ID = MAINT_ENTRY_I[ENTRY_W-1:0];
  localparam [`GK_BANK_W-1:0] BANK_ID = BANK;

  // ==========================================================================
  // Stage state shared between the stages
  // ==========================================================================
  wire t3_valid_reg;
  wire [INFO_W-1:0] t3_info_reg;
  wire [DROW_W-1:0] t3_row;
  wire [ERR_W-1:0] t3_err;
  wire [PLRU_W-1:0] t3_plru;
  wire t3_hint_reg;

  wire t4_valid_reg;
  wire t5_valid_reg;
  wire [INFO_W-1:0] t5_info_reg;
  wire [DROW_W-1:0] t5_row_reg;
  wire [ERR_W-1:0] t5_err_reg;
  wire [PLRU_W-1:0] t5_plru_reg;
  wire t5_hit_reg;
  wire [WAY_W-1:0] t5_hit_way_reg;
  wire t5_victim_found_reg;
  wire [WAY_W-1:0] t5_victim_way_reg;
  wire t5_victim_busy_reg;
  wire t5_victim_record_reg;
  wire t5_view_stale_reg;
  wire [WAYS-1:0] t5_busy_sub_reg;
  wire t5_chain_reg;
  wire [2:0] t5_same_row_reg;
  wire [2:0] t5_same_sector_reg;
  wire t5_mscope_reg;
  wire t5_mbusy_reg;
  wire t5_cap_req_reg;
  wire t5_cap_victim_valid_reg;
  wire [`GK_PART_W-1:0] t5_cap_victim_part_reg;
  wire t5_hint_reg;
  wire hint_recheck_hit;
  wire hint_recheck_nt;
  wire t5_hint = hint_recheck_hit ? hint_recheck_nt : t5_hint_reg;
  wire t5_nt_match_reg;
  wire [`GK_NT_W-1:0] t5_nt_slot_reg;
  wire t5_plru_touch;
  wire [PLRU_W-1:0] t5_plru_next;

  wire t6_valid_reg;
  wire [`GK_SECTOR_W-1:0] t6_sector;
  wire [WAYS-1:0] t6_claim_reg;
  wire t5_lost_seen_reg;
  wire push_valid;
  wire [DROW_W-1:0] push_data;
  wire t6_row_write_reg;
  wire t6_patch_write_reg;
  wire [WAY_W-1:0] t6_patch_way_reg;
  wire [WAY_BITS-1:0] t6_patch_bits_reg;
  wire t6_flag_clear_reg;
  wire t6_plru_write_reg;
  wire [PLRU_W-1:0] t6_plru_reg;
  wire t6_hint_write_reg;
  wire [`GK_PART_W-1:0] t6_hint_part_reg;
  wire t6_hint_nt_reg;
  wire t6_err_load_reg;
  wire [ERR_W-1:0] t6_err_reg;
  wire t6_mdrop;
  wire [`GK_PART_W-1:0] t6_mdrop_part_reg;
  wire shadow_valid_reg;
  wire [ROW_W-1:0] shadow_row_reg;
  wire [`GK_SECTOR_W-1:0] shadow_sector_reg;
  wire shadow_dispatch;
  wire [WAY_W-1:0] shadow_way;
  wire lock_valid_reg;
  wire [ROW_W-1:0] lock_row_reg;
  wire [WAY_W-1:0] lock_way_reg;
  wire [ENTRY_W-1:0] lock_entry_reg;
  wire t5_ordered_reg;
  wire t5_t6_name_reg;
  wire t6_waiting;
  wire t6_wb_named;
  wire [`GK_SECTOR_W-1:0] t6_wb_sector;
  wire shadow_waiting_reg;
  wire shadow_wb_named_reg;
  wire [`GK_SECTOR_W-1:0] shadow_wb_sector_reg;


  wire [ROW_W-1:0] t6_row = t6_sector[`GK_BANK_W+:ROW_W];

  // T1 to T3: RAMs, row write queue and initialization walk
  // ==========================================================================
  wire [INFO_W-1:0] lk_info = {
    1'b0,
    lk_full,
    lk_beat_last,
    lk_beat_first,
    lk_tag,
    lk_port,
    lk_part,
    lk_ssaddr,
    lk_head,
    lk_op,
    lk_entry
  };

  wire decide_repend;

  reg [INFO_W-1:0] mreq_info;
  always @(*) begin
    mreq_info = {INFO_W{1'b0}};
    mreq_info[I_INTERNAL] = 1'b1;
    mreq_info[I_ENTRY+:ENTRY_W] = MAINT_ENTRY_ID;
    mreq_info[I_OP+:`GK_OP_W] = mreq_op;
    mreq_info[I_SECTOR+:SET_W] = mreq_set;
    mreq_info[I_PART+:`GK_PART_W] = mreq_part;
    mreq_info[I_PORT+:2] = mreq_scope;
    mreq_info[I_TAG+:WAY_W] = mreq_way;
    mreq_info[I_HEAD] = mreq_nt;
  end

  // A fix-up enters the front in place of a maintenance visit
  wire              fix_inject_valid;
  wire [INFO_W-1:0] fix_inject_info;
  wire              front_mreq_ready;
  wire              fix_result_done;
  wire              fix_result_retry;

  gk_tag_fixup #(
      .BANK      (BANK),
      .WAY_W     (WAY_W),
      .INFO_W    (INFO_W),
      .I_OP      (I_OP),
      .I_SSADDR  (I_SSADDR),
      .I_TAG     (I_TAG),
      .I_INTERNAL(I_INTERNAL)
  ) u_fixup (
      .clk         (clk),
      .rst_n       (rst_n),
      .fix_valid   (fix_valid),
      .fix_ready   (fix_ready),
      .fix_ssaddr  (fix_ssaddr),
      .fix_way     (fix_way),
      .fix_done    (fix_done),
      .inject_valid(fix_inject_valid),
      .inject_info (fix_inject_info),
      .inject_taken(front_mreq_ready),
      .result_done (fix_result_done),
      .result_retry(fix_result_retry)
  );

  assign mreq_ready = front_mreq_ready && !fix_inject_valid;

  gk_tag_front #(
      .BANK      (BANK),
      .SET_W     (SET_W),
      .WAYS      (WAYS),
      .TAG_W     (TAG_W),
      .ID_CHK    (ID_CHK),
      .ST_CHK    (ST_CHK),
      .INFO_W    (INFO_W),
      .I_SSADDR  (I_SSADDR),
      .I_PART    (I_PART),
      .I_INTERNAL(I_INTERNAL)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .init_busy(init_busy),
      .lk_valid(lk_valid),
      .lk_ready(lk_ready),
      .lk_info(lk_info),
      .spclr_valid(spclr_valid),
      .spclr_set(spclr_set),
      .mreq_valid(mreq_valid || fix_inject_valid),
      .mreq_ready(front_mreq_ready),
      .mreq_info(fix_inject_valid ? fix_inject_info : mreq_info),
      .retry_clear(decide_repend),
      .retry_set(t5_info_reg[I_SECTOR+:SET_W]),
      .t4_valid(t4_valid_reg),
      .t5_valid(t5_valid_reg),
      .push_early(t5_valid_reg),
      .push_valid(push_valid),
      .push_row(t5_info_reg[I_ROW+:ROW_W]),
      .push_data(push_data),
      .update_valid(t6_valid_reg),
      .row_index(t6_row),
      .plru_write(t6_plru_write_reg),
      .plru_data(t6_plru_reg),
      .hint_write(t6_hint_write_reg),
      .hint_sector(fe_wb_sector[`GK_SECTOR_W-1:2]),
      .hint_part(t6_hint_part_reg),
      .hint_value(t6_hint_nt_reg),
      .displace_valid(hint_displace_valid && (hint_displace_sector[`GK_BANK_W-1:0] == BANK_ID)),
      .displace_sector(hint_displace_sector[`GK_SECTOR_W-1:2]),
      .displace_part(hint_displace_part),
      .displace_ready(hint_displace_ready),
      .t3_valid_reg(t3_valid_reg),
      .t3_info_reg(t3_info_reg),
      .t3_row(t3_row),
      .t3_err(t3_err),
      .t3_plru(t3_plru),
      .t3_hint_reg(t3_hint_reg),
      .hint_recheck_sector(t5_info_reg[I_SECTOR+2+:`GK_SECTOR_W-2]),
      .hint_recheck_part(t5_info_reg[I_PART+:`GK_PART_W]),
      .hint_recheck_hit(hint_recheck_hit),
      .hint_recheck_nt(hint_recheck_nt)
  );

  assign srch_valid = t3_valid_reg && !t3_info_reg[I_INTERNAL];
  assign srch_entry = t3_info_reg[I_ENTRY+:ENTRY_W];
  assign srch_sector = t3_info_reg[I_SECTOR+:`GK_SECTOR_W];
  assign fsrch_valid = t3_valid_reg;
  assign fsrch_set = t3_info_reg[I_SECTOR+:SET_W];
  assign fsrch_sector = t3_info_reg[I_SECTOR+:`GK_SECTOR_W];
  assign fsrch_sub = t3_info_reg[I_SUB+:`GK_SUB_W];

  // ==========================================================================
  // T4: compare and victim choice
  // ==========================================================================
  gk_tag_compare #(
      .SET_W   (SET_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .NUM_PART(NUM_PART),
      .ENTRY_W (ENTRY_W),
      .INFO_W  (INFO_W),
      .DROW_W  (DROW_W),
      .ROOM_W  (ROOM_W)
  ) u_compare (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_waymask            (cfg_waymask),
      .cap_room_min           (cap_room_min),
      .cap_room_max           (cap_room_max),
      .t5_plru_touch          (t5_plru_touch),
      .t5_plru_next           (t5_plru_next),
      .t6_charge_valid        (cap_charge_valid),
      .t6_charge_part         (cap_charge_part),
      .t6_charge_victim_valid (cap_charge_victim_valid),
      .t6_charge_victim_part  (cap_charge_victim_part),
      .mreq_lo                (mreq_lo),
      .mreq_hi                (mreq_hi),
      .t3_valid               (t3_valid_reg),
      .t3_info                (t3_info_reg),
      .t3_row_data            (t3_row),
      .t3_err                 (t3_err),
      .t3_plru                (t3_plru),
      .t3_hint                (t3_hint_reg),
      .fsrch_busy_ways        (fsrch_busy_ways),
      .fsrch_wait_ways        (fsrch_wait_ways),
      .fsrch_busy_sub         (fsrch_busy_sub),
      .fsrch_sector_held      (fsrch_sector_held),
      .srch_chain             (srch_chain),
      .ntp_match              (ntp_match),
      .ntp_slot               (ntp_slot),
      .t4_valid               (t4_valid_reg),
      .t4_ssaddr              (ntp_ssaddr),
      .t6_valid               (t6_valid_reg),
      .t6_sector              (t6_sector),
      .t6_claim               (t6_claim_reg),
      .t6_row_fwd             (t6_valid_reg && t6_row_write_reg),
      .t6_patch_write         (t6_patch_write_reg),
      .t6_patch_way           (t6_patch_way_reg),
      .t6_patch_bits          (t6_patch_bits_reg),
      .t6_flag_clear          (t6_flag_clear_reg),
      .t6_plru_fwd            (t6_valid_reg && t6_plru_write_reg),
      .t6_plru_data           (t6_plru_reg),
      .shadow_valid           (shadow_valid_reg),
      .shadow_row             (shadow_row_reg),
      .shadow_sector          (shadow_sector_reg),
      .shadow_dispatch        (shadow_dispatch),
      .shadow_way             (shadow_way),
      .t6_waiting             (t6_waiting),
      .t6_wb_named            (t6_wb_named),
      .t6_wb_sector           (t6_wb_sector),
      .shadow_waiting         (shadow_waiting_reg),
      .shadow_wb_named        (shadow_wb_named_reg),
      .shadow_wb_sector       (shadow_wb_sector_reg),
      .lock_valid             (lock_valid_reg),
      .lock_row               (lock_row_reg),
      .lock_way               (lock_way_reg),
      .lock_entry             (lock_entry_reg),
      .t5_valid_reg           (t5_valid_reg),
      .t5_info_reg            (t5_info_reg),
      .t5_row_reg             (t5_row_reg),
      .t5_err_reg             (t5_err_reg),
      .t5_plru_reg            (t5_plru_reg),
      .t5_hit_reg             (t5_hit_reg),
      .t5_hit_way_reg         (t5_hit_way_reg),
      .t5_victim_found_reg    (t5_victim_found_reg),
      .t5_victim_way_reg      (t5_victim_way_reg),
      .t5_victim_busy_reg     (t5_victim_busy_reg),
      .t5_victim_record_reg   (t5_victim_record_reg),
      .t5_view_stale_reg      (t5_view_stale_reg),
      .t5_busy_sub_reg        (t5_busy_sub_reg),
      .t5_chain_reg           (t5_chain_reg),
      .t5_same_row_reg        (t5_same_row_reg),
      .t5_same_sector_reg     (t5_same_sector_reg),
      .t5_mscope_reg          (t5_mscope_reg),
      .t5_mbusy_reg           (t5_mbusy_reg),
      .t5_cap_req_reg         (t5_cap_req_reg),
      .t5_cap_victim_valid_reg(t5_cap_victim_valid_reg),
      .t5_cap_victim_part_reg (t5_cap_victim_part_reg),
      .t5_hint_reg            (t5_hint_reg),
      .t5_nt_match_reg        (t5_nt_match_reg),
      .t5_nt_slot_reg         (t5_nt_slot_reg),
      .t5_lost_seen_reg       (t5_lost_seen_reg),
      .t5_ordered_reg         (t5_ordered_reg),
      .t5_t6_name_reg         (t5_t6_name_reg)
  );

  // ==========================================================================
  // T5: NT buffer presence and walk scope
  // ==========================================================================
  wire nt_hit;
  wire nt_busy;
  wire nt_maint_in_scope;
  wire nt_sector_held;
  wire nt_flush_free;

  assign nt_req_write = nt_take_write;

  gk_tag_nt_check #(
      .SET_W  (SET_W),
      .WAYS   (WAYS),
      .ENTRY_W(ENTRY_W),
      .INFO_W (INFO_W)
  ) u_nt_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .t5_valid_reg      (t5_valid_reg),
      .t5_info_reg       (t5_info_reg),
      .t5_same_sector_reg(t5_same_sector_reg),
      .t5_nt_match_reg   (t5_nt_match_reg),
      .t5_nt_slot_reg    (t5_nt_slot_reg),
      .t6_valid_reg      (t6_valid_reg),
      .ntp_sector_match  (ntp_sector_match),
      .ntp_sector_slot   (ntp_sector_slot),
      .nt_state_valid    (nt_state_valid),
      .nt_state_busy     (nt_state_busy),
      .nt_state_changed  (nt_state_changed),
      .nt_maint_sector   (nt_maint_ssaddr[`GK_SUB_W+:`GK_SECTOR_W]),
      .nt_maint_part     (nt_maint_part),
      .mreq_lo           (mreq_lo),
      .mreq_hi           (mreq_hi),
      .nt_req            (nt_req),
      .nt_grant          (nt_grant),
      .nt_grant_slot     (nt_grant_slot),
      .nt_maint_take     (nt_maint_take),
      .nt_hit            (nt_hit),
      .nt_busy           (nt_busy),
      .nt_t5_match       (nt_t5_match),
      .nt_t5_slot        (nt_t5_slot),
      .nt_t5_entry       (nt_t5_entry),
      .nt_take_write     (nt_take_write),
      .nt_take_full      (nt_take_full),
      .nt_req_ssaddr     (nt_req_ssaddr),
      .nt_req_part       (nt_req_part),
      .nt_sector_held    (nt_sector_held),
      .nt_flush_free     (nt_flush_free),
      .nt_maint_slot     (nt_maint_slot),
      .nt_maint_visit    (nt_maint_visit),
      .nt_maint_in_scope (nt_maint_in_scope),
      .nt_maint_clean    (nt_maint_clean),
      .nt_maint_inval    (nt_maint_inval),
      .fe_nt_slot        (fe_nt_slot)
  );

  // ==========================================================================
  // T5 decision and T6 outputs
  // ==========================================================================
  wire err_busy;
  wire err_drop_valid;
  wire [`GK_PART_W-1:0] err_drop_part;
  wire resolve_hold;
  wire drain_hold;

  gk_tag_resolve #(
      .SET_W  (SET_W),
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .ENTRY_W(ENTRY_W),
      .INFO_W (INFO_W),
      .DROW_W (DROW_W),
      .MAINT_ENTRY(MAINT_ENTRY)
  ) u_resolve (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .t5_valid_reg           (t5_valid_reg),
      .t5_info_reg            (t5_info_reg),
      .t5_row_reg             (t5_row_reg),
      .t5_err_reg             (t5_err_reg),
      .t5_plru_reg            (t5_plru_reg),
      .t5_hit_reg             (t5_hit_reg),
      .t5_hit_way_reg         (t5_hit_way_reg),
      .t5_victim_found_reg    (t5_victim_found_reg),
      .t5_victim_way_reg      (t5_victim_way_reg),
      .t5_victim_busy_reg     (t5_victim_busy_reg),
      .t5_victim_record_reg   (t5_victim_record_reg),
      .t5_view_stale_reg      (t5_view_stale_reg),
      .t5_busy_sub_reg        (t5_busy_sub_reg),
      .t5_chain_reg           (t5_chain_reg),
      .t5_same_row_reg        (t5_same_row_reg),
      .t5_same_sector_reg     (t5_same_sector_reg),
      .t5_mscope_reg          (t5_mscope_reg),
      .t5_mbusy_reg           (t5_mbusy_reg),
      .cap_req_valid          (cap_req_valid),
      .cap_req_part           (cap_req_part),
      .cap_req_victim_valid   (cap_req_victim_valid),
      .cap_req_victim_part    (cap_req_victim_part),
      .cap_grant              (cap_grant),
      .t5_cap_req_reg         (t5_cap_req_reg),
      .t5_cap_victim_valid_reg(t5_cap_victim_valid_reg),
      .t5_cap_victim_part_reg (t5_cap_victim_part_reg),
      .t5_hint_reg            (t5_hint),
      .t5_lost_seen_reg       (t5_lost_seen_reg),
      .t5_ordered_reg         (t5_ordered_reg),
      .t5_t6_name_reg         (t5_t6_name_reg),
      .nt_hit                 (nt_hit),
      .nt_busy                (nt_busy),
      .nt_take                (nt_take),
      .nt_req                 (nt_req),
      .nt_grant               (nt_grant),
      .nt_wb                  (nt_grant_wb),
      .nt_wb_ssaddr           (nt_grant_wb_ssaddr),
      .nt_wb_poison           (nt_grant_wb_poison),
      .nt_m_valid             (nt_maint_valid),
      .nt_m_in_scope          (nt_maint_in_scope),
      .nt_m_dirty             (nt_maint_dirty),
      .nt_m_poison            (nt_maint_poison),
      .nt_m_busy              (nt_maint_busy),
      .nt_m_ssaddr            (nt_maint_ssaddr),
      .nt_m_part              (nt_maint_part),
      .nt_m_take              (nt_maint_take),
      .nt_sector_held         (nt_sector_held),
      .nt_flush_free          (nt_flush_free),
      .cap_charge_valid       (cap_charge_valid),
      .cap_charge_part        (cap_charge_part),
      .cap_charge_victim_valid(cap_charge_victim_valid),
      .cap_charge_victim_part (cap_charge_victim_part),
      .cap_announce_valid     (cap_announce_valid),
      .cap_announce_part      (cap_announce_part),
      .cap_announce_any       (resolve_hold),
      .t5_plru_touch          (t5_plru_touch),
      .t5_plru_next           (t5_plru_next),
      .nr_credit              (nr_credit),
      .fe_credit              (fe_credit),
      .fe_wait_credit         (fe_wait_credit),
      .err_busy               (err_busy),
      .repend                 (decide_repend),
      .t6_valid_reg           (t6_valid_reg),
      .t6_sector              (t6_sector),
      .t6_claim_reg           (t6_claim_reg),
      .push_valid             (push_valid),
      .push_data              (push_data),
      .t6_row_write_reg       (t6_row_write_reg),
      .t6_patch_write_reg     (t6_patch_write_reg),
      .t6_patch_way_reg       (t6_patch_way_reg),
      .t6_patch_bits_reg      (t6_patch_bits_reg),
      .t6_flag_clear_reg      (t6_flag_clear_reg),
      .t6_plru_write_reg      (t6_plru_write_reg),
      .t6_plru_reg            (t6_plru_reg),
      .t6_hint_write_reg      (t6_hint_write_reg),
      .t6_hint_part_reg       (t6_hint_part_reg),
      .t6_hint_nt_reg         (t6_hint_nt_reg),
      .t6_err_load_reg        (t6_err_load_reg),
      .t6_err_reg             (t6_err_reg),
      .t6_mdrop               (t6_mdrop),
      .t6_mdrop_part_reg      (t6_mdrop_part_reg),
      .shadow_valid_reg       (shadow_valid_reg),
      .shadow_row_reg         (shadow_row_reg),
      .shadow_sector_reg      (shadow_sector_reg),
      .shadow_dispatch        (shadow_dispatch),
      .shadow_way             (shadow_way),
      .t6_waiting             (t6_waiting),
      .t6_wb_named            (t6_wb_named),
      .t6_wb_sector           (t6_wb_sector),
      .shadow_waiting_reg     (shadow_waiting_reg),
      .shadow_wb_named_reg    (shadow_wb_named_reg),
      .shadow_wb_sector_reg   (shadow_wb_sector_reg),
      .lock_valid_reg         (lock_valid_reg),
      .lock_row_reg           (lock_row_reg),
      .lock_way_reg           (lock_way_reg),
      .lock_entry_reg         (lock_entry_reg),
      .dec_valid              (dec_valid),
      .dec_entry              (dec_entry),
      .dec_kind               (dec_kind),
      .dec_reason             (dec_reason),
      .nr_valid               (nr_valid),
      .nr_set                 (nr_set),
      .nr_way                 (nr_way),
      .nr_sub                 (nr_sub),
      .nr_beat_first          (nr_beat_first),
      .nr_beat_last           (nr_beat_last),
      .nr_port                (nr_port),
      .nr_tag                 (nr_tag),
      .fe_valid               (fe_valid),
      .fe_entry               (fe_entry),
      .fe_op                  (fe_op),
      .fe_ssaddr              (fe_ssaddr),
      .fe_part                (fe_part),
      .fe_port                (fe_port),
      .fe_tag                 (fe_tag),
      .fe_beat_first          (fe_beat_first),
      .fe_beat_last           (fe_beat_last),
      .fe_way                 (fe_way),
      .fe_wb_valid            (fe_wb_valid),
      .fe_wb_sector           (fe_wb_sector),
      .fe_wb_mask             (fe_wb_mask),
      .fe_wb_poison           (fe_wb_poison),
      .fe_wb_part             (fe_wb_part),
      .fe_wait                (fe_wait),
      .mon_valid              (mon_valid),
      .mon_part               (mon_part),
      .mon_hit                (mon_hit),
      .mon_miss               (mon_miss),
      .mon_vsub_inc           (mon_vsub_inc),
      .mon_vsub_inc_part      (mon_vsub_inc_part),
      .mon_vsub_dec           (mon_vsub_dec),
      .mon_vsub_dec_part      (mon_vsub_dec_part),
      .mon_vsub_dec_count     (mon_vsub_dec_count),
      .spclr_done             (spclr_done),
      .fix_done               (fix_result_done),
      .fix_retry              (fix_result_retry),
      .mrsp_valid             (mrsp_valid),
      .mrsp_retry             (mrsp_retry),
      .mrsp_set               (mrsp_set),
      .mrsp_way               (mrsp_way)
  );

  // ==========================================================================
  // ECC reports
  // ==========================================================================
  gk_tag_err_drain #(
      .SET_W(SET_W),
      .WAYS (WAYS),
      .WAY_W(WAY_W)
  ) u_err (
      .clk            (clk),
      .rst_n          (rst_n),
      .early_valid    (t5_valid_reg),
      .early_id_lost  (t5_err_reg[2*WAYS+:WAYS]),
      .early_counted  (t5_err_reg[5*WAYS+2+:WAYS]),
      .load_valid     (t6_valid_reg && t6_err_load_reg),
      .load_set       (t6_sector[SET_W-1:0]),
      .load_errors    (t6_err_reg),
      .busy           (err_busy),
      .drop_ahead     (drain_hold),
      .err_valid      (err_valid),
      .err_kind       (err_kind),
      .err_set        (err_set),
      .err_way        (err_way),
      .drop_valid     (err_drop_valid),
      .drop_part      (err_drop_part),
      .vsub_loss      (mon_ecc_dec),
      .vsub_loss_part (mon_ecc_dec_part),
      .vsub_loss_count(mon_ecc_dec_count)
  );

  assign cap_drop_valid = err_drop_valid || t6_mdrop;
  assign cap_drop_part = t6_mdrop ? t6_mdrop_part_reg : err_drop_part;

  // Takes are held only while a sector drop of this bank's ECC repair is
  // still to land. The decision's hold is kept as a bound, because the
  // drain sees the T5 errors before a newer forwarded row masks them.
  assign cap_announce_any = resolve_hold && drain_hold;

endmodule
