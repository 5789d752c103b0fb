// ============================================================================
// gk_port_rd_order_chk.sv : per-ID send and return order of read bursts
// ============================================================================
module gk_port_rd_order_chk #(
    parameter int BURSTS  = 48,
    parameter int BURST_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic [BURST_W-1:0] start_idx,
    input logic [ BURSTS-1:0] start_same_id,
    input logic               burst_end,
    input logic [BURST_W-1:0] burst_end_idx,
    input logic [ BURSTS-1:0] sent_all,
    input logic [ BURSTS-1:0] send_clear,
    input logic [ BURSTS-1:0] out_clear
);

  // ==========================================================================
  // Bursts in flight and their older bursts of the same ID
  // ==========================================================================
  // The same-ID vector at a burst's start holds exactly the older bursts of
  // its ID, so the checker needs no ID of its own. A reused entry is younger
  // than every live burst, so its column is cleared at its start.
  logic [BURSTS-1:0] live;
  logic [BURSTS-1:0] older_same[BURSTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      if (burst_end) live[burst_end_idx] <= 1'b0;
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
  logic out_early;
  logic send_early;

  always_comb begin
    out_early  = 1'b0;
    send_early = 1'b0;
    for (int burst = 0; burst < BURSTS; burst++) begin
      if (live[burst] && out_clear[burst] && |(older_same[burst] & live)) out_early = 1'b1;
      if (live[burst] && send_clear[burst] && |(older_same[burst] & live & ~sent_all))
        send_early = 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !live[start_idx]);

  a_end_live :
  assert property (@(posedge clk) disable iff (!rst_n) burst_end |-> live[burst_end_idx]);

  a_same_id_live :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (start_same_id & ~live) == '0);

  // A burst returns data only after every older burst of its ID has left
  a_return_order :
  assert property (@(posedge clk) disable iff (!rst_n) !out_early);

  // A burst sends pieces only after every older burst of its ID sent all
  a_send_order :
  assert property (@(posedge clk) disable iff (!rst_n) !send_early);

  a_end_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) burst_end |-> out_clear[burst_end_idx]);

endmodule

bind gk_port_rd_order gk_port_rd_order_chk #(
    .BURSTS (BURSTS),
    .BURST_W(BURST_W)
) u_port_rd_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .start_idx    (start_idx),
    .start_same_id(start_same_id),
    .burst_end    (burst_end),
    .burst_end_idx(burst_end_idx),
    .sent_all     (sent_all),
    .send_clear   (send_clear),
    .out_clear    (out_clear)
);
