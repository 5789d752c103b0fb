// ============================================================================
// gk_lib_reg_slice_chk.sv : handshake and occupancy checks for gk_reg_slice
// ============================================================================
module gk_lib_reg_slice_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             second_valid,
    input logic             front_valid,
    input logic             hold_valid
);

  initial begin
    if (WIDTH < 1) $fatal(1, "gk_reg_slice: WIDTH %0d is below 1", WIDTH);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic       push;
  logic       pop;
  logic [1:0] held;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign held = 2'(front_valid) + 2'(hold_valid);

  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({in_ready, out_valid, second_valid}));

  // No transfer is taken in the first cycle after reset ends
  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> !in_ready);

  a_ready_room :
  assert property (@(posedge clk) rst_n |-> !(in_ready && hold_valid));

  a_out_held :
  assert property (@(posedge clk) rst_n && out_valid && !out_ready ##1 rst_n
                   |-> out_valid && out_data == $past(
      out_data
  ));

  a_held_step :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> held == $past(
      held
  ) + 2'($past(
      push
  )) - 2'($past(
      pop
  )));

  a_second :
  assert property (@(posedge clk) rst_n |-> second_valid == (held == 2'd2));

  // A drained slice stays open, so a stream moves one beat per cycle
  a_full_rate :
  assert property (@(posedge clk) rst_n && in_ready && out_ready ##1 rst_n |-> in_ready);

endmodule

bind gk_reg_slice gk_lib_reg_slice_chk #(
    .WIDTH(WIDTH)
) u_lib_reg_slice_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .second_valid(second_valid),
    .front_valid (front_valid_reg),
    .hold_valid  (hold_valid_reg)
);
