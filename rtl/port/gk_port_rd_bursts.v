// ============================================================================
// gk_port_rd_bursts.v : read burst table and output sequencer
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_bursts #(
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
    // Head AR and the piece split from it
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
    // Beat issue to the R pipeline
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

  genvar burst;

  // ==========================================================================
  // Tables
  // ==========================================================================
  // Bursts in flight
  reg  [  BURSTS-1:0] b_valid_reg;
  reg  [  BURSTS-1:0] b_err_reg;
  reg  [`GK_ID_W-1:0] b_id_reg     [0:BURSTS-1];
  reg  [ BEATS_W-1:0] b_beats_reg  [0:BURSTS-1];
  reg  [ PIECE_W-1:0] b_cur_reg    [0:BURSTS-1];
  reg  [  BURSTS-1:0] b_ready_reg;

  // Piece fields read only by the sequencer
  reg  [  PIECES-1:0] p_sent_reg;
  reg  [ PIECE_W-1:0] p_bnext_reg  [0:PIECES-1];

  // Reorder slots
  reg  [   SLOTS-1:0] s_rcvd_reg;
  reg  [   SLOTS-1:0] s_poison_reg;
  reg  [         1:0] s_resp_reg   [ 0:SLOTS-1];

  wire                b_start;

  assign b_start     = err_start || split_start;
  assign burst_valid = b_valid_reg;
  assign idle        = !ar_valid && !(|b_valid_reg);

  // ==========================================================================
  // Same-ID order events
  // ==========================================================================
  // Split and send events reach the order unit a cycle late, so its burst
  // counts stay off the arbiter's path. The three move together, so a burst
  // never looks sent before its last piece is counted.
  reg               ord_split_reg;
  reg               ord_enqueue_reg;
  reg               ord_dequeue_reg;
  reg [BURST_W-1:0] ord_split_idx_reg;
  reg [BURST_W-1:0] ord_dequeue_idx_reg;

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_same
      assign ord_same_id[burst] = b_valid_reg[burst] && (b_id_reg[burst] == ar_id);
    end
  endgenerate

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
    ord_split_idx_reg   <= new_burst;
    ord_dequeue_idx_reg <= send_burst;
  end

  assign ord_start       = b_start;
  assign ord_split       = ord_split_reg;
  assign ord_split_idx   = ord_split_idx_reg;
  assign ord_enqueue     = ord_enqueue_reg;
  assign ord_dequeue     = ord_dequeue_reg;
  assign ord_dequeue_idx = ord_dequeue_idx_reg;

  // The first piece of a burst is offered at its split only while no burst
  // of the port has a piece left to send. Its own same-ID wait comes from a
  // compare with the AR port, which goes only to registers, so the piece is
  // otherwise queued and leaves once the registered wait allows.
  assign new_sendable    = (split_busy ? send_clear[split_burst] : !tail_unsent);

  // ==========================================================================
  // Piece sent
  // ==========================================================================
  // Applied to the slot and space counts in the next cycle
  reg                  app_valid_reg;
  reg [`GK_PART_W-1:0] app_part_reg;
  reg [           2:0] app_need_reg;
  reg [   PIECE_W-1:0] app_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      app_valid_reg <= 1'b0;
    end else begin
      app_valid_reg <= send_fire;
    end
  end

  always @(posedge clk) begin
    if (send_fire) begin
      app_part_reg <= send_part;
      app_need_reg <= send_need;
      app_idx_reg  <= send_idx;
    end
  end

  assign apply      = app_valid_reg;
  assign apply_part = app_part_reg;
  assign apply_need = app_need_reg;
  assign apply_idx  = app_idx_reg;

  // ==========================================================================
  // Sequencer RAMs
  // ==========================================================================
  // Sequencer state and RAM words
  reg                   o_busy_reg;
  reg                   o_fresh_reg;
  reg  [   BURST_W-1:0] o_burst_reg;
  reg  [   PIECE_W-1:0] o_piece_reg;
  reg  [           7:0] o_off_reg;
  reg  [   BEATS_W-1:0] o_piece_left_reg;
  reg  [   BEATS_W-1:0] o_burst_left_reg;
  wire                  o_start;
  wire [   BURST_W-1:0] o_start_burst;
  wire [           7:0] seq_start;
  wire [   BEATS_W-1:0] seq_beats;
  wire [           2:0] seq_size;
  wire                  seq_fixed;
  wire [`GK_BEAT_W-1:0] seq_first;
  wire [`GK_PART_W-1:0] free_part;
  wire [           2:0] free_need;
  wire [  4*SLOT_W-1:0] out_slots;

  // Read for the piece that the output sequencer starts. The word stays on
  // the RAM output until the next start.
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
      .we   (split_fire),
      .waddr(new_idx),
      .wdata({new_start, new_beats, ar_size, new_fixed, new_part, new_first, new_need})
  );

  // Sequencer copy of the reorder slots, written when the piece is applied.
  // The piece table keeps its own copy in flops, because a returned beat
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

  assign release_part  = free_part;
  assign release_need  = free_need;
  assign release_slots = out_slots;

  // ==========================================================================
  // Output sequencer
  // ==========================================================================
  // A burst is served one piece at a time, and only a piece whose data has
  // all arrived is started, so R never waits on a piece that cannot be
  // sent. Pieces of bursts with different IDs may interleave.
  wire [ BURSTS-1:0] o_eligible;
  wire [        7:0] o_off;
  wire [BEATS_W-1:0] o_piece_left;
  wire               o_issue;
  wire               o_piece_end;
  wire               o_burst_end;
  wire               o_switch;
  wire [PIECE_W-1:0] o_cur_piece;
  wire [        1:0] o_index;
  wire [ SLOT_W-1:0] o_slot;
  wire               o_ready;
  wire [        7:0] o_next_off;
  wire [        7:0] o_size_bytes;

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_oelig
      wire ready = b_ready_reg[burst] || (ev_rsp_ready && ev_rsp_burst == burst)
                         || (ev_link_ready && ev_link_burst == burst);

      assign o_eligible[burst] = b_valid_reg[burst] && out_clear[burst]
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
  assign o_issue = o_busy_reg && o_ready && issue_room;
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

  assign piece_end    = o_piece_end;
  assign burst_end    = o_burst_end;
  assign out_burst    = o_burst_reg;
  assign out_piece    = o_piece_reg;
  assign out_next     = p_bnext_reg[o_piece_reg];

  // ==========================================================================
  // Beat issue
  // ==========================================================================
  assign issue        = o_issue;
  assign issue_slot   = o_slot;
  assign issue_half   = o_off[5];
  assign issue_err    = b_err_reg[o_burst_reg];
  assign issue_last   = (o_burst_left_reg == 1);
  assign issue_poison = !b_err_reg[o_burst_reg] && s_poison_reg[o_slot];
  assign issue_resp   = b_err_reg[o_burst_reg] ? `GK_RESP_SLVERR : s_resp_reg[o_slot];
  assign issue_id     = b_id_reg[o_burst_reg];

  // ==========================================================================
  // Control state
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= {BURSTS{1'b0}};
      p_sent_reg  <= {PIECES{1'b0}};
      b_ready_reg <= {BURSTS{1'b0}};
      s_rcvd_reg  <= {SLOTS{1'b0}};
    end else begin
      // Burst start and end
      if (b_start) begin
        b_valid_reg[burst_free_idx] <= 1'b1;
      end
      if (o_burst_end) begin
        b_valid_reg[o_burst_reg] <= 1'b0;
      end

      // Piece sent to the tracker
      if (split_fire) begin
        p_sent_reg[new_idx] <= 1'b0;
      end
      if (app_valid_reg) begin
        p_sent_reg[app_idx_reg] <= 1'b1;
      end

      // Burst readiness
      if (b_start) begin
        b_ready_reg[burst_free_idx] <= 1'b0;
      end
      if (o_piece_end && !o_burst_end) begin
        b_ready_reg[o_burst_reg] <= out_next_ready;
      end
      if (ev_rsp_ready) begin
        b_ready_reg[ev_rsp_burst] <= 1'b1;
      end
      if (ev_link_ready) begin
        b_ready_reg[ev_link_burst] <= 1'b1;
      end

      // Slot staging
      if (stage_fill) begin
        s_rcvd_reg[stage_fill_slot] <= 1'b0;
      end
      if (rsp_valid) begin
        s_rcvd_reg[rsp_slot] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Table payloads
  // ==========================================================================
  always @(posedge clk) begin
    if (b_start) begin
      b_id_reg[burst_free_idx]    <= ar_id;
      b_beats_reg[burst_free_idx] <= {1'b0, ar_len} + 1'b1;
      b_cur_reg[burst_free_idx]   <= new_idx;
      b_err_reg[burst_free_idx]   <= err_start;
    end
    if (o_piece_end && !o_burst_end) begin
      b_cur_reg[o_burst_reg]   <= p_bnext_reg[o_piece_reg];
      b_beats_reg[o_burst_reg] <= o_burst_left_reg - 1'b1;
    end

    if (split_fire && split_busy) begin
      p_bnext_reg[split_prev] <= new_idx;
    end
    if (rsp_valid) begin
      s_poison_reg[rsp_slot] <= rsp_poison;
      s_resp_reg[rsp_slot]   <= rsp_resp[1] ? `GK_RESP_SLVERR : `GK_RESP_OKAY;
    end
  end

endmodule
