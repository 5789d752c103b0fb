// ============================================================================
// gk_fill_search.v : busy ways of a searched set
// ============================================================================
`include "gk_defs.vh"

module gk_fill_search #(
    parameter BANKS = `GK_BANKS,
    parameter SET_W = `GK_SET_W,
    parameter WAYS  = `GK_WAYS,
    parameter WAY_W = `GK_WAY_W,
    parameter BUFS  = 1 << `GK_FILL_BUF_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Buffer table
    // ------------------------------------------------------------------------
    input wire [             BUFS-1:0] busy,
    input wire [             BUFS-1:0] wb,
    input wire [             BUFS-1:0] acked,
    input wire [             BUFS-1:0] fix_pend,
    input wire [ BUFS*`GK_FE_OP_W-1:0] buf_op,
    input wire [             BUFS-1:0] buf_nt,
    input wire [       BUFS*WAY_W-1:0] buf_way,
    input wire [BUFS*`GK_SSADDR_W-1:0] buf_ssaddr,

    // ------------------------------------------------------------------------
    // Search and the other holders of busy ways
    // ------------------------------------------------------------------------
    input  wire [          BANKS-1:0] fsrch_valid,
    input  wire [    BANKS*SET_W-1:0] fsrch_set,
    input  wire [BANKS*`GK_SUB_W-1:0] fsrch_sub,
    input  wire [     BANKS*WAYS-1:0] slot_busy_ways,
    input  wire [     BANKS*WAYS-1:0] slot_busy_sub,
    input  wire [     BANKS*WAYS-1:0] queue_busy_ways,
    input  wire [     BANKS*WAYS-1:0] queue_busy_sub,
    input  wire [     BANKS*WAYS-1:0] queue_wait_ways,
    input  wire [     BANKS*WAYS-1:0] pend_busy_ways,
    input  wire [     BANKS*WAYS-1:0] pend_busy_sub,
    output wire [     BANKS*WAYS-1:0] fsrch_busy_ways,
    output wire [     BANKS*WAYS-1:0] fsrch_busy_sub,
    output wire [     BANKS*WAYS-1:0] fsrch_wait_ways
);

  localparam SUB_W = `GK_SUB_W;
  localparam SSADDR_W = `GK_SSADDR_W;

  integer bank;
  integer buffer;

  wire [SSADDR_W-1:0] ssaddr_of[0:BUFS-1];
  wire [   WAY_W-1:0] way_of   [0:BUFS-1];

  genvar gbuf;
  generate
    for (gbuf = 0; gbuf < BUFS; gbuf = gbuf + 1) begin : g_field
      assign ssaddr_of[gbuf] = buf_ssaddr[gbuf*SSADDR_W+:SSADDR_W];
      assign way_of[gbuf]    = buf_way[gbuf*WAY_W+:WAY_W];
    end
  endgenerate

  // ==========================================================================
  // Record search
  // ==========================================================================
  // A buffer of an NT buffer op holds no near location. A bank searches
  // only sets of its own, so each buffer is compared with the search of its
  // set's bank alone.
  reg [BANKS*WAYS-1:0] buf_busy_ways;
  reg [BANKS*WAYS-1:0] buf_busy_sub;
  reg [      WAYS-1:0] buf_way_bit;
  reg [`GK_BANK_W-1:0] buf_bank;
  reg                  buf_hit;
  reg                  buf_sub_hit;
  reg [BANKS*WAYS-1:0] busy_ways_reg;
  reg [BANKS*WAYS-1:0] busy_sub_reg;
  reg [BANKS*WAYS-1:0] wait_ways_reg;
  always @(*) begin
    buf_busy_ways = {BANKS * WAYS{1'b0}};
    buf_busy_sub  = {BANKS * WAYS{1'b0}};
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      buf_bank = ssaddr_of[buffer][SUB_W+:`GK_BANK_W];
      buf_way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << way_of[buffer];
      buf_hit = busy[buffer] && !wb[buffer] && (!acked[buffer] || fix_pend[buffer]) &&
          (buf_op[buffer*`GK_FE_OP_W+:`GK_FE_OP_W] != `GK_FE_WRITE_AROUND) && !buf_nt[buffer] &&
          (ssaddr_of[buffer][SUB_W+:SET_W] == fsrch_set[buf_bank*SET_W+:SET_W]);
      buf_sub_hit = buf_hit && (ssaddr_of[buffer][SUB_W-1:0] == fsrch_sub[buf_bank*SUB_W+:SUB_W]);
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (buf_bank == bank[`GK_BANK_W-1:0]) begin
          if (buf_hit) begin
            buf_busy_ways[bank*WAYS+:WAYS] = buf_busy_ways[bank*WAYS+:WAYS] | buf_way_bit;
          end
          if (buf_sub_hit) begin
            buf_busy_sub[bank*WAYS+:WAYS] = buf_busy_sub[bank*WAYS+:WAYS] | buf_way_bit;
          end
        end
      end
    end
  end

  // Wait ways: main-array fills still queued or waiting for far issue
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_ways_reg <= {BANKS * WAYS{1'b0}};
      busy_sub_reg  <= {BANKS * WAYS{1'b0}};
      wait_ways_reg <= {BANKS * WAYS{1'b0}};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (fsrch_valid[bank]) begin
          busy_ways_reg[bank*WAYS+:WAYS] <= buf_busy_ways[bank*WAYS+:WAYS] |
              slot_busy_ways[bank*WAYS+:WAYS] | queue_busy_ways[bank*WAYS+:WAYS] |
              pend_busy_ways[bank*WAYS+:WAYS];
          busy_sub_reg[bank*WAYS+:WAYS] <= buf_busy_sub[bank*WAYS+:WAYS] |
              slot_busy_sub[bank*WAYS+:WAYS] | queue_busy_sub[bank*WAYS+:WAYS] |
              pend_busy_sub[bank*WAYS+:WAYS];
          wait_ways_reg[bank*WAYS+:WAYS] <= queue_wait_ways[bank*WAYS+:WAYS] |
              pend_busy_ways[bank*WAYS+:WAYS];
        end
      end
    end
  end

  assign fsrch_busy_ways = busy_ways_reg;
  assign fsrch_busy_sub  = busy_sub_reg;
  assign fsrch_wait_ways = wait_ways_reg;

endmodule
