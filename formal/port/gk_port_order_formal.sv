// ============================================================================
// gk_port_order_formal.sv : proof harness for gk_port_rd_order
// ============================================================================

// ============================================================================
// Environment and properties, bound inside the order unit
// ============================================================================
// The environment follows gk_port_rd. Reset is asserted in the first cycle
// only. A burst starts in a free entry, and its same-ID vector names a whole
// class of live bursts of one ID, so any number of IDs is covered. Pieces are
// queued or sent only while the burst is being split, and an error burst has
// none. A queued piece leaves only while its burst may send, and a split that
// ends without queuing its last piece sent that piece at once, so the burst
// may send then too. A burst leaves only once it has sent every piece and may
// return data. Both orders are proved by k-induction, with the link and the
// model's relations as helper invariants.
module gk_port_order_props #(
    parameter BURSTS  = 4,
    parameter BURST_W = 2,
    parameter CNT_W   = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               start_err,
    input logic [BURST_W-1:0] start_idx,
    input logic [ BURSTS-1:0] start_same_id,
    input logic               split_done,
    input logic [BURST_W-1:0] split_idx,
    input logic               enqueue,
    input logic [BURST_W-1:0] enqueue_idx,
    input logic               dequeue,
    input logic [BURST_W-1:0] dequeue_idx,
    input logic               burst_end,
    input logic [BURST_W-1:0] burst_end_idx,
    input logic               new_wait,
    input logic [ BURSTS-1:0] send_clear,
    input logic [ BURSTS-1:0] out_clear,
    input logic [ BURSTS-1:0] sent_all,
    input logic [ BURSTS-1:0] split_done_reg,
    input logic [  CNT_W-1:0] unsent_reg     [0:BURSTS-1],
    input logic [ BURSTS-1:0] err_reg,
    input logic [ BURSTS-1:0] tail_reg,
    input logic [ BURSTS-1:0] send_tail_reg,
    input logic [BURST_W-1:0] prev_reg       [0:BURSTS-1],
    input logic [BURST_W-1:0] send_prev_reg  [0:BURSTS-1],
    input logic [ BURSTS-1:0] wait_send_reg,
    input logic [ BURSTS-1:0] wait_out_reg
);

  // ==========================================================================
  // Burst model
  // ==========================================================================
  reg                first = 1'b1;
  reg   [BURSTS-1:0] live;
  reg   [BURSTS-1:0] older     [0:BURSTS-1];
  reg   [BURSTS-1:0] same      [0:BURSTS-1];
  integer            row;

  always @(posedge clk) first <= 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= {BURSTS{1'b0}};
    end else begin
      if (burst_end) live[burst_end_idx] <= 1'b0;
      if (start) begin
        live[start_idx]  <= 1'b1;
        for (row = 0; row < BURSTS; row = row + 1) begin
          same[row][start_idx]  <= start_same_id[row];
          older[row][start_idx] <= 1'b0;
        end
        older[start_idx] <= live;
        same[start_idx] <= start_same_id | ({{(BURSTS - 1) {1'b0}}, 1'b1} << start_idx);
      end
    end
  end

  function automatic logic same_older(input integer burst, input integer other);
    same_older = live[burst] && live[other] && older[burst][other] && same[burst][other];
  endfunction

  function automatic logic send_older(input integer burst, input integer other);
    send_older = same_older(burst, other) && !err_reg[burst] && !err_reg[other];
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  wire split_new = start && !start_err && (split_idx == start_idx);
  wire enqueue_new = start && !start_err && (enqueue_idx == start_idx);
  integer burst_env;
  integer other_env;

  always @(*) begin
    assume (rst_n == !first);
    if (start) begin
      assume (!live[start_idx]);
      assume ((start_same_id & ~live) == {BURSTS{1'b0}});
      for (burst_env = 0; burst_env < BURSTS; burst_env = burst_env + 1) begin
        for (other_env = 0; other_env < BURSTS; other_env = other_env + 1) begin
          if (live[burst_env] && live[other_env] && same[burst_env][other_env]) begin
            assume (start_same_id[burst_env] == start_same_id[other_env]);
          end
          if (live[burst_env] && live[other_env] && !same[burst_env][other_env]) begin
            assume (!(start_same_id[burst_env] && start_same_id[other_env]));
          end
        end
      end
    end
    if (split_done) begin
      assume (split_new || (live[split_idx] && !err_reg[split_idx] && !split_done_reg[split_idx]));
      if (!(enqueue && enqueue_idx == split_idx)) begin
        assume (split_new ? !new_wait : send_clear[split_idx]);
      end
    end
    if (enqueue) begin
      assume (enqueue_new || (live[enqueue_idx] && !err_reg[enqueue_idx]
                              && !split_done_reg[enqueue_idx]
                              && !(start && enqueue_idx == start_idx)));
      assume (enqueue_new || (unsent_reg[enqueue_idx] != {CNT_W{1'b1}}));
    end
    if (dequeue) begin
      assume (live[dequeue_idx] && send_clear[dequeue_idx] && (unsent_reg[dequeue_idx] != 0));
    end
    if (burst_end) begin
      assume (live[burst_end_idx] && out_clear[burst_end_idx] && sent_all[burst_end_idx]);
      assume (!(start && start_idx == burst_end_idx));
    end
  end

  // ==========================================================================
  // Order violations
  // ==========================================================================
  reg     out_early;
  reg     send_early;
  integer burst;
  integer other;

  always @(*) begin
    out_early  = 1'b0;
    send_early = 1'b0;
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin
      for (other = 0; other < BURSTS; other = other + 1) begin
        if (same_older(burst, other) && out_clear[burst]) out_early = 1'b1;
        if (same_older(burst, other) && !err_reg[burst] && send_clear[burst] && !sent_all[other])
          send_early = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  // The model's age and ID relations are orders and classes over the live
  // bursts. A burst that sent all has every older burst of its ID sent all,
  // an error burst has sent all, a tail is exactly a burst with no younger
  // burst of its ID, and a live burst waits to return exactly while an older
  // burst of its ID is live, with the link naming the youngest of them.
  reg     model_wrong;
  reg     link_wrong;
  reg     younger;
  reg     send_younger;
  integer third;
  integer prev;
  integer send_prev;

  always @(*) begin
    model_wrong = 1'b0;
    link_wrong  = 1'b0;
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin
      prev      = prev_reg[burst];
      send_prev = send_prev_reg[burst];
      if (live[burst]) begin
        if (older[burst][burst] || !same[burst][burst]) model_wrong = 1'b1;
        if (err_reg[burst] && !sent_all[burst]) model_wrong = 1'b1;
        younger      = 1'b0;
        send_younger = 1'b0;
        for (other = 0; other < BURSTS; other = other + 1) begin
          if (live[other] && other != burst) begin
            if (older[burst][other] == older[other][burst]) model_wrong = 1'b1;
            if (same[burst][other] != same[other][burst]) model_wrong = 1'b1;
            for (third = 0; third < BURSTS; third = third + 1) begin
              if (live[third] && older[burst][other] && older[other][third] && !older[burst][third])
                model_wrong = 1'b1;
              if (live[third] && same[burst][other] && same[other][third] && !same[burst][third])
                model_wrong = 1'b1;
            end
          end
          if (send_older(burst, other) && sent_all[burst] && !sent_all[other]) model_wrong = 1'b1;
          if (same_older(other, burst)) younger = 1'b1;
          if (send_older(other, burst)) send_younger = 1'b1;
          if (send_older(burst, other) && !sent_all[other] && !wait_send_reg[burst])
            link_wrong = 1'b1;
          if (send_older(burst, other) && wait_send_reg[burst] && other != send_prev
              && !same_older(send_prev, other))
            link_wrong = 1'b1;
          if (same_older(burst, other)) begin
            if (!wait_out_reg[burst] || !same_older(burst, prev)) link_wrong = 1'b1;
            if (other != prev && !same_older(prev, other)) link_wrong = 1'b1;
          end
        end
        if (tail_reg[burst] == younger) link_wrong = 1'b1;
        if (wait_out_reg[burst] && !same_older(burst, prev)) link_wrong = 1'b1;
        if (err_reg[burst] ? (!wait_send_reg[burst] || send_tail_reg[burst])
                       : (send_tail_reg[burst] == send_younger))
          link_wrong = 1'b1;
        if (!err_reg[burst] && wait_send_reg[burst] && !send_older(burst, send_prev)) link_wrong = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_model : assert property (@(posedge clk) !rst_n || !model_wrong);
  a_link : assert property (@(posedge clk) !rst_n || !link_wrong);
`ifdef GK_PROVE_RETURN
  a_return_order : assert property (@(posedge clk) !rst_n || !out_early);
`endif
`ifdef GK_PROVE_SEND
  a_send_order : assert property (@(posedge clk) !rst_n || !send_early);
`endif

endmodule

bind gk_port_rd_order gk_port_order_props #(
    .BURSTS (BURSTS),
    .BURST_W(BURST_W),
    .CNT_W  (CNT_W)
) u_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .start_err     (start_err),
    .start_idx     (start_idx),
    .start_same_id (start_same_id),
    .split_done    (split_done),
    .split_idx     (split_idx),
    .enqueue       (enqueue),
    .enqueue_idx   (enqueue_idx),
    .dequeue       (dequeue),
    .dequeue_idx   (dequeue_idx),
    .burst_end     (burst_end),
    .burst_end_idx (burst_end_idx),
    .new_wait      (new_wait),
    .send_clear    (send_clear),
    .out_clear     (out_clear),
    .sent_all      (sent_all),
    .split_done_reg(split_done_reg),
    .unsent_reg    (unsent_reg),
    .err_reg       (err_reg),
    .tail_reg      (tail_reg),
    .send_tail_reg (send_tail_reg),
    .prev_reg      (prev_reg),
    .send_prev_reg (send_prev_reg),
    .wait_send_reg (wait_send_reg),
    .wait_out_reg  (wait_out_reg)
);

// ============================================================================
// Top: four bursts, every input free
// ============================================================================
module gk_port_order_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       start_err,
    input logic [1:0] start_idx,
    input logic [3:0] start_same_id,
    input logic       split_done,
    input logic [1:0] split_idx,
    input logic       enqueue,
    input logic [1:0] enqueue_idx,
    input logic       dequeue,
    input logic [1:0] dequeue_idx,
    input logic       burst_end,
    input logic [1:0] burst_end_idx
);

  wire       new_wait;
  wire       tail_unsent;
  wire [3:0] send_clear;
  wire [3:0] out_clear;

  gk_port_rd_order #(
      .BURSTS (4),
      .BURST_W(2),
      .CNT_W  (2)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_err    (start_err),
      .start_idx    (start_idx),
      .start_same_id(start_same_id),
      .split_done   (split_done),
      .split_idx    (split_idx),
      .enqueue      (enqueue),
      .enqueue_idx  (enqueue_idx),
      .dequeue      (dequeue),
      .dequeue_idx  (dequeue_idx),
      .burst_end    (burst_end),
      .burst_end_idx(burst_end_idx),
      .new_wait     (new_wait),
      .tail_unsent  (tail_unsent),
      .send_clear   (send_clear),
      .out_clear    (out_clear)
  );

endmodule
