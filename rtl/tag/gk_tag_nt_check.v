// ============================================================================
// gk_tag_nt_check.v : tag bank T5 NT buffer presence and walk scope
// ============================================================================
`include "gk_defs.vh"

module gk_tag_nt_check #(
    parameter SET_W   = `GK_SET_W,
    parameter WAYS    = `GK_WAYS,
    parameter ENTRY_W = `GK_TRK_W,
    parameter INFO_W  = 80
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // T5 stage and the lookups ahead
    // ------------------------------------------------------------------------
    input wire                t5_valid_reg,
    input wire [  INFO_W-1:0] t5_info_reg,
    input wire [         2:0] t5_same_sector_reg,
    input wire                t5_nt_match_reg,
    input wire [`GK_NT_W-1:0] t5_nt_slot_reg,
    input wire                t6_valid_reg,
    input wire                ntp_sector_match,
    input wire [`GK_NT_W-1:0] ntp_sector_slot,

    // ------------------------------------------------------------------------
    // NT buffer state and the walk's range
    // ------------------------------------------------------------------------
    input wire [`GK_NT_ENTRIES-1:0] nt_state_valid,
    input wire [`GK_NT_ENTRIES-1:0] nt_state_busy,
    input wire [`GK_NT_ENTRIES-1:0] nt_state_changed,
    input wire [  `GK_SECTOR_W-1:0] nt_maint_sector,
    input wire [    `GK_PART_W-1:0] nt_maint_part,
    input wire [  `GK_SECTOR_W-1:0] mreq_lo,
    input wire [  `GK_SECTOR_W-1:0] mreq_hi,

    // ------------------------------------------------------------------------
    // Placement decided at T5
    // ------------------------------------------------------------------------
    input wire                nt_req,
    input wire                nt_grant,
    input wire [`GK_NT_W-1:0] nt_grant_slot,
    input wire                nt_maint_take,

    // ------------------------------------------------------------------------
    // Results
    // ------------------------------------------------------------------------
    output wire                    nt_hit,
    output wire                    nt_busy,
    output wire                    nt_t5_match,
    output wire [    `GK_NT_W-1:0] nt_t5_slot,
    output wire [     ENTRY_W-1:0] nt_t5_entry,
    output wire                    nt_take_write,
    output wire                    nt_take_full,
    output wire [`GK_SSADDR_W-1:0] nt_req_ssaddr,
    output wire [  `GK_PART_W-1:0] nt_req_part,
    output wire                    nt_sector_held,
    output wire                    nt_flush_free,
    output wire [    `GK_NT_W-1:0] nt_maint_slot,
    output wire                    nt_maint_visit,
    output reg                     nt_maint_in_scope,
    output wire                    nt_maint_clean,
    output wire                    nt_maint_inval,
    output wire [    `GK_NT_W-1:0] fe_nt_slot
);

  `include "gk_tag_info.vh"

  wire [  `GK_SUB_W-1:0] t5_sub = t5_info_reg[I_SUB+:`GK_SUB_W];
  wire [   `GK_OP_W-1:0] t5_op = t5_info_reg[I_OP+:`GK_OP_W];
  wire                   t5_internal = t5_info_reg[I_INTERNAL];
  wire                   t5_maint = t5_internal && (t5_op != `GK_OP_READ);

  // ==========================================================================
  // Fills placed by the lookups ahead
  // ==========================================================================
  reg                    t6_fill_reg;
  reg  [  `GK_SUB_W-1:0] t6_sub_reg;
  reg  [   `GK_NT_W-1:0] t6_slot_reg;
  reg  [            1:0] shadow_fill_reg;
  reg  [2*`GK_SUB_W-1:0] shadow_sub_reg;

  wire                   t5_mnt = t5_maint && t5_info_reg[I_HEAD];
  wire [   `GK_NT_W-1:0] t5_mslot = t5_info_reg[I_SECTOR+`GK_BANK_W+:`GK_NT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      t6_fill_reg     <= 1'b0;
      shadow_fill_reg <= 2'b00;
    end else begin
      t6_fill_reg     <= t5_valid_reg && nt_req && nt_grant;
      shadow_fill_reg <= {shadow_fill_reg[0], t6_valid_reg && t6_fill_reg};
    end
  end

  always @(posedge clk) begin
    t6_sub_reg     <= t5_sub;
    t6_slot_reg    <= nt_req ? nt_grant_slot : nt_maint_take ? nt_maint_slot : t5_nt_slot_reg;
    shadow_sub_reg <= {shadow_sub_reg[0+:`GK_SUB_W], t6_sub_reg};
  end

  assign fe_nt_slot = t6_slot_reg;

  // ==========================================================================
  // T5: presence
  // ==========================================================================
  // The probe at T4 saw the entries as they were one cycle ago. An entry that
  // changed address since is not this lookup's, and a fill of this subsector
  // placed by an older lookup up to three cycles ahead is not yet in the
  // tracker's chain, so the lookup waits for it.
  wire t5_recent = (t5_same_sector_reg[0] && t6_fill_reg && (t6_sub_reg == t5_sub)) ||
      (t5_same_sector_reg[1] && shadow_fill_reg[0] &&
       (shadow_sub_reg[0+:`GK_SUB_W] == t5_sub)) ||
      (t5_same_sector_reg[2] && shadow_fill_reg[1] &&
       (shadow_sub_reg[`GK_SUB_W+:`GK_SUB_W] == t5_sub));
  wire t5_present = t5_nt_match_reg && nt_state_valid[t5_nt_slot_reg] &&
      !nt_state_changed[t5_nt_slot_reg];

  assign nt_hit  = t5_present || t5_recent;
  assign nt_busy = nt_state_busy[t5_nt_slot_reg] || t5_recent;

  // ==========================================================================
  // T5: buffered subsectors of the sector
  // ==========================================================================
  // A lookup about to install its sector writes back one buffered subsector
  // of that sector per pass, and replays until none is left. The entry found
  // by the T4 probe is visited through this bank's visit port.
  reg                t5_sector_match_reg;
  reg [`GK_NT_W-1:0] t5_sector_slot_reg;

  always @(posedge clk) begin
    t5_sector_match_reg <= ntp_sector_match;
    t5_sector_slot_reg  <= ntp_sector_slot;
  end

  wire t5_sector_recent = (t5_same_sector_reg[0] && t6_fill_reg) ||
      (t5_same_sector_reg[1] && shadow_fill_reg[0]) || (t5_same_sector_reg[2] && shadow_fill_reg[1]);

  assign nt_sector_held = t5_sector_match_reg || t5_sector_recent;
  assign nt_flush_free  = t5_sector_match_reg && !t5_sector_recent;

  assign nt_t5_match   = t5_valid_reg && !t5_internal && t5_nt_match_reg;
  assign nt_t5_slot    = t5_nt_slot_reg;
  assign nt_t5_entry   = t5_info_reg[I_ENTRY+:ENTRY_W];
  assign nt_take_write = t5_op == `GK_OP_WRITE;
  assign nt_take_full  = t5_info_reg[I_FULL];
  assign nt_req_ssaddr = t5_info_reg[I_SSADDR+:`GK_SSADDR_W];
  assign nt_req_part   = t5_info_reg[I_PART+:`GK_PART_W];

  // ==========================================================================
  // T5: maintenance visit of an entry, numbered in the set field
  // ==========================================================================
  always @(*) begin
    case (t5_info_reg[I_PORT+:2])
      SCOPE_RANGE: nt_maint_in_scope = (nt_maint_sector >= mreq_lo) && (nt_maint_sector <= mreq_hi);
      SCOPE_PART: nt_maint_in_scope = (nt_maint_part == t5_info_reg[I_PART+:`GK_PART_W]);
      SCOPE_ALL: nt_maint_in_scope = 1'b1;
      default: nt_maint_in_scope = 1'b0;
    endcase
  end

  assign nt_maint_slot  = t5_mnt ? t5_mslot : t5_sector_slot_reg;
  assign nt_maint_visit = t5_valid_reg && (t5_mnt || (!t5_internal && t5_sector_match_reg));
  assign nt_maint_clean = !t5_internal || (t5_op == `GK_OP_CLEAN) || (t5_op == `GK_OP_CLEAN_INVAL);
  assign nt_maint_inval = !t5_internal || (t5_op == `GK_OP_INVAL) || (t5_op == `GK_OP_CLEAN_INVAL);

endmodule
