// ============================================================================
// gk_nt_tags.v : NT buffer entry state, probes and replacement
// ============================================================================
`include "gk_defs.vh"

module gk_nt_tags #(
    parameter ENTRIES = `GK_NT_ENTRIES,
    parameter SLOT_W  = `GK_NT_W,
    parameter BANKS   = `GK_BANKS,
    parameter ENTRY_W = `GK_TRK_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Probes at T4, answered in the same cycle
    // ------------------------------------------------------------------------
    input  wire [BANKS*`GK_SSADDR_W-1:0] probe_ssaddr,
    output wire [             BANKS-1:0] probe_match,
    output wire [      BANKS*SLOT_W-1:0] probe_slot,
    output wire [             BANKS-1:0] probe_sector_match,
    output wire [      BANKS*SLOT_W-1:0] probe_sector_slot,

    // ------------------------------------------------------------------------
    // Entry state seen at T5
    // ------------------------------------------------------------------------
    output wire [ENTRIES-1:0] state_valid,
    output wire [ENTRIES-1:0] state_busy,
    output wire [ENTRIES-1:0] state_changed,
    output wire [ENTRIES-1:0] state_poison,

    // ------------------------------------------------------------------------
    // Lookups at T5: matches, hits taken and fill requests
    // ------------------------------------------------------------------------
    input  wire [             BANKS-1:0] t5_match,
    input  wire [      BANKS*SLOT_W-1:0] t5_slot,
    input  wire [             BANKS-1:0] take_valid,
    input  wire [             BANKS-1:0] take_write,
    input  wire [             BANKS-1:0] take_full,
    input  wire [     BANKS*ENTRY_W-1:0] take_entry,
    input  wire [             BANKS-1:0] fill_req,
    input  wire [BANKS*`GK_SSADDR_W-1:0] fill_ssaddr,
    input  wire [  BANKS*`GK_PART_W-1:0] fill_part,
    input  wire [             BANKS-1:0] fill_write,
    output wire [             BANKS-1:0] fill_grant,
    output wire [            SLOT_W-1:0] grant_slot,
    output wire                          grant_wb,
    output wire [      `GK_SSADDR_W-1:0] grant_wb_ssaddr,
    output wire                          grant_wb_poison,

    // ------------------------------------------------------------------------
    // Visits of one entry per bank at T5: maintenance, or the write-back of
    // a buffered subsector before its sector is installed
    // ------------------------------------------------------------------------
    input  wire [      BANKS*SLOT_W-1:0] maint_slot,
    input  wire [             BANKS-1:0] maint_visit,
    output wire [             BANKS-1:0] maint_valid,
    output wire [BANKS*`GK_SSADDR_W-1:0] maint_ssaddr,
    output wire [  BANKS*`GK_PART_W-1:0] maint_part,
    output wire [             BANKS-1:0] maint_dirty,
    output wire [             BANKS-1:0] maint_poison,
    output wire [             BANKS-1:0] maint_busy,
    input  wire [             BANKS-1:0] maint_take,
    input  wire [             BANKS-1:0] maint_clean,
    input  wire [             BANKS-1:0] maint_inval,

    // ------------------------------------------------------------------------
    // Completions
    // ------------------------------------------------------------------------
    input wire               done_valid,
    input wire [ENTRY_W-1:0] done_entry,
    input wire               rdo_done_valid,
    input wire [ SLOT_W-1:0] rdo_done_slot,
    input wire               written_valid,
    input wire [ SLOT_W-1:0] written_slot,

    // ------------------------------------------------------------------------
    // Far data of a fill that arrived with an error or poison
    // ------------------------------------------------------------------------
    input wire              poison_valid,
    input wire [SLOT_W-1:0] poison_slot,

    // ------------------------------------------------------------------------
    // Hint of a displaced sector, to the bank of its set
    // ------------------------------------------------------------------------
    output wire                    hint_valid,
    output wire [`GK_SECTOR_W-1:0] hint_sector,
    output wire [  `GK_PART_W-1:0] hint_part,
    input  wire [       BANKS-1:0] hint_ready,

    output wire idle
);

  localparam SSADDR_W = `GK_SSADDR_W;
  localparam PART_W = `GK_PART_W;

  wire [     ENTRIES-1:0] entry_dirty;
  wire [     ENTRIES-1:0] entry_pin;
  wire [     ENTRIES-1:0] entry_leave;
  wire                    grant_valid;
  wire [    SSADDR_W-1:0] grant_ssaddr;
  wire [      PART_W-1:0] grant_part;
  wire [       BANKS-1:0] leaving_match;
  wire [BANKS*SLOT_W-1:0] leaving_slot;
  wire [       BANKS-1:0] leaving_sector_match;
  wire [BANKS*SLOT_W-1:0] leaving_sector_slot;
  wire                    walk_visit;
  wire                    hold_valid;
  wire [      SLOT_W-1:0] hold_slot;

  // ==========================================================================
  // Entry state, replacement and grant
  // ==========================================================================
  gk_nt_entries #(
      .ENTRIES(ENTRIES),
      .SLOT_W (SLOT_W),
      .BANKS  (BANKS),
      .ENTRY_W(ENTRY_W)
  ) u_entries (
      .clk                 (clk),
      .rst_n               (rst_n),
      .entry_valid         (state_valid),
      .entry_dirty         (entry_dirty),
      .entry_poison        (state_poison),
      .entry_pin           (entry_pin),
      .entry_leave         (entry_leave),
      .entry_changed       (state_changed),
      .entry_busy          (state_busy),
      .t5_match            (t5_match),
      .t5_slot             (t5_slot),
      .take_valid          (take_valid),
      .take_write          (take_write),
      .take_full           (take_full),
      .take_entry          (take_entry),
      .fill_req            (fill_req),
      .fill_ssaddr         (fill_ssaddr),
      .fill_part           (fill_part),
      .fill_write          (fill_write),
      .fill_grant          (fill_grant),
      .grant_slot          (grant_slot),
      .grant_wb            (grant_wb),
      .grant_wb_ssaddr     (grant_wb_ssaddr),
      .grant_wb_poison     (grant_wb_poison),
      .grant_valid         (grant_valid),
      .grant_ssaddr        (grant_ssaddr),
      .grant_part          (grant_part),
      .probe_ssaddr        (probe_ssaddr),
      .leaving_match       (leaving_match),
      .leaving_slot        (leaving_slot),
      .leaving_sector_match(leaving_sector_match),
      .leaving_sector_slot (leaving_sector_slot),
      .maint_slot          (maint_slot),
      .maint_visit0        (maint_visit[0]),
      .maint_valid0        (maint_valid[0]),
      .maint_dirty         (maint_dirty),
      .maint_poison        (maint_poison),
      .maint_take          (maint_take),
      .maint_clean         (maint_clean),
      .maint_inval         (maint_inval),
      .walk_visit          (walk_visit),
      .hold_valid          (hold_valid),
      .hold_slot           (hold_slot),
      .done_valid          (done_valid),
      .done_entry          (done_entry),
      .rdo_done_valid      (rdo_done_valid),
      .rdo_done_slot       (rdo_done_slot),
      .written_valid       (written_valid),
      .written_slot        (written_slot),
      .poison_valid        (poison_valid),
      .poison_slot         (poison_slot),
      .hint_valid          (hint_valid),
      .hint_sector         (hint_sector),
      .hint_part           (hint_part),
      .hint_ready          (hint_ready),
      .idle                (idle)
  );

  // ==========================================================================
  // Compare keys and probes
  // ==========================================================================
  // The entries are compared in two groups of half the buffer, each with its
  // own keys. A subsector is held by at most one entry or leaving table
  // entry, so the slot of a match is the OR of the groups' slots. The sector
  // match takes the lowest matching entry, and a leaving table entry only
  // when no entry matches.
  localparam GROUP = ENTRIES / 2;
  localparam GROUP_W = SLOT_W - 1;

  wire [       BANKS-1:0] low_match;
  wire [BANKS*SLOT_W-1:0] low_slot;
  wire [       BANKS-1:0] low_sector_match;
  wire [BANKS*SLOT_W-1:0] low_sector_slot;
  wire [       BANKS-1:0] high_match;
  wire [BANKS*SLOT_W-1:0] high_slot;
  wire [       BANKS-1:0] high_sector_match;
  wire [BANKS*SLOT_W-1:0] high_sector_slot;

  gk_nt_match #(
      .SLOT_W (SLOT_W),
      .BANKS  (BANKS),
      .GROUP  (GROUP),
      .GROUP_W(GROUP_W),
      .BASE   (0)
  ) u_match_low (
      .clk               (clk),
      .probe_ssaddr      (probe_ssaddr),
      .entry_valid       (state_valid[0+:GROUP]),
      .group_match       (low_match),
      .group_slot        (low_slot),
      .group_sector_match(low_sector_match),
      .group_sector_slot (low_sector_slot),
      .grant_valid       (grant_valid),
      .grant_slot        (grant_slot),
      .grant_ssaddr      (grant_ssaddr)
  );

  gk_nt_match #(
      .SLOT_W (SLOT_W),
      .BANKS  (BANKS),
      .GROUP  (GROUP),
      .GROUP_W(GROUP_W),
      .BASE   (GROUP)
  ) u_match_high (
      .clk               (clk),
      .probe_ssaddr      (probe_ssaddr),
      .entry_valid       (state_valid[GROUP+:GROUP]),
      .group_match       (high_match),
      .group_slot        (high_slot),
      .group_sector_match(high_sector_match),
      .group_sector_slot (high_sector_slot),
      .grant_valid       (grant_valid),
      .grant_slot        (grant_slot),
      .grant_ssaddr      (grant_ssaddr)
  );

  assign probe_match        = low_match | high_match | leaving_match;
  assign probe_slot         = low_slot | high_slot | leaving_slot;
  assign probe_sector_match = low_sector_match | high_sector_match | leaving_sector_match;

  genvar gbank;
  generate
    for (gbank = 0; gbank < BANKS; gbank = gbank + 1) begin : g_sector
      assign probe_sector_slot[gbank*SLOT_W+:SLOT_W] =
          low_sector_match[gbank] ? low_sector_slot[gbank*SLOT_W+:SLOT_W] :
          high_sector_match[gbank] ? high_sector_slot[gbank*SLOT_W+:SLOT_W] :
          leaving_sector_slot[gbank*SLOT_W+:SLOT_W];
    end
  endgenerate

  // ==========================================================================
  // Visit views
  // ==========================================================================
  gk_nt_visit #(
      .ENTRIES(ENTRIES),
      .SLOT_W (SLOT_W),
      .BANKS  (BANKS)
  ) u_visit (
      .clk              (clk),
      .probe_ssaddr     (probe_ssaddr),
      .probe_sector_slot(probe_sector_slot),
      .entry_valid      (state_valid),
      .entry_dirty      (entry_dirty),
      .entry_poison     (state_poison),
      .entry_pin        (entry_pin),
      .entry_leave      (entry_leave),
      .entry_changed    (state_changed),
      .t5_match         (t5_match),
      .t5_slot          (t5_slot),
      .grant_valid      (grant_valid),
      .grant_slot       (grant_slot),
      .grant_ssaddr     (grant_ssaddr),
      .grant_part       (grant_part),
      .maint_slot       (maint_slot),
      .maint_visit      (maint_visit),
      .walk_visit       (walk_visit),
      .hold_valid       (hold_valid),
      .hold_slot        (hold_slot),
      .maint_valid      (maint_valid),
      .maint_ssaddr     (maint_ssaddr),
      .maint_part       (maint_part),
      .maint_dirty      (maint_dirty),
      .maint_poison     (maint_poison),
      .maint_busy       (maint_busy)
  );

endmodule
