// ============================================================================
// gk_port_rd_queues.v : read partition queues and ingress arbitration
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_queues #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter PIECE_W  = 6,
    parameter SLOT_W   = 7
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
    input wire [           2:0] new_need,
    input wire                  new_sendable,

    // ------------------------------------------------------------------------
    // Queue heads and their table state
    // ------------------------------------------------------------------------
    output wire [   NUM_PART*PIECE_W-1:0] queued_head,
    input  wire [            PIECE_W-1:0] send_next,
    output wire                           link_valid,
    output wire [            PIECE_W-1:0] link_idx,
    input  wire [         NUM_PART*3-1:0] queued_need,
    input  wire [           NUM_PART-1:0] queued_sendable,
    input  wire [                    2:0] stage_count,
    input  wire [NUM_PART*(SLOT_W+1)-1:0] room,

    // ------------------------------------------------------------------------
    // Piece offered to the tracker
    // ------------------------------------------------------------------------
    input  wire                  cand_take,
    output wire                  cand_valid,
    output wire [`GK_PART_W-1:0] grant_part,
    output wire                  offer_new,
    output wire                  send_fire,
    output wire                  send_new,
    output wire [   PIECE_W-1:0] send_idx,
    output wire                  new_enqueue
);

  localparam PART_IDX_W = (NUM_PART > 8) ? 4 : 3;

  integer index;
  genvar part;

  // ========================================================================
  // Partition queues (linked lists through the piece table)
  // ========================================================================
  reg  [  NUM_PART-1:0] q_busy_reg;
  reg  [   PIECE_W-1:0] q_head_reg  [0:NUM_PART-1];
  reg  [   PIECE_W-1:0] q_tail_reg  [0:NUM_PART-1];

  wire [  NUM_PART-1:0] eligible;
  wire [PART_IDX_W-1:0] grant_idx;

  generate
    for (part = 0; part < NUM_PART; part = part + 1) begin : g_elig
      wire [2:0] need;
      wire       from_new;
      wire       sendable;

      assign from_new = !q_busy_reg[part] && new_valid && (new_part == part);
      assign need = q_busy_reg[part] ? queued_need[part*3+:3] : new_need;
      assign sendable = q_busy_reg[part] ? queued_sendable[part] : new_sendable;
      assign want[part] = (q_busy_reg[part] || from_new) && sendable && (stage_count >= need)
                                && ({5'd0, need} <= room[part*(SLOT_W+1) +: SLOT_W+1]);
      assign eligible[part] = want[part] && port_ok[part];
      assign queued_head[part*PIECE_W+:PIECE_W] = q_head_reg[part];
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

  assign grant_part  = {{(`GK_PART_W - PART_IDX_W) {1'b0}}, grant_idx};
  assign offer_new   = !q_busy_reg[grant_idx];
  assign send_new    = send_fire && offer_new;
  assign send_idx    = q_busy_reg[grant_idx] ? q_head_reg[grant_idx] : new_idx;
  assign new_enqueue = new_valid && !send_new;
  assign send_fire   = (|eligible) && cand_take;
  assign cand_valid  = |eligible;

  // ========================================================================
  // Queue state
  // ========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      q_busy_reg <= {NUM_PART{1'b0}};
    end else begin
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
    for (index = 0; index < NUM_PART; index = index + 1) begin
      if (send_fire && grant_part == index[`GK_PART_W-1:0] && q_busy_reg[index]) begin
        q_head_reg[index] <= send_next;
      end
      if (new_enqueue && new_part == index[`GK_PART_W-1:0]) begin
        if (!q_busy_reg[index] || (send_fire && grant_part == index[`GK_PART_W-1:0]
                                           && q_head_reg[index] == q_tail_reg[index])) begin
          q_head_reg[index] <= new_idx;
        end
        q_tail_reg[index] <= new_idx;
      end
    end
  end

  // A piece queued behind another is linked from the tail in the piece table
  wire [PART_IDX_W-1:0] new_pidx = new_part[PART_IDX_W-1:0];

  assign link_valid = new_enqueue && q_busy_reg[new_pidx]
                      && !(send_fire && grant_idx == new_pidx
                           && q_head_reg[new_pidx] == q_tail_reg[new_pidx]);
  assign link_idx = q_tail_reg[new_pidx];

endmodule
