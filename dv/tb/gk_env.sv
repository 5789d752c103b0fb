// ============================================================================
// gk_env.sv : testbench environment and shared test procedures
// ============================================================================
class gk_far_op;
  bit        is_write;
  bit [47:0] addr;
  int        crit;
  int        beats;
  int        part;
  int        cause;
  int        poison;
endclass

// One near transfer named by set, way and subsector
class gk_near_op;
  bit is_write;
  int set;
  int way;
  int sub;
  bit whole;

  static function gk_near_op make(bit is_write, int set, int way, int sub, bit whole);
    gk_near_op op = new();
    op.is_write = is_write;
    op.set      = set;
    op.way      = way;
    op.sub      = sub;
    op.whole    = whole;
    return op;
  endfunction

  function string sprint();
    return $sformatf("%s of set %0d way %0d subsector %0d", is_write ? "write" : "read", set, way,
                     sub);
  endfunction
endclass

class gk_env;

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------
  bit               small_build;
  int               num_sp;
  int               num_np;
  int               num_parts;
  int               ways;
  int               way_bits;
  int               set_bits;
  int               near_bits;
  int               sets;

  // --------------------------------------------------------------------------
  // Components
  // --------------------------------------------------------------------------
  virtual gk_ctrl_if ctrl;
  gk_axi_master      master       [];
  gk_axi_gen         gen          [];
  gk_part_switch     switcher     [];
  gk_apb_master      apb;
  gk_near_mem        near;
  gk_far_mem         far;
  gk_scoreboard      sb;

  // --------------------------------------------------------------------------
  // Watchdog and reset state
  // --------------------------------------------------------------------------
  int                watchdog_limit = 20000;
  int                maint_limit    = 100000;
  bit                in_reset;
  longint            reset_release;
  int unsigned       seed;
  gk_far_op          far_expected [$];
  gk_axi_txn         release_txns [$];
  bit                traffic_stop;
  bit                reported_loud;
  int                traffic_running;
  longint            far_rd_mark;
  longint            far_wr_mark;
  bit                layout_checked;
  int                near_rd_mark;
  int                near_wr_mark;
  int                near_b_mark;

  function new(bit small_build, int num_sp, int num_np, int num_parts, int ways, int way_bits,
               int set_bits, virtual gk_ctrl_if ctrl);
    this.small_build     = small_build;
    this.num_sp    = num_sp;
    this.num_np    = num_np;
    this.num_parts = num_parts;
    this.ways      = ways;
    this.way_bits  = way_bits;
    this.set_bits  = set_bits;
    this.sets      = 1 << set_bits;
    this.near_bits = set_bits + way_bits + 12;
    this.ctrl      = ctrl;
    master         = new[num_sp];
    gen            = new[num_sp];
    switcher       = new[num_sp];
    sb             = new();
    near           = new(num_np, near_bits, 12 + way_bits);
  endfunction

  function void build(virtual gk_axi_if slave_vif[4], virtual gk_mem_if near_vif[2],
                      virtual gk_mem_if far_vif, virtual gk_apb_if apb_vif, int mean_quantum);
    for (int port = 0; port < num_sp; port++) begin
      master[port]    = new(slave_vif[port], port);
      master[port].sb = sb;
      gen[port]       = new(port, set_bits, num_parts);
      switcher[port]  = new(num_parts, mean_quantum, port * 3);
    end
    for (int port = 0; port < num_np; port++) near.vif[port] = near_vif[port];
    far = new(far_vif);
    apb = new(apb_vif);
  endfunction

  task start();
    if (gk_model_pkg::gk_model_init(small_build ? gk_model_pkg::GK_BUILD_SMALL :
                                            gk_model_pkg::GK_BUILD_LARGE, sets) < 0)
      gk_tb::error($sformatf("model init: %s", gk_model_pkg::gk_model_error()));
    gk_model_pkg::gk_model_far_seed(seed);
    near.seed = {32'h0, seed} ^ 64'h6e65_6172_0000_0000;
    foreach (master[port]) master[port].run();
    near.run();
    far.run();
    apb.run();
    fork
      watchdog();
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Watchdog: responses must keep coming while requests are outstanding
  // --------------------------------------------------------------------------
  task automatic watchdog();
    longint last_seen;
    int     outstanding;
    last_seen = 0;
    forever begin
      @(posedge ctrl.clk);
      outstanding = 0;
      foreach (master[port]) begin
        outstanding += master[port].outstanding;
        if (master[port].last_progress > last_seen) last_seen = master[port].last_progress;
      end
      if (outstanding == 0 || in_reset) last_seen = gk_tb::cycle;
      if (gk_tb::cycle - last_seen > watchdog_limit) begin
        foreach (master[port])
          gk_tb::info($sformatf("port %0d: %0d outstanding, %0d reads and %0d writes done", port,
                                master[port].outstanding, master[port].reads_done,
                                master[port].writes_done));
        gk_tb::info($sformatf("far port: %0d reads waiting, read beat %s, %0d AW and %0d W beats held, %0d B waiting, ARVALID %0b AWVALID %0b WVALID %0b RREADY %0b BREADY %0b",
                              far.rd_queue.size(), (far.r_burst == null) ? "none" : "offered",
                              far.aw_queue.size(), far.w_data.size(), far.b_queue.size(),
                              far.vif.arvalid, far.vif.awvalid, far.vif.wvalid, far.vif.rready,
                              far.vif.bready));
        for (int port = 0; port < num_np; port++)
          gk_tb::info($sformatf("near port %0d: %0d reads and %0d B waiting, ARVALID %0b AWVALID %0b WVALID %0b RREADY %0b",
                                port, near.rd_queue[port].size(), near.b_queue[port].size(),
                                near.vif[port].arvalid, near.vif[port].awvalid,
                                near.vif[port].wvalid, near.vif[port].rready));
        gk_tb::error($sformatf("watchdog: no response for %0d cycles with %0d requests outstanding",
                               watchdog_limit, outstanding));
        $display("GK_RESULT FAIL watchdog");
        $fatal(1, "watchdog");
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset and initialization walk
  // --------------------------------------------------------------------------
  task automatic reset(int cycles);
    in_reset  = 1'b1;
    ctrl.rst_n <= 1'b0;
    @(posedge ctrl.clk);
    repeat (cycles) begin
      string loud;
      @(posedge ctrl.clk);
      loud = loud_in_reset();
      if (loud != "" && !reported_loud) begin
        gk_tb::error($sformatf("outputs high while rst_n is low:%s", loud));
        reported_loud = 1'b1;
      end
    end
    foreach (master[port]) master[port].flush();
    near.flush();
    far.flush();
    gk_model_pkg::gk_model_reset();
    foreach (far.lines[key])
      void'(gk_model_pkg::gk_model_far_sync(longint'(key) << 6, far.lines[key],
                                            int'(far.line_poison(48'(key) << 6))));

    // Requests queued here are presented in the first cycle after reset
    while (release_txns.size() > 0) begin
      gk_axi_txn txn = release_txns.pop_front();
      master[txn.port].send(txn);
    end
    far_rd_mark = far.rd_bytes;
    far_wr_mark = far.wr_bytes;
    ctrl.rst_n    <= 1'b1;
    @(posedge ctrl.clk);
    reset_release = gk_tb::cycle;
    in_reset      = 1'b0;
  endtask

  // The walk clears a tag row and a hint entry per bank each cycle
  function int init_walk_cycles();
    return (sets / 4 > 1024) ? sets / 4 : 1024;
  endfunction

  // INIT_BUSY clears within the walk plus 8 cycles. Polls of STATUS are 3
  // cycles apart, so the clear is seen up to 2 cycles late.
  function int init_walk_limit();
    return init_walk_cycles() + 8 + 2;
  endfunction

  // Every VALID and READY output and irq stay low while reset is asserted
  function string loud_in_reset();
    string loud = "";
    foreach (master[port]) begin
      if (master[port].vif.awready === 1'b1) loud = {loud, $sformatf(" s_awready[%0d]", port)};
      if (master[port].vif.wready === 1'b1) loud = {loud, $sformatf(" s_wready[%0d]", port)};
      if (master[port].vif.arready === 1'b1) loud = {loud, $sformatf(" s_arready[%0d]", port)};
      if (master[port].vif.rvalid === 1'b1) loud = {loud, $sformatf(" s_rvalid[%0d]", port)};
      if (master[port].vif.bvalid === 1'b1) loud = {loud, $sformatf(" s_bvalid[%0d]", port)};
    end
    for (int port = 0; port < num_np; port++) begin
      if (near.vif[port].awvalid === 1'b1) loud = {loud, $sformatf(" m_near_awvalid[%0d]", port)};
      if (near.vif[port].wvalid === 1'b1) loud = {loud, $sformatf(" m_near_wvalid[%0d]", port)};
      if (near.vif[port].arvalid === 1'b1) loud = {loud, $sformatf(" m_near_arvalid[%0d]", port)};
      if (near.vif[port].rready === 1'b1) loud = {loud, $sformatf(" m_near_rready[%0d]", port)};
      if (near.vif[port].bready === 1'b1) loud = {loud, $sformatf(" m_near_bready[%0d]", port)};
    end
    if (far.vif.awvalid === 1'b1) loud = {loud, " m_far_awvalid"};
    if (far.vif.wvalid === 1'b1) loud = {loud, " m_far_wvalid"};
    if (far.vif.arvalid === 1'b1) loud = {loud, " m_far_arvalid"};
    if (far.vif.rready === 1'b1) loud = {loud, " m_far_rready"};
    if (far.vif.bready === 1'b1) loud = {loud, " m_far_bready"};
    if (apb.vif.irq === 1'b1) loud = {loud, " irq"};
    return loud;
  endfunction

  // No master port may issue a transfer while the walk runs
  function bit masters_idle();
    for (int port = 0; port < num_np; port++)
      if (near.vif[port].awvalid === 1'b1 || near.vif[port].arvalid === 1'b1 ||
          near.vif[port].wvalid === 1'b1)
        return 1'b0;
    return !(far.vif.awvalid === 1'b1 || far.vif.arvalid === 1'b1 || far.vif.wvalid === 1'b1);
  endfunction

  task automatic wait_init();
    bit [31:0] status;
    longint    start = gk_tb::cycle;
    do begin
      apb.read(gk_reg_map::REG_STATUS, status);
      if (gk_tb::cycle - start > init_walk_limit()) begin
        gk_tb::error($sformatf("initialization walk still busy after %0d cycles",
                               gk_tb::cycle - start));
        return;
      end
    end while (status[gk_reg_map::STATUS_INIT_BUSY] !== 1'b0);
    gk_tb::info($sformatf("initialization walk done %0d cycles after reset",
                          gk_tb::cycle - reset_release));
  endtask

  function bit any_ready();
    foreach (master[port])
      if (master[port].vif.awready === 1'b1 || master[port].vif.arready === 1'b1 ||
          master[port].vif.wready === 1'b1)
        return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge ctrl.clk);
  endtask

  task automatic wait_idle();
    foreach (master[port]) master[port].wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Stimulus settings
  // --------------------------------------------------------------------------
  function void quiet();
    foreach (master[port]) master[port].set_quiet_backpressure();
    near.never_stall = 1'b1;
    far.never_stall  = 1'b1;
  endfunction

  function void exact_mode();
    sb.exact = 1'b1;
    foreach (master[port]) master[port].max_outstanding = 1;
  endfunction

  function bit [47:0] addr(int set, int tag, int sub, int offset);
    return gk_axi_gen::sector_addr(set_bits, set, tag) | (48'(sub) << 8) | 48'(offset);
  endfunction

  // Random traffic with partition switching on one port
  task automatic traffic(int port, int count);
    traffic_running++;
    for (int index = 0; index < count && !traffic_stop; index++) begin
      gk_axi_txn txn = gen[port].random(switcher[port].next());
      master[port].send(txn);
    end
    traffic_running--;
  endtask

  task automatic traffic_all(int count);
    fork
      begin
        foreach (master[port]) begin
          automatic int p = port;
          fork
            traffic(p, count);
          join_none
        end
        wait fork;
      end
    join
    wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Directed bursts
  // --------------------------------------------------------------------------
  function gk_axi_txn make_read(int port, int part, bit [47:0] addr, int len, int size,
                                int burst, int id);
    gk_axi_txn txn = new();
    txn.port  = port;
    txn.part  = 4'(part);
    txn.addr  = addr;
    txn.len   = 8'(len);
    txn.size  = 3'(size);
    txn.burst = 2'(burst);
    txn.id    = 8'(id);
    return txn;
  endfunction

  function gk_axi_txn make_write(int port, int part, bit [47:0] addr, int len, int size,
                                 int burst, int id, bit full_strobes);
    gk_axi_txn txn = make_read(port, part, addr, len, size, burst, id);
    txn.is_write = 1'b1;
    for (int beat = 0; beat < txn.beats(); beat++) begin
      bit [255:0] data;
      bit [31:0]  lanes = txn.lane_mask(beat);
      for (int word = 0; word < 8; word++) data[word*32+:32] = $urandom();
      txn.wdata.push_back(data);
      txn.wstrb.push_back(full_strobes ? lanes : (lanes & $urandom()));
    end
    return txn;
  endfunction

  task automatic read(int port, int part, bit [47:0] addr, int len = 7, int size = 5,
                      int burst = 1, int id = 0);
    gk_axi_txn txn = make_read(port, part, addr, len, size, burst, id);
    run_txn(txn);
  endtask

  task automatic write(int port, int part, bit [47:0] addr, int len = 7, int size = 5,
                       int burst = 1, int id = 0, bit full_strobes = 1);
    gk_axi_txn txn = make_write(port, part, addr, len, size, burst, id, full_strobes);
    run_txn(txn);
  endtask

  // One burst in exact mode, with its far reads, near transfers and
  // hit and miss counts checked against the model
  task automatic run_txn(gk_axi_txn txn);
    int rd_mark = far.rd_log.size();
    near_rd_mark = near.rd_log.size();
    near_wr_mark = near.wr_log.size();
    master[txn.port].execute(txn);
    if (sb.exact) begin
      gk_near_op expected [$];
      collect_far_ops();
      predict_near_ops(expected);
      check_far_reads(rd_mark, txn.sprint());
      check_near_ops(expected, txn.sprint());
      if (int'(txn.part) < num_parts) check_lookup_counts(int'(txn.part), txn.sprint());
      wait_near_writes();
    end
  endtask

  // The near transfers are matched to the request that made them, and a
  // fill not yet issued would change the next request's victim, so the next
  // exact request waits for every near B.
  task automatic wait_near_writes();
    longint start = gk_tb::cycle;
    bit     open  = 1'b1;
    while (open && gk_tb::cycle - start < 4000) begin
      open = 1'b0;
      if (near_b_mark > near.wr_log.size()) near_b_mark = 0;
      while (near_b_mark < near.wr_log.size() && near.wr_log[near_b_mark].t_done != 0)
        near_b_mark++;
      for (int index = near_b_mark; index < near.wr_log.size(); index++)
        if (near.wr_log[index].t_done == 0) open = 1'b1;
      if (open) @(posedge ctrl.clk);
    end
    wait_cycles(8);
  endtask

  // --------------------------------------------------------------------------
  // Near-memory transfers against the model's lookups
  // --------------------------------------------------------------------------
  // Each lookup of the last exec names its near transfers by set, way and
  // subsector: hits read or write their way, fills and full writes write
  // the chosen way, and a victim's dirty or poisoned subsectors are read out
  // of that way before the new sector is written.
  function void predict_near_ops(ref gk_near_op expected[$]);
    for (int index = 0; index < gk_model_pkg::gk_model_lookup_count(); index++) begin
      int  kind  = int'(gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_KIND));
      bit  write = gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_WRITE) != 0;
      int  set   = int'(gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_SET));
      int  way   = int'(gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_WAY));
      int  sub   = int'(gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_ADDR) >> 8) %
          16;
      case (kind)
        gk_model_pkg::GK_KIND_HIT: expected.push_back(gk_near_op::make(write, set, way, sub, 0));
        gk_model_pkg::GK_KIND_POISON_HIT:
          if (write) expected.push_back(gk_near_op::make(1'b1, set, way, sub, 0));
        gk_model_pkg::GK_KIND_SUB_MISS:
          expected.push_back(gk_near_op::make(1'b1, set, way, sub, 1));
        gk_model_pkg::GK_KIND_SECTOR_MISS: begin
          int dirty = int'(gk_model_pkg::gk_model_lookup_field(
              index, gk_model_pkg::GK_LF_VICTIM_WB_MASK));
          if (gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_VICTIM) != 0)
            for (int victim_sub = 0; victim_sub < 16; victim_sub++)
              if (dirty[victim_sub]) expected.push_back(gk_near_op::make(0, set, way, victim_sub, 1));
          expected.push_back(gk_near_op::make(1'b1, set, way, sub, 1));
        end
        default: ;
      endcase
    end
  endfunction

  function gk_near_op near_seen(gk_mem_burst burst, bit write);
    bit [47:0] addr = burst.addr;
    return gk_near_op::make(write, int'(addr >> (12 + way_bits)), int'(addr >> 12) % ways,
                            int'(addr[11:8]), burst.beats() == 4 && addr[7:0] == 8'h0);
  endfunction

  // Waits for the predicted transfers, then a little longer for extra ones
  task automatic check_near_ops(gk_near_op expected[$], string what);
    longint start = gk_tb::cycle;
    int     count = expected.size();
    while ((near.rd_log.size() - near_rd_mark) + (near.wr_log.size() - near_wr_mark) < count &&
           gk_tb::cycle - start < 2000)
      @(posedge ctrl.clk);

    // Transfers answered late would be taken for the next request's
    while (!near_answered() && gk_tb::cycle - start < 2000) @(posedge ctrl.clk);
    wait_cycles(16);
    for (int index = near_rd_mark; index < near.rd_log.size(); index++)
      match_near(expected, near_seen(near.rd_log[index], 1'b0), what);
    for (int index = near_wr_mark; index < near.wr_log.size(); index++)
      match_near(expected, near_seen(near.wr_log[index], 1'b1), what);
    foreach (expected[slot])
      gk_tb::error($sformatf("%s: near %s never seen", what, expected[slot].sprint()));
    near_rd_mark = near.rd_log.size();
    near_wr_mark = near.wr_log.size();
  endtask

  function bit near_answered();
    for (int index = near_rd_mark; index < near.rd_log.size(); index++)
      if (near.rd_log[index].t_done == 0) return 1'b0;
    for (int index = near_wr_mark; index < near.wr_log.size(); index++)
      if (near.wr_log[index].t_done == 0) return 1'b0;
    return 1'b1;
  endfunction

  function void match_near(ref gk_near_op expected[$], gk_near_op seen, string what);
    foreach (expected[slot])
      if (expected[slot].is_write == seen.is_write && expected[slot].set == seen.set &&
          expected[slot].sub == seen.sub && expected[slot].way == seen.way) begin
        if (expected[slot].whole && !seen.whole)
          gk_tb::error($sformatf("%s: near %s is not a whole subsector", what, seen.sprint()));
        expected.delete(slot);
        return;
      end
    foreach (expected[slot])
      if (expected[slot].is_write == seen.is_write && expected[slot].set == seen.set &&
          expected[slot].sub == seen.sub) begin
        if (expected[slot].way != seen.way) begin
          gk_tb::error($sformatf("%s: near %s in way %0d, model chose way %0d", what, seen.sprint(),
                                 seen.way, expected[slot].way));
          describe_set(seen.set);
        end
        else if (expected[slot].whole && !seen.whole)
          gk_tb::error($sformatf("%s: near %s is not a whole subsector", what, seen.sprint()));
        expected.delete(slot);
        return;
      end
    gk_tb::error($sformatf("%s: unexpected near %s", what, seen.sprint()));
  endfunction

  // Model state of one set and the quotas, printed when a way differs
  function void describe_set(int set);
    for (int index = 0; index < gk_model_pkg::gk_model_lookup_count(); index++)
      gk_tb::info($sformatf("  lookup %0d: kind %0d set %0d way %0d hint %0d victim %0d part %0d sector %012h",
          index, gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_KIND),
          gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_SET),
          int'(gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_WAY)),
          gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_HINT_NT),
          gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_VICTIM),
          gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_VICTIM_PART),
          gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_VICTIM_SECTOR)));
    gk_tb::info($sformatf("  set %0d after the lookup, pseudo-LRU %04h", set,
                          gk_model_pkg::gk_model_plru(set)));
    for (int way = 0; way < ways; way++)
      if (gk_model_pkg::gk_model_way_valid(set, way))
        gk_tb::info($sformatf("    way %2d: part %0d sector %012h valid %04h dirty %04h reuse %0d", way,
                              gk_model_pkg::gk_model_way_part(set, way),
                              gk_model_pkg::gk_model_way_sector(set, way),
                              gk_model_pkg::gk_model_way_valid_mask(set, way),
                              gk_model_pkg::gk_model_way_dirty_mask(set, way),
                              gk_model_pkg::gk_model_way_reuse(set, way)));
    for (int part = 0; part < num_parts; part++)
      gk_tb::info($sformatf("    partition %0d: occupancy %0d min %0d max %0d mask %04h", part,
                            gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_OCCUPANCY),
                            gk_model_pkg::gk_model_get_part(part, gk_model_pkg::GK_PART_MIN, 1),
                            gk_model_pkg::gk_model_get_part(part, gk_model_pkg::GK_PART_MAX, 1),
                            gk_model_pkg::gk_model_get_part(part, gk_model_pkg::GK_PART_WAY_MASK, 1)));
  endfunction

  // Hits and misses of the requester after each exact request
  task automatic check_lookup_counts(int part, string what);
    longint unsigned value;
    apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_HITS), value);
    if (value != gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_HITS))
      gk_tb::error($sformatf("%s: partition %0d hits %0d, model %0d", what, part, value,
                             gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_HITS)));
    apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_MISSES), value);
    if (value != gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_MISSES))
      gk_tb::error($sformatf("%s: partition %0d misses %0d, model %0d", what, part, value,
                             gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_MISSES)));
  endtask

  // --------------------------------------------------------------------------
  // Far-memory traffic against the model's prediction
  // --------------------------------------------------------------------------
  gk_far_op pending_reads [$];

  function void collect_far_ops();
    for (int index = 0; index < gk_model_pkg::gk_model_far_count(); index++) begin
      gk_far_op op = new();
      op.is_write = gk_model_pkg::gk_model_far_field(index, gk_model_pkg::GK_FF_WRITE) != 0;
      op.addr     = 48'(gk_model_pkg::gk_model_far_field(index, gk_model_pkg::GK_FF_ADDR));
      op.crit     = int'(gk_model_pkg::gk_model_far_field(index, gk_model_pkg::GK_FF_CRIT));
      op.beats    = int'(gk_model_pkg::gk_model_far_field(index, gk_model_pkg::GK_FF_STRB));
      op.part     = int'(gk_model_pkg::gk_model_far_field(index, gk_model_pkg::GK_FF_PART));
      op.cause    = int'(gk_model_pkg::gk_model_far_field(index, gk_model_pkg::GK_FF_CAUSE));
      op.poison   = int'(gk_model_pkg::gk_model_far_field(index, gk_model_pkg::GK_FF_POISON));
      if (op.is_write) far_expected.push_back(op);
      else pending_reads.push_back(op);
    end
  endfunction

  // Far reads are needed before the response, so they are compared at once
  task automatic check_far_reads(int rd_mark, string what);
    int seen_count;
    wait_cycles(8);
    seen_count = far.rd_log.size() - rd_mark;
    if (seen_count != pending_reads.size())
      gk_tb::error($sformatf("%s: %0d far reads, model predicts %0d", what, seen_count,
                             pending_reads.size()));
    for (int index = rd_mark; index < far.rd_log.size(); index++) begin
      gk_mem_burst burst = far.rd_log[index];
      bit          found = 1'b0;
      foreach (pending_reads[slot])
        if (!found && pending_reads[slot].addr == {burst.addr[47:8], 8'd0}) begin
          found = 1'b1;
          if (pending_reads[slot].crit != int'(burst.addr[7:6]))
            gk_tb::error($sformatf("%s: far read of %012h starts at beat %0d, model says %0d",
                                   what, burst.addr, burst.addr[7:6], pending_reads[slot].crit));
          if (burst.burst != 2'b10 || burst.len != 8'd3 || burst.size != 3'd6)
            gk_tb::error($sformatf("%s: far read %s is not a 4-beat WRAP of 64 bytes", what,
                                   burst.sprint()));
          pending_reads.delete(slot);
        end
      if (!found)
        gk_tb::error($sformatf("%s: unexpected far read %s", what, burst.sprint()));
    end
    pending_reads.delete();
  endtask

  // Far writes may wait for a write batch, so they are compared as a whole
  // once a maintenance operation has drained every write-back.
  function void check_far_writes(string what);
    gk_far_op expected [$];
    expected = far_expected;
    foreach (far.wr_log[index]) begin
      gk_mem_burst burst = far.wr_log[index];
      bit [47:0]   base  = {burst.addr[47:8], 8'd0};
      int          beats = 0;
      int          poison = 0;
      bit          found = 1'b0;
      for (int beat = 0; beat < burst.beats(); beat++)
        if (burst.strb[beat] != 0) begin
          beats |= 1 << int'(burst.beat_addr(beat) - base) / 64;
          if (burst.poison[beat]) poison |= 1 << int'(burst.beat_addr(beat) - base) / 64;
        end
      foreach (expected[slot])
        if (!found && expected[slot].addr == base) begin
          found = 1'b1;
          if (expected[slot].beats != 0 && expected[slot].beats != beats)
            gk_tb::error($sformatf("%s: far write of %012h writes beats %b, model says %b", what,
                                   base, beats[3:0], expected[slot].beats[3:0]));
          if ((poison & beats) != (expected[slot].poison & beats))
            gk_tb::error($sformatf("%s: far write of %012h has WUSER on beats %b, model says %b",
                                   what, base, poison[3:0], expected[slot].poison[3:0]));
          expected.delete(slot);
        end
      if (!found) gk_tb::error($sformatf("%s: unexpected far write %s", what, burst.sprint()));
    end
    foreach (expected[slot])
      gk_tb::error($sformatf("%s: far write of %012h (cause %0d) never seen", what,
                             expected[slot].addr, expected[slot].cause));
  endfunction

  // --------------------------------------------------------------------------
  // Tag rows and pseudo-LRU bits in the RAM models
  // --------------------------------------------------------------------------
  // Row layout as given in the specification's section on tag ECC
  function int identity_bits();
    return 48 - 12 - set_bits + 4 + 1;
  endfunction

  function int way_field_bits();
    return identity_bits() + 7 + 37 + 7;
  endfunction

  function int tag_row_bits();
    return ways * way_field_bits() + 4;
  endfunction

  // First data and first check bit of a codeword (0 identity, 1 state,
  // 2 set poison flag)
  function int data_bit(int way, int word);
    case (word)
      0:       return way * way_field_bits();
      1:       return way * way_field_bits() + identity_bits() + 7;
      default: return ways * way_field_bits();
    endcase
  endfunction

  function int check_bit(int way, int word);
    case (word)
      0:       return way * way_field_bits() + identity_bits();
      1:       return way * way_field_bits() + identity_bits() + 44;
      default: return ways * way_field_bits() + 1;
    endcase
  endfunction

  task automatic tag_array(int op, int set, int bit_index,
                           output bit [gk_tag_access::MAX_ROW_BITS-1:0] data);
    gk_tag_access::op        = op;
    gk_tag_access::bank      = set % 4;
    gk_tag_access::row       = set / 4;
    gk_tag_access::bit_index = bit_index;
    gk_tag_access::pending   = 1'b1;
    do @(posedge ctrl.clk); while (gk_tag_access::pending);
    data = gk_tag_access::data;
    if (!layout_checked) begin
      layout_checked = 1'b1;
      if (gk_tag_access::row_bits != tag_row_bits())
        gk_tb::error($sformatf("tag RAM rows hold %0d bits, the specified layout %0d",
                               gk_tag_access::row_bits, tag_row_bits()));
      if (gk_tag_access::plru_bits != ways - 1)
        gk_tb::error($sformatf("pseudo-LRU rows hold %0d bits, the specification %0d",
                               gk_tag_access::plru_bits, ways - 1));
    end
  endtask

  task automatic tag_row(int set, output bit [gk_tag_access::MAX_ROW_BITS-1:0] row);
    tag_array(gk_tag_access::OP_READ_ROW, set, 0, row);
  endtask

  task automatic tag_flip(int set, int bit_index);
    bit [gk_tag_access::MAX_ROW_BITS-1:0] unused;
    tag_array(gk_tag_access::OP_FLIP_ROW, set, bit_index, unused);
  endtask

  task automatic plru_row(int set, output int bits);
    bit [gk_tag_access::MAX_ROW_BITS-1:0] row;
    tag_array(gk_tag_access::OP_READ_PLRU, set, 0, row);
    bits = int'(row[15:0]);
  endtask

  // The model's pseudo-LRU bit is flipped with the design's
  task automatic plru_flip(int set, int node);
    bit [gk_tag_access::MAX_ROW_BITS-1:0] unused;
    tag_array(gk_tag_access::OP_FLIP_PLRU, set, node, unused);
    if (gk_model_pkg::gk_model_plru_flip(set, node) < 0)
      gk_tb::error($sformatf("model pseudo-LRU flip: %s", gk_model_pkg::gk_model_error()));
  endtask

  // --------------------------------------------------------------------------
  // Hint table against the model's
  // --------------------------------------------------------------------------
  // The model holds the hint table only while tag state is predicted. When
  // the comparison cannot be made it fails if required, and otherwise says
  // so in the log.
  task automatic check_hint_table(bit required);
    int    differences = 0;
    string reason = "";
    if (in_reset) return;
    if (!gk_hint_access::available)
      reason = "the testbench has no path to the design's hint table (GK_HINT_BIT)";
    else if (gk_model_pkg::gk_model_tags_known() == 0)
      reason = "the model does not predict hints after concurrent traffic";
    if (reason != "") begin
      if (required) gk_tb::error({"hint table comparison cannot run: ", reason});
      else gk_tb::info({"GK_NOTRUN hint table comparison: ", reason});
      return;
    end
    gk_hint_access::pending = 1'b1;
    do @(posedge ctrl.clk); while (gk_hint_access::pending);
    for (int index = 0; index < gk_hint_access::ENTRIES; index++) begin
      int expected = gk_model_pkg::gk_model_hint_entry(index);
      if (int'(gk_hint_access::entries[index]) != expected) begin
        differences++;
        if (differences <= 8)
          gk_tb::error($sformatf("hint table slice %0d entry %0d is %0d, model %0d", index / 1024,
                                 index % 1024, gk_hint_access::entries[index], expected));
      end
    end
    if (differences > 8) gk_tb::error($sformatf("hint table: %0d entries differ", differences));
    if (differences == 0) gk_tb::info("hint table equals the model's");
  endtask

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  task automatic set_part(int part, int reg_index, int unsigned value);
    bit [15:0] offset;
    case (reg_index)
      gk_model_pkg::GK_PART_MIN:      offset = gk_reg_map::PART_MIN;
      gk_model_pkg::GK_PART_MAX:      offset = gk_reg_map::PART_MAX;
      gk_model_pkg::GK_PART_WAY_MASK: offset = gk_reg_map::PART_WAY_MASK;
      gk_model_pkg::GK_PART_RESERVE:  offset = gk_reg_map::PART_RESERVE;
      gk_model_pkg::GK_PART_WEIGHT:   offset = gk_reg_map::PART_WEIGHT;
      default:                        offset = gk_reg_map::PART_SHARE;
    endcase
    apb.write(gk_reg_map::part_reg(part, offset), value);
    void'(gk_model_pkg::gk_model_set_part(part, reg_index, value));
  endtask

  task automatic commit();
    int expected;
    commit_start(expected);
    commit_wait(expected);
  endtask

  // A commit in two halves, so that a test can act while its walk runs
  task automatic commit_start(output int expected);
    expected = gk_model_pkg::gk_model_commit();
    collect_far_ops();
    apb.write(gk_reg_map::REG_COMMIT, 32'h1);
  endtask

  task automatic commit_wait(int expected);
    bit [31:0] status;
    longint    start = gk_tb::cycle;
    do begin
      apb.read(gk_reg_map::REG_STATUS, status);
      if (gk_tb::cycle - start > maint_limit) begin
        gk_tb::error($sformatf("commit still busy after %0d cycles", maint_limit));
        return;
      end
    end while (status[gk_reg_map::STATUS_COMMIT_BUSY]);
    apb.read(gk_reg_map::REG_COMMIT_STATUS, status);
    if (int'(status) != expected)
      gk_tb::error($sformatf("COMMIT_STATUS %08h, model expects %08h", status, expected));
  endtask

  task automatic maint(int op, int scope, int part, bit [47:0] first, bit [47:0] last);
    bit unused;
    maint_status(op, scope, part, first, last, unused);
  endtask

  task automatic maint_status(int op, int scope, int part, bit [47:0] first, bit [47:0] last,
                              output bit completed);
    bit [31:0] status;
    longint    start = gk_tb::cycle;
    completed = 1'b0;
    if (sb.exact) begin
      if (gk_model_pkg::gk_model_maint(op, scope, part, longint'(first), longint'(last)) < 0)
        gk_tb::error($sformatf("model maintenance: %s", gk_model_pkg::gk_model_error()));
      collect_far_ops();
    end
    apb.write(gk_reg_map::REG_MAINT_START_LO, {first[31:12], 12'h0});
    apb.write(gk_reg_map::REG_MAINT_START_HI, {16'h0, first[47:32]});
    apb.write(gk_reg_map::REG_MAINT_END_LO, {last[31:12], 12'h0});
    apb.write(gk_reg_map::REG_MAINT_END_HI, {16'h0, last[47:32]});
    apb.write(gk_reg_map::REG_MAINT_CMD, {20'h0, 4'(part), 2'b00, 2'(scope), 2'b00, 2'(op)});
    do begin
      apb.read(gk_reg_map::REG_MAINT_STATUS, status);
      if (gk_tb::cycle - start > maint_limit) begin
        gk_tb::error($sformatf("maintenance operation still busy after %0d cycles", maint_limit));
        return;
      end
    end while (status[gk_reg_map::MAINT_BUSY] || !(status[gk_reg_map::MAINT_DONE] ||
                                                  status[gk_reg_map::MAINT_REJECTED]));
    if (status[gk_reg_map::MAINT_REJECTED])
      gk_tb::error($sformatf("maintenance op %0d scope %0d rejected", op, scope));
    else completed = 1'b1;
  endtask

  // Full clean, then far memory against the model's allowed image
  task automatic clean_and_check_image();
    int checked = 0;
    int wrong   = 0;
    bit completed;
    wait_idle();
    maint_status(gk_model_pkg::GK_MAINT_CLEAN, gk_model_pkg::GK_SCOPE_ALL, 0, 48'h0, 48'h0,
                 completed);
    if (!completed) return;
    for (int index = 0; index < gk_model_pkg::gk_model_touched_count(); index++) begin
      bit [47:0] base = 48'(gk_model_pkg::gk_model_touched_addr(index));
      for (int beat = 0; beat < 4; beat++) begin
        bit [47:0] line_addr = base + 48'(beat * 64);
        int        bad = gk_model_pkg::gk_model_final_check(
            longint'(line_addr), far.read_line(line_addr), int'(far.line_poison(line_addr)));
        checked++;
        if (bad != 0) begin
          wrong++;
          if (wrong <= 8)
            gk_tb::error($sformatf("final image: %0d bytes wrong in the beat at %012h (%s)", bad,
                                   line_addr, gk_model_pkg::gk_model_error()));
        end
      end
    end
    if (wrong > 8) gk_tb::error($sformatf("final image: %0d beats wrong in all", wrong));
    gk_tb::info($sformatf("final image: %0d beats checked, %0d wrong", checked, wrong));
    if (sb.exact) check_far_writes("after the full clean");
  endtask

  // Counters of every partition against the model, taken in one snapshot
  task automatic check_counters();
    longint unsigned value;
    bit [31:0]       word;
    apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    for (int part = 0; part < num_parts; part++) begin
      apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_HITS), value);
      compare_counter(part, "hits", value, gk_model_pkg::GK_CNT_HITS);
      apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_MISSES), value);
      compare_counter(part, "misses", value, gk_model_pkg::GK_CNT_MISSES);
      apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_RD), value);
      compare_counter(part, "far read bytes", value, gk_model_pkg::GK_CNT_FAR_RD);
      apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_WR), value);
      compare_counter(part, "far write bytes", value, gk_model_pkg::GK_CNT_FAR_WR);
      apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_OCCUPANCY), word);
      compare_counter(part, "occupancy", longint'(word), gk_model_pkg::GK_CNT_OCCUPANCY);
      apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_VALID_SUBS), word);
      compare_counter(part, "valid subsectors", longint'(word),
                      gk_model_pkg::GK_CNT_VALID_SUBSECTORS);
    end
  endtask

  // Hit, miss and far-byte counters cleared in the design and the model
  task automatic clear_counters();
    apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h2);
    gk_model_pkg::gk_model_counters_clear();
    far_rd_mark = far.rd_bytes;
    far_wr_mark = far.wr_bytes;
  endtask

  // Far port idle, with no transfer queued in the far-memory model
  task automatic wait_far_quiet();
    int     quiet = 0;
    longint start = gk_tb::cycle;
    while (quiet < 64 && gk_tb::cycle - start < maint_limit) begin
      @(posedge ctrl.clk);
      if (far.rd_queue.size() == 0 && far.aw_queue.size() == 0 && far.b_queue.size() == 0 &&
          far.r_burst == null && far.vif.arvalid !== 1'b1 && far.vif.awvalid !== 1'b1 &&
          far.vif.wvalid !== 1'b1 && far.vif.bvalid !== 1'b1)
        quiet++;
      else quiet = 0;
    end
    if (quiet < 64) gk_tb::error($sformatf("far port still busy %0d cycles after the last response",
                                           maint_limit));
  endtask

  // Every test ends here. With tag state known the counters must equal the
  // model's. After concurrent traffic only what every order gives is
  // checked, and a whole-cache invalidate must then bring the state counts
  // of every partition to zero.
  task automatic end_of_test();
    if (in_reset) return;
    wait_idle();
    wait_far_quiet();
    if (gk_model_pkg::gk_model_tags_known() != 0) begin
      int errors_before = gk_tb::errors;
      check_counters();
      if (gk_tb::errors == errors_before)
        gk_tb::info("end of test: counters of every partition equal the model's");
      return;
    end
    check_counters_any_order();
    maint(gk_model_pkg::GK_MAINT_INVAL, gk_model_pkg::GK_SCOPE_ALL, 0, 48'h0, 48'h0);
    apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    for (int part = 0; part < num_parts; part++) begin
      bit [31:0] word;
      apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_OCCUPANCY), word);
      if (word != 0)
        gk_tb::error($sformatf("partition %0d occupancy %0d after a whole-cache invalidate", part,
                               word));
      apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_VALID_SUBS), word);
      if (word != 0)
        gk_tb::error($sformatf("partition %0d valid subsectors %0d after a whole-cache invalidate",
                               part, word));
    end
    gk_tb::info("end of test: counters checked for any order of the concurrent traffic");
  endtask

  task automatic check_counters_any_order();
    longint unsigned hits;
    longint unsigned misses;
    longint unsigned far_rd;
    longint unsigned far_wr;
    longint unsigned far_rd_sum = 0;
    longint unsigned far_wr_sum = 0;
    bit [31:0]       occupancy;
    bit [31:0]       valid;
    apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    for (int part = 0; part < num_parts; part++) begin
      longint unsigned pieces = gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_PIECES);
      apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_HITS), hits);
      apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_MISSES), misses);
      apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_RD), far_rd);
      apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_WR), far_wr);
      apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_OCCUPANCY), occupancy);
      apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_VALID_SUBS), valid);
      if (hits + misses != pieces)
        gk_tb::error($sformatf("partition %0d: %0d hits and %0d misses for %0d pieces", part, hits,
                               misses, pieces));
      if (far_rd > 256 * misses || far_rd % 64 != 0)
        gk_tb::error($sformatf("partition %0d: %0d far read bytes for %0d misses", part, far_rd,
                               misses));
      if (far_wr % 64 != 0)
        gk_tb::error($sformatf("partition %0d: %0d far write bytes", part, far_wr));
      if (valid > 16 * occupancy || occupancy > sets * ways)
        gk_tb::error($sformatf("partition %0d: occupancy %0d with %0d valid subsectors", part,
                               occupancy, valid));
      far_rd_sum += far_rd;
      far_wr_sum += far_wr;
    end
    if (far_rd_sum != longint'(far.rd_bytes - far_rd_mark))
      gk_tb::error($sformatf("far read bytes counted %0d, far port carried %0d", far_rd_sum,
                             far.rd_bytes - far_rd_mark));
    if (far_wr_sum != longint'(far.wr_bytes - far_wr_mark))
      gk_tb::error($sformatf("far write bytes counted %0d, far port carried %0d", far_wr_sum,
                             far.wr_bytes - far_wr_mark));
  endtask

  function void compare_counter(int part, string name, longint unsigned seen, int counter);
    longint unsigned expected = gk_model_pkg::gk_model_counter(part, counter);
    if (seen != expected)
      gk_tb::error($sformatf("partition %0d %s counter %0d, model %0d", part, name, seen,
                             expected));
  endfunction

endclass
