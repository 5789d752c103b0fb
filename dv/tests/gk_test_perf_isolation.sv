// ============================================================================
// gk_test_perf_isolation.sv : partition 0 hit rate and latency under misses
// ============================================================================
// Partition 0 has a minimum of a quarter of capacity and reads a working set
// that takes a quarter of the ways of 64 sets. Every other partition streams
// sector misses into the same 64 sets with new tags, so those sets stay full
// and every miss needs a victim. Far memory answers in 150 cycles.
//
// The large build reserves 16 of its 128 trackers for partition 0. The small
// build keeps the same fraction, 4 of 32.
//
// Each port arrangement is measured against its own solo run. A run takes
// the arrangements named by +GK_ARRANGEMENT, or without it every arrangement
// of the build. In the separate arrangement partition 0 is alone on port 0
// and the misses use the other ports, each as fast as the port accepts them.
// In the shared arrangements partition 0 uses every port, and every port
// also carries every miss partition, each limited to a fixed number of
// reads in flight per port, as a fabric limits a tenant. Within the limit,
// a port holds no more read bursts than the specification's upstream limit
// and keeps 16 for partition 0. Over the limit, each miss partition keeps 4
// reads per port. Only the large build's fifteen miss partitions exceed the
// limit that way, so the small build has no over-limit arrangement.
class gk_test_perf_isolation extends gk_test;

  int        duration    = 15000;
  int        set_count   = 64;
  int        first_set   = 2048;
  int        subsectors  = 4;
  int        per_tenant  = 4;
  int        tenant_reads;
  int        reuse_gap   = 4;
  bit        running;
  int        miss_reads;
  longint    latency     [$];

  virtual function void configure();
    void'($value$plusargs("GK_WINDOW=%d", duration));
    env.quiet();
    env.far.latency    = 150;
    env.far.wr_latency = 150;
    env.near.latency   = 60;
    env.watchdog_limit = 20000;
    if (first_set + set_count > env.sets) first_set = env.sets - set_count;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 128;
  endfunction

  localparam int UPSTREAM_BURSTS = 48;
  localparam int OWN_BURSTS = 16;

  function int limited_tenant();
    return (UPSTREAM_BURSTS - OWN_BURSTS) / (env.num_parts - 1);
  endfunction

  function int reserve();
    return env.small_build ? 4 : 16;
  endfunction

  function int owned_ways();
    return env.ways / 4;
  endfunction

  function bit [47:0] reuse_addr(int index);
    int set   = first_set + index % set_count;
    int tag   = 1 + (index / set_count) % owned_ways();
    int sub   = (index / (set_count * owned_ways())) % subsectors;
    return env.addr(set, tag, sub, 0);
  endfunction

  function int reuse_size();
    return set_count * owned_ways() * subsectors;
  endfunction

  // A new sector in one of the shared sets on every call
  function bit [47:0] miss_addr(int part, int index);
    return env.addr(first_set + index % set_count, 1000 + part * 4096 + index / set_count,
                    (index / 7) % 16, 0);
  endfunction

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  task automatic reuse_stream(bit shared);
    int count = 0;
    while (running) begin
      int        port = shared ? count % env.num_sp : 0;
      gk_axi_txn txn  = env.make_read(port, 0, reuse_addr($urandom_range(reuse_size() - 1)) |
                                      48'(64 * $urandom_range(3)), 1, 5, 1, $urandom_range(3));
      fork
        begin
          env.master[port].execute(txn);
          latency.push_back(txn.t_done - txn.t_addr);
        end
      join_none
      count++;
      env.wait_cycles(reuse_gap);
    end
  endtask

  // Separate arrangement: misses as fast as the port takes them
  task automatic miss_port(int port);
    int index = 0;
    int ports = env.num_sp - 1;
    while (running) begin
      int part = 1 + ((index * ports + port - 1) % (env.num_parts - 1));
      env.master[port].send(env.make_read(port, part, miss_addr(part, index * ports + port), 0, 5,
                                          1, 16 + part));
      miss_reads++;
      index++;
    end
  endtask

  // Shared arrangement: one read in flight per worker
  task automatic miss_worker(int port, int part, int worker);
    int index = worker * env.num_sp + port;
    while (running) begin
      env.master[port].execute(env.make_read(port, part, miss_addr(part, index), 0, 5, 1,
                                             16 + part * per_tenant + worker));
      miss_reads++;
      index += tenant_reads * env.num_sp;
    end
  endtask

  // Hit rate of partition 0 in percent and its 99th-percentile read latency
  task automatic phase(bit shared, bit contended, output real hit_rate, output longint p99);
    longint unsigned hits;
    longint unsigned misses;
    longint          sorted [$];
    latency.delete();
    miss_reads = 0;
    env.clear_counters();
    running = 1'b1;
    fork
      reuse_stream(shared);
    join_none
    if (contended && !shared)
      for (int port = 1; port < env.num_sp; port++) begin
        automatic int p = port;
        fork
          miss_port(p);
        join_none
      end
    if (contended && shared)
      for (int port = 0; port < env.num_sp; port++)
        for (int part = 1; part < env.num_parts; part++)
          for (int worker = 0; worker < tenant_reads; worker++) begin
            automatic int p = port;
            automatic int q = part;
            automatic int w = worker;
            fork
              miss_worker(p, q, w);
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

  // The shared sets are full of other partitions' sectors before each run
  task automatic fill_shared_sets();
    for (int index = 0; index < set_count * env.ways; index++) begin
      int part = 1 + index % (env.num_parts - 1);
      env.master[index % env.num_sp].send(env.make_read(index % env.num_sp, part,
                                                        miss_addr(part, 100000 + index), 0, 5,
                                                        1, 16 + part));
    end
    env.wait_idle();
  endtask

  task automatic arrangement(string name);
    real    solo_hits;
    real    busy_hits;
    longint solo_p99;
    longint busy_p99;
    bit     shared = (name != "separate");
    tenant_reads = (name == "within") ? limited_tenant() : per_tenant;
    if (tenant_reads > per_tenant) tenant_reads = per_tenant;
    phase(shared, 1'b0, solo_hits, solo_p99);
    fill_shared_sets();
    phase(shared, 1'b1, busy_hits, busy_p99);
    if (shared)
      $display("GK_FIGURE %-28s %8d %-12s", {name, " reads per port"}, tenant_reads,
               "per partition");
    $display("GK_FIGURE %-28s %8.2f %-12s", {name, " miss reads"},
             real'(miss_reads) / real'(duration), "per cycle");
    $display("GK_FIGURE %-28s %8.2f %-12s", {name, " solo hit rate"}, solo_hits, "%");
    $display("GK_FIGURE %-28s %8.2f %-12s", {name, " busy hit rate"}, busy_hits, "%");
    $display("GK_FIGURE %-28s %8d %-12s", {name, " solo p99"}, solo_p99, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", {name, " busy p99"}, busy_p99, "cycles");
    report({name, " hit-rate loss"}, solo_hits - busy_hits, "points", "<=", 2.0,
           {name, "_hit_rate"});
    report({name, " p99 ratio"}, real'(busy_p99) / real'(solo_p99 > 0 ? solo_p99 : 1), "x", "<=",
           1.3, {name, "_p99"});
  endtask

  // Arrangements named by +GK_ARRANGEMENT, separated by commas, in the
  // order given. A name that the build does not have is an error.
  function void select(ref string names[$]);
    string chosen = "";
    string wanted [$];
    int    first = 0;
    if (!$value$plusargs("GK_ARRANGEMENT=%s", chosen)) return;
    for (int index = 0; index <= chosen.len(); index++)
      if (index == chosen.len() || chosen[index] == ",") begin
        wanted.push_back(chosen.substr(first, index - 1));
        first = index + 1;
      end
    foreach (wanted[index]) begin
      bit found = 1'b0;
      foreach (names[known]) if (names[known] == wanted[index]) found = 1'b1;
      if (!found) gk_tb::error($sformatf("no arrangement '%s' in this build", wanted[index]));
    end
    names = wanted;
  endfunction

  virtual task run();
    bit [31:0] status;
    string     names [$];
    names = {"separate", "within"};
    if (limited_tenant() < per_tenant) names.push_back("over");
    select(names);
    if (gk_tb::errors != 0) return;

    bring_up();
    part_config(0, capacity() / 4, capacity(), all_ways(), reserve(), 1, 1);
    env.commit();
    env.apb.read(gk_reg_map::REG_COMMIT_STATUS, status);
    if (status[1:0] != 2'd1) gk_tb::error($sformatf("isolation set-up rejected: %08h", status));

    // Working set of partition 0, then the rest of its sets filled by others
    for (int index = 0; index < reuse_size(); index++)
      env.master[index % env.num_sp].send(env.make_read(index % env.num_sp, 0, reuse_addr(index),
                                                        7, 5, 1, index % 4));
    env.wait_idle();
    fill_shared_sets();

    foreach (names[index]) arrangement(names[index]);
  endtask

endclass
