// ============================================================================
// gk_regs.v : APB4 register file, counters, error log and interrupt
// ============================================================================
`include "gk_defs.vh"

module gk_regs #(
    parameter NUM_SP   = `GK_NUM_SP,
    parameter NUM_NP   = `GK_NUM_NP,
    parameter NUM_PART = `GK_NUM_PART,
    parameter WAYS     = `GK_WAYS,
    parameter WAY_W    = `GK_WAY_W,
    parameter SET_W    = `GK_SET_W,
    parameter ENTRIES  = `GK_TRK,
    parameter BANKS    = `GK_BANKS,
    parameter OCC_W    = `GK_OCC_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // APB4 slave
    // ------------------------------------------------------------------------
    input  wire                  s_apb_psel,
    input  wire                  s_apb_penable,
    input  wire                  s_apb_pwrite,
    input  wire [`GK_APB_AW-1:0] s_apb_paddr,
    input  wire [`GK_APB_DW-1:0] s_apb_pwdata,
    input  wire [           3:0] s_apb_pstrb,
    input  wire [           2:0] s_apb_pprot,
    output wire                  s_apb_pready,
    output wire [`GK_APB_DW-1:0] s_apb_prdata,
    output wire                  s_apb_pslverr,

    // ------------------------------------------------------------------------
    // Committed partition configuration
    // ------------------------------------------------------------------------
    output wire [        NUM_PART*OCC_W-1:0] cfg_min,
    output wire [        NUM_PART*OCC_W-1:0] cfg_max,
    output wire [         NUM_PART*WAYS-1:0] cfg_waymask,
    output wire [NUM_PART*`GK_RESERVE_W-1:0] cfg_reserve,
    output wire [ NUM_PART*`GK_WEIGHT_W-1:0] cfg_weight,
    output wire [  NUM_PART*`GK_SHARE_W-1:0] cfg_share,

    // ------------------------------------------------------------------------
    // Maintenance command and status
    // ------------------------------------------------------------------------
    output wire                  mt_start,
    output wire [  `GK_OP_W-1:0] mt_op,
    output wire [           1:0] mt_scope,
    output wire [`GK_ADDR_W-1:0] mt_addr_lo,
    output wire [`GK_ADDR_W-1:0] mt_addr_hi,
    output wire [`GK_PART_W-1:0] mt_part,
    input  wire                  mt_busy,
    input  wire                  mt_done,

    // ------------------------------------------------------------------------
    // Block status
    // ------------------------------------------------------------------------
    input wire init_busy,
    input wire idle,

    // ------------------------------------------------------------------------
    // Monitor events from the tag banks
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

    // ------------------------------------------------------------------------
    // Far-memory beats and occupancy
    // ------------------------------------------------------------------------
    input wire                      mon_far_rd_valid,
    input wire [    `GK_PART_W-1:0] mon_far_rd_part,
    input wire                      mon_far_wr_valid,
    input wire [    `GK_PART_W-1:0] mon_far_wr_part,
    input wire [NUM_PART*OCC_W-1:0] occupancy,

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

    // ------------------------------------------------------------------------
    // Memory and partition error events
    // ------------------------------------------------------------------------
    input wire              far_rd_err,
    input wire              far_wr_err,
    input wire [NUM_NP-1:0] near_rd_err,
    input wire [NUM_NP-1:0] near_wr_err,
    input wire [NUM_SP-1:0] part_err,

    // ------------------------------------------------------------------------
    // Interrupt
    // ------------------------------------------------------------------------
    output wire irq

);

  // ==========================================================================
  // Build constants
  // ==========================================================================
  localparam integer SETS = 1 << SET_W;
  localparam integer CAPACITY = WAYS * SETS;
  localparam integer POOL = ENTRIES - 2;
  localparam FIELD_W = 18;
  localparam SEL_W = $clog2(NUM_PART);
  localparam DW = `GK_APB_DW;
`ifdef GK_BUILD_SMALL
  localparam SMALL = 1;
