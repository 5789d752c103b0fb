// ============================================================================
// gk_regs_counters.v : per-partition live counters and snapshot copy
// ============================================================================
`include "gk_defs.vh"

module gk_regs_counters #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter BANKS    = `GK_BANKS,
    parameter OCC_W    = `GK_OCC_W,
    parameter SEL_W    = $clog2(NUM_PART)
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Snapshot control
    // ------------------------------------------------------------------------
    input wire take,
    input wire clear,

    // ------------------------------------------------------------------------
    // Events
    // ------------------------------------------------------------------------
    input wire [              BANKS-1:0] mon_valid,
    input wire [   BANKS*`GK_PART_W-1:0] mon_part,
    input wire [              BANKS-1:0] mon_hit,
    input wire [              BANKS-1:0] mon_miss,
    input wire [              BANKS-1:0] mon_vsub_inc,
    input wire [   BANKS*`GK_PART_W-1:0] mon_vsub_inc_part,
    input wire [              BANKS-1:0] mon_vsub_dec,
    input wire [   BANKS*`GK_PART_W-1:0] mon_vsub_dec_part,
    input wire [BANKS*(`GK_SUB_W+1)-1:0] mon_vsub_dec_count,
    input wire [              BANKS-1:0] mon_ecc_dec,
    input wire [   BANKS*`GK_PART_W-1:0] mon_ecc_dec_part,
    input wire [BANKS*(`GK_SUB_W+1)-1:0] mon_ecc_dec_count,
    input wire                           mon_far_rd_valid,
    input wire [         `GK_PART_W-1:0] mon_far_rd_part,
    input wire                           mon_far_wr_valid,
    input wire [         `GK_PART_W-1:0] mon_far_wr_part,
    input wire [     NUM_PART*OCC_W-1:0] occupancy,

    // ------------------------------------------------------------------------
    // Snapshot read port
    // ------------------------------------------------------------------------
    input  wire [     SEL_W-1:0] read_part,
    input  wire [           3:0] read_word,
    output reg  [`GK_APB_DW-1:0] read_data
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam EVENT_W = 48;
  localparam VSUB_W = OCC_W + `GK_SUB_W;
  localparam COUNT_W = $clog2(BANKS + 1);
  localparam DROP_W = $clog2(2 * BANKS * `GK_SUBS + 1);

  // ==========================================================================
  // Snapshot copy
  // ==========================================================================
  reg [EVENT_W-1:0] snap_hits_reg     [0:NUM_PART-1];
  reg [EVENT_W-1:0] snap_misses_reg   [0:NUM_PART-1];
  reg [EVENT_W-1:0] snap_far_rd_reg   [0:NUM_PART-1];
  reg [EVENT_W-1:0] snap_far_wr_reg   [0:NUM_PART-1];
  reg [  OCC_W-1:0] snap_occupancy_reg[0:NUM_PART-1];
  reg [ VSUB_W-1:0] snap_vsubs_reg    [0:NUM_PART-1];

  // ==========================================================================
  // Live counters
  // ==========================================================================
  genvar part;
  generate
    for (part = 0; part < NUM_PART; part = part + 1) begin : g_part
      reg [EVENT_W-1:0] hits_reg;
      reg [EVENT_W-1:0] misses_reg;
      reg [EVENT_W-1:0] far_rd_reg;
      reg [EVENT_W-1:0] far_wr_reg;
      reg [VSUB_W-1:0] vsubs_reg;

      reg [COUNT_W-1:0] hit_count;
      reg [COUNT_W-1:0] miss_count;
      reg [COUNT_W-1:0] vsub_gain;
      reg [DROP_W-1:0] vsub_loss;

      // Events of this partition from every bank
      integer bank;
      always @(*) begin
        hit_count  = {COUNT_W{1'b0}};
        miss_count = {COUNT_W{1'b0}};
        vsub_gain  = {COUNT_W{1'b0}};
        vsub_loss  = {DROP_W{1'b0}};
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
          if (mon_part[bank*`GK_PART_W+:`GK_PART_W] == part) begin
            hit_count  = hit_count + {{(COUNT_W - 1) {1'b0}}, mon_valid[bank] && mon_hit[bank]};
            miss_count = miss_count + {{(COUNT_W - 1) {1'b0}}, mon_valid[bank] && mon_miss[bank]};
          end
          if (mon_vsub_inc_part[bank*`GK_PART_W+:`GK_PART_W] == part) begin
            vsub_gain = vsub_gain + {{(COUNT_W - 1) {1'b0}}, mon_valid[bank] && mon_vsub_inc[bank]};
          end
          if (mon_vsub_dec[bank] && mon_vsub_dec_part[bank*`GK_PART_W+:`GK_PART_W] == part) begin
            vsub_loss = vsub_loss + {{(DROP_W - `GK_SUB_W - 1) {1'b0}},
                                     mon_vsub_dec_count[bank*(`GK_SUB_W+1)+:`GK_SUB_W+1]};
          end
          if (mon_ecc_dec[bank] && mon_ecc_dec_part[bank*`GK_PART_W+:`GK_PART_W] == part) begin
            vsub_loss = vsub_loss + {{(DROP_W - `GK_SUB_W - 1) {1'b0}},
                                     mon_ecc_dec_count[bank*(`GK_SUB_W+1)+:`GK_SUB_W+1]};
          end
        end
      end

      wire far_rd = mon_far_rd_valid && (mon_far_rd_part == part);
      wire far_wr = mon_far_wr_valid && (mon_far_wr_part == part);

      // A clear in the same cycle as an event keeps the event
      always @(posedge clk) begin
        if (!rst_n) begin
          hits_reg   <= {EVENT_W{1'b0}};
          misses_reg <= {EVENT_W{1'b0}};
          far_rd_reg <= {EVENT_W{1'b0}};
          far_wr_reg <= {EVENT_W{1'b0}};
          vsubs_reg  <= {VSUB_W{1'b0}};
        end else begin
          hits_reg <= (clear ? {EVENT_W{1'b0}} : hits_reg) +
              {{(EVENT_W - COUNT_W) {1'b0}}, hit_count};
          misses_reg <= (clear ? {EVENT_W{1'b0}} : misses_reg) +
              {{(EVENT_W - COUNT_W) {1'b0}}, miss_count};
          far_rd_reg <= (clear ? {EVENT_W{1'b0}} : far_rd_reg) +
              {{(EVENT_W - 7) {1'b0}}, far_rd, 6'd0};
          far_wr_reg <= (clear ? {EVENT_W{1'b0}} : far_wr_reg) +
              {{(EVENT_W - 7) {1'b0}}, far_wr, 6'd0};
          vsubs_reg <= vsubs_reg + {{(VSUB_W - COUNT_W) {1'b0}}, vsub_gain} -
              {{(VSUB_W - DROP_W) {1'b0}}, vsub_loss};
        end
      end

      // Snapshot of the values before this cycle's events
      always @(posedge clk) begin
        if (!rst_n) begin
          snap_hits_reg[part]      <= {EVENT_W{1'b0}};
          snap_misses_reg[part]    <= {EVENT_W{1'b0}};
          snap_far_rd_reg[part]    <= {EVENT_W{1'b0}};
          snap_far_wr_reg[part]    <= {EVENT_W{1'b0}};
          snap_occupancy_reg[part] <= {OCC_W{1'b0}};
          snap_vsubs_reg[part]     <= {VSUB_W{1'b0}};
        end else if (take) begin
          snap_hits_reg[part]      <= hits_reg;
          snap_misses_reg[part]    <= misses_reg;
          snap_far_rd_reg[part]    <= far_rd_reg;
          snap_far_wr_reg[part]    <= far_wr_reg;
          snap_occupancy_reg[part] <= occupancy[part*OCC_W+:OCC_W];
          snap_vsubs_reg[part]     <= vsubs_reg;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Read port
  // ==========================================================================
  always @(*) begin
    read_data = {`GK_APB_DW{1'b0}};
    case (read_word)
      4'd0: read_data = snap_hits_reg[read_part][31:0];
      4'd1: read_data[15:0] = snap_hits_reg[read_part][47:32];
      4'd2: read_data = snap_misses_reg[read_part][31:0];
      4'd3: read_data[15:0] = snap_misses_reg[read_part][47:32];
      4'd4: read_data = snap_far_rd_reg[read_part][31:0];
      4'd5: read_data[15:0] = snap_far_rd_reg[read_part][47:32];
      4'd6: read_data = snap_far_wr_reg[read_part][31:0];
      4'd7: read_data[15:0] = snap_far_wr_reg[read_part][47:32];
      4'd8: read_data[OCC_W-1:0] = snap_occupancy_reg[read_part];
      4'd9: read_data[VSUB_W-1:0] = snap_vsubs_reg[read_part];
      default: read_data = {`GK_APB_DW{1'b0}};
    endcase
  end

endmodule
