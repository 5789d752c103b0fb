// ============================================================================
// gk_port_rd_queues.v : read partition queues and ingress arbitration
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_queues #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter BURSTS   = 48,
    parameter BURST_W  = 6,
    parameter PIECE_W  = 6,
    parameter SLOT_W   = 7,
    parameter HEAD_W   = 44
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration and tracker status
    // ------------------------------------------------------------------------
    input  wire [NUM_PART*`GK_WEIGHT_W-1:0] cfg_weight,
    input  wire [             NUM_PART-1:0] port_ok,
    output wire [             NUM_PART-1:0] want,

    // ------------------------------------------------------------------------
    // Piece split in this cycle
    // ------------------------------------------------------------------------
    input wire                  new_valid,
    input wire [`GK_PART_W-1:0] new_part,
    input wire [   PIECE_W-1:0] new_idx,
    input wire [   BURST_W-1:0] new_burst,
    input wire [           2:0] new_need,
    input wire [    HEAD_W-1:0] new_head,
    input wire                  new_sendable,

    // ------------------------------------------------------------------------
    // Queue heads and their table state
    // ------------------------------------------------------------------------
    input  wire [            PIECE_W-1:0] send_next,
    input  wire [            BURST_W-1:0] send_next_burst,
    input  wire [                    2:0] send_next_need,
    output wire                           link_valid,
    output wire [            PIECE_W-1:0] link_idx,
    output wire                           fetch,
    input  wire [             HEAD_W-1:0] fetch_head,
    input  wire [             BURSTS-1:0] send_clear,
    input  wire [                    2:0] stage_count,
    input  wire [NUM_PART*(SLOT_W+1)-1:0] room,

    // ------------------------------------------------------------------------
    // Piece offered to the tracker
    // ------------------------------------------------------------------------
    input  wire                  cand_take,
    output wire                  cand_valid,
    output wire                  cand_present,
    output wire [`GK_PART_W-1:0] grant_part,
    output wire                  send_fire,
    output wire                  send_new,
    output wire [   PIECE_W-1:0] send_idx,
    output wire [   PIECE_W-1:0] head_idx,
    output wire [   BURST_W-1:0] send_burst,
    output wire [           2:0] send_need,
    output wire [    HEAD_W-1:0] send_head,
    output wire                  new_enqueue
);

  localparam PART_IDX_W = (NUM_PART > 8) ? 4 : 3;

  // A piece split in this cycle is offered only with staged slots and room
  // for the largest piece, so the split's size arithmetic stays off the
  // arbiter's path. A smaller piece that finds less is queued and sent by
  // its true size.
  localparam [2:0] PIECE_MAX = 3'd4;

  integer index;
  genvar part;

  // ========================================================================
  // Partition queues (linked lists through the piece table)
  // ========================================================================
  // Each head keeps its piece's burst and size, so the arbiter reads no
  // table entry. A piece linked behind the tail leaves them in the tail's
  // entry for the time it becomes the head.
  reg  [  NUM_PART-1:0] q_busy_reg;
  reg  [   PIECE_W-1:0] q_head_reg     [0:NUM_PART-1];
  reg  [   PIECE_W-1:0] q_tail_reg     [0:NUM_PART-1];
  reg  [   BURST_W-1:0] q_burst_reg    [0:NUM_PART-1];
  reg  [           2:0] q_need_reg     [0:NUM_PART-1];

  // The head's request fields sit in a register per queue. When a queued
  // head leaves, its successor's fields are read from the candidate RAM in
  // that cycle and stand in for the register for one cycle.
  reg  [    HEAD_W-1:0] q_fields_reg   [0:NUM_PART-1];
  reg                   fetch_reg;
  reg  [PART_IDX_W-1:0] fetch_part_reg;
  wire [  NUM_PART-1:0] head_from_new;

  wire [  NUM_PART-1:0] eligible;
  wire [  NUM_PART-1:0] unstaged;
  wire [  NUM_PART-1:0] q_single;
  wire [PART_IDX_W-1:0] grant_idx;
  wire                  offer_new;
  wire                  stage_short;

  // A queued head asks for the turn without regard to the stage, and no read
  // is loaded while any eligible head lacks staged slots. Otherwise
  // single-block loads of other partitions in consecutive cycles take each
  // slot as it is staged, and a larger head never gets the turn. The wait
  // is at most four cycles, because the stage gains a slot every cycle and
  // the head's room means that free slots exist. Checking every eligible
  // head instead of the granted one keeps the arbiter's output off the path.
  generate
    for (part = 0; part < NUM_PART; part = part + 1) begin : g_elig
      wire [2:0] need;
      wire       from_new;
      wire       sendable;
      wire       head_ok;
      wire       token_ok;

      assign q_single[part] = (q_head_reg[part] == q_tail_reg[part]);
      assign from_new = !q_busy_reg[part] && new_valid && (new_part == part);
      assign head_from_new[part] = new_enqueue && (new_part == part)
                                   && (!q_busy_reg[part] || (send_fire && grant_idx == part
                                                             && q_single[part]));
      assign need = q_busy_reg[part] ? q_need_reg[part] : PIECE_MAX;
      assign sendable = q_busy_reg[part] ? send_clear[q_burst_reg[part]] : new_sendable;
      assign head_ok = (q_busy_reg[part] || (from_new && (stage_count >= PIECE_MAX)))
                       && ({5'd0, need} <= room[part*(SLOT_W+1) +: SLOT_W+1]);
      assign token_ok = head_ok && port_ok[part];

      // The same-ID term arrives last, so it enters each output in one gate
      assign want[part] = head_ok && sendable;
      assign eligible[part] = token_ok && sendable;
      assign unstaged[part] = token_ok && q_busy_reg[part] && (stage_count < q_need_reg[part])
                              && sendable;
    end
  endgenerate

  gk_wrr_arb #(
      .N       (NUM_PART),
      .IDX_W   (PART_IDX_W),
      .WEIGHT_W(`GK_WEIGHT_W)
  ) u_part_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .weight   (cfg_weight),
      .advance  (send_fire),
      .grant    (),
      .grant_idx(grant_idx)
  );

  assign grant_part = {{(`GK_PART_W - PART_IDX_W) {1'b0}}, grant_idx};
  assign offer_new = !q_busy_reg[grant_idx];
  assign send_new = send_fire && offer_new;
  assign send_idx = q_busy_reg[grant_idx] ? q_head_reg[grant_idx] : new_idx;
  assign send_burst = q_burst_reg[grant_idx];
  assign send_need = q_busy_reg[grant_idx] ? q_need_reg[grant_idx] : new_need;
  assign send_head   = !q_busy_reg[grant_idx] ? new_head
                     : (fetch_reg && fetch_part_reg == grant_idx) ? fetch_head
                     : q_fields_reg[grant_idx];
  assign new_enqueue = new_valid && !send_new;
  assign stage_short = |unstaged;
  assign cand_present = |eligible;
  assign cand_valid = cand_present && !stage_short;
  assign send_fire = cand_valid && cand_take;

  // Table fields of a queued head are read by head_idx, which skips the
  // select of the new piece, because they are used only when offer_new is low
  assign head_idx = q_head_reg[grant_idx];

  // ========================================================================
  // Queue state
  // ========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      q_busy_reg <= {NUM_PART{1'b0}};
      fetch_reg  <= 1'b0;
    end else begin
      fetch_reg <= fetch;
      for (index = 0; index < NUM_PART; index = index + 1) begin
        if (send_fire && grant_part == index[`GK_PART_W-1:0] && q_busy_reg[index]) begin
          if (q_head_reg[index] == q_tail_reg[index]) begin
            q_busy_reg[index] <= 1'b0;
          end
        end
        if (new_enqueue && new_part == index[`GK_PART_W-1:0]) begin
          q_busy_reg[index] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      fetch_part_reg <= grant_idx;
    end

    // A head taken from the split wins over the fetched fields, which
    // belong to a head sent in the same cycle
    for (index = 0; index < NUM_PART; index = index + 1) begin
      if (head_from_new[index]) begin
        q_fields_reg[index] <= new_head;
      end else if (fetch_reg && fetch_part_reg == index[PART_IDX_W-1:0]) begin
        q_fields_reg[index] <= fetch_head;
      end
    end

    for (index = 0; index < NUM_PART; index = index + 1) begin
      if (send_fire && grant_part == index[`GK_PART_W-1:0] && q_busy_reg[index]) begin
        q_head_reg[index]  <= send_next;
        q_burst_reg[index] <= send_next_burst;
        q_need_reg[index]  <= send_next_need;
      end
      if (new_enqueue && new_part == index[`GK_PART_W-1:0]) begin
        if (!q_busy_reg[index] || (send_fire && grant_part == index[`GK_PART_W-1:0]
                                           && q_head_reg[index] == q_tail_reg[index])) begin
          q_head_reg[index]  <= new_idx;
          q_burst_reg[index] <= new_burst;
          q_need_reg[index]  <= new_need;
        end
        q_tail_reg[index] <= new_idx;
      end
    end
  end

  // A piece queued behind another is linked from the tail in the piece table
  wire [PART_IDX_W-1:0] new_pidx = new_part[PART_IDX_W-1:0];

  assign link_valid = new_enqueue && q_busy_reg[new_pidx]
                      && !(send_fire && grant_idx == new_pidx
                           && q_single[new_pidx]);
  assign link_idx = q_tail_reg[new_pidx];

  // A queued head that leaves with a successor behind it fetches the
  // successor's fields, which are read at send_next. The head and tail are
  // compared per queue ahead of the grant select to keep it short.
  assign fetch = send_fire && q_busy_reg[grant_idx] && !q_single[grant_idx];

endmodule
