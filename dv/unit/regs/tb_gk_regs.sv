// ============================================================================
// tb_gk_regs.sv : register block test through the APB port
// ============================================================================
`include "gk_defs.vh"

module tb_gk_regs;

  // ==========================================================================
  // Values from the register tables of the interface specification
  // ==========================================================================
  localparam logic [31:0] ID_VALUE = 32'h474B_0100;
  localparam logic [31:0] RESOURCES_VALUE = 32'h0010_4030;  // 48, 64, 16
  localparam logic [31:0] INT_ENABLE_RESET = 32'h0000_007D;
`ifdef GK_BUILD_SMALL
  localparam int PARTS = 8;
  localparam int WAYS = 8;
  localparam logic [31:0] BUILD_VALUE = 32'h8008_0812;
  localparam logic [31:0] WAY_MASK_RESET = 32'h0000_00FF;
  localparam int TOTAL = 32;
  localparam int POOL = 30;
`ifdef GK_PNR_SETS
  localparam int SETS = 256;
  localparam int CAPACITY = 2048;
`else
  localparam int SETS = 2048;
  localparam int CAPACITY = 16384;
`endif
`else
  localparam int PARTS = 16;
  localparam int WAYS = 16;
  localparam logic [31:0] BUILD_VALUE = 32'h0010_1024;
  localparam logic [31:0] WAY_MASK_RESET = 32'h0000_FFFF;
  localparam int TOTAL = 128;
  localparam int POOL = 126;
  localparam int SETS = 8192;
  localparam int CAPACITY = 131072;
