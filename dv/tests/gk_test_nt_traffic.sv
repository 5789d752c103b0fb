// ============================================================================
// gk_test_nt_traffic.sv : NT buffer displacement under full concurrency
// ============================================================================
// Bypass partitions have a maximum of zero, so every miss of theirs fills
// the NT buffer, and they read and write private sectors that nothing else
// touches. Stream partitions have one-way masks and walk many sectors
// without reuse, so their evictions write NT hints. The other partitions
// run the usual random traffic with narrow masks. Clean and clean-invalidate
// operations of the other partitions and sectors run beside the traffic, and
// every round but the last ends in a reset under traffic.
//
// The NT events of the bypass sectors are counted from the ports. Such a
// subsector can enter only the NT buffer, and no operation here cleans or
// removes an entry of a bypass partition, so in each round:
//   - every far read of it is an NT fill, with its entry given first;
//   - a read or partial write with no far read of its subsector between
//     its address handshake and its response was an NT hit, which pins;
//   - fills beyond the 64 entries were displacements;
//   - a far write of it is the write-back of a dirty displaced entry;
//   - a displaced entry was dirty only through one of the round's writes,
//     so displacements beyond the writes were clean.
// Bypass reads of sweep sectors, which no other request touches and each
// round reads once, are mixed into the traffic until they alone give more
// fills than the 64 entries and the round's bypass writes together. Every
// round must therefore show clean displacements.
class gk_test_nt_traffic extends gk_test;

  localparam int REGION_SET = 600;
  localparam int REGION_TAGS = 12;
  localparam int STREAM_SET = 800;
  localparam int NT_ENTRIES = 64;
  localparam int SWEEP_TAG = REGION_TAGS + 1;
  localparam int SWEEP_MARGIN = 16;

  int              rounds          = 3;
  int              count           = 300;
  int              bypass_pct      = 40;
  int              stream_pct      = 25;
  int              maint_gap       = 1000;
  int              maint_per_round = 2;
  int              bypass_parts;
  bit              stop_traffic;
  bit              stop_maint;
  int              traffic_threads;
  int              sent;
  bit              maint_running;
  int              stream_next     [16];
  bit [47:0]       recent          [4][$];
  gk_axi_txn       region_txns     [$];
  int              maint_ops;
  int              round_resets;
  int              rd_mark;
  int              wr_mark;
  longint          round_start;
  int              round_writes;
  int              sweep_sent;

  // Counts over all rounds
  int              nt_fills;
  int              nt_hits;
  int              displaced;
  int              displaced_dirty;
  int              displaced_clean;

  virtual function void configure();
    void'($value$plusargs("GK_ROUNDS=%d", rounds));
    void'($value$plusargs("GK_COUNT=%d", count));
    void'($value$plusargs("GK_MAINT_OPS=%d", maint_per_round));
    bypass_parts               = env.num_parts / 4;
    env.near.latency           = 20 + $urandom_range(60);
    env.near.wr_latency        = 20 + $urandom_range(60);
    env.near.ready_pct         = 50 + $urandom_range(40);
    env.near.reorder_pct       = 30;
    env.far.latency            = 60 + $urandom_range(140);
    env.far.wr_latency         = 60 + $urandom_range(140);
    env.far.ready_pct          = 40 + $urandom_range(50);
    env.far.turnaround         = $urandom_range(12);
    env.far.reorder_pct        = 30;
    env.near.ready_after_valid = gk_tb::chance(50);
    env.far.ready_after_valid  = gk_tb::chance(50);
    env.maint_limit            = 400000;
    for (int port = 0; port < env.num_sp; port++) begin
      env.master[port].rready_pct        = 40 + $urandom_range(60);
      env.master[port].bready_pct        = 40 + $urandom_range(60);
      env.master[port].addr_gap_max      = $urandom_range(4);
      env.master[port].ready_after_valid = gk_tb::chance(50);
      env.gen[port].id_count             = 1 + $urandom_range(7);
      env.gen[port].write_pct            = 30 + $urandom_range(30);
      env.gen[port].add_pool(-1, 100, 3, 37, 1, env.ways + 4);
      for (int part = 2 * bypass_parts + 1; part < env.num_parts; part++)
        env.gen[port].add_pool(part, 400 + part * 8, 2, 4, 64 + part * 16, env.ways / 2);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Partitions and addresses
  // --------------------------------------------------------------------------
  // Bypass partitions 1 to B, stream partitions B+1 to 2B, the rest random
  function bit is_bypass(int part);
    return part >= 1 && part <= bypass_parts;
  endfunction

  function bit in_region(bit [47:0] addr);
    int set = int'(addr >> 12) % env.sets;
    return set >= REGION_SET && set < REGION_SET + 4 * bypass_parts;
  endfunction

  task automatic program_partitions();
    for (int part = 0; part < env.num_parts; part++) begin
      int mask = all_ways();
      int max  = capacity();
      if (is_bypass(part)) max = 0;
      else if (part > bypass_parts && part <= 2 * bypass_parts)
        mask = (1 << ((3 * part) % env.ways)) | (gk_tb::chance(30) ? 1 << ((5 * part + 1) % env.ways) : 0);
      else if (part != 0 && gk_tb::chance(60))
        mask = ($urandom() & all_ways()) | (1 << $urandom_range(env.ways - 1));
      part_config(part, 0, max, mask);
    end
    env.commit();
  endtask

  function gk_axi_txn region_txn(int port);
    bit [47:0] sub_addr;
    int        part;
    int        beat;
    int        len;
    gk_axi_txn txn;
    if (recent[port].size() > 0 && gk_tb::chance(40))
      sub_addr = recent[port][$urandom_range(recent[port].size() - 1)];
    else begin
      part     = 1 + $urandom_range(bypass_parts - 1);
      sub_addr = env.addr(REGION_SET + 4 * (part - 1) + $urandom_range(3),
                          1 + $urandom_range(REGION_TAGS - 1), $urandom_range(15), 0);
      recent[port].push_back(sub_addr);
      if (recent[port].size() > 8) void'(recent[port].pop_front());
    end
    part = 1 + (int'(sub_addr >> 12) % env.sets - REGION_SET) / 4;
    beat = $urandom_range(7);
    len  = $urandom_range(7 - beat);
    if (gk_tb::chance(30)) begin
      // Region writes are kept partial, so each miss of one is a far read
      txn = env.make_write(port, part, sub_addr | 48'(32 * beat), len, 5, 1,
                           $urandom_range(env.gen[port].id_count - 1), gk_tb::chance(50));
      if (beat == 0 && len == 7) txn.wstrb[0][0] = 1'b0;
      round_writes++;
    end else
      txn = env.make_read(port, part, sub_addr | 48'(32 * beat), len, 5, 1,
                          $urandom_range(env.gen[port].id_count - 1));
    region_txns.push_back(txn);
    return txn;
  endfunction

  // Read of a sweep subsector not yet read in this round
  function gk_axi_txn sweep_txn(int port);
    int        index = sweep_sent++;
    int        part  = 1 + index % bypass_parts;
    int        slot  = index / bypass_parts;
    int        set   = REGION_SET + 4 * (part - 1) + slot % 4;
    int        sub   = (slot / 4) % 16;
    int        tag   = SWEEP_TAG + slot / 64;
    gk_axi_txn txn;
    txn = env.make_read(port, part, env.addr(set, tag, sub, 32 * $urandom_range(7)), 0, 5, 1,
                        $urandom_range(env.gen[port].id_count - 1));
    region_txns.push_back(txn);
    return txn;
  endfunction

  // Sweep reads the round still needs, against the bypass writes sent
  function int sweep_deficit();
    return NT_ENTRIES + SWEEP_MARGIN + round_writes - sweep_sent;
  endfunction

  // Clean-displacement bound of the round so far, from handshaken requests
  function int live_bound();
    int fills = 0;
    for (int index = rd_mark; index < env.far.rd_log.size(); index++)
      if (in_region(env.far.rd_log[index].addr)) fills++;
    return fills - NT_ENTRIES - round_writes;
  endfunction

  // Each stream partition walks its sectors in order, one subsector each
  function gk_axi_txn stream_txn(int port);
    int        part   = bypass_parts + 1 + $urandom_range(bypass_parts - 1);
    int        index  = stream_next[part]++;
    int        tags   = env.ways + 4;
    int        set    = STREAM_SET + 2 * (part - bypass_parts - 1) + (index / tags) % 2;
    bit [47:0] addr   = env.addr(set, 1 + index % tags, $urandom_range(15), 64 * $urandom_range(3));
    int        id     = $urandom_range(env.gen[port].id_count - 1);
    if (gk_tb::chance(20)) return env.make_write(port, part, addr, 1, 5, 1, id, gk_tb::chance(50));
    return env.make_read(port, part, addr, 1, 5, 1, id);
  endfunction

  // --------------------------------------------------------------------------
  // Traffic and maintenance
  // --------------------------------------------------------------------------
  task automatic port_traffic(int port, int limit);
    for (int index = 0; index < limit && !stop_traffic; index++) begin
      int        roll = $urandom_range(99);
      gk_axi_txn txn;
      if (sweep_deficit() > 0 && gk_tb::chance(40)) txn = sweep_txn(port);
      else if (roll < bypass_pct) txn = region_txn(port);
      else if (roll < bypass_pct + stream_pct) txn = stream_txn(port);
      else txn = env.gen[port].random(env.switcher[port].next());
      env.master[port].send(txn);
      sent++;
    end

    // Sweep reads beyond the port's count, until the round has enough
    while (!stop_traffic && sweep_deficit() > 0) begin
      env.master[port].send(sweep_txn(port));
      sent++;
    end
    traffic_threads--;
  endtask

  // Operations only where no bypass entry can be, so that bypass entries
  // leave the buffer only by displacement and are written back only then
  task automatic maint_thread();
    for (int op = 0; op < maint_per_round && !stop_maint; op++) begin
      int        kind  = $urandom_range(3);
      int        part  = bypass_parts + 1 + $urandom_range(env.num_parts - bypass_parts - 2);
      int        tag   = $urandom_range(1, 300);
      bit [47:0] first = env.addr(100 + $urandom_range(200), tag, 0, 0);
      bit [47:0] last  = first + (48'($urandom_range(250)) << 12);
      env.wait_cycles(1 + $urandom_range((op == 0) ? 200 : 2 * maint_gap));
      if (stop_maint) break;
      case (kind)
        0: env.maint(gk_model_pkg::GK_MAINT_CLEAN, gk_model_pkg::GK_SCOPE_PART, part, '0, '0);
        1: env.maint(gk_model_pkg::GK_MAINT_CLEAN, gk_model_pkg::GK_SCOPE_RANGE, 0, first, last);
        2: env.maint(gk_model_pkg::GK_MAINT_CLEAN_INV, gk_model_pkg::GK_SCOPE_PART, part, '0, '0);
        default:
          env.maint(gk_model_pkg::GK_MAINT_CLEAN_INV, gk_model_pkg::GK_SCOPE_RANGE, 0, first, last);
      endcase
      maint_ops++;
    end
    maint_running = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // NT events of one round, from the far-port log and the bypass bursts
  // --------------------------------------------------------------------------
  function void round_counts(int round);
    longint far_reads [longint][$];
    int     fills      = 0;
    int     hits       = 0;
    int     dirty      = 0;
    int     writes     = 0;
    longint round_end  = gk_tb::cycle;
    for (int index = rd_mark; index < env.far.rd_log.size(); index++) begin
      gk_mem_burst burst = env.far.rd_log[index];
      if (!in_region(burst.addr)) continue;
      fills++;
      far_reads[longint'(burst.addr >> 8)].push_back(burst.t_accept);
    end
    for (int index = wr_mark; index < env.far.wr_log.size(); index++)
      if (in_region(env.far.wr_log[index].addr)) dirty++;
    foreach (region_txns[index]) begin
      gk_axi_txn txn      = region_txns[index];
      longint    key      = longint'(txn.addr >> 8);
      bit        far_read = 1'b0;
      if (txn.t_addr < round_start || txn.t_addr == 0) continue;
      if (txn.is_write) writes++;
      if (!txn.done || txn.t_done > round_end) continue;
      if (far_reads.exists(key))
        foreach (far_reads[key][slot])
          if (far_reads[key][slot] >= txn.t_addr && far_reads[key][slot] <= txn.t_done)
            far_read = 1'b1;
      if (!far_read) hits++;
    end
    gk_tb::info($sformatf("round %0d: %0d NT fills, %0d NT hits, %0d bypass writes, %0d dirty write-backs of bypass sectors",
                          round, fills, hits, writes, dirty));
    if (fills <= NT_ENTRIES + writes)
      gk_tb::error($sformatf("round %0d: %0d NT fills for %0d entries and %0d bypass writes leave no clean displacement to derive",
                             round, fills, NT_ENTRIES, writes));
    nt_fills        += fills;
    nt_hits         += hits;
    displaced_dirty += dirty;
    if (fills > NT_ENTRIES) displaced += fills - NT_ENTRIES;
    if (fills > NT_ENTRIES + writes) displaced_clean += fills - NT_ENTRIES - writes;
    rd_mark = env.far.rd_log.size();
    wr_mark = env.far.wr_log.size();
    region_txns.delete();
  endfunction

  // Bypass partitions never hold a way
  task automatic check_bypass_occupancy(string what);
    bit [31:0] word;
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    for (int part = 1; part <= bypass_parts; part++) begin
      env.apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_OCCUPANCY), word);
      if (word != 0)
        gk_tb::error($sformatf("%s: partition %0d with a maximum of 0 holds %0d sectors", what, part,
                               word));
    end
  endtask

  function void figure(string name, int value);
    $display("GK_FIGURE %-38s %8d", name, value);
    if (value == 0) gk_tb::error($sformatf("no %s in this run", name));
  endfunction

  // --------------------------------------------------------------------------
  // Rounds
  // --------------------------------------------------------------------------
  virtual task run();
    bring_up();
    for (int round = 0; round < rounds; round++) begin
      bit last = round == rounds - 1;
      program_partitions();
      round_start  = gk_tb::cycle;
      stop_traffic = 1'b0;
      stop_maint   = 1'b0;
      sent         = 0;
      round_writes = 0;
      sweep_sent   = 0;

      // Counted here, because forked threads start only when this one waits
      traffic_threads = env.num_sp;
      maint_running   = 1'b1;
      for (int port = 0; port < env.num_sp; port++) begin
        automatic int p = port;
        fork
          port_traffic(p, last ? count : 1 << 30);
        join_none
      end
      fork
        maint_thread();
      join_none
      if (last) begin
        wait (traffic_threads == 0);
        stop_maint = 1'b1;
        wait (!maint_running);
        env.wait_idle();
        check_bypass_occupancy($sformatf("round %0d", round));
        round_counts(round);
      end else begin
        // Reset with requests in flight, once the maintenance operation in
        // progress has completed
        int target = env.num_sp * count * (50 + $urandom_range(40)) / 100;
        wait (sent >= target);
        stop_maint = 1'b1;
        wait (!maint_running);
        check_bypass_occupancy($sformatf("round %0d", round));

        // Hold the reset until the fills already seen give the bound
        while (live_bound() < SWEEP_MARGIN) env.wait_cycles(16);
        stop_traffic = 1'b1;
        round_counts(round);
        env.reset(8 + $urandom_range(8));
        wait (traffic_threads == 0);
        env.wait_idle();
        env.wait_init();
        round_resets++;
      end
    end
    env.clean_and_check_image();
    figure("NT fills of bypass sectors", nt_fills);
    figure("NT hits (pins) of bypass sectors", nt_hits);
    figure("NT displacements, at least", displaced);
    figure("NT clean displacements, at least", displaced_clean);
    figure("NT dirty displacements written back", displaced_dirty);
    gk_tb::info($sformatf("%0d rounds, %0d resets under traffic, %0d maintenance operations",
                          rounds, round_resets, maint_ops));
    for (int port = 0; port < env.num_sp; port++)
      gk_tb::info($sformatf("port %0d: %0d reads, %0d writes, %0d partition switches", port,
                            env.master[port].reads_done, env.master[port].writes_done,
                            env.switcher[port].switches));
  endtask

endclass
