// ============================================================================
// gk_test_perf_share.sv : far-bandwidth shares and far-port utilization
// ============================================================================
// Six partitions stream read misses, so the far port is oversubscribed.
// Each read covers the end of one subsector and the start of the next, so
// it needs two fills. Every partition keeps a bounded number of reads in
// flight, above what its share needs, and the bounds of the partitions of
// one port stay within the specification's upstream limit of read bursts,
// so no partition waits behind another on a port's in-order AR channel. Far bytes are attributed by
// address region, and the far byte counters of every partition are
// checked against the same attribution.
class gk_test_perf_share extends gk_test;

  localparam int PARTS = 6;

  int window = 200000;
  int warmup = 5000;
  int phase  = -1;
  int shares  [PARTS] = '{12, 8, 6, 4, 2, 0};
  int reserve [PARTS] = '{28, 22, 18, 14, 10, 0};
  int port_of [PARTS];
  int cap_of  [PARTS] = '{16, 10, 10, 6, 4, 4};
  bit running;

  virtual function void configure();
    void'($value$plusargs("GK_WINDOW=%d", window));
    void'($value$plusargs("GK_WARMUP=%d", warmup));
    void'($value$plusargs("GK_PHASE=%d", phase));
    env.quiet();
    env.far.latency    = 150;
    env.far.wr_latency = 150;
    env.near.latency   = 60;
    env.watchdog_limit = 20000;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 128;
    if (env.num_sp == 4) port_of = '{0, 1, 2, 2, 1, 3};
    else port_of = '{0, 1, 1, 0, 0, 1};
    if (env.small_build) reserve = '{8, 6, 5, 4, 3, 0};
  endfunction

  // Region of partition p: its own tags, sectors spread over every set.
  // A read starts 32 bytes before the end of an even subsector.
  function bit [47:0] miss_addr(int part, int index);
    int sector = index % 4096;
    return env.addr(sector % env.sets, 64 + part * 8 + sector / env.sets, 2 * ((index / 4096) % 8),
                    224);
  endfunction

  function int region_part(bit [47:0] addr);
    int tag = int'(addr >> (12 + env.set_bits));
    return (tag - 64) / 8;
  endfunction

  // A partition keeps at most its cap of reads in flight, and carries on
  // with new addresses in the next phase
  int next_index [PARTS];

  task automatic stream(int part);
    gk_axi_txn sent [$];
    while (running) begin
      gk_axi_txn txn;
      while (sent.size() > 0 && sent[0].done) void'(sent.pop_front());
      if (sent.size() >= cap_of[part]) begin
        env.wait_cycles(1);
        continue;
      end
      txn = env.make_read(port_of[part], part, miss_addr(part, next_index[part]), 1, 5, 1,
                          16 * part + next_index[part] % 16);
      next_index[part]++;
      env.master[port_of[part]].send(txn);
      sent.push_back(txn);
    end
  endtask

  // Far bytes of one partition in the log entries from mark on
  function void region_bytes(gk_mem_burst log[$], int mark, longint start, longint stop,
                             ref longint bytes[PARTS]);
    for (int index = mark; index < log.size(); index++)
      if (log[index].t_accept >= start && log[index].t_accept < stop) begin
        int part = region_part(log[index].addr);
        if (part >= 0 && part < PARTS) bytes[part] += 64 * log[index].beats();
      end
  endfunction

  task automatic measure(string label, bit active [PARTS]);
    longint window_bytes [PARTS];
    longint phase_rd     [PARTS];
    longint phase_wr     [PARTS];
    longint total = 0;
    longint start;
    int     rd_mark;
    int     wr_mark;
    int     share_sum = 0;

    // Counters from zero for the phase, in the design and the model alike,
    // so the end-of-test check counts the last phase only
    env.clear_counters();
    rd_mark = env.far.rd_log.size();
    wr_mark = env.far.wr_log.size();

    running = 1'b1;
    for (int part = 0; part < PARTS; part++) begin
      automatic int p = part;
      if (active[p])
        fork
          stream(p);
        join_none
    end
    env.wait_cycles(warmup);
    start = gk_tb::cycle;
    env.wait_cycles(window);
    running = 1'b0;
    env.wait_idle();
    env.wait_far_quiet();

    foreach (window_bytes[part]) begin
      window_bytes[part] = 0;
      phase_rd[part]     = 0;
      phase_wr[part]     = 0;
    end
    region_bytes(env.far.rd_log, rd_mark, start, start + window, window_bytes);
    region_bytes(env.far.wr_log, wr_mark, start, start + window, window_bytes);
    region_bytes(env.far.rd_log, rd_mark, 0, gk_tb::cycle + 1, phase_rd);
    region_bytes(env.far.wr_log, wr_mark, 0, gk_tb::cycle + 1, phase_wr);
    foreach (window_bytes[part]) begin
      total += window_bytes[part];
      if (active[part]) share_sum += shares[part];
    end

    report({label, " far utilization"}, 100.0 * real'(total) / (64.0 * window), "%", ">=", 90.0);
    foreach (window_bytes[part]) begin
      real expected;
      real measured;
      if (!active[part]) continue;
      expected = real'(shares[part]) / real'(share_sum);
      measured = (total > 0) ? real'(window_bytes[part]) / real'(total) : 0.0;
      if (shares[part] == 0)
        report($sformatf("%s p%0d (share 0) bytes %%", label, part), 100.0 * measured, "% of all",
               "<=", 0.0);
      else
        report($sformatf("%s p%0d share %0d error", label, part, shares[part]),
               100.0 * (measured > expected ? measured - expected : expected - measured) / expected,
               "% of share", "<=", 3.0);
    end

    // Far byte counters against the region totals of the whole phase
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    for (int part = 0; part < env.num_parts; part++) begin
      longint unsigned value;
      longint          want_rd = (part < PARTS) ? phase_rd[part] : 0;
      longint          want_wr = (part < PARTS) ? phase_wr[part] : 0;
      env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_RD), value);
      if (value != want_rd)
        gk_tb::error($sformatf("%s: partition %0d CNT_FAR_RD %0d, far memory saw %0d", label,
                               part, value, want_rd));
      env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_WR), value);
      if (value != want_wr)
        gk_tb::error($sformatf("%s: partition %0d CNT_FAR_WR %0d, far memory saw %0d", label,
                               part, value, want_wr));
    end
    gk_tb::info($sformatf("%s: far byte counters of %0d partitions checked", label,
                          env.num_parts));
  endtask

  virtual task run();
    bit all_active [PARTS] = '{1, 1, 1, 1, 1, 1};
    bit some_idle  [PARTS] = '{1, 0, 1, 0, 1, 1};
    bring_up();
    for (int part = 0; part < env.num_parts; part++)
      part_config(part, 0, capacity(), all_ways(), (part < PARTS) ? reserve[part] : 0, 1,
                  (part < PARTS) ? shares[part] : 0);
    env.commit();

    // GK_PHASE=0 or 1 runs one phase alone, so that CI can run them side by side
    if (phase < 0 || phase == 0) measure("shares", all_active);
    if (phase < 0 || phase == 1) measure("two idle", some_idle);
    if (phase > 1) gk_tb::error($sformatf("GK_PHASE=%0d: the phases are 0 and 1", phase));
  endtask

endclass
