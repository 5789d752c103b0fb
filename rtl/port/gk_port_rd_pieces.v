// ============================================================================
// gk_port_rd_pieces.v : read piece table and piece readiness
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_pieces #(
    parameter BURST_W         = 6,
    parameter PIECES          = 64,
    parameter PIECE_W         = 6,
    parameter SLOT_W          = 7,
    parameter HEAD_W          = `GK_SSADDR_W + 2 * `GK_BEAT_W,
    parameter TABLE_FLOP_BITS = 1024
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Piece split in this cycle
    // ------------------------------------------------------------------------
    input  wire                  new_valid,
    input  wire [   PIECE_W-1:0] new_idx,
    input  wire [   BURST_W-1:0] new_burst,
    input  wire [`GK_BEAT_W-1:0] new_first,
    input  wire [`GK_BEAT_W-1:0] new_last,
    input  wire [    HEAD_W-1:0] new_head,
    input  wire                  new_final,
    output wire [           2:0] new_need,
    input  wire                  split_busy,
    input  wire [   PIECE_W-1:0] split_prev,
    input  wire [   BURST_W-1:0] split_burst,
    output wire [    PIECES-1:0] piece_valid,

    // ------------------------------------------------------------------------
    // Partition queue links
    // ------------------------------------------------------------------------
    input  wire               link_valid,
    input  wire [PIECE_W-1:0] link_idx,
    input  wire [PIECE_W-1:0] head_idx,
    input  wire               fetch,
    output wire [PIECE_W-1:0] head_next,
    output wire [BURST_W-1:0] head_next_burst,
    output wire [        2:0] head_next_need,
    output wire [ HEAD_W-1:0] fetch_head,

    // ------------------------------------------------------------------------
    // Piece sent and its reorder slots
    // ------------------------------------------------------------------------
    input wire                apply,
    input wire [ PIECE_W-1:0] apply_idx,
    input wire [4*SLOT_W-1:0] apply_slots,

    // ------------------------------------------------------------------------
    // Returned beats
    // ------------------------------------------------------------------------
    input  wire                  rsp_valid,
    input  wire [   PIECE_W-1:0] rsp_piece,
    input  wire [`GK_BEAT_W-1:0] rsp_beat,
    output wire [    SLOT_W-1:0] rsp_slot,

    // ------------------------------------------------------------------------
    // Output sequencer
    // ------------------------------------------------------------------------
    input  wire               piece_end,
    input  wire               burst_end,
    input  wire [PIECE_W-1:0] out_piece,
    input  wire [PIECE_W-1:0] out_next,
    output wire               out_next_ready,
    output wire               ev_rsp_ready,
    output wire [BURST_W-1:0] ev_rsp_burst,
    output wire               ev_link_ready,
    output wire [BURST_W-1:0] ev_link_burst
);

  // ==========================================================================
  // Piece table
  // ==========================================================================
  reg [    PIECES-1:0] p_valid_reg;
  reg [   BURST_W-1:0] p_burst_reg    [0:PIECES-1];
  reg [`GK_BEAT_W-1:0] p_first_reg    [0:PIECES-1];
  reg [`GK_BEAT_W-1:0] p_last_reg     [0:PIECES-1];
  reg [    PIECES-1:0] p_has_next_reg;
  reg [   PIECE_W-1:0] p_lnext_reg    [0:PIECES-1];
  reg [   BURST_W-1:0] p_lburst_reg   [0:PIECES-1];
  reg [           2:0] p_lneed_reg    [0:PIECES-1];
  reg [    PIECES-1:0] p_final_reg;
  reg [    PIECES-1:0] p_complete_reg;
  reg [    PIECES-1:0] p_head_reg;
  reg [  4*SLOT_W-1:0] p_slots_reg    [0:PIECES-1];
  reg [           2:0] p_rcvd_reg     [0:PIECES-1];

  assign piece_valid     = p_valid_reg;
  assign new_need        = {1'b0, new_last} - {1'b0, new_first} + 3'd1;

  // ==========================================================================
  // Queue links and candidate RAM
  // ==========================================================================
  assign head_next       = p_lnext_reg[head_idx];
  assign head_next_burst = p_lburst_reg[head_idx];
  assign head_next_need  = p_lneed_reg[head_idx];

  gk_ram_1r1w #(
      .WIDTH    (HEAD_W),
      .DEPTH    (PIECES),
      .ADDR_W   (PIECE_W),
      .FLOP_BITS(TABLE_FLOP_BITS)
  ) u_head_ram (
      .clk  (clk),
      .re   (fetch),
      .raddr(head_next),
      .rdata(fetch_head),
      .we   (new_valid),
      .waddr(new_idx),
      .wdata(new_head)
  );

  // ==========================================================================
  // Returned beats
  // ==========================================================================
  wire [1:0] rsp_index;
  wire [2:0] rsp_need;
  wire       rsp_completes;

  assign rsp_index     = rsp_beat - p_first_reg[rsp_piece];
  assign rsp_slot      = p_slots_reg[rsp_piece][rsp_index*SLOT_W+:SLOT_W];
  assign rsp_need      = {1'b0, p_last_reg[rsp_piece]} - {1'b0, p_first_reg[rsp_piece]} + 3'd1;
  assign rsp_completes = (p_rcvd_reg[rsp_piece] + 3'd1) == rsp_need;

  // ==========================================================================
  // Piece readiness
  // ==========================================================================
  // A burst is ready when its current piece has all its data and is either
  // its last piece or already followed by the next one. A piece can become
  // ready only by a response or by its successor being split, and both are
  // checked a cycle later, once the piece state has settled, so neither can
  // be missed by a change of current piece in the same cycle.
  wire [ PIECES-1:0] p_ready;
  reg                ev_rsp_reg;
  reg  [PIECE_W-1:0] ev_rsp_idx_reg;
  reg                ev_link_reg;
  reg  [PIECE_W-1:0] ev_link_idx_reg;
  reg  [BURST_W-1:0] ev_link_burst_reg;

  assign p_ready        = p_complete_reg & (p_has_next_reg | p_final_reg);
  assign out_next_ready = p_ready[out_next];
  assign ev_rsp_ready   = ev_rsp_reg && p_ready[ev_rsp_idx_reg] && p_head_reg[ev_rsp_idx_reg];
  assign ev_rsp_burst   = p_burst_reg[ev_rsp_idx_reg];
  assign ev_link_ready  = ev_link_reg && p_ready[ev_link_idx_reg] && p_head_reg[ev_link_idx_reg];
  assign ev_link_burst  = ev_link_burst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_rsp_reg  <= 1'b0;
      ev_link_reg <= 1'b0;
    end else begin
      ev_rsp_reg  <= rsp_valid && rsp_completes;
      ev_link_reg <= new_valid && split_busy;
    end
  end

  always @(posedge clk) begin
    ev_rsp_idx_reg    <= rsp_piece;
    ev_link_idx_reg   <= split_prev;
    ev_link_burst_reg <= split_burst;
  end

  // ==========================================================================
  // Control state
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid_reg    <= {PIECES{1'b0}};
      p_has_next_reg <= {PIECES{1'b0}};
      p_complete_reg <= {PIECES{1'b0}};
      p_head_reg     <= {PIECES{1'b0}};
    end else begin
      // Piece creation
      if (new_valid) begin
        p_valid_reg[new_idx]    <= 1'b1;
        p_has_next_reg[new_idx] <= 1'b0;
        p_complete_reg[new_idx] <= 1'b0;
        p_head_reg[new_idx]     <= !split_busy;
        if (split_busy) begin
          p_has_next_reg[split_prev] <= 1'b1;
        end
      end

      // Data complete
      if (rsp_valid && rsp_completes) begin
        p_complete_reg[rsp_piece] <= 1'b1;
      end

      // Piece sent out
      if (piece_end) begin
        p_valid_reg[out_piece] <= 1'b0;
        p_head_reg[out_piece]  <= 1'b0;
      end
      if (piece_end && !burst_end) begin
        p_head_reg[out_next] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Table payloads
  // ==========================================================================
  always @(posedge clk) begin
    if (new_valid) begin
      p_final_reg[new_idx] <= new_final;
      p_burst_reg[new_idx] <= new_burst;
      p_first_reg[new_idx] <= new_first;
      p_last_reg[new_idx]  <= new_last;
      p_rcvd_reg[new_idx]  <= 3'd0;
    end
    if (rsp_valid) begin
      p_rcvd_reg[rsp_piece] <= p_rcvd_reg[rsp_piece] + 3'd1;
    end

    if (apply) begin
      p_slots_reg[apply_idx] <= apply_slots;
    end
    if (link_valid) begin
      p_lnext_reg[link_idx]  <= new_idx;
      p_lburst_reg[link_idx] <= new_burst;
      p_lneed_reg[link_idx]  <= new_need;
    end
  end

endmodule
