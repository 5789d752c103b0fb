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
    input wire [        ENTRIES-1:0] entry_link_hit,

    // ------------------------------------------------------------------------
    // Decisions as presented, for the entries' link compare
    // ------------------------------------------------------------------------
    output wire [             BANKS-1:0] dec_chain,
    output wire [BANKS*`GK_SECTOR_W-1:0] dec_sector,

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

  // ==========================================================================
  // Decisions: link search as presented, applied from registers
  // ==========================================================================
  // A decision is applied one cycle after the bank presents it, so the link
  // search and the sector search see the entries one decision late. Both
  // take the registered decision of their bank into account: a decision
  // that leaves the chain is masked out, and one that makes its entry the
  // sector's tail is matched directly.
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

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_dec
      wire [ENTRIES-1:0] member = bank_member[bank*ENTRIES+:ENTRIES];
      wire [ENTRY_W-1:0] dec_sel = dec_entry[bank*ENTRY_W+:ENTRY_W];
      wire [DEC_W-1:0] dec_type = dec_kind[bank*DEC_W+:DEC_W];
      // The bank's T6 register carries the sector, so no entry is read here
      wire [SECTOR_W-1:0] sector = dec_ssaddr[bank*SSADDR_W+SUB_W+:SECTOR_W];

      wire applied = apply_valid_reg[bank];
      wire [ENTRY_W-1:0] entry_sel = apply_entry_reg[bank*ENTRY_W+:ENTRY_W];
      wire [DEC_W-1:0] kind = apply_kind_reg[bank*DEC_W+:DEC_W];
      wire [RPL_W-1:0] reason = apply_reason_reg[bank*RPL_W+:RPL_W];
      wire [SECTOR_W-1:0] applied_sector = apply_sector_reg[bank*SECTOR_W+:SECTOR_W];
      wire [SET_W-1:0] set = applied_sector[SET_W-1:0];
      wire releases_owner = (kind == `GK_DEC_STREAM) || (kind == `GK_DEC_DISPATCH);

      // ----------------------------------------------------------------------
      // Effect of the registered decision on the chains
      // ----------------------------------------------------------------------
      wire leaves = applied && releases_owner;
      wire new_tail = applied && ((kind == `GK_DEC_CHAIN) ||
                                  ((kind == `GK_DEC_REPLAY) && !entry_has_next[entry_sel]));

      assign leave_mask[bank*ENTRIES+:ENTRIES] = leaves ? (ONE << entry_sel) : {ENTRIES{1'b0}};
      assign apply_holds[bank] = applied && ((kind == `GK_DEC_CHAIN) || (kind == `GK_DEC_REPLAY));

      // ----------------------------------------------------------------------
      // Link search
      // ----------------------------------------------------------------------
      wire [ENTRIES-1:0] tail_hits = entry_link_hit & member & ~(ONE << dec_sel) &
                                     ~leave_mask[bank*ENTRIES+:ENTRIES];
      wire tail_forward = new_tail && (applied_sector == sector);

      assign dec_sector[bank*SECTOR_W+:SECTOR_W] = sector;
      assign dec_chain[bank] = dec_valid[bank] && (dec_type == `GK_DEC_CHAIN);
      assign found_next[bank] = dec_chain[bank] && (tail_forward || (|tail_hits));
      assign tail_next[bank*ENTRY_W+:ENTRY_W] = tail_forward ? entry_sel : encode(tail_hits);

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
      assign wake_valid[bank] = applied && releases_owner && entry_head[entry_sel] &&
                                entry_has_next[entry_sel];
      assign wake_entry[bank*ENTRY_W+:ENTRY_W] = entry_next[entry_sel*ENTRY_W+:ENTRY_W];

      assign stream_free[bank] = applied && (kind == `GK_DEC_STREAM);
      assign stream_part[bank*PART_W+:PART_W] = apply_part_reg[bank*PART_W+:PART_W];
      assign replay_push[bank] = applied && (kind == `GK_DEC_REPLAY) &&
                                 (reason != `GK_RPL_INFLIGHT);
    end
  endgenerate

  // ==========================================================================
  // Sector search answer
  // ==========================================================================
  reg [BANKS-1:0] srch_chain_reg;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_srch
      wire [ENTRY_W-1:0] srch_sel = srch_entry[bank*ENTRY_W+:ENTRY_W];
      wire [SECTOR_W-1:0] sector = srch_sector[bank*SECTOR_W+:SECTOR_W];
      wire [ENTRIES-1:0] hits = entry_srch_hit & bank_member[bank*ENTRIES+:ENTRIES] &
                                ~(ONE << srch_sel) & ~leave_mask[bank*ENTRIES+:ENTRIES];
      wire forward = apply_holds[bank] &&
                     (apply_sector_reg[bank*SECTOR_W+:SECTOR_W] == sector) &&
                     (apply_entry_reg[bank*ENTRY_W+:ENTRY_W] != srch_sel);

      always @(posedge clk) begin
        if (!rst_n) begin
          srch_chain_reg[bank] <= 1'b0;
        end else begin
          srch_chain_reg[bank] <= srch_valid[bank] && ((|hits) || forward);
        end
      end
    end
  endgenerate

  assign srch_chain = srch_chain_reg;

endmodule
