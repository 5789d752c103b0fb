// ============================================================================
// gk_tracker_entry_view.v : tracker entry as the tracker reads it
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_entry_view #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter ENTRY_W = `GK_TRK_W,
    parameter SET_W   = `GK_SET_W,
    parameter BANKS   = `GK_BANKS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Entry inputs
    // ------------------------------------------------------------------------
    input wire [             NUM_SP-1:0] alloc_sel,
    input wire [NUM_SP*`GK_SECTOR_W-1:0] alloc_sector,
    input wire [  NUM_SP*`GK_PART_W-1:0] alloc_part,
    input wire                           issue_sel,
    input wire                           apply_sel,
    input wire                           link_sel,
    input wire                           wake_sel,
    input wire                           rlink_sel,
    input wire                           done_sel,
    input wire [      BANKS*ENTRY_W-1:0] apply_entry,
    input wire [    BANKS*`GK_DEC_W-1:0] apply_kind,
    input wire [    BANKS*`GK_RPL_W-1:0] apply_reason,
    input wire [              BANKS-1:0] apply_found,
    input wire [              BANKS-1:0] apply_recent,
    input wire [              BANKS-1:0] srch_valid,
    input wire [ BANKS*`GK_SECTOR_W-1:0] srch_sector,
    input wire                           rel_valid,
    input wire [              SET_W-1:0] rel_set,

    // ------------------------------------------------------------------------
    // Entry outputs, zero in the cycle of the forced reset
    // ------------------------------------------------------------------------
    output wire [             2:0] state,
    output wire                    valid,
    output wire                    issue_wait,
    output wire                    replay_due,
    output wire                    in_chain,
    output wire                    head,
    output wire                    has_next_valid,
    output wire [     ENTRY_W-1:0] next,
    output wire [     ENTRY_W-1:0] rnext,
    output wire [  `GK_BANK_W-1:0] bank,
    output wire                    srch_hit,
    output wire [`GK_SECTOR_W-1:0] sector,
    output wire [  `GK_PART_W-1:0] part,
    output wire [             1:0] port
);

  // ==========================================================================
  // Forced reset in the first cycle
  // ==========================================================================
  // The proof starts from any state, and this register is the only one
  // given an initial value, so every run begins with one reset cycle.
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  wire                    entry_rst_n = rst_n && started;

  // ==========================================================================
  // Entry
  // ==========================================================================
  wire [             2:0] entry_state;
  wire                    entry_valid;
  wire                    entry_issue_wait;
  wire                    entry_replay_due;
  wire                    entry_in_chain;
  wire                    entry_head;
  wire                    entry_has_next;
  wire [     ENTRY_W-1:0] entry_next;
  wire [     ENTRY_W-1:0] entry_rnext;
  wire [  `GK_BANK_W-1:0] entry_bank;
  wire                    entry_srch_hit;
  wire [`GK_SECTOR_W-1:0] entry_sector;
  wire [  `GK_PART_W-1:0] entry_part;
  wire [             1:0] entry_port;

  gk_tracker_entry #(
      .NUM_SP (NUM_SP),
      .ENTRY_W(ENTRY_W),
      .SET_W  (SET_W),
      .BANKS  (BANKS)
  ) u_entry (
      .clk         (clk),
      .rst_n       (entry_rst_n),
      .alloc_sel   (alloc_sel),
      .alloc_sector(alloc_sector),
      .alloc_part  (alloc_part),
      .issue_sel   (issue_sel),
      .apply_sel   (apply_sel),
      .link_sel    (link_sel),
      .wake_sel    (wake_sel),
      .rlink_sel   (rlink_sel),
      .done_sel    (done_sel),
      .apply_entry (apply_entry),
      .apply_kind  (apply_kind),
      .apply_reason(apply_reason),
      .apply_found (apply_found),
      .apply_recent(apply_recent),
      .srch_valid  (srch_valid),
      .srch_sector (srch_sector),
      .rel_valid   (rel_valid),
      .rel_set     (rel_set),
      .state       (entry_state),
      .valid       (entry_valid),
      .issue_wait  (entry_issue_wait),
      .replay_due  (entry_replay_due),
      .in_chain    (entry_in_chain),
      .head        (entry_head),
      .has_next    (entry_has_next),
      .next        (entry_next),
      .rnext       (entry_rnext),
      .bank        (entry_bank),
      .srch_hit    (entry_srch_hit),
      .sector      (entry_sector),
      .part        (entry_part),
      .port        (entry_port)
  );

  // ==========================================================================
  // Observed outputs
  // ==========================================================================
  // The successor flag is observed only while the entry is valid, because
  // the tracker reads it only through a search hit or the registered
  // decision of the entry, and both need a valid entry.
  assign state          = started ? entry_state : 3'd0;
  assign valid          = started && entry_valid;
  assign issue_wait     = started && entry_issue_wait;
  assign replay_due     = started && entry_replay_due;
  assign in_chain       = started && entry_in_chain;
  assign head           = started && entry_head;
  assign has_next_valid = started && entry_valid && entry_has_next;
  assign next           = started ? entry_next : {ENTRY_W{1'b0}};
  assign rnext          = started ? entry_rnext : {ENTRY_W{1'b0}};
  assign bank           = started ? entry_bank : {`GK_BANK_W{1'b0}};
  assign srch_hit       = started && entry_srch_hit;
  assign sector         = started ? entry_sector : {`GK_SECTOR_W{1'b0}};
  assign part           = started ? entry_part : {`GK_PART_W{1'b0}};
  assign port           = started ? entry_port : 2'd0;

endmodule
