// ============================================================================
// gk_fill_queue_chk.sv : wait class checks for one dispatch queue
// ============================================================================
module gk_fill_queue_chk #(
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_wait,
    input logic                   in_far,
    input logic                   in_limit,
    input logic                   in_wb,
    input logic [      DEPTH-1:0] in_after,
    input logic [      DEPTH-1:0] valid_reg,
    input logic [      DEPTH-1:0] wait_reg,
    input logic [      DEPTH-1:0] ready,
    input logic [DEPTH*DEPTH-1:0] after_reg,
    input logic                   credit,
    input logic                   wait_credit
);

  // ==========================================================================
  // Class of a new dispatch
  // ==========================================================================
  // Every dispatch that the queue may hold for far memory is in the class
  a_far_kind_waits :
  assert property (@(posedge clk) rst_n && in_valid && (in_far || in_limit || in_wb) |-> in_wait);

  // A dispatch outside the class names no sector of a queued waiting entry
  a_outside_not_named :
  assert property (@(posedge clk) rst_n && in_valid && !in_wait |-> (in_after & valid_reg & wait_reg) == '0);

  // ==========================================================================
  // Places
  // ==========================================================================
  // One place is always left for a dispatch outside the class
  a_wait_places :
  assert property (@(posedge clk) rst_n |-> $countones(valid_reg & wait_reg) < DEPTH);

  // An entry outside the class carries no far-memory hold, because only a
  // waiting dispatch stores one, and is never ordered behind a waiting
  // entry. Only an older entry outside the class can come before it.
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    a_outside_after :
    assert property (@(posedge clk) rst_n && valid_reg[slot] && !wait_reg[slot]
                     |-> (after_reg[slot*DEPTH+:DEPTH] & valid_reg & wait_reg) == '0);

    a_outside_ready :
    assert property (@(posedge clk) rst_n && valid_reg[slot] && !wait_reg[slot]
                     |-> ready[slot] || ((after_reg[slot*DEPTH+:DEPTH] & valid_reg) != '0));
  end

  a_wait_credit_with_credit :
  assert property (@(posedge clk) rst_n && wait_credit |-> credit);

endmodule

bind gk_fill_queue gk_fill_queue_chk #(
    .DEPTH(DEPTH)
) u_fill_queue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_wait    (in_wait),
    .in_far     (in_far),
    .in_limit   (in_limit),
    .in_wb      (in_wb),
    .in_after   (in_after),
    .valid_reg  (valid_reg),
    .wait_reg   (wait_reg),
    .ready      (ready),
    .after_reg  (after_reg),
    .credit     (credit),
    .wait_credit(wait_credit)
);
