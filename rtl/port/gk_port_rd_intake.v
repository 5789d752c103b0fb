// ============================================================================
// gk_port_rd_intake.v : AR intake queue and burst split
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_intake #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter BURSTS   = 48,
    parameter BURST_W  = 6,
    parameter PIECE_W  = 6,
    parameter BEATS_W  = 9
) (
    input wire clk,
    input wire rst_n,
    input wire init_busy,

    // ------------------------------------------------------------------------
    // AXI4 AR
    // ------------------------------------------------------------------------
    input  wire                  s_arvalid,
    output wire                  s_arready,
    input  wire [  `GK_ID_W-1:0] s_arid,
    input  wire [`GK_ADDR_W-1:0] s_araddr,
    input  wire [           7:0] s_arlen,
    input  wire [           2:0] s_arsize,
    input  wire [           1:0] s_arburst,
    input  wire [`GK_PART_W-1:0] s_aruser,

    // ------------------------------------------------------------------------
    // Free table entries
    // ------------------------------------------------------------------------
    input  wire [      BURSTS-1:0] burst_valid,
    input  wire [(1<<PIECE_W)-1:0] piece_valid,
    output wire [     BURST_W-1:0] burst_free_idx,
    output wire [     PIECE_W-1:0] piece_free_idx,

    // ------------------------------------------------------------------------
    // Head AR and the piece split from it
    // ------------------------------------------------------------------------
    output wire                    ar_valid,
    output wire [    `GK_ID_W-1:0] ar_id,
    output wire [             7:0] ar_len,
    output wire [             2:0] ar_size,
    output wire [  `GK_PART_W-1:0] ar_part,
    output wire                    err_start,
    output wire                    split_start,
    output wire                    split_fire,
    output wire                    split_last,
    output wire                    split_busy,
    output wire [     BURST_W-1:0] split_burst,
    output wire [     PIECE_W-1:0] split_prev,
    output wire [     BURST_W-1:0] piece_burst,
    output wire [`GK_SSADDR_W-1:0] piece_ssaddr,
    output wire [  `GK_BEAT_W-1:0] piece_first,
    output wire [  `GK_BEAT_W-1:0] piece_last,
    output wire [     BEATS_W-1:0] piece_beats,
    output wire [             7:0] piece_start,
    output wire                    piece_fixed
);

  localparam AR_W = `GK_ID_W + `GK_ADDR_W + 8 + 3 + 2 + `GK_PART_W;
  localparam [`GK_PART_W:0] NUM_PART_V = NUM_PART;

  // ==========================================================================
  // Free burst and piece entries
  // ==========================================================================
  wire burst_free_valid;
  wire piece_free_valid;

  gk_prio_enc #(
      .N    (BURSTS),
      .IDX_W(BURST_W)
  ) u_burst_free (
      .in   (~burst_valid),
      .valid(burst_free_valid),
      .idx  (burst_free_idx)
  );

  gk_prio_enc #(
      .N    (1 << PIECE_W),
      .IDX_W(PIECE_W)
  ) u_piece_free (
      .in   (~piece_valid),
      .valid(piece_free_valid),
      .idx  (piece_free_idx)
  );

  // ==========================================================================
  // AR queue
  // ==========================================================================
  wire                  ar_pop;
  wire                  ar_in_ready;
  wire                  ar_fifo_valid;
  wire [      AR_W-1:0] ar_fifo_data;
  wire                  ar_bypass;
  wire                  ar_taken;
  wire [      AR_W-1:0] ar_data;
  wire [`GK_ADDR_W-1:0] ar_addr;
  wire [           1:0] ar_burst;

  // An AR that finds the queue empty is split in its handshake cycle, which
  // the read-hit budget needs. It is queued unless that cycle finishes it.
  assign s_arready = ar_in_ready && !init_busy;
  assign ar_bypass = !ar_fifo_valid;
  assign ar_taken = s_arvalid && s_arready;
  assign ar_valid = ar_fifo_valid || ar_taken;
  assign ar_data   = ar_fifo_valid ? ar_fifo_data
                                   : {s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_aruser};

  gk_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_taken && !(ar_bypass && ar_pop)),
      .in_ready (ar_in_ready),
      .in_data  ({s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_aruser}),
      .out_valid(ar_fifo_valid),
      .out_ready(ar_pop && !ar_bypass),
      .out_data (ar_fifo_data),
      .count    ()
  );

  assign {ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_part} = ar_data;

  // ==========================================================================
  // Split
  // ==========================================================================
  // One piece per cycle. A piece ends at a subsector boundary or where a
  // WRAP burst wraps, so addresses inside a piece only increase.
  //
  // The first piece is split from the AR port in its handshake cycle, so the
  // beat size is used only in masks and in one shift ahead of a compare or
  // an add. These forms hold for the AXI bursts that the port accepts: a
  // WRAP burst is aligned to its size, and its length minus one is a mask.
  reg                split_busy_reg;
  reg  [BURST_W-1:0] split_burst_reg;
  reg  [PIECE_W-1:0] split_prev_reg;
  reg  [       11:0] split_off_reg;
  reg  [BEATS_W-1:0] split_left_reg;

  wire               ar_err;
  wire               piece_wrap;
  wire [       11:0] cur_off;
  wire [BEATS_W-1:0] cur_left;
  wire [        7:0] left_less;
  wire [        7:0] size_mask;
  wire [       11:0] wrap_mask;
  wire [       11:0] end_mask;
  wire [        7:0] span_less;
  wire [        7:0] piece_last_off;
  wire [        1:0] end_beat;
  wire [       11:0] next_sub;
  wire [       11:0] next_off;

  assign ar_err = ({1'b0, ar_part} >= NUM_PART_V);
  assign piece_burst = split_busy ? split_burst : burst_free_idx;
  assign piece_fixed = (ar_burst == `GK_BURST_FIXED);
  assign piece_wrap = (ar_burst == `GK_BURST_WRAP);
  assign cur_off = split_busy ? split_off_reg : ar_addr[11:0];
  assign cur_left = split_busy ? split_left_reg : {1'b0, ar_len} + 1'b1;
  assign left_less = split_busy ? split_left_reg[7:0] - 8'd1 : ar_len;

  // Byte masks of the beat and of the window that ends the piece
  assign size_mask = ~(8'hFF << ar_size);
  assign wrap_mask = ({4'd0, ar_len} << ar_size) | {4'd0, size_mask};
  assign end_mask = piece_wrap ? wrap_mask : 12'hFFF;

  // Beats to the end of the window, less one
  assign span_less = ((~cur_off[7:0]) >> ar_size) & (piece_wrap ? ar_len : 8'hFF);

  // Piece length and last beat
  assign split_last = piece_fixed || (span_less >= left_less);
  assign piece_beats = split_last ? cur_left : {1'b0, span_less} + 1'b1;
  assign piece_last_off = (cur_off[7:0] & ~size_mask) + (left_less << ar_size);
  assign end_beat = cur_off[7:6] | end_mask[7:6];

  // Next piece starts at the next subsector, or at the window base on a wrap
  assign next_sub = {cur_off[11:8] + 4'd1, 8'd0};
  assign next_off = (cur_off & ~end_mask) | (next_sub & end_mask);

  assign piece_first = cur_off[7:6];
  assign piece_last = piece_fixed ? cur_off[7:6] : split_last ? piece_last_off[7:6] : end_beat;
  assign piece_start = cur_off[7:0];
  assign piece_ssaddr = {ar_addr[`GK_ADDR_W-1:12], cur_off[11:8]};

  // A burst needs a table entry to start, and every piece needs a piece entry
  assign err_start = ar_valid && !split_busy && ar_err && burst_free_valid;
  assign split_start = ar_valid && !split_busy && !ar_err && burst_free_valid && piece_free_valid;
  assign split_fire = (split_busy && piece_free_valid) || split_start;
  assign ar_pop = err_start || (split_fire && split_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      split_busy_reg <= 1'b0;
    end else if (split_fire) begin
      split_busy_reg <= !split_last;
    end
  end

  always @(posedge clk) begin
    if (split_fire) begin
      split_burst_reg <= piece_burst;
      split_off_reg   <= next_off;
      split_left_reg  <= {1'b0, left_less - span_less};
      split_prev_reg  <= piece_free_idx;
    end
  end

  assign split_busy  = split_busy_reg;
  assign split_burst = split_burst_reg;
  assign split_prev  = split_prev_reg;

endmodule
