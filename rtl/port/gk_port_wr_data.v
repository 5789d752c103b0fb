// ============================================================================
// gk_port_wr_data.v : W staging chunk and write data buffer
// ============================================================================
`include "gk_defs.vh"

module gk_port_wr_data #(
    parameter SLOTS  = 32,
    parameter SLOT_W = 5
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Accepted W beat
    // ------------------------------------------------------------------------
    input wire                     beat_fire,
    input wire                     aw_err,
    input wire                     piece_new,
    input wire                     piece_end,
    input wire [       SLOT_W-1:0] free_slot,
    input wire [       SLOT_W-1:0] beat_slot,
    input wire [              2:0] beat_chunk,
    input wire [`GK_SP_DATA_W-1:0] s_wdata,
    input wire [`GK_SP_STRB_W-1:0] s_wstrb,

    // ------------------------------------------------------------------------
    // Finished pieces and the offered piece
    // ------------------------------------------------------------------------
    output wire              staging_valid,
    output wire              piece_done,
    output wire [SLOT_W-1:0] done_slot,
    input  wire [SLOT_W-1:0] send_idx,
    input  wire              send_queued,
    output wire              send_full,

    // ------------------------------------------------------------------------
    // Write data buffer read port
    // ------------------------------------------------------------------------
    input  wire                      wdb_rd_valid,
    input  wire [`GK_PORT_TAG_W-1:0] wdb_rd_tag,
    input  wire [    `GK_BEAT_W-1:0] wdb_rd_beat,
    output wire [ `GK_MP_DATA_W-1:0] wdb_rd_data,
    output wire [ `GK_MP_STRB_W-1:0] wdb_rd_strb
);

  localparam ROWS = SLOTS * 4;
  localparam ROW_W = SLOT_W + 2;
  localparam HALF_W = `GK_SP_DATA_W;
  localparam HALF_STRB_W = `GK_SP_STRB_W;

  reg  [            7:0] p_written_reg[0:SLOTS-1];
  reg  [            7:0] p_full_reg   [0:SLOTS-1];

  // ========================================================================
  // Staging chunk and buffer writes
  // ========================================================================
  reg                    st_valid_reg;
  reg                    st_end_reg;
  reg  [     SLOT_W-1:0] st_slot_reg;
  reg  [            2:0] st_chunk_reg;
  reg  [     HALF_W-1:0] st_data_reg;
  reg  [HALF_STRB_W-1:0] st_strb_reg;
  wire                   st_merge;
  wire                   st_flush;
  wire [     HALF_W-1:0] strb_bits;

  genvar lane;
  generate
    for (lane = 0; lane < HALF_STRB_W; lane = lane + 1) begin : g_lane
      assign strb_bits[lane*8+:8] = {8{s_wstrb[lane]}};
    end
  endgenerate

  assign st_merge   = beat_fire && !aw_err && st_valid_reg && !st_end_reg
                        && (st_slot_reg == beat_slot) && (st_chunk_reg == beat_chunk);
  assign st_flush = st_valid_reg && (st_end_reg || (beat_fire && !st_merge));
  assign piece_done = st_flush && st_end_reg;
  assign done_slot = st_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid_reg <= 1'b0;
      st_end_reg   <= 1'b0;
    end else if (beat_fire && !aw_err) begin
      st_valid_reg <= 1'b1;
      st_end_reg   <= piece_end;
    end else if (st_flush) begin
      st_valid_reg <= 1'b0;
      st_end_reg   <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_fire && !aw_err) begin
      st_slot_reg  <= beat_slot;
      st_chunk_reg <= beat_chunk;
      if (st_merge) begin
        st_data_reg <= (s_wdata & strb_bits) | (st_data_reg & ~strb_bits);
        st_strb_reg <= st_strb_reg | s_wstrb;
      end else begin
        st_data_reg <= s_wdata & strb_bits;
        st_strb_reg <= s_wstrb;
      end
    end
  end

  // Even chunks fill the low half of a 64-byte row, odd chunks the high half
  wire [      ROW_W-1:0] flush_row;
  wire [      ROW_W-1:0] rd_row;
  wire [     HALF_W-1:0] rd_data_low;
  wire [     HALF_W-1:0] rd_data_high;
  wire [HALF_STRB_W-1:0] rd_strb_low;
  wire [HALF_STRB_W-1:0] rd_strb_high;
  reg  [            1:0] rd_written_reg;

  assign flush_row = {st_slot_reg, st_chunk_reg[2:1]};
  assign rd_row    = {wdb_rd_tag[SLOT_W-1:0], wdb_rd_beat};

  // The strobes share the data row, so the buffer needs no RAM of its own
  // for them. Two strobe arrays of exactly 4,096 bits would stay in flops.
  gk_ram_1r1w #(
      .WIDTH (HALF_W + HALF_STRB_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_data_low (
      .clk  (clk),
      .re   (wdb_rd_valid),
      .raddr(rd_row),
      .rdata({rd_strb_low, rd_data_low}),
      .we   (st_flush && !st_chunk_reg[0]),
      .waddr(flush_row),
      .wdata({st_strb_reg, st_data_reg})
  );

  gk_ram_1r1w #(
      .WIDTH (HALF_W + HALF_STRB_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_data_high (
      .clk  (clk),
      .re   (wdb_rd_valid),
      .raddr(rd_row),
      .rdata({rd_strb_high, rd_data_high}),
      .we   (st_flush && st_chunk_reg[0]),
      .waddr(flush_row),
      .wdata({st_strb_reg, st_data_reg})
  );

  // Chunks that were never written read as strobe zero
  always @(posedge clk) begin
    if (wdb_rd_valid) begin
      rd_written_reg <= {
        p_written_reg[wdb_rd_tag[SLOT_W-1:0]][{wdb_rd_beat, 1'b1}],
        p_written_reg[wdb_rd_tag[SLOT_W-1:0]][{wdb_rd_beat, 1'b0}]
      };
    end
  end

  assign wdb_rd_data = {rd_data_high, rd_data_low};
  assign wdb_rd_strb = {
    rd_strb_high & {HALF_STRB_W{rd_written_reg[1]}}, rd_strb_low & {HALF_STRB_W{rd_written_reg[0]}}
  };

  // ========================================================================
  // Written and full chunks per piece
  // ========================================================================
  always @(posedge clk) begin
    if (beat_fire && !aw_err && piece_new) begin
      p_written_reg[free_slot] <= 8'd0;
      p_full_reg[free_slot]    <= 8'd0;
    end
    if (st_flush) begin
      p_written_reg[st_slot_reg][st_chunk_reg] <= 1'b1;
      p_full_reg[st_slot_reg][st_chunk_reg]    <= &st_strb_reg;
    end
  end

  // A piece whose last chunk is flushed in this cycle is offered with that
  // chunk's full bit taken from the staging register
  wire [7:0] offer_full = p_full_reg[send_idx]
                            | ((send_queued || !(&st_strb_reg)) ? 8'd0 : (8'd1 << st_chunk_reg));

  assign send_full     = &offer_full;
  assign staging_valid = st_valid_reg;

endmodule
