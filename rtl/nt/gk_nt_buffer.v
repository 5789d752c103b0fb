// ============================================================================
// gk_nt_buffer.v : NT buffer of single subsectors
// ============================================================================
`include "gk_defs.vh"

module gk_nt_buffer #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter BANKS   = `GK_BANKS,
    parameter ENTRY_W = `GK_TRK_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Tag banks
    // ------------------------------------------------------------------------
    input  wire [BANKS*`GK_SSADDR_W-1:0] probe_ssaddr,
    output wire [             BANKS-1:0] probe_match,
    output wire [    BANKS*`GK_NT_W-1:0] probe_slot,
    output wire [             BANKS-1:0] probe_sector_match,
    output wire [    BANKS*`GK_NT_W-1:0] probe_sector_slot,
    output wire [    `GK_NT_ENTRIES-1:0] state_valid,
    output wire [    `GK_NT_ENTRIES-1:0] state_busy,
    output wire [    `GK_NT_ENTRIES-1:0] state_changed,
    input  wire [             BANKS-1:0] t5_match,
    input  wire [    BANKS*`GK_NT_W-1:0] t5_slot,
    input  wire [     BANKS*ENTRY_W-1:0] t5_entry,
    input  wire [             BANKS-1:0] take_valid,
    input  wire [             BANKS-1:0] take_write,
    input  wire [             BANKS-1:0] take_full,
    input  wire [             BANKS-1:0] fill_req,
    input  wire [BANKS*`GK_SSADDR_W-1:0] fill_ssaddr,
    input  wire [  BANKS*`GK_PART_W-1:0] fill_part,
    input  wire [             BANKS-1:0] fill_write,
    output wire [             BANKS-1:0] fill_grant,
    output wire [          `GK_NT_W-1:0] grant_slot,
    output wire                          grant_wb,
    output wire [      `GK_SSADDR_W-1:0] grant_wb_ssaddr,
    output wire                          grant_wb_poison,
    output wire                          hint_valid,
    output wire [      `GK_SECTOR_W-1:0] hint_sector,
    output wire [        `GK_PART_W-1:0] hint_part,
    input  wire [             BANKS-1:0] hint_ready,

    // ------------------------------------------------------------------------
    // Entry visits, one per bank
    // ------------------------------------------------------------------------
    input  wire [    BANKS*`GK_NT_W-1:0] maint_slot,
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
    // Fill engine and routing
    // ------------------------------------------------------------------------
    input  wire                      wc_valid,
    output wire                      wc_ready,
    input  wire [`GK_FILL_BUF_W-1:0] wc_buf,
    input  wire [      `GK_NT_W-1:0] wc_slot,
    input  wire [    `GK_BEAT_W-1:0] wc_first,
    input  wire [    `GK_BEAT_W-1:0] wc_last,
    input  wire                      wd_valid,
    output wire                      wd_ready,
    input  wire [ `GK_MP_DATA_W-1:0] wd_data,
    input  wire [ `GK_MP_STRB_W-1:0] wd_strb,
    output wire                      wb_valid,
    output wire [`GK_FILL_BUF_W-1:0] wb_buf,
    input  wire                      rc_valid,
    output wire                      rc_ready,
    input  wire [`GK_FILL_BUF_W-1:0] rc_buf,
    input  wire [      `GK_NT_W-1:0] rc_slot,
    output wire                      ro_valid,
    input  wire                      ro_ready,
    output wire [`GK_FILL_BUF_W-1:0] ro_buf,
    output wire [    `GK_BEAT_W-1:0] ro_beat,
    output wire [ `GK_MP_DATA_W-1:0] ro_data,
    input  wire                      hc_valid,
    output wire                      hc_ready,
    input  wire [      `GK_NT_W-1:0] hc_slot,
    input  wire [               1:0] hc_port,
    input  wire [`GK_PORT_TAG_W-1:0] hc_tag,
    input  wire [    `GK_BEAT_W-1:0] hc_first,
    input  wire [    `GK_BEAT_W-1:0] hc_last,
    input  wire [       ENTRY_W-1:0] hc_entry,

    // ------------------------------------------------------------------------
    // Read hit data to the slave ports
    // ------------------------------------------------------------------------
    output wire [               NUM_SP-1:0] hr_valid,
    input  wire [               NUM_SP-1:0] hr_ready,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] hr_tag,
    output wire [    NUM_SP*`GK_BEAT_W-1:0] hr_beat,
    output wire [ NUM_SP*`GK_MP_DATA_W-1:0] hr_data,
    output wire [               NUM_SP-1:0] hr_poison,
    output wire [             NUM_SP*2-1:0] hr_resp,

    // ------------------------------------------------------------------------
    // Completions, merged with the fill engine's for the tracker
    // ------------------------------------------------------------------------
    input  wire                fe_done_valid,
    input  wire                poison_valid,
    input  wire [`GK_NT_W-1:0] poison_slot,
    input  wire [ ENTRY_W-1:0] fe_done_entry,
    output wire                done_valid,
    output wire [ ENTRY_W-1:0] done_entry,

    output wire idle
);

  wire [`GK_NT_ENTRIES-1:0] entry_poison;
  wire                      ro_done_valid;
  wire [      `GK_NT_W-1:0] ro_done_slot;
  wire [      `GK_NT_W-1:0] written_slot;
  wire                      hd_valid;
  wire [       ENTRY_W-1:0] hd_entry;
  wire                      tags_idle;
  wire                      store_idle;

  // ==========================================================================
  // Completion merge
  // ==========================================================================
  // The fill engine reports first, and a read hit's completion waits.
  assign done_valid = fe_done_valid || hd_valid;
  assign done_entry = fe_done_valid ? fe_done_entry : hd_entry;

  // ==========================================================================
  // Entries
  // ==========================================================================
  gk_nt_tags #(
      .BANKS  (BANKS),
      .ENTRY_W(ENTRY_W)
  ) u_tags (
      .clk               (clk),
      .rst_n             (rst_n),
      .probe_ssaddr      (probe_ssaddr),
      .probe_match       (probe_match),
      .probe_slot        (probe_slot),
      .probe_sector_match(probe_sector_match),
      .probe_sector_slot (probe_sector_slot),
      .state_valid       (state_valid),
      .state_busy        (state_busy),
      .state_changed     (state_changed),
      .state_poison      (entry_poison),
      .t5_match          (t5_match),
      .t5_slot           (t5_slot),
      .take_valid        (take_valid),
      .take_write        (take_write),
      .take_full         (take_full),
      .take_entry        (t5_entry),
      .fill_req          (fill_req),
      .fill_ssaddr       (fill_ssaddr),
      .fill_part         (fill_part),
      .fill_write        (fill_write),
      .fill_grant        (fill_grant),
      .grant_slot        (grant_slot),
      .grant_wb          (grant_wb),
      .grant_wb_ssaddr   (grant_wb_ssaddr),
      .grant_wb_poison   (grant_wb_poison),
      .maint_slot        (maint_slot),
      .maint_visit       (maint_visit),
      .maint_valid       (maint_valid),
      .maint_ssaddr      (maint_ssaddr),
      .maint_part        (maint_part),
      .maint_dirty       (maint_dirty),
      .maint_poison      (maint_poison),
      .maint_busy        (maint_busy),
      .maint_take        (maint_take),
      .maint_clean       (maint_clean),
      .maint_inval       (maint_inval),
      .done_valid        (done_valid),
      .done_entry        (done_entry),
      .rdo_done_valid    (ro_done_valid),
      .rdo_done_slot     (ro_done_slot),
      .written_valid     (wb_valid),
      .written_slot      (written_slot),
      .poison_valid      (poison_valid),
      .poison_slot       (poison_slot),
      .hint_valid        (hint_valid),
      .hint_sector       (hint_sector),
      .hint_part         (hint_part),
      .hint_ready        (hint_ready),
      .idle              (tags_idle)
  );

  // ==========================================================================
  // Data store
  // ==========================================================================
  gk_nt_store #(
      .NUM_SP (NUM_SP),
      .ENTRY_W(ENTRY_W)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .wc_valid     (wc_valid),
      .wc_ready     (wc_ready),
      .wc_buf       (wc_buf),
      .wc_slot      (wc_slot),
      .wc_first     (wc_first),
      .wc_last      (wc_last),
      .wd_valid     (wd_valid),
      .wd_ready     (wd_ready),
      .wd_data      (wd_data),
      .wd_strb      (wd_strb),
      .wb_valid     (wb_valid),
      .wb_buf       (wb_buf),
      .wb_slot      (written_slot),
      .rc_valid     (rc_valid),
      .rc_ready     (rc_ready),
      .rc_buf       (rc_buf),
      .rc_slot      (rc_slot),
      .ro_valid     (ro_valid),
      .ro_ready     (ro_ready),
      .ro_buf       (ro_buf),
      .ro_beat      (ro_beat),
      .ro_data      (ro_data),
      .ro_done_valid(ro_done_valid),
      .ro_done_slot (ro_done_slot),
      .hc_valid     (hc_valid),
      .hc_ready     (hc_ready),
      .hc_slot      (hc_slot),
      .hc_port      (hc_port),
      .hc_tag       (hc_tag),
      .hc_first     (hc_first),
      .hc_last      (hc_last),
      .hc_entry     (hc_entry),
      .entry_poison (entry_poison),
      .hr_valid     (hr_valid),
      .hr_ready     (hr_ready),
      .hr_tag       (hr_tag),
      .hr_beat      (hr_beat),
      .hr_data      (hr_data),
      .hr_poison    (hr_poison),
      .hr_resp      (hr_resp),
      .hd_valid     (hd_valid),
      .hd_entry     (hd_entry),
      .hd_taken     (!fe_done_valid),
      .idle         (store_idle)
  );

  assign idle = tags_idle && store_idle;

endmodule
