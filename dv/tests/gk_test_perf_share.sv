// ============================================================================
// gk_test_perf_share.sv : far-bandwidth shares and far-port utilization
// ============================================================================
// Partitions stream read misses, so the far port is oversubscribed. Every
// partition keeps a bounded number of reads in flight, above what its share
// needs, and the reads of one port stay within the specification's upstream
// limit of read bursts, so no partition waits behind another on a port's
// in-order AR channel. Far bytes are attributed by address region, and the
// far byte counters of every partition are checked against the same
// attribution.
class gk_test_perf_share extends gk_test;

  localparam int MAX_PARTS   = 8;
  localparam int READ_BURSTS = 48;
  localparam int ANY_PORT    = -1;

  int    window      = 200000;
  int    warmup      = 5000;
  int    phase       = -1;
  int    full_limit  = 1000000;
  int    used_sets;
  string arrangement = "six";
  bit    fresh;
  bit    until_full;
  bit    running;

  int    parts;
  int    shares      [MAX_PARTS];
  int    reserve     [MAX_PARTS];
  int    cap_of      [MAX_PARTS];
  int    port_of     [MAX_PARTS];
  int    next_index  [MAX_PARTS];
  int    set_deck    [$];

  virtual function void configure();
    string reserve_list;
    void'($value$plusargs("GK_WINDOW=%d", window));
    void'($value$plusargs("GK_WARMUP=%d", warmup));
    void'($value$plusargs("GK_PHASE=%d", phase));
    void'($value$plusargs("GK_ARRANGEMENT=%s", arrangement));
    void'($value$plusargs("GK_FILL_LIMIT=%d", full_limit));
    fresh      = $test$plusargs("GK_FRESH");
    until_full = $test$plusargs("GK_FULL");
    used_sets  = env.sets;
    void'($value$plusargs("GK_SETS=%d", used_sets));
    env.quiet();
    env.far.latency    = 150;
    env.far.wr_latency = 150;
    env.watchdog_limit = 20000;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 128;

    // The six partitions are the specification's arrangement, each read
    // needing two fills. The eight give every partition the same reserve and
    // read one piece at a time on any port below the upstream limit.
    case (arrangement)
      "six": begin
        parts            = 6;
        shares           = '{12, 8, 6, 4, 2, 0, 0, 0};
        cap_of           = '{16, 10, 10, 6, 4, 4, 0, 0};
        reserve          = '{28, 22, 18, 14, 10, 0, 0, 0};
        port_of          = '{0, 1, 2, 2, 1, 3, 0, 0};
        if (env.small_build) begin
          reserve = '{8, 6, 5, 4, 3, 0, 0, 0};
          port_of = '{0, 1, 1, 0, 0, 1, 0, 0};
        end
        env.near.latency = 60;
      end
      "eight": begin
        parts            = 8;
        shares           = '{1, 4, 5, 5, 10, 3, 5, 5};
        cap_of           = '{3, 9, 11, 11, 20, 7, 11, 11};
        reserve          = '{3, 3, 3, 3, 3, 3, 3, 3};
        port_of          = '{default: ANY_PORT};
        env.near.latency = 10;
        fresh            = 1'b1;
      end
      default: gk_tb::error($sformatf("GK_ARRANGEMENT=%s: the arrangements are six and eight",
                                      arrangement));
    endcase
    if ($value$plusargs("GK_RESERVES=%s", reserve_list)) parse_reserves(reserve_list);

    if (used_sets < 1 || used_sets > env.sets)
      gk_tb::error($sformatf("GK_SETS=%0d: the build has %0d sets", used_sets, env.sets));
    if (until_full && !fresh) gk_tb::error("GK_FULL needs GK_FRESH");
  endfunction

  function void parse_reserves(string text);
    int value = -1;
    int count = 0;
    for (int index = 0; index <= text.len(); index++) begin
      byte code = (index < text.len()) ? text[index] : 8'h2C;
      if (code >= 8'h30 && code <= 8'h39) value = (value < 0 ? 0 : 10 * value) + (code - 8'h30);
      else begin
        if (value >= 0 && count < parts) reserve[count] = value;
        if (value >= 0) count++;
        value = -1;
      end
    end
    if (count != parts)
      gk_tb::error($sformatf("GK_RESERVES=%s: %0d values for %0d partitions", text, count, parts));
  endfunction

  // --------------------------------------------------------------------------
  // Addresses
  // --------------------------------------------------------------------------
  // Region of partition p: its own tags, sectors spread over every set.
  // A read starts 32 bytes before the end of an even subsector.
  function bit [47:0] region_addr(int part, int index);
    int sector = index % 4096;
    return env.addr(sector % env.sets, 64 + part * 8 + sector / env.sets, 2 * ((index / 4096) % 8),
                    224);
  endfunction

  // With GK_FRESH every read takes a new sector in a random set of the first
  // GK_SETS sets. The sets are dealt from a shuffled deck, every set once a
  // round, so that the sets fill together and the warm-up to a full cache
  // takes one pass over the capacity. Tag 64 + 16 * index + part is never
  // reused and names the partition.
  function int next_set();
    if (set_deck.size() == 0) begin
      for (int set = 0; set < used_sets; set++) set_deck.push_back(set);
      set_deck.shuffle();
    end
    return set_deck.pop_front();
  endfunction

  function bit [47:0] fresh_addr(int part, int index);
    int set = next_set();
    int tag = 64 + 16 * index + part;
    if (arrangement == "eight") return env.addr(set, tag, $urandom_range(15), 0);
    return env.addr(set, tag, 2 * $urandom_range(7), 224);
  endfunction

  function int region_part(bit [47:0] addr);
    int tag = int'(addr >> (12 + env.set_bits));
    if (tag < 64) return -1;
    return fresh ? (tag - 64) % 16 : (tag - 64) / 8;
  endfunction

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  // A random port below the upstream limit of read bursts
  task automatic free_port(output int port);
    int candidates [$];
    forever begin
      candidates.delete();
      for (int index = 0; index < env.num_sp; index++)
        if (env.master[index].outstanding < READ_BURSTS) candidates.push_back(index);
      if (candidates.size() > 0) begin
        port = candidates[$urandom_range(candidates.size() - 1)];
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // A partition keeps at most its cap of reads in flight, and carries on
  // with new addresses in the next phase
  task automatic stream(int part);
    gk_axi_txn sent [$];
    while (running) begin
      gk_axi_txn txn;
      int        port = port_of[part];
      bit [47:0] addr;
      sent = sent.find(item) with (!item.done);
      if (sent.size() >= cap_of[part]) begin
        env.wait_cycles(1);
        continue;
      end
      if (port == ANY_PORT) free_port(port);
      addr = fresh ? fresh_addr(part, next_index[part]) : region_addr(part, next_index[part]);
      txn  = env.make_read(port, part, addr, 1, 5, 1, 16 * part + next_index[part] % 16);
      next_index[part]++;
      env.master[port].send(txn);
      sent.push_back(txn);
    end
  endtask

  // --------------------------------------------------------------------------
  // Warm-up
  // --------------------------------------------------------------------------
  task automatic occupancy(output longint total);
    bit [31:0] word;
    total = 0;
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    for (int part = 0; part < env.num_parts; part++) begin
      env.apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_OCCUPANCY), word);
      total += longint'(word);
    end
  endtask

  // With GK_FULL the window waits until every way of the sets in use is
  // valid, so that every main-array fill evicts. Only those sets are used,
  // so the occupancy of all partitions then equals their count of ways.
  task automatic warm_up(string label);
    longint first = gk_tb::cycle;
    longint total;
    env.wait_cycles(warmup);
    if (!until_full) return;
    occupancy(total);
    while (total < longint'(used_sets) * env.ways) begin
      if (gk_tb::cycle - first >= full_limit) begin
        check("full", 1'b0, $sformatf("%s: %0d of %0d ways valid after %0d cycles of warm-up",
                                      label, total, used_sets * env.ways, gk_tb::cycle - first));
        return;
      end
      env.wait_cycles(1000);
      occupancy(total);
    end
    gk_tb::info($sformatf("%s: every way of %0d sets valid after %0d cycles of warm-up", label,
                          used_sets, gk_tb::cycle - first));
  endtask

  // --------------------------------------------------------------------------
  // Measurement
  // --------------------------------------------------------------------------
  // Far bytes of one partition in the log entries from mark on
  function void region_bytes(gk_mem_burst log[$], int mark, longint start, longint stop,
                             ref longint bytes[MAX_PARTS]);
    for (int index = mark; index < log.size(); index++)
      if (log[index].t_accept >= start && log[index].t_accept < stop) begin
        int part = region_part(log[index].addr);
        if (part >= 0 && part < parts) bytes[part] += 64 * log[index].beats();
      end
  endfunction

  task automatic measure(string label, bit active [MAX_PARTS]);
    longint window_bytes [MAX_PARTS];
    longint phase_rd     [MAX_PARTS];
    longint phase_wr     [MAX_PARTS];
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
    for (int part = 0; part < parts; part++) begin
      automatic int p = part;
      if (active[p])
        fork
          stream(p);
        join_none
    end
    warm_up(label);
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
    for (int part = 0; part < parts; part++) begin
      total += window_bytes[part];
      if (active[part]) share_sum += shares[part];
    end

    // Error relative to the share: |measured - expected| / expected, each
    // a fraction of all far bytes in the window. A share of 0 must get none.
    gk_tb::info($sformatf("%s: window of %0d cycles from cycle %0d, %0d far bytes", label, window,
                          start, total));
    report({label, " far utilization"}, 100.0 * real'(total) / (64.0 * window), "%", ">=", 90.0,
           "far_utilization");
    for (int part = 0; part < parts; part++) begin
      real expected;
      real measured;
      if (!active[part]) continue;
      expected = real'(shares[part]) / real'(share_sum);
      measured = (total > 0) ? real'(window_bytes[part]) / real'(total) : 0.0;
      gk_tb::info($sformatf("%s p%0d share %0d reserve %0d: %0d bytes, %0.2f%% of the far bytes, share %0.2f%%",
                            label, part, shares[part], reserve[part], window_bytes[part],
                            100.0 * measured, 100.0 * expected));
      if (shares[part] == 0)
        report($sformatf("%s p%0d (share 0) bytes %%", label, part), 100.0 * measured, "% of all",
               "<=", 0.0, "share_zero");
      else
        report($sformatf("%s p%0d share %0d error", label, part, shares[part]),
               100.0 * (measured > expected ? measured - expected : expected - measured) / expected,
               "% of share", "<=", 3.0, "share");
    end

    // Far byte counters against the region totals of the whole phase
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    for (int part = 0; part < env.num_parts; part++) begin
      longint unsigned value;
      longint          want_rd = (part < parts) ? phase_rd[part] : 0;
      longint          want_wr = (part < parts) ? phase_wr[part] : 0;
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
    bit all_active [MAX_PARTS] = '{default: 1'b1};
    bit some_idle  [MAX_PARTS] = '{1, 0, 1, 0, 1, 1, 0, 0};
    bring_up();
    for (int part = 0; part < env.num_parts; part++)
      part_config(part, 0, capacity(), all_ways(), (part < parts) ? reserve[part] : 0, 1,
                  (part < parts) ? shares[part] : 0);
    env.commit();

    // GK_PHASE=0 or 1 runs one phase alone, so that CI can run them side by side
    if (phase > 1 || (phase == 1 && arrangement != "six")) begin
      gk_tb::error($sformatf("GK_PHASE=%0d: the phases are 0 and 1, and 0 alone for eight partitions",
                             phase));
      return;
    end
    if (phase <= 0) measure("shares", all_active);
    if (phase != 0 && arrangement == "six") measure("two idle", some_idle);
  endtask

endclass
