// ============================================================================
// gk_port_wr_order_chk.sv : per-ID send and B order of write bursts
// ============================================================================
module gk_port_wr_order_chk #(
    parameter int BURSTS  = 16,
    parameter int BURST_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic [BURST_W-1:0] start_idx,
    input logic [ BURSTS-1:0] start_same_id,
    input logic               b_valid,
    input logic [BURST_W-1:0] b_burst,
    input logic               b_fire,
    input logic               send,
    input logic [BURST_W-1:0] send_burst,
    input logic [ BURSTS-1:0] sent_all,
    input logic [ BURSTS-1:0] send_clear
);

  // ==========================================================================
  // Bursts in flight and their older bursts of the same ID
  // ==========================================================================
  // A burst leaves when its B is taken. A reused entry is younger than every
  // live burst, so its column is cleared at its start.
  logic [BURSTS-1:0] live;
  logic [BURSTS-1:0] older_same[BURSTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      if (b_fire) live[b_burst] <= 1'b0;
      if (start) begin
        for (int burst = 0; burst < BURSTS; burst++) older_same[burst][start_idx] <= 1'b0;
        live[start_idx]       <= 1'b1;
        older_same[start_idx] <= start_same_id;
      end
    end
  end

  // ==========================================================================
  // Order violations
  // ==========================================================================
  logic send_early;

  always_comb begin
    send_early = 1'b0;
    for (int burst = 0; burst < BURSTS; burst++) begin
      if (live[burst] && send_clear[burst] && |(older_same[burst] & live & ~sent_all))
        send_early = 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !live[start_idx]);

  a_same_id_live :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (start_same_id & ~live) == '0);

  a_b_live :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> live[b_burst]);

  // B is offered only after every older burst of its ID has taken its B
  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_valid |-> (older_same[b_burst] & live) == '0);

  // A burst sends pieces only after every older burst of its ID sent all
  a_send_order :
  assert property (@(posedge clk) disable iff (!rst_n) !send_early);

  a_send_clear :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> send_clear[send_burst]);

endmodule

bind gk_port_wr gk_port_wr_order_chk #(
    .BURSTS (BURSTS),
    .BURST_W(BURST_W)
) u_port_wr_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (burst_start),
    .start_idx    (b_free_idx),
    .start_same_id(same_id),
    .b_valid      (bout_valid_reg),
    .b_burst      (bout_burst_reg),
    .b_fire       (bout_fire),
    .send         (send_fire),
    .send_burst   (send_burst),
    .sent_all     (b_sent_all),
    .send_clear   (b_send_clear)
);
