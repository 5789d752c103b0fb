// ============================================================================
// gk_test_commit_over_max.sv : fills into a partition cut below occupancy
// ============================================================================
// Partition A fills every way of a group of sets near the top of the set
// range with dirty sectors. A commit then sets A's minimum and maximum to
// half of what it holds, and partition B streams read misses of new sectors
// into the same sets while the commit walk runs. Until the walk has
// removed A's excess, B's victims come from A as a partition above its
// maximum. A's minimum equals its new maximum, so B can take no sector of
// A once the excess is gone.
//
// B's sectors stay clean, so every far write charged to B is the
// write-back of an A sector that B's fill evicted, and every far write
// charged to A is a sector that the walk removed.
class gk_test_commit_over_max extends gk_test;

  localparam int PART_A = 1;
  localparam int PART_B = 2;
  localparam int GROUP  = 8;
  localparam int B_TAG  = 1000;

  int first_set;
  int b_next;
  int b_total;
  int b_threads;

  virtual function void configure();
    env.near.latency    = 20 + $urandom_range(40);
    env.near.wr_latency = 20 + $urandom_range(40);
    env.far.latency     = 60 + $urandom_range(100);
    env.far.wr_latency  = 60 + $urandom_range(100);
    env.maint_limit     = 400000;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 8;
  endfunction

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  task automatic snapshot(output int occupancy, output longint unsigned wr_a,
                          output longint unsigned wr_b);
    bit [31:0] word;
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    env.apb.read(gk_reg_map::cnt_reg(PART_A, gk_reg_map::CNT_OCCUPANCY), word);
    occupancy = int'(word);
    env.apb.read64(gk_reg_map::cnt_reg(PART_A, gk_reg_map::CNT_FAR_WR), wr_a);
    env.apb.read64(gk_reg_map::cnt_reg(PART_B, gk_reg_map::CNT_FAR_WR), wr_b);
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic fill_a();
    for (int tag = 1; tag <= env.ways; tag++)
      for (int index = 0; index < GROUP; index++) begin
        int        port = (tag + index) % env.num_sp;
        bit [47:0] addr = env.addr(first_set + index, tag, tag % 16, 0);
        env.master[port].send(env.make_write(port, PART_A, addr, 7, 5, 1, index % 4, 1'b1));
      end
    env.wait_idle();
  endtask

  task automatic b_stream(int port);
    while (b_next < b_total) begin
      int index = b_next++;
      env.master[port].send(env.make_read(port, PART_B,
                                          env.addr(first_set + index % GROUP,
                                                   B_TAG + index / GROUP, index % 16, 0), 0, 5, 1,
                                          4 + index % 4));
    end
    b_threads--;
  endtask

  virtual task run();
    int              held;
    int              limit;
    int              final_occupancy;
    int              evicted;
    int              dropped;
    int              expected;
    longint unsigned wr_a;
    longint unsigned wr_b;
    longint unsigned end_wr_a;
    longint unsigned end_wr_b;

    // The walk order is free. The sets are taken from the top of the range
    // so that a walk in set order reaches them last.
    first_set = env.sets - GROUP;
    bring_up();
    part_config(PART_B, 0, capacity(), all_ways());
    fill_a();
    env.wait_far_quiet();
    snapshot(held, wr_a, wr_b);
    if (held != GROUP * env.ways)
      gk_tb::error($sformatf("partition A holds %0d sectors, %0d written", held,
                             GROUP * env.ways));

    // Cut A to half, then miss into its sets from every port
    limit   = held / 2;
    b_total = held / 2;
    b_next  = 0;
    part_config(PART_A, limit, limit, all_ways());
    env.commit_start(expected);

    // The checks of a commit take at most 32 cycles, so the new limits are
    // in force for every miss of B
    env.wait_cycles(32);
    b_threads = env.num_sp;
    for (int port = 0; port < env.num_sp; port++) begin
      automatic int p = port;
      fork
        b_stream(p);
      join_none
    end
    env.commit_wait(expected);
    wait (b_threads == 0);
    env.wait_idle();
    env.wait_far_quiet();

    // Every A sector that left was evicted by B or removed by the walk
    snapshot(final_occupancy, end_wr_a, end_wr_b);
    evicted = int'((end_wr_b - wr_b) / 256);
    dropped = int'((end_wr_a - wr_a) / 256);
    gk_tb::info($sformatf("A held %0d, maximum %0d: %0d evicted by B, %0d removed by the walk, %0d left",
                          held, limit, evicted, dropped, final_occupancy));
    $display("GK_FIGURE %-38s %8d sectors of %0d", "A sectors taken above its maximum", evicted,
             held - limit);
    if ((end_wr_b - wr_b) % 256 != 0 || (end_wr_a - wr_a) % 256 != 0)
      gk_tb::error($sformatf("far write bytes %0d (A) and %0d (B) are not whole subsectors",
                             end_wr_a - wr_a, end_wr_b - wr_b));
    if (final_occupancy != held - evicted - dropped)
      gk_tb::error($sformatf("A holds %0d sectors, but %0d less %0d evicted and %0d removed is %0d",
                             final_occupancy, held, evicted, dropped, held - evicted - dropped));
    if (final_occupancy > limit)
      gk_tb::error($sformatf("A holds %0d sectors after the commit walk, maximum %0d",
                             final_occupancy, limit));
    if (evicted > held - limit)
      gk_tb::error($sformatf("B evicted %0d sectors of A, only %0d were above its minimum", evicted,
                             held - limit));
    if (evicted == 0)
      gk_tb::error("no fill of B took a sector of A above its maximum, so the case was not reached");

    env.clean_and_check_image();
  endtask

endclass
