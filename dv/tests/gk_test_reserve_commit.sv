// ============================================================================
// gk_test_reserve_commit.sv : reserved-tracker bound after a reserve commit
// ============================================================================
// Every other partition streams read misses on every port while far memory
// is slow, so fills wait for buffers and hold every entry of the pool. A
// read hit of partition 0, which has no reserve, waits at port 0. A commit
// then raises partition 0's reserve. With every entry held the shortfall S
// is positive and at most the raise, so the bound is counted from the later
// of the commit's effect and the raise-th release of an entry of the other
// partitions after it. A read fill releases its entry when its far read is
// issued, and the far AR handshake is taken as the release, which is never
// earlier. The commit takes effect within the 32 cycles of its checks.
// Allocation is seen as the near AR of the hit, which follows it within the
// specified read-hit latency.
class gk_test_reserve_commit extends gk_test;

  localparam int RAISE         = 4;
  localparam int CHECK_CYCLES  = 32;
  localparam int HIT_LATENCY   = 8;
  localparam int PER_PORT      = 44;
  localparam int SLOW_FAR      = 3000;

  int        hit_set   = 1900;
  int        miss_set  = 100;
  bit        streaming;
  int        next_tag  = 1;

  virtual function void configure();
    env.quiet();
    env.watchdog_limit = 4 * SLOW_FAR;
    foreach (env.master[port]) env.master[port].max_outstanding = PER_PORT + 1;
  endfunction

  function int bound();
    int others = env.num_parts - 1;
    return 2 * (others + 2) * (3 * env.num_sp + 1) + 2;
  endfunction

  // Misses to sectors never used, from the other partitions in turn
  task automatic stream(int port);
    int count = 0;
    while (streaming) begin
      int        part   = 1 + (count + port) % (env.num_parts - 1);
      bit [47:0] target = env.addr(miss_set + (count % 64) * 4 + port % 4, next_tag, count % 16, 0);
      next_tag++;
      count++;
      while (env.master[port].outstanding >= PER_PORT) @(posedge env.ctrl.clk);
      if (!streaming) break;
      env.master[port].send(env.make_read(port, part, target, 0, 5, 1, part));
    end
  endtask

  virtual task run();
    gk_axi_txn hit;
    longint    commit_write;
    longint    effect;
    longint    reference;
    longint    release_at = 0;
    longint    allocated  = 0;
    int        releases   = 0;
    int        far_mark;
    int        near_mark;
    int        expected;
    bit [31:0] status;
    bring_up();

    // Partition 0's sector is present, so its read is a hit
    env.read(0, 0, env.addr(hit_set, 1, 0, 0), 0, 5);
    env.wait_idle();

    env.far.latency = SLOW_FAR;
    streaming = 1'b1;
    for (int port = 0; port < env.num_sp; port++) begin
      automatic int p = port;
      fork
        stream(p);
      join_none
    end
    env.wait_cycles(600);

    // The hit waits with no token while the pool is held
    hit = env.make_read(0, 0, env.addr(hit_set, 1, 0, 0), 0, 5, 1, 8'h80);
    near_mark = env.near.rd_log.size();
    env.master[0].send(hit);
    env.wait_cycles(600);
    if (hit.done || env.near.rd_log.size() != near_mark)
      gk_tb::error("set-up: partition 0's read was served before the commit, so the pool was not held");

    // Commit raising the reserve
    part_config(0, 0, capacity(), all_ways(), RAISE);
    expected = gk_model_pkg::gk_model_commit();
    far_mark = env.far.rd_log.size();
    env.apb.write(gk_reg_map::REG_COMMIT, 32'h1);
    commit_write = gk_tb::cycle;
    effect       = commit_write + CHECK_CYCLES + 1;

    env.master[0].wait_txn(hit);
    for (int index = near_mark; index < env.near.rd_log.size(); index++)
      if (allocated == 0 && int'(env.near.rd_log[index].addr >> (12 + env.way_bits)) == hit_set)
        allocated = env.near.rd_log[index].t_accept;
    for (int index = far_mark; index < env.far.rd_log.size(); index++)
      if (env.far.rd_log[index].t_accept > effect && releases < RAISE) begin
        releases++;
        release_at = env.far.rd_log[index].t_accept;
      end
    streaming = 1'b0;
    env.far.latency = 150;

    if (allocated == 0) begin
      gk_tb::error("partition 0's read reached near memory before the commit or not at all");
    end else if (releases < RAISE) begin
      gk_tb::error($sformatf("only %0d far reads of other partitions before the hit was served",
                             releases));
    end else begin
      reference = (release_at > effect) ? release_at : effect;
      $display("GK_FIGURE %-28s %8d %-12s", "commit write to allocation", allocated - commit_write,
               "cycles");
      $display("GK_FIGURE %-28s %8d %-12s", "release to allocation", allocated - reference,
               "cycles");
      report("reserve after commit", real'(allocated - reference), "cycles", "<=",
             real'(bound() + HIT_LATENCY));
    end

    env.wait_idle();
    do env.apb.read(gk_reg_map::REG_STATUS, status);
    while (status[gk_reg_map::STATUS_COMMIT_BUSY]);
    env.apb.read_expect(gk_reg_map::REG_COMMIT_STATUS, 32'(expected), 32'hffff_ffff,
                        "COMMIT_STATUS of the reserve commit");
  endtask

endclass
