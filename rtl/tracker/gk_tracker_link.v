// ============================================================================
// gk_tracker_link.v : bank decisions, chain link and sector searches
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_link #(
    parameter ENTRIES = `GK_TRK,
    parameter ENTRY_W = `GK_TRK_W,
    parameter SET_W   = `GK_SET_W,
    parameter BANKS   = `GK_BANKS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Decisions from the tag banks (T6)
    // ------------------------------------------------------------------------
    input wire [             BANKS-1:0] dec_valid,
    input wire [     BANKS*ENTRY_W-1:0] dec_entry,
    input wire [   BANKS*`GK_DEC_W-1:0] dec_kind,
    input wire [   BANKS*`GK_RPL_W-1:0] dec_reason,
    input wire [  BANKS*`GK_PART_W-1:0] dec_part,
    // The subsector bits of the decided lookup are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [BANKS*`GK_SSADDR_W-1:0] dec_ssaddr,
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Sector search from the tag banks (issued T3, answered T4)
    // ------------------------------------------------------------------------
    input  wire [             BANKS-1:0] srch_valid,
    input  wire [     BANKS*ENTRY_W-1:0] srch_entry,
    input  wire [BANKS*`GK_SECTOR_W-1:0] srch_sector,
    output wire [             BANKS-1:0] srch_chain,

    // ------------------------------------------------------------------------
    // Record release
    // ------------------------------------------------------------------------
    input wire             rel_valid,
    input wire [SET_W-1:0] rel_set,

    // ------------------------------------------------------------------------
    // Entry status
    // ------------------------------------------------------------------------
    input wire [  BANKS*ENTRIES-1:0] bank_member,
    input wire [        ENTRIES-1:0] entry_head,
    input wire [        ENTRIES-1:0] entry_has_next,
    input wire [ENTRIES*ENTRY_W-1:0] entry_next,
    input wire [        ENTRIES-1:0] entry_srch_hit,

    // ------------------------------------------------------------------------
    // Tails found at T3 and carried to T6, stage-major per bank
    // ------------------------------------------------------------------------
    output wire [        BANKS*3-1:0] carry_found,
    output wire [BANKS*3*ENTRY_W-1:0] carry_tail,

    // ------------------------------------------------------------------------
    // Registered decisions and their effects
    // ------------------------------------------------------------------------
    output wire [             BANKS-1:0] apply_valid,
    output wire [     BANKS*ENTRY_W-1:0] apply_entry,
    output wire [   BANKS*`GK_DEC_W-1:0] apply_kind,
    output wire [   BANKS*`GK_RPL_W-1:0] apply_reason,
    output wire [BANKS*`GK_SECTOR_W-1:0] apply_sector,
    output wire [  BANKS*`GK_PART_W-1:0] apply_part,
    output wire [             BANKS-1:0] apply_found,
    output wire [     BANKS*ENTRY_W-1:0] apply_tail,
    output wire [             BANKS-1:0] apply_recent,
    output wire [             BANKS-1:0] link_valid,
    output wire [             BANKS-1:0] wake_valid,
    output wire [     BANKS*ENTRY_W-1:0] wake_entry,
    output wire [             BANKS-1:0] stream_free,
    output wire [  BANKS*`GK_PART_W-1:0] stream_part,
    output wire [             BANKS-1:0] replay_push
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam SECTOR_W = `GK_SECTOR_W;
  localparam SUB_W = `GK_SUB_W;
  localparam PART_W = `GK_PART_W;
  localparam DEC_W = `GK_DEC_W;
  localparam RPL_W = `GK_RPL_W;
  localparam REL_HISTORY = 5;

  localparam [ENTRIES-1:0] ONE = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  wire [ BANKS*ENTRIES-1:0] leave_mask;
  wire [         BANKS-1:0] apply_holds;
  wire [         BANKS-1:0] apply_leaves;
  wire [         BANKS-1:0] apply_new_tail;
  wire [         BANKS-1:0] found_next;
  wire [ BANKS*ENTRY_W-1:0] tail_next;

  // ==========================================================================
  // Decision registers
  // ==========================================================================
  reg  [         BANKS-1:0] apply_valid_reg;
  reg  [ BANKS*ENTRY_W-1:0] apply_entry_reg;
  reg  [   BANKS*DEC_W-1:0] apply_kind_reg;
  reg  [   BANKS*RPL_W-1:0] apply_reason_reg;
  reg  [BANKS*SECTOR_W-1:0] apply_sector_reg;
  reg  [  BANKS*PART_W-1:0] apply_part_reg;
  reg  [         BANKS-1:0] apply_found_reg;
  reg  [ BANKS*ENTRY_W-1:0] apply_tail_reg;

  assign apply_valid  = apply_valid_reg;
  assign apply_entry  = apply_entry_reg;
  assign apply_kind   = apply_kind_reg;
  assign apply_reason = apply_reason_reg;
  assign apply_sector = apply_sector_reg;
  assign apply_part   = apply_part_reg;
  assign apply_found  = apply_found_reg;
  assign apply_tail   = apply_tail_reg;

  // ==========================================================================
  // Recent record releases
  // ==========================================================================
  reg [      REL_HISTORY-1:0] rel_history_valid;
  reg [REL_HISTORY*SET_W-1:0] rel_history_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_history_valid <= {REL_HISTORY{1'b0}};
      rel_history_set   <= {(REL_HISTORY * SET_W) {1'b0}};
    end else begin
      rel_history_valid <= {rel_history_valid[REL_HISTORY-2:0], rel_valid};
      rel_history_set   <= {rel_history_set[(REL_HISTORY-1)*SET_W-1:0], rel_set};
    end
  end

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

  // ==========================================================================
  // Registered decisions
  // ==========================================================================
  // A decision is applied one cycle after the bank presents it, so every
  // read of the chains takes the registered decision of its bank into
  // account: an entry that it takes out of its chain (a stream or a
  // dispatch) is masked out, and one that it makes the sector's tail (a
  // chain, or a replay without a successor) is matched directly.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_dec
      wire [ENTRY_W-1:0] dec_sel = dec_entry[bank*ENTRY_W+:ENTRY_W];
      wire [DEC_W-1:0] dec_type = dec_kind[bank*DEC_W+:DEC_W];
      // The bank's T6 register carries the sector, so no entry is read here
      wire [SECTOR_W-1:0] sector = dec_ssaddr[bank*SSADDR_W+SUB_W+:SECTOR_W];

      wire applied = apply_valid_reg[bank];
      wire [ENTRY_W-1:0] entry_sel = apply_entry_reg[bank*ENTRY_W+:ENTRY_W];
      wire [DEC_W-1:0] kind = apply_kind_reg[bank*DEC_W+:DEC_W];
      wire [RPL_W-1:0] reason = apply_reason_reg[bank*RPL_W+:RPL_W];
      wire [SET_W-1:0] set = apply_sector_reg[bank*SECTOR_W+:SET_W];
      wire releases_owner = (kind == `GK_DEC_STREAM) || (kind == `GK_DEC_DISPATCH);

      assign apply_leaves[bank] = applied && releases_owner;
      assign apply_new_tail[bank] = applied && ((kind == `GK_DEC_CHAIN) ||
                                    ((kind == `GK_DEC_REPLAY) && !entry_has_next[entry_sel]));
      assign apply_holds[bank] = applied && ((kind == `GK_DEC_CHAIN) || (kind == `GK_DEC_REPLAY));
      assign leave_mask[bank*ENTRIES+:ENTRIES] = apply_leaves[bank] ? (ONE << entry_sel) :
          {ENTRIES{1'b0}};

      // ----------------------------------------------------------------------
      // Decision register
      // ----------------------------------------------------------------------
      always @(posedge clk) begin
        if (!rst_n) begin
          apply_valid_reg[bank] <= 1'b0;
          apply_found_reg[bank] <= 1'b0;
        end else begin
          apply_valid_reg[bank] <= dec_valid[bank];
          apply_found_reg[bank] <= found_next[bank];
        end
        apply_entry_reg[bank*ENTRY_W+:ENTRY_W]    <= dec_sel;
        apply_kind_reg[bank*DEC_W+:DEC_W]         <= dec_type;
        apply_reason_reg[bank*RPL_W+:RPL_W]       <= dec_reason[bank*RPL_W+:RPL_W];
        apply_sector_reg[bank*SECTOR_W+:SECTOR_W] <= sector;
        apply_part_reg[bank*PART_W+:PART_W]       <= dec_part[bank*PART_W+:PART_W];
        apply_tail_reg[bank*ENTRY_W+:ENTRY_W]     <= tail_next[bank*ENTRY_W+:ENTRY_W];
      end

      // ----------------------------------------------------------------------
      // Application
      // ----------------------------------------------------------------------
      reg recent;
      integer age;
      always @(*) begin
        recent = rel_valid && (rel_set == set);
        for (age = 0; age < REL_HISTORY; age = age + 1) begin
          if (rel_history_valid[age] && (rel_history_set[age*SET_W+:SET_W] == set)) begin
            recent = 1'b1;
          end
        end
      end

      assign apply_recent[bank] = recent;
      assign link_valid[bank] = applied && apply_found_reg[bank];

      // the head's successor becomes head when ownership ends
      assign wake_valid[bank] = apply_leaves[bank] && entry_head[entry_sel] &&
                                entry_has_next[entry_sel];
      assign wake_entry[bank*ENTRY_W+:ENTRY_W] = entry_next[entry_sel*ENTRY_W+:ENTRY_W];

      assign stream_free[bank] = applied && (kind == `GK_DEC_STREAM);
      assign stream_part[bank*PART_W+:PART_W] = apply_part_reg[bank*PART_W+:PART_W];
      assign replay_push[bank] = applied && (kind == `GK_DEC_REPLAY) &&
                                 (reason != `GK_RPL_INFLIGHT);
    end
  endgenerate

  // ==========================================================================
  // Sector search at T3, its tail carried to T6
  // ==========================================================================
  // One compare per entry serves both the search answer and the link. The
  // T3 search also finds the sector's tail, the chained entry without a
  // successor. The bank does not stall from T3 to T6, so the tail is carried
  // beside it and corrected in every cycle by the registered decision of
  // the bank, which is the only event that changes a chain. At T6 it is
  // the tail that a search of the entries would find, and is registered
  // with the decision.
  reg [BANKS-1:0] srch_chain_reg;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_srch
      wire [ENTRY_W-1:0] srch_sel = srch_entry[bank*ENTRY_W+:ENTRY_W];
      wire [SECTOR_W-1:0] sector = srch_sector[bank*SECTOR_W+:SECTOR_W];
      wire [ENTRY_W-1:0] applied_entry = apply_entry_reg[bank*ENTRY_W+:ENTRY_W];
      wire [SECTOR_W-1:0] applied_sector = apply_sector_reg[bank*SECTOR_W+:SECTOR_W];
      wire [ENTRIES-1:0] hits = entry_srch_hit & bank_member[bank*ENTRIES+:ENTRIES] &
                                ~(ONE << srch_sel) & ~leave_mask[bank*ENTRIES+:ENTRIES];
      wire [ENTRIES-1:0] tail_hits = hits & ~entry_has_next;
      wire forward = apply_holds[bank] && (applied_sector == sector) && (applied_entry != srch_sel);
      wire tail_forward = apply_new_tail[bank] && (applied_sector == sector) &&
                          (applied_entry != srch_sel);

      // ----------------------------------------------------------------------
      // Carried tails of the lookups in T4, T5 and T6
      // ----------------------------------------------------------------------
      reg [2:0] found_reg;
      reg [3*ENTRY_W-1:0] tail_reg;
      reg [2*SECTOR_W-1:0] sector_reg;

      // The T6 stage compares with the decided sector instead of a copy
      wire [3*SECTOR_W-1:0] stage_sector = {dec_ssaddr[bank*SSADDR_W+SUB_W+:SECTOR_W], sector_reg};
      wire [2:0] stage_new;
      wire [2:0] stage_found;
      wire [3*ENTRY_W-1:0] stage_tail;

      genvar stage;
      for (stage = 0; stage < 3; stage = stage + 1) begin : g_stage
        wire [ENTRY_W-1:0] tail = tail_reg[stage*ENTRY_W+:ENTRY_W];
        assign stage_new[stage] = apply_new_tail[bank] &&
            (applied_sector == stage_sector[stage*SECTOR_W+:SECTOR_W]);
        assign stage_found[stage] = stage_new[stage] ||
            (found_reg[stage] && !(apply_leaves[bank] && (applied_entry == tail)));
        assign stage_tail[stage*ENTRY_W+:ENTRY_W] = stage_new[stage] ? applied_entry : tail;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          srch_chain_reg[bank] <= 1'b0;
          found_reg            <= 3'b000;
        end else begin
          srch_chain_reg[bank] <= srch_valid[bank] && ((|hits) || forward);
          found_reg <= {stage_found[1:0], srch_valid[bank] && (tail_forward || (|tail_hits))};
        end
        tail_reg   <= {stage_tail[0+:2*ENTRY_W], tail_forward ? applied_entry : encode(tail_hits)};
        sector_reg <= {sector_reg[0+:SECTOR_W], sector};
      end

      assign found_next[bank] = dec_valid[bank] && (dec_kind[bank*DEC_W+:DEC_W] == `GK_DEC_CHAIN) &&
                                stage_found[2];
      assign tail_next[bank*ENTRY_W+:ENTRY_W] = stage_tail[2*ENTRY_W+:ENTRY_W];

      assign carry_found[bank*3+:3] = found_reg;
      assign carry_tail[bank*3*ENTRY_W+:3*ENTRY_W] = tail_reg;
    end
  endgenerate

  assign srch_chain = srch_chain_reg;

endmodule
