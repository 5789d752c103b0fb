// ============================================================================
// gk_regs_errors.v : tag error log, set poison clear and interrupt
// ============================================================================
`include "gk_defs.vh"

module gk_regs_errors #(
    parameter NUM_SP = `GK_NUM_SP,
    parameter NUM_NP = `GK_NUM_NP,
    parameter WAY_W  = `GK_WAY_W,
    parameter SET_W  = `GK_SET_W,
    parameter BANKS  = `GK_BANKS,
    parameter INT_W  = 11
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Register writes
    // ------------------------------------------------------------------------
    input wire             log_clear,
    input wire             ce_clear,
    input wire             poison_write,
    input wire [     12:0] poison_set,
    input wire             status_clear,
    input wire             enable_write,
    input wire [INT_W-1:0] wdata,
    input wire             init_busy,

    // ------------------------------------------------------------------------
    // Tag ECC events and set-poison clear
    // ------------------------------------------------------------------------
    input  wire [               BANKS-1:0] err_valid,
    input  wire [BANKS*`GK_ERR_KIND_W-1:0] err_kind,
    input  wire [         BANKS*SET_W-1:0] err_set,
    input  wire [         BANKS*WAY_W-1:0] err_way,
    output wire                            spclr_valid,
    output wire [               SET_W-1:0] spclr_set,
    input  wire [               BANKS-1:0] spclr_done,
    output wire                            spclr_busy,

    // ------------------------------------------------------------------------
    // Other interrupt events
    // ------------------------------------------------------------------------
    input wire              far_rd_err,
    input wire              far_wr_err,
    input wire [NUM_NP-1:0] near_rd_err,
    input wire [NUM_NP-1:0] near_wr_err,
    input wire [NUM_SP-1:0] part_err,
    input wire              maint_done,
    input wire              maint_reject,
    input wire              commit_done,
    input wire              commit_reject,

    // ------------------------------------------------------------------------
    // Register contents and interrupt
    // ------------------------------------------------------------------------
    output wire                      log_valid,
    output wire                      log_overflow,
    output wire [`GK_ERR_KIND_W-1:0] log_type,
    output wire [         WAY_W-1:0] log_way,
    output wire [         SET_W-1:0] log_set,
    output wire [              15:0] ce_count,
    output wire [         INT_W-1:0] int_status,
    output wire [         INT_W-1:0] int_enable,
    output wire                      irq
);

  // ==========================================================================
  // Interrupt bits
  // ==========================================================================
  localparam INT_TAG_UE = 0;
  localparam INT_TAG_CE = 1;
  localparam INT_FAR_RD_ERR = 2;
  localparam INT_FAR_WR_ERR = 3;
  localparam INT_NEAR_RD_ERR = 4;
  localparam INT_NEAR_WR_ERR = 5;
  localparam INT_PART_ERR = 6;
  localparam INT_MAINT_DONE = 7;
  localparam INT_MAINT_REJECT = 8;
  localparam INT_COMMIT_DONE = 9;
  localparam INT_COMMIT_REJECT = 10;
  localparam [INT_W-1:0] INT_ENABLE_RESET = 11'h07D;

  localparam integer SETS = 1 << SET_W;
  localparam [13:0] SETS_LIMIT = SETS[13:0];

  // ==========================================================================
  // Tag error log and corrected count
  // ==========================================================================
  localparam CE_W = 16;
  localparam CE_SUM_W = CE_W + 1;
  localparam BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam [CE_W-1:0] CE_MAX = {CE_W{1'b1}};

  reg [BANKS-1:0] uncorrectable;
  reg [BANKS-1:0] corrected;
  reg [CE_SUM_W-1:0] corrected_count;
  integer bank;

  always @(*) begin
    corrected_count = {CE_SUM_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      uncorrectable[bank] = err_valid[bank] &&
          (err_kind[bank*`GK_ERR_KIND_W+:`GK_ERR_KIND_W] != {`GK_ERR_KIND_W{1'b0}});
      corrected[bank] = err_valid[bank] &&
          (err_kind[bank*`GK_ERR_KIND_W+:`GK_ERR_KIND_W] == {`GK_ERR_KIND_W{1'b0}});
      corrected_count = corrected_count + {{(CE_SUM_W - 1) {1'b0}}, corrected[bank]};
    end
  end

  wire ue_found;
  wire [BANK_SEL_W-1:0] ue_bank;

  gk_prio_enc #(
      .N    (BANKS),
      .IDX_W(BANK_SEL_W)
  ) u_ue_first (
      .in   (uncorrectable),
      .valid(ue_found),
      .idx  (ue_bank)
  );

  wire ue_several = (uncorrectable & (uncorrectable - 1'b1)) != {BANKS{1'b0}};

  reg log_valid_reg;
  reg log_overflow_reg;
  reg [`GK_ERR_KIND_W-1:0] log_type_reg;
  reg [WAY_W-1:0] log_way_reg;
  reg [SET_W-1:0] log_set_reg;
  reg [CE_W-1:0] ce_count_reg;

  // An error in the same cycle as a clear is recorded after the clear
  wire log_kept = log_valid_reg && !log_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg    <= 1'b0;
      log_overflow_reg <= 1'b0;
      log_type_reg     <= {`GK_ERR_KIND_W{1'b0}};
      log_way_reg      <= {WAY_W{1'b0}};
      log_set_reg      <= {SET_W{1'b0}};
    end else if (ue_found && log_kept) begin
      log_overflow_reg <= 1'b1;
    end else if (ue_found) begin
      log_valid_reg    <= 1'b1;
      log_overflow_reg <= ue_several;
      log_type_reg     <= err_kind[ue_bank*`GK_ERR_KIND_W+:`GK_ERR_KIND_W];
      log_way_reg      <= err_way[ue_bank*WAY_W+:WAY_W];
      log_set_reg      <= err_set[ue_bank*SET_W+:SET_W];
    end else if (log_clear) begin
      log_valid_reg    <= 1'b0;
      log_overflow_reg <= 1'b0;
      log_type_reg     <= {`GK_ERR_KIND_W{1'b0}};
      log_way_reg      <= {WAY_W{1'b0}};
      log_set_reg      <= {SET_W{1'b0}};
    end
  end

  wire [CE_SUM_W-1:0] ce_sum = {1'b0, ce_clear ? {CE_W{1'b0}} : ce_count_reg} + corrected_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_count_reg <= {CE_W{1'b0}};
    end else begin
      ce_count_reg <= ce_sum[CE_W] ? CE_MAX : ce_sum[CE_W-1:0];
    end
  end

  // ==========================================================================
  // Set poison clear
  // ==========================================================================
  reg spclr_busy_reg;
  reg spclr_valid_reg;
  reg [SET_W-1:0] spclr_set_reg;

  wire poison_accept = poison_write && !spclr_busy_reg && !init_busy && ({1'b0, poison_set} < SETS_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      spclr_busy_reg  <= 1'b0;
      spclr_valid_reg <= 1'b0;
      spclr_set_reg   <= {SET_W{1'b0}};
    end else begin
      spclr_valid_reg <= poison_accept;
      if (poison_accept) begin
        spclr_busy_reg <= 1'b1;
        spclr_set_reg  <= poison_set[SET_W-1:0];
      end else if (|spclr_done) begin
        spclr_busy_reg <= 1'b0;
      end
    end
  end

  assign spclr_valid = spclr_valid_reg;
  assign spclr_set   = spclr_set_reg;
  assign spclr_busy  = spclr_busy_reg;

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  reg [INT_W-1:0] int_status_reg;
  reg [INT_W-1:0] int_enable_reg;
  reg irq_reg;
  reg [INT_W-1:0] int_event;

  always @(*) begin
    int_event = {INT_W{1'b0}};
    int_event[INT_TAG_UE] = ue_found;
    int_event[INT_TAG_CE] = |corrected;
    int_event[INT_FAR_RD_ERR] = far_rd_err;
    int_event[INT_FAR_WR_ERR] = far_wr_err;
    int_event[INT_NEAR_RD_ERR] = |near_rd_err;
    int_event[INT_NEAR_WR_ERR] = |near_wr_err;
    int_event[INT_PART_ERR] = |part_err;
    int_event[INT_MAINT_DONE] = maint_done;
    int_event[INT_MAINT_REJECT] = maint_reject;
    int_event[INT_COMMIT_DONE] = commit_done;
    int_event[INT_COMMIT_REJECT] = commit_reject;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {INT_W{1'b0}};
      int_enable_reg <= INT_ENABLE_RESET;
      irq_reg        <= 1'b0;
    end else begin
      int_status_reg <= (int_status_reg & ~(status_clear ? wdata : {INT_W{1'b0}})) | int_event;
      if (enable_write) begin
        int_enable_reg <= wdata;
      end
      irq_reg <= |(int_status_reg & int_enable_reg);
    end
  end

  assign irq          = irq_reg;
  assign int_status   = int_status_reg;
  assign int_enable   = int_enable_reg;

  assign log_valid    = log_valid_reg;
  assign log_overflow = log_overflow_reg;
  assign log_type     = log_type_reg;
  assign log_way      = log_way_reg;
  assign log_set      = log_set_reg;
  assign ce_count     = ce_count_reg;


endmodule
