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
    parameter OCC_W       = `GK_OCC_W
    /* verilator lint_on UNUSEDPARAM */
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
    output wire                 fsrch_valid,
    output wire [    SET_W-1:0] fsrch_set,
    output wire [`GK_SUB_W-1:0] fsrch_sub,
    input  wire [     WAYS-1:0] fsrch_busy_ways,
    input  wire [     WAYS-1:0] fsrch_busy_sub,

    // ------------------------------------------------------------------------
    // Capacity classes (registered) and approval (T5, same cycle)
    // ------------------------------------------------------------------------
    input  wire [  NUM_PART-1:0] cap_over_max,
    input  wire [  NUM_PART-1:0] cap_at_max,
    input  wire [  NUM_PART-1:0] cap_above_min,
    input  wire [  NUM_PART-1:0] cap_below_min,
    output wire                  cap_req_valid,
    output wire [`GK_PART_W-1:0] cap_req_part,
    output wire                  cap_req_victim_valid,
    output wire [`GK_PART_W-1:0] cap_req_victim_part,
    input  wire                  cap_grant,
    output wire                  cap_drop_valid,
    output wire [`GK_PART_W-1:0] cap_drop_part,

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

    // ------------------------------------------------------------------------
    // NT buffer probe (T4), state and decisions (T5)
    // ------------------------------------------------------------------------
    output wire [  `GK_SSADDR_W-1:0] ntp_ssaddr,
    input  wire                      ntp_match,
    input  wire [      `GK_NT_W-1:0] ntp_slot,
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
    output wire [      `GK_NT_W-1:0] nt_maint_slot,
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
    output wire                  mon_evict,
    output wire [`GK_PART_W-1:0] mon_evict_part,
    output wire [   `GK_SUB_W:0] mon_evict_vsubs,

    // ------------------------------------------------------------------------
    // Tag ECC events
    // ------------------------------------------------------------------------
    output wire                      err_valid,
    output wire [`GK_ERR_KIND_W-1:0] err_kind,
    output wire [         SET_W-1:0] err_set,
    output wire [         WAY_W-1:0] err_way,
    input  wire                      spclr_valid,
    input  wire [         SET_W-1:0] spclr_set,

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

  // ==========================================================================
  // Geometry
  // ==========================================================================
  function integer check_bits;
    input integer data_bits;
    integer r;
    begin
      check_bits = 3;
      for (r = 3; r < 12; r = r + 1) begin
        if ((1 << (r - 1)) - r < data_bits) begin
          check_bits = r + 1;
        end
      end
    end
  endfunction

  localparam TAG_W = `GK_ADDR_W - 12 - SET_W;
  localparam ROW_W = SET_W - `GK_BANK_W;
  localparam ID_W = TAG_W + `GK_PART_W;
  localparam ST_W = 2 * `GK_SUBS + 1;
  localparam WAY_BITS = ID_W + ST_W;
  localparam ID_CHK = check_bits(ID_W);
  localparam ST_CHK = check_bits(ST_W);
  localparam DROW_W = WAYS * WAY_BITS + 1;
  localparam ERR_W = 10 * WAYS + 2;
  localparam PLRU_W = WAYS - 1;

  localparam F_VALID = ID_W;

  // ==========================================================================
  // Lookup record carried down the pipe
  // ==========================================================================
  localparam I_ENTRY = 0;
  localparam I_OP = I_ENTRY + ENTRY_W;
  localparam I_HEAD = I_OP + `GK_OP_W;
  localparam I_SSADDR = I_HEAD + 1;
  localparam I_PART = I_SSADDR + `GK_SSADDR_W;
  localparam I_PORT = I_PART + `GK_PART_W;
  localparam I_TAG = I_PORT + 2;
  localparam I_FIRST = I_TAG + `GK_PORT_TAG_W;
  localparam I_LAST = I_FIRST + `GK_BEAT_W;
  localparam I_FULL = I_LAST + `GK_BEAT_W;
  localparam I_INTERNAL = I_FULL + 1;
  localparam INFO_W = I_INTERNAL + 1;

  localparam I_SUB = I_SSADDR;
  localparam I_SECTOR = I_SSADDR + `GK_SUB_W;
  localparam I_ROW = I_SECTOR + `GK_BANK_W;
  localparam I_SECTAG = I_SECTOR + SET_W;

  localparam integer MAINT_ENTRY_I = MAINT_ENTRY;
  localparam [ENTRY_W-1:0] MAINT_ENTRY_ID = MAINT_ENTRY_I[ENTRY_W-1:0];

  localparam [1:0] SCOPE_RANGE = 2'd0;
  localparam [1:0] SCOPE_PART = 2'd1;
  localparam [1:0] SCOPE_ALL = 2'd2;

  localparam [`GK_BANK_W-1:0] BANK_ID = BANK;

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  wire t3_valid_reg;
  wire [INFO_W-1:0] t3_info_reg;
  wire [DROW_W-1:0] t3_row_reg;
  wire [ERR_W-1:0] t3_err_reg;
  wire [PLRU_W-1:0] t3_plru_reg;
  wire t3_hint_reg;
  reg t4_hint_reg;
  reg t5_hint_reg;
  reg t5_nt_match_reg;
  reg [`GK_NT_W-1:0] t5_nt_slot_reg;
  reg [`GK_NT_W-1:0] t6_nt_slot_reg;
  reg t6_nt_fill_reg;
  reg [1:0] shadow_nt_fill_reg;
  reg t4_valid_reg;
  reg [INFO_W-1:0] t4_info_reg;
  reg [DROW_W-1:0] t4_row_reg;
  reg [ERR_W-1:0] t4_err_reg;
  reg [PLRU_W-1:0] t4_plru_reg;
  reg t5_valid_reg;
  reg [INFO_W-1:0] t5_info_reg;
  reg [DROW_W-1:0] t5_row_reg;
  reg [ERR_W-1:0] t5_err_reg;
  reg [PLRU_W-1:0] t5_plru_reg;
  reg t5_hit_reg;
  reg [WAY_W-1:0] t5_hit_way_reg;
  reg t5_victim_found_reg;
  reg t5_victim_any_reg;
  reg [WAY_W-1:0] t5_victim_way_reg;
  reg [WAYS-1:0] t5_busy_sub_reg;
  reg t5_chain_reg;
  reg [2:0] t5_same_row_reg;
  reg [2:0] t5_same_sector_reg;
  reg t5_mscope_reg;
  reg t5_mbusy_reg;

  // T6 and the two shadows that follow it
  reg t6_valid_reg;
  reg [INFO_W-1:0] t6_info_reg;
  reg [`GK_DEC_W-1:0] t6_kind_reg;
  reg [`GK_RPL_W-1:0] t6_reason_reg;
  reg t6_stream_reg;
  reg t6_dispatch_reg;
  reg [`GK_FE_OP_W-1:0] t6_fe_op_reg;
  reg [WAY_W-1:0] t6_way_reg;
  reg [WAYS-1:0] t6_claim_reg;
  reg t6_maint_reg;
  reg t6_mretry_reg;
  reg t6_mdrop_reg;
  reg [`GK_PART_W-1:0] t6_mdrop_part_reg;
  reg [`GK_PART_W-1:0] t6_wb_part_reg;
  reg t6_wb_valid_reg;
  reg [`GK_SECTOR_W-1:0] t6_wb_sector_reg;
  reg [`GK_SUBS-1:0] t6_wb_mask_reg;
  reg [`GK_SUBS-1:0] t6_wb_poison_reg;
  reg t6_row_write_reg;
  reg [DROW_W-1:0] t6_row_reg;
  reg t6_way_change_reg;
  reg t6_lost_change_reg;
  reg t6_err_load_reg;
  reg [ERR_W-1:0] t6_err_reg;
  reg t6_plru_write_reg;
  reg [PLRU_W-1:0] t6_plru_reg;
  reg t6_hint_write_reg;
  reg [`GK_PART_W-1:0] t6_hint_part_reg;
  reg t6_hint_nt_reg;
  reg t6_mon_hit_reg;
  reg t6_mon_vsub_inc_reg;
  reg t6_mon_evict_reg;
  reg [`GK_PART_W-1:0] t6_mon_evict_part_reg;
  reg [`GK_SUB_W:0] t6_mon_evict_vsubs_reg;

  reg shadow_valid_reg;
  reg [ROW_W-1:0] shadow_row_reg;
  reg [2*`GK_SUB_W-1:0] shadow_sub_reg;
  reg [1:0] shadow_holds_reg;
  reg [1:0] shadow_dispatch_reg;
  reg [2*WAY_W-1:0] shadow_way_reg;
  reg [2*`GK_SUBS-1:0] shadow_wb_mask_reg;
  reg [`GK_SECTOR_W-1:0] shadow_sector_reg;

  // ==========================================================================
  // Field views
  // ==========================================================================
  wire [ROW_W-1:0] t3_row = t3_info_reg[I_ROW+:ROW_W];
  wire [ROW_W-1:0] t4_row = t4_info_reg[I_ROW+:ROW_W];
  wire [ROW_W-1:0] t5_row = t5_info_reg[I_ROW+:ROW_W];
  wire [ROW_W-1:0] t6_row = t6_info_reg[I_ROW+:ROW_W];
  wire [ROW_W-1:0] s1_row = shadow_row_reg;

  wire [`GK_SECTOR_W-1:0] t4_sector = t4_info_reg[I_SECTOR+:`GK_SECTOR_W];
  wire [`GK_SECTOR_W-1:0] t5_sector = t5_info_reg[I_SECTOR+:`GK_SECTOR_W];
  wire [`GK_SECTOR_W-1:0] t6_sector = t6_info_reg[I_SECTOR+:`GK_SECTOR_W];
  wire [`GK_SECTOR_W-1:0] s1_sector = shadow_sector_reg;

  wire [`GK_SUB_W-1:0] t5_sub = t5_info_reg[I_SUB+:`GK_SUB_W];
  wire [`GK_PART_W-1:0] t4_part = t4_info_reg[I_PART+:`GK_PART_W];
  wire [`GK_PART_W-1:0] t5_part = t5_info_reg[I_PART+:`GK_PART_W];
  wire [TAG_W-1:0] t4_tag = t4_info_reg[I_SECTAG+:TAG_W];
  wire [TAG_W-1:0] t5_tag = t5_info_reg[I_SECTAG+:TAG_W];

  wire t5_internal = t5_info_reg[I_INTERNAL];
  wire t6_internal = t6_info_reg[I_INTERNAL];
  wire t6_lookup = t6_valid_reg && !t6_internal;

  // Maintenance visits ride in the lookup record: the way in the port tag
  // field, the scope in the port field and the partition in its own field
  wire [WAY_W-1:0] t4_mway = t4_info_reg[I_TAG+:WAY_W];
  wire [WAY_W-1:0] t5_mway = t5_info_reg[I_TAG+:WAY_W];
  wire [1:0] t4_mkind = t4_info_reg[I_PORT+:2];
  wire t5_maint = t5_internal && (t5_info_reg[I_OP+:`GK_OP_W] != `GK_OP_READ);

  // ==========================================================================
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
      .clk            (clk),
      .rst_n          (rst_n),
      .init_busy      (init_busy),
      .lk_valid       (lk_valid),
      .lk_ready       (lk_ready),
      .lk_info        (lk_info),
      .spclr_valid    (spclr_valid),
      .spclr_set      (spclr_set),
      .mreq_valid     (mreq_valid),
      .mreq_ready     (mreq_ready),
      .mreq_info      (mreq_info),
      .retry_clear    (decide_repend),
      .retry_set      (t5_info_reg[I_SECTOR+:SET_W]),
      .t4_valid       (t4_valid_reg),
      .t5_valid       (t5_valid_reg),
      .update_valid   (t6_valid_reg),
      .row_index      (t6_row),
      .row_write      (t6_row_write_reg),
      .row_data       (t6_row_reg),
      .plru_write     (t6_plru_write_reg),
      .plru_data      (t6_plru_reg),
      .hint_write     (t6_hint_write_reg),
      .hint_sector    (t6_wb_sector_reg[`GK_SECTOR_W-1:2]),
      .hint_part      (t6_hint_part_reg),
      .hint_value     (t6_hint_nt_reg),
      .displace_valid (hint_displace_valid && (hint_displace_sector[`GK_BANK_W-1:0] == BANK_ID)),
      .displace_sector(hint_displace_sector[`GK_SECTOR_W-1:2]),
      .displace_part  (hint_displace_part),
      .t3_valid_reg   (t3_valid_reg),
      .t3_info_reg    (t3_info_reg),
      .t3_row_reg     (t3_row_reg),
      .t3_err_reg     (t3_err_reg),
      .t3_plru_reg    (t3_plru_reg),
      .t3_hint_reg    (t3_hint_reg)
  );

  wire t6_plru_fwd = t6_valid_reg && t6_plru_write_reg;
  wire t6_row_fwd = t6_valid_reg && t6_row_write_reg;

  assign srch_valid  = t3_valid_reg && !t3_info_reg[I_INTERNAL];
  assign srch_entry  = t3_info_reg[I_ENTRY+:ENTRY_W];
  assign srch_sector = t3_info_reg[I_SECTOR+:`GK_SECTOR_W];
  assign fsrch_valid = t3_valid_reg;
  assign fsrch_set   = t3_info_reg[I_SECTOR+:SET_W];
  assign fsrch_sub   = t3_info_reg[I_SUB+:`GK_SUB_W];

  wire t3_snoop = t6_row_fwd && (t6_row == t3_row);
  wire t3_plru_snoop = t6_plru_fwd && (t6_row == t3_row);

  always @(posedge clk) begin
    if (!rst_n) begin
      t4_valid_reg <= 1'b0;
    end else begin
      t4_valid_reg <= t3_valid_reg;
    end
  end

  always @(posedge clk) begin
    t4_info_reg <= t3_info_reg;
    t4_row_reg  <= t3_snoop ? t6_row_reg : t3_row_reg;
    t4_err_reg  <= t3_snoop ? {ERR_W{1'b0}} : t3_err_reg;
    t4_plru_reg <= t3_plru_snoop ? t6_plru_reg : t3_plru_reg;
    t4_hint_reg <= t3_hint_reg;
  end

  // ==========================================================================
  // T4: compare and victim choice
  // ==========================================================================
  wire t4_snoop = t6_row_fwd && (t6_row == t4_row);
  wire [DROW_W-1:0] t4_set_row = t4_snoop ? t6_row_reg : t4_row_reg;
  wire [ERR_W-1:0] t4_set_err = t4_snoop ? {ERR_W{1'b0}} : t4_err_reg;
  wire [PLRU_W-1:0] t4_set_plru = (t6_plru_fwd && (t6_row == t4_row)) ? t6_plru_reg : t4_plru_reg;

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
  wire t4_ahead_t6 = t6_valid_reg && (t6_row == t4_row);
  wire t4_ahead_s1 = shadow_valid_reg && (s1_row == t4_row);

  // Busy ways: live records, and ways that lookups ahead in the set claim or
  // dispatched too recently for the record search to have seen
  wire [WAYS-1:0] one = {{(WAYS - 1) {1'b0}}, 1'b1};
  wire [WAYS-1:0] t5_claim = ({WAYS{t5_hit_reg}} & (one << t5_hit_way_reg)) |
                             ({WAYS{t5_victim_found_reg}} & (one << t5_victim_way_reg));
  wire [WAYS-1:0] t4_busy = fsrch_busy_ways |
                            ({WAYS{t4_ahead_t5 && !t5_internal}} & t5_claim) |
                            ({WAYS{t4_ahead_t5 && t5_maint}} & (one << t5_mway)) |
                            ({WAYS{t4_ahead_t6}} & t6_claim_reg) |
                            ({WAYS{t4_ahead_s1 && shadow_dispatch_reg[0]}} &
                             (one << shadow_way_reg[0+:WAY_W]));

  wire t4_victim_found;
  wire [WAY_W-1:0] t4_victim_way;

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
  wire [NUM_PART-1:0] t4_owner_over = cap_over_max >> t4_mowner;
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

  gk_tag_victim #(
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .NUM_PART(NUM_PART)
  ) u_victim (
      .present  (t4_present),
      .owner    (t4_owner),
      .busy     (t4_busy),
      .waymask  (cfg_waymask[t4_part*WAYS+:WAYS]),
      .part     (t4_part),
      .over_max (cap_over_max),
      .at_max   (cap_at_max),
      .above_min(cap_above_min),
      .below_min(cap_below_min),
      .plru     (t4_set_plru),
      .found    (t4_victim_found),
      .way      (t4_victim_way)
  );

  // The same choice with no way busy tells a miss that only waits for a busy
  // way from one that has no candidate at all and goes to the NT buffer
  wire t4_victim_any;

  /* verilator lint_off PINCONNECTEMPTY */
  gk_tag_victim #(
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .NUM_PART(NUM_PART)
  ) u_victim_any (
      .present  (t4_present),
      .owner    (t4_owner),
      .busy     ({WAYS{1'b0}}),
      .waymask  (cfg_waymask[t4_part*WAYS+:WAYS]),
      .part     (t4_part),
      .over_max (cap_over_max),
      .at_max   (cap_at_max),
      .above_min(cap_above_min),
      .below_min(cap_below_min),
      .plru     (t4_set_plru),
      .found    (t4_victim_any),
      .way      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
    t5_hint_reg <= t4_hint_reg;
    t5_nt_match_reg <= ntp_match;
    t5_nt_slot_reg <= ntp_slot;
    t5_hit_reg <= t4_hit;
    t5_hit_way_reg <= t4_hit_way;
    t5_victim_found_reg <= t4_victim_found;
    t5_victim_any_reg <= t4_victim_any;
    t5_victim_way_reg <= t4_victim_way;
    t5_busy_sub_reg <= fsrch_busy_sub;
    t5_chain_reg <= srch_chain;
    t5_same_row_reg <= {t4_ahead_s1, t4_ahead_t6, t4_ahead_t5};
    t5_same_sector_reg <= {
      t4_ahead_s1 && (s1_sector == t4_sector),
      t4_ahead_t6 && (t6_sector == t4_sector),
      t4_ahead_t5 && !t5_internal && (t5_sector == t4_sector)
    };
    t5_mscope_reg <= t4_mscope;
    t5_mbusy_reg <= t4_busy[t4_mway];
  end

  // ==========================================================================
  // T5: forwarding from T6 and the hit recheck
  // ==========================================================================
  // Bit 0 of the same-row flags now names the lookup in T6, bit 1 the first
  // shadow and bit 2 the second.
  wire t5_snoop = t6_row_fwd && t5_same_row_reg[0];
  wire [DROW_W-1:0] t5_set_row = t5_snoop ? t6_row_reg : t5_row_reg;
  wire [ERR_W-1:0] t5_set_err = t5_snoop ? {ERR_W{1'b0}} : t5_err_reg;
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
  // Poison reads and write-arounds touch no near location and leave none.
  wire t6_record = t6_valid_reg && t6_dispatch_reg && !t6_fe_op_reg[`GK_FE_NT_BIT] && (t6_wb_valid_reg ||
      (!t6_internal && (t6_fe_op_reg != `GK_FE_POISON_READ) && (t6_fe_op_reg != `GK_FE_WRITE_AROUND) &&
       !t6_fe_op_reg[`GK_FE_NT_BIT]));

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

  // ==========================================================================
  // T5: NT buffer
  // ==========================================================================
  // The probe at T4 saw the entries as they were one cycle ago. An entry that
  // changed address since is not this lookup's, and a fill of this subsector
  // decided by an older lookup up to three cycles ahead is not yet in the
  // tracker's chain, so the lookup waits for it.
  wire t5_nt_recent = (t5_same_sector_reg[0] && t6_nt_fill_reg &&
                       (t6_info_reg[I_SUB+:`GK_SUB_W] == t5_sub)) ||
      (t5_same_sector_reg[1] && shadow_nt_fill_reg[0] &&
       (shadow_sub_reg[0+:`GK_SUB_W] == t5_sub)) ||
      (t5_same_sector_reg[2] && shadow_nt_fill_reg[1] &&
       (shadow_sub_reg[`GK_SUB_W+:`GK_SUB_W] == t5_sub));
  wire t5_nt_present = t5_nt_match_reg && nt_state_valid[t5_nt_slot_reg] &&
      !nt_state_changed[t5_nt_slot_reg];
  wire t5_nt_hit = t5_nt_present || t5_nt_recent;
  wire t5_nt_busy = nt_state_busy[t5_nt_slot_reg] || t5_nt_recent;
  wire decide_nt_take;
  wire decide_nt_req;

  assign nt_t5_match   = t5_valid_reg && !t5_internal && t5_nt_match_reg;
  assign nt_t5_slot    = t5_nt_slot_reg;
  assign nt_t5_entry   = t5_info_reg[I_ENTRY+:ENTRY_W];
  assign nt_take       = decide_nt_take;
  assign nt_take_write = t5_info_reg[I_OP+:`GK_OP_W] == `GK_OP_WRITE;
  assign nt_take_full  = t5_info_reg[I_FULL];
  assign nt_req        = decide_nt_req;
  assign nt_req_ssaddr = t5_info_reg[I_SSADDR+:`GK_SSADDR_W];
  assign nt_req_part   = t5_part;
  assign nt_req_write  = nt_take_write;
  assign ntp_ssaddr    = t4_info_reg[I_SSADDR+:`GK_SSADDR_W];

  // Maintenance visit of an NT buffer entry, numbered in the set field
  wire t5_mnt = t5_maint && t5_info_reg[I_HEAD];
  wire [`GK_NT_W-1:0] t5_mslot = t5_info_reg[I_SECTOR+`GK_BANK_W+:`GK_NT_W];
  wire [`GK_SECTOR_W-1:0] nt_maint_sector = nt_maint_ssaddr[`GK_SUB_W+:`GK_SECTOR_W];
  reg t5_nt_mscope;
  wire decide_nt_m_take;

  always @(*) begin
    case (t5_info_reg[I_PORT+:2])
      SCOPE_RANGE: t5_nt_mscope = (nt_maint_sector >= mreq_lo) && (nt_maint_sector <= mreq_hi);
      SCOPE_PART:  t5_nt_mscope = (nt_maint_part == t5_part);
      SCOPE_ALL:   t5_nt_mscope = 1'b1;
      default:     t5_nt_mscope = 1'b0;
    endcase
  end

  assign nt_maint_slot = t5_mslot;
  assign nt_maint_take = decide_nt_m_take;
  assign nt_maint_clean = (t5_info_reg[I_OP+:`GK_OP_W] == `GK_OP_CLEAN) ||
                          (t5_info_reg[I_OP+:`GK_OP_W] == `GK_OP_CLEAN_INVAL);
  assign nt_maint_inval = (t5_info_reg[I_OP+:`GK_OP_W] == `GK_OP_INVAL) ||
                          (t5_info_reg[I_OP+:`GK_OP_W] == `GK_OP_CLEAN_INVAL);

  // ==========================================================================
  // T5: credits and error reporting room
  // ==========================================================================
  reg [`GK_CREDIT_W-1:0] nr_credits_reg;
  reg [`GK_CREDIT_W-1:0] fe_credits_reg;
  wire err_busy;
  wire err_drop_valid;
  wire [`GK_PART_W-1:0] err_drop_part;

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
  wire [`GK_FE_OP_W-1:0] decide_fe_op;
  wire [WAY_W-1:0] decide_way;
  wire decide_wb_valid;
  wire [`GK_SECTOR_W-1:0] decide_wb_sector;
  wire [`GK_SUBS-1:0] decide_wb_mask;
  wire [`GK_SUBS-1:0] decide_wb_poison;
  wire [`GK_PART_W-1:0] decide_wb_part;
  wire decide_maint;
  wire decide_maint_retry;
  wire decide_maint_drop;
  wire [`GK_PART_W-1:0] decide_maint_drop_part;
  wire [DROW_W-1:0] decide_row;
  wire decide_row_write;
  wire decide_way_change;
  wire decide_lost_change;
  wire decide_err_load;
  wire [PLRU_W-1:0] decide_plru;
  wire decide_plru_write;
  wire decide_hint_write;
  wire [`GK_PART_W-1:0] decide_hint_part;
  wire decide_hint_nt;
  wire decide_mon_hit;
  wire decide_mon_vsub_inc;
  wire decide_mon_evict;
  wire [`GK_PART_W-1:0] decide_mon_evict_part;
  wire [`GK_SUB_W:0] decide_mon_evict_vsubs;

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
      .victim_any          (t5_victim_any_reg),
      .chain               (t5_chain),
      .busy_sub            (t5_busy_sub),
      .stale               (t5_stale),
      .has_errors          (t5_has_errors),
      .has_lost            (t5_has_lost),
      .err_block           (t5_err_block),
      .nr_credit_ok        (nr_credits_reg != {`GK_CREDIT_W{1'b0}}),
      .fe_credit_ok        (fe_credits_reg != {`GK_CREDIT_W{1'b0}}),
      .nt_hit              (t5_nt_hit),
      .nt_busy             (t5_nt_busy),
      .miss_hint_nt        (t5_hint_reg),
      .nt_take             (decide_nt_take),
      .nt_req              (decide_nt_req),
      .nt_grant            (nt_grant),
      .nt_wb               (nt_grant_wb),
      .nt_wb_ssaddr        (nt_grant_wb_ssaddr),
      .nt_wb_poison        (nt_grant_wb_poison),
      .maint_way           (t5_mway),
      .maint_in_scope      (t5_mscope_reg),
      .maint_busy          (t5_mbusy_reg),
      .drop_busy           (err_busy || (t6_valid_reg && t6_err_load_reg)),
      .maint_nt            (t5_info_reg[I_HEAD]),
      .nt_m_valid          (nt_maint_valid),
      .nt_m_in_scope       (t5_nt_mscope),
      .nt_m_dirty          (nt_maint_dirty),
      .nt_m_poison         (nt_maint_poison),
      .nt_m_busy           (nt_maint_busy),
      .nt_m_ssaddr         (nt_maint_ssaddr),
      .nt_m_part           (nt_maint_part),
      .nt_m_take           (decide_nt_m_take),
      .cap_req_valid       (cap_req_valid),
      .cap_req_victim_valid(cap_req_victim_valid),
      .cap_req_victim_part (cap_req_victim_part),
      .cap_grant           (cap_grant),
      .dec_kind            (decide_kind),
      .dec_reason          (decide_reason),
      .stream              (decide_stream),
      .dispatch            (decide_dispatch),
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
      .repend              (decide_repend),
      .row_next            (decide_row),
      .row_write           (decide_row_write),
      .way_change          (decide_way_change),
      .lost_change         (decide_lost_change),
      .err_load            (decide_err_load),
      .plru_next           (decide_plru),
      .plru_write          (decide_plru_write),
      .hint_write          (decide_hint_write),
      .hint_part           (decide_hint_part),
      .hint_nt             (decide_hint_nt),
      .mon_hit             (decide_mon_hit),
      .mon_vsub_inc        (decide_mon_vsub_inc),
      .mon_evict           (decide_mon_evict),
      .mon_evict_part      (decide_mon_evict_part),
      .mon_evict_vsubs     (decide_mon_evict_vsubs)
  );

  assign cap_req_part = t5_part;

  // ==========================================================================
  // Credits
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      nr_credits_reg <= `GK_NR_CREDITS;
      fe_credits_reg <= `GK_FE_CREDITS;
    end else begin
      nr_credits_reg <= nr_credits_reg - {{(`GK_CREDIT_W - 1) {1'b0}}, decide_stream} +
                        {{(`GK_CREDIT_W - 1) {1'b0}}, nr_credit};
      fe_credits_reg <= fe_credits_reg - {{(`GK_CREDIT_W - 1) {1'b0}}, decide_dispatch} +
                        {{(`GK_CREDIT_W - 1) {1'b0}}, fe_credit};
    end
  end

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
    t6_fe_op_reg <= decide_fe_op;
    t6_way_reg <= decide_way;
    t6_claim_reg <= t5_maint ? (one << t5_mway) :
        (t5_internal || decide_nt_take || decide_nt_req) ? {WAYS{1'b0}} : t5_claim_final;
    t6_nt_slot_reg <= decide_nt_req ? nt_grant_slot : t5_mnt ? t5_mslot : t5_nt_slot_reg;
    t6_nt_fill_reg <= decide_nt_req && nt_grant;
    t6_maint_reg <= decide_maint;
    t6_mretry_reg <= decide_maint_retry;
    t6_mdrop_reg <= decide_maint_drop;
    t6_mdrop_part_reg <= decide_maint_drop_part;
    t6_wb_part_reg <= decide_wb_part;
    t6_wb_valid_reg <= decide_wb_valid;
    t6_wb_sector_reg <= decide_wb_sector;
    t6_wb_mask_reg <= decide_wb_mask;
    t6_wb_poison_reg <= decide_wb_poison;
    t6_row_write_reg <= decide_row_write;
    t6_row_reg <= decide_row;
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
    t6_mon_evict_reg <= decide_mon_evict;
    t6_mon_evict_part_reg <= decide_mon_evict_part;
    t6_mon_evict_vsubs_reg <= decide_mon_evict_vsubs;
  end

  // Shadows of the two lookups that left T6
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_reg    <= 1'b0;
      shadow_holds_reg    <= 2'b00;
      shadow_dispatch_reg <= 2'b00;
      shadow_nt_fill_reg  <= 2'b00;
    end else begin
      shadow_valid_reg    <= t6_lookup || t6_record;
      shadow_holds_reg    <= {shadow_holds_reg[0], t6_holds};
      shadow_dispatch_reg <= {shadow_dispatch_reg[0], t6_record};
      shadow_nt_fill_reg  <= {shadow_nt_fill_reg[0], t6_valid_reg && t6_nt_fill_reg};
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
  end

  // ==========================================================================
  // Outputs to the tracker, schedulers and fill engine
  // ==========================================================================
  assign dec_valid       = t6_lookup;
  assign dec_entry       = t6_info_reg[I_ENTRY+:ENTRY_W];
  assign dec_kind        = t6_kind_reg;
  assign dec_reason      = t6_reason_reg;

  assign nr_valid        = t6_lookup && t6_stream_reg;
  assign nr_set          = t6_info_reg[I_SECTOR+:SET_W];
  assign nr_way          = t6_way_reg;
  assign nr_sub          = t6_info_reg[I_SUB+:`GK_SUB_W];
  assign nr_beat_first   = t6_info_reg[I_FIRST+:`GK_BEAT_W];
  assign nr_beat_last    = t6_info_reg[I_LAST+:`GK_BEAT_W];
  assign nr_port         = t6_info_reg[I_PORT+:2];
  assign nr_tag          = t6_info_reg[I_TAG+:`GK_PORT_TAG_W];

  assign fe_valid        = t6_valid_reg && t6_dispatch_reg;
  assign fe_entry        = t6_info_reg[I_ENTRY+:ENTRY_W];
  assign fe_op           = t6_fe_op_reg;
  assign fe_ssaddr       = t6_info_reg[I_SSADDR+:`GK_SSADDR_W];
  assign fe_part         = t6_info_reg[I_PART+:`GK_PART_W];
  assign fe_port         = t6_info_reg[I_PORT+:2];
  assign fe_tag          = t6_info_reg[I_TAG+:`GK_PORT_TAG_W];
  assign fe_beat_first   = t6_info_reg[I_FIRST+:`GK_BEAT_W];
  assign fe_beat_last    = t6_info_reg[I_LAST+:`GK_BEAT_W];
  assign fe_way          = t6_way_reg;
  assign fe_wb_valid     = t6_wb_valid_reg;
  assign fe_wb_sector    = t6_wb_sector_reg;
  assign fe_wb_mask      = t6_wb_mask_reg;
  assign fe_wb_poison    = t6_wb_poison_reg;
  assign fe_wb_part      = t6_wb_part_reg;
  assign fe_nt_slot      = t6_nt_slot_reg;

  assign mrsp_valid      = t6_valid_reg && t6_maint_reg;
  assign mrsp_retry      = t6_mretry_reg;
  assign mrsp_set        = t6_info_reg[I_SECTOR+:SET_W];
  assign mrsp_way        = t6_info_reg[I_TAG+:WAY_W];

  assign mon_valid       = t6_lookup && (t6_stream_reg || t6_dispatch_reg);
  assign mon_part        = t6_info_reg[I_PART+:`GK_PART_W];
  assign mon_hit         = mon_valid && t6_mon_hit_reg;
  assign mon_miss        = mon_valid && !t6_mon_hit_reg;
  assign mon_vsub_inc    = mon_valid && t6_mon_vsub_inc_reg;
  assign mon_evict       = mon_valid && t6_mon_evict_reg;
  assign mon_evict_part  = t6_mon_evict_part_reg;
  assign mon_evict_vsubs = t6_mon_evict_vsubs_reg;

  // ==========================================================================
  // ECC reports
  // ==========================================================================
  gk_tag_err_drain #(
      .SET_W(SET_W),
      .WAYS (WAYS),
      .WAY_W(WAY_W)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .load_valid (t6_valid_reg && t6_err_load_reg),
      .load_set   (t6_info_reg[I_SECTOR+:SET_W]),
      .load_errors(t6_err_reg),
      .busy       (err_busy),
      .err_valid  (err_valid),
      .err_kind   (err_kind),
      .err_set    (err_set),
      .err_way    (err_way),
      .drop_valid (err_drop_valid),
      .drop_part  (err_drop_part)
  );

  // The maintenance visit only drops while the drain is idle
  wire t6_mdrop = t6_valid_reg && t6_mdrop_reg;
  assign cap_drop_valid = err_drop_valid || t6_mdrop;
  assign cap_drop_part  = t6_mdrop ? t6_mdrop_part_reg : err_drop_part;

endmodule