`endif
  localparam int NUM_SP = `GK_NUM_SP;
  localparam int NUM_NP = `GK_NUM_NP;
  localparam int BANKS = `GK_BANKS;
  localparam int SET_W = `GK_SET_W;
  localparam int WAY_W = `GK_WAY_W;
  localparam int OCC_W = `GK_OCC_W;
  localparam int PART_W = `GK_PART_W;
  localparam int KIND_W = `GK_ERR_KIND_W;

  // Global offsets
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_SETS = 16'h0008;
  localparam logic [15:0] A_CAPACITY = 16'h000C;
  localparam logic [15:0] A_TRACKERS = 16'h0010;
  localparam logic [15:0] A_RESOURCES = 16'h0014;
  localparam logic [15:0] A_STATUS = 16'h0020;
  localparam logic [15:0] A_COMMIT = 16'h0024;
  localparam logic [15:0] A_COMMIT_STATUS = 16'h0028;
  localparam logic [15:0] A_CNT_SNAPSHOT = 16'h0030;
  localparam logic [15:0] A_MAINT_CMD = 16'h0040;
  localparam logic [15:0] A_MAINT_START_LO = 16'h0044;
  localparam logic [15:0] A_MAINT_START_HI = 16'h0048;
  localparam logic [15:0] A_MAINT_END_LO = 16'h004C;
  localparam logic [15:0] A_MAINT_END_HI = 16'h0050;
  localparam logic [15:0] A_MAINT_STATUS = 16'h0054;
  localparam logic [15:0] A_ERR_LOG = 16'h0060;
  localparam logic [15:0] A_ERR_CE_COUNT = 16'h0064;
  localparam logic [15:0] A_ERR_CLEAR = 16'h0068;
  localparam logic [15:0] A_POISON_CLEAR = 16'h006C;
  localparam logic [15:0] A_INT_STATUS = 16'h0070;
  localparam logic [15:0] A_INT_ENABLE = 16'h0074;

  localparam logic [15:0] GLOBAL_MAP[22] = '{
      A_ID,
      A_BUILD,
      A_SETS,
      A_CAPACITY,
      A_TRACKERS,
      A_RESOURCES,
      A_STATUS,
      A_COMMIT,
      A_COMMIT_STATUS,
      A_CNT_SNAPSHOT,
      A_MAINT_CMD,
      A_MAINT_START_LO,
      A_MAINT_START_HI,
      A_MAINT_END_LO,
      A_MAINT_END_HI,
      A_MAINT_STATUS,
      A_ERR_LOG,
      A_ERR_CE_COUNT,
      A_ERR_CLEAR,
      A_POISON_CLEAR,
      A_INT_STATUS,
      A_INT_ENABLE
  };

  // Per-partition blocks
  function automatic logic [15:0] part_addr(int part, int offset);
    return 16'(16'h0100 + 16'h20 * part + offset);
  endfunction
  function automatic logic [15:0] count_addr(int part, int offset);
    return 16'(16'h0400 + 16'h40 * part + offset);
  endfunction

  // Field masks of the partition registers, by offset / 4
  localparam logic [31:0] PART_MASK[6] = '{
      32'h0003_FFFF,
      32'h0003_FFFF,
      WAY_MASK_RESET,
      32'h0000_00FF,
      32'h0000_000F,
      32'h0000_00FF
  };
  localparam logic [31:0] PART_RESET[6] = '{
      32'd0,
      32'(CAPACITY),
      WAY_MASK_RESET,
      32'd0,
      32'd1,
      32'd1
  };

  // Interrupt bits and operation codes
  localparam int INT_TAG_UE = 0;
  localparam int INT_TAG_CE = 1;
  localparam int INT_FAR_RD_ERR = 2;
  localparam int INT_FAR_WR_ERR = 3;
  localparam int INT_NEAR_RD_ERR = 4;
  localparam int INT_NEAR_WR_ERR = 5;
  localparam int INT_PART_ERR = 6;
  localparam int INT_MAINT_DONE = 7;
  localparam int INT_MAINT_REJECT = 8;
  localparam int INT_COMMIT_DONE = 9;
  localparam int INT_COMMIT_REJECT = 10;
  localparam int RESET_LENGTHS[2] = '{1, 3};

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic psel, penable, pwrite, pready, pslverr;
  logic [15:0] paddr;
  logic [31:0] pwdata, prdata;

  logic [PARTS*OCC_W-1:0] cfg_min, cfg_max;
  logic [PARTS*WAYS-1:0] cfg_waymask;
  logic [PARTS*8-1:0] cfg_reserve;
  logic [PARTS*4-1:0] cfg_weight;
  logic [PARTS*8-1:0] cfg_share;

  logic mt_start, mt_busy, mt_done;
  logic [`GK_OP_W-1:0] mt_op;
  logic [1:0] mt_scope;
  logic [47:0] mt_addr_lo, mt_addr_hi;
  logic [PART_W-1:0] mt_part;
  logic init_busy, idle;

  logic [BANKS-1:0] mon_valid, mon_hit, mon_miss, mon_vsub_inc, mon_vsub_dec;
  logic [BANKS*PART_W-1:0] mon_part, mon_vsub_inc_part, mon_vsub_dec_part;
  logic [BANKS*5-1:0] mon_vsub_dec_count;
  logic [BANKS-1:0] mon_ecc_dec;
  logic [BANKS*PART_W-1:0] mon_ecc_dec_part;
  logic [BANKS*5-1:0] mon_ecc_dec_count;
  logic mon_far_rd_valid, mon_far_wr_valid;
  logic [PART_W-1:0] mon_far_rd_part, mon_far_wr_part;
  logic [PARTS*OCC_W-1:0] occupancy;

  logic [BANKS-1:0] err_valid;
  logic [BANKS*KIND_W-1:0] err_kind;
  logic [BANKS*SET_W-1:0] err_set;
  logic [BANKS*WAY_W-1:0] err_way;
  logic spclr_valid;
  logic [SET_W-1:0] spclr_set;
  logic [BANKS-1:0] spclr_done;
  logic far_rd_err, far_wr_err;
  logic [NUM_NP-1:0] near_rd_err, near_wr_err;
  logic [NUM_SP-1:0] part_err;
  logic irq;

  gk_regs dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (psel),
      .s_apb_penable   (penable),
      .s_apb_pwrite    (pwrite),
      .s_apb_paddr     (paddr),
      .s_apb_pwdata    (pwdata),
      .s_apb_pstrb     (4'hF),
      .s_apb_pprot     (3'd0),
      .s_apb_pready    (pready),
      .s_apb_prdata    (prdata),
      .s_apb_pslverr   (pslverr),
      .cfg_min         (cfg_min),
      .cfg_max         (cfg_max),
      .cfg_waymask     (cfg_waymask),
      .cfg_reserve     (cfg_reserve),
      .cfg_weight      (cfg_weight),
      .cfg_share       (cfg_share),
      .mt_start        (mt_start),
      .mt_op           (mt_op),
      .mt_scope        (mt_scope),
      .mt_addr_lo      (mt_addr_lo),
      .mt_addr_hi      (mt_addr_hi),
      .mt_part         (mt_part),
      .mt_busy         (mt_busy),
      .mt_done         (mt_done),
      .init_busy       (init_busy),
      .idle            (idle),
      .mon_valid       (mon_valid),
      .mon_part        (mon_part),
      .mon_hit         (mon_hit),
      .mon_miss        (mon_miss),
      .mon_vsub_inc      (mon_vsub_inc),
      .mon_vsub_inc_part (mon_vsub_inc_part),
      .mon_vsub_dec      (mon_vsub_dec),
      .mon_vsub_dec_part (mon_vsub_dec_part),
      .mon_vsub_dec_count(mon_vsub_dec_count),
      .mon_ecc_dec       (mon_ecc_dec),
      .mon_ecc_dec_part  (mon_ecc_dec_part),
      .mon_ecc_dec_count (mon_ecc_dec_count),
      .mon_far_rd_valid(mon_far_rd_valid),
      .mon_far_rd_part (mon_far_rd_part),
      .mon_far_wr_valid(mon_far_wr_valid),
      .mon_far_wr_part (mon_far_wr_part),
      .occupancy       (occupancy),
      .err_valid       (err_valid),
      .err_kind        (err_kind),
      .err_set         (err_set),
      .err_way         (err_way),
      .spclr_valid     (spclr_valid),
      .spclr_set       (spclr_set),
      .spclr_done      (spclr_done),
      .far_rd_err      (far_rd_err),
      .far_wr_err      (far_wr_err),
      .near_rd_err     (near_rd_err),
      .near_wr_err     (near_wr_err),
      .part_err        (part_err),
      .irq             (irq)
  );

  // ==========================================================================
  // Checking helpers
  // ==========================================================================
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic expect_value(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, actual, expected);
    end
  endtask

  // ==========================================================================
  // APB master
  // ==========================================================================
  // Each transfer starts with its setup phase at a falling edge and ends just
  // after the rising edge that closes its access phase, with PSEL dropped.
  // A transfer started at the next falling edge follows back to back.
  task automatic apb(input bit write_op, input logic [15:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output bit error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write_op;
    paddr   = address;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) begin
      errors++;
      $error("PREADY low in the access phase");
    end
    read_data = prdata;
    error     = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic idle_cycles(int count);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    if (count > 1) repeat (count - 1) @(negedge clk);
  endtask

  task automatic write_reg(logic [15:0] address, logic [31:0] data, bit expect_error = 1'b0);
    logic [31:0] unused_data;
    bit error;
    apb(1'b1, address, data, unused_data, error);
    expect_value($sformatf("PSLVERR of write 0x%04h", address), 64'(error), 64'(expect_error));
  endtask

  task automatic read_reg(logic [15:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb(1'b0, address, 32'h0, data, error);
    expect_value($sformatf("PSLVERR of read 0x%04h", address), 64'(error), 64'(expect_error));
  endtask

  task automatic check_reg(logic [15:0] address, logic [31:0] expected, string name);
    logic [31:0] data;
    read_reg(address, data);
    expect_value(name, 64'(data), 64'(expected));
  endtask

  // ==========================================================================
  // Event stimulus and reference counters
  // ==========================================================================
  // Counter rules from the counters section: +1 per hit or miss piece,
  // +64 per far beat, valid subsectors up by one per gain and down by the
  // count of a loss, both charged to the partition held in the way. The snapshot holds events before the write cycle.
  bit traffic_on = 1'b0;
  longint unsigned live_hits[PARTS], live_misses[PARTS], live_far_rd[PARTS], live_far_wr[PARTS];
  longint unsigned snap_hits[PARTS], snap_misses[PARTS], snap_far_rd[PARTS], snap_far_wr[PARTS];
  longint signed live_vsubs[PARTS];
  longint unsigned snap_vsubs[PARTS], snap_occupancy[PARTS];
  localparam longint unsigned EVENT_MASK = (64'd1 << 48) - 1;

  task automatic clear_events();
    mon_valid        = '0;
    mon_hit          = '0;
    mon_miss         = '0;
    mon_vsub_inc     = '0;
    mon_vsub_dec     = '0;
    mon_part         = '0;
    mon_vsub_inc_part = '0;
    mon_vsub_dec_part = '0;
    mon_vsub_dec_count = '0;
    mon_ecc_dec      = '0;
    mon_ecc_dec_part = '0;
    mon_ecc_dec_count = '0;
    mon_far_rd_valid = 1'b0;
    mon_far_wr_valid = 1'b0;
    mon_far_rd_part  = '0;
    mon_far_wr_part  = '0;
  endtask

  // Random events, partition IDs beyond the build included
  always @(negedge clk) begin
    if (traffic_on) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic int part = $urandom_range(15);
        mon_valid[bank] = ($urandom_range(99) < 70);
        mon_part[bank*PART_W+:PART_W] = PART_W'(part);
        mon_hit[bank] = mon_valid[bank] && $urandom_range(1);
        mon_miss[bank] = mon_valid[bank] && !mon_hit[bank];
        mon_vsub_inc[bank] = mon_valid[bank] && ($urandom_range(99) < 50);
        // The way's partition, which differs from the requester's after a
        // sector of another partition is hit
        mon_vsub_inc_part[bank*PART_W+:PART_W] =
            ($urandom_range(99) < 50) ? PART_W'(part) : PART_W'($urandom_range(15));
        part = $urandom_range(15);
        mon_vsub_dec_part[bank*PART_W+:PART_W] = PART_W'(part);
        mon_vsub_dec_count[bank*5+:5] = 5'($urandom_range(16));
        mon_vsub_dec[bank] = ($urandom_range(99) < 20) && part < PARTS &&
            live_vsubs[part] >= 64 + mon_vsub_dec_count[bank*5+:5];
        // A way lost to an ECC error, in the same cycle as a lookup's loss
        // now and then, and sometimes with a partition ID outside the build
        part = $urandom_range(15);
        mon_ecc_dec_part[bank*PART_W+:PART_W] = PART_W'(part);
        mon_ecc_dec_count[bank*5+:5] = 5'($urandom_range(16, 1));
        mon_ecc_dec[bank] = ($urandom_range(99) < 5) &&
            (part >= PARTS || live_vsubs[part] >= 128 + mon_ecc_dec_count[bank*5+:5]);
      end
      mon_far_rd_valid = ($urandom_range(99) < 60);
      mon_far_rd_part  = PART_W'($urandom_range(15));
      mon_far_wr_valid = ($urandom_range(99) < 40);
      mon_far_wr_part  = PART_W'($urandom_range(15));
      for (int part = 0; part < PARTS; part++) occupancy[part*OCC_W+:OCC_W] = OCC_W'($urandom);
    end
  end

  wire snapshot_write = psel && penable && pwrite && paddr == A_CNT_SNAPSHOT;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        live_hits[part] = 0;
        live_misses[part] = 0;
        live_far_rd[part] = 0;
        live_far_wr[part] = 0;
        live_vsubs[part] = 0;
        snap_hits[part] = 0;
        snap_misses[part] = 0;
        snap_far_rd[part] = 0;
        snap_far_wr[part] = 0;
        snap_vsubs[part] = 0;
        snap_occupancy[part] = 0;
      end
    end else begin
      if (snapshot_write && pwdata[0]) begin
        for (int part = 0; part < PARTS; part++) begin
          snap_hits[part]      = live_hits[part];
          snap_misses[part]    = live_misses[part];
          snap_far_rd[part]    = live_far_rd[part];
          snap_far_wr[part]    = live_far_wr[part];
          snap_vsubs[part]     = longint'(live_vsubs[part]);
          snap_occupancy[part] = occupancy[part*OCC_W+:OCC_W];
        end
      end
      if (snapshot_write && pwdata[1]) begin
        for (int part = 0; part < PARTS; part++) begin
          live_hits[part]   = 0;
          live_misses[part] = 0;
          live_far_rd[part] = 0;
          live_far_wr[part] = 0;
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic int part = mon_part[bank*PART_W+:PART_W];
        automatic int gain_part = mon_vsub_inc_part[bank*PART_W+:PART_W];
        automatic int loss_part = mon_vsub_dec_part[bank*PART_W+:PART_W];
        if (mon_valid[bank] && part < PARTS) begin
          if (mon_hit[bank]) live_hits[part] = (live_hits[part] + 1) & EVENT_MASK;
          if (mon_miss[bank]) live_misses[part] = (live_misses[part] + 1) & EVENT_MASK;
        end
        if (mon_valid[bank] && mon_vsub_inc[bank] && gain_part < PARTS) live_vsubs[gain_part] += 1;
        if (mon_vsub_dec[bank] && loss_part < PARTS)
          live_vsubs[loss_part] -= mon_vsub_dec_count[bank*5+:5];
        if (mon_ecc_dec[bank] && mon_ecc_dec_part[bank*PART_W+:PART_W] < PARTS)
          live_vsubs[mon_ecc_dec_part[bank*PART_W+:PART_W]] -= mon_ecc_dec_count[bank*5+:5];
      end
      if (mon_far_rd_valid && mon_far_rd_part < PARTS)
        live_far_rd[mon_far_rd_part] = (live_far_rd[mon_far_rd_part] + 64) & EVENT_MASK;
      if (mon_far_wr_valid && mon_far_wr_part < PARTS)
        live_far_wr[mon_far_wr_part] = (live_far_wr[mon_far_wr_part] + 64) & EVENT_MASK;
    end
  end

  task automatic check_counters(string when);
    logic [31:0] low, high;
    for (int part = 0; part < PARTS; part++) begin
      read_reg(count_addr(part, 'h00), low);
      read_reg(count_addr(part, 'h04), high);
      expect_value($sformatf("%s hits of %0d", when, part), {high, low}, snap_hits[part]);
      read_reg(count_addr(part, 'h08), low);
      read_reg(count_addr(part, 'h0C), high);
      expect_value($sformatf("%s misses of %0d", when, part), {high, low}, snap_misses[part]);
      read_reg(count_addr(part, 'h10), low);
      read_reg(count_addr(part, 'h14), high);
      expect_value($sformatf("%s far reads of %0d", when, part), {high, low}, snap_far_rd[part]);
      read_reg(count_addr(part, 'h18), low);
      read_reg(count_addr(part, 'h1C), high);
      expect_value($sformatf("%s far writes of %0d", when, part), {high, low}, snap_far_wr[part]);
      read_reg(count_addr(part, 'h20), low);
      expect_value($sformatf("%s occupancy of %0d", when, part), low, snap_occupancy[part]);
      read_reg(count_addr(part, 'h24), low);
      expect_value($sformatf("%s valid subsectors of %0d", when, part), low, snap_vsubs[part]);
    end
  endtask

  // ==========================================================================
  // Maintenance engine stand-in
  // ==========================================================================
  int walk_delay = 20;
  int starts = 0;
  logic [`GK_OP_W-1:0] last_op;
  logic [1:0] last_scope;
  logic [47:0] last_lo, last_hi;
  logic [PART_W-1:0] last_part;
  bit walk_running = 1'b0;

  always @(posedge clk) begin
    if (rst_n && mt_start) begin
      starts++;
      last_op    <= mt_op;
      last_scope <= mt_scope;
      last_lo    <= mt_addr_lo;
      last_hi    <= mt_addr_hi;
      last_part  <= mt_part;
    end
  end

  // No operation may start on its own out of reset
  int cycles_after_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_after_reset <= 0;
    end else begin
      cycles_after_reset <= cycles_after_reset + 1;
      if (cycles_after_reset < 4 && mt_start) begin
        errors++;
        $error("mt_start pulsed %0d cycles after reset with no command", cycles_after_reset);
      end
    end
  end

  task automatic finish_walk();
    @(negedge clk);
    mt_done = 1'b1;
    @(negedge clk);
    mt_done = 1'b0;
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic apply_reset();
    @(negedge clk);
    rst_n       = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    mt_busy     = 1'b0;
    mt_done     = 1'b0;
    init_busy   = 1'b1;
    idle        = 1'b1;
    err_valid   = '0;
    err_kind    = '0;
    err_set     = '0;
    err_way     = '0;
    spclr_done  = '0;
    far_rd_err  = 1'b0;
    far_wr_err  = 1'b0;
    near_rd_err = '0;
    near_wr_err = '0;
    part_err    = '0;
    traffic_on  = 1'b0;
    clear_events();
    occupancy = '0;
    @(negedge clk);
    @(negedge clk);
    expect_value("irq in reset", 64'(irq), 0);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    logic [31:0] data;
    // First transfer set up in the first cycle after reset
    check_reg(A_ID, ID_VALUE, "ID");
    check_reg(A_BUILD, BUILD_VALUE, "BUILD");
    check_reg(A_SETS, 32'(SETS), "SETS");
    check_reg(A_CAPACITY, 32'(CAPACITY), "CAPACITY");
    check_reg(A_TRACKERS, 32'((POOL << 8) | TOTAL), "TRACKERS");
    check_reg(A_RESOURCES, RESOURCES_VALUE, "RESOURCES");
    check_reg(A_STATUS, 32'h1, "STATUS during the walk");
    check_reg(A_COMMIT_STATUS, 32'h0, "COMMIT_STATUS");
    for (int offset = 'h44; offset <= 'h54; offset += 4)
      check_reg(16'(offset), 32'h0, "maintenance");
    check_reg(A_ERR_LOG, 32'h0, "ERR_LOG");
    check_reg(A_ERR_CE_COUNT, 32'h0, "ERR_CE_COUNT");
    check_reg(A_INT_STATUS, 32'h0, "INT_STATUS");
    check_reg(A_INT_ENABLE, INT_ENABLE_RESET, "INT_ENABLE");
    foreach (GLOBAL_MAP[i]) begin
      if (GLOBAL_MAP[i] inside {A_COMMIT, A_CNT_SNAPSHOT, A_MAINT_CMD, A_ERR_CLEAR, A_POISON_CLEAR})
        check_reg(GLOBAL_MAP[i], 32'h0, "write-only register");
    end
    for (int part = 0; part < PARTS; part++) begin
      for (int word = 0; word < 6; word++) begin
        check_reg(part_addr(part, 4 * word), PART_RESET[word], $sformatf(
                  "partition %0d word %0d", part, word));
      end
      for (int offset = 0; offset < 'h28; offset += 4) begin
        check_reg(count_addr(part, offset), 32'h0, $sformatf(
                  "counter %0d offset 0x%0h", part, offset));
      end
      expect_value("active min", cfg_min[part*OCC_W+:OCC_W], 0);
      expect_value("active max", cfg_max[part*OCC_W+:OCC_W], CAPACITY);
      expect_value("active mask", cfg_waymask[part*WAYS+:WAYS], WAY_MASK_RESET);
      expect_value("active reserve", cfg_reserve[part*8+:8], 0);
      expect_value("active weight", cfg_weight[part*4+:4], 1);
      expect_value("active share", cfg_share[part*8+:8], 1);
    end
    idle_cycles(1);
    data = 0;
  endtask

  // Every word address below 0x1000 against the address map, plus
  // misaligned and high addresses
  task automatic test_address_map();
    logic [31:0] data;
    bit error;
    for (int address = 0; address < 'h1000; address += 4) begin
      bit mapped = 1'b0;
      foreach (GLOBAL_MAP[i]) if (address == GLOBAL_MAP[i]) mapped = 1'b1;
      if (address >= 'h100 && address < 'h100 + 'h20 * PARTS && (address & 'h1F) < 'h18)
        mapped = 1'b1;
      if (address >= 'h400 && address < 'h400 + 'h40 * PARTS && (address & 'h3F) < 'h28)
        mapped = 1'b1;
      apb(1'b0, 16'(address), 32'h0, data, error);
      expect_value($sformatf("PSLVERR at 0x%04h", address), 64'(error), 64'(!mapped));
      if (!mapped) expect_value($sformatf("read data at 0x%04h", address), data, 0);
    end
    foreach (GLOBAL_MAP[i]) begin
      for (int low = 1; low < 4; low++) read_reg(GLOBAL_MAP[i] | 16'(low), data, 1'b1);
    end
    read_reg(part_addr(0, 1), data, 1'b1);
    read_reg(count_addr(0, 2), data, 1'b1);
    for (int address = 'h1000; address < 'h10000; address += 'h0FFC)
      read_reg(16'(address), data, 1'b1);
    // Writes to unmapped addresses have no effect
    write_reg(part_addr(0, 'h18), 32'hFFFF_FFFF, 1'b1);
    write_reg(part_addr(0, 'h1C), 32'hFFFF_FFFF, 1'b1);
    write_reg(part_addr(0, 'h02), 32'hFFFF_FFFF, 1'b1);
    write_reg(16'h0104 | 16'h3, 32'h0000_0000, 1'b1);
    write_reg(16'h0300, 32'hFFFF_FFFF, 1'b1);
    for (int word = 0; word < 6; word++)
      check_reg(part_addr(0, 4 * word), PART_RESET[word], "after unmapped writes");
    idle_cycles(1);
  endtask

  task automatic test_access_types();
    // Read-only registers ignore writes
    for (int i = 0; i < 6; i++) write_reg(GLOBAL_MAP[i], 32'h1234_5678);
    write_reg(A_STATUS, 32'hF);
    write_reg(A_COMMIT_STATUS, 32'hFFFF_FFFF);
    write_reg(A_MAINT_STATUS, 32'h7);
    write_reg(A_ERR_LOG, 32'hFFFF_FFFF);
    write_reg(A_ERR_CE_COUNT, 32'hFFFF);
    write_reg(count_addr(1, 0), 32'hFFFF_FFFF);
    check_reg(A_ID, ID_VALUE, "ID after write");
    check_reg(A_BUILD, BUILD_VALUE, "BUILD after write");
    check_reg(A_STATUS, 32'h1, "STATUS after write");
    check_reg(A_COMMIT_STATUS, 32'h0, "COMMIT_STATUS after write");
    check_reg(A_ERR_LOG, 32'h0, "ERR_LOG after write");
    check_reg(count_addr(1, 0), 32'h0, "counter after write");
    // Field widths
    for (int part = 0; part < PARTS; part++) begin
      for (int word = 0; word < 6; word++) begin
        write_reg(part_addr(part, 4 * word), 32'hFFFF_FFFF);
        check_reg(part_addr(part, 4 * word), PART_MASK[word], "partition field width");
        write_reg(part_addr(part, 4 * word), 32'h5A5A_5A5A);
        check_reg(part_addr(part, 4 * word), 32'h5A5A_5A5A & PART_MASK[word],
                  "partition field value");
        write_reg(part_addr(part, 4 * word), PART_RESET[word]);
      end
    end
    write_reg(A_MAINT_START_LO, 32'hFFFF_FFFF);
    write_reg(A_MAINT_START_HI, 32'hFFFF_FFFF);
    write_reg(A_MAINT_END_LO, 32'hFFFF_FFFF);
    write_reg(A_MAINT_END_HI, 32'hFFFF_FFFF);
    check_reg(A_MAINT_START_LO, 32'hFFFF_F000, "MAINT_START_LO width");
    check_reg(A_MAINT_START_HI, 32'h0000_FFFF, "MAINT_START_HI width");
    check_reg(A_MAINT_END_LO, 32'hFFFF_F000, "MAINT_END_LO width");
    check_reg(A_MAINT_END_HI, 32'h0000_FFFF, "MAINT_END_HI width");
    write_reg(A_INT_ENABLE, 32'hFFFF_FFFF);
    check_reg(A_INT_ENABLE, 32'h0000_07FF, "INT_ENABLE width");
    write_reg(A_INT_ENABLE, INT_ENABLE_RESET);
    // Shadow writes do not reach the active copy without a commit
    expect_value("active max before a commit", cfg_max[0+:OCC_W], CAPACITY);
    idle_cycles(1);
  endtask

  // Commit rules: a reference check of the shadow values
  typedef struct {
    logic [31:0] min_value[PARTS];
    logic [31:0] max_value[PARTS];
    logic [31:0] mask[PARTS];
    logic [31:0] reserve[PARTS];
    logic [31:0] weight[PARTS];
    logic [31:0] share[PARTS];
  } config_t;

  function automatic logic [31:0] expected_commit_status(config_t cfg);
    logic [7:0] bits = 0;
    int first = -1;
    longint min_sum = 0, reserve_sum = 0, share_sum = 0;
    for (int part = 0; part < PARTS; part++) begin
      bit fails = 1'b0;
      if (cfg.min_value[part] > cfg.max_value[part]) begin
        bits[1] = 1'b1;
        fails   = 1'b1;
      end
      if (cfg.max_value[part] > CAPACITY) begin
        bits[2] = 1'b1;
        fails   = 1'b1;
      end
      if (cfg.mask[part] == 0) begin
        bits[6] = 1'b1;
        fails   = 1'b1;
      end
      if (cfg.weight[part] == 0) begin
        bits[7] = 1'b1;
        fails   = 1'b1;
      end
      if (fails && first < 0) first = part;
      min_sum += cfg.min_value[part];
      reserve_sum += cfg.reserve[part];
      share_sum += cfg.share[part];
    end
    if (min_sum > CAPACITY) bits[3] = 1'b1;
    if (reserve_sum > POOL) bits[4] = 1'b1;
    if (share_sum == 0) bits[5] = 1'b1;
    if (bits == 0) return 32'h1;
    return 32'h2 | (32'(bits) << 8) | (32'(first < 0 ? 0 : first) << 16);
  endfunction

  function automatic config_t valid_config();
    config_t cfg;
    for (int part = 0; part < PARTS; part++) begin
      cfg.min_value[part] = $urandom_range(CAPACITY / PARTS);
      cfg.max_value[part] = cfg.min_value[part] + $urandom_range(CAPACITY - cfg.min_value[part]);
      cfg.mask[part] = $urandom_range(1, (1 << WAYS) - 1);
      cfg.reserve[part] = $urandom_range(POOL / PARTS);
      cfg.weight[part] = $urandom_range(1, 15);
      cfg.share[part] = $urandom_range(255);
    end
    cfg.share[0] = 1 + $urandom_range(254);
    return cfg;
  endfunction

  task automatic write_config(config_t cfg);
    for (int part = 0; part < PARTS; part++) begin
      write_reg(part_addr(part, 'h00), cfg.min_value[part]);
      write_reg(part_addr(part, 'h04), cfg.max_value[part]);
      write_reg(part_addr(part, 'h08), cfg.mask[part]);
      write_reg(part_addr(part, 'h0C), cfg.reserve[part]);
      write_reg(part_addr(part, 'h10), cfg.weight[part]);
      write_reg(part_addr(part, 'h14), cfg.share[part]);
    end
  endtask

  task automatic check_active(config_t cfg, string when);
    for (int part = 0; part < PARTS; part++) begin
      expect_value({when, " min"}, cfg_min[part*OCC_W+:OCC_W], cfg.min_value[part]);
      expect_value({when, " max"}, cfg_max[part*OCC_W+:OCC_W], cfg.max_value[part]);
      expect_value({when, " mask"}, cfg_waymask[part*WAYS+:WAYS], cfg.mask[part]);
      expect_value({when, " reserve"}, cfg_reserve[part*8+:8], cfg.reserve[part]);
      expect_value({when, " weight"}, cfg_weight[part*4+:4], cfg.weight[part]);
      expect_value({when, " share"}, cfg_share[part*8+:8], cfg.share[part]);
    end
  endtask

  // Runs a commit and returns COMMIT_STATUS. Rejections must be reported
  // within 32 cycles of the write.
  task automatic run_commit(config_t cfg, output logic [31:0] status);
    logic [31:0] data;
    longint unsigned written;
    int starts_before = starts;
    write_reg(A_COMMIT, 32'h1);
    written = cycle;
    read_reg(A_STATUS, data);
    expect_value("COMMIT_BUSY after the write", 64'(data[1]), 1);
    do
      read_reg(A_COMMIT_STATUS, status);
    while (status[1:0] == 2'd0 && starts == starts_before && cycle - written < 40);
    if (starts != starts_before) begin
      expect_value("commit walk op", last_op, `GK_OP_CLEAN_INVAL);
      expect_value("commit walk scope", last_scope, 3);
      expect_value("COMMIT_STATUS during the walk", status, 0);
      check_active(cfg, "at the walk");
      idle_cycles(walk_delay);
      read_reg(A_STATUS, data);
      expect_value("COMMIT_BUSY during the walk", 64'(data[1]), 1);
      finish_walk();
      read_reg(A_COMMIT_STATUS, status);
    end else begin
      expect_value("rejection within 32 cycles", 64'(cycle - written <= 34), 1);
    end
    read_reg(A_STATUS, data);
    expect_value("COMMIT_BUSY after the result", 64'(data[1]), 0);
    idle_cycles(1);
  endtask

  task automatic test_commit();
    config_t cfg, active, bad;
    logic [31:0] status, data;

    // Busy during the initialization walk
    write_reg(A_COMMIT, 32'h1);
    check_reg(A_COMMIT_STATUS, 32'h0000_0102, "commit during the walk");
    check_reg(A_STATUS, 32'h1, "STATUS after a busy commit");
    check_reg(A_INT_STATUS, 32'(1 << INT_COMMIT_REJECT), "COMMIT_REJECT");
    write_reg(A_INT_STATUS, 32'(1 << INT_COMMIT_REJECT));
    check_reg(A_INT_STATUS, 32'h0, "INT_STATUS cleared");
    idle_cycles(1);
    init_busy = 1'b0;
    check_reg(A_STATUS, 32'h0, "STATUS after the walk");

    // GO clear does nothing
    write_reg(A_COMMIT, 32'hFFFF_FFFE);
    check_reg(A_STATUS, 32'h0, "COMMIT with GO clear");

    // Accepted commits
    for (int round = 0; round < 4; round++) begin
      cfg = valid_config();
      write_config(cfg);
      expect_value("valid configuration", expected_commit_status(cfg), 1);
      run_commit(cfg, status);
      expect_value("accepted commit", status, 32'h1);
      check_active(cfg, "after the commit");
      check_reg(A_INT_STATUS, 32'(1 << INT_COMMIT_DONE), "COMMIT_DONE");
      write_reg(A_INT_STATUS, 32'h7FF);
      active = cfg;
    end

    // Shadow writes during a commit wait for the next one; a second commit
    // is rejected as busy and the first goes on
    cfg = valid_config();
    write_config(cfg);
    write_reg(A_COMMIT, 32'h1);
    bad = valid_config();
    write_config(bad);
    write_reg(A_COMMIT, 32'h1);
    check_reg(A_COMMIT_STATUS, 32'h0000_0102, "second commit while busy");
    wait (starts > 0 && last_scope == 3);
    idle_cycles(3);
    check_active(cfg, "staged values");
    finish_walk();
    check_reg(A_COMMIT_STATUS, 32'h1, "first commit after a busy one");
    check_active(cfg, "after the walk");
    write_reg(A_INT_STATUS, 32'h7FF);
    active = cfg;

    // One rejection per rule, then several together
    for (int rule = 0; rule < 9; rule++) begin
      int victim = $urandom_range(1, PARTS - 1);
      bad = valid_config();
      case (rule)
        0: begin
          bad.min_value[victim] = bad.max_value[victim] + 1;
        end
        1: begin
          bad.max_value[victim] = CAPACITY + 1;
        end
        2:
        for (int part = 0; part < PARTS; part++) begin
          bad.min_value[part] = CAPACITY / PARTS + 1;
          bad.max_value[part] = CAPACITY;
        end
        3: for (int part = 0; part < PARTS; part++) bad.reserve[part] = POOL / PARTS + 1;
        4: for (int part = 0; part < PARTS; part++) bad.share[part] = 0;
        5: bad.mask[victim] = 0;
        6: bad.weight[victim] = 0;
        7: begin
          bad.mask[victim] = 0;
          bad.min_value[victim-1] = 'h3FFFF;
          bad.weight[0] = 0;
        end
        default: begin
          bad.max_value[victim] = 'h3FFFF;
          bad.min_value[victim] = 'h3FFFF;
        end
      endcase
      write_config(bad);
      run_commit(bad, status);
      expect_value($sformatf("COMMIT_STATUS for rule %0d", rule), status, expected_commit_status(bad
                   ));
      check_active(active, "after a rejection");
      check_reg(A_INT_STATUS, 32'(1 << INT_COMMIT_REJECT), "COMMIT_REJECT");
      write_reg(A_INT_STATUS, 32'h7FF);
    end
    idle_cycles(1);
    data = 0;
  endtask

  task automatic test_maintenance();
    logic [31:0] data;
    int starts_before;

    // Rejected commands
    write_reg(A_MAINT_START_LO, 32'h0000_5000);
    write_reg(A_MAINT_START_HI, 32'h0000_0001);
    write_reg(A_MAINT_END_LO, 32'h0000_4000);
    write_reg(A_MAINT_END_HI, 32'h0000_0001);
    starts_before = starts;
    write_reg(A_MAINT_CMD, 32'h0000_0001);  // end below start
    write_reg(A_MAINT_CMD, 32'h0000_0010);  // op 0
    write_reg(A_MAINT_CMD, 32'h0000_0031);  // scope 3
    if (PARTS < 16) write_reg(A_MAINT_CMD, 32'h0000_0811);  // partition outside the build
    idle_cycles(2);
    expect_value("no start for rejected commands", starts, starts_before);
    check_reg(A_MAINT_STATUS, 32'h4, "REJECTED");
    check_reg(A_INT_STATUS, 32'(1 << INT_MAINT_REJECT), "MAINT_REJECT");
    write_reg(A_INT_STATUS, 32'h7FF);

    // Range clean
    write_reg(A_MAINT_END_LO, 32'hABCD_E000);
    write_reg(A_MAINT_CMD, 32'h0000_0001);
    check_reg(A_STATUS, 32'h4, "MAINT_BUSY");
    check_reg(A_MAINT_STATUS, 32'h1, "BUSY clears DONE and REJECTED");
    expect_value("maintenance start", starts, starts_before + 1);
    expect_value("clean op", last_op, `GK_OP_CLEAN);
    expect_value("range scope", last_scope, 0);
    expect_value("range start", last_lo, 48'h0001_0000_5000);
    expect_value("range end", last_hi, 48'h0001_ABCD_E000);
    // Busy rejections, then completion
    write_reg(A_MAINT_CMD, 32'h0000_0002);
    write_reg(A_COMMIT, 32'h1);
    check_reg(A_COMMIT_STATUS, 32'h0000_0102, "commit during maintenance");
    check_reg(A_MAINT_STATUS, 32'h5, "BUSY and REJECTED");
    finish_walk();
    check_reg(A_MAINT_STATUS, 32'h6, "DONE and REJECTED");
    check_reg(A_STATUS, 32'h0, "STATUS after maintenance");
    check_reg(A_INT_STATUS,
              32'((1 << INT_MAINT_DONE) | (1 << INT_MAINT_REJECT) | (1 << INT_COMMIT_REJECT)),
              "maintenance interrupts");
    write_reg(A_INT_STATUS, 32'h7FF);

    // Partition invalidate and whole-cache clean-invalidate
    write_reg(A_MAINT_CMD, 32'(32'h0000_0012 | ((PARTS - 1) << 8)));
    idle_cycles(2);
    expect_value("invalidate op", last_op, `GK_OP_INVAL);
    expect_value("partition scope", last_scope, 1);
    expect_value("partition", last_part, PARTS - 1);
    finish_walk();
    write_reg(A_MAINT_CMD, 32'h0000_0023);
    idle_cycles(2);
    expect_value("clean-invalidate op", last_op, `GK_OP_CLEAN_INVAL);
    expect_value("whole scope", last_scope, 2);
    finish_walk();
    check_reg(A_MAINT_STATUS, 32'h2, "DONE");
    write_reg(A_INT_STATUS, 32'h7FF);

    // Busy during the initialization walk
    idle_cycles(1);
    init_busy = 1'b1;
    starts_before = starts;
    write_reg(A_MAINT_CMD, 32'h0000_0023);
    idle_cycles(2);
    expect_value("no start during the walk", starts, starts_before);
    check_reg(A_MAINT_STATUS, 32'h6, "rejected during the walk");
    idle_cycles(1);
    init_busy = 1'b0;
    write_reg(A_INT_STATUS, 32'h7FF);
    idle_cycles(1);
    data = 0;
  endtask

  task automatic test_counters();
    traffic_on = 1'b1;
    idle_cycles(500);
    write_reg(A_CNT_SNAPSHOT, 32'h1);
    check_counters("first snapshot");
    idle_cycles(300);
    write_reg(A_CNT_SNAPSHOT, 32'h3);  // take, then clear
    check_counters("take and clear");
    write_reg(A_CNT_SNAPSHOT, 32'h2);  // clear only
    idle_cycles(200);
    write_reg(A_CNT_SNAPSHOT, 32'h1);
    check_counters("after a clear");
    write_reg(A_CNT_SNAPSHOT, 32'h0);  // no action
    write_reg(A_CNT_SNAPSHOT, 32'h1);
    write_reg(A_CNT_SNAPSHOT, 32'h1);  // back to back
    check_counters("back to back");
    traffic_on = 1'b0;
    @(negedge clk);
    clear_events();
    idle_cycles(2);
  endtask

  task automatic pulse_errors(logic [BANKS-1:0] valid, logic [BANKS*KIND_W-1:0] kind,
                              logic [BANKS*SET_W-1:0] set, logic [BANKS*WAY_W-1:0] way,
                              bit clear_log = 0, bit clear_ce = 0);
    if (clear_log || clear_ce) begin
      // The events share the access cycle of the ERR_CLEAR write
      fork
        write_reg(A_ERR_CLEAR, {30'd0, clear_ce, clear_log});
        begin
          @(negedge clk);
          @(negedge clk);
          err_valid = valid;
          err_kind  = kind;
          err_set   = set;
          err_way   = way;
          @(negedge clk);
          err_valid = '0;
        end
      join
    end else begin
      @(negedge clk);
      err_valid = valid;
      err_kind  = kind;
      err_set   = set;
      err_way   = way;
      @(negedge clk);
      err_valid = '0;
    end
  endtask

  task automatic test_errors();
    logic [BANKS*KIND_W-1:0] kinds;
    logic [BANKS*SET_W-1:0] sets;
    logic [BANKS*WAY_W-1:0] ways;
    int total;
    for (int bank = 0; bank < BANKS; bank++) begin
      kinds[bank*KIND_W+:KIND_W] = KIND_W'(bank + 1);
      sets[bank*SET_W+:SET_W] = SET_W'(16 * bank + 3);
      ways[bank*WAY_W+:WAY_W] = WAY_W'(bank + 2);
    end

    // Corrected errors, several per cycle
    idle_cycles(1);
    pulse_errors(4'b1011, '0, sets, ways);
    check_reg(A_ERR_CE_COUNT, 32'd3, "three corrected");
    check_reg(A_ERR_LOG, 32'h0, "no log for corrected errors");
    check_reg(A_INT_STATUS, 32'(1 << INT_TAG_CE), "TAG_CE");

    // First uncorrectable error, two in one cycle: bank 1 is logged
    pulse_errors(4'b1010, kinds, sets, ways);
    check_reg(A_ERR_LOG, 32'hC000_0000 | (32'(16 + 3) << 16) | (32'(3) << 4) | 32'(2),
              "first error and overflow");
    check_reg(A_INT_STATUS, 32'((1 << INT_TAG_CE) | (1 << INT_TAG_UE)), "TAG_UE");
    write_reg(A_ERR_CLEAR, 32'h1);
    check_reg(A_ERR_LOG, 32'h0, "log cleared");
    pulse_errors(4'b0100, kinds, sets, ways);
    check_reg(A_ERR_LOG, 32'h8000_0000 | (32'(32 + 3) << 16) | (32'(4) << 4) | 32'(3),
              "single error");
    pulse_errors(4'b0001, kinds, sets, ways);
    check_reg(A_ERR_LOG, 32'hC000_0000 | (32'(32 + 3) << 16) | (32'(4) << 4) | 32'(3),
              "later error");

    // Clear in the same cycle as a new error keeps the new one
    pulse_errors(4'b1000, kinds, sets, ways, 1'b1, 1'b0);
    check_reg(A_ERR_LOG, 32'h8000_0000 | (32'(48 + 3) << 16) | (32'(5) << 4) | 32'(4),
              "error during clear");
    pulse_errors(4'b0110, '0, sets, ways, 1'b0, 1'b1);
    check_reg(A_ERR_CE_COUNT, 32'd2, "corrected during clear");

    // Saturation
    total = 2;
    @(negedge clk);
    err_kind  = '0;
    err_valid = '1;
    repeat (16400) @(negedge clk);
    err_valid = '0;
    check_reg(A_ERR_CE_COUNT, 32'h0000_FFFF, "saturated count");
    write_reg(A_ERR_CLEAR, 32'h3);
    check_reg(A_ERR_CE_COUNT, 32'h0, "count cleared");
    check_reg(A_ERR_LOG, 32'h0, "log cleared");
    write_reg(A_INT_STATUS, 32'h7FF);
    idle_cycles(1);
    total = total + 0;
  endtask

  task automatic test_interrupt();
    logic [31:0] data;
    // Every event source, with its enable
    write_reg(A_INT_ENABLE, 32'h0);
    idle_cycles(1);
    far_rd_err = 1'b1;
    @(negedge clk);
    far_rd_err = 1'b0;
    far_wr_err = 1'b1;
    @(negedge clk);
    far_wr_err = 1'b0;
    near_rd_err[NUM_NP-1] = 1'b1;
    @(negedge clk);
    near_rd_err = '0;
    near_wr_err[0] = 1'b1;
    @(negedge clk);
    near_wr_err = '0;
    part_err[NUM_SP-1] = 1'b1;
    @(negedge clk);
    part_err = '0;
    repeat (3) @(negedge clk);
    expect_value("irq with every bit disabled", 64'(irq), 0);
    check_reg(A_INT_STATUS, 32'h7C, "memory and partition errors");
    write_reg(A_INT_ENABLE, 32'h4);
    // rdata was taken at setup, so wait two cycles for the registered irq
    idle_cycles(2);
    expect_value("irq enabled", 64'(irq), 1);

    // Timing: status in the cycle after the event, irq one cycle later
    write_reg(A_INT_STATUS, 32'h7FF);
    idle_cycles(3);
    expect_value("irq after clear", 64'(irq), 0);
    far_rd_err = 1'b1;
    @(negedge clk);
    far_rd_err = 1'b0;
    expect_value("irq one cycle after the event", 64'(irq), 0);
    @(negedge clk);
    expect_value("irq two cycles after the event", 64'(irq), 1);

    // An event in the same cycle as its clear leaves the bit set
    fork
      write_reg(A_INT_STATUS, 32'h4);
      begin
        @(negedge clk);
        @(negedge clk);
        far_rd_err = 1'b1;
        @(negedge clk);
        far_rd_err = 1'b0;
      end
    join
    check_reg(A_INT_STATUS, 32'h4, "event during clear");
    write_reg(A_INT_STATUS, 32'h4);
    check_reg(A_INT_STATUS, 32'h0, "cleared");
    write_reg(A_INT_ENABLE, INT_ENABLE_RESET);
    idle_cycles(1);
    data = 0;
  endtask

  task automatic test_poison_clear();
    int pulses = 0;
    logic [SET_W-1:0] seen;
    fork
      begin : watch
        forever begin
          @(posedge clk);
          if (spclr_valid) begin
            pulses++;
            seen = spclr_set;
          end
        end
      end
      begin
        write_reg(A_POISON_CLEAR, 32'hFFFF_E000 | 32'(SETS - 5));
        idle_cycles(2);
        expect_value("poison clear sent", pulses, 1);
        expect_value("poison clear set", seen, SETS - 5);
        check_reg(A_STATUS, 32'h8, "POISON_CLEAR_BUSY");
        write_reg(A_POISON_CLEAR, 32'd7);
        idle_cycles(2);
        expect_value("ignored while busy", pulses, 1);
        spclr_done[BANKS-1] = 1'b1;
        @(negedge clk);
        spclr_done = '0;
        check_reg(A_STATUS, 32'h0, "poison clear done");
        if (SETS < 8192) begin
          write_reg(A_POISON_CLEAR, 32'(SETS));
          idle_cycles(2);
          expect_value("set outside the build ignored", pulses, 1);
        end
        init_busy = 1'b1;
        write_reg(A_POISON_CLEAR, 32'd9);
        idle_cycles(2);
        expect_value("ignored during the walk", pulses, 1);
        init_busy = 1'b0;
        write_reg(A_POISON_CLEAR, 32'd9);
        idle_cycles(2);
        expect_value("second clear", pulses, 2);
        expect_value("second set", seen, 9);
        spclr_done[0] = 1'b1;
        @(negedge clk);
        spclr_done = '0;
        disable watch;
      end
    join
    idle_cycles(1);
  endtask

  // Reset with an operation running and counters full, then a read in the
  // first cycle after reset
  task automatic test_reset_under_traffic();
    logic [31:0] data;
    traffic_on = 1'b1;
    write_reg(A_MAINT_CMD, 32'h0000_0023);
    write_reg(part_addr(1, 0), 32'd5);
    write_reg(A_CNT_SNAPSHOT, 32'h1);
    far_rd_err = 1'b1;
    idle_cycles(20);
    apply_reset();
    test_reset_values();
    data = 0;
  endtask

  // A transfer set up at edge LEAD, with rst_n sampled low at edges 0 to
  // LENGTH-1 and the access phase held until PREADY. PREADY must be low at
  // edges 1 to LENGTH. A transfer whose access phase meets edge 0 completes
  // there as before reset, and one held by reset completes at edge
  // LENGTH+1.
  task automatic held_transfer(input bit write_op, input logic [15:0] address,
                               input logic [31:0] data, input int lead, input int length,
                               output logic [31:0] read_data, output bit error);
    int expected_edge;
    int done_edge;
    bit finished;
    expected_edge = (lead + 1 >= 1 && lead + 1 <= length) ? length + 1 : lead + 1;
    done_edge = -1;
    finished = 1'b0;
    read_data = 'x;
    error = 1'bx;
    for (int edge_index = (lead < 0 ? lead : 0) - 1; !finished || edge_index <= length;
         edge_index++) begin
      @(negedge clk);
      if (edge_index == 0) begin
        init_busy = 1'b1;
        clear_events();
      end
      rst_n = !(edge_index >= 0 && edge_index < length);
      if (finished) begin
        psel    = 1'b0;
        penable = 1'b0;
      end else if (edge_index == lead) begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = write_op;
        paddr   = address;
        pwdata  = data;
      end else if (edge_index > lead) begin
        penable = 1'b1;
      end
      #1;
      if (edge_index >= 1 && edge_index <= length)
        expect_value($sformatf("PREADY at edge %0d of a %0d-cycle reset", edge_index, length),
                     64'(pready), 0);
      if (!finished && edge_index > lead && pready === 1'b1) begin
        finished  = 1'b1;
        done_edge = edge_index;
        read_data = prdata;
        error     = pslverr;
      end else if (!finished && edge_index > length + 8) begin
        finished = 1'b1;
      end
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    expect_value($sformatf("completion edge of a transfer set up at edge %0d", lead),
                 64'(done_edge), 64'(expected_edge));
  endtask

  // Reads, writes and an unmapped address held across resets of one and
  // three cycles, from set-ups before, in and just after reset
  task automatic test_reset_held_transfers();
    logic [31:0] data;
    bit error;
    foreach (RESET_LENGTHS[i]) begin
      for (int lead = -1; lead <= RESET_LENGTHS[i]; lead++) begin
        automatic bit before_reset = (lead < 0);
        automatic string when = $sformatf("set up at edge %0d of a %0d-cycle reset", lead,
                                          RESET_LENGTHS[i]);

        // STATUS reads 0 before reset and INIT_BUSY after it
        init_busy = 1'b0;
        idle_cycles(1);
        held_transfer(1'b0, A_STATUS, 32'h0, lead, RESET_LENGTHS[i], data, error);
        expect_value({"STATUS ", when}, 64'(data), before_reset ? 0 : 1);
        expect_value({"PSLVERR of STATUS ", when}, 64'(error), 0);

        // A write held by reset takes effect after it
        init_busy = 1'b0;
        write_reg(A_INT_ENABLE, 32'h0);
        write_reg(part_addr(0, 0), 32'd5);
        held_transfer(1'b1, A_INT_ENABLE, 32'h155, lead, RESET_LENGTHS[i], data, error);
        expect_value({"PSLVERR of INT_ENABLE ", when}, 64'(error), 0);
        check_reg(A_INT_ENABLE, before_reset ? INT_ENABLE_RESET : 32'h155, {"INT_ENABLE ", when});
        check_reg(part_addr(0, 0), PART_RESET[0], {"partition 0 minimum ", when});
        write_reg(A_INT_ENABLE, INT_ENABLE_RESET);

        // An unmapped address keeps its error
        held_transfer(1'b0, 16'h001C, 32'h0, lead, RESET_LENGTHS[i], data, error);
        expect_value({"read data of 0x001C ", when}, 64'(data), 0);
        expect_value({"PSLVERR of 0x001C ", when}, 64'(error), 1);
      end
    end
    init_busy = 1'b0;
    idle_cycles(1);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    void'($urandom(7));
    apply_reset();
    test_reset_values();
    test_address_map();
    test_access_types();
    test_commit();
    test_maintenance();
    test_counters();
    test_errors();
    test_interrupt();
    test_poison_clear();
    test_reset_under_traffic();
    test_reset_held_transfers();
    if (errors != 0) $fatal(1, "FAIL tb_gk_regs: %0d of %0d checks failed", errors, checks);
    $display("PASS tb_gk_regs: %0d checks", checks);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "FAIL tb_gk_regs: time-out");
  end

endmodule
