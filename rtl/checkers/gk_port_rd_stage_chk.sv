// ============================================================================
// gk_port_rd_stage_chk.sv : staged reorder slots of sent read pieces
// ============================================================================
module gk_port_rd_stage_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       send_fire,
    input logic [2:0] send_need,
    input logic [2:0] stage_count,
    input logic       cand_present,
    input logic       cand_valid
);

  // ==========================================================================
  // Consecutive stage waits
  // ==========================================================================
  logic       waiting;
  logic [2:0] wait_run;

  assign waiting = cand_present && !cand_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) wait_run <= '0;
    else if (!waiting) wait_run <= '0;
    else if (wait_run != 3'd7) wait_run <= wait_run + 3'd1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A read piece leaves only with a staged slot for each of its blocks
  a_send_staged :
  assert property (@(posedge clk) disable iff (!rst_n) send_fire |-> stage_count >= send_need);

  // The stage gains a slot in every cycle of a wait, so a wait ends within
  // four cycles
  a_stage_wait :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> wait_run < 3'd4);

endmodule

bind gk_port_rd_queues gk_port_rd_stage_chk u_port_rd_stage_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .send_fire   (send_fire),
    .send_need   (send_need),
    .stage_count (stage_count),
    .cand_present(cand_present),
    .cand_valid  (cand_valid)
);
