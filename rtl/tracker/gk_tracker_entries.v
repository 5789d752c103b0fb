// ============================================================================
// gk_tracker_entries.v : a group of tracker entries
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_entries #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter GROUP   = 32,
    parameter ENTRY_W = `GK_TRK_W,
    parameter SET_W   = `GK_SET_W,
    parameter BANKS   = `GK_BANKS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Allocation from the slave ports
    // ------------------------------------------------------------------------
    input wire [       GROUP*NUM_SP-1:0] alloc_sel,
    input wire [NUM_SP*`GK_SECTOR_W-1:0] alloc_sector,
    input wire [  NUM_SP*`GK_PART_W-1:0] alloc_part,

    // ------------------------------------------------------------------------
    // Events, one select per entry
    // ------------------------------------------------------------------------
    input wire [GROUP-1:0] issue_sel,
    input wire [GROUP-1:0] apply_sel,
    input wire [GROUP-1:0] link_sel,
    input wire [GROUP-1:0] wake_sel,
    input wire [GROUP-1:0] rlink_sel,
    input wire [GROUP-1:0] done_sel,

    // ------------------------------------------------------------------------
    // Decisions, searches and releases, per bank
    // ------------------------------------------------------------------------
    input wire [     BANKS*ENTRY_W-1:0] apply_entry,
    input wire [   BANKS*`GK_DEC_W-1:0] apply_kind,
    input wire [   BANKS*`GK_RPL_W-1:0] apply_reason,
    input wire [             BANKS-1:0] apply_found,
    input wire [             BANKS-1:0] apply_recent,
    input wire [             BANKS-1:0] srch_valid,
    input wire [BANKS*`GK_SECTOR_W-1:0] srch_sector,
    input wire                          rel_valid,
    input wire [             SET_W-1:0] rel_set,

    // ------------------------------------------------------------------------
    // Entry status, flattened
    // ------------------------------------------------------------------------
    output wire [           GROUP*3-1:0] state,
    output wire [             GROUP-1:0] valid,
    output wire [             GROUP-1:0] issue_wait,
    output wire [             GROUP-1:0] replay_due,
    output wire [             GROUP-1:0] in_chain,
    output wire [             GROUP-1:0] head,
    output wire [             GROUP-1:0] has_next,
    output wire [     GROUP*ENTRY_W-1:0] next,
    output wire [     GROUP*ENTRY_W-1:0] rnext,
    output wire [  GROUP*`GK_BANK_W-1:0] bank,
    output wire [             GROUP-1:0] srch_hit,
    output wire [GROUP*`GK_SECTOR_W-1:0] sector,
    output wire [  GROUP*`GK_PART_W-1:0] part,
    output wire [           GROUP*2-1:0] port
);

  localparam SECTOR_W = `GK_SECTOR_W;
  localparam BANK_W = `GK_BANK_W;
  localparam PART_W = `GK_PART_W;

  genvar entry;
  generate
    for (entry = 0; entry < GROUP; entry = entry + 1) begin : g_entry
      gk_tracker_entry #(
          .NUM_SP (NUM_SP),
          .ENTRY_W(ENTRY_W),
          .SET_W  (SET_W),
          .BANKS  (BANKS)
      ) u_entry (
          .clk         (clk),
          .rst_n       (rst_n),
          .alloc_sel   (alloc_sel[entry*NUM_SP+:NUM_SP]),
          .alloc_sector(alloc_sector),
          .alloc_part  (alloc_part),
          .issue_sel   (issue_sel[entry]),
          .apply_sel   (apply_sel[entry]),
          .link_sel    (link_sel[entry]),
          .wake_sel    (wake_sel[entry]),
          .rlink_sel   (rlink_sel[entry]),
          .done_sel    (done_sel[entry]),
          .apply_entry (apply_entry),
          .apply_kind  (apply_kind),
          .apply_reason(apply_reason),
          .apply_found (apply_found),
          .apply_recent(apply_recent),
          .srch_valid  (srch_valid),
          .srch_sector (srch_sector),
          .rel_valid   (rel_valid),
          .rel_set     (rel_set),
          .state       (state[entry*3+:3]),
          .valid       (valid[entry]),
          .issue_wait  (issue_wait[entry]),
          .replay_due  (replay_due[entry]),
          .in_chain    (in_chain[entry]),
          .head        (head[entry]),
          .has_next    (has_next[entry]),
          .next        (next[entry*ENTRY_W+:ENTRY_W]),
          .rnext       (rnext[entry*ENTRY_W+:ENTRY_W]),
          .bank        (bank[entry*BANK_W+:BANK_W]),
          .srch_hit    (srch_hit[entry]),
          .sector      (sector[entry*SECTOR_W+:SECTOR_W]),
          .part        (part[entry*PART_W+:PART_W]),
          .port        (port[entry*2+:2])
      );
    end
  endgenerate

endmodule
