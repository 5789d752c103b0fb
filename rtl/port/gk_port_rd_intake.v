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
    output reg  [     BEATS_W-1:0] piece_beats,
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
  reg                split_busy_reg;
  reg  [BURST_W-1:0] split_burst_reg;
  reg  [PIECE_W-1:0] split_prev_reg;
  reg  [       11:0] split_off_reg;
  reg  [BEATS_W-1:0] split_left_reg;

  wire               ar_err;
  wire [       11:0] cur_off;
  wire [BEATS_W-1:0] cur_left;
  wire [       11:0] size_bytes;
  wire [       11:0] off_aligned;
  wire [       12:0] wrap_bytes;
  wire [       11:0] wrap_base;
  wire [       12:0] to_sub_end;
  wire [       12:0] to_wrap_end;
  wire [        7:0] piece_last_off;
  wire [       12:0] next_off_raw;
  wire [       11:0] next_off;

  assign ar_err      = ({1'b0, ar_part} >= NUM_PART_V);
  assign piece_burst = split_busy ? split_burst : burst_free_idx;
  assign cur_off     = split_busy ? split_off_reg : ar_addr[11:0];
  assign cur_left    = split_busy ? split_left_reg : {1'b0, ar_len} + 1'b1;
  assign size_bytes  = 12'd1 << ar_size;
  assign off_aligned = cur_off & ~(size_bytes - 12'd1);
  assign wrap_bytes  = ({5'd0, ar_len} + 13'd1) << ar_size;
  assign wrap_base   = cur_off & ~(wrap_bytes[11:0] - 12'd1);
  assign to_sub_end  = 13'd256 - {5'd0, off_aligned[7:0]};
  assign to_wrap_end = {1'b0, wrap_base} + wrap_bytes - {1'b0, off_aligned};
  assign piece_fixed = (ar_burst == `GK_BURST_FIXED);

  always @(*) begin
    if (piece_fixed) begin
      piece_beats = cur_left;
    end else if (ar_burst == `GK_BURST_WRAP && to_wrap_end < to_sub_end) begin
      piece_beats = to_wrap_end[BEATS_W-1:0] >> ar_size;
    end else begin
      piece_beats = to_sub_end[BEATS_W-1:0] >> ar_size;
    end
    if (piece_beats > cur_left) begin
      piece_beats = cur_left;
    end
  end

  assign piece_last_off = piece_fixed ? cur_off[7:0]
                                      : off_aligned[7:0] + ((piece_beats[7:0] - 8'd1) << ar_size);
  assign next_off_raw = {1'b0, off_aligned} + ({4'd0, piece_beats} << ar_size);
  assign next_off = (ar_burst == `GK_BURST_WRAP && next_off_raw == {1'b0, wrap_base} + wrap_bytes)
                    ? wrap_base : next_off_raw[11:0];

  assign piece_first = cur_off[7:6];
  assign piece_last = piece_last_off[7:6];
  assign piece_start = cur_off[7:0];
  assign piece_ssaddr = {ar_addr[`GK_ADDR_W-1:12], cur_off[11:8]};

  // A burst needs a table entry to start, and every piece needs a piece entry
  assign err_start = ar_valid && !split_busy && ar_err && burst_free_valid;
  assign split_start = ar_valid && !split_busy && !ar_err && burst_free_valid && piece_free_valid;
  assign split_fire = (split_busy && piece_free_valid) || split_start;
  assign split_last = (piece_beats == cur_left);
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
      split_left_reg  <= cur_left - piece_beats;
      split_prev_reg  <= piece_free_idx;
    end
  end

  assign split_busy  = split_busy_reg;
  assign split_burst = split_burst_reg;
  assign split_prev  = split_prev_reg;

endmodule
