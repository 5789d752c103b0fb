// ============================================================================
// gk_port_rd_order.v : same-ID burst order for sending and returning
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_order #(
    parameter BURSTS  = 48,
    parameter BURST_W = 6,
    parameter CNT_W   = 8
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Burst table events
    // ------------------------------------------------------------------------
    input wire [ BURSTS-1:0] burst_valid,
    input wire               start,
    input wire               start_err,
    input wire [BURST_W-1:0] start_idx,
    input wire [ BURSTS-1:0] start_same_id,
    input wire               split_done,
    input wire [BURST_W-1:0] split_idx,
    input wire               enqueue,
    input wire [BURST_W-1:0] enqueue_idx,
    input wire               dequeue,
    input wire [BURST_W-1:0] dequeue_idx,
    input wire               burst_end,
    input wire [BURST_W-1:0] burst_end_idx,

    // ------------------------------------------------------------------------
    // Order status per burst
    // ------------------------------------------------------------------------
    output wire [BURSTS-1:0] new_dep_send,
    output wire [BURSTS-1:0] send_clear,
    output wire [BURSTS-1:0] out_clear
);

  integer index;
  genvar burst;

  // Each burst holds the same-ID bursts it must follow when sending
  // (dep_send) and when returning data (dep_out)
  wire [BURSTS-1:0] sent_all;
  reg  [BURSTS-1:0] split_done_reg;
  reg  [ CNT_W-1:0] unsent_reg     [0:BURSTS-1];
  reg  [BURSTS-1:0] dep_send_reg   [0:BURSTS-1];
  reg  [BURSTS-1:0] dep_out_reg    [0:BURSTS-1];

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_status
      assign sent_all[burst]     = split_done_reg[burst] && (unsent_reg[burst] == 0);
      assign new_dep_send[burst] = start_same_id[burst] && !sent_all[burst];
      assign send_clear[burst]   = (dep_send_reg[burst] == 0);
      assign out_clear[burst]    = (dep_out_reg[burst] == 0);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      split_done_reg <= {BURSTS{1'b0}};
      for (index = 0; index < BURSTS; index = index + 1) begin
        unsent_reg[index] <= {CNT_W{1'b0}};
      end
    end else begin
      if (start) begin
        split_done_reg[start_idx] <= start_err;
      end
      if (split_done) begin
        split_done_reg[split_idx] <= 1'b1;
      end
      for (index = 0; index < BURSTS; index = index + 1) begin
        unsent_reg[index] <= ((start && start_idx == index[BURST_W-1:0])
                              ? {CNT_W{1'b0}} : unsent_reg[index])
                             + {{(CNT_W - 1) {1'b0}}, enqueue && enqueue_idx == index[BURST_W-1:0]}
                             - {{(CNT_W - 1) {1'b0}}, dequeue && dequeue_idx == index[BURST_W-1:0]};
      end
    end
  end

  // Dependencies fall away as older bursts finish sending or leave
  always @(posedge clk) begin
    for (index = 0; index < BURSTS; index = index + 1) begin
      dep_send_reg[index] <= dep_send_reg[index] & ~sent_all & burst_valid;
      dep_out_reg[index]  <= dep_out_reg[index] & burst_valid
                             & ~(burst_end ? ({{(BURSTS - 1) {1'b0}}, 1'b1} << burst_end_idx)
                                           : {BURSTS{1'b0}});
    end
    if (start) begin
      dep_send_reg[start_idx] <= new_dep_send;
      dep_out_reg[start_idx]  <= start_same_id;
    end
  end

endmodule
