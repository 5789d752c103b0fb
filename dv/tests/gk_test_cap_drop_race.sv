// ============================================================================
// gk_test_cap_drop_race.sv : minimum capacity under maintenance drops
// ============================================================================
// After reset, partition A fills every way of a group of sets with dirty
// sectors and is then programmed one or two sectors above its minimum. A
// clean-invalidate of A's sectors (by range or by partition) runs while
// partition B streams read misses of new sectors into the same sets, so
// that B's victims can only come from A. B's own sectors stay clean, so
// every far write charged to B is the write-back of an A sector that B's
// fill evicted, and every far write charged to A is a maintenance drop.
class gk_test_cap_drop_race extends gk_test;

  localparam int PART_A    = 1;
  localparam int PART_B    = 2;
  localparam int FIRST_SET = 64;
  localparam int GROUP     = 8;
  localparam int B_TAG     = 1000;

  int     rounds         = 4;
  int     first_round    = 0;
  int     b_next;
  bit     b_stop;
  bit     polling;
  bit     poll_running;
  int     b_threads;
  longint maint_issued;
  longint maint_done;
  int     early_drops;
  longint poll_early     [$];
  longint poll_late      [$];
  int     poll_occupancy [$];

  virtual function void configure();
    void'($value$plusargs("GK_ROUNDS=%d", rounds));
    void'($value$plusargs("GK_FIRST_ROUND=%d", first_round));
    env.near.latency     = 20 + $urandom_range(40);
    env.near.wr_latency  = 20 + $urandom_range(40);
    env.near.ready_pct   = 60 + $urandom_range(40);
    env.far.latency      = 60 + $urandom_range(100);
    env.far.wr_latency   = 60 + $urandom_range(100);
    env.far.ready_pct    = 50 + $urandom_range(50);
    env.maint_limit      = 400000;
    env.watchdog_limit   = 40000;
    for (int port = 0; port < env.num_sp; port++) begin
      env.master[port].rready_pct      = 60 + $urandom_range(40);
      env.master[port].bready_pct      = 60 + $urandom_range(40);
      env.master[port].max_outstanding = 8;
    end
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

  // The snapshot holds every event before the cycle of its APB write, which
  // lies between the two cycles kept here
  task automatic poll_thread();
    while (polling) begin
      bit [31:0] word;
      longint    early = gk_tb::cycle;
      longint    late;
      env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
      late = gk_tb::cycle;
      env.apb.read(gk_reg_map::cnt_reg(PART_A, gk_reg_map::CNT_OCCUPANCY), word);
      poll_early.push_back(early);
      poll_late.push_back(late);
      poll_occupancy.push_back(int'(word));
    end
    poll_running = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function int group_set(int round, int index);
    return FIRST_SET + round * 2 * GROUP + index;
  endfunction

  task automatic fill_a(int round);
    for (int tag = 1; tag <= env.ways; tag++)
      for (int index = 0; index < GROUP; index++) begin
        int        port = (tag + index) % env.num_sp;
        bit [47:0] addr = env.addr(group_set(round, index), tag, tag % 16, 0);
        env.master[port].send(env.make_write(port, PART_A, addr, 7, 5, 1, index % 4, 1'b1));
      end
    env.wait_idle();
  endtask

  task automatic b_stream(int port, int round);
    while (!b_stop) begin
      int index = b_next++;
      env.master[port].send(env.make_read(port, PART_B,
                                          env.addr(group_set(round, index % GROUP),
                                                   B_TAG + index / GROUP, index % 16, 0), 0, 5, 1,
                                          4 + index % 4));
    end
    b_threads--;
  endtask

  // --------------------------------------------------------------------------
  // One race
  // --------------------------------------------------------------------------
  task automatic race(int round);
    int              margin      = 1 + round % 2;
    bit              by_part     = ((round + 1) / 2) % 2 == 1;
    bit              maint_first = gk_tb::chance(50);
    int              walk        = env.sets * env.ways / 4;
    int              occupancy;
    int              minimum;
    int              final_occupancy;
    int              evicted;
    int              dropped;
    int              in_scope;
    int              completion_index;
    longint unsigned wr_a;
    longint unsigned wr_b;
    longint unsigned end_wr_a;
    longint unsigned end_wr_b;
    bit [47:0]       first     = env.addr(group_set(round, 0), 1, 0, 0);
    bit [47:0]       last      = env.addr(group_set(round, GROUP - 1), 1, 0, 0);
    string           scope     = "range";
    string           leader    = "B";

    if (by_part) scope = "partition";
    if (maint_first) leader = "maintenance";
    fill_a(round);
    snapshot(occupancy, wr_a, wr_b);
    minimum = occupancy - margin;
    part_config(PART_A, minimum, capacity(), all_ways());
    env.commit();
    snapshot(occupancy, wr_a, wr_b);
    if (occupancy != minimum + margin)
      gk_tb::error($sformatf("round %0d: partition A holds %0d sectors after the commit, expected %0d",
                             round, occupancy, minimum + margin));
    in_scope = by_part ? occupancy : GROUP;
    gk_tb::info($sformatf("round %0d: A holds %0d sectors with a minimum of %0d, %s clean-invalidate, %s first",
                          round, occupancy, minimum, scope, leader));

    poll_early.delete();
    poll_late.delete();
    poll_occupancy.delete();
    b_stop       = 1'b0;
    b_next       = 0;
    polling      = 1'b1;
    poll_running = 1'b1;
    maint_issued = 0;
    maint_done   = 0;
    early_drops  = 0;
    b_threads    = env.num_sp;
    fork
      poll_thread();
      begin
        // Sectors that A has lost before B starts were all dropped
        if (maint_first) begin
          int              seen;
          longint unsigned unused_a;
          longint unsigned unused_b;
          env.wait_cycles($urandom_range(walk));
          snapshot(seen, unused_a, unused_b);
          early_drops = occupancy - seen;
        end
        for (int port = 0; port < env.num_sp; port++) begin
          automatic int p = port;
          fork
            b_stream(p, round);
          join_none
        end
      end
      begin
        env.wait_cycles(maint_first ? 0 : 50 + $urandom_range(400));
        maint_issued = gk_tb::cycle;
        if (by_part)
          env.maint(gk_model_pkg::GK_MAINT_CLEAN_INV, gk_model_pkg::GK_SCOPE_PART, PART_A, '0,
                    '0);
        else
          env.maint(gk_model_pkg::GK_MAINT_CLEAN_INV, gk_model_pkg::GK_SCOPE_RANGE, 0, first, last);
        maint_done = gk_tb::cycle;
      end
    join_none
    wait (maint_done != 0);
    env.wait_cycles(500 + $urandom_range(500));
    b_stop = 1'b1;
    wait (b_threads == 0);
    env.wait_idle();
    env.wait_far_quiet();
    polling = 1'b0;
    wait (!poll_running);

    // Every A sector that left was evicted by B or dropped by the walk
    snapshot(final_occupancy, end_wr_a, end_wr_b);
    evicted = int'((end_wr_b - wr_b) / 256);
    dropped = int'((end_wr_a - wr_a) / 256);
    gk_tb::info($sformatf("round %0d: %0d B misses, %0d A sectors evicted by B, %0d dropped by maintenance (%0d before B started), A ends with %0d",
                          round, b_next, evicted, dropped, early_drops, final_occupancy));
    if ((end_wr_b - wr_b) % 256 != 0 || (end_wr_a - wr_a) % 256 != 0)
      gk_tb::error($sformatf("round %0d: far write bytes of A (%0d) or B (%0d) are not whole subsectors",
                             round, end_wr_a - wr_a, end_wr_b - wr_b));
    if (final_occupancy != occupancy - evicted - dropped)
      gk_tb::error($sformatf("round %0d: A holds %0d sectors, %0d less %0d evicted and %0d dropped gives %0d",
                             round, final_occupancy, occupancy, evicted, dropped,
                             occupancy - evicted - dropped));
    if (evicted > margin)
      gk_tb::error($sformatf("round %0d: B's fills evicted %0d A sectors, A was %0d above its minimum",
                             round, evicted, margin));
    else if (evicted > 0 && evicted > margin - early_drops)
      gk_tb::error($sformatf("round %0d: B's fills evicted %0d A sectors, but %0d of A's margin of %0d had been dropped before B started",
                             round, evicted, early_drops, margin));
    if (evicted + dropped > in_scope + margin || dropped > in_scope)
      gk_tb::error($sformatf("round %0d: %0d A sectors left, %0d in scope and a margin of %0d",
                             round, evicted + dropped, in_scope, margin));
    if (by_part && final_occupancy != 0)
      gk_tb::error($sformatf("round %0d: A holds %0d sectors after a clean-invalidate of the partition",
                             round, final_occupancy));

    // Snapshots: B alone never takes A below its minimum, and after the
    // walk nothing but B can remove an A sector
    completion_index = poll_early.size();
    foreach (poll_early[index]) begin
      if (poll_late[index] < maint_issued && poll_occupancy[index] < minimum)
        gk_tb::error($sformatf("round %0d: A holds %0d sectors at cycle %0d, below its minimum of %0d before the maintenance command",
                               round, poll_occupancy[index], poll_late[index], minimum));
      if (poll_occupancy[index] < minimum - dropped)
        gk_tb::error($sformatf("round %0d: A holds %0d sectors at cycle %0d, below its minimum of %0d less the %0d dropped",
                               round, poll_occupancy[index], poll_late[index], minimum, dropped));
      if (poll_early[index] > maint_done && completion_index == poll_early.size())
        completion_index = index;
    end
    for (int index = completion_index + 1; index < poll_early.size(); index++)
      if (poll_occupancy[index] < poll_occupancy[completion_index] &&
          poll_occupancy[index] < minimum)
        gk_tb::error($sformatf("round %0d: A falls from %0d to %0d sectors after the maintenance completed, below its minimum of %0d",
                               round, poll_occupancy[completion_index], poll_occupancy[index],
                               minimum));
    gk_tb::info($sformatf("round %0d: %0d snapshots of A's occupancy, %0d after completion", round,
                          poll_early.size(), poll_early.size() - completion_index));
  endtask

  // Each round starts from reset, because B's evictions leave NT hints that
  // could send a later round's A fills to the NT buffer
  virtual task run();
    bring_up();
    for (int round = first_round; round < first_round + rounds; round++) begin
      if (round > first_round) begin
        env.reset(16);
        env.wait_init();
      end
      race(round);
    end
    env.clean_and_check_image();
  endtask

endclass
