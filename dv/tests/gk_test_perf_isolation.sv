// ============================================================================
// gk_test_perf_isolation.sv : partition 0 hit rate and latency under misses
// ============================================================================
// Partition 0 holds a quarter of capacity and 16 reserved trackers and reads
// a working set that fits it from port 0. It runs alone, then while every
// other partition streams misses at full rate on the other ports. Port 0
// carries no misses, because a partition queue that fills blocks the AR
// channel of its port by design.
class gk_test_perf_isolation extends gk_test;

  int        duration = 20000;
  int        working  = 64;
  bit        running;
  longint    latency [$];

  virtual function void configure();
    void'($value$plusargs("GK_WINDOW=%d", duration));
    env.quiet();
    env.far.latency    = 150;
    env.near.latency   = 60;
    env.watchdog_limit = 20000;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 128;
  endfunction

  function bit [47:0] reuse_addr(int index);
    return env.addr(index % working, 3, (index / working) % 16, 0);
  endfunction

  task automatic reuse_stream();
    while (running) begin
      gk_axi_txn txn = env.make_read(0, 0, reuse_addr($urandom_range(working * 16 - 1)), 1, 5, 1,
                                     $urandom_range(3));
      fork
        begin
          env.master[0].execute(txn);
          latency.push_back(txn.t_done - txn.t_addr);
        end
      join_none
      env.wait_cycles(4);
    end
  endtask

  task automatic miss_stream(int port);
    int index = 0;
    while (running) begin
      int part = 1 + (index + port) % (env.num_parts - 1);
      env.master[port].send(env.make_read(port, part,
                                          env.addr(index % env.sets, 100 + part, (index / env.sets) % 16, 0),
                                          0, 5, 1, 4 + part % 4));
      index++;
    end
  endtask

  // Hit rate of partition 0 in percent and its 99th-percentile read latency
  task automatic phase(bit contended, output real hit_rate, output longint p99);
    longint unsigned hits;
    longint unsigned misses;
    longint          sorted [$];
    latency.delete();
    env.clear_counters();
    running = 1'b1;
    fork
      reuse_stream();
    join_none
    if (contended)
      for (int port = 1; port < env.num_sp; port++) begin
        automatic int p = port;
        fork
          miss_stream(p);
        join_none
      end
    env.wait_cycles(duration);
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    running = 1'b0;
    env.wait_idle();
    env.apb.read64(gk_reg_map::cnt_reg(0, gk_reg_map::CNT_HITS), hits);
    env.apb.read64(gk_reg_map::cnt_reg(0, gk_reg_map::CNT_MISSES), misses);
    hit_rate = (hits + misses == 0) ? 0.0 : 100.0 * real'(hits) / real'(hits + misses);
    sorted = latency;
    sorted.sort();
    p99 = (sorted.size() == 0) ? 0 : sorted[(sorted.size() * 99 + 99) / 100 - 1];
  endtask

  virtual task run();
    real    solo_hits;
    real    busy_hits;
    longint solo_p99;
    longint busy_p99;
    bring_up();
    part_config(0, capacity() / 4, capacity(), all_ways(), 16, 1, 1);
    env.commit();
    for (int index = 0; index < working * 16; index++)
      env.master[index % env.num_sp].send(env.make_read(index % env.num_sp, 0, reuse_addr(index), 7,
                                                        5, 1, index % 8));
    env.wait_idle();

    phase(1'b0, solo_hits, solo_p99);
    phase(1'b1, busy_hits, busy_p99);
    $display("GK_FIGURE %-28s %8.2f %-12s", "solo hit rate", solo_hits, "%");
    $display("GK_FIGURE %-28s %8d %-12s", "solo p99 read latency", solo_p99, "cycles");
    report("hit-rate loss under misses", solo_hits - busy_hits, "points", "<=", 2.0);
    report("p99 latency ratio", real'(busy_p99) / real'(solo_p99 > 0 ? solo_p99 : 1), "x", "<=",
           1.3);
  endtask

endclass
