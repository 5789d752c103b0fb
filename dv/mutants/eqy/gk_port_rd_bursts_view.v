// ============================================================================
// gk_port_rd_bursts_view.v : read burst table as the beat pipeline reads it
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_bursts_view #(
    parameter BURSTS          = 48,
    parameter BURST_W         = 6,
    parameter PIECES          = 64,
    parameter PIECE_W         = 6,
    parameter SLOTS           = 128,
    parameter SLOT_W          = 7,
    parameter BEATS_W         = 9,
    parameter SEQ_W           = 8 + BEATS_W + 3 + 1 + `GK_PART_W + `GK_BEAT_W + 3,
    parameter TABLE_FLOP_BITS = 1024
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Head AR and split
    // ------------------------------------------------------------------------
    input  wire                  ar_valid,
    input  wire [  `GK_ID_W-1:0] ar_id,
    input  wire [           7:0] ar_len,
    input  wire [           2:0] ar_size,
    input  wire                  err_start,
    input  wire                  split_start,
    input  wire [   BURST_W-1:0] burst_free_idx,
    input  wire                  split_fire,
    input  wire                  split_last,
    input  wire                  split_busy,
    input  wire [   BURST_W-1:0] split_burst,
    input  wire [   PIECE_W-1:0] split_prev,
    input  wire [   PIECE_W-1:0] new_idx,
    input  wire [   BURST_W-1:0] new_burst,
    input  wire [           7:0] new_start,
    input  wire [   BEATS_W-1:0] new_beats,
    input  wire                  new_fixed,
    input  wire [`GK_PART_W-1:0] new_part,
    input  wire [`GK_BEAT_W-1:0] new_first,
    input  wire [           2:0] new_need,
    output wire [    BURSTS-1:0] burst_valid,
    output wire                  idle,

    // ------------------------------------------------------------------------
    // Same-ID order unit
    // ------------------------------------------------------------------------
    output wire               ord_start,
    output wire [ BURSTS-1:0] ord_same_id,
    output wire               ord_split,
    output wire [BURST_W-1:0] ord_split_idx,
    output wire               ord_enqueue,
    output wire               ord_dequeue,
    output wire [BURST_W-1:0] ord_dequeue_idx,
    input  wire               tail_unsent,
    input  wire [ BURSTS-1:0] send_clear,
    input  wire [ BURSTS-1:0] out_clear,

    // ------------------------------------------------------------------------
    // Partition queues and reorder slots
    // ------------------------------------------------------------------------
    output wire                  new_sendable,
    input  wire                  new_enqueue,
    input  wire                  send_fire,
    input  wire                  send_new,
    input  wire [   PIECE_W-1:0] send_idx,
    input  wire [   BURST_W-1:0] send_burst,
    input  wire [`GK_PART_W-1:0] send_part,
    input  wire [           2:0] send_need,
    output wire                  apply,
    output wire [`GK_PART_W-1:0] apply_part,
    output wire [           2:0] apply_need,
    output wire [   PIECE_W-1:0] apply_idx,
    input  wire [  4*SLOT_W-1:0] stage_slots,
    input  wire                  stage_fill,
    input  wire [    SLOT_W-1:0] stage_fill_slot,
    output wire [`GK_PART_W-1:0] release_part,
    output wire [           2:0] release_need,
    output wire [  4*SLOT_W-1:0] release_slots,

    // ------------------------------------------------------------------------
    // Piece table
    // ------------------------------------------------------------------------
    output wire               piece_end,
    output wire               burst_end,
    output wire [BURST_W-1:0] out_burst,
    output wire [PIECE_W-1:0] out_piece,
    output wire [PIECE_W-1:0] out_next,
    input  wire               out_next_ready,
    input  wire               ev_rsp_ready,
    input  wire [BURST_W-1:0] ev_rsp_burst,
    input  wire               ev_link_ready,
    input  wire [BURST_W-1:0] ev_link_burst,

    // ------------------------------------------------------------------------
    // Returned beats
    // ------------------------------------------------------------------------
    input wire              rsp_valid,
    input wire [SLOT_W-1:0] rsp_slot,
    input wire              rsp_poison,
    input wire [       1:0] rsp_resp,

    // ------------------------------------------------------------------------
    // Beat issue, zero in the cycle of the forced reset
    // ------------------------------------------------------------------------
    input  wire                issue_room,
    output wire                issue,
    output wire [  SLOT_W-1:0] issue_slot,
    output wire                issue_half,
    output wire                issue_err,
    output wire                issue_last,
    output wire                issue_poison,
    output wire [         1:0] issue_resp,
    output wire [`GK_ID_W-1:0] issue_id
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

  wire                  bursts_rst_n = rst_n && started;

  // ==========================================================================
  // Burst table
  // ==========================================================================
  wire [    BURSTS-1:0] bursts_burst_valid;
  wire                  bursts_idle;
  wire                  bursts_ord_start;
  wire [    BURSTS-1:0] bursts_ord_same_id;
  wire                  bursts_ord_split;
  wire [   BURST_W-1:0] bursts_ord_split_idx;
  wire                  bursts_ord_enqueue;
  wire                  bursts_ord_dequeue;
  wire [   BURST_W-1:0] bursts_ord_dequeue_idx;
  wire                  bursts_new_sendable;
  wire                  bursts_apply;
  wire [`GK_PART_W-1:0] bursts_apply_part;
  wire [           2:0] bursts_apply_need;
  wire [   PIECE_W-1:0] bursts_apply_idx;
  wire [`GK_PART_W-1:0] bursts_release_part;
  wire [           2:0] bursts_release_need;
  wire [  4*SLOT_W-1:0] bursts_release_slots;
  wire                  bursts_piece_end;
  wire                  bursts_burst_end;
  wire [   BURST_W-1:0] bursts_out_burst;
  wire [   PIECE_W-1:0] bursts_out_piece;
  wire [   PIECE_W-1:0] bursts_out_next;
  wire                  bursts_issue;
  wire [    SLOT_W-1:0] bursts_issue_slot;
  wire                  bursts_issue_half;
  wire                  bursts_issue_err;
  wire                  bursts_issue_last;
  wire                  bursts_issue_poison;
  wire [           1:0] bursts_issue_resp;
  wire [  `GK_ID_W-1:0] bursts_issue_id;

  gk_port_rd_bursts #(
      .BURSTS         (BURSTS),
      .BURST_W        (BURST_W),
      .PIECES         (PIECES),
      .PIECE_W        (PIECE_W),
      .SLOTS          (SLOTS),
      .SLOT_W         (SLOT_W),
      .BEATS_W        (BEATS_W),
      .SEQ_W          (SEQ_W),
      .TABLE_FLOP_BITS(TABLE_FLOP_BITS)
  ) u_bursts (
      .clk            (clk),
      .rst_n          (bursts_rst_n),
      .ar_valid       (ar_valid),
      .ar_id          (ar_id),
      .ar_len         (ar_len),
      .ar_size        (ar_size),
      .err_start      (err_start),
      .split_start    (split_start),
      .burst_free_idx (burst_free_idx),
      .split_fire     (split_fire),
      .split_last     (split_last),
      .split_busy     (split_busy),
      .split_burst    (split_burst),
      .split_prev     (split_prev),
      .new_idx        (new_idx),
      .new_burst      (new_burst),
      .new_start      (new_start),
      .new_beats      (new_beats),
      .new_fixed      (new_fixed),
      .new_part       (new_part),
      .new_first      (new_first),
      .new_need       (new_need),
      .burst_valid    (bursts_burst_valid),
      .idle           (bursts_idle),
      .ord_start      (bursts_ord_start),
      .ord_same_id    (bursts_ord_same_id),
      .ord_split      (bursts_ord_split),
      .ord_split_idx  (bursts_ord_split_idx),
      .ord_enqueue    (bursts_ord_enqueue),
      .ord_dequeue    (bursts_ord_dequeue),
      .ord_dequeue_idx(bursts_ord_dequeue_idx),
      .tail_unsent    (tail_unsent),
      .send_clear     (send_clear),
      .out_clear      (out_clear),
      .new_sendable   (bursts_new_sendable),
      .new_enqueue    (new_enqueue),
      .send_fire      (send_fire),
      .send_new       (send_new),
      .send_idx       (send_idx),
      .send_burst     (send_burst),
      .send_part      (send_part),
      .send_need      (send_need),
      .apply          (bursts_apply),
      .apply_part     (bursts_apply_part),
      .apply_need     (bursts_apply_need),
      .apply_idx      (bursts_apply_idx),
      .stage_slots    (stage_slots),
      .stage_fill     (stage_fill),
      .stage_fill_slot(stage_fill_slot),
      .release_part   (bursts_release_part),
      .release_need   (bursts_release_need),
      .release_slots  (bursts_release_slots),
      .piece_end      (bursts_piece_end),
      .burst_end      (bursts_burst_end),
      .out_burst      (bursts_out_burst),
      .out_piece      (bursts_out_piece),
      .out_next       (bursts_out_next),
      .out_next_ready (out_next_ready),
      .ev_rsp_ready   (ev_rsp_ready),
      .ev_rsp_burst   (ev_rsp_burst),
      .ev_link_ready  (ev_link_ready),
      .ev_link_burst  (ev_link_burst),
      .rsp_valid      (rsp_valid),
      .rsp_slot       (rsp_slot),
      .rsp_poison     (rsp_poison),
      .rsp_resp       (rsp_resp),
      .issue_room     (issue_room),
      .issue          (bursts_issue),
      .issue_slot     (bursts_issue_slot),
      .issue_half     (bursts_issue_half),
      .issue_err      (bursts_issue_err),
      .issue_last     (bursts_issue_last),
      .issue_poison   (bursts_issue_poison),
      .issue_resp     (bursts_issue_resp),
      .issue_id       (bursts_issue_id)
  );

  // ==========================================================================
  // Observed outputs
  // ==========================================================================
  assign burst_valid     = started ? bursts_burst_valid : {BURSTS{1'b0}};
  assign idle            = started && bursts_idle;
  assign ord_start       = started && bursts_ord_start;
  assign ord_same_id     = started ? bursts_ord_same_id : {BURSTS{1'b0}};
  assign ord_split       = started && bursts_ord_split;
  assign ord_split_idx   = started ? bursts_ord_split_idx : {BURST_W{1'b0}};
  assign ord_enqueue     = started && bursts_ord_enqueue;
  assign ord_dequeue     = started && bursts_ord_dequeue;
  assign ord_dequeue_idx = started ? bursts_ord_dequeue_idx : {BURST_W{1'b0}};
  assign new_sendable    = started && bursts_new_sendable;
  assign apply           = started && bursts_apply;
  assign apply_part      = started ? bursts_apply_part : {`GK_PART_W{1'b0}};
  assign apply_need      = started ? bursts_apply_need : 3'd0;
  assign apply_idx       = started ? bursts_apply_idx : {PIECE_W{1'b0}};
  assign release_part    = started ? bursts_release_part : {`GK_PART_W{1'b0}};
  assign release_need    = started ? bursts_release_need : 3'd0;
  assign release_slots   = started ? bursts_release_slots : {4 * SLOT_W{1'b0}};
  assign piece_end       = started && bursts_piece_end;
  assign burst_end       = started && bursts_burst_end;
  assign out_burst       = started ? bursts_out_burst : {BURST_W{1'b0}};
  assign out_piece       = started ? bursts_out_piece : {PIECE_W{1'b0}};
  assign out_next        = started ? bursts_out_next : {PIECE_W{1'b0}};
  assign issue           = started && bursts_issue;
  assign issue_err       = started && bursts_issue_err;
  assign issue_last      = started && bursts_issue_last;
  assign issue_id        = started ? bursts_issue_id : {`GK_ID_W{1'b0}};

  // The slot, half, poison and response of a beat are observed only with
  // issue, because the R pipeline loads them and reads the slot RAM only then.
  // The mask is taken from the unit's own issue and kept apart from the issue
  // output, because eqy treats a matched net as a free input of the
  // partitions that read it.
  assign issue_slot      = {SLOT_W{bursts_issue}} & {SLOT_W{started}} & bursts_issue_slot;
  assign issue_half      = bursts_issue && (started && bursts_issue_half);
  assign issue_poison    = bursts_issue && (started && bursts_issue_poison);
  assign issue_resp      = {2{bursts_issue}} & {2{started}} & bursts_issue_resp;

endmodule
