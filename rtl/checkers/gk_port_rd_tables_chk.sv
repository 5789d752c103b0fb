// ============================================================================
// gk_port_rd_tables_chk.sv : read piece fields held in RAMs
// ============================================================================
module gk_port_rd_tables_chk #(
    parameter int PIECE_W = 6,
    parameter int BURST_W = 6,
    parameter int HEAD_W  = 44,
    parameter int SEQ_W   = 30,
    parameter int SLOTS_W = 28
) (
    input logic               clk,
    input logic               rst_n,
    input logic               new_valid,
    input logic [PIECE_W-1:0] new_idx,
    input logic [ HEAD_W-1:0] new_head,
    input logic [  SEQ_W-1:0] new_seq,
    input logic               fetch,
    input logic [PIECE_W-1:0] fetch_idx,
    input logic               send_fire,
    input logic               offer_new,
    input logic [PIECE_W-1:0] send_idx,
    input logic [ HEAD_W-1:0] send_head,
    input logic               out_start,
    input logic               out_start_err,
    input logic [PIECE_W-1:0] out_start_piece,
    input logic               out_busy,
    input logic               out_err,
    input logic [PIECE_W-1:0] out_piece,
    input logic [  SEQ_W-1:0] out_seq,
    input logic               apply,
    input logic [PIECE_W-1:0] apply_idx,
    input logic [SLOTS_W-1:0] out_slots,
    input logic [SLOTS_W-1:0] out_slots_copy
);

  // ==========================================================================
  // Shadow copy of the fields written at the split
  // ==========================================================================
  logic [HEAD_W-1:0] head_copy[1<<PIECE_W];
  logic [ SEQ_W-1:0] seq_copy [1<<PIECE_W];

  always_ff @(posedge clk) begin
    if (new_valid) begin
      head_copy[new_idx] <= new_head;
      seq_copy[new_idx]  <= new_seq;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The candidate RAM is never read at the entry written in the same cycle
  a_head_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) fetch && new_valid |-> fetch_idx != new_idx);

  // A queued piece goes to the tracker with its own fields
  a_head_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   send_fire && !offer_new |-> send_head == head_copy[send_idx]);

  a_head_new_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   send_fire && offer_new |-> send_head == new_head);

  // The sequencer starts only pieces written in an earlier cycle
  a_seq_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_start && !out_start_err && new_valid |-> out_start_piece != new_idx);

  // The sequencer word belongs to the piece being sent, for its whole length
  a_seq_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_busy && !out_err |-> out_seq == seq_copy[out_piece]);

  // The sequencer's slot list is written when the piece is applied, well
  // before it can start, and matches the response side's copy
  a_slots_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_start && !out_start_err && apply |-> out_start_piece != apply_idx);

  a_slots_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_busy && !out_err |-> out_slots == out_slots_copy);

endmodule

bind gk_port_rd gk_port_rd_tables_chk #(
    .PIECE_W(PIECE_W),
    .BURST_W(BURST_W),
    .HEAD_W (HEAD_W),
    .SEQ_W  (SEQ_W),
    .SLOTS_W(4 * SLOT_W)
) u_port_rd_tables_chk (
    .clk(clk),
    .rst_n(rst_n),
    .new_valid(new_valid),
    .new_idx(new_idx),
    .new_head(new_head),
    .new_seq({new_start, piece_beats, ar_size, new_fixed, new_part, new_first, new_need}),
    .fetch(fetch),
    .fetch_idx(head_next),
    .send_fire(send_fire),
    .offer_new(u_queues.offer_new),
    .send_idx(send_idx),
    .send_head(send_head),
    .out_start(u_bursts.o_start),
    .out_start_err(u_bursts.b_err_reg[u_bursts.o_start_burst]),
    .out_start_piece(u_bursts.b_cur_reg[u_bursts.o_start_burst]),
    .out_busy(u_bursts.o_busy_reg),
    .out_err(o_err),
    .out_piece(o_piece),
    .out_seq({
      u_bursts.seq_start,
      u_bursts.seq_beats,
      u_bursts.seq_size,
      u_bursts.seq_fixed,
      free_part,
      u_bursts.seq_first,
      free_need
    }),
    .apply(app_valid),
    .apply_idx(app_idx),
    .out_slots(out_slots),
    .out_slots_copy(u_pieces.p_slots_reg[o_piece])
);
