// ============================================================================
// gk_tag_front.v : tag bank T1 to T3, RAMs and row write queue
// ============================================================================
`include "gk_defs.vh"

module gk_tag_front #(
    parameter BANK       = 0,
    parameter SET_W      = `GK_SET_W,
    parameter WAYS       = `GK_WAYS,
    parameter TAG_W      = `GK_TAG_W,
    parameter ID_CHK     = 7,
    parameter ST_CHK     = 7,
    parameter INFO_W     = 80,
    parameter I_SSADDR   = 11,
    parameter I_PART     = 51,
    parameter I_INTERNAL = 79
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_busy,

    // ------------------------------------------------------------------------
    // Lookups and poison clears
    // ------------------------------------------------------------------------
    input  wire              lk_valid,
    output wire              lk_ready,
    input  wire [INFO_W-1:0] lk_info,
    input  wire              spclr_valid,
    input  wire [ SET_W-1:0] spclr_set,
    input  wire              mreq_valid,
    output wire              mreq_ready,
    input  wire [INFO_W-1:0] mreq_info,
    input  wire              retry_clear,
    input  wire [ SET_W-1:0] retry_set,
    input  wire              t4_valid,
    input  wire              t5_valid,

    // ------------------------------------------------------------------------
    // Row push from T5, updates from T6
    // ------------------------------------------------------------------------
    input wire                                          push_early,
    input wire                                          push_valid,
    input wire [                  SET_W-`GK_BANK_W-1:0] push_row,
    input wire [WAYS*(TAG_W+`GK_PART_W+2*`GK_SUBS+1):0] push_data,
    input wire                                          update_valid,
    input wire [                  SET_W-`GK_BANK_W-1:0] row_index,
    input wire                                          plru_write,
    input wire [                              WAYS-2:0] plru_data,
    input wire                                          hint_write,
    input wire [                      `GK_SECTOR_W-1:2] hint_sector,
    input wire [                        `GK_PART_W-1:0] hint_part,
    input wire                                          hint_value,
    input wire                                          displace_valid,
    input wire [                      `GK_SECTOR_W-1:2] displace_sector,
    input wire [                        `GK_PART_W-1:0] displace_part,

    // ------------------------------------------------------------------------
    // Room for another displacement
    // ------------------------------------------------------------------------
    output wire displace_ready,

    // ------------------------------------------------------------------------
    // T3 stage
    // ------------------------------------------------------------------------
    output reg                                           t3_valid_reg,
    output reg  [                            INFO_W-1:0] t3_info_reg,
    output wire [WAYS*(TAG_W+`GK_PART_W+2*`GK_SUBS+1):0] t3_row,
    output wire [                           15*WAYS+1:0] t3_err,
    output wire [                              WAYS-2:0] t3_plru,
    output reg                                           t3_hint_reg,

    // ------------------------------------------------------------------------
    // Hint recheck at T5
    // ------------------------------------------------------------------------
    input  wire [`GK_SECTOR_W-1:2] hint_recheck_sector,
    input  wire [  `GK_PART_W-1:0] hint_recheck_part,
    output wire                    hint_recheck_hit,
    output wire                    hint_recheck_nt
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam ROW_W = SET_W - `GK_BANK_W;
  localparam ROWS = 1 << ROW_W;
  localparam ID_W = TAG_W + `GK_PART_W;
  localparam ST_W = 2 * `GK_SUBS + 1;
  localparam DROW_W = WAYS * (ID_W + ST_W) + 1;
  localparam RAW_W = WAYS * (ID_W + 1 + ID_CHK + ST_W + `GK_PART_W + ST_CHK) + 4;
  localparam ERR_W = 15 * WAYS + 2;
  localparam PLRU_W = WAYS - 1;
  localparam WALK_W = (ROW_W > `GK_HINT_SLICE_W) ? ROW_W : `GK_HINT_SLICE_W;
  localparam QUEUE = 8;
  localparam QUEUE_W = 3;
  localparam QCOUNT_W = 4;
  localparam I_SECTOR = I_SSADDR + `GK_SUB_W;
  localparam I_ROW = I_SECTOR + `GK_BANK_W;

  localparam [`GK_BANK_W-1:0] BANK_ID = BANK;

  // ==========================================================================
  // T1 to T3 registers
  // ==========================================================================
  wire              t1_load;
  wire [INFO_W-1:0] t1_info;
  reg               t2_valid_reg;
  reg  [INFO_W-1:0] t2_info_reg;
  reg               t3_plru_fwd_reg;
  reg  [PLRU_W-1:0] t3_plru_data_reg;

  wire [ ROW_W-1:0] t2_row = t2_info_reg[I_ROW+:ROW_W];

  // ==========================================================================
  // Initialization walk
  // ==========================================================================
  reg  [WALK_W-1:0] walk_reg;
  reg               init_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg      <= {WALK_W{1'b0}};
      init_busy_reg <= 1'b1;
    end else if (init_busy_reg) begin
      walk_reg      <= walk_reg + 1'b1;
      init_busy_reg <= ~&walk_reg;
    end
  end

  assign init_busy = init_busy_reg;

  // ==========================================================================
  // Row write queue and tag RAM
  // ==========================================================================
  wire                queue_hit;
  wire [  DROW_W-1:0] queue_data;
  wire                queue_write_valid;
  wire [   ROW_W-1:0] queue_write_row;
  wire [  DROW_W-1:0] queue_write_data;
  wire [QCOUNT_W-1:0] queue_count;

  // Queued rows go to the RAM in cycles with no read and after the walk
  wire                queue_slot = !t2_valid_reg && !init_busy_reg;

  // The queued rows are always on register-file macros. In the small build
  // they fit under the flop limit, where they would cost about 7,000 cells.
  gk_tag_row_queue #(
      .DEPTH    (QUEUE),
      .INDEX_W  (QUEUE_W),
      .CNT_W    (QCOUNT_W),
      .ROW_W    (ROW_W),
      .DATA_W   (DROW_W),
      .FLOP_BITS(0)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_early (push_early),
      .push_valid (push_valid),
      .push_row   (push_row),
      .push_data  (push_data),
      .find_valid (t2_valid_reg),
      .find_row   (t2_row),
      .find_hit   (queue_hit),
      .find_data  (queue_data),
      .write_slot (queue_slot),
      .write_valid(queue_write_valid),
      .write_row  (queue_write_row),
      .write_data (queue_write_data),
      .count      (queue_count)
  );

  wire [RAW_W-1:0] write_raw;

  gk_tag_row_encode #(
      .WAYS  (WAYS),
      .TAG_W (TAG_W),
      .ID_CHK(ID_CHK),
      .ST_CHK(ST_CHK)
  ) u_encode (
      .row(queue_write_data),
      .raw(write_raw)
  );

  // The RAMs are read at T2 from registers, and their outputs are T3
  wire ram_enable = t2_valid_reg || init_busy_reg || queue_write_valid;
  wire ram_write = !t2_valid_reg;
  wire [ROW_W-1:0] ram_address = t2_valid_reg ? t2_row :
                                 init_busy_reg ? walk_reg[ROW_W-1:0] : queue_write_row;
  wire [RAW_W-1:0] ram_wdata = init_busy_reg ? {RAW_W{1'b0}} : write_raw;
  wire [RAW_W-1:0] ram_rdata;

  // The row is taken only in the cycle after its read, so the wrapper keeps
  // no hold register. At 2,048 rows the RAM is built from full-depth macros,
  // because a row mux of 256-deep tiles costs more cells than the extra
  // macro area is worth.
  gk_ram_1rw #(
      .WIDTH     (RAW_W),
      .DEPTH     (ROWS),
      .ADDR_W    (ROW_W),
      .HOLD      (0),
      .FULL_DEPTH(ROWS >= 2048)
  ) u_row_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Pseudo-LRU array and hint slice
  // ==========================================================================
  wire [PLRU_W-1:0] plru_rdata;

  gk_ram_1r1w #(
      .WIDTH (PLRU_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_plru_ram (
      .clk  (clk),
      .re   (t2_valid_reg),
      .raddr(t2_row),
      .rdata(plru_rdata),
      .we   (init_busy_reg || (update_valid && plru_write)),
      .waddr(init_busy_reg ? walk_reg[ROW_W-1:0] : row_index),
      .wdata(init_busy_reg ? {PLRU_W{1'b0}} : plru_data)
  );

  wire hint_nt;

  gk_tag_hint u_hint (
      .clk            (clk),
      .rst_n          (rst_n),
      .displace_valid (displace_valid),
      .displace_sector(displace_sector),
      .displace_part  (displace_part),
      .displace_ready (displace_ready),
      .clear_valid    (init_busy_reg),
      .clear_index    (walk_reg[`GK_HINT_SLICE_W-1:0]),
      .update_valid   (update_valid && hint_write),
      .update_sector  (hint_sector),
      .update_part    (hint_part),
      .update_nt      (hint_value),
      .probe_valid    (t1_load),
      .probe_sector   (t1_info[I_SECTOR+2+:`GK_SECTOR_W-2]),
      .probe_part     (t1_info[I_PART+:`GK_PART_W]),
      .probe_nt       (hint_nt),
      .recheck_sector (hint_recheck_sector),
      .recheck_part   (hint_recheck_part),
      .recheck_hit    (hint_recheck_hit),
      .recheck_nt     (hint_recheck_nt)
  );

  // ==========================================================================
  // T1: lookup or poison-clear entry
  // ==========================================================================
  reg lk_ready_reg;
  reg spclr_pending_reg;
  reg [SET_W-1:0] spclr_set_reg;

  wire lk_fire = lk_valid && lk_ready_reg;
  reg slot_ok_reg;
  wire inject = spclr_pending_reg && !lk_fire && slot_ok_reg;
  wire maint_inject = mreq_valid && !lk_fire && !spclr_pending_reg && slot_ok_reg;
  assign t1_load = lk_fire || inject || maint_inject;

  assign mreq_ready = maint_inject;

  reg [INFO_W-1:0] clear_info;
  always @(*) begin
    clear_info = {INFO_W{1'b0}};
    clear_info[I_INTERNAL] = 1'b1;
    clear_info[I_SECTOR+:SET_W] = spclr_set_reg;
  end

  wire spclr_mine = spclr_valid && (spclr_set[`GK_BANK_W-1:0] == BANK_ID);
  wire spclr_pending_next = (spclr_pending_reg && !inject) || spclr_mine || retry_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      spclr_pending_reg <= 1'b0;
    end else begin
      spclr_pending_reg <= spclr_pending_next;
    end
  end

  always @(posedge clk) begin
    if (retry_clear) begin
      spclr_set_reg <= retry_set;
    end else if (spclr_mine) begin
      spclr_set_reg <= spclr_set;
    end
  end

  // The tracker's lookup register is T1, so the RAM is addressed from it
  // directly and its output is T2
  assign t1_info = lk_fire ? lk_info : inject ? clear_info : mreq_info;

  // Every lookup already in the pipe may still queue one row write, so the
  // queue keeps a slot for each of them and for the next one accepted. A
  // maintenance request passed over for a lookup closes lk_ready for one
  // cycle, so lookups and maintenance take turns under load.
  wire [3:0] in_flight = {3'd0, t1_load} + {3'd0, t2_valid_reg} +
                         {3'd0, t3_valid_reg} + {3'd0, t4_valid} + {3'd0, t5_valid};
  wire [4:0] queue_need = {1'b0, queue_count} + {1'b0, in_flight} + 5'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_ok_reg  <= 1'b0;
      lk_ready_reg <= 1'b0;
    end else begin
      slot_ok_reg <= !init_busy_reg && (queue_need <= QUEUE);
      lk_ready_reg <= !init_busy_reg && !spclr_pending_next && !(mreq_valid && !maint_inject) &&
                      (queue_need <= QUEUE);
    end
  end

  assign lk_ready = lk_ready_reg;

  // ==========================================================================
  // T2: RAM read, forwarding of a pseudo-LRU word written in the same cycle
  // ==========================================================================
  // A pseudo-LRU word written by T6 in the T2 cycle misses the RAM read, so
  // it is kept for T3. One written at T3 is taken by the T4 register. A row
  // pushed by T5 in the T2 cycle misses the queue read in the same way, and
  // the T3 stage applies that lookup's patch from T6.
  wire plru_fwd = update_valid && plru_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      t2_valid_reg <= 1'b0;
    end else begin
      t2_valid_reg <= t1_load;
    end
  end

  always @(posedge clk) begin
    t2_info_reg      <= t1_info;
    t3_plru_fwd_reg  <= plru_fwd && (row_index == t2_row);
    t3_plru_data_reg <= plru_data;
  end

  // ==========================================================================
  // T3: decode and searches issued
  // ==========================================================================
  wire [DROW_W-1:0] ram_row;
  wire [ ERR_W-1:0] ram_errors;

  gk_tag_row_decode #(
      .WAYS  (WAYS),
      .TAG_W (TAG_W),
      .ID_CHK(ID_CHK),
      .ST_CHK(ST_CHK)
  ) u_decode (
      .raw   (ram_rdata),
      .row   (ram_row),
      .errors(ram_errors)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      t3_valid_reg <= 1'b0;
    end else begin
      t3_valid_reg <= t2_valid_reg;
    end
  end

  always @(posedge clk) begin
    t3_info_reg <= t2_info_reg;
    t3_hint_reg <= hint_nt;
  end

  assign t3_row  = queue_hit ? queue_data : ram_row;
  assign t3_err  = queue_hit ? {ERR_W{1'b0}} : ram_errors;
  assign t3_plru = t3_plru_fwd_reg ? t3_plru_data_reg : plru_rdata;

endmodule
