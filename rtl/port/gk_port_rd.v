// ============================================================================
// gk_port_rd.v : read intake, split, ingress queues and reorder buffer
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd #(
    parameter NUM_PART = `GK_NUM_PART
) (
    input wire clk,
    input wire rst_n,
    input wire init_busy,

    // ------------------------------------------------------------------------
    // AXI4 AR and R
    // ------------------------------------------------------------------------
    input  wire                     s_arvalid,
    output wire                     s_arready,
    input  wire [     `GK_ID_W-1:0] s_arid,
    input  wire [   `GK_ADDR_W-1:0] s_araddr,
    input  wire [              7:0] s_arlen,
    input  wire [              2:0] s_arsize,
    input  wire [              1:0] s_arburst,
    input  wire [   `GK_PART_W-1:0] s_aruser,
    output wire                     s_rvalid,
    input  wire                     s_rready,
    output wire [     `GK_ID_W-1:0] s_rid,
    output wire [`GK_SP_DATA_W-1:0] s_rdata,
    output wire [              1:0] s_rresp,
    output wire                     s_rlast,
    output wire                     s_ruser,

    // ------------------------------------------------------------------------
    // Configuration and tracker status
    // ------------------------------------------------------------------------
    input  wire [NUM_PART*`GK_WEIGHT_W-1:0] cfg_weight,
    input  wire [             NUM_PART-1:0] port_ok,
    output wire [             NUM_PART-1:0] want,

    // ------------------------------------------------------------------------
    // Sub-request candidate
    // ------------------------------------------------------------------------
    output wire                      cand_valid,
    output wire                      cand_present,
    input  wire                      cand_take,
    output wire [  `GK_SSADDR_W-1:0] cand_ssaddr,
    output wire [    `GK_PART_W-1:0] cand_part,
    output wire [`GK_PORT_TAG_W-1:0] cand_tag,
    output wire [    `GK_BEAT_W-1:0] cand_beat_first,
    output wire [    `GK_BEAT_W-1:0] cand_beat_last,

    // ------------------------------------------------------------------------
    // Read data return
    // ------------------------------------------------------------------------
    input  wire                      rsp_valid,
    output wire                      rsp_ready,
    input  wire [`GK_PORT_TAG_W-1:0] rsp_tag,
    input  wire [    `GK_BEAT_W-1:0] rsp_beat,
    input  wire [ `GK_MP_DATA_W-1:0] rsp_data,
    input  wire                      rsp_poison,
    input  wire [               1:0] rsp_resp,

    output wire idle
);

  // ========================================================================
  // Sizes
  // ========================================================================
  localparam BURSTS = 48;
  localparam BURST_W = 6;
  localparam PIECES = 64;
  localparam PIECE_W = 6;
  localparam SLOTS = 128;
  localparam SLOT_W = 7;
  localparam RESERVE = 4;
  localparam CNT_W = 8;
  localparam BEATS_W = 9;

  // Piece fields kept in RAMs, one per reader. The RAMs sit on register-file
  // macros in synthesis, which the default flop limit would leave in flops.
  localparam HEAD_W = `GK_SSADDR_W + 2 * `GK_BEAT_W;
  localparam SEQ_W = 8 + BEATS_W + 3 + 1 + `GK_PART_W + `GK_BEAT_W + 3;
  localparam TABLE_FLOP_BITS = 1024;

  // ========================================================================
  // AR intake and split
  // ========================================================================
  wire                    ar_valid;
  wire [    `GK_ID_W-1:0] ar_id;
  wire [             7:0] ar_len;
  wire [             2:0] ar_size;
  wire [  `GK_PART_W-1:0] ar_part;
  wire [      BURSTS-1:0] b_valid;
  wire [      PIECES-1:0] p_valid;
  wire [     BURST_W-1:0] b_free_idx;
  wire [     PIECE_W-1:0] p_free_idx;
  wire                    err_start;
  wire                    split_start;
  wire                    split_fire;
  wire                    split_last;
  wire                    sp_busy;
  wire [     BURST_W-1:0] sp_burst;
  wire [     PIECE_W-1:0] sp_prev;
  wire [     BURST_W-1:0] cur_burst;
  wire [     BEATS_W-1:0] piece_beats;
  wire [             7:0] new_start;
  wire                    new_valid;
  wire [     PIECE_W-1:0] new_idx;
  wire [`GK_SSADDR_W-1:0] new_ssaddr;
  wire [  `GK_BEAT_W-1:0] new_first;
  wire [  `GK_BEAT_W-1:0] new_last;
  wire                    new_fixed;
  wire [  `GK_PART_W-1:0] new_part;
  wire [             2:0] new_need;
  wire [      HEAD_W-1:0] new_head;

  gk_port_rd_intake #(
      .NUM_PART(NUM_PART),
      .BURSTS  (BURSTS),
      .BURST_W (BURST_W),
      .PIECE_W (PIECE_W),
      .BEATS_W (BEATS_W)
  ) u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_busy     (init_busy),
      .s_arvalid     (s_arvalid),
      .s_arready     (s_arready),
      .s_arid        (s_arid),
      .s_araddr      (s_araddr),
      .s_arlen       (s_arlen),
      .s_arsize      (s_arsize),
      .s_arburst     (s_arburst),
      .s_aruser      (s_aruser),
      .burst_valid   (b_valid),
      .piece_valid   (p_valid),
      .burst_free_idx(b_free_idx),
      .piece_free_idx(p_free_idx),
      .ar_valid      (ar_valid),
      .ar_id         (ar_id),
      .ar_len        (ar_len),
      .ar_size       (ar_size),
      .ar_part       (ar_part),
      .err_start     (err_start),
      .split_start   (split_start),
      .split_fire    (split_fire),
      .split_last    (split_last),
      .split_busy    (sp_busy),
      .split_burst   (sp_burst),
      .split_prev    (sp_prev),
      .piece_burst   (cur_burst),
      .piece_ssaddr  (new_ssaddr),
      .piece_first   (new_first),
      .piece_last    (new_last),
      .piece_beats   (piece_beats),
      .piece_start   (new_start),
      .piece_fixed   (new_fixed)
  );

  assign new_valid = split_fire;
  assign new_idx   = p_free_idx;
  assign new_part  = ar_part;
  assign new_head  = {new_ssaddr, new_first, new_last};

  // ========================================================================
  // Partition queues and ingress arbitration
  // ========================================================================
  wire [         `GK_PART_W-1:0] grant_part;
  wire                           send_fire;
  wire                           send_new;
  wire [            PIECE_W-1:0] send_idx;
  wire [            PIECE_W-1:0] head_idx;
  wire                           new_enqueue;
  wire                           new_sendable;
  wire [            BURST_W-1:0] send_burst;
  wire [                    2:0] sent_need;
  wire                           link_valid;
  wire [            PIECE_W-1:0] link_idx;
  wire [            PIECE_W-1:0] head_next;
  wire [            BURST_W-1:0] head_next_burst;
  wire [                    2:0] head_next_need;
  wire                           fetch;
  wire [             HEAD_W-1:0] fetch_head;
  wire [             HEAD_W-1:0] send_head;
  wire [             BURSTS-1:0] b_send_clear;
  wire [                    2:0] stage_count;
  wire [NUM_PART*(SLOT_W+1)-1:0] room;

  gk_port_rd_queues #(
      .NUM_PART(NUM_PART),
      .BURSTS  (BURSTS),
      .BURST_W (BURST_W),
      .PIECE_W (PIECE_W),
      .SLOT_W  (SLOT_W),
      .HEAD_W  (HEAD_W)
  ) u_queues (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_weight     (cfg_weight),
      .port_ok        (port_ok),
      .want           (want),
      .new_valid      (new_valid),
      .new_part       (new_part),
      .new_idx        (new_idx),
      .new_burst      (cur_burst),
      .new_need       (new_need),
      .new_head       (new_head),
      .new_sendable   (new_sendable),
      .send_next      (head_next),
      .send_next_burst(head_next_burst),
      .send_next_need (head_next_need),
      .link_valid     (link_valid),
      .link_idx       (link_idx),
      .fetch          (fetch),
      .fetch_head     (fetch_head),
      .send_clear     (b_send_clear),
      .stage_count    (stage_count),
      .room           (room),
      .cand_take      (cand_take),
      .cand_valid     (cand_valid),
      .cand_present   (cand_present),
      .grant_part     (grant_part),
      .send_fire      (send_fire),
      .send_new       (send_new),
      .send_idx       (send_idx),
      .head_idx       (head_idx),
      .send_burst     (send_burst),
      .send_need      (sent_need),
      .send_head      (send_head),
      .new_enqueue    (new_enqueue)
  );

  // A piece split in this cycle is offered before its table entry is written
  assign cand_tag = {{(`GK_PORT_TAG_W - PIECE_W) {1'b0}}, send_idx};
  assign cand_part = grant_part;
  assign {cand_ssaddr, cand_beat_first, cand_beat_last} = send_head;

  // ========================================================================
  // Piece table
  // ========================================================================
  wire                  app_valid;
  wire [`GK_PART_W-1:0] app_part;
  wire [           2:0] app_need;
  wire [   PIECE_W-1:0] app_idx;
  wire [  4*SLOT_W-1:0] stage_slots;
  wire [    SLOT_W-1:0] rsp_slot;
  wire                  o_piece_end;
  wire                  o_burst_end;
  wire [   BURST_W-1:0] o_burst;
  wire [   PIECE_W-1:0] o_piece;
  wire [   PIECE_W-1:0] o_next;
  wire                  o_next_ready;
  wire                  ev_rsp_ready;
  wire [   BURST_W-1:0] ev_rsp_burst;
  wire                  ev_link_ready;
  wire [   BURST_W-1:0] ev_link_burst;

  gk_port_rd_pieces #(
      .BURST_W        (BURST_W),
      .PIECES         (PIECES),
      .PIECE_W        (PIECE_W),
      .SLOT_W         (SLOT_W),
      .HEAD_W         (HEAD_W),
      .TABLE_FLOP_BITS(TABLE_FLOP_BITS)
  ) u_pieces (
      .clk            (clk),
      .rst_n          (rst_n),
      .new_valid      (new_valid),
      .new_idx        (new_idx),
      .new_burst      (cur_burst),
      .new_first      (new_first),
      .new_last       (new_last),
      .new_head       (new_head),
      .new_final      (split_last),
      .new_need       (new_need),
      .split_busy     (sp_busy),
      .split_prev     (sp_prev),
      .split_burst    (sp_burst),
      .piece_valid    (p_valid),
      .link_valid     (link_valid),
      .link_idx       (link_idx),
      .head_idx       (head_idx),
      .fetch          (fetch),
      .head_next      (head_next),
      .head_next_burst(head_next_burst),
      .head_next_need (head_next_need),
      .fetch_head     (fetch_head),
      .apply          (app_valid),
      .apply_idx      (app_idx),
      .apply_slots    (stage_slots),
      .rsp_valid      (rsp_valid),
      .rsp_piece      (rsp_tag[PIECE_W-1:0]),
      .rsp_beat       (rsp_beat),
      .rsp_slot       (rsp_slot),
      .piece_end      (o_piece_end),
      .burst_end      (o_burst_end),
      .out_piece      (o_piece),
      .out_next       (o_next),
      .out_next_ready (o_next_ready),
      .ev_rsp_ready   (ev_rsp_ready),
      .ev_rsp_burst   (ev_rsp_burst),
      .ev_link_ready  (ev_link_ready),
      .ev_link_burst  (ev_link_burst)
  );

  assign rsp_ready = 1'b1;

  // ========================================================================
  // Burst table and output sequencer
  // ========================================================================
  wire                  ord_start;
  wire [    BURSTS-1:0] ord_same_id;
  wire                  ord_split;
  wire [   BURST_W-1:0] ord_split_idx;
  wire                  ord_enqueue;
  wire                  ord_dequeue;
  wire [   BURST_W-1:0] ord_dequeue_idx;
  wire                  tail_unsent;
  wire [    BURSTS-1:0] b_out_clear;
  wire                  stage_fill;
  wire [    SLOT_W-1:0] free_slot_idx;
  wire [`GK_PART_W-1:0] free_part;
  wire [           2:0] free_need;
  wire [  4*SLOT_W-1:0] out_slots;
  wire                  skid_room;
  wire                  o_issue;
  wire [    SLOT_W-1:0] o_slot;
  wire                  o_half;
  wire                  o_err;
  wire                  o_last;
  wire                  o_poison;
  wire [           1:0] o_resp;
  wire [  `GK_ID_W-1:0] o_id;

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
      .rst_n          (rst_n),
      .ar_valid       (ar_valid),
      .ar_id          (ar_id),
      .ar_len         (ar_len),
      .ar_size        (ar_size),
      .err_start      (err_start),
      .split_start    (split_start),
      .burst_free_idx (b_free_idx),
      .split_fire     (split_fire),
      .split_last     (split_last),
      .split_busy     (sp_busy),
      .split_burst    (sp_burst),
      .split_prev     (sp_prev),
      .new_idx        (new_idx),
      .new_burst      (cur_burst),
      .new_start      (new_start),
      .new_beats      (piece_beats),
      .new_fixed      (new_fixed),
      .new_part       (new_part),
      .new_first      (new_first),
      .new_need       (new_need),
      .burst_valid    (b_valid),
      .idle           (idle),
      .ord_start      (ord_start),
      .ord_same_id    (ord_same_id),
      .ord_split      (ord_split),
      .ord_split_idx  (ord_split_idx),
      .ord_enqueue    (ord_enqueue),
      .ord_dequeue    (ord_dequeue),
      .ord_dequeue_idx(ord_dequeue_idx),
      .tail_unsent    (tail_unsent),
      .send_clear     (b_send_clear),
      .out_clear      (b_out_clear),
      .new_sendable   (new_sendable),
      .new_enqueue    (new_enqueue),
      .send_fire      (send_fire),
      .send_new       (send_new),
      .send_idx       (send_idx),
      .send_burst     (send_burst),
      .send_part      (grant_part),
      .send_need      (sent_need),
      .apply          (app_valid),
      .apply_part     (app_part),
      .apply_need     (app_need),
      .apply_idx      (app_idx),
      .stage_slots    (stage_slots),
      .stage_fill     (stage_fill),
      .stage_fill_slot(free_slot_idx),
      .release_part   (free_part),
      .release_need   (free_need),
      .release_slots  (out_slots),
      .piece_end      (o_piece_end),
      .burst_end      (o_burst_end),
      .out_burst      (o_burst),
      .out_piece      (o_piece),
      .out_next       (o_next),
      .out_next_ready (o_next_ready),
      .ev_rsp_ready   (ev_rsp_ready),
      .ev_rsp_burst   (ev_rsp_burst),
      .ev_link_ready  (ev_link_ready),
      .ev_link_burst  (ev_link_burst),
      .rsp_valid      (rsp_valid),
      .rsp_slot       (rsp_slot),
      .rsp_poison     (rsp_poison),
      .rsp_resp       (rsp_resp),
      .issue_room     (skid_room),
      .issue          (o_issue),
      .issue_slot     (o_slot),
      .issue_half     (o_half),
      .issue_err      (o_err),
      .issue_last     (o_last),
      .issue_poison   (o_poison),
      .issue_resp     (o_resp),
      .issue_id       (o_id)
  );

  // ========================================================================
  // Same-ID order
  // ========================================================================
  gk_port_rd_order #(
      .BURSTS (BURSTS),
      .BURST_W(BURST_W),
      .CNT_W  (CNT_W)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (ord_start),
      .start_err    (err_start),
      .start_idx    (b_free_idx),
      .start_same_id(ord_same_id),
      .split_done   (ord_split),
      .split_idx    (ord_split_idx),
      .enqueue      (ord_enqueue),
      .enqueue_idx  (ord_split_idx),
      .dequeue      (ord_dequeue),
      .dequeue_idx  (ord_dequeue_idx),
      .burst_end    (o_burst_end),
      .burst_end_idx(o_burst),
      .new_wait     (),
      .tail_unsent  (tail_unsent),
      .send_clear   (b_send_clear),
      .out_clear    (b_out_clear)
  );

  // ========================================================================
  // Reorder slots and partition space
  // ========================================================================
  gk_port_rd_slots #(
      .NUM_PART(NUM_PART),
      .SLOTS   (SLOTS),
      .SLOT_W  (SLOT_W),
      .RESERVE (RESERVE)
  ) u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .send         (app_valid),
      .send_part    (app_part),
      .send_need    (app_need),
      .release_valid(o_piece_end),
      .release_part (free_part),
      .release_need (free_need),
      .release_slots(out_slots),
      .stage_count  (stage_count),
      .stage_slots  (stage_slots),
      .fill         (stage_fill),
      .fill_slot    (free_slot_idx),
      .room         (room)
  );

  // ========================================================================
  // Reorder storage and R beat pipeline
  // ========================================================================
  gk_port_rd_out #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .rsp_valid   (rsp_valid),
      .rsp_slot    (rsp_slot),
      .rsp_data    (rsp_data),
      .issue_room  (skid_room),
      .issue       (o_issue),
      .issue_slot  (o_slot),
      .issue_half  (o_half),
      .issue_err   (o_err),
      .issue_last  (o_last),
      .issue_poison(o_poison),
      .issue_resp  (o_resp),
      .issue_id    (o_id),
      .s_rvalid    (s_rvalid),
      .s_rready    (s_rready),
      .s_rid       (s_rid),
      .s_rdata     (s_rdata),
      .s_rresp     (s_rresp),
      .s_rlast     (s_rlast),
      .s_ruser     (s_ruser)
  );

endmodule