`else
  localparam SMALL = 0;
`endif

  localparam [DW-1:0] ID_VALUE = 32'h474B_0100;
  localparam integer BUILD_I = (SMALL << 31) | (WAYS << 16) | (NUM_PART << 8) | (NUM_NP << 4) | NUM_SP;
  localparam integer TRACKERS_I = (POOL << 8) | ENTRIES;
  localparam integer RESOURCES_I = (`GK_WB_RECORDS << 16) | (`GK_NT_ENTRIES << 8) | `GK_FILL_BUFS;
  localparam [DW-1:0] BUILD_VALUE = BUILD_I[DW-1:0];
  localparam [DW-1:0] SETS_VALUE = SETS;
  localparam [DW-1:0] CAPACITY_VALUE = CAPACITY;
  localparam [DW-1:0] TRACKERS_VALUE = TRACKERS_I[DW-1:0];
  localparam [DW-1:0] RESOURCES_VALUE = RESOURCES_I[DW-1:0];
  localparam [FIELD_W-1:0] RESET_MAX = CAPACITY[FIELD_W-1:0];
  localparam integer PART_COUNT_I = NUM_PART;
  localparam [`GK_PART_W:0] PART_COUNT = PART_COUNT_I[`GK_PART_W:0];

  // ==========================================================================
  // Global register word offsets (byte offset / 4)
  // ==========================================================================
  localparam [5:0] W_ID = 6'h00;
  localparam [5:0] W_BUILD = 6'h01;
  localparam [5:0] W_SETS = 6'h02;
  localparam [5:0] W_CAPACITY = 6'h03;
  localparam [5:0] W_TRACKERS = 6'h04;
  localparam [5:0] W_RESOURCES = 6'h05;
  localparam [5:0] W_STATUS = 6'h08;
  localparam [5:0] W_COMMIT = 6'h09;
  localparam [5:0] W_COMMIT_STATUS = 6'h0A;
  localparam [5:0] W_CNT_SNAPSHOT = 6'h0C;
  localparam [5:0] W_MAINT_CMD = 6'h10;
  localparam [5:0] W_MAINT_START_LO = 6'h11;
  localparam [5:0] W_MAINT_START_HI = 6'h12;
  localparam [5:0] W_MAINT_END_LO = 6'h13;
  localparam [5:0] W_MAINT_END_HI = 6'h14;
  localparam [5:0] W_MAINT_STATUS = 6'h15;
  localparam [5:0] W_ERR_LOG = 6'h18;
  localparam [5:0] W_ERR_CE_COUNT = 6'h19;
  localparam [5:0] W_ERR_CLEAR = 6'h1A;
  localparam [5:0] W_POISON_CLEAR = 6'h1B;
  localparam [5:0] W_INT_STATUS = 6'h1C;
  localparam [5:0] W_INT_ENABLE = 6'h1D;

  localparam INT_W = 11;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire [`GK_APB_AW-1:0] addr = s_apb_paddr;
  wire [5:0] global_word = addr[7:2];
  wire [`GK_PART_W-1:0] config_part = {addr[9], addr[7:5]};
  wire [2:0] config_word = addr[4:2];
  wire [`GK_PART_W-1:0] counter_part = addr[9:6];
  wire [3:0] counter_word = addr[5:2];

  wire aligned = (addr[1:0] == 2'b00);
  wire in_global = (addr[15:8] == 8'h00);
  wire in_config = (addr[15:10] == 6'd0) && (addr[9:8] == 2'd1 || addr[9:8] == 2'd2);
  wire in_counter = (addr[15:11] == 5'd0) && addr[10];

  reg global_mapped;
  always @(*) begin
    case (global_word)
      W_ID, W_BUILD, W_SETS, W_CAPACITY, W_TRACKERS, W_RESOURCES, W_STATUS, W_COMMIT,
      W_COMMIT_STATUS, W_CNT_SNAPSHOT, W_MAINT_CMD, W_MAINT_START_LO, W_MAINT_START_HI,
      W_MAINT_END_LO, W_MAINT_END_HI, W_MAINT_STATUS, W_ERR_LOG, W_ERR_CE_COUNT, W_ERR_CLEAR,
      W_POISON_CLEAR, W_INT_STATUS, W_INT_ENABLE:
      global_mapped = 1'b1;
      default: global_mapped = 1'b0;
    endcase
  end

  wire config_mapped = ({1'b0, config_part} < PART_COUNT) && (config_word <= 3'd5);
  wire counter_mapped = ({1'b0, counter_part} < PART_COUNT) && (counter_word <= 4'd9);
  wire hit_global = aligned && in_global && global_mapped;
  wire hit_config = aligned && in_config && config_mapped;
  wire hit_counter = aligned && in_counter && counter_mapped;
  wire addr_error = !(hit_global || hit_config || hit_counter);

  // ==========================================================================
  // APB phases
  // ==========================================================================
  // Read data and the error flag are taken at each edge of a transfer that
  // does not complete there and are driven from registers, so PRDATA and
  // PSLVERR have no path from PADDR. Reset clears PREADY and the first edge
  // out of reset sets it again, so a transfer held across reset is decoded
  // again before it completes.
  wire apb_access = s_apb_psel && s_apb_penable;

  reg pready_reg;
  reg error_reg;
  reg [DW-1:0] rdata_reg;
  reg [DW-1:0] read_value;

  wire apb_done = apb_access && pready_reg;
  wire apb_sample = s_apb_psel && !apb_done;

  wire write = apb_done && s_apb_pwrite && !error_reg;
  wire [DW-1:0] wdata = s_apb_pwdata;
  wire write_global = write && in_global;
  wire write_config = write && in_config;

  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = apb_done && error_reg;
  assign s_apb_prdata  = (apb_done && !s_apb_pwrite) ? rdata_reg : {DW{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg <= 1'b0;
      error_reg  <= 1'b0;
      rdata_reg  <= {DW{1'b0}};
    end else begin
      pready_reg <= 1'b1;
      if (apb_sample) begin
        error_reg <= addr_error;
        rdata_reg <= addr_error ? {DW{1'b0}} : read_value;
      end
    end
  end

  // ==========================================================================
  // Partition shadow registers
  // ==========================================================================
  wire [NUM_PART*FIELD_W-1:0] shadow_min;
  wire [NUM_PART*FIELD_W-1:0] shadow_max;
  wire [NUM_PART*WAYS-1:0] shadow_waymask;
  wire [NUM_PART*`GK_RESERVE_W-1:0] shadow_reserve;
  wire [NUM_PART*`GK_WEIGHT_W-1:0] shadow_weight;
  wire [NUM_PART*`GK_SHARE_W-1:0] shadow_share;

  localparam [`GK_WEIGHT_W-1:0] RESET_WEIGHT = 1;
  localparam [`GK_SHARE_W-1:0] RESET_SHARE = 1;

  genvar part;
  generate
    for (part = 0; part < NUM_PART; part = part + 1) begin : g_shadow
      reg [FIELD_W-1:0] min_reg;
      reg [FIELD_W-1:0] max_reg;
      reg [WAYS-1:0] waymask_reg;
      reg [`GK_RESERVE_W-1:0] reserve_reg;
      reg [`GK_WEIGHT_W-1:0] weight_reg;
      reg [`GK_SHARE_W-1:0] share_reg;

      wire selected = write_config && (config_part == part);

      always @(posedge clk) begin
        if (!rst_n) begin
          min_reg     <= {FIELD_W{1'b0}};
          max_reg     <= RESET_MAX;
          waymask_reg <= {WAYS{1'b1}};
          reserve_reg <= {`GK_RESERVE_W{1'b0}};
          weight_reg  <= RESET_WEIGHT;
          share_reg   <= RESET_SHARE;
        end else if (selected) begin
          case (config_word)
            3'd0: min_reg <= wdata[FIELD_W-1:0];
            3'd1: max_reg <= wdata[FIELD_W-1:0];
            3'd2: waymask_reg <= wdata[WAYS-1:0];
            3'd3: reserve_reg <= wdata[`GK_RESERVE_W-1:0];
            3'd4: weight_reg <= wdata[`GK_WEIGHT_W-1:0];
            3'd5: share_reg <= wdata[`GK_SHARE_W-1:0];
            default: begin
            end
          endcase
        end
      end

      assign shadow_min[part*FIELD_W+:FIELD_W] = min_reg;
      assign shadow_max[part*FIELD_W+:FIELD_W] = max_reg;
      assign shadow_waymask[part*WAYS+:WAYS] = waymask_reg;
      assign shadow_reserve[part*`GK_RESERVE_W+:`GK_RESERVE_W] = reserve_reg;
      assign shadow_weight[part*`GK_WEIGHT_W+:`GK_WEIGHT_W] = weight_reg;
      assign shadow_share[part*`GK_SHARE_W+:`GK_SHARE_W] = share_reg;
    end
  endgenerate

  reg [DW-1:0] config_value;
  wire [SEL_W-1:0] config_index = config_part[SEL_W-1:0];

  always @(*) begin
    config_value = {DW{1'b0}};
    case (config_word)
      3'd0: config_value[FIELD_W-1:0] = shadow_min[config_index*FIELD_W+:FIELD_W];
      3'd1: config_value[FIELD_W-1:0] = shadow_max[config_index*FIELD_W+:FIELD_W];
      3'd2: config_value[WAYS-1:0] = shadow_waymask[config_index*WAYS+:WAYS];
      3'd3:
      config_value[`GK_RESERVE_W-1:0] = shadow_reserve[config_index*`GK_RESERVE_W+:`GK_RESERVE_W];
      3'd4: config_value[`GK_WEIGHT_W-1:0] = shadow_weight[config_index*`GK_WEIGHT_W+:`GK_WEIGHT_W];
      3'd5: config_value[`GK_SHARE_W-1:0] = shadow_share[config_index*`GK_SHARE_W+:`GK_SHARE_W];
      default: config_value = {DW{1'b0}};
    endcase
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  wire commit_write = write_global && (global_word == W_COMMIT) && wdata[0];
  wire commit_busy;
  reg maint_busy_reg;
  wire block_busy = init_busy || commit_busy || maint_busy_reg;
  wire commit_start = commit_write && !block_busy;
  wire commit_busy_reject = commit_write && block_busy;

  wire commit_report_valid;
  wire commit_report_accepted;
  wire [6:0] commit_report_errors;
  wire [`GK_PART_W-1:0] commit_report_part;
  wire commit_walk_start;

  gk_regs_commit #(
      .NUM_PART(NUM_PART),
      .WAYS    (WAYS),
      .OCC_W   (OCC_W),
      .CAPACITY(CAPACITY),
      .POOL    (POOL),
      .FIELD_W (FIELD_W)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (commit_start),
      .shadow_min     (shadow_min),
      .shadow_max     (shadow_max),
      .shadow_waymask (shadow_waymask),
      .shadow_reserve (shadow_reserve),
      .shadow_weight  (shadow_weight),
      .shadow_share   (shadow_share),
      .busy           (commit_busy),
      .report_valid   (commit_report_valid),
      .report_accepted(commit_report_accepted),
      .report_errors  (commit_report_errors),
      .report_part    (commit_report_part),
      .cfg_min        (cfg_min),
      .cfg_max        (cfg_max),
      .cfg_waymask    (cfg_waymask),
      .cfg_reserve    (cfg_reserve),
      .cfg_weight     (cfg_weight),
      .cfg_share      (cfg_share),
      .walk_start     (commit_walk_start),
      .walk_done      (mt_done && !maint_busy_reg)
  );

  // Result, reasons and partition of the last commit
  reg [1:0] commit_result_reg;
  reg [7:0] commit_errors_reg;
  reg [`GK_PART_W-1:0] commit_part_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_result_reg <= 2'd0;
      commit_errors_reg <= 8'd0;
      commit_part_reg   <= {`GK_PART_W{1'b0}};
    end else if (commit_busy_reject) begin
      commit_result_reg <= 2'd2;
      commit_errors_reg <= 8'd1;
      commit_part_reg   <= {`GK_PART_W{1'b0}};
    end else if (commit_start) begin
      commit_result_reg <= 2'd0;
      commit_errors_reg <= 8'd0;
      commit_part_reg   <= {`GK_PART_W{1'b0}};
    end else if (commit_report_valid) begin
      commit_result_reg <= commit_report_accepted ? 2'd1 : 2'd2;
      commit_errors_reg <= {commit_report_errors, 1'b0};
      commit_part_reg   <= commit_report_part;
    end
  end

  // ==========================================================================
  // Maintenance
  // ==========================================================================
  reg [19:0] maint_start_lo_reg;
  reg [15:0] maint_start_hi_reg;
  reg [19:0] maint_end_lo_reg;
  reg [15:0] maint_end_hi_reg;
  reg maint_done_reg;
  reg maint_rejected_reg;

  wire [1:0] cmd_op = wdata[1:0];
  wire [1:0] cmd_scope = wdata[5:4];
  wire [`GK_PART_W-1:0] cmd_part = wdata[11:8];
  wire [35:0] range_start = {maint_start_hi_reg, maint_start_lo_reg};
  wire [35:0] range_end = {maint_end_hi_reg, maint_end_lo_reg};

  wire maint_write = write_global && (global_word == W_MAINT_CMD);
  wire cmd_bad = (cmd_op == 2'd0) || (cmd_scope == 2'd3) ||
      ((cmd_scope == 2'd1) && ({1'b0, cmd_part} >= PART_COUNT)) ||
      ((cmd_scope == 2'd0) && (range_end < range_start));
  wire maint_accept = maint_write && !block_busy && !cmd_bad;
  wire maint_reject = maint_write && (block_busy || cmd_bad);
  wire maint_complete = maint_busy_reg && mt_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_start_lo_reg <= 20'd0;
      maint_start_hi_reg <= 16'd0;
      maint_end_lo_reg   <= 20'd0;
      maint_end_hi_reg   <= 16'd0;
    end else if (write_global) begin
      case (global_word)
        W_MAINT_START_LO: maint_start_lo_reg <= wdata[31:12];
        W_MAINT_START_HI: maint_start_hi_reg <= wdata[15:0];
        W_MAINT_END_LO:   maint_end_lo_reg <= wdata[31:12];
        W_MAINT_END_HI:   maint_end_hi_reg <= wdata[15:0];
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_busy_reg     <= 1'b0;
      maint_done_reg     <= 1'b0;
      maint_rejected_reg <= 1'b0;
    end else if (maint_accept) begin
      maint_busy_reg     <= 1'b1;
      maint_done_reg     <= 1'b0;
      maint_rejected_reg <= 1'b0;
    end else begin
      if (maint_reject) begin
        maint_rejected_reg <= 1'b1;
      end
      if (maint_complete) begin
        maint_busy_reg <= 1'b0;
        maint_done_reg <= 1'b1;
      end
    end
  end

  // Operands held for the whole operation
  reg maint_go_reg;
  reg [`GK_OP_W-1:0] maint_op_reg;
  reg [1:0] maint_scope_reg;
  reg [`GK_ADDR_W-1:0] maint_addr_lo_reg;
  reg [`GK_ADDR_W-1:0] maint_addr_hi_reg;
  reg [`GK_PART_W-1:0] maint_part_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_go_reg      <= 1'b0;
      maint_op_reg      <= `GK_OP_CLEAN;
      maint_scope_reg   <= 2'd0;
      maint_addr_lo_reg <= {`GK_ADDR_W{1'b0}};
      maint_addr_hi_reg <= {`GK_ADDR_W{1'b0}};
      maint_part_reg    <= {`GK_PART_W{1'b0}};
    end else begin
      maint_go_reg <= maint_accept;
      if (maint_accept) begin
        case (cmd_op)
          2'd1: maint_op_reg <= `GK_OP_CLEAN;
          2'd2: maint_op_reg <= `GK_OP_INVAL;
          default: maint_op_reg <= `GK_OP_CLEAN_INVAL;
        endcase
        maint_scope_reg   <= cmd_scope;
        maint_addr_lo_reg <= {range_start, 12'h000};
        maint_addr_hi_reg <= {range_end, 12'h000};
        maint_part_reg    <= cmd_part;
      end
    end
  end

  // A commit walk is sent as a clean-invalidate with scope 3
  assign mt_start   = maint_go_reg || commit_walk_start;
  assign mt_op      = commit_busy ? `GK_OP_CLEAN_INVAL : maint_op_reg;
  assign mt_scope   = commit_busy ? 2'd3 : maint_scope_reg;
  assign mt_addr_lo = maint_addr_lo_reg;
  assign mt_addr_hi = maint_addr_hi_reg;
  assign mt_part    = maint_part_reg;

  // ==========================================================================
  // Counters
  // ==========================================================================
  wire snapshot_write = write_global && (global_word == W_CNT_SNAPSHOT);
  wire [DW-1:0] counter_value;

  gk_regs_counters #(
      .NUM_PART(NUM_PART),
      .BANKS   (BANKS),
      .OCC_W   (OCC_W),
      .SEL_W   (SEL_W)
  ) u_counters (
      .clk               (clk),
      .rst_n             (rst_n),
      .take              (snapshot_write && wdata[0]),
      .clear             (snapshot_write && wdata[1]),
      .mon_valid         (mon_valid),
      .mon_part          (mon_part),
      .mon_hit           (mon_hit),
      .mon_miss          (mon_miss),
      .mon_vsub_inc      (mon_vsub_inc),
      .mon_vsub_inc_part (mon_vsub_inc_part),
      .mon_vsub_dec      (mon_vsub_dec),
      .mon_vsub_dec_part (mon_vsub_dec_part),
      .mon_vsub_dec_count(mon_vsub_dec_count),
      .mon_ecc_dec       (mon_ecc_dec),
      .mon_ecc_dec_part  (mon_ecc_dec_part),
      .mon_ecc_dec_count (mon_ecc_dec_count),
      .mon_far_rd_valid  (mon_far_rd_valid),
      .mon_far_rd_part   (mon_far_rd_part),
      .mon_far_wr_valid  (mon_far_wr_valid),
      .mon_far_wr_part   (mon_far_wr_part),
      .occupancy         (occupancy),
      .read_part         (counter_part[SEL_W-1:0]),
      .read_word         (counter_word),
      .read_data         (counter_value)
  );

  // ==========================================================================
  // Tag error log, set poison clear and interrupt
  // ==========================================================================
  wire                      log_valid;
  wire                      log_overflow;
  wire [`GK_ERR_KIND_W-1:0] log_type;
  wire [         WAY_W-1:0] log_way;
  wire [         SET_W-1:0] log_set;
  wire [              15:0] ce_count;
  wire [         INT_W-1:0] int_status;
  wire [         INT_W-1:0] int_enable;
  wire                      spclr_busy;
  wire                      clear_write = write_global && (global_word == W_ERR_CLEAR);

  gk_regs_errors #(
      .NUM_SP(NUM_SP),
      .NUM_NP(NUM_NP),
      .WAY_W (WAY_W),
      .SET_W (SET_W),
      .BANKS (BANKS),
      .INT_W (INT_W)
  ) u_errors (
      .clk          (clk),
      .rst_n        (rst_n),
      .log_clear    (clear_write && wdata[0]),
      .ce_clear     (clear_write && wdata[1]),
      .poison_write (write_global && (global_word == W_POISON_CLEAR)),
      .poison_set   (wdata[12:0]),
      .status_clear (write_global && (global_word == W_INT_STATUS)),
      .enable_write (write_global && (global_word == W_INT_ENABLE)),
      .wdata        (wdata[INT_W-1:0]),
      .init_busy    (init_busy),
      .err_valid    (err_valid),
      .err_kind     (err_kind),
      .err_set      (err_set),
      .err_way      (err_way),
      .spclr_valid  (spclr_valid),
      .spclr_set    (spclr_set),
      .spclr_done   (spclr_done),
      .spclr_busy   (spclr_busy),
      .far_rd_err   (far_rd_err),
      .far_wr_err   (far_wr_err),
      .near_rd_err  (near_rd_err),
      .near_wr_err  (near_wr_err),
      .part_err     (part_err),
      .maint_done   (maint_complete),
      .maint_reject (maint_reject),
      .commit_done  (commit_report_valid && commit_report_accepted),
      .commit_reject((commit_report_valid && !commit_report_accepted) || commit_busy_reject),
      .log_valid    (log_valid),
      .log_overflow (log_overflow),
      .log_type     (log_type),
      .log_way      (log_way),
      .log_set      (log_set),
      .ce_count     (ce_count),
      .int_status   (int_status),
      .int_enable   (int_enable),
      .irq          (irq)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  always @(*) begin
    read_value = {DW{1'b0}};
    if (in_config) begin
      read_value = config_value;
    end else if (in_counter) begin
      read_value = counter_value;
    end else begin
      case (global_word)
        W_ID: read_value = ID_VALUE;
        W_BUILD: read_value = BUILD_VALUE;
        W_SETS: read_value = SETS_VALUE;
        W_CAPACITY: read_value = CAPACITY_VALUE;
        W_TRACKERS: read_value = TRACKERS_VALUE;
        W_RESOURCES: read_value = RESOURCES_VALUE;
        W_STATUS: read_value[3:0] = {spclr_busy, maint_busy_reg, commit_busy, init_busy};
        W_COMMIT_STATUS:
        read_value[19:0] = {commit_part_reg, commit_errors_reg, 6'd0, commit_result_reg};
        W_MAINT_START_LO: read_value[31:12] = maint_start_lo_reg;
        W_MAINT_START_HI: read_value[15:0] = maint_start_hi_reg;
        W_MAINT_END_LO: read_value[31:12] = maint_end_lo_reg;
        W_MAINT_END_HI: read_value[15:0] = maint_end_hi_reg;
        W_MAINT_STATUS: read_value[2:0] = {maint_rejected_reg, maint_done_reg, maint_busy_reg};
        W_ERR_LOG: begin
          read_value[31]                 = log_valid;
          read_value[30]                 = log_overflow;
          read_value[16+:SET_W]          = log_set;
          read_value[4+:WAY_W]           = log_way;
          read_value[`GK_ERR_KIND_W-1:0] = log_type;
        end
        W_ERR_CE_COUNT: read_value[15:0] = ce_count;
        W_INT_STATUS: read_value[INT_W-1:0] = int_status;
        W_INT_ENABLE: read_value[INT_W-1:0] = int_enable;
        default: read_value = {DW{1'b0}};
      endcase
    end
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  // PSTRB and PPROT are ignored by the register map. idle and mt_busy are
  // not reflected in any register, because MAINT_BUSY follows the command
  // and its completion.
  wire unused_inputs = ^{s_apb_pstrb, s_apb_pprot, idle, mt_busy};

endmodule
