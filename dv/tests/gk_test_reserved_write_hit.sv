// ============================================================================
// gk_test_reserved_write_hit.sv : reserved write hit beside waiting fills
// ============================================================================
// Partition 2 holds a reserve of two tracker entries and one sector, written
// in full at port 0. A 64-byte read hit and a 32-byte write hit of that
// sector are timed on the idle block, and then while partition 1 keeps 40
// single-piece read misses outstanding at every slave port, within the
// specification's upstream limit of 48 read bursts and 64 read pieces. Far
// memory answers in GK_FAR_LATENCY cycles (30 by default) and holds ARREADY
// low for GK_AR_HOLD cycles from the first miss (5,000 by default, 0 for no
// hold).
class gk_test_reserved_write_hit extends gk_test;

  localparam int OWN_PART     = 2;
  localparam int MISS_PART    = 1;
  localparam int RESERVE      = 2;
  localparam int PER_PORT     = 40;
  localparam int SETTLE       = 1500;
  localparam int WINDOW       = 5000;
  localparam int SOLO_ROUNDS  = 4;
  localparam int ROUND_GAP    = 64;
  localparam int READ_ID      = 8'h80;
  localparam int WRITE_ID     = 8'h81;
  localparam int NEAR_BURST   = 8;

  int        far_latency = 30;
  int        hold_cycles = 5000;
  int        own_set     = 1000;
  int        own_tag     = 7;
  bit        streaming;
  int        in_flight   [4];
  int        miss_count;
  longint    solo_read;
  longint    solo_write;
  longint    busy_read;
  longint    busy_write;
  int        busy_rounds;
  int        late_rounds;
  bit        held;

  virtual function void configure();
    void'($value$plusargs("GK_FAR_LATENCY=%d", far_latency));
    void'($value$plusargs("GK_AR_HOLD=%d", hold_cycles));
    env.quiet();
    env.near.latency    = 4;
    env.near.wr_latency = 4;
    env.far.latency     = far_latency;
    env.far.wr_latency  = far_latency;
    env.watchdog_limit  = 4 * WINDOW;
    foreach (env.master[port]) env.master[port].max_outstanding = PER_PORT + 2;
  endfunction

  // Partition 2's write is the only write at port 0, so the port's weighted
  // round robin loads no write of another partition ahead of it. The
  // alternation of read and write choices lets at most one read piece of
  // partition 1 go first, besides the two pieces already in the port's
  // request queue. That is the reserved-tracker bound with G_p = 0. Once
  // allocated, the write hit needs one entry and one data slot of the fill
  // and eviction engine, which holds a dispatch back only while it has no
  // free entry or data slot. Fills hold at most 40 of the 48 buffers, so a
  // slot is left. Eight cycles more cover one four-beat fill write ahead of
  // it at the near port, because the far port delivers at most one beat per
  // cycle.
  function longint write_bound();
    return solo_write + 2 * 2 * (3 * env.num_sp + 1) + 2 + NEAR_BURST;
  endfunction

  function bit [47:0] own_addr(int offset);
    return env.addr(own_set, own_tag, 0, offset);
  endfunction

  // First near write to partition 2's set since a cycle. No miss uses that
  // set, so it is the write hit's.
  function longint own_near_write(longint after);
    foreach (env.near.wr_log[index])
      if (env.near.wr_log[index].t_accept >= after &&
          int'(env.near.wr_log[index].addr >> (12 + env.way_bits)) == own_set)
        return env.near.wr_log[index].t_accept;
    return -1;
  endfunction

  // A new sector in a random set other than partition 2's
  function bit [47:0] miss_addr();
    int set;
    do set = $urandom_range(env.sets - 1); while (set == own_set);
    miss_count++;
    return env.addr(set, 100 + miss_count, $urandom_range(15), 0);
  endfunction

  // --------------------------------------------------------------------------
  // Partition 1's misses, 40 in flight per port
  // --------------------------------------------------------------------------
  task automatic miss_stream(int port);
    int count = 0;
    while (streaming) begin
      if (in_flight[port] < PER_PORT) begin
        gk_axi_txn txn = env.make_read(port, MISS_PART, miss_addr(), 7, 5, 1, 16 + count % 16);
        in_flight[port]++;
        count++;
        env.master[port].send(txn);
        fork
          begin
            env.master[port].wait_txn(txn);
            in_flight[port]--;
          end
        join_none
      end else begin
        @(posedge env.ctrl.clk);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // One read hit and one write hit of partition 2, presented together
  // --------------------------------------------------------------------------
  task automatic timed_round(bit loaded, output longint read_cycles, output longint write_cycles);
    gk_axi_txn read  = env.make_read(0, OWN_PART, own_addr(0), 1, 5, 1, READ_ID);
    gk_axi_txn write = env.make_write(0, OWN_PART, own_addr(128), 0, 5, 1, WRITE_ID, 1'b1);
    env.master[0].send(read);
    env.master[0].send(write);

    if (loaded) begin
      while (!write.done && (write.t_addr == 0 || gk_tb::cycle - write.t_addr <= write_bound()))
        @(posedge env.ctrl.clk);
      if (!write.done) late_rounds++;
      if (!write.done && late_rounds == 1) begin
        longint near_write = own_near_write(write.t_addr);
        gk_tb::error($sformatf("partition 2 write hit has no B %0d cycles after its AW handshake (solo %0d cycles) and %s, far ARREADY %s, %0d misses of partition 1 in flight",
                               write_bound(), solo_write,
                               (near_write < 0) ? "no near write" :
                               $sformatf("its near write came %0d cycles after the AW",
                                         near_write - write.t_addr),
                               held ? "held low" : "not held",
                               in_flight[0] + in_flight[1] + in_flight[2] + in_flight[3]));
      end
    end

    env.master[0].wait_txn(write);
    env.master[0].wait_txn(read);
    read_cycles  = read.t_done - read.t_addr;
    write_cycles = write.t_done - write.t_addr;
    if (write.bresp != 2'b00 || read.rresp[0] != 2'b00 || read.rresp[1] != 2'b00)
      gk_tb::error($sformatf("partition 2 hits answered with BRESP %0d, RRESP %0d %0d",
                             write.bresp, read.rresp[0], read.rresp[1]));
  endtask

  task automatic release_hold();
    env.wait_cycles(hold_cycles);
    env.far.hold_arready = 1'b0;
    held = 1'b0;
    gk_tb::info("far memory takes ARs again");
  endtask

  virtual task run();
    bit [31:0] status;
    longint    start;
    longint    read_cycles;
    longint    write_cycles;
    int        far_mark;
    int        fills;
    bring_up();

    // Partition 2's sector and reserve
    env.write(0, OWN_PART, own_addr(0), 7, 5, 1, WRITE_ID, 1'b1);
    part_config(OWN_PART, 0, capacity(), all_ways(), RESERVE);
    env.commit();
    env.apb.read(gk_reg_map::REG_COMMIT_STATUS, status);
    if (status[1:0] != 2'd1) gk_tb::error($sformatf("reserve commit rejected: %08h", status));

    // Idle block
    for (int round = 0; round < SOLO_ROUNDS; round++) begin
      timed_round(1'b0, read_cycles, write_cycles);
      if (read_cycles > solo_read) solo_read = read_cycles;
      if (write_cycles > solo_write) solo_write = write_cycles;
      env.wait_cycles(ROUND_GAP);
    end

    // Partition 1's misses
    far_mark = env.far.rd_log.size();
    if (hold_cycles > 0) begin
      env.far.hold_arready = 1'b1;
      held = 1'b1;
      fork
        release_hold();
      join_none
    end
    start     = gk_tb::cycle;
    streaming = 1'b1;
    for (int port = 0; port < env.num_sp; port++) begin
      automatic int p = port;
      fork
        miss_stream(p);
      join_none
    end
    env.wait_cycles(SETTLE);

    // Set-up of the held case. Unheld, the streams refill every port within
    // a cycle of each completion, so the count is not checked.
    if (held) begin
      for (int port = 0; port < env.num_sp; port++)
        if (in_flight[port] != PER_PORT)
          gk_tb::error($sformatf("set-up: port %0d has %0d misses in flight, not %0d", port,
                                 in_flight[port], PER_PORT));
      if (env.far.rd_log.size() != far_mark || env.far.vif.arvalid !== 1'b1)
        gk_tb::error("set-up: no far read waits while far memory holds ARREADY low");
    end

    // Loaded block
    while (gk_tb::cycle - start < WINDOW) begin
      timed_round(1'b1, read_cycles, write_cycles);
      busy_rounds++;
      if (read_cycles > busy_read) busy_read = read_cycles;
      if (write_cycles > busy_write) busy_write = write_cycles;
      env.wait_cycles(ROUND_GAP);
    end
    streaming = 1'b0;
    fills = env.far.rd_log.size() - far_mark;
    env.wait_idle();

    // The last write is read back in full
    env.read(0, OWN_PART, own_addr(0), 7, 5, 1, READ_ID);

    $display("GK_FIGURE %-28s %8d %-12s", "far latency", far_latency, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "far ARREADY held", hold_cycles, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "read hit, solo", solo_read, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "read hit, loaded", busy_read, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, solo", solo_write, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit, loaded", busy_write, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "write hit bound", write_bound(), "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "loaded rounds", busy_rounds, "");
    $display("GK_FIGURE %-28s %8d %-12s", "rounds past the bound", late_rounds, "");
    $display("GK_FIGURE %-28s %8d %-12s", "far reads while loaded", fills, "");
  endtask

endclass
