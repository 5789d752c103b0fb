// ============================================================================
// gk_test_dispatch_far_wait.sv : reserved write hit beside a held dispatch
// ============================================================================
class gk_test_dispatch_far_wait extends gk_test;

  localparam int OWN_PART    = 2;
  localparam int OTHER_PART  = 1;
  localparam int RESERVE     = 2;
  localparam int OWN_TAG     = 7;
  localparam int NEW_TAG     = 40;
  localparam int FILLS       = 44;
  localparam int SETTLE      = 1500;
  localparam int CONTROL_AT  = 1200;
  localparam int WRITE_GAP   = 300;
  localparam int WINDOW      = 5000;
  localparam int SOLO_ROUNDS = 4;
  localparam int ROUND_GAP   = 64;
  localparam int OWN_ID      = 8'h81;
  localparam int OTHER_ID    = 8'h40;

  string     case_name   = "limit";
  int        far_latency = 30;
  int        dirty_set   = 1000;
  int        own_set;
  int        other_port;
  longint    solo_write;
  gk_axi_txn fills       [$];

  virtual function void configure();
    void'($value$plusargs("GK_CASE=%s", case_name));
    void'($value$plusargs("GK_FAR_LATENCY=%d", far_latency));
    own_set    = dirty_set + 64;
    other_port = env.num_sp - 1;
    env.quiet();
    env.near.latency    = 4;
    env.near.wr_latency = 4;
    env.far.latency     = far_latency;
    env.far.wr_latency  = far_latency;
    env.watchdog_limit  = 4 * WINDOW;
  endfunction

  // Partition 2's write is the only write at port 0, so the reserved-tracker
  // bound applies with G_p = 0. After its allocation the write hit waits
  // for the fill and eviction engine only while no entry or data slot is
  // free, and the held dispatch and the fills leave both free.
  function longint write_bound();
    return solo_write + 2 * 2 * (3 * env.num_sp + 1) + 2;
  endfunction

  function bit [47:0] own_addr(int offset);
    return env.addr(own_set, OWN_TAG, 0, offset);
  endfunction

  // First near write to partition 2's set since a cycle. Nothing else
  // touches that set, so it is the write hit's.
  function longint own_near_write(longint after);
    foreach (env.near.wr_log[index])
      if (env.near.wr_log[index].t_accept >= after &&
          int'(env.near.wr_log[index].addr >> (12 + env.way_bits)) == own_set)
        return env.near.wr_log[index].t_accept;
    return -1;
  endfunction

  function gk_axi_txn own_write();
    return env.make_write(0, OWN_PART, own_addr(128), 0, 5, 1, OWN_ID, 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Set-up, exact
  // --------------------------------------------------------------------------
  task automatic setup();
    bit [31:0] status;
    env.exact_mode();

    // Partition 2's sector, then dirty sectors of partition 1 in every way
    env.write(0, OWN_PART, own_addr(0));
    fill_set(0, OTHER_PART, dirty_set, 1, env.ways, 1'b1);
    for (int way = 0; way < env.ways; way++)
      if (!gk_model_pkg::gk_model_way_valid(dirty_set, way) ||
          gk_model_pkg::gk_model_way_part(dirty_set, way) != OTHER_PART ||
          gk_model_pkg::gk_model_way_dirty_mask(dirty_set, way) == 0)
        gk_tb::error($sformatf("set-up: way %0d of set %0d holds no dirty sector of partition %0d",
                               way, dirty_set, OTHER_PART));

    part_config(OWN_PART, 0, capacity(), all_ways(), RESERVE);
    env.commit();
    env.apb.read(gk_reg_map::REG_COMMIT_STATUS, status);
    if (status[1:0] != 2'd1) gk_tb::error($sformatf("reserve commit rejected: %08h", status));
    gk_tb::info($sformatf("reserve of %0d committed for partition 2", RESERVE));

    // Idle block
    for (int round = 0; round < SOLO_ROUNDS; round++) begin
      gk_axi_txn write = own_write();
      env.run_txn(write);
      expect_kind("partition 2 write", gk_model_pkg::GK_KIND_HIT);
      if (write.t_done - write.t_addr > solo_write) solo_write = write.t_done - write.t_addr;
      env.wait_cycles(ROUND_GAP);
    end
  endtask

  task automatic concurrent();
    env.sb.exact = 1'b0;
    foreach (env.master[port]) env.master[port].max_outstanding = FILLS / env.num_sp + 4;
  endtask

  // --------------------------------------------------------------------------
  // Timed write hits of partition 2
  // --------------------------------------------------------------------------
  // A write beside the waiting fills or write-back, with no dispatch held
  task automatic loaded_round(string what);
    gk_axi_txn write = own_write();
    longint    start = gk_tb::cycle;
    env.master[0].send(write);
    while (!write.done && gk_tb::cycle - start < WINDOW) @(posedge env.ctrl.clk);
    check("loaded_write_hit", write.done && write.t_done - write.t_addr <= write_bound(),
          $sformatf("partition 2 write hit %s: %s, bound %0d cycles (solo %0d)", what,
                    write.done ? $sformatf("B %0d cycles after its AW",
                                           write.t_done - write.t_addr) :
                                 $sformatf("no B within %0d cycles", WINDOW),
                    write_bound(), solo_write));
    env.master[0].wait_txn(write);
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, loaded", write.t_done - write.t_addr,
             "cycles");
  endtask

  // The write behind the held dispatch. The hold stays for the whole window,
  // so the log shows whether the B came at all, and is then lifted.
  task automatic held_round(string label, string held_by);
    gk_axi_txn write = own_write();
    longint    start = gk_tb::cycle;
    longint    near_write;
    longint    resumed;
    string     seen;
    env.master[0].send(write);
    while (!write.done && gk_tb::cycle - start < WINDOW) @(posedge env.ctrl.clk);
    near_write = own_near_write(start);
    seen = write.done ? $sformatf("B %0d cycles after its AW", write.t_done - write.t_addr) :
                        $sformatf("no B within %0d cycles", WINDOW);
    gk_tb::info($sformatf("partition 2 write hit behind %s: %s, solo %0d cycles, bound %0d cycles",
                          held_by, seen, solo_write, write_bound()));
    check(label, write.done && write.t_done - write.t_addr <= write_bound(),
          $sformatf("partition 2 write hit behind %s: %s and %s, bound %0d cycles (solo %0d)",
                    held_by, seen,
                    (near_write < 0) ? "no near write" :
                    $sformatf("near write %0d cycles after the AW", near_write - write.t_addr),
                    write_bound(), solo_write));

    env.far.hold_arready = 1'b0;
    env.far.hold_bvalid  = 1'b0;
    resumed = gk_tb::cycle;
    gk_tb::info("far memory answers again");
    env.master[0].wait_txn(write);
    if (write.bresp != 2'b00)
      gk_tb::error($sformatf("partition 2 write answered BRESP %0d", write.bresp));
    gk_tb::info($sformatf("partition 2 write hit latency %0d cycles behind %s, solo %0d cycles",
                          write.t_done - write.t_addr, held_by, solo_write));
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, solo", solo_write, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, held dispatch", write.t_done - write.t_addr,
             "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit bound", write_bound(), "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "B after far memory resumed",
             (write.t_done > resumed) ? write.t_done - resumed : 0, "cycles");
  endtask

  // --------------------------------------------------------------------------
  // Write at the fill limit
  // --------------------------------------------------------------------------
  // A new sector in a random set other than the two of the test
  function bit [47:0] fill_addr(int index);
    int set;
    do set = $urandom_range(env.sets - 1); while (set == dirty_set || set == own_set);
    return env.addr(set, 100 + index, $urandom_range(15), 0);
  endfunction

  task automatic fill_limit();
    int        far_mark;
    longint    start;
    gk_axi_txn evict;

    concurrent();
    env.far.hold_arready = 1'b1;
    far_mark = env.far.rd_log.size();
    start    = gk_tb::cycle;
    for (int index = 0; index < FILLS; index++) begin
      int        port = index % env.num_sp;
      gk_axi_txn read = env.make_read(port, OTHER_PART, fill_addr(index), 7, 5, 1,
                                      OTHER_ID + index / env.num_sp % 8);
      fills.push_back(read);
      env.master[port].send(read);
    end

    env.wait_cycles(CONTROL_AT);
    loaded_round("with partition 1's fills waiting");
    while (gk_tb::cycle - start < SETTLE) @(posedge env.ctrl.clk);

    // Every fill still waits for far memory
    foreach (fills[index])
      if (fills[index].done)
        gk_tb::error($sformatf("set-up: %s done while far ARREADY is held", fills[index].sprint()));
    if (env.far.rd_log.size() != far_mark || env.far.vif.arvalid !== 1'b1)
      gk_tb::error("set-up: no far read waits while far memory holds ARREADY low");

    evict = env.make_write(other_port, OTHER_PART, env.addr(dirty_set, NEW_TAG, 0, 0), 7, 5, 1,
                           OTHER_ID, 1'b1);
    env.master[other_port].send(evict);
    env.wait_cycles(WRITE_GAP);
    held_round("limit_write_hit", "a dirty eviction at the fill limit");
    env.master[other_port].wait_txn(evict);
    foreach (fills[index]) env.master[fills[index].port].wait_txn(fills[index]);
    $display("GK_FIGURE %-28s %8d %-12s", "far latency", far_latency, "cycles");
  endtask

  // --------------------------------------------------------------------------
  // Far read waiting for a write-back's B
  // --------------------------------------------------------------------------
  task automatic write_back_wait();
    gk_axi_txn evict;
    gk_axi_txn read;
    bit [47:0] victim;
    int        mask;
    int        sub;
    int        far_mark;
    longint    start;
    bit        written;
    string     hint;

    // Full write to a new sector, evicting one of partition 1's dirty sectors
    env.far.hold_bvalid = 1'b1;
    evict = env.make_write(other_port, OTHER_PART, env.addr(dirty_set, NEW_TAG, 0, 0), 7, 5, 1,
                           OTHER_ID, 1'b1);
    env.run_txn(evict);
    expect_kind("partition 1 write to a new sector", gk_model_pkg::GK_KIND_SECTOR_MISS);
    victim = 48'(gk_model_pkg::gk_model_lookup_field(0, gk_model_pkg::GK_LF_VICTIM_SECTOR));
    mask   = int'(gk_model_pkg::gk_model_lookup_field(0, gk_model_pkg::GK_LF_VICTIM_WB_MASK));
    if (gk_model_pkg::gk_model_lookup_field(0, gk_model_pkg::GK_LF_VICTIM) == 0 ||
        gk_model_pkg::gk_model_lookup_field(0, gk_model_pkg::GK_LF_VICTIM_PART) != OTHER_PART ||
        mask == 0)
      gk_tb::error("set-up: the write evicts no dirty sector of partition 1");
    sub = 0;
    while (sub < 15 && !mask[sub]) sub++;
    victim = victim | (48'(sub) << 8);
    hint   = (gk_model_pkg::gk_model_hint(longint'(victim), OTHER_PART) != 0) ? "non-temporal" :
                                                                                "temporal";

    // Its write-back is taken by far memory and waits for B
    start   = gk_tb::cycle;
    written = 1'b0;
    while (!written && gk_tb::cycle - start < WINDOW) begin
      foreach (env.far.wr_log[index])
        if ({env.far.wr_log[index].addr[47:8], 8'h0} == victim && env.far.wr_log[index].t_done == 0)
          written = 1'b1;
      if (!written) @(posedge env.ctrl.clk);
    end
    if (!written)
      gk_tb::error($sformatf("set-up: no far write of %012h taken while far memory holds B",
                             victim));
    gk_tb::info($sformatf("write-back of %012h taken by far memory, B held", victim));

    concurrent();
    env.wait_cycles(ROUND_GAP);
    loaded_round("with a write-back waiting for its B");

    // Read of the written-back subsector
    gk_tb::info($sformatf("partition 1 reads %012h, hint %s", victim, hint));
    far_mark = env.far.rd_log.size();
    read     = env.make_read(other_port, OTHER_PART, victim, 0, 5, 1, OTHER_ID + 1);
    env.master[other_port].send(read);
    env.wait_cycles(WRITE_GAP);
    for (int index = far_mark; index < env.far.rd_log.size(); index++)
      check("raw_order", {env.far.rd_log[index].addr[47:8], 8'h0} != victim,
            $sformatf("far read of %012h issued before the B of its write-back", victim));
    if (read.done) gk_tb::error("set-up: the read of the written-back subsector is done");

    held_round("raw_write_hit", "a far read waiting for a write-back's B");
    env.master[other_port].wait_txn(read);
  endtask

  virtual task run();
    bring_up();
    setup();
    case (case_name)
      "limit": fill_limit();
      "raw":   write_back_wait();
      default: begin
        gk_tb::error($sformatf("GK_CASE=%s names no case (limit or raw)", case_name));
        return;
      end
    endcase
    env.wait_idle();

    // Every subsector written is read back. The evicted ones come from far
    // memory, so their data shows that each refill saw its write-back.
    env.read(0, OWN_PART, own_addr(0), 7, 5, 1, OWN_ID);
    env.read(other_port, OTHER_PART, env.addr(dirty_set, NEW_TAG, 0, 0), 7, 5, 1, OTHER_ID);
    for (int tag = 1; tag <= env.ways; tag++)
      env.read(other_port, OTHER_PART, env.addr(dirty_set, tag, tag % 16, 0), 7, 5, 1, OTHER_ID);
  endtask

endclass
