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
    output wire              new_wait,
    output wire              tail_unsent,
    output wire [BURSTS-1:0] send_clear,
    output wire [BURSTS-1:0] out_clear
);

  localparam [BURSTS-1:0] ONE = {{(BURSTS - 1) {1'b0}}, 1'b1};

  integer index;
  genvar burst;

  // ==========================================================================
  // Sending progress
  // ==========================================================================
  wire [BURSTS-1:0] sent_all;
  reg  [BURSTS-1:0] split_done_reg;
  reg  [ CNT_W-1:0] unsent_reg     [0:BURSTS-1];

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_status
      assign sent_all[burst] = split_done_reg[burst] && (unsent_reg[burst] == 0);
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

  // ==========================================================================
  // Links to the previous bursts of the same ID
  // ==========================================================================
  // A tail bit marks the youngest burst of each ID, and a new burst links to
  // that tail and waits only for it, because the tail waited in turn for the
  // burst before. Return order links every burst. Send order links only
  // bursts with pieces, because an error burst counts as sent at its start,
  // whatever the bursts before it still have to send.
  reg  [ BURSTS-1:0] err_reg;
  reg  [ BURSTS-1:0] tail_reg;
  reg  [ BURSTS-1:0] send_tail_reg;
  reg  [BURST_W-1:0] prev_reg      [0:BURSTS-1];
  reg  [BURST_W-1:0] send_prev_reg [0:BURSTS-1];
  reg  [ BURSTS-1:0] wait_send_reg;
  reg  [ BURSTS-1:0] wait_out_reg;
  wire [ BURSTS-1:0] prev_hit;
  wire [ BURSTS-1:0] send_prev_hit;
  wire               prev_valid;
  wire [BURST_W-1:0] prev_idx;
  wire [BURST_W-1:0] send_prev_idx;
  wire               prev_ending;

  assign prev_hit      = start_same_id & tail_reg;
  assign send_prev_hit = start_same_id & send_tail_reg;
  assign new_wait      = |(send_prev_hit & ~sent_all);
  assign tail_unsent   = |(send_tail_reg & ~sent_all);
  assign prev_ending   = burst_end && (burst_end_idx == prev_idx);

  gk_prio_enc #(
      .N    (BURSTS),
      .IDX_W(BURST_W)
  ) u_prev (
      .in   (prev_hit),
      .valid(prev_valid),
      .idx  (prev_idx)
  );

  gk_prio_enc #(
      .N    (BURSTS),
      .IDX_W(BURST_W)
  ) u_send_prev (
      .in   (send_prev_hit),
      .valid(),
      .idx  (send_prev_idx)
  );

  // ==========================================================================
  // Finished sending
  // ==========================================================================
  // A burst can finish sending only in the cycle after its split ends or one
  // of its queued pieces leaves, so those two indexes are kept for a cycle
  // and checked then.
  reg                ev_split_reg;
  reg  [BURST_W-1:0] ev_split_idx_reg;
  reg                ev_deq_reg;
  reg  [BURST_W-1:0] ev_deq_idx_reg;
  wire               fin_split;
  wire               fin_deq;

  assign fin_split = ev_split_reg && sent_all[ev_split_idx_reg];
  assign fin_deq   = ev_deq_reg && sent_all[ev_deq_idx_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_split_reg <= 1'b0;
      ev_deq_reg   <= 1'b0;
    end else begin
      ev_split_reg <= split_done;
      ev_deq_reg   <= dequeue;
    end
  end

  always @(posedge clk) begin
    ev_split_idx_reg <= split_idx;
    ev_deq_idx_reg   <= dequeue_idx;
  end

  // ==========================================================================
  // Wait state per burst
  // ==========================================================================
  // An error burst never sends, so it keeps its send wait set
  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg       <= {BURSTS{1'b0}};
      tail_reg      <= {BURSTS{1'b0}};
      send_tail_reg <= {BURSTS{1'b0}};
      wait_send_reg <= {BURSTS{1'b0}};
      wait_out_reg  <= {BURSTS{1'b0}};
    end else begin
      for (index = 0; index < BURSTS; index = index + 1) begin
        if (!err_reg[index] && ((fin_split && send_prev_reg[index] == ev_split_idx_reg)
                                || (fin_deq && send_prev_reg[index] == ev_deq_idx_reg)
                                || (burst_end && send_prev_reg[index] == burst_end_idx))) begin
          wait_send_reg[index] <= 1'b0;
        end
        if (burst_end && prev_reg[index] == burst_end_idx) begin
          wait_out_reg[index] <= 1'b0;
        end
      end
      if (start) begin
        err_reg[start_idx]       <= start_err;
        tail_reg                 <= (tail_reg & ~prev_hit) | (ONE << start_idx);
        wait_send_reg[start_idx] <= start_err || new_wait;
        wait_out_reg[start_idx]  <= prev_valid && !prev_ending;
        if (start_err) begin
          send_tail_reg <= send_tail_reg & ~(ONE << start_idx);
        end else begin
          send_tail_reg <= (send_tail_reg & ~send_prev_hit) | (ONE << start_idx);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      prev_reg[start_idx]      <= prev_idx;
      send_prev_reg[start_idx] <= send_prev_idx;
    end
  end

  assign send_clear = ~wait_send_reg;
  assign out_clear  = ~wait_out_reg;

endmodule
