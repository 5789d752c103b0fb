// ============================================================================
// tb_gk_fill.sv : fill and eviction engine unit testbench
// ============================================================================
`include "gk_defs.vh"

module tb_gk_fill;

  // ==========================================================================
  // Build
  // ==========================================================================
  localparam int NUM_SP  = `GK_NUM_SP;
  localparam int NUM_NP  = `GK_NUM_NP;
  localparam int BANKS   = `GK_BANKS;
  localparam int SET_W   = `GK_SET_W;
  localparam int WAYS    = `GK_WAYS;
  localparam int WAY_W   = `GK_WAY_W;
  localparam int ENTRY_W = `GK_TRK_W;
  localparam int NEAR_AW = `GK_NEAR_AW;
  localparam int TAG_W   = `GK_PORT_TAG_W;
  localparam int BUF_W   = `GK_FILL_BUF_W;
  localparam int OP_W    = `GK_FE_OP_W;
  localparam int CREDITS = `GK_FE_CREDITS;

  typedef logic [511:0] beat_t;
  typedef logic [63:0] strb_t;
  typedef logic [`GK_SSADDR_W-1:0] ssaddr_t;
  typedef logic [`GK_SECTOR_W-1:0] sector_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR [%0d] %s", cycle, text);
  endfunction

  // ==========================================================================
  // Knobs
  // ==========================================================================
  string  test_name;
  int     seed          = 1;
  int     ops_target    = 2000;
  int     ready_pct     = 70;
  int     far_wr_pct    = 70;
  int     far_err_pct   = 0;
  int     far_poison_pct = 0;
  int     wb_poison_pct = 0;
  int     around_pct    = 0;
  int     near_err_pct  = 0;
  int     far_latency   = 40;
  int     near_latency  = 20;
  int     tb_ways       = 4;
  int     tb_sets       = 8;
  int     tb_sectors    = 6;
  int     tb_subs       = 16;
  int     fb_latency    = 40;
  int     full_only     = 0;
  int     l2_mode       = 0;
  bit     far_hold      = 0;
  bit     b_hold        = 0;
  bit     extra_sets    [int];

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic [BANKS-1:0]                      fe_valid;
  logic [BANKS*ENTRY_W-1:0]              fe_entry;
  logic [BANKS*OP_W-1:0]                 fe_op;
  logic [BANKS*`GK_SSADDR_W-1:0]         fe_ssaddr;
  logic [BANKS*`GK_PART_W-1:0]           fe_part;
  logic [BANKS*2-1:0]                    fe_port;
  logic [BANKS*TAG_W-1:0]                fe_tag;
  logic [BANKS*2-1:0]                    fe_beat_first;
  logic [BANKS*2-1:0]                    fe_beat_last;
  logic [BANKS*WAY_W-1:0]                fe_way;
  logic [BANKS-1:0]                      fe_wb_valid;
  logic [BANKS*`GK_SECTOR_W-1:0]         fe_wb_sector;
  logic [BANKS*16-1:0]                   fe_wb_mask;
  logic [BANKS*16-1:0]                   fe_wb_poison;
  logic [BANKS*`GK_PART_W-1:0]           fe_wb_part;
  logic [BANKS*`GK_NT_W-1:0]             fe_nt_slot;
  logic                                  nrd_nt;
  logic                                  nw_nt;
  logic [`GK_NT_W-1:0]                   nw_slot;
  logic                                  ntb_valid;
  logic [BUF_W-1:0]                      ntb_buf;
  logic [`GK_NT_W-1:0]                   nrd_slot;
  logic [BANKS-1:0]                      fe_credit;
  logic [BANKS-1:0]                      fe_wait;
  logic [BANKS-1:0]                      fe_wait_credit;
  logic [BANKS-1:0]                      fsrch_valid;
  logic [BANKS*SET_W-1:0]                fsrch_set;
  logic [BANKS*4-1:0]                    fsrch_sub;
  logic [BANKS*WAYS-1:0]                 fsrch_busy_ways;
  logic [BANKS*WAYS-1:0]                 fsrch_busy_sub;
  logic [BANKS*WAYS-1:0]                 fsrch_wait_ways;
  logic                                  done_valid;
  logic [ENTRY_W-1:0]                    done_entry;
  logic                                  rel_valid;
  logic [SET_W-1:0]                      rel_set;
  logic [NUM_SP-1:0]                     wdb_rd_valid;
  logic [NUM_SP*TAG_W-1:0]               wdb_rd_tag;
  logic [NUM_SP*2-1:0]                   wdb_rd_beat;
  logic [NUM_SP*512-1:0]                 wdb_rd_data;
  logic [NUM_SP*64-1:0]                  wdb_rd_strb;
  logic [NUM_SP-1:0]                     wdone_valid;
  logic [NUM_SP*TAG_W-1:0]               wdone_tag;
  logic [NUM_SP*2-1:0]                   wdone_resp;
  logic [NUM_SP-1:0]                     rd_valid;
  logic [NUM_SP-1:0]                     rd_ready;
  logic [NUM_SP*TAG_W-1:0]               rd_tag;
  logic [NUM_SP*2-1:0]                   rd_beat;
  logic [NUM_SP*512-1:0]                 rd_data;
  logic [NUM_SP-1:0]                     rd_poison;
  logic [NUM_SP*2-1:0]                   rd_resp;
  logic                                  nw_valid;
  logic                                  nw_ready;
  logic [NEAR_AW-1:0]                    nw_addr;
  logic [BUF_W-1:0]                      nw_buf;
  logic [1:0]                            nw_beat_first;
  logic [1:0]                            nw_beat_last;
  logic [NUM_NP-1:0]                     nwd_valid;
  logic [NUM_NP-1:0]                     nwd_ready;
  logic [NUM_NP*512-1:0]                 nwd_data;
  logic [NUM_NP*64-1:0]                  nwd_strb;
  logic [NUM_NP-1:0]                     nwd_last;
  logic [NUM_NP-1:0]                     nb_valid;
  logic [NUM_NP*BUF_W-1:0]               nb_buf;
  logic [NUM_NP*2-1:0]                   nb_resp;
  logic                                  nrd_valid;
  logic                                  nrd_ready;
  logic [NEAR_AW-1:0]                    nrd_addr;
  logic [BUF_W-1:0]                      nrd_buf;
  logic [NUM_NP-1:0]                     nrr_valid;
  logic [NUM_NP-1:0]                     nrr_ready;
  logic [NUM_NP*BUF_W-1:0]               nrr_buf;
  logic [NUM_NP*2-1:0]                   nrr_beat;
  logic [NUM_NP*512-1:0]                 nrr_data;
  logic [NUM_NP*2-1:0]                   nrr_resp;
  logic                                  frd_valid;
  logic                                  frd_ready;
  logic [BUF_W-1:0]                      frd_buf;
  logic [`GK_SSADDR_W-1:0]               frd_ssaddr;
  logic [1:0]                            frd_beat;
  logic [`GK_PART_W-1:0]                 frd_part;
  logic                                  frr_valid;
  logic                                  frr_ready;
  logic [BUF_W-1:0]                      frr_buf;
  logic [1:0]                            frr_beat;
  logic [511:0]                          frr_data;
  logic                                  frr_poison;
  logic [1:0]                            frr_resp;
  logic                                  fwr_valid;
  logic                                  fwr_ready;
  logic [BUF_W-1:0]                      fwr_buf;
  logic [`GK_SSADDR_W-1:0]               fwr_ssaddr;
  logic [`GK_PART_W-1:0]                 fwr_part;
  logic [1:0]                            fwr_beat_first;
  logic [1:0]                            fwr_beat_last;
  logic                                  fwd_valid;
  logic                                  fwd_ready;
  logic [511:0]                          fwd_data;
  logic [63:0]                           fwd_strb;
  logic                                  fwd_poison;
  logic                                  fwd_last;
  logic                                  fb_valid;
  logic [BUF_W-1:0]                      fb_buf;
  logic [1:0]                            fb_resp;
  logic                                  idle;
  logic                                  fix_valid;
  logic                                  fix_ready;
  logic [`GK_SSADDR_W-1:0]               fix_ssaddr;
  logic [WAY_W-1:0]                      fix_way;
  logic                                  fix_done;
  logic [`GK_NUM_PART-1:0]               fq_rd_work;
  logic                                  fq_rd_room;
  logic [`GK_NUM_PART-1:0]               fq_wr_work;
  logic                                  fq_wr_room;
  logic [BUF_W:0]                        fq_wr_waiting;
  logic                                  fq_force;
  logic                                  fq_grant_valid;
  logic                                  fq_grant_write;
  logic [`GK_PART_W-1:0]                 fq_grant_part;

  // Far issue grants: a random partition with work, in a random direction,
  // in about grant_pct of the cycles
  int grant_pct = 80;
  always_comb begin
    automatic int pick_rd = -1;
    automatic int pick_wr = -1;
    automatic int start = int'(grant_seed % `GK_NUM_PART);
    for (int step = 0; step < `GK_NUM_PART; step++) begin
      automatic int part = (start + step) % `GK_NUM_PART;
      if (pick_rd < 0 && fq_rd_work[part]) pick_rd = part;
      if (pick_wr < 0 && fq_wr_work[part]) pick_wr = part;
    end
    fq_grant_valid = 1'b0;
    fq_grant_write = 1'b0;
    fq_grant_part  = '0;
    if (grant_on) begin
      if (pick_wr >= 0 && fq_wr_room && (grant_write_first || pick_rd < 0 || !fq_rd_room)) begin
        fq_grant_valid = 1'b1;
        fq_grant_write = 1'b1;
        fq_grant_part  = `GK_PART_W'(pick_wr);
      end else if (pick_rd >= 0 && fq_rd_room) begin
        fq_grant_valid = 1'b1;
        fq_grant_part  = `GK_PART_W'(pick_rd);
      end
    end
  end

  int unsigned grant_seed;
  bit          grant_on;
  bit          grant_write_first;
  always @(posedge clk) begin
    grant_seed        <= $urandom;
    grant_on          <= ($urandom_range(99, 0) < grant_pct);
    grant_write_first <= $urandom_range(1, 0);
  end

  gk_fill_engine u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fe_valid        (fe_valid),
      .fe_entry        (fe_entry),
      .fe_op           (fe_op),
      .fe_ssaddr       (fe_ssaddr),
      .fe_part         (fe_part),
      .fe_port         (fe_port),
      .fe_tag          (fe_tag),
      .fe_beat_first   (fe_beat_first),
      .fe_beat_last    (fe_beat_last),
      .fe_way          (fe_way),
      .fe_wb_valid     (fe_wb_valid),
      .fe_wb_sector    (fe_wb_sector),
      .fe_wb_mask      (fe_wb_mask),
      .fe_wb_poison    (fe_wb_poison),
      .fe_wb_part      (fe_wb_part),
      .fe_nt_slot      (fe_nt_slot),
      .fe_credit       (fe_credit),
      .fe_wait         (fe_wait),
      .fe_wait_credit  (fe_wait_credit),
      .fsrch_valid     (fsrch_valid),
      .fsrch_set       (fsrch_set),
      .fsrch_sub       (fsrch_sub),
      .fsrch_busy_ways (fsrch_busy_ways),
      .fsrch_busy_sub  (fsrch_busy_sub),
      .fsrch_wait_ways (fsrch_wait_ways),
      .fsrch_sector    ('0),
      .fsrch_sector_held(),
      .done_valid      (done_valid),
      .done_entry      (done_entry),
      .rel_valid       (rel_valid),
      .rel_set         (rel_set),
      .wdb_rd_valid    (wdb_rd_valid),
      .wdb_rd_tag      (wdb_rd_tag),
      .wdb_rd_beat     (wdb_rd_beat),
      .wdb_rd_data     (wdb_rd_data),
      .wdb_rd_strb     (wdb_rd_strb),
      .wdone_valid     (wdone_valid),
      .wdone_tag       (wdone_tag),
      .wdone_resp      (wdone_resp),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd_tag          (rd_tag),
      .rd_beat         (rd_beat),
      .rd_data         (rd_data),
      .rd_poison       (rd_poison),
      .rd_resp         (rd_resp),
      .nw_valid        (nw_valid),
      .nw_ready        (nw_ready),
      .nw_addr         (nw_addr),
      .nw_buf          (nw_buf),
      .nw_beat_first   (nw_beat_first),
      .nw_beat_last    (nw_beat_last),
      .nw_nt           (nw_nt),
      .nw_slot         (nw_slot),
      .nwd_valid       (nwd_valid),
      .nwd_ready       (nwd_ready),
      .nwd_data        (nwd_data),
      .nwd_strb        (nwd_strb),
      .nwd_last        (nwd_last),
      .nb_valid        (nb_valid),
      .nb_buf          (nb_buf),
      .nb_resp         (nb_resp),
      .ntb_valid       (ntb_valid),
      .ntb_buf         (ntb_buf),
      .nrd_valid       (nrd_valid),
      .nrd_ready       (nrd_ready),
      .nrd_addr        (nrd_addr),
      .nrd_buf         (nrd_buf),
      .nrd_nt          (nrd_nt),
      .nrd_slot        (nrd_slot),
      .nrr_valid       (nrr_valid),
      .nrr_ready       (nrr_ready),
      .nrr_buf         (nrr_buf),
      .nrr_beat        (nrr_beat),
      .nrr_data        (nrr_data),
      .nrr_resp        (nrr_resp),
      .ntr_valid       (),
      .ntr_ready       (1'b1),
      .ntr_slot        (),
      .ntr_port        (),
      .ntr_tag         (),
      .ntr_beat_first  (),
      .ntr_beat_last   (),
      .ntr_entry       (),
      .nt_poison_valid (),
      .nt_poison_slot  (),
      .frd_valid       (frd_valid),
      .frd_ready       (frd_ready),
      .frd_buf         (frd_buf),
      .frd_ssaddr      (frd_ssaddr),
      .frd_beat        (frd_beat),
      .frd_part        (frd_part),
      .frr_valid       (frr_valid),
      .frr_ready       (frr_ready),
      .frr_buf         (frr_buf),
      .frr_beat        (frr_beat),
      .frr_data        (frr_data),
      .frr_poison      (frr_poison),
      .frr_resp        (frr_resp),
      .fwr_valid       (fwr_valid),
      .fwr_ready       (fwr_ready),
      .fwr_buf         (fwr_buf),
      .fwr_ssaddr      (fwr_ssaddr),
      .fwr_part        (fwr_part),
      .fwr_beat_first  (fwr_beat_first),
      .fwr_beat_last   (fwr_beat_last),
      .fwd_valid       (fwd_valid),
      .fwd_ready       (fwd_ready),
      .fwd_data        (fwd_data),
      .fwd_strb        (fwd_strb),
      .fwd_poison      (fwd_poison),
      .fwd_last        (fwd_last),
      .fb_valid        (fb_valid),
      .fb_buf          (fb_buf),
      .fb_resp         (fb_resp),
      .fix_valid       (fix_valid),
      .fix_ready       (fix_ready),
      .fix_ssaddr      (fix_ssaddr),
      .fix_way         (fix_way),
      .fix_done        (fix_done),
      .fq_rd_work      (fq_rd_work),
      .fq_rd_room      (fq_rd_room),
      .fq_wr_work      (fq_wr_work),
      .fq_wr_room      (fq_wr_room),
      .fq_wr_waiting   (fq_wr_waiting),
      .fq_force        (fq_force),
      .fq_grant_valid  (fq_grant_valid),
      .fq_grant_write  (fq_grant_write),
      .fq_grant_part   (fq_grant_part),
      .idle            (idle)
  );

  // ==========================================================================
  // Data patterns
  // ==========================================================================
  function automatic beat_t pattern(longint key, longint salt);
    beat_t  value;
    longint mix;
    mix = key * 64'h9E37_79B9_7F4A_7C15 ^ salt;
    for (int word = 0; word < 8; word++) begin
      mix = mix ^ (mix >> 29);
      mix = mix * 64'hBF58_476D_1CE4_E5B9 + word;
      mix = mix ^ (mix >> 32);
      value[word*64+:64] = mix;
    end
    return value;
  endfunction

  function automatic beat_t merge(beat_t old_data, beat_t new_data, strb_t strb);
    automatic beat_t value = old_data;
    for (int index = 0; index < 64; index++) begin
      if (strb[index]) value[index*8+:8] = new_data[index*8+:8];
    end
    return value;
  endfunction

  // Memories and their expected images, one beat per key
  beat_t far_mem    [longint];
  beat_t far_exp    [longint];
  beat_t nt_mem     [longint];

  // NT read fills: expected slot data, the entry filling each slot, whether
  // that entry is done, and the store acknowledgements still to send
  beat_t nt_exp        [longint];
  int    nt_fill_entry [int];
  bit    nt_fill_done  [int];
  int    ntb_q         [$];
  int    ntb_slot_q    [$];
  int    nt_fills_written = 0;
  beat_t near_mem   [longint];
  beat_t near_exp   [longint];

  function automatic longint far_key(ssaddr_t ssaddr, int beat);
    return (longint'(ssaddr) << 2) | beat;
  endfunction

  function automatic beat_t far_read(longint key);
    if (far_mem.exists(key)) return far_mem[key];
    return pattern(key, 64'h0F0F);
  endfunction

  function automatic beat_t far_expect(longint key);
    if (far_exp.exists(key)) return far_exp[key];
    return pattern(key, 64'h0F0F);
  endfunction

  function automatic beat_t near_read(longint key);
    if (near_mem.exists(key)) return near_mem[key];
    return pattern(key, 64'h7777);
  endfunction

  function automatic beat_t near_expect(longint key);
    if (near_exp.exists(key)) return near_exp[key];
    return pattern(key, 64'h7777);
  endfunction

  function automatic longint near_key(int set, int way, int sub, int beat);
    return (((longint'(set) * WAYS + way) * 16 + sub) * 4) + beat;
  endfunction

  // ==========================================================================
  // Reference tag state and busy tracking
  // ==========================================================================
  typedef struct {
    bit       valid;
    sector_t  sector;
    bit [15:0] vmask;
    bit [15:0] dmask;
  } way_t;

  way_t tags       [int][int];
  int   busy_sub   [longint];

  function automatic longint loc_key(int set, int way, int sub);
    return (longint'(set) * WAYS + way) * 16 + sub;
  endfunction

  function automatic bit loc_busy(int set, int way, int sub);
    return busy_sub.exists(loc_key(set, way, sub)) && busy_sub[loc_key(set, way, sub)] > 0;
  endfunction

  function automatic bit way_busy(int set, int way);
    for (int sub = 0; sub < 16; sub++) if (loc_busy(set, way, sub)) return 1;
    return 0;
  endfunction

  function automatic void busy_add(int set, int way, int sub, int delta);
    automatic longint key = loc_key(set, way, sub);
    if (!busy_sub.exists(key)) busy_sub[key] = 0;
    busy_sub[key] += delta;
    if (busy_sub[key] < 0) fail($sformatf("busy count below zero at set %0d way %0d sub %0d", set, way, sub));
  endfunction

  // ==========================================================================
  // Dispatch bookkeeping
  // ==========================================================================
  typedef struct {
    int      bank;
    int      entry;
    int      op;
    ssaddr_t ssaddr;
    int      part;
    int      port;
    int      tag;
    int      first;
    int      last;
    int      way;
    bit      wb_valid;
    sector_t wb_sector;
    bit [15:0] wb_mask;
    bit [15:0] wb_poison;
    int      wb_part;
    int      nt_slot;
    bit      waits;
  } disp_t;

  disp_t pending    [BANKS][$];
  int    credits    [BANKS];
  int    wait_credits[BANKS];
  int    passed_dispatches = 0;
  bit    entry_busy [int];
  disp_t entry_op   [int];
  bit    entry_wdone[int];
  bit    rtag_busy  [int];

  // A main-array read fill is reported done when it is placed, and its
  // operation stays open here until its near write is acknowledged and
  // any fix-up has been made
  disp_t early_op   [int];
  bit    early_acked[int];
  int    early_next = 0;
  int    nw_early_by_buf[int];
  bit    wtag_busy  [int];
  int    ops_made   = 0;
  int    ops_done   = 0;
  int    next_entry = 0;
  longint last_progress = 0;

  // Expected port read beats by port and tag
  beat_t  exp_rd_data  [int];
  int     exp_rd_next  [int];
  int     exp_rd_last  [int];
  bit     exp_rd_pois  [int];
  ssaddr_t exp_rd_ss   [int];

  // Write data buffer contents by port and tag
  beat_t  wdb_data     [int];
  strb_t  wdb_strb     [int];

  // Far writes still expected, by sub-sector address
  int     exp_fw       [ssaddr_t];
  int     exp_fw_part  [ssaddr_t][$];
  // Kind of each expected far write of an address, in dispatch order
  bit     exp_fw_around[ssaddr_t][$];
  bit     exp_fw_pois  [ssaddr_t][$];

  // Far read error and poison seen for a subsector being filled
  bit     far_err_seen [ssaddr_t];

  // Write-arounds in flight: write data key and beats per subsector, count
  // per sector, buffers of issued ones and their far B errors
  int     around_key   [ssaddr_t][$];
  int     around_first [ssaddr_t][$];
  int     around_last  [ssaddr_t][$];
  int     around_busy  [sector_t];
  bit     around_buf   [int];
  bit     around_berr  [ssaddr_t];
  int     exp_crit     [ssaddr_t];
  bit [3:0] rdo_err_by_buf [int];
  int     nw_entry_by_buf [int];
  bit     entry_nerr   [int];
  int     exp_part     [ssaddr_t];
  bit     far_pois_seen[longint];

  // Data slots held by fills, from the table state
  function automatic int fills_held();
    automatic int count = 0;
    for (int index = 0; index < (1 << BUF_W); index++)
      if (u_dut.u_table.data_reg[index] && !u_dut.u_table.wb_reg[index] &&
          (u_dut.u_table.op_mem[index] == `GK_FE_READ_FILL || u_dut.u_table.op_mem[index] == `GK_FE_WRITE_FILL))
        count++;
    return count;
  endfunction

  int op_count [8];
  int max_fills = 0;
  int max_slots = 0;
  int raw_holds = 0;
  int waw_holds = 0;
  int link_waits = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (fills_held() > max_fills) max_fills = fills_held();
      if ($countones(u_dut.u_slots.live_reg) > max_slots) max_slots = $countones(u_dut.u_slots.live_reg);
      for (int b = 0; b < BANKS; b++)
        if (u_dut.raw_wait[b]) raw_holds++;
      for (int index = 0; index < (1 << BUF_W); index++) begin
        if (u_dut.u_table.busy_reg[index] && u_dut.u_table.wb_reg[index] && !u_dut.u_table.fwr_sent_reg[index] &&
            u_dut.u_table.stored_reg[index] == 4'hF && !u_dut.slot_dep_clear[u_dut.u_table.slot_mem[index]]) waw_holds++;
        if (u_dut.u_table.busy_reg[index] && !u_dut.u_table.wb_reg[index] && u_dut.u_table.link_reg[index] &&
            u_dut.slot_rdo_busy[u_dut.u_table.slot_mem[index]]) link_waits++;
      end
    end
  end
  // Table access timing. A record or buffer is never read in the cycle that
  // writes it, and the tight test must show reads in the first cycle after
  // the write, reads of one record in consecutive cycles, and records that
  // wait behind an older record of their sector.
  int     rdo_after_alloc = 0;
  int     rdo_same_alloc  = 0;
  int     rdo_back2back   = 0;
  int     rec_chained     = 0;
  int     buf_after_alloc = 0;
  bit     alloc_seen_reg  = 0;
  int     alloc_idx_reg   = 0;
  bit     buf_alloc_reg   = 0;
  int     buf_alloc_idx   = 0;
  bit     rdo_seen_reg    = 0;
  int     rdo_slot_reg    = 0;
  sector_t rec_sector [int];
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_seen_reg <= 0;
      buf_alloc_reg  <= 0;
      rdo_seen_reg   <= 0;
    end else begin
      if (u_dut.rdo_take) begin
        if (u_dut.slot_alloc && u_dut.slot_alloc_idx == u_dut.rdo_slot) rdo_same_alloc++;
        if (alloc_seen_reg && alloc_idx_reg == int'(u_dut.rdo_slot)) rdo_after_alloc++;
        if (rdo_seen_reg && rdo_slot_reg == int'(u_dut.rdo_slot)) rdo_back2back++;
      end
      if (u_dut.slot_alloc) begin
        for (int index = 0; index < `GK_WB_RECORDS; index++)
          if (u_dut.wb_live[index] && rec_sector.exists(index) && index != int'(u_dut.slot_alloc_idx) &&
              rec_sector[index] == u_dut.u_slots.alloc_sector) begin
            rec_chained++;
            break;
          end
        rec_sector[int'(u_dut.slot_alloc_idx)] = u_dut.u_slots.alloc_sector;
      end
      if (buf_alloc_reg && ((u_dut.copy_load && int'(u_dut.copy_pick) == buf_alloc_idx) ||
                            (u_dut.frd_load && int'(u_dut.frd_pick) == buf_alloc_idx)))
        buf_after_alloc++;
      alloc_seen_reg <= u_dut.slot_alloc;
      alloc_idx_reg  <= int'(u_dut.slot_alloc_idx);
      buf_alloc_reg  <= u_dut.alloc_valid;
      buf_alloc_idx  <= int'(u_dut.u_pop.free_low);
      rdo_seen_reg   <= u_dut.rdo_take;
      rdo_slot_reg   <= int'(u_dut.rdo_slot);
    end
  end

  // Buffer field RAMs. No row may be read in the cycle that writes it,
  // because the RAM would return the old word. Reads in the first cycle
  // after the write and reads of one row in consecutive cycles are counted.
  localparam int FIELD_RAMS = 6;
  string       field_ram_name[FIELD_RAMS] = '{"far read", "near write", "far write", "read-out", "done", "fix-up"};
  logic [FIELD_RAMS-1:0] field_re;
  logic [FIELD_RAMS-1:0] field_we;
  logic [BUF_W-1:0]      field_raddr[FIELD_RAMS];
  logic [BUF_W-1:0]      field_waddr[FIELD_RAMS];
  int                    field_same[FIELD_RAMS];
  int                    field_after[FIELD_RAMS];
  int                    field_b2b[FIELD_RAMS];
  logic [FIELD_RAMS-1:0] field_re_reg;
  logic [FIELD_RAMS-1:0] field_we_reg;
  logic [BUF_W-1:0]      field_raddr_reg[FIELD_RAMS];
  logic [BUF_W-1:0]      field_waddr_reg[FIELD_RAMS];

  assign field_re[0]    = u_dut.u_issue.u_frd_fields.re;
  assign field_we[0]    = u_dut.u_issue.u_frd_fields.we;
  assign field_raddr[0] = u_dut.u_issue.u_frd_fields.raddr;
  assign field_waddr[0] = u_dut.u_issue.u_frd_fields.waddr;
  assign field_re[1]    = u_dut.u_issue.u_nw_fields.re;
  assign field_we[1]    = u_dut.u_issue.u_nw_fields.we;
  assign field_raddr[1] = u_dut.u_issue.u_nw_fields.raddr;
  assign field_waddr[1] = u_dut.u_issue.u_nw_fields.waddr;
  assign field_re[2]    = u_dut.u_issue.u_fwr_fields.re && !u_dut.buf_wb[u_dut.u_issue.u_fwr_fields.raddr];
  assign field_we[2]    = u_dut.u_issue.u_fwr_fields.we;
  assign field_raddr[2] = u_dut.u_issue.u_fwr_fields.raddr;
  assign field_waddr[2] = u_dut.u_issue.u_fwr_fields.waddr;
  assign field_re[3]    = u_dut.u_issue.u_rdo_fields.re && u_dut.buf_wb[u_dut.u_issue.u_rdo_fields.raddr];
  assign field_we[3]    = u_dut.u_issue.u_rdo_fields.we;
  assign field_raddr[3] = u_dut.u_issue.u_rdo_fields.raddr;
  assign field_waddr[3] = u_dut.u_issue.u_rdo_fields.waddr;
  assign field_re[4]    = u_dut.u_report.u_entries.re;
  assign field_we[4]    = u_dut.u_report.u_entries.we;
  assign field_raddr[4] = u_dut.u_report.u_entries.raddr;
  assign field_waddr[4] = u_dut.u_report.u_entries.waddr;
  assign field_re[5]    = u_dut.u_fixup.u_fields.re;
  assign field_we[5]    = u_dut.u_fixup.u_fields.we;
  assign field_raddr[5] = u_dut.u_fixup.u_fields.raddr;
  assign field_waddr[5] = u_dut.u_fixup.u_fields.waddr;

  always @(posedge clk) begin
    if (!rst_n) begin
      field_re_reg <= '0;
      field_we_reg <= '0;
    end else begin
      for (int ram = 0; ram < FIELD_RAMS; ram++) begin
        if (field_re[ram]) begin
          if (field_we[ram] && field_raddr[ram] == field_waddr[ram]) field_same[ram]++;
          if (field_we_reg[ram] && field_raddr[ram] == field_waddr_reg[ram]) field_after[ram]++;
          if (field_re_reg[ram] && field_raddr[ram] == field_raddr_reg[ram]) field_b2b[ram]++;
        end
        field_raddr_reg[ram] <= field_raddr[ram];
        field_waddr_reg[ram] <= field_waddr[ram];
      end
      field_re_reg <= field_re;
      field_we_reg <= field_we;
    end
  end

  // The engine must not report idle while a dispatched entry is open; a
  // dispatch reaches the queue one cycle after it is presented. Entries
  // still waiting in the testbench's bank queues are not dispatched yet.
  int idle_open = 0;
  always @(posedge clk) begin
    automatic int open_now = 0;
    if (rst_n) begin
      foreach (entry_busy[e]) if (entry_busy[e]) open_now++;
      for (int b = 0; b < BANKS; b++) open_now -= pending[b].size();
      idle_open = (idle && open_now > 0 && !(|fe_valid)) ? idle_open + 1 : 0;
      if (idle_open == 2) fail($sformatf("idle with %0d entries open", open_now));
    end else begin
      idle_open = 0;
    end
  end

  // Nor while it drives a request or still owes a port read beats. Owed
  // beats count from the dispatch, so the same one-cycle allowance applies.
  int owed_beats = 0;
  int idle_driving = 0;
  always @(posedge clk) begin
    automatic bit driving;
    if (rst_n) begin
      for (int b = 0; b < BANKS; b++)
        if (fe_valid[b] && (fe_op[b*OP_W+:OP_W] == `GK_FE_READ_FILL || fe_op[b*OP_W+:OP_W] == `GK_FE_POISON_READ))
          owed_beats += int'(fe_beat_last[b*2+:2]) - int'(fe_beat_first[b*2+:2]) + 1;
      for (int p = 0; p < NUM_SP; p++) if (rd_valid[p] && rd_ready[p]) owed_beats--;
      driving = (|rd_valid) || nw_valid || (|nwd_valid) || nrd_valid || frd_valid || fwr_valid || fwd_valid ||
                fix_valid;
      idle_driving = (idle && (driving || owed_beats > 0)) ? idle_driving + 1 : 0;
      if (idle_driving == 2)
        fail($sformatf("idle while driving a request or owing %0d read beats (rd_valid %b)", owed_beats, rd_valid));
    end else begin
      owed_beats = 0;
      idle_driving = 0;
    end
  end

  // The forward stage must not call itself idle while read data it forwards
  // is presented to a port. The engine's own idle also waits for other
  // units, which can hide a wrong stage idle.
  always @(posedge clk) begin
    if (rst_n && u_dut.u_forward.idle && (|rd_valid))
      fail($sformatf("forward stage idle while read data is presented (rd_valid %b)", rd_valid));
  end

  int held_bound = 500;
  int held_cycles [2];

  int far_writes = 0;
  int far_reads  = 0;
  int readouts   = 0;
  int rel_count  = 0;

  function automatic int ptkey(int port, int tag);
    return port * 256 + tag;
  endfunction

  function automatic int set_of(int index);
    // spread the test sets over all banks and over both near ports
    return (index * 37 + 5) % (1 << SET_W);
  endfunction

  function automatic sector_t sector_of(int set, int tagv);
    return sector_t'((longint'(tagv + 1) << SET_W) | set);
  endfunction

  function automatic int free_entry();
    for (int attempt = 0; attempt < (1 << ENTRY_W); attempt++) begin
      automatic int candidate = (next_entry + attempt) % (1 << ENTRY_W);
      if (!entry_busy.exists(candidate) || !entry_busy[candidate]) begin
        next_entry = candidate + 1;
        return candidate;
      end
    end
    return -1;
  endfunction

  function automatic int free_tag(int port, bit write);
    for (int attempt = 0; attempt < 128; attempt++) begin
      automatic int candidate = $urandom_range(127, 0);
      automatic int key = ptkey(port, candidate);
      if (write ? (!wtag_busy.exists(key) || !wtag_busy[key])
                : (!rtag_busy.exists(key) || !rtag_busy[key]))
        return candidate;
    end
    return -1;
  endfunction

  // Apply one dispatch to the reference images and book-keeping
  function automatic void apply(disp_t d);
    automatic int set = int'(d.ssaddr[4+:SET_W]);
    automatic int sub = int'(d.ssaddr[3:0]);
    automatic int key = ptkey(d.port, d.tag);

    if (d.wb_valid) begin
      for (int s = 0; s < 16; s++) begin
        if (d.wb_mask[s]) begin
          automatic ssaddr_t wss = {d.wb_sector, 4'(s)};
          for (int b = 0; b < 4; b++)
            far_exp[far_key(wss, b)] = (d.op == `GK_FE_NT_CLEAN) ? nt_mem[d.nt_slot * 4 + b] :
                                                                   near_expect(near_key(set, d.way, s, b));
          if (!exp_fw.exists(wss)) exp_fw[wss] = 0;
          exp_fw[wss]++;
          exp_fw_pois[wss].push_back(d.wb_poison[s]);
          exp_fw_part[wss].push_back(d.wb_part);
          exp_fw_around[wss].push_back(1'b0);
          if (d.op != `GK_FE_NT_CLEAN) busy_add(set, d.way, s, 1);
        end
      end
    end

    if (d.op == `GK_FE_READ_FILL || d.op == `GK_FE_WRITE_FILL || d.op == `GK_FE_NT_READ_FILL) begin
      exp_crit[d.ssaddr] = d.first;
      exp_part[d.ssaddr] = d.part;
    end

    case (d.op)
      `GK_FE_READ_FILL: begin
        for (int b = 0; b < 4; b++) begin
          exp_rd_data[key * 4 + b] = far_expect(far_key(d.ssaddr, b));
          near_exp[near_key(set, d.way, sub, b)] = far_expect(far_key(d.ssaddr, b));
        end
        exp_rd_next[key] = d.first;
        exp_rd_last[key] = d.last;
        exp_rd_pois[key] = 0;
        exp_rd_ss[key]   = d.ssaddr;
        rtag_busy[key]   = 1;
      end
      // An NT read fill forwards like a main-array one and writes its slot
      `GK_FE_NT_READ_FILL: begin
        for (int b = 0; b < 4; b++) begin
          exp_rd_data[key * 4 + b] = far_expect(far_key(d.ssaddr, b));
          nt_exp[d.nt_slot * 4 + b] = far_expect(far_key(d.ssaddr, b));
        end
        exp_rd_next[key] = d.first;
        exp_rd_last[key] = d.last;
        exp_rd_pois[key] = 0;
        exp_rd_ss[key]   = d.ssaddr;
        rtag_busy[key]   = 1;
        nt_fill_entry[d.nt_slot] = d.entry;
      end
      `GK_FE_POISON_READ: begin
        for (int b = 0; b < 4; b++) exp_rd_data[key * 4 + b] = '0;
        exp_rd_next[key] = d.first;
        exp_rd_last[key] = d.last;
        exp_rd_pois[key] = 1;
        rtag_busy[key]   = 1;
      end
      `GK_FE_WRITE_HIT, `GK_FE_WRITE_FILL, `GK_FE_WRITE_FULL: begin
        for (int b = 0; b < 4; b++) begin
          beat_t base;
          beat_t wdata;
          strb_t wstrb;
          if (d.op == `GK_FE_WRITE_HIT) base = near_expect(near_key(set, d.way, sub, b));
          else base = far_expect(far_key(d.ssaddr, b));
          wdata = wdb_data[key * 4 + b];
          wstrb = wdb_strb[key * 4 + b];
          if (b >= d.first && b <= d.last) base = merge(base, wdata, wstrb);
          near_exp[near_key(set, d.way, sub, b)] = base;
        end
        wtag_busy[key] = 1;
      end
      // Far write of the touched beats under their own strobes
      `GK_FE_WRITE_AROUND: begin
        for (int b = d.first; b <= d.last; b++)
          far_exp[far_key(d.ssaddr, b)] = merge(far_expect(far_key(d.ssaddr, b)),
                                                wdb_data[key * 4 + b], wdb_strb[key * 4 + b]);
        if (!exp_fw.exists(d.ssaddr)) exp_fw[d.ssaddr] = 0;
        exp_fw[d.ssaddr]++;
        exp_fw_pois[d.ssaddr].push_back(1'b0);
        exp_fw_part[d.ssaddr].push_back(d.part);
        exp_fw_around[d.ssaddr].push_back(1'b1);
        around_key[d.ssaddr].push_back(key);
        around_first[d.ssaddr].push_back(d.first);
        around_last[d.ssaddr].push_back(d.last);
        if (!around_busy.exists(d.ssaddr[4+:`GK_SECTOR_W])) around_busy[d.ssaddr[4+:`GK_SECTOR_W]] = 0;
        around_busy[d.ssaddr[4+:`GK_SECTOR_W]]++;
        wtag_busy[key] = 1;
      end
      default: ;
    endcase

    if (d.op != `GK_FE_NONE && d.op != `GK_FE_POISON_READ && d.op != `GK_FE_WRITE_AROUND &&
        d.op != `GK_FE_NT_CLEAN && d.op != `GK_FE_NT_READ_FILL)
      busy_add(set, d.way, sub, 1);
    entry_busy[d.entry] = 1;
    entry_op[d.entry]   = d;
    entry_wdone[d.entry] = 0;
    entry_nerr[d.entry] = 0;
    pending[d.bank].push_back(d);
    if (d.op < 8) op_count[d.op]++;
    ops_made++;
  endfunction

  // Make write data for a write piece
  function automatic void make_wdb(int port, int tag, int first, int last, bit full);
    automatic int key = ptkey(port, tag);
    for (int b = 0; b < 4; b++) begin
      wdb_data[key * 4 + b] = pattern(longint'($urandom) << 8 | b, 64'h5A5A);
      if (full) wdb_strb[key * 4 + b] = '1;
      else if (b >= first && b <= last) wdb_strb[key * 4 + b] = {$urandom, $urandom};
      else wdb_strb[key * 4 + b] = '0;
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Generate one request in the style of a tag bank: hits, fills into a
  // present sector, and misses that evict a way that is not busy.
  function automatic bit generate_one(int set_index, bit force_read, bit force_full_write);
    disp_t d;
    int    set   = set_of(set_index);
    int    bank  = set % BANKS;
    int    tagv  = $urandom_range(tb_sectors - 1, 0);
    automatic sector_t sector = sector_of(set, tagv);
    int    sub   = $urandom_range(tb_subs - 1, 0);
    int    kind  = $urandom_range(99, 0);
    bit    write = force_full_write || (!force_read && kind < 45);
    int    way   = -1;
    int    first = $urandom_range(3, 0);
    int    last  = $urandom_range(3, first);
    int    entry;
    int    port  = $urandom_range(NUM_SP - 1, 0);
    int    tag;

    if (pending[bank].size() >= 8) return 0;
    entry = free_entry();
    if (entry < 0) return 0;
    tag = free_tag(port, write);
    if (tag < 0) return 0;

    d = '{default: 0};
    d.bank = bank; d.entry = entry; d.port = port; d.tag = tag;
    d.part = $urandom_range(7, 0);
    d.wb_part = $urandom_range(7, 0);

    // Poison read or maintenance write-back now and then
    if (!force_read && !force_full_write && kind >= 97 && $urandom_range(3, 0) == 0) begin
      d.op = `GK_FE_POISON_READ;
      d.ssaddr = {sector, 4'(sub)};
      d.first = first; d.last = last;
      apply(d);
      return 1;
    end

    for (int w = 0; w < tb_ways; w++) begin
      if (tags[set].exists(w) && tags[set][w].valid && tags[set][w].sector == sector) way = w;
    end

    // The tracker keeps every other request of a sector behind a write-around
    if (around_busy.exists(sector) && around_busy[sector] > 0) return 0;

    // Write miss in a poisoned set
    if (write && !force_full_write && way < 0 && $urandom_range(99, 0) < around_pct) begin
      d.op = `GK_FE_WRITE_AROUND;
      d.way = $urandom_range(tb_ways - 1, 0);
      d.ssaddr = {sector, 4'(sub)};
      d.first = first;
      d.last = last;
      make_wdb(port, tag, first, last, 0);
      apply(d);
      return 1;
    end

    if (!force_read && !force_full_write && kind >= 90 && way >= 0) begin
      // clean of a present sector
      if (way_busy(set, way) || tags[set][way].dmask == 0) return 0;
      d.op = `GK_FE_NONE;
      d.way = way;
      d.ssaddr = {sector, 4'd0};
      d.wb_valid = 1;
      d.wb_sector = sector;
      d.wb_mask = tags[set][way].dmask;
      d.wb_poison = '0;
      tags[set][way].dmask = '0;
      apply(d);
      return 1;
    end

    if (force_full_write) begin
      first = 0; last = 3;
    end

    if (way >= 0) begin
      if (loc_busy(set, way, sub)) return 0;
      if (tags[set][way].vmask[sub]) begin
        if (!write) return 0;  // read hit, not the engine's work
        if ($urandom_range(99, 0) < (force_full_write ? 80 : 50)) return 0;
        d.op = `GK_FE_WRITE_HIT;
      end else if (!write) begin
        d.op = `GK_FE_READ_FILL;
      end else if (force_full_write || kind < 12) begin
        d.op = `GK_FE_WRITE_FULL;
        first = 0; last = 3;
      end else begin
        d.op = `GK_FE_WRITE_FILL;
      end
    end else begin
      // miss: choose a victim way that is not busy
      automatic int start = $urandom_range(tb_ways - 1, 0);
      for (int step = 0; step < tb_ways; step++) begin
        automatic int w = (start + step) % tb_ways;
        if (!way_busy(set, w)) begin
          way = w;
          break;
        end
      end
      if (way < 0) return 0;
      if (tags[set].exists(way) && tags[set][way].valid && tags[set][way].dmask != 0) begin
        d.wb_valid = 1;
        d.wb_sector = tags[set][way].sector;
        d.wb_mask = tags[set][way].dmask;
        for (int s = 0; s < 16; s++)
          d.wb_poison[s] = d.wb_mask[s] && ($urandom_range(99, 0) < wb_poison_pct);
      end
      tags[set][way].valid  = 1;
      tags[set][way].sector = sector;
      tags[set][way].vmask  = '0;
      tags[set][way].dmask  = '0;
      if (!write) d.op = `GK_FE_READ_FILL;
      else if (force_full_write || kind < 12) begin
        d.op = `GK_FE_WRITE_FULL;
        first = 0; last = 3;
      end else d.op = `GK_FE_WRITE_FILL;
    end

    d.way = way;
    d.ssaddr = {sector, 4'(sub)};
    d.first = first;
    d.last = last;
    tags[set][way].vmask[sub] = 1;
    if (write) begin
      tags[set][way].dmask[sub] = 1;
      make_wdb(port, tag, first, last, d.op == `GK_FE_WRITE_FULL);
    end
    apply(d);
    return 1;
  endfunction

  // Dispatches that the queue may hold for far memory, as the tag bank
  // classes them. The order behind a waiting dispatch is taken from every
  // open operation, which is never less than what the queue holds.
  function automatic bit shares_sector(disp_t first, disp_t second);
    automatic sector_t first_sector = first.ssaddr[39:4];
    automatic sector_t second_sector = second.ssaddr[39:4];
    return (first_sector == second_sector) || (first.wb_valid && first.wb_sector == second_sector) ||
        (second.wb_valid && second.wb_sector == first_sector) ||
        (first.wb_valid && second.wb_valid && first.wb_sector == second.wb_sector);
  endfunction

  function automatic bit disp_waits(disp_t d);
    automatic int base = d.op & 7;
    if (base == `GK_FE_READ_FILL || base == `GK_FE_WRITE_FILL || d.op == `GK_FE_WRITE_AROUND ||
        d.op == `GK_FE_NT_WRITE_FULL || (d.wb_valid && d.wb_mask != 0))
      return 1;
    foreach (entry_busy[e])
      if (entry_busy[e] && entry_op[e].waits && entry_op[e].bank == d.bank && shares_sector(entry_op[e], d))
        return 1;
    return 0;
  endfunction

  // A dispatch may pass an older one of its bank that waits for a wait
  // credit, as a replay in the tag bank lets it, when they share no set,
  // sector or NT buffer slot
  function automatic bit related(disp_t older, disp_t younger);
    return shares_sector(older, younger) || (older.ssaddr[4+:SET_W] == younger.ssaddr[4+:SET_W]) ||
        (older.op[`GK_FE_NT_BIT] && younger.op[`GK_FE_NT_BIT] && older.nt_slot == younger.nt_slot);
  endfunction

  // Present dispatches with credits
  always @(posedge clk) begin
    if (!rst_n) begin
      fe_valid <= '0;
      fe_wait  <= '0;
      for (int b = 0; b < BANKS; b++) credits[b] = CREDITS;
      for (int b = 0; b < BANKS; b++) wait_credits[b] = CREDITS - 1;
    end else begin
      for (int b = 0; b < BANKS; b++) if (fe_credit[b]) credits[b]++;
      for (int b = 0; b < BANKS; b++) if (fe_wait_credit[b]) wait_credits[b]++;
      fe_valid <= '0;
      for (int b = 0; b < BANKS; b++) begin
        automatic int pick = -1;
        automatic bit pick_waits = 0;
        if (credits[b] > 0 && $urandom_range(99, 0) < 80) begin
          foreach (pending[b][index]) begin
            automatic bit waits = disp_waits(pending[b][index]);
            automatic bit clear = !waits || wait_credits[b] > 0;
            for (int older = 0; older < index; older++)
              if (related(pending[b][older], pending[b][index])) clear = 0;
            if (clear && pick < 0) begin
              pick = index;
              pick_waits = waits;
            end
          end
        end
        if (pick >= 0) begin
          automatic disp_t d = pending[b][pick];
          pending[b].delete(pick);
          if (pick > 0) passed_dispatches++;
          d.waits = pick_waits;
          entry_op[d.entry].waits = pick_waits;
          credits[b]--;
          if (pick_waits) wait_credits[b]--;
          fe_valid[b] <= 1'b1;
          fe_wait[b] <= pick_waits;
          fe_entry[b*ENTRY_W+:ENTRY_W] <= ENTRY_W'(d.entry);
          fe_op[b*OP_W+:OP_W] <= OP_W'(d.op);
          fe_ssaddr[b*`GK_SSADDR_W+:`GK_SSADDR_W] <= d.ssaddr;
          fe_part[b*4+:4] <= 4'(d.part);
          fe_port[b*2+:2] <= 2'(d.port);
          fe_tag[b*TAG_W+:TAG_W] <= TAG_W'(d.tag);
          fe_beat_first[b*2+:2] <= 2'(d.first);
          fe_beat_last[b*2+:2] <= 2'(d.last);
          fe_way[b*WAY_W+:WAY_W] <= WAY_W'(d.way);
          fe_wb_valid[b] <= d.wb_valid;
          fe_wb_sector[b*`GK_SECTOR_W+:`GK_SECTOR_W] <= d.wb_sector;
          fe_wb_mask[b*16+:16] <= d.wb_mask;
          fe_wb_poison[b*16+:16] <= d.wb_poison;
          fe_wb_part[b*4+:4] <= 4'(d.wb_part);
          fe_nt_slot[b*`GK_NT_W+:`GK_NT_W] <= `GK_NT_W'(d.nt_slot);
        end
      end
    end
  end

  // ==========================================================================
  // Write data buffer stand-in
  // ==========================================================================
  always @(posedge clk) begin
    for (int p = 0; p < NUM_SP; p++) begin
      if (wdb_rd_valid[p]) begin
        automatic int key = ptkey(p, int'(wdb_rd_tag[p*TAG_W+:TAG_W]));
        automatic int beat = int'(wdb_rd_beat[p*2+:2]);
        if (!wtag_busy.exists(key) || !wtag_busy[key]) fail($sformatf("write data read of free tag %0d port %0d", key % 256, p));
        wdb_rd_data[p*512+:512] <= wdb_data[key * 4 + beat];
        wdb_rd_strb[p*64+:64]   <= wdb_strb[key * 4 + beat];
      end else begin
        wdb_rd_data[p*512+:512] <= 'x;
        wdb_rd_strb[p*64+:64]   <= 'x;
      end
    end
  end

  // ==========================================================================
  // Slave port read sink and completions
  // ==========================================================================
  always @(posedge clk) begin
    for (int p = 0; p < NUM_SP; p++) rd_ready[p] <= ($urandom_range(99, 0) < ready_pct);
    if (rst_n) begin
      for (int p = 0; p < NUM_SP; p++) begin
        if (rd_valid[p] && rd_ready[p]) begin
          automatic int key = ptkey(p, int'(rd_tag[p*TAG_W+:TAG_W]));
          automatic int beat = int'(rd_beat[p*2+:2]);
          if (!rtag_busy.exists(key) || !rtag_busy[key]) begin
            fail($sformatf("read beat for free tag %0d port %0d", key % 256, p));
          end else begin
            automatic bit exp_pois = exp_rd_pois[key];
            automatic logic [1:0] exp_resp = 2'b00;
            if (!exp_rd_pois[key]) begin
              exp_pois = far_pois_seen.exists(far_key(exp_rd_ss[key], beat)) && far_pois_seen[far_key(exp_rd_ss[key], beat)];
              if (far_err_seen.exists(exp_rd_ss[key]) && far_err_seen[exp_rd_ss[key]]) begin
                exp_resp = `GK_RESP_SLVERR;
                exp_pois = 1'b1;
              end
            end
            if (beat != exp_rd_next[key]) fail($sformatf("port %0d tag %0d beat %0d, expected beat %0d", p, key % 256, beat, exp_rd_next[key]));
            else if (rd_data[p*512+:512] !== exp_rd_data[key * 4 + beat]) fail($sformatf("port %0d tag %0d beat %0d data mismatch", p, key % 256, beat));
            if (rd_poison[p] !== exp_pois) fail($sformatf("port %0d tag %0d beat %0d poison %0b expected %0b", p, key % 256, beat, rd_poison[p], exp_pois));
            if (rd_resp[p*2+:2] !== exp_resp) fail($sformatf("port %0d tag %0d beat %0d resp %0d expected %0d", p, key % 256, beat, rd_resp[p*2+:2], exp_resp));
            if (beat == exp_rd_last[key]) rtag_busy[key] = 0;
            else exp_rd_next[key] = beat + 1;
          end
        end
      end

      for (int p = 0; p < NUM_SP; p++) begin
        if (wdone_valid[p]) begin
          automatic int key = ptkey(p, int'(wdone_tag[p*TAG_W+:TAG_W]));
          automatic bit found = 0;
          foreach (entry_busy[e]) begin
            if (entry_busy[e] && entry_op[e].port == p && entry_op[e].tag == key % 256 &&
                (entry_op[e].op == `GK_FE_WRITE_HIT || entry_op[e].op == `GK_FE_WRITE_FILL ||
                 entry_op[e].op == `GK_FE_WRITE_FULL || entry_op[e].op == `GK_FE_WRITE_AROUND) &&
                !entry_wdone[e]) begin
              automatic logic [1:0] exp_resp = 2'b00;
              if (entry_op[e].op == `GK_FE_WRITE_AROUND && around_berr.exists(entry_op[e].ssaddr) &&
                  around_berr[entry_op[e].ssaddr]) exp_resp = `GK_RESP_SLVERR;
              if (entry_op[e].op == `GK_FE_WRITE_FILL && far_err_seen.exists(entry_op[e].ssaddr) &&
                  far_err_seen[entry_op[e].ssaddr]) exp_resp = `GK_RESP_SLVERR;
              if (entry_nerr.exists(e) && entry_nerr[e]) exp_resp = `GK_RESP_SLVERR;
              if (wdone_resp[p*2+:2] !== exp_resp) fail($sformatf("wdone port %0d tag %0d resp %0d expected %0d (op %0d, %h)", p, key % 256,
                                               wdone_resp[p*2+:2], exp_resp, entry_op[e].op, entry_op[e].ssaddr));
              entry_wdone[e] = 1;
              found = 1;
            end
          end
          if (!found) fail($sformatf("wdone for unknown write tag %0d port %0d", key % 256, p));
          wtag_busy[key] = 0;
        end
      end

      if (done_valid) begin
        automatic int e = int'(done_entry);
        if (!entry_busy.exists(e) || !entry_busy[e]) begin
          fail($sformatf("done for idle entry %0d", e));
        end else begin
          automatic disp_t d = entry_op[e];
          automatic bit write = (d.op == `GK_FE_WRITE_HIT || d.op == `GK_FE_WRITE_FILL ||
                                 d.op == `GK_FE_WRITE_FULL || d.op == `GK_FE_WRITE_AROUND);
          if (write && !entry_wdone[e]) fail($sformatf("done before wdone for entry %0d", e));
          if (d.op == `GK_FE_READ_FILL) begin
            early_op[early_next]    = d;
            early_acked[early_next] = 0;
            early_next++;
          end else if (d.op == `GK_FE_WRITE_FILL && fill_lost(d.ssaddr) &&
              !(fix_done_ss.exists(d.ssaddr) && fix_done_ss[d.ssaddr]))
            fail($sformatf("done for entry %0d before the fix-up of %h", e, d.ssaddr));
          if (fix_done_ss.exists(d.ssaddr) && d.op != `GK_FE_READ_FILL) fix_done_ss.delete(d.ssaddr);
          if (d.op == `GK_FE_WRITE_AROUND) begin
            around_busy[d.ssaddr[4+:`GK_SECTOR_W]]--;
            if (around_berr.exists(d.ssaddr)) around_berr.delete(d.ssaddr);
          end
          if (d.op != `GK_FE_NONE && d.op != `GK_FE_POISON_READ && d.op != `GK_FE_WRITE_AROUND &&
              d.op != `GK_FE_READ_FILL && d.op != `GK_FE_NT_CLEAN && d.op != `GK_FE_NT_READ_FILL)
            busy_add(int'(d.ssaddr[4+:SET_W]), d.way, int'(d.ssaddr[3:0]), -1);
          // An NT read fill is done at its far read, before its slot is written
          if (d.op == `GK_FE_NT_READ_FILL) begin
            if (!nt_fill_entry.exists(d.nt_slot) || nt_fill_entry[d.nt_slot] != e)
              fail($sformatf("NT read fill of entry %0d done after its slot %0d was written", e, d.nt_slot));
            else nt_fill_done[d.nt_slot] = 1;
          end
          entry_busy[e] = 0;
          ops_done++;
          last_progress = cycle;
          if (far_err_seen.exists(d.ssaddr) && d.op != `GK_FE_READ_FILL) far_err_seen[d.ssaddr] = 0;
        end
      end

      // An early-reported read fill ends with its near write acknowledged
      // and, when its far data was lost, its fix-up made
      foreach (early_op[k]) begin
        if (early_acked[k] && (!fill_lost(early_op[k].ssaddr) ||
                               (fix_done_ss.exists(early_op[k].ssaddr) &&
                                fix_done_ss[early_op[k].ssaddr]))) begin
          automatic disp_t d = early_op[k];
          if (fix_done_ss.exists(d.ssaddr)) fix_done_ss.delete(d.ssaddr);
          if (far_err_seen.exists(d.ssaddr)) far_err_seen[d.ssaddr] = 0;
          busy_add(int'(d.ssaddr[4+:SET_W]), d.way, int'(d.ssaddr[3:0]), -1);
          early_op.delete(k);
          early_acked.delete(k);
          last_progress = cycle;
        end
      end

      if (rel_valid) begin
        automatic bit known = 0;
        for (int index = 0; index < tb_sets; index++) if (int'(rel_set) == set_of(index)) known = 1;
        if (extra_sets.exists(int'(rel_set))) known = 1;
        if (!known) fail($sformatf("release names set %0d, which has no traffic", rel_set));
        rel_count++;
      end
    end
  end

  // ==========================================================================
  // Near memory with the near scheduler ordering rule
  // ==========================================================================
  typedef struct {
    longint  addr;
    int      buf_id;
    int      first;
    int      last;
    int      beats;
    longint  reads_before;
    longint  due;
    beat_t   data [4];
    strb_t   strb [4];
    bit      nt;
    int      slot;
  } nwr_t;

  typedef struct {
    longint  addr;
    int      buf_id;
    longint  seq;
    longint  due;
    int      sent;
    beat_t   data [4];
    bit      err [4];
    bit      sampled;
    bit      nt;
    int      slot;
  } nrd_t;

  nwr_t   nw_q      [2][$];
  nwr_t   nw_wait   [2][$];
  nrd_t   nr_q      [2][$];
  int     nb_q      [2][$];
  longint reads_in  [2];
  longint reads_out [2];

  function automatic int near_port_of(longint addr);
    if (NUM_NP == 1) return 0;
    return int'((addr >> (WAY_W + 12)) & 1);
  endfunction

  function automatic void near_decode(longint addr, output int set, output int way, output int sub, output int beat);
    beat = int'((addr >> 6) & 3);
    sub  = int'((addr >> 8) & 15);
    way  = int'((addr >> 12) & ((1 << WAY_W) - 1));
    set  = int'(addr >> (12 + WAY_W));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      nw_ready  <= 1'b0;
      nrd_ready <= 1'b0;
      nwd_ready <= '0;
      nrr_valid <= '0;
      nb_valid  <= '0;
      ntb_valid <= 1'b0;
      for (int n = 0; n < 2; n++) begin
        reads_in[n] = 0;
        reads_out[n] = 0;
      end
    end else begin
      // Write requests
      if (nw_valid && nw_ready && nw_nt) begin
        nwr_t w;
        w.addr = '0;
        w.buf_id = int'(nw_buf);
        w.first = int'(nw_beat_first);
        w.last = int'(nw_beat_last);
        w.beats = 0;
        w.reads_before = 0;
        w.nt = 1;
        w.slot = int'(nw_slot);
        if (!nt_fill_entry.exists(w.slot)) fail($sformatf("NT write to slot %0d with no fill", w.slot));
        nw_q[0].push_back(w);
      end else if (nw_valid && nw_ready) begin
        nwr_t w;
        automatic int np = near_port_of(longint'(nw_addr));
        w.addr = longint'(nw_addr);
        w.buf_id = int'(nw_buf);
        w.first = int'(nw_beat_first);
        w.last = int'(nw_beat_last);
        w.beats = 0;
        w.reads_before = reads_in[np];
        w.nt = 0;
        w.slot = 0;
        if (int'(nw_addr[7:6]) != w.first) fail("near write address does not start at its first beat");
        begin
          automatic int set, way, sub, beat;
          near_decode(longint'(nw_addr), set, way, sub, beat);
          nw_entry_by_buf[w.buf_id] = -1;
          // A write-around names a way but never writes near memory
          foreach (entry_busy[e])
            if (entry_busy[e] && entry_op[e].op != `GK_FE_NONE && entry_op[e].op != `GK_FE_POISON_READ &&
                entry_op[e].op != `GK_FE_WRITE_AROUND &&
                int'(entry_op[e].ssaddr[4+:SET_W]) == set && entry_op[e].way == way &&
                int'(entry_op[e].ssaddr[3:0]) == sub)
              nw_entry_by_buf[w.buf_id] = e;
          if (nw_early_by_buf.exists(w.buf_id)) nw_early_by_buf.delete(w.buf_id);
          foreach (early_op[k])
            if (!early_acked[k] && int'(early_op[k].ssaddr[4+:SET_W]) == set &&
                early_op[k].way == way && int'(early_op[k].ssaddr[3:0]) == sub) begin
              nw_early_by_buf[w.buf_id] = k;
              nw_entry_by_buf[w.buf_id] = -2;
            end
          if (nw_entry_by_buf[w.buf_id] == -1) fail($sformatf("near write to set %0d way %0d sub %0d with no operation", set, way, sub));
        end
        nw_q[np].push_back(w);
      end
      nw_ready <= ($urandom_range(99, 0) < ready_pct);

      // Write data
      for (int n = 0; n < NUM_NP; n++) begin
        if (nwd_valid[n] && nwd_ready[n]) begin
          if (nw_q[n].size() == 0) begin
            fail($sformatf("near write data on port %0d with no request", n));
          end else begin
            automatic int index = nw_q[n][0].first + nw_q[n][0].beats;
            nw_q[n][0].data[index] = nwd_data[n*512+:512];
            nw_q[n][0].strb[index] = nwd_strb[n*64+:64];
            nw_q[n][0].beats++;
            if (nwd_last[n] !== (index == nw_q[n][0].last)) fail($sformatf("near WLAST wrong on port %0d", n));
            if (index == nw_q[n][0].last) begin
              automatic nwr_t w = nw_q[n].pop_front();
              w.due = cycle + $urandom_range(near_latency, 1);
              nw_wait[n].push_back(w);
            end
          end
        end
        nwd_ready[n] <= ($urandom_range(99, 0) < ready_pct);
      end

      // Writes perform after every earlier read has returned
      for (int n = 0; n < NUM_NP; n++) begin
        for (int index = 0; index < nw_wait[n].size(); index++) begin
          if (nw_wait[n][index].reads_before <= reads_out[n] && nw_wait[n][index].due <= cycle) begin
            automatic nwr_t w = nw_wait[n][index];
            if (w.nt) begin
              for (int b = w.first; b <= w.last; b++) begin
                nt_mem[w.slot * 4 + b] = w.data[b];
                if (w.data[b] !== nt_exp[w.slot * 4 + b])
                  fail($sformatf("NT slot %0d beat %0d written with other data than its fill's", w.slot, b));
              end
              ntb_q.push_back(w.buf_id);
              ntb_slot_q.push_back(w.slot);
              nw_wait[n].delete(index);
              break;
            end
            for (int b = w.first; b <= w.last; b++) begin
              automatic longint key = (w.addr >> 6) - w.first + b;
              near_mem[key] = merge(near_read(key), w.data[b], w.strb[b]);
            end
            nb_q[n].push_back(w.buf_id);
            nw_wait[n].delete(index);
            break;
          end
        end
      end

      // Write responses
      for (int n = 0; n < NUM_NP; n++) begin
        nb_valid[n] <= 1'b0;
        if (nb_q[n].size() > 0 && $urandom_range(99, 0) < 60) begin
          automatic int id = nb_q[n].pop_front();
          automatic bit err = ($urandom_range(99, 0) < near_err_pct);
          nb_valid[n] <= 1'b1;
          nb_buf[n*BUF_W+:BUF_W] <= BUF_W'(id);
          nb_resp[n*2+:2] <= err ? `GK_RESP_SLVERR : `GK_RESP_OKAY;
          if (err && nw_entry_by_buf.exists(id) && nw_entry_by_buf[id] >= 0)
            entry_nerr[nw_entry_by_buf[id]] = 1;
          if (nw_early_by_buf.exists(id)) begin
            if (early_acked.exists(nw_early_by_buf[id])) early_acked[nw_early_by_buf[id]] = 1;
            nw_early_by_buf.delete(id);
          end
        end
      end

      // NT store write acknowledgements
      ntb_valid <= 1'b0;
      if (ntb_q.size() > 0 && $urandom_range(99, 0) < 60) begin
        automatic int slot = ntb_slot_q.pop_front();
        ntb_valid <= 1'b1;
        ntb_buf   <= BUF_W'(ntb_q.pop_front());
        if (!(nt_fill_done.exists(slot) && nt_fill_done[slot]))
          fail($sformatf("NT slot %0d written before its read fill was done", slot));
        nt_fill_done.delete(slot);
        nt_fill_entry.delete(slot);
        nt_fills_written++;
      end

      // Read-out requests
      if (nrd_valid && nrd_ready) begin
        nrd_t r;
        automatic int np = nrd_nt ? 0 : near_port_of(longint'(nrd_addr));
        r.nt = nrd_nt;
        r.slot = int'(nrd_slot);
        r.addr = longint'(nrd_addr);
        r.buf_id = int'(nrd_buf);
        r.seq = reads_in[np]++;
        r.due = cycle + near_latency + $urandom_range(near_latency, 0);
        r.sent = 0;
        r.sampled = 0;
        if (nrd_addr[7:0] != 0) fail("read-out address not subsector aligned");
        nr_q[np].push_back(r);
        readouts++;
      end
      nrd_ready <= ($urandom_range(99, 0) < ready_pct);

      // Read-out data, in order per port
      for (int n = 0; n < NUM_NP; n++) begin
        if (nrr_valid[n] && nrr_ready[n]) begin
          nr_q[n][0].sent++;
          if (nr_q[n][0].sent == 4) begin
            automatic int set, way, sub, beat;
            automatic nrd_t r = nr_q[n].pop_front();
            near_decode(r.addr, set, way, sub, beat);
            if (!r.nt) busy_add(set, way, sub, -1);
            reads_out[n]++;
          end
        end
        nrr_valid[n] <= 1'b0;
        if (nr_q[n].size() > 0 && nr_q[n][0].due <= cycle && $urandom_range(99, 0) < ready_pct) begin
          if (!nr_q[n][0].sampled) begin
            for (int b = 0; b < 4; b++) begin
              nr_q[n][0].data[b] = nr_q[n][0].nt ? nt_mem[nr_q[n][0].slot * 4 + b] :
                                                   near_read((nr_q[n][0].addr >> 6) + b);
              nr_q[n][0].err[b] = ($urandom_range(99, 0) < near_err_pct);
            end
            rdo_err_by_buf[nr_q[n][0].buf_id] = {nr_q[n][0].err[3], nr_q[n][0].err[2],
                                                 nr_q[n][0].err[1], nr_q[n][0].err[0]};
            nr_q[n][0].sampled = 1;
          end
          nrr_valid[n] <= 1'b1;
          nrr_buf[n*BUF_W+:BUF_W] <= BUF_W'(nr_q[n][0].buf_id);
          nrr_beat[n*2+:2] <= 2'(nr_q[n][0].sent);
          nrr_data[n*512+:512] <= nr_q[n][0].data[nr_q[n][0].sent];
          nrr_resp[n*2+:2] <= nr_q[n][0].err[nr_q[n][0].sent] ? `GK_RESP_SLVERR : `GK_RESP_OKAY;
        end else if (nrr_valid[n] && !nrr_ready[n]) begin
          nrr_valid[n] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Far memory
  // ==========================================================================
  typedef struct {
    int      buf_id;
    ssaddr_t ssaddr;
    int      crit;
    longint  due;
    int      sent;
    bit      err;
    beat_t   data [4];
    bit      pois [4];
  } frd_t;

  typedef struct {
    int      buf_id;
    ssaddr_t ssaddr;
    int      first;
    int      last;
    bit      around;
    int      key;
    int      beats;
    bit      exp_pois;
    bit [3:0] rdo_err;
    beat_t   data [4];
    strb_t   strb [4];
    bit      pois [4];
  } fwr_t;

  frd_t   fr_q   [$];
  fwr_t   fw_q   [$];
  ssaddr_t fw_by_buf [int][$];
  int     fb_q   [$];
  longint fb_due [$];
  int     fw_open[ssaddr_t];

  always @(posedge clk) begin
    if (!rst_n) begin
      frd_ready <= 1'b0;
      frr_valid <= 1'b0;
      fwr_ready <= 1'b0;
      fwd_ready <= 1'b0;
      fb_valid  <= 1'b0;
    end else begin
      // Read requests, checked against open far writes
      if (frd_valid && frd_ready) begin
        frd_t r;
        r.buf_id = int'(frd_buf);
        r.ssaddr = frd_ssaddr;
        r.crit = int'(frd_beat);
        r.due = cycle + far_latency + $urandom_range(far_latency, 0);
        r.sent = 0;
        r.err = ($urandom_range(99, 0) < far_err_pct);
        for (int b = 0; b < 4; b++) r.pois[b] = ($urandom_range(99, 0) < far_poison_pct);
        if (fw_open.exists(frd_ssaddr) && fw_open[frd_ssaddr] > 0)
          fail($sformatf("far read of %h while its write-back is open", frd_ssaddr));
        if (!exp_crit.exists(frd_ssaddr)) fail($sformatf("far read of %h that no fill asked for", frd_ssaddr));
        else if (int'(frd_beat) != exp_crit[frd_ssaddr] || int'(frd_part) != exp_part[frd_ssaddr])
          fail($sformatf("far read of %h starts at beat %0d for partition %0d, expected beat %0d partition %0d",
                         frd_ssaddr, frd_beat, frd_part, exp_crit[frd_ssaddr], exp_part[frd_ssaddr]));
        fr_q.push_back(r);
        far_reads++;
      end
      frd_ready <= !far_hold && ($urandom_range(99, 0) < ready_pct);

      // Read data, one burst at a time, critical beat first
      if (frr_valid && frr_ready) begin
        fr_q[0].sent++;
        if (fr_q[0].sent == 4) void'(fr_q.pop_front());
      end
      frr_valid <= 1'b0;
      if (fr_q.size() > 0 && fr_q[0].due <= cycle && $urandom_range(99, 0) < 85) begin
        automatic int beat = (fr_q[0].crit + fr_q[0].sent) % 4;
        if (fr_q[0].sent == 0) begin
          for (int b = 0; b < 4; b++) begin
            fr_q[0].data[b] = far_read(far_key(fr_q[0].ssaddr, b));
            far_pois_seen[far_key(fr_q[0].ssaddr, b)] = fr_q[0].pois[b];
          end
          far_err_seen[fr_q[0].ssaddr] = fr_q[0].err;
        end
        frr_valid  <= 1'b1;
        frr_buf    <= BUF_W'(fr_q[0].buf_id);
        frr_beat   <= 2'(beat);
        frr_data   <= fr_q[0].data[beat];
        frr_poison <= fr_q[0].pois[beat];
        frr_resp   <= fr_q[0].err ? `GK_RESP_SLVERR : `GK_RESP_OKAY;
      end else if (frr_valid && !frr_ready) begin
        frr_valid <= 1'b1;
      end

      // Write requests, checked against open far writes and expectations
      if (fwr_valid && fwr_ready) begin
        fwr_t w;
        w.buf_id = int'(fwr_buf);
        w.ssaddr = fwr_ssaddr;
        w.beats = 0;
        w.exp_pois = 0;
        w.rdo_err = 4'b0;
        w.first = int'(fwr_beat_first);
        w.last = int'(fwr_beat_last);
        // A write-around dispatched while a write-back of its subsector is
        // live waits for it, so the kind comes from the dispatch order.
        w.around = exp_fw_around.exists(fwr_ssaddr) && exp_fw_around[fwr_ssaddr].size() > 0 &&
            exp_fw_around[fwr_ssaddr].pop_front();
        w.key = 0;
        if (w.around) begin
          automatic int exp_first = around_first[fwr_ssaddr].pop_front();
          automatic int exp_last = around_last[fwr_ssaddr].pop_front();
          w.key = around_key[fwr_ssaddr].pop_front();
          if (w.first != exp_first || w.last != exp_last)
            fail($sformatf("write-around of %h covers beats %0d to %0d", fwr_ssaddr, w.first, w.last));
        end else if (w.first != 0 || w.last != 3) begin
          fail($sformatf("write-back of %h covers beats %0d to %0d", fwr_ssaddr, w.first, w.last));
        end
        if (fw_open.exists(fwr_ssaddr) && fw_open[fwr_ssaddr] > 0)
          fail($sformatf("far write of %h while an older one is open", fwr_ssaddr));
        if (!fw_open.exists(fwr_ssaddr)) fw_open[fwr_ssaddr] = 0;
        fw_open[fwr_ssaddr]++;
        if (!exp_fw.exists(fwr_ssaddr) || exp_fw[fwr_ssaddr] == 0)
          fail($sformatf("unexpected far write of %h", fwr_ssaddr));
        else begin
          exp_fw[fwr_ssaddr]--;
          w.exp_pois = exp_fw_pois[fwr_ssaddr].pop_front();
          w.rdo_err = rdo_err_by_buf.exists(w.buf_id) ? rdo_err_by_buf[w.buf_id] : 4'b0;
          if (int'(fwr_part) != exp_fw_part[fwr_ssaddr].pop_front())
            fail($sformatf("far write of %h charged to partition %0d", fwr_ssaddr, fwr_part));
        end
        fw_q.push_back(w);
        fw_by_buf[w.buf_id].push_back(w.ssaddr);
        if (w.around) around_buf[w.buf_id] = 1;
        far_writes++;
      end
      fwr_ready <= ($urandom_range(99, 0) < far_wr_pct);

      if (fwd_valid && fwd_ready) begin
        if (fw_q.size() == 0) begin
          fail("far write data with no request");
        end else begin
          automatic int beat = fw_q[0].first + fw_q[0].beats;
          automatic strb_t exp_strb = fw_q[0].around ? wdb_strb[fw_q[0].key * 4 + beat] : '1;
          fw_q[0].data[beat] = fwd_data;
          fw_q[0].strb[beat] = fwd_strb;
          fw_q[0].pois[beat] = fwd_poison;
          fw_q[0].beats++;
          if (fwd_last !== (beat == fw_q[0].last)) fail("far WLAST wrong");
          if (fwd_strb !== exp_strb) fail($sformatf("far write strobes wrong for %h beat %0d", fw_q[0].ssaddr, beat));
          if (fw_q[0].around && fwd_data !== wdb_data[fw_q[0].key * 4 + beat])
            fail($sformatf("write-around data wrong for %h beat %0d", fw_q[0].ssaddr, beat));
          if (fwd_poison !== (fw_q[0].exp_pois || fw_q[0].rdo_err[beat] || !(&exp_strb)))
            fail($sformatf("far write poison wrong for %h beat %0d", fw_q[0].ssaddr, beat));
          if (beat == fw_q[0].last) begin
            automatic fwr_t w = fw_q.pop_front();
            for (int b = w.first; b <= w.last; b++)
              far_mem[far_key(w.ssaddr, b)] = merge(far_read(far_key(w.ssaddr, b)), w.data[b], w.strb[b]);
            fb_q.push_back(w.buf_id);
            fb_due.push_back(cycle + $urandom_range(fb_latency, 1));
          end
        end
      end
      fwd_ready <= ($urandom_range(99, 0) < far_wr_pct);

      fb_valid <= 1'b0;
      if (!b_hold && fb_q.size() > 0 && fb_due[0] <= cycle) begin
        automatic int id = fb_q.pop_front();
        void'(fb_due.pop_front());
        fb_valid <= 1'b1;
        fb_buf   <= BUF_W'(id);
        fb_resp  <= fb_close(id) ? `GK_RESP_SLVERR : `GK_RESP_OKAY;
      end
    end
  end


  // Far B errors are only seen by write-arounds, and only their B carries it
  function automatic bit fb_close(int id);
    automatic bit berr = ($urandom_range(99, 0) < far_err_pct);
    if (!fw_by_buf.exists(id) || fw_by_buf[id].size() == 0) begin
      fail($sformatf("far write ack for buffer %0d with no write", id));
      return 0;
    end
    if (around_buf.exists(id) && around_buf[id]) begin
      around_berr[fw_by_buf[id][0]] = berr;
      around_buf[id] = 0;
    end
    fw_open[fw_by_buf[id][0]]--;
    void'(fw_by_buf[id].pop_front());
    return berr;
  endfunction

  // ==========================================================================
  // Tag fix-up responder
  // ==========================================================================
  // A fill that took far data with an error or poison asks the tag bank to
  // poison its subsector, and keeps its tracker entry until that is done.
  bit     fix_done_ss [ssaddr_t];
  int     fix_wait = 0;
  ssaddr_t fix_ss;
  int     fixups = 0;

  function automatic bit fill_lost(ssaddr_t ss);
    if (far_err_seen.exists(ss) && far_err_seen[ss]) return 1;
    for (int b = 0; b < 4; b++)
      if (far_pois_seen.exists(far_key(ss, b)) && far_pois_seen[far_key(ss, b)]) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_ready <= 1'b0;
      fix_done  <= 1'b0;
      fix_wait = 0;
    end else begin
      fix_done <= 1'b0;
      if (fix_valid && fix_ready) begin
        automatic bit found = 0;
        foreach (entry_busy[e]) begin
          if (entry_busy[e] && entry_op[e].ssaddr == fix_ssaddr &&
              (entry_op[e].op == `GK_FE_READ_FILL || entry_op[e].op == `GK_FE_WRITE_FILL)) begin
            found = 1;
            if (int'(fix_way) != entry_op[e].way)
              fail($sformatf("fix-up of %h names way %0d, expected %0d", fix_ssaddr, fix_way, entry_op[e].way));
          end
        end
        foreach (early_op[k]) begin
          if (early_op[k].ssaddr == fix_ssaddr) begin
            found = 1;
            if (int'(fix_way) != early_op[k].way)
              fail($sformatf("fix-up of %h names way %0d, expected %0d", fix_ssaddr, fix_way, early_op[k].way));
          end
        end
        if (!found) fail($sformatf("fix-up of %h with no fill in flight", fix_ssaddr));
        if (!fill_lost(fix_ssaddr)) fail($sformatf("fix-up of %h whose far data was good", fix_ssaddr));
        fix_ss = fix_ssaddr;
        fix_wait = $urandom_range(12, 1);
      end else if (fix_wait > 0) begin
        fix_wait--;
        if (fix_wait == 0) begin
          fix_done <= 1'b1;
          fix_done_ss[fix_ss] = 1;
          fixups++;
        end
      end
      fix_ready <= (fix_wait == 0) && !(fix_valid && fix_ready) && ($urandom_range(99, 0) < 60);
    end
  end

  // ==========================================================================
  // Record search checks
  // ==========================================================================
  // A search presented in cycle c answers in c+1 and must show every
  // dispatch presented up to c-1. Its wait ways hold the way of a main-array
  // fill dispatched in c-1, and no way without a fill that was dispatched by
  // c-1 and had no far read by then.
  typedef struct {
    int                     bank;
    logic [`GK_SSADDR_W-1:0] ssaddr;
    int                     way;
  } unissued_t;

  unissued_t              unissued[$];
  logic [BANKS-1:0]       srch_expect;
  int                     srch_way [BANKS];
  int                     srch_way_check [BANKS];
  logic [WAYS-1:0]        srch_allow [BANKS];
  logic [WAYS-1:0]        srch_allow_check [BANKS];
  logic [BANKS-1:0]       srch_need;
  logic [BANKS-1:0]       srch_need_check;
  int                     wait_ways_seen = 0;

  function automatic logic [WAYS-1:0] unissued_ways(int bank, logic [SET_W-1:0] set);
    logic [WAYS-1:0] ways = '0;
    foreach (unissued[k])
      if (unissued[k].bank == bank && unissued[k].ssaddr[4+:SET_W] == set) ways[unissued[k].way] = 1'b1;
    return ways;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fsrch_valid <= '0;
      srch_expect <= '0;
      unissued.delete();
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (srch_expect[b]) begin
          if (!fsrch_busy_ways[b*WAYS+srch_way_check[b]] || !fsrch_busy_sub[b*WAYS+srch_way_check[b]])
            fail($sformatf("bank %0d search misses a dispatch of way %0d", b, srch_way_check[b]));
          if (srch_need_check[b] && !fsrch_wait_ways[b*WAYS+srch_way_check[b]])
            fail($sformatf("bank %0d search misses the unissued fill of way %0d", b, srch_way_check[b]));
          if ((fsrch_wait_ways[b*WAYS+:WAYS] & ~srch_allow_check[b]) != '0)
            fail($sformatf("bank %0d wait ways %b name a way without an unissued fill (%b)", b,
                           fsrch_wait_ways[b*WAYS+:WAYS], srch_allow_check[b]));
          if (fsrch_wait_ways[b*WAYS+:WAYS] != '0) wait_ways_seen++;
        end
      end

      // Main-array fills from dispatch to far read
      if (frd_valid && frd_ready) begin
        foreach (unissued[k]) begin
          if (unissued[k].ssaddr == frd_ssaddr) begin
            unissued.delete(k);
            break;
          end
        end
      end
      for (int b = 0; b < BANKS; b++)
        if (fe_valid[b] && fe_op[b*OP_W+:OP_W] inside {`GK_FE_READ_FILL, `GK_FE_WRITE_FILL})
          unissued.push_back('{b, fe_ssaddr[b*`GK_SSADDR_W+:`GK_SSADDR_W], int'(fe_way[b*WAY_W+:WAY_W])});

      srch_expect <= '0;
      fsrch_valid <= '0;
      for (int b = 0; b < BANKS; b++) begin
        srch_way_check[b]   = srch_way[b];
        srch_allow_check[b] = srch_allow[b];
        srch_need_check[b]  = srch_need[b];
        srch_need[b]        = 1'b0;
      end
      for (int b = 0; b < BANKS; b++) begin
        // Search one cycle after a dispatch that moves data of a way. NT
        // buffer operations hold no way.
        if (fe_valid[b] && fe_op[b*OP_W+:OP_W] != `GK_FE_POISON_READ && fe_op[b*OP_W+:OP_W] != `GK_FE_NONE &&
            fe_op[b*OP_W+:OP_W] != `GK_FE_WRITE_AROUND && !fe_op[b*OP_W+`GK_FE_NT_BIT]) begin
          fsrch_valid[b] <= 1'b1;
          fsrch_set[b*SET_W+:SET_W] <= fe_ssaddr[b*`GK_SSADDR_W+4+:SET_W];
          fsrch_sub[b*4+:4] <= fe_ssaddr[b*`GK_SSADDR_W+:4];
          srch_way[b] = int'(fe_way[b*WAY_W+:WAY_W]);
          srch_allow[b] = unissued_ways(b, fe_ssaddr[b*`GK_SSADDR_W+4+:SET_W]);
          srch_need[b] = fe_op[b*OP_W+:OP_W] inside {`GK_FE_READ_FILL, `GK_FE_WRITE_FILL};
        end else if ($urandom_range(3, 0) == 0) begin
          // A read fill already reported done still guards its way until
          // its near write has been acknowledged
          foreach (early_op[k]) begin
            automatic bit written = 0;
            foreach (nw_early_by_buf[buffer]) if (nw_early_by_buf[buffer] == k) written = 1;
            if (early_op[k].bank == b && !early_acked[k] && !written) begin
              fsrch_valid[b] <= 1'b1;
              fsrch_set[b*SET_W+:SET_W] <= early_op[k].ssaddr[4+:SET_W];
              fsrch_sub[b*4+:4] <= early_op[k].ssaddr[3:0];
              srch_way[b] = early_op[k].way;
              srch_allow[b] = unissued_ways(b, early_op[k].ssaddr[4+:SET_W]);
              break;
            end
          end
        end
      end
      for (int b = 0; b < BANKS; b++) srch_expect[b] <= fsrch_valid[b];
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic run_random();
    automatic int made = 0;
    while (made < ops_target) begin
      @(posedge clk);
      for (int attempt = 0; attempt < 4 && made < ops_target; attempt++)
        if (generate_one($urandom_range(tb_sets - 1, 0), 0, full_only)) made++;
      if (cycle - last_progress > 20000) begin
        fail("no completion for 20000 cycles");
        return;
      end
    end
  endtask

  // Fill every test way with fully dirty sectors, then stream read misses
  // so that each eviction reads out sixteen subsectors.
  task automatic run_drain();
    automatic int made = 0;
    for (int set_index = 0; set_index < tb_sets; set_index++) begin
      for (int w = 0; w < tb_ways; w++) begin
        automatic int set = set_of(set_index);
        for (int sub = 0; sub < 16; sub++) begin
          disp_t d;
          automatic int port = $urandom_range(NUM_SP - 1, 0);
          int tag;
          int entry;
          automatic sector_t sector = sector_of(set, w);
          while (pending[set % BANKS].size() >= 8 || free_entry_peek() < 0 || free_tag(port, 1) < 0)
            @(posedge clk);
          entry = free_entry();
          tag = free_tag(port, 1);
          d = '{default: 0};
          d.bank = set % BANKS; d.entry = entry; d.port = port; d.tag = tag;
          d.way = w; d.first = 0; d.last = 3;
          d.ssaddr = {sector, 4'(sub)};
          if (sub == 0) begin
            tags[set][w].valid = 1;
            tags[set][w].sector = sector;
            tags[set][w].vmask = '0;
            tags[set][w].dmask = '0;
          end
          d.op = `GK_FE_WRITE_FULL;
          tags[set][w].vmask[sub] = 1;
          tags[set][w].dmask[sub] = 1;
          make_wdb(port, tag, 0, 3, 1);
          apply(d);
        end
      end
    end
    while (made < ops_target) begin
      @(posedge clk);
      for (int attempt = 0; attempt < 4 && made < ops_target; attempt++) begin
        automatic bit full_write = $urandom_range(1, 0);
        if (generate_one($urandom_range(tb_sets - 1, 0), !full_write, full_write)) made++;
      end
      if (cycle - last_progress > 20000) begin
        fail("no completion for 20000 cycles (drain deadlock)");
        return;
      end
    end
  endtask

  // Write-backs of one subsector from the main array and from the NT buffer,
  // whose NT records come through banks 0 and 1 while the sector's set is in
  // bank 2. Far memory must take them in dispatch order.
  task automatic ntx_wait_free(int entry);
    automatic longint start = cycle;
    while (entry_busy.exists(entry) && entry_busy[entry]) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("entry %0d not done", entry));
        return;
      end
    end
  endtask

  task automatic ntx_wait_record(sector_t sector);
    automatic longint start = cycle;
    while (1) begin
      automatic bit found = 0;
      @(posedge clk);
      for (int index = 0; index < `GK_WB_RECORDS; index++)
        if (u_dut.wb_live[index] && rec_sector.exists(index) && rec_sector[index] == sector) found = 1;
      if (found) return;
      if (cycle - start > 2000) begin
        fail($sformatf("no record of sector %h", sector));
        return;
      end
    end
  endtask

  task automatic ntx_dispatch(disp_t d);
    while (pending[d.bank].size() >= 8 || free_entry_peek() < 0) @(posedge clk);
    d.entry = free_entry();
    apply(d);
  endtask

  // NT read fills of fresh subsectors, one slot each, with up to 16 in
  // flight. Each must be done before the store has written its slot.
  task automatic run_ntfill();
    for (int round = 0; round < ops_target; round++) begin
      automatic int set = set_of(round % tb_sets);
      automatic int port = $urandom_range(NUM_SP - 1, 0);
      automatic int slot = round % 16;
      automatic int tag = free_tag(port, 0);
      disp_t d;
      while (nt_fill_entry.exists(slot) || tag < 0) begin
        @(posedge clk);
        if (tag < 0) tag = free_tag(port, 0);
        if (cycle - last_progress > 20000) begin
          fail("no NT fill ended for 20000 cycles");
          return;
        end
      end
      d = '{default: 0};
      d.bank = set % BANKS;
      d.op = `GK_FE_NT_READ_FILL;
      d.ssaddr = {sector_of(set, 3000 + round), 4'($urandom_range(15, 0))};
      d.part = $urandom_range(`GK_NUM_PART - 1, 0);
      d.port = port;
      d.tag = tag;
      d.first = $urandom_range(3, 0);
      d.last = $urandom_range(3, d.first);
      d.nt_slot = slot;
      ntx_dispatch(d);
    end
  endtask

  task automatic run_ntx();
    automatic int set = set_of(1);
    for (int round = 0; round < ops_target / 8; round++) begin
      automatic int way = round % tb_ways;
      automatic sector_t sector = sector_of(set, round);
      automatic int port = 0;
      disp_t d;
      int write_entry;

      while (way_busy(set, way)) @(posedge clk);

      // Full write of subsector 3, then a fill that evicts the sector
      for (int pass = 0; pass < 2; pass++) begin
        automatic int tag = free_tag(port, 1);
        while (tag < 0) begin
          @(posedge clk);
          tag = free_tag(port, 1);
        end
        d = '{default: 0};
        d.bank = set % BANKS; d.port = port; d.tag = tag; d.way = way;
        d.op = `GK_FE_WRITE_FULL; d.first = 0; d.last = 3;
        d.ssaddr = {sector, 4'd3};
        make_wdb(port, tag, 0, 3, 1);
        ntx_dispatch(d);
        write_entry = next_entry - 1;
        ntx_wait_free(write_entry);

        d = '{default: 0};
        d.bank = set % BANKS; d.way = way;
        d.op = `GK_FE_READ_FILL; d.first = 0; d.last = 3;
        d.port = port; d.tag = free_tag(port, 0);
        d.ssaddr = {sector_of(set, 1000 + round * 2 + pass), 4'd0};
        d.wb_valid = 1; d.wb_sector = sector; d.wb_mask = 16'h0008; d.wb_part = 1;
        ntx_dispatch(d);
        ntx_wait_record(sector);
        ntx_wait_free(next_entry - 1);

        // NT write-backs of subsectors 3 and 7 through banks 0 and 1
        if (pass == 0) begin
          for (int nt_bank = 0; nt_bank < 2; nt_bank++) begin
            automatic int slot = (round * 2 + nt_bank) % 64;
            for (int b = 0; b < 4; b++) nt_mem[slot * 4 + b] = pattern(longint'(round) << 8 | nt_bank << 4 | b, 64'h7E57);
            d = '{default: 0};
            d.bank = nt_bank;
            d.op = `GK_FE_NT_CLEAN;
            d.ssaddr = {sector_of(set_of(nt_bank == 0 ? 3 : 0), 0), 4'd0};
            d.wb_valid = 1; d.wb_sector = sector; d.wb_mask = (nt_bank == 0) ? 16'h0008 : 16'h0080;
            d.wb_part = 2; d.nt_slot = slot;
            ntx_dispatch(d);
          end
        end
      end
    end
  endtask

  // Far memory takes no read while the fills of other sets fill every data
  // slot they may hold. A write hit and a full write of an installed sector
  // need one entry and one slot each and must finish as on an idle engine.
  task automatic run_held();
    automatic int set = set_of(0);
    automatic sector_t sector = sector_of(set, 0);
    automatic int port = 0;
    automatic longint start;
    disp_t d;

    far_hold = 1;

    // Install the sector by a full write of subsector 0
    d = '{default: 0};
    d.bank = set % BANKS; d.port = port; d.tag = held_tag(port); d.way = 0;
    d.op = `GK_FE_WRITE_FULL; d.first = 0; d.last = 3;
    d.ssaddr = {sector, 4'd0};
    tags[set][0].valid  = 1;
    tags[set][0].sector = sector;
    tags[set][0].vmask  = 16'h0001;
    tags[set][0].dmask  = 16'h0001;
    make_wdb(port, d.tag, 0, 3, 1);
    ntx_dispatch(d);
    ntx_wait_free(next_entry - 1);

    // Read fills of the other sets up to the fill limit, and more behind it
    start = cycle;
    while (fills_held() < `GK_FILL_BUF_LIMIT) begin
      @(posedge clk);
      if (entries_free() > 4) void'(generate_one(1 + $urandom_range(tb_sets - 2, 0), 1, 0));
      if (cycle - start > 20000) begin
        fail($sformatf("fills hold only %0d data slots", fills_held()));
        far_hold = 0;
        return;
      end
    end
    repeat (200) begin
      @(posedge clk);
      if (entries_free() > 4) void'(generate_one(1 + $urandom_range(tb_sets - 2, 0), 1, 0));
    end

    // Write hit of subsector 0, then full write of subsector 1
    for (int pass = 0; pass < 2; pass++) begin
      automatic int entry;
      d = '{default: 0};
      d.bank = set % BANKS; d.port = port; d.tag = held_tag(port); d.way = 0;
      d.ssaddr = {sector, 4'(pass)};
      if (pass == 0) begin
        d.op = `GK_FE_WRITE_HIT; d.first = 1; d.last = 2;
        make_wdb(port, d.tag, 1, 2, 0);
      end else begin
        d.op = `GK_FE_WRITE_FULL; d.first = 0; d.last = 3;
        make_wdb(port, d.tag, 0, 3, 1);
      end
      tags[set][0].vmask[pass] = 1;
      tags[set][0].dmask[pass] = 1;
      ntx_dispatch(d);
      entry = next_entry - 1;
      start = cycle;
      while (entry_busy[entry] && cycle - start <= held_bound) @(posedge clk);
      if (entry_busy[entry])
        fail($sformatf("%s not done in %0d cycles while fills hold %0d data slots",
                       pass == 0 ? "write hit" : "full write", held_bound, fills_held()));
      else if (fills_held() < `GK_FILL_BUF_LIMIT)
        fail($sformatf("fills fell to %0d data slots before the write finished", fills_held()));
      else
        held_cycles[pass] = int'(cycle - start);
    end

    far_hold = 0;
  endtask


  // Writes of one bank pass a dispatch held for far memory. Sectors A, R and
  // V sit in three sets of one bank that the fill stream does not use. A
  // refill of R waits for the far B of R's write-back, and an eviction of V
  // waits at the fill limit. A write hit of A behind each must finish as on
  // an idle engine while the held dispatch is still queued.
  task automatic pass_install(int set, int way, sector_t sector);
    automatic int port = 0;
    disp_t d;
    d = '{default: 0};
    d.bank = set % BANKS; d.port = port; d.tag = held_tag(port); d.way = way;
    d.op = `GK_FE_WRITE_FULL; d.first = 0; d.last = 3;
    d.ssaddr = {sector, 4'd0};
    tags[set][way].valid  = 1;
    tags[set][way].sector = sector;
    tags[set][way].vmask  = 16'h0001;
    tags[set][way].dmask  = 16'h0001;
    make_wdb(0, d.tag, 0, 3, 1);
    ntx_dispatch(d);
    ntx_wait_free(next_entry - 1);
  endtask

  // Evict the dirty sector of a way by a full write of a new sector
  task automatic pass_evict(int set, int way, sector_t sector);
    disp_t d;
    d = '{default: 0};
    d.bank = set % BANKS; d.port = 0; d.tag = held_tag(0); d.way = way;
    d.op = `GK_FE_WRITE_FULL; d.first = 0; d.last = 3;
    d.ssaddr = {sector, 4'd0};
    d.wb_valid = 1; d.wb_sector = tags[set][way].sector; d.wb_mask = tags[set][way].dmask;
    d.wb_part = 1;
    tags[set][way].sector = sector;
    tags[set][way].vmask  = 16'h0001;
    tags[set][way].dmask  = 16'h0001;
    make_wdb(0, d.tag, 0, 3, 1);
    ntx_dispatch(d);
  endtask

  task automatic pass_write_hit(int set, sector_t sector, int sub, int held_entry, int index);
    automatic longint start;
    automatic int entry;
    disp_t d;
    d = '{default: 0};
    d.bank = set % BANKS; d.port = 0; d.tag = held_tag(0); d.way = 0; d.part = 2;
    d.op = `GK_FE_WRITE_HIT; d.first = 1; d.last = 2;
    d.ssaddr = {sector, 4'(sub)};
    tags[set][0].vmask[sub] = 1;
    tags[set][0].dmask[sub] = 1;
    make_wdb(0, d.tag, 1, 2, 0);
    ntx_dispatch(d);
    entry = next_entry - 1;
    start = cycle;
    while (entry_busy[entry] && cycle - start <= held_bound) @(posedge clk);
    if (entry_busy[entry])
      fail($sformatf("write hit behind a %s not done in %0d cycles", index == 0 ? "refill" : "held eviction",
                     held_bound));
    else if (!entry_busy[held_entry])
      fail($sformatf("the %s was not held while the write hit ran", index == 0 ? "refill" : "eviction"));
    else
      held_cycles[index] = int'(cycle - start);
  endtask

  task automatic run_pass();
    automatic int set_a = set_of(0);
    automatic int set_r = set_of(16);
    automatic int set_v = set_of(20);
    automatic sector_t sector_a = sector_of(set_a, 0);
    automatic sector_t sector_r = sector_of(set_r, 0);
    automatic sector_t sector_v = sector_of(set_v, 0);
    automatic longint start;
    automatic int held_entry;
    disp_t d;

    extra_sets[set_r] = 1;
    extra_sets[set_v] = 1;
    if (set_r % BANKS != set_a % BANKS || set_v % BANKS != set_a % BANKS) begin
      fail("pass test sets are not in one bank");
      return;
    end
    pass_install(set_a, 0, sector_a);
    pass_install(set_r, 1, sector_r);
    pass_install(set_v, 1, sector_v);

    // Refill of R behind the far B of its write-back
    b_hold = 1;
    pass_evict(set_r, 1, sector_of(set_r, 1));
    ntx_wait_record(sector_r);
    d = '{default: 0};
    d.bank = set_r % BANKS; d.port = 0; d.tag = free_tag(0, 0); d.way = 2;
    d.op = `GK_FE_READ_FILL; d.first = 0; d.last = 3;
    d.ssaddr = {sector_r, 4'd0};
    tags[set_r][2].valid  = 1;
    tags[set_r][2].sector = sector_r;
    tags[set_r][2].vmask  = 16'h0001;
    tags[set_r][2].dmask  = 16'h0000;
    ntx_dispatch(d);
    held_entry = next_entry - 1;
    repeat (20) @(posedge clk);
    pass_write_hit(set_a, sector_a, 1, held_entry, 0);
    b_hold = 0;
    ntx_wait_free(held_entry);

    // Eviction of V at the fill limit
    far_hold = 1;
    start = cycle;
    while (fills_held() < `GK_FILL_BUF_LIMIT) begin
      @(posedge clk);
      if (entries_free() > 4) void'(generate_one(1 + $urandom_range(tb_sets - 2, 0), 1, 0));
      if (cycle - start > 20000) begin
        fail($sformatf("fills hold only %0d data slots", fills_held()));
        far_hold = 0;
        return;
      end
    end
    pass_evict(set_v, 1, sector_of(set_v, 1));
    held_entry = next_entry - 1;
    repeat (20) @(posedge clk);
    pass_write_hit(set_a, sector_a, 2, held_entry, 1);
    far_hold = 0;
  endtask

  // Four evictions of one bank wait at the fill limit while far memory takes
  // no read. Three hold the bank's wait places and the fourth waits for a
  // wait credit. A write hit of another partition, to a set of the same
  // bank, must finish as on an idle engine while they are held.
  task automatic run_places();
    automatic int set_a = set_of(0);
    automatic sector_t sector_a = sector_of(set_a, 0);
    automatic int held_sets[4] = '{set_of(16), set_of(20), set_of(24), set_of(28)};
    automatic int held_entries[4];
    automatic longint start;
    automatic int queued_count;

    foreach (held_sets[index]) begin
      extra_sets[held_sets[index]] = 1;
      if (held_sets[index] % BANKS != set_a % BANKS) begin
        fail("place test sets are not in one bank");
        return;
      end
    end
    pass_install(set_a, 0, sector_a);
    foreach (held_sets[index]) pass_install(held_sets[index], 1, sector_of(held_sets[index], 0));

    far_hold = 1;
    start = cycle;
    while (fills_held() < `GK_FILL_BUF_LIMIT) begin
      @(posedge clk);
      if (entries_free() > 8) void'(generate_one(1 + $urandom_range(tb_sets - 2, 0), 1, 0));
      if (cycle - start > 20000) begin
        fail($sformatf("fills hold only %0d data slots", fills_held()));
        far_hold = 0;
        return;
      end
    end
    foreach (held_sets[index]) begin
      pass_evict(held_sets[index], 1, sector_of(held_sets[index], 1));
      held_entries[index] = next_entry - 1;
    end
    repeat (40) @(posedge clk);

    queued_count = 0;
    foreach (pending[set_a % BANKS][index])
      foreach (held_entries[held]) if (pending[set_a % BANKS][index].entry == held_entries[held]) queued_count++;
    if (queued_count != 1 || wait_credits[set_a % BANKS] != 0)
      fail($sformatf("%0d evictions wait for a wait credit with %0d credits, expected 1 and 0", queued_count,
                     wait_credits[set_a % BANKS]));

    pass_write_hit(set_a, sector_a, 1, held_entries[0], 1);
    far_hold = 0;
  endtask

  // Fills waiting for issue keep their tracker entries, and the small build
  // has only 32, so a few are left for the writes
  function automatic int entries_free();
    automatic int count = 0;
    for (int candidate = 0; candidate < (1 << ENTRY_W); candidate++)
      if (!entry_busy.exists(candidate) || !entry_busy[candidate]) count++;
    return count;
  endfunction

  function automatic int held_tag(int port);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      automatic int tag = free_tag(port, 1);
      if (tag >= 0) return tag;
    end
    fail("no free write tag");
    return 0;
  endfunction

  function automatic int free_entry_peek();
    for (int candidate = 0; candidate < (1 << ENTRY_W); candidate++)
      if (!entry_busy.exists(candidate) || !entry_busy[candidate]) return candidate;
    return -1;
  endfunction

  task automatic drain_all();
    automatic longint start = cycle;
    while (1) begin
      automatic int open_entries = 0;
      @(posedge clk);
      foreach (entry_busy[e]) if (entry_busy[e]) open_entries++;
      open_entries += early_op.size();
      if (open_entries == 0 && idle && fb_q.size() == 0 && fw_q.size() == 0 && fr_q.size() == 0) break;
      if (cycle - last_progress > 20000) begin
        fail($sformatf("hang: %0d entries open, idle %0b", open_entries, idle));
        foreach (entry_busy[e])
          if (entry_busy[e])
            $display("  open entry %0d op %0d bank %0d ssaddr %h way %0d wb %0b mask %h", e, entry_op[e].op,
                     entry_op[e].bank, entry_op[e].ssaddr, entry_op[e].way, entry_op[e].wb_valid, entry_op[e].wb_mask);
        for (int b = 0; b < BANKS; b++) $display("  bank %0d pending %0d credits %0d", b, pending[b].size(), credits[b]);
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (!idle) fail("engine not idle at the end");
  endtask

  // Reset in the middle of traffic. Everything in flight is dropped, so the
  // reference restarts from the memory contents and an empty cache.
  task automatic reset_midway();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    for (int b = 0; b < BANKS; b++) pending[b].delete();
    entry_busy.delete();
    entry_op.delete();
    entry_wdone.delete();
    early_op.delete();
    early_acked.delete();
    nw_early_by_buf.delete();
    rtag_busy.delete();
    wtag_busy.delete();
    exp_rd_next.delete();
    exp_rd_last.delete();
    exp_rd_pois.delete();
    exp_rd_ss.delete();
    exp_fw.delete();
    exp_fw_part.delete();
    exp_fw_around.delete();
    exp_fw_pois.delete();
    far_err_seen.delete();
    far_pois_seen.delete();
    exp_crit.delete();
    exp_part.delete();
    busy_sub.delete();
    tags.delete();
    for (int n = 0; n < 2; n++) begin
      nw_q[n].delete();
      nw_wait[n].delete();
      nr_q[n].delete();
      nb_q[n].delete();
    end
    fr_q.delete();
    fw_q.delete();
    fb_q.delete();
    fb_due.delete();
    fw_open.delete();
    fw_by_buf.delete();
    around_key.delete();
    around_first.delete();
    around_last.delete();
    around_busy.delete();
    around_buf.delete();
    around_berr.delete();
    fix_done_ss.delete();
    near_exp = near_mem;
    far_exp = far_mem;
    ops_made = 0;
    ops_done = 0;
    rel_count = 0;
    for (int kind = 0; kind < 8; kind++) op_count[kind] = 0;
    // This request is presented in the first cycle after reset
    while (!generate_one($urandom_range(tb_sets - 1, 0), 1, 0)) begin
    end
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  task automatic check_images();
    automatic int mismatches = 0;
    foreach (near_exp[key]) begin
      if (near_read(key) !== near_exp[key]) begin
        mismatches++;
        if (mismatches <= 5) fail($sformatf("near memory beat %0h differs from the reference", key));
      end
    end
    foreach (far_exp[key]) begin
      if (far_read(key) !== far_exp[key]) begin
        mismatches++;
        if (mismatches <= 10) fail($sformatf("far memory beat %0h (subsector %h) differs from the reference", key, key >> 2));
      end
    end
    foreach (exp_fw[key]) if (exp_fw[key] != 0) fail($sformatf("far write of %h missing", key));
    if (mismatches > 0) fail($sformatf("%0d image mismatches", mismatches));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", ops_target));
    void'($urandom(seed));
    process::self().srandom(seed);

    case (test_name)
      "random": begin
      end
      "errors": begin
        far_err_pct = 15;
        far_poison_pct = 10;
        wb_poison_pct = 20;
        near_err_pct = 10;
        around_pct = 15;
      end
      "drain": begin
        tb_ways = 2;
        tb_sets = 8;
        tb_sectors = 16;
        far_wr_pct = 25;
        ready_pct = 90;
        far_latency = 80;
        l2_mode = 1;
      end
      "busy": begin
        tb_ways = 2;
        tb_sets = 2;
        tb_sectors = 8;
        ready_pct = 40;
        far_wr_pct = 30;
      end
      "reset": begin
        ops_target = ops_target / 2;
      end
      "tight": begin
        tb_ways = 1;
        tb_sets = 4;
        tb_sectors = 2;
        tb_subs = 4;
        full_only = 1;
        ready_pct = 100;
        far_latency = 4;
        near_latency = 4;
        fb_latency = 200;
        far_wr_pct = 100;
      end
      "ntx": begin
        tb_ways = 4;
        tb_sets = 4;
        ready_pct = 100;
        far_latency = 4;
        near_latency = 4;
        fb_latency = 300;
        far_wr_pct = 100;
        ops_target = 200;
      end
      "ntfill": begin
        tb_sets = 8;
        far_latency = 40;
        near_latency = 4;
        ready_pct = 90;
        ops_target = 300;
      end
      "waw": begin
        tb_ways = 1;
        tb_sets = 2;
        tb_sectors = 2;
        tb_subs = 2;
        full_only = 1;
        fb_latency = 300;
        far_wr_pct = 50;
      end
      "held", "pass", "places": begin
        tb_ways = 4;
        tb_sets = 16;
        tb_sectors = 8;
        far_latency = 30;
        near_latency = 4;
        ready_pct = 90;
      end
      default: begin
        $display("FAIL unknown test %s", test_name);
        $finish;
      end
    endcase

    fe_valid = '0;
    fsrch_valid = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    repeat (2) @(posedge clk);

    if (l2_mode) begin
      run_drain();
    end else if (test_name == "ntx") begin
      run_ntx();
    end else if (test_name == "ntfill") begin
      run_ntfill();
    end else if (test_name == "held") begin
      run_held();
    end else if (test_name == "pass") begin
      run_pass();
    end else if (test_name == "places") begin
      run_places();
    end else if (test_name == "reset") begin
      run_random();
      reset_midway();
      if (!idle) fail("engine not idle right after reset");
      run_random();
    end else begin
      run_random();
    end
    drain_all();
    check_images();

    $display("%s seed %0d: %0d ops, %0d far reads, %0d far writes, %0d read-outs, %0d releases, %0d cycles",
             test_name, seed, ops_done, far_reads, far_writes, readouts, rel_count, cycle);
    $display("max fill buffers %0d, max write-back slots %0d, hold cycles: refetch %0d, far write order %0d, read-out before fill %0d",
             max_fills, max_slots, raw_holds, waw_holds, link_waits);
    $display("dispatches that passed an older one waiting for a wait credit: %0d", passed_dispatches);
    $display("ops by kind: none %0d read fill %0d write hit %0d write fill %0d write full %0d poison read %0d write-around %0d, fix-ups %0d",
             op_count[0], op_count[1], op_count[2], op_count[3], op_count[4], op_count[5], op_count[6], fixups);
    $display("table timing: read-out after record write %0d, same cycle %0d, back-to-back %0d, chained records %0d, buffer issue after write %0d",
             rdo_after_alloc, rdo_same_alloc, rdo_back2back, rec_chained, buf_after_alloc);
    $display("searches that found a way with an unissued fill %0d", wait_ways_seen);
    if (rdo_same_alloc != 0) fail($sformatf("%0d read-outs of a record in the cycle that wrote it", rdo_same_alloc));
    for (int ram = 0; ram < FIELD_RAMS; ram++) begin
      $display("%s fields: read after write %0d, same cycle %0d, back-to-back %0d",
               field_ram_name[ram], field_after[ram], field_same[ram], field_b2b[ram]);
      if (field_same[ram] != 0)
        fail($sformatf("%0d reads of a %s row in the cycle that wrote it", field_same[ram], field_ram_name[ram]));
    end
    if (test_name == "tight") begin
      if (rdo_after_alloc == 0) fail("no read-out in the first cycle after its record was written");
      if (rdo_back2back == 0) fail("no read-outs of one record in consecutive cycles");
      if (rec_chained == 0) fail("no record allocated behind a live record of its sector");
      if (buf_after_alloc == 0) fail("no buffer issued in the first cycle after its allocation");
    end
    if (test_name == "ntfill") begin
      $display("NT read fills written %0d", nt_fills_written);
      if (nt_fills_written != ops_target)
        fail($sformatf("%0d of %0d NT read fills written", nt_fills_written, ops_target));
    end
    if (nt_fill_entry.size() != 0) fail($sformatf("%0d NT read fills never written", nt_fill_entry.size()));
    if (test_name == "pass")
      $display("write hit %0d cycles behind a refill, %0d cycles behind an eviction at the fill limit",
               held_cycles[0], held_cycles[1]);
    if (test_name == "places")
      $display("write hit %0d cycles while three evictions hold the wait places and a fourth waits",
               held_cycles[1]);
    if (test_name == "held")
      $display("write hit %0d cycles, full write %0d cycles with the far port held", held_cycles[0], held_cycles[1]);
    if (test_name == "random") begin
      if (field_after[0] == 0) fail("no far read fields read in the first cycle after their write");
      if (field_after[4] == 0) fail("no done entry read in the first cycle after its write");
      if (wait_ways_seen == 0) fail("no search found a way with an unissued fill");
    end
    if (ops_done != ops_made) fail($sformatf("%0d ops made, %0d done", ops_made, ops_done));
    if (rel_count < op_count[1] + op_count[2] + op_count[3] + op_count[4])
      fail($sformatf("%0d releases for more operations with a near write", rel_count));
    foreach (busy_sub[key]) if (busy_sub[key] != 0) fail($sformatf("location %0h still busy at the end", key));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

  initial begin
    #(50_000_000);
    $display("FAIL %s watchdog", test_name);
    $finish;
  end

endmodule
