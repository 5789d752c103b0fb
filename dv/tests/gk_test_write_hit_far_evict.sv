// ============================================================================
// gk_test_write_hit_far_evict.sv : write hits beside a stream of dirty evictions
// ============================================================================
class gk_test_write_hit_far_evict extends gk_test;

  localparam int OWN_PART    = 2;
  localparam int OTHER_PART  = 1;
  localparam int RESERVE     = 2;
  localparam int OWN_TAG     = 7;
  localparam int FIRST_SET   = 1000;
  localparam int DIRTY_SETS  = 8;
  localparam int NEW_TAG     = 100;
  localparam int PER_PORT    = 8;
  localparam int GAP_MIN     = 150;
  localparam int GAP_MAX     = 250;
  localparam int NEAR_SHARE  = 32;
  localparam int LIMIT       = 5000;
  localparam int SOLO_ROUNDS = 4;
  localparam int ROUND_GAP   = 64;
  localparam int OWN_ID      = 8'h81;
  localparam int OTHER_ID    = 8'h20;

  int        far_latency = 150;
  int        warm_up     = 3000;
  int        window      = 20000;
  int        own_set;
  longint    solo_write;
  bit        streaming;
  int        in_flight   [4];
  int        sectors;
  longint    latencies   [$];

  virtual function void configure();
    void'($value$plusargs("GK_FAR_LATENCY=%d", far_latency));
    void'($value$plusargs("GK_WARM_UP=%d", warm_up));
    void'($value$plusargs("GK_WINDOW=%d", window));
    own_set = FIRST_SET + 64;
    env.quiet();
    env.near.latency    = 4;
    env.near.wr_latency = 4;
    env.far.latency     = far_latency;
    env.far.wr_latency  = far_latency;
    env.watchdog_limit  = 4 * LIMIT;
  endfunction

  // Partition 2's write is the only piece at port 0, so the reserved-tracker
  // bound applies with G_p = 0. The write hit needs no far transfer, so once
  // allocated it is held back only while no buffer or fill and eviction
  // entry is free, and partition 1's full writes fetch nothing. Its near
  // beat can still queue behind partition 1's transfers. At most four
  // dispatches of its bank are ahead of it, each with one four-beat write
  // and one four-beat read-out, which NEAR_SHARE covers.
  function longint write_bound();
    return solo_write + 2 * 2 * (3 * env.num_sp + 1) + 2 + NEAR_SHARE;
  endfunction

  function bit [47:0] own_addr(int offset);
    return env.addr(own_set, OWN_TAG, 0, offset);
  endfunction

  function gk_axi_txn own_write();
    return env.make_write(0, OWN_PART, own_addr(128), 0, 5, 1, OWN_ID, 1'b1);
  endfunction

  function int dirty_set(int index);
    return FIRST_SET + 4 * index;
  endfunction

  // --------------------------------------------------------------------------
  // Set-up, exact
  // --------------------------------------------------------------------------
  task automatic setup();
    bit [31:0] status;
    env.exact_mode();

    // Dirty sectors of partition 1 in every way of eight sets of bank 0
    for (int index = 0; index < DIRTY_SETS; index++)
      fill_set(0, OTHER_PART, dirty_set(index), 1, env.ways, 1'b1);
    for (int index = 0; index < DIRTY_SETS; index++)
      for (int way = 0; way < env.ways; way++)
        if (!gk_model_pkg::gk_model_way_valid(dirty_set(index), way) ||
            gk_model_pkg::gk_model_way_part(dirty_set(index), way) != OTHER_PART ||
            gk_model_pkg::gk_model_way_dirty_mask(dirty_set(index), way) == 0)
          gk_tb::error($sformatf("set-up: way %0d of set %0d holds no dirty sector of partition %0d",
                                 way, dirty_set(index), OTHER_PART));

    // Partition 2's sector and reserve
    env.write(0, OWN_PART, own_addr(0));
    part_config(OWN_PART, 0, capacity(), all_ways(), RESERVE);
    env.commit();
    env.apb.read(gk_reg_map::REG_COMMIT_STATUS, status);
    if (status[1:0] != 2'd1) gk_tb::error($sformatf("reserve commit rejected: %08h", status));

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
  // Partition 1's full writes to new sectors, eight in flight per port
  // --------------------------------------------------------------------------
  task automatic evict_stream(int port);
    int count = 0;
    while (streaming) begin
      if (in_flight[port] < PER_PORT) begin
        int        tag   = NEW_TAG + sectors;
        int        set   = dirty_set($urandom_range(DIRTY_SETS - 1));
        gk_axi_txn write = env.make_write(port, OTHER_PART, env.addr(set, tag, tag % 16, 0), 7,
                                          5, 1, OTHER_ID + count % PER_PORT, 1'b1);
        sectors++;
        count++;
        in_flight[port]++;
        env.master[port].send(write);
        fork
          begin
            env.master[port].wait_txn(write);
            in_flight[port]--;
          end
        join_none
      end else begin
        @(posedge env.ctrl.clk);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Timed write hits of partition 2
  // --------------------------------------------------------------------------
  task automatic timed_writes();
    longint start = gk_tb::cycle;
    int     late  = 0;
    while (gk_tb::cycle - start < window) begin
      gk_axi_txn write = own_write();
      longint    sent  = gk_tb::cycle;
      longint    next  = sent + $urandom_range(GAP_MAX, GAP_MIN);
      env.master[0].send(write);
      while (!write.done && gk_tb::cycle - sent < LIMIT) @(posedge env.ctrl.clk);
      if (!write.done) begin
        gk_tb::info($sformatf("partition 2 write hit has no B %0d cycles after it was sent",
                              LIMIT));
        env.master[0].wait_txn(write);
      end
      if (write.bresp != 2'b00)
        gk_tb::error($sformatf("partition 2 write answered BRESP %0d", write.bresp));
      latencies.push_back(write.t_done - write.t_addr);
      if (write.t_done - write.t_addr > write_bound()) late++;
      while (gk_tb::cycle < next) @(posedge env.ctrl.clk);
    end
    gk_tb::info($sformatf("%0d of %0d write hits past the bound of %0d cycles", late,
                          latencies.size(), write_bound()));
  endtask

  virtual task run();
    longint sorted [$];
    longint median;
    longint worst;
    bring_up();
    setup();

    env.sb.exact = 1'b0;
    foreach (env.master[port]) env.master[port].max_outstanding = PER_PORT + 2;
    streaming = 1'b1;
    for (int port = 1; port < env.num_sp; port++) begin
      automatic int p = port;
      fork
        evict_stream(p);
      join_none
    end
    env.wait_cycles(warm_up);
    timed_writes();
    streaming = 1'b0;
    env.wait_idle();

    sorted = latencies;
    sorted.sort();
    median = sorted[sorted.size() / 2];
    worst  = sorted[sorted.size() - 1];
    $display("GK_FIGURE %-28s %8d %-12s", "far latency", far_latency, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "evicting writes", sectors, "");
    $display("GK_FIGURE %-28s %8d %-12s", "write hits timed", latencies.size(), "");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, solo", solo_write, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, median", median, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, worst", worst, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit bound", write_bound(), "cycles");
    check("loaded_write_hit", worst <= write_bound(),
          $sformatf("partition 2 write hits beside partition 1's dirty evictions: expected every B within %0d cycles of its AW (solo %0d plus the reserved-tracker bound and %0d for near memory), seen a worst of %0d and a median of %0d cycles over %0d hits",
                    write_bound(), solo_write, NEAR_SHARE, worst, median, latencies.size()));

    // Partition 2's sector and a few of partition 1's are read back
    env.read(0, OWN_PART, own_addr(0), 7, 5, 1, OWN_ID);
    for (int index = 0; index < DIRTY_SETS; index++)
      env.read(1, OTHER_PART, env.addr(dirty_set(index), index + 1, (index + 1) % 16, 0), 7, 5,
               1, OTHER_ID);
    env.clean_and_check_image();
  endtask

endclass
