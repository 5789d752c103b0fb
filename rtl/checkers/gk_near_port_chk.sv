// ============================================================================
// gk_near_port_chk.sv : near port return buffer assertions
// ============================================================================
module gk_near_port_chk #(
    parameter int R_DEPTH = 2,
    parameter int R_PTR_W = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_rvalid,
    input logic               in_rready,
    input logic               held,
    input logic [R_PTR_W-1:0] held_idx,
    input logic               r_valid,
    input logic               r_readout,
    input logic [        1:0] r_port,
    input logic [        2:0] r_want,
    input logic [        4:0] r_held,
    input logic [R_DEPTH-1:0] valid,
    input logic [R_DEPTH-1:0] pick,
    input logic [R_PTR_W-1:0] free_idx,
    input logic [R_DEPTH-1:0] older    [R_DEPTH]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Intake
  // ==========================================================================
  // A beat is taken only while the buffer has room for it and for the beat
  // still waiting for its route, and it lands in an entry that neither holds
  a_rready :
  assert property (in_rready == ($countones(~valid) > int'(held)));

  a_take_free :
  assert property (in_rvalid && in_rready |-> !valid[free_idx] && !(held && (free_idx == held_idx)));

  a_push_free :
  assert property (held |-> !valid[held_idx]);

  a_held_lands :
  assert property (in_rvalid && in_rready |=> held);

  // ==========================================================================
  // Release
  // ==========================================================================
  a_pick_onehot :
  assert property ($onehot0(pick) && ((pick & ~valid) == '0));

  a_pick_dest :
  assert property (r_valid |-> (r_readout ? r_want == 3'd4 : r_want == {1'b0, r_port}));

  // The named destination is always one the buffer holds, so a beat is
  // offered in every cycle in which the buffer is not empty
  a_offer :
  assert property ((|valid) |-> r_valid && r_held[r_want]);

  // ==========================================================================
  // Age order
  // ==========================================================================
  for (genvar i = 0; i < R_DEPTH; i++) begin : g_row
    for (genvar j = 0; j < R_DEPTH; j++) begin : g_col
      if (i != j) begin : g_pair
        a_age_order :
        assert property (valid[i] && valid[j] |-> older[i][j] != older[j][i]);
      end
    end
  end

endmodule

bind gk_near_port gk_near_port_chk #(
    .R_DEPTH(R_DEPTH),
    .R_PTR_W(R_PTR_W)
) u_near_port_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_rvalid(in_rvalid),
    .in_rready(in_rready),
    .held     (rs_valid_reg),
    .held_idx (rs_index_reg),
    .r_valid  (r_valid),
    .r_readout(r_readout),
    .r_port   (r_port),
    .r_want   (r_want),
    .r_held   (r_held),
    .valid    (rb_valid_reg),
    .pick     (rb_pick),
    .free_idx (rb_free_idx),
    .older    (rb_older_reg)
);
