// ============================================================================
// gk_test_held_dispatch_places.sv : write hit beside dispatches held for records
// ============================================================================
class gk_test_held_dispatch_places extends gk_test;

  localparam int OWN_PART    = 2;
  localparam int OTHER_PART  = 1;
  localparam int RESERVE     = 2;
  localparam int OWN_TAG     = 7;
  localparam int NEW_TAG     = 40;
  localparam int RECORDS     = 16;
  localparam int SETTLE      = 1000;
  localparam int WINDOW      = 5000;
  localparam int SOLO_ROUNDS = 4;
  localparam int ROUND_GAP   = 64;
  localparam int OWN_ID      = 8'h81;
  localparam int OTHER_ID    = 8'h20;

  int        writes      = 24;
  int        far_latency = 30;
  int        dirty_set   = 1000;
  int        own_set;
  longint    solo_write;
  gk_axi_txn evicts      [$];

  virtual function void configure();
    void'($value$plusargs("GK_WRITES=%d", writes));
    void'($value$plusargs("GK_FAR_LATENCY=%d", far_latency));
    own_set = dirty_set + 64;
    env.quiet();
    env.near.latency    = 4;
    env.near.wr_latency = 4;
    env.far.latency     = far_latency;
    env.far.wr_latency  = far_latency;
    env.watchdog_limit  = 4 * WINDOW;
  endfunction

  // Partition 1 writes only at the other ports, so partition 2's write is
  // the only piece at port 0 and the reserved-tracker bound applies with
  // G_p = 0. Once allocated, the write hit is held back only while no
  // buffer or fill and eviction entry is free. Neither runs out here,
  // because the write-backs have left their buffers for far memory and at
  // most eight writes wait for a record.
  function longint write_bound();
    return solo_write + 2 * 2 * (3 * env.num_sp + 1) + 2;
  endfunction

  function bit [47:0] own_addr(int offset);
    return env.addr(own_set, OWN_TAG, 0, offset);
  endfunction

  function bit [47:0] new_addr(int index);
    int tag = NEW_TAG + index;
    return env.addr(dirty_set, tag, tag % 16, 0);
  endfunction

  function int other_port(int index);
    return 1 + index % (env.num_sp - 1);
  endfunction

  function gk_axi_txn own_write();
    return env.make_write(0, OWN_PART, own_addr(128), 0, 5, 1, OWN_ID, 1'b1);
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
    env.apb.read(gk_reg_map::REG_RESOURCES, status);
    if (int'(status[23:16]) != RECORDS)
      gk_tb::error($sformatf("RESOURCES.WB_RECORDS reads %0d, the specification gives %0d",
                             status[23:16], RECORDS));

    // Idle block
    for (int round = 0; round < SOLO_ROUNDS; round++) begin
      gk_axi_txn write = own_write();
      env.run_txn(write);
      expect_kind("partition 2 write", gk_model_pkg::GK_KIND_HIT);
      if (write.t_done - write.t_addr > solo_write) solo_write = write.t_done - write.t_addr;
      env.wait_cycles(ROUND_GAP);
    end
    gk_tb::info($sformatf("partition 2 write hit on the idle block: %0d cycles", solo_write));
  endtask

  // --------------------------------------------------------------------------
  // Partition 1's evicting writes with far B held
  // --------------------------------------------------------------------------
  task automatic evict_writes(output int done, output int held_backs);
    int far_mark = env.far.wr_log.size();
    int accepted = 0;

    env.sb.exact = 1'b0;
    foreach (env.master[port]) env.master[port].max_outstanding = writes + 2;
    env.far.hold_bvalid = 1'b1;
    for (int index = 0; index < writes; index++) begin
      int        port  = other_port(index);
      gk_axi_txn write = env.make_write(port, OTHER_PART, new_addr(index), 7, 5, 1,
                                        OTHER_ID + index, 1'b1);
      evicts.push_back(write);
      env.master[port].send(write);
    end
    env.wait_cycles(SETTLE);

    // Every write is accepted, and each one done holds a record
    done = 0;
    foreach (evicts[index]) begin
      if (evicts[index].t_wlast != 0) accepted++;
      if (evicts[index].done) done++;
    end
    held_backs = 0;
    for (int index = far_mark; index < env.far.wr_log.size(); index++)
      if (env.far.wr_log[index].t_done == 0) held_backs++;
    gk_tb::info($sformatf("%0d of partition 1's %0d writes done, %0d write-backs wait for B",
                          done, writes, held_backs));
    if (accepted != writes)
      gk_tb::error($sformatf("set-up: %0d of %0d writes of partition 1 accepted", accepted,
                             writes));
    if (done != ((writes < RECORDS) ? writes : RECORDS) || held_backs != done)
      gk_tb::error($sformatf("set-up: %0d writes done and %0d write-backs waiting for B, expected %0d of each with %0d write-back records",
                             done, held_backs, (writes < RECORDS) ? writes : RECORDS, RECORDS));
  endtask

  // --------------------------------------------------------------------------
  // Timed write hit of partition 2
  // --------------------------------------------------------------------------
  task automatic held_round(int waiting);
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
    seen = {seen, (near_write < 0) ? " and no near write" :
                  $sformatf(" and its near write %0d cycles after the AW",
                            near_write - write.t_addr)};
    check("held_write_hit", write.done && write.t_done - write.t_addr <= write_bound(),
          $sformatf("partition 2 write hit beside %0d writes of partition 1 waiting for a write-back record: expected B within %0d cycles of its AW (solo %0d plus the reserved-tracker bound), seen %s",
                    waiting, write_bound(), solo_write, seen));

    env.far.hold_bvalid = 1'b0;
    resumed = gk_tb::cycle;
    gk_tb::info("far memory returns B again");
    env.master[0].wait_txn(write);
    if (write.bresp != 2'b00)
      gk_tb::error($sformatf("partition 2 write answered BRESP %0d", write.bresp));
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, solo", solo_write, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, held dispatches",
             write.t_done - write.t_addr, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit bound", write_bound(), "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "near write after the AW",
             (near_write < 0) ? -1 : near_write - write.t_addr, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "B after far memory resumed",
             (write.t_done > resumed) ? write.t_done - resumed : 0, "cycles");
  endtask

  virtual task run();
    int done;
    int held_backs;
    bring_up();
    setup();
    evict_writes(done, held_backs);
    held_round(writes - done);
    foreach (evicts[index]) env.master[evicts[index].port].wait_txn(evicts[index]);
    foreach (evicts[index])
      if (evicts[index].bresp != 2'b00)
        gk_tb::error($sformatf("%s answered BRESP %0d", evicts[index].sprint(),
                               evicts[index].bresp));
    $display("GK_FIGURE %-28s %8d %-12s", "partition 1 writes", writes, "");
    $display("GK_FIGURE %-28s %8d %-12s", "done while B held", done, "");
    $display("GK_FIGURE %-28s %8d %-12s", "write-backs waiting for B", held_backs, "");
    env.wait_idle();

    // Every sector written is read back, the evicted ones from far memory
    env.read(0, OWN_PART, own_addr(0), 7, 5, 1, OWN_ID);
    for (int tag = 1; tag <= env.ways; tag++)
      env.read(other_port(tag), OTHER_PART, env.addr(dirty_set, tag, tag % 16, 0), 7, 5, 1,
               OTHER_ID);
    for (int index = 0; index < writes; index++)
      env.read(other_port(index), OTHER_PART, new_addr(index), 7, 5, 1, OTHER_ID);
    env.clean_and_check_image();
  endtask

endclass
