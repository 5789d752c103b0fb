// ============================================================================
// gk_port_wr_tables_chk.sv : write piece fields held in a RAM
// ============================================================================
module gk_port_wr_tables_chk #(
    parameter int SLOT_W = 5,
    parameter int HEAD_W = 44
) (
    input logic              clk,
    input logic              rst_n,
    input logic              done,
    input logic [SLOT_W-1:0] done_slot,
    input logic [HEAD_W-1:0] done_head,
    input logic              fetch,
    input logic [SLOT_W-1:0] fetch_idx,
    input logic              send_fire,
    input logic              send_queued,
    input logic [SLOT_W-1:0] send_idx,
    input logic [HEAD_W-1:0] send_head
);

  // ==========================================================================
  // Shadow copy of the fields of done pieces
  // ==========================================================================
  logic [HEAD_W-1:0] head_copy[1<<SLOT_W];

  always_ff @(posedge clk) begin
    if (done) head_copy[done_slot] <= done_head;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_head_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) fetch && done |-> fetch_idx != done_slot);

  a_head_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   send_fire && send_queued |-> send_head == head_copy[send_idx]);

  a_head_done_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   send_fire && !send_queued |-> send_head == done_head);

endmodule

bind gk_port_wr gk_port_wr_tables_chk #(
    .SLOT_W(SLOT_W),
    .HEAD_W(HEAD_W)
) u_port_wr_tables_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .done       (piece_done),
    .done_slot  (done_slot),
    .done_head  (done_head_reg),
    .fetch      (fetch),
    .fetch_idx  (p_lnext_reg[send_idx]),
    .send_fire  (send_fire),
    .send_queued(send_queued),
    .send_idx   (send_idx),
    .send_head  (send_head)
);
