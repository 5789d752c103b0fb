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
  wire                  ar_valid;
  wire [  `GK_ID_W-1:0] ar_id;
  wire [           7:0] ar_len;
  wire [           2:0] ar_size;
  wire [`GK_PART_W-1:0] ar_part;

  // ========================================================================
  // Tables
  // ========================================================================
  // Bursts in flight
  reg  [    BURSTS-1:0] b_valid_reg;
  reg  [    BURSTS-1:0] b_err_reg;
  reg  [  `GK_ID_W-1:0] b_id_reg       [0:BURSTS-1];
  reg  [   BEATS_W-1:0] b_beats_reg    [0:BURSTS-1];
  reg  [   PIECE_W-1:0] b_cur_reg      [0:BURSTS-1];
  reg  [    BURSTS-1:0] b_ready_reg;
  wire [    BURSTS-1:0] b_send_clear;
  wire [    BURSTS-1:0] b_out_clear;

  // Pieces: one subsector's share of a burst
  reg  [    PIECES-1:0] p_valid_reg;
  reg  [    PIECES-1:0] p_sent_reg;
  reg  [   BURST_W-1:0] p_burst_reg    [0:PIECES-1];
  reg  [`GK_BEAT_W-1:0] p_first_reg    [0:PIECES-1];
  reg  [`GK_BEAT_W-1:0] p_last_reg     [0:PIECES-1];
  reg  [    PIECES-1:0] p_has_next_reg;
  reg  [   PIECE_W-1:0] p_bnext_reg    [0:PIECES-1];
  reg  [   PIECE_W-1:0] p_lnext_reg    [0:PIECES-1];
  reg  [   BURST_W-1:0] p_lburst_reg   [0:PIECES-1];
  reg  [           2:0] p_lneed_reg    [0:PIECES-1];
  reg  [    PIECES-1:0] p_final_reg;
  reg  [    PIECES-1:0] p_complete_reg;
  reg  [    PIECES-1:0] p_head_reg;
  reg  [  4*SLOT_W-1:0] p_slots_reg    [0:PIECES-1];
  reg  [           2:0] p_rcvd_reg     [0:PIECES-1];

  // Reorder slots
  reg  [     SLOTS-1:0] s_rcvd_reg;
  reg  [     SLOTS-1:0] s_poison_reg;
  reg  [           1:0] s_resp_reg     [ 0:SLOTS-1];

  genvar burst;
  wire [     BURST_W-1:0] b_free_idx;
  wire [     PIECE_W-1:0] p_free_idx;

  // ========================================================================
  // Burst split
  // ========================================================================
  wire                    err_start;
  wire                    split_start;
  wire                    split_fire;
  wire                    split_last;
  wire                    sp_busy_reg;
  wire [     BURST_W-1:0] sp_burst_reg;
  wire [     PIECE_W-1:0] sp_prev_reg;
  wire [     BURST_W-1:0] cur_burst;
  wire [     BEATS_W-1:0] piece_beats;
  wire [             7:0] new_start;
  wire                    new_valid;
  wire [     PIECE_W-1:0] new_idx;
  wire [`GK_SSADDR_W-1:0] new_ssaddr;
  wire [  `GK_BEAT_W-1:0] new_first;
  wire [  `GK_BEAT_W-1:0] new_last;
  wire                    new_fixed;
  wire [      BURSTS-1:0] same_id;
  wire                    tail_unsent;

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
      .burst_valid   (b_valid_reg),
      .piece_valid   (p_valid_reg),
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
      .split_busy    (sp_busy_reg),
      .split_burst   (sp_burst_reg),
      .split_prev    (sp_prev_reg),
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

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_same
      assign same_id[burst] = b_valid_reg[burst] && (b_id_reg[burst] == ar_id);
    end
  endgenerate

  // ========================================================================
  // Partition queues and ingress arbitration
  // ========================================================================
  wire [         `GK_PART_W-1:0] grant_part;
  wire                           send_new;
  wire [            PIECE_W-1:0] send_idx;
  wire [            PIECE_W-1:0] head_idx;
  wire                           new_enqueue;
  wire [         `GK_PART_W-1:0] new_part;
  wire                           new_sendable;
  wire [                    2:0] new_need;
  wire [            BURST_W-1:0] send_burst;
  wire [                    2:0] sent_need;
  wire                           link_valid;
  wire [            PIECE_W-1:0] link_idx;
  wire                           fetch;
  wire [             HEAD_W-1:0] new_head;
  wire [             HEAD_W-1:0] fetch_head;
  wire [             HEAD_W-1:0] send_head;

  wire                           send_fire;

  wire [                    2:0] stage_count;
  wire [           4*SLOT_W-1:0] stage_slots;
  wire [NUM_PART*(SLOT_W+1)-1:0] room;

  assign new_part     = ar_part;
  // The first piece of a burst is offered at its split only while no burst
  // of the port has a piece left to send. Its own same-ID wait comes from a
  // compare with the AR port, which goes only to registers, so the piece is
  // otherwise queued and leaves once the registered wait allows.
  assign new_sendable = (sp_busy_reg ? b_send_clear[sp_burst_reg] : !tail_unsent);
  assign new_need     = {1'b0, new_last} - {1'b0, new_first} + 3'd1;
  assign new_head     = {new_ssaddr, new_first, new_last};

  // Candidate RAM, read for the next head of the queue that sends
  gk_ram_1r1w #(
      .WIDTH    (HEAD_W),
      .DEPTH    (PIECES),
      .ADDR_W   (PIECE_W),
      .FLOP_BITS(TABLE_FLOP_BITS)
  ) u_head_ram (
      .clk  (clk),
      .re   (fetch),
      .raddr(p_lnext_reg[head_idx]),
      .rdata(fetch_head),
      .we   (new_valid),
      .waddr(new_idx),
      .wdata(new_head)
  );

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
      .send_next      (p_lnext_reg[head_idx]),
      .send_next_burst(p_lburst_reg[head_idx]),
      .send_next_need (p_lneed_reg[head_idx]),
      .link_valid     (link_valid),
      .link_idx       (link_idx),
      .fetch          (fetch),
      .fetch_head     (fetch_head),
      .send_clear     (b_send_clear),
      .stage_count    (stage_count),
      .room           (room),
      .cand_take      (cand_take),
      .cand_valid     (cand_valid),
      .grant_part     (grant_part),
      .offer_new      (),
      .send_fire      (send_fire),
      .send_new       (send_new),
      .send_idx       (send_idx),
      .head_idx       (head_idx),
      .send_burst     (send_burst),
      .send_need      (sent_need),
      .send_head      (send_head),
      .new_enqueue    (new_enqueue)
  );

  // Piece sent, applied to the slot and space counts in the next cycle
  reg app_valid_reg;
  reg [`GK_PART_W-1:0] app_part_reg;
  reg [2:0] app_need_reg;
  reg [PIECE_W-1:0] app_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      app_valid_reg <= 1'b0;
    end else begin
      app_valid_reg <= send_fire;
    end
  end

  always @(posedge clk) begin
    if (send_fire) begin
      app_part_reg <= grant_part;
      app_need_reg <= sent_need;
      app_idx_reg  <= send_idx;
    end
  end

  // Output sequencer state, used by the release logic below
  reg                o_busy_reg;
  reg                o_fresh_reg;
  reg  [BURST_W-1:0] o_burst_reg;
  reg  [PIECE_W-1:0] o_piece_reg;
  reg  [        7:0] o_off_reg;
  reg  [BEATS_W-1:0] o_piece_left_reg;
  reg  [BEATS_W-1:0] o_burst_left_reg;
  wire [        7:0] o_off;
  wire [BEATS_W-1:0] o_piece_left;
  wire               o_issue;
  wire               o_piece_end;
  wire               o_burst_end;
  wire               o_start;
  wire               o_switch;
  wire [BURST_W-1:0] o_start_burst;

  // Split and send events reach the order unit a cycle late, so its burst
  // counts stay off the arbiter's path. The three move together, so a burst
  // never looks sent before its last piece is counted.
  reg                ord_split_reg;
  reg                ord_enqueue_reg;
  reg                ord_dequeue_reg;
  reg  [BURST_W-1:0] ord_split_idx_reg;
  reg  [BURST_W-1:0] ord_dequeue_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ord_split_reg   <= 1'b0;
      ord_enqueue_reg <= 1'b0;
      ord_dequeue_reg <= 1'b0;
    end else begin
      ord_split_reg   <= split_fire && split_last;
      ord_enqueue_reg <= new_enqueue;
      ord_dequeue_reg <= send_fire && !send_new;
    end
  end

  always @(posedge clk) begin
    ord_split_idx_reg   <= cur_burst;
    ord_dequeue_idx_reg <= send_burst;
  end

  gk_port_rd_order #(
      .BURSTS (BURSTS),
      .BURST_W(BURST_W),
      .CNT_W  (CNT_W)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (err_start || split_start),
      .start_err    (err_start),
      .start_idx    (b_free_idx),
      .start_same_id(same_id),
      .split_done   (ord_split_reg),
      .split_idx    (ord_split_idx_reg),
      .enqueue      (ord_enqueue_reg),
      .enqueue_idx  (ord_split_idx_reg),
      .dequeue      (ord_dequeue_reg),
      .dequeue_idx  (ord_dequeue_idx_reg),
      .burst_end    (o_burst_end),
      .burst_end_idx(o_burst_reg),
      .new_wait     (),
      .tail_unsent  (tail_unsent),
      .send_clear   (b_send_clear),
      .out_clear    (b_out_clear)
  );

  // ========================================================================
  // Table updates
  // ========================================================================
  wire [    SLOT_W-1:0] free_slot_idx;
  wire [  4*SLOT_W-1:0] out_slots;
  wire                  stage_fill;
  wire [           2:0] free_need;
  wire [`GK_PART_W-1:0] free_part;
  wire [    SLOT_W-1:0] rsp_slot;

  // Sequencer RAM, read for the piece that the output sequencer starts. The
  // word stays on the RAM output until the next start.
  wire [           7:0] seq_start;
  wire [   BEATS_W-1:0] seq_beats;
  wire [           2:0] seq_size;
  wire                  seq_fixed;
  wire [`GK_BEAT_W-1:0] seq_first;

  gk_ram_1r1w #(
      .WIDTH    (SEQ_W),
      .DEPTH    (PIECES),
      .ADDR_W   (PIECE_W),
      .FLOP_BITS(TABLE_FLOP_BITS)
  ) u_seq_ram (
      .clk  (clk),
      .re   (o_start),
      .raddr(b_cur_reg[o_start_burst]),
      .rdata({seq_start, seq_beats, seq_size, seq_fixed, free_part, seq_first, free_need}),
      .we   (new_valid),
      .waddr(new_idx),
      .wdata({new_start, piece_beats, ar_size, new_fixed, new_part, new_first, new_need})
  );

  // Sequencer copy of the reorder slots, written when the piece is applied.
  // The response side keeps its own copy in flops, because a returned beat
  // needs its slot in the cycle it arrives.
  gk_ram_1r1w #(
      .WIDTH    (4 * SLOT_W),
      .DEPTH    (PIECES),
      .ADDR_W   (PIECE_W),
      .FLOP_BITS(TABLE_FLOP_BITS)
  ) u_slot_ram (
      .clk  (clk),
      .re   (o_start),
      .raddr(b_cur_reg[o_start_burst]),
      .rdata(out_slots),
      .we   (app_valid_reg),
      .waddr(app_idx_reg),
      .wdata(stage_slots)
  );

  gk_port_rd_slots #(
      .NUM_PART(NUM_PART),
      .SLOTS   (SLOTS),
      .SLOT_W  (SLOT_W),
      .RESERVE (RESERVE)
  ) u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .send         (app_valid_reg),
      .send_part    (app_part_reg),
      .send_need    (app_need_reg),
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

  assign rsp_slot = p_slots_reg[rsp_tag[PIECE_W-1:0]][rsp_beat_index(
      rsp_tag[PIECE_W-1:0]
  )*SLOT_W+:SLOT_W];

  function automatic [1:0] rsp_beat_index;
    input [PIECE_W-1:0] piece;
    begin
      rsp_beat_index = rsp_beat - p_first_reg[piece];
    end
  endfunction

  // ------------------------------------------------------------------------
  // Piece readiness
  // ------------------------------------------------------------------------
  // A burst is ready when its current piece has all its data and is either
  // its last piece or already followed by the next one. The burst keeps that
  // in b_ready_reg, so the output arbiter reads no piece entry. A piece can
  // become ready only by a response or by its successor being split, and
  // both are checked a cycle later, once the piece state has settled, so
  // neither can be missed by a change of current piece in the same cycle.
  wire [PIECES-1:0] p_ready = p_complete_reg & (p_has_next_reg | p_final_reg);
  wire [PIECE_W-1:0] rsp_piece = rsp_tag[PIECE_W-1:0];
  wire [2:0] rsp_need = {1'b0, p_last_reg[rsp_piece]} - {1'b0, p_first_reg[rsp_piece]} + 3'd1;
  wire rsp_completes = (p_rcvd_reg[rsp_piece] + 3'd1) == rsp_need;

  reg ev_rsp_reg;
  reg [PIECE_W-1:0] ev_rsp_idx_reg;
  reg ev_link_reg;
  reg [PIECE_W-1:0] ev_link_idx_reg;
  reg [BURST_W-1:0] ev_link_burst_reg;
  wire ev_rsp_ready;
  wire [BURST_W-1:0] ev_rsp_burst;
  wire ev_link_ready;

  assign ev_rsp_ready  = ev_rsp_reg && p_ready[ev_rsp_idx_reg] && p_head_reg[ev_rsp_idx_reg];
  assign ev_rsp_burst  = p_burst_reg[ev_rsp_idx_reg];
  assign ev_link_ready = ev_link_reg && p_ready[ev_link_idx_reg] && p_head_reg[ev_link_idx_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_rsp_reg  <= 1'b0;
      ev_link_reg <= 1'b0;
    end else begin
      ev_rsp_reg  <= rsp_valid && rsp_completes;
      ev_link_reg <= new_valid && sp_busy_reg;
    end
  end

  always @(posedge clk) begin
    ev_rsp_idx_reg    <= rsp_piece;
    ev_link_idx_reg   <= sp_prev_reg;
    ev_link_burst_reg <= sp_burst_reg;
  end

  // ------------------------------------------------------------------------
  // Control state
  // ------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg    <= {BURSTS{1'b0}};
      p_valid_reg    <= {PIECES{1'b0}};
      p_sent_reg     <= {PIECES{1'b0}};
      p_has_next_reg <= {PIECES{1'b0}};
      p_complete_reg <= {PIECES{1'b0}};
      p_head_reg     <= {PIECES{1'b0}};
      b_ready_reg    <= {BURSTS{1'b0}};
      s_rcvd_reg     <= {SLOTS{1'b0}};
    end else begin
      // Burst start
      if (err_start || split_start) begin
        b_valid_reg[b_free_idx] <= 1'b1;
      end
      if (o_burst_end) begin
        b_valid_reg[o_burst_reg] <= 1'b0;
      end

      // Piece creation
      if (new_valid) begin
        p_valid_reg[new_idx]    <= 1'b1;
        p_sent_reg[new_idx]     <= 1'b0;
        p_has_next_reg[new_idx] <= 1'b0;
        p_complete_reg[new_idx] <= 1'b0;
        p_head_reg[new_idx]     <= !sp_busy_reg;
        if (sp_busy_reg) begin
          p_has_next_reg[sp_prev_reg] <= 1'b1;
        end
      end
      if (app_valid_reg) begin
        p_sent_reg[app_idx_reg] <= 1'b1;
      end
      if (rsp_valid && rsp_completes) begin
        p_complete_reg[rsp_piece] <= 1'b1;
      end
      if (o_piece_end) begin
        p_valid_reg[o_piece_reg] <= 1'b0;
        p_head_reg[o_piece_reg]  <= 1'b0;
      end
      if (o_piece_end && !o_burst_end) begin
        p_head_reg[p_bnext_reg[o_piece_reg]] <= 1'b1;
      end

      // Burst readiness
      if (err_start || split_start) begin
        b_ready_reg[b_free_idx] <= 1'b0;
      end
      if (o_piece_end && !o_burst_end) begin
        b_ready_reg[o_burst_reg] <= p_ready[p_bnext_reg[o_piece_reg]];
      end
      if (ev_rsp_ready) begin
        b_ready_reg[ev_rsp_burst] <= 1'b1;
      end
      if (ev_link_ready) begin
        b_ready_reg[ev_link_burst_reg] <= 1'b1;
      end

      // Slot staging
      if (stage_fill) begin
        s_rcvd_reg[free_slot_idx] <= 1'b0;
      end
      if (rsp_valid) begin
        s_rcvd_reg[rsp_slot] <= 1'b1;
      end

    end
  end

  // ------------------------------------------------------------------------
  // Table payloads
  // ------------------------------------------------------------------------
  always @(posedge clk) begin
    if (err_start || split_start) begin
      b_id_reg[b_free_idx]    <= ar_id;
      b_beats_reg[b_free_idx] <= {1'b0, ar_len} + 1'b1;
      b_cur_reg[b_free_idx]   <= new_idx;
      b_err_reg[b_free_idx]   <= err_start;
    end
    if (o_piece_end && !o_burst_end) begin
      b_cur_reg[o_burst_reg]   <= p_bnext_reg[o_piece_reg];
      b_beats_reg[o_burst_reg] <= o_burst_left_reg - 1'b1;
    end

    if (new_valid) begin
      p_final_reg[new_idx] <= split_last;
      p_burst_reg[new_idx] <= cur_burst;
      p_first_reg[new_idx] <= new_first;
      p_last_reg[new_idx]  <= new_last;
      p_rcvd_reg[new_idx]  <= 3'd0;
      if (sp_busy_reg) begin
        p_bnext_reg[sp_prev_reg] <= new_idx;
      end
    end
    if (rsp_valid) begin
      p_rcvd_reg[rsp_piece]  <= p_rcvd_reg[rsp_piece] + 3'd1;
      s_poison_reg[rsp_slot] <= rsp_poison;
      s_resp_reg[rsp_slot]   <= rsp_resp[1] ? `GK_RESP_SLVERR : `GK_RESP_OKAY;
    end

    if (app_valid_reg) begin
      p_slots_reg[app_idx_reg] <= stage_slots;
    end
    if (link_valid) begin
      p_lnext_reg[link_idx]  <= new_idx;
      p_lburst_reg[link_idx] <= cur_burst;
      p_lneed_reg[link_idx]  <= new_need;
    end

  end

  // A piece split in this cycle is offered before its table entry is written
  assign cand_tag = {{(`GK_PORT_TAG_W - PIECE_W) {1'b0}}, send_idx};
  assign cand_part = grant_part;
  assign {cand_ssaddr, cand_beat_first, cand_beat_last} = send_head;
  assign rsp_ready = 1'b1;

  // ========================================================================
  // Output sequencer
  // ========================================================================
  // A burst is served one piece at a time, and only a piece whose data has
  // all arrived is started, so R never waits on a piece that cannot be
  // sent. Pieces of bursts with different IDs may interleave.
  wire [ BURSTS-1:0] o_eligible;
  wire [PIECE_W-1:0] o_cur_piece;
  wire [        1:0] o_index;
  wire [ SLOT_W-1:0] o_slot;
  wire               o_ready;
  wire [        7:0] o_next_off;
  wire [        7:0] o_size_bytes;
  wire               skid_room;

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_oelig
      wire ready = b_ready_reg[burst] || (ev_rsp_ready && ev_rsp_burst == burst)
                         || (ev_link_ready && ev_link_burst_reg == burst);

      assign o_eligible[burst] = b_valid_reg[burst] && b_out_clear[burst]
                                       && !(o_busy_reg && o_burst_reg == burst)
                                       && (b_err_reg[burst] || ready);
    end
  endgenerate

  gk_rr_arb #(
      .N    (BURSTS),
      .IDX_W(BURST_W)
  ) u_out_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (o_eligible & {BURSTS{o_switch}}),
      .advance  (o_start),
      .grant    (),
      .grant_idx(o_start_burst)
  );

  // The next piece is chosen in the cycle of the current piece's last beat,
  // so beats of back-to-back pieces leave without a gap
  assign o_switch = !o_busy_reg || o_piece_end || o_burst_end;
  assign o_start = o_switch && (|o_eligible);
  assign o_cur_piece = o_piece_reg;
  assign o_off = o_fresh_reg ? seq_start : o_off_reg;
  assign o_piece_left = o_fresh_reg ? seq_beats : o_piece_left_reg;
  assign o_index = o_off[7:6] - seq_first;
  assign o_slot = out_slots[o_index*SLOT_W+:SLOT_W];
  assign o_ready = b_err_reg[o_burst_reg] || (p_sent_reg[o_cur_piece] && s_rcvd_reg[o_slot]);
  assign o_issue = o_busy_reg && o_ready && skid_room;
  assign o_size_bytes = 8'd1 << seq_size;
  assign o_next_off = seq_fixed ? o_off : (o_off & ~(o_size_bytes - 8'd1)) + o_size_bytes;
  assign o_piece_end = o_issue && !b_err_reg[o_burst_reg] && (o_piece_left == 1);
  assign o_burst_end = o_issue && (o_burst_left_reg == 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      o_fresh_reg <= 1'b0;
    end else begin
      o_fresh_reg <= o_start;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      o_busy_reg <= 1'b0;
    end else if (o_start) begin
      o_busy_reg <= 1'b1;
    end else if (o_burst_end || o_piece_end) begin
      o_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (o_start) begin
      o_burst_reg      <= o_start_burst;
      o_piece_reg      <= b_cur_reg[o_start_burst];
      o_burst_left_reg <= b_beats_reg[o_start_burst];
    end else if (o_issue) begin
      o_burst_left_reg <= o_burst_left_reg - 1'b1;
      o_off_reg        <= o_next_off;
      o_piece_left_reg <= o_piece_left - 1'b1;
    end else if (o_fresh_reg) begin
      o_off_reg        <= seq_start;
      o_piece_left_reg <= seq_beats;
    end
  end

  // ------------------------------------------------------------------------
  // Reorder storage and R beat pipeline
  // ------------------------------------------------------------------------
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
      .issue_half  (o_off[5]),
      .issue_err   (b_err_reg[o_burst_reg]),
      .issue_last  (o_burst_left_reg == 1),
      .issue_poison(!b_err_reg[o_burst_reg] && s_poison_reg[o_slot]),
      .issue_resp  (b_err_reg[o_burst_reg] ? `GK_RESP_SLVERR : s_resp_reg[o_slot]),
      .issue_id    (b_id_reg[o_burst_reg]),
      .s_rvalid    (s_rvalid),
      .s_rready    (s_rready),
      .s_rid       (s_rid),
      .s_rdata     (s_rdata),
      .s_rresp     (s_rresp),
      .s_rlast     (s_rlast),
      .s_ruser     (s_ruser)
  );

  assign idle = !ar_valid && !(|b_valid_reg);

endmodule
