// ============================================================================
// gk_test_corner_quota_cut.sv : quota cut and partition flush under traffic
// ============================================================================
// Partition 2 fills many sets with dirty data. Its maximum and way mask are
// then cut by a commit and the partition is flushed, while every port keeps
// reading and writing, partition 2 included. The quota is restored under
// traffic too, because a partition at its maximum that misses in a set
// where it holds no way waits for the NT buffer, which is not built.
class gk_test_corner_quota_cut extends gk_test;

  int  cut_max    = 16;
  int  only_round = -1;
  bit  running;
  int  sectors;

  virtual function void configure();
    void'($value$plusargs("GK_ROUND=%d", only_round));
    if (only_round > 1) gk_tb::error($sformatf("GK_ROUND=%0d: the rounds are 0 and 1", only_round));
    env.far.latency    = 150;
    env.far.wr_latency = 150;
    for (int port = 0; port < env.num_sp; port++) begin
      env.master[port].max_outstanding = 8;
      env.gen[port].write_pct          = 50;
      env.gen[port].long_pct           = 0;
      env.gen[port].add_pool(2, 1400, 16, 1, 1, env.ways / 2);
      env.gen[port].add_pool(3, 1400, 16, 1, 64, env.ways / 4);
      env.gen[port].add_pool(4, 1500, 8, 1, 1, env.ways);
    end
  endfunction

  task automatic hammer(int port);
    int parts [3] = '{2, 3, 4};
    while (running)
      env.master[port].send(env.gen[port].random(parts[$urandom_range(2)]));
  endtask

  task automatic occupancy(int part, output int value);
    bit [31:0] word;
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    env.apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_OCCUPANCY), word);
    value = int'(word);
  endtask

  task automatic expect_within(string what, int limit);
    int held;
    occupancy(2, held);
    gk_tb::info($sformatf("%s: partition 2 holds %0d sectors", what, held));
    if (held > limit)
      gk_tb::error($sformatf("%s: partition 2 holds %0d sectors, maximum %0d", what, held, limit));
  endtask

  virtual task run();
    int installed;
    bring_up();

    // Dirty sectors of partition 2 in sixteen sets
    for (int set = 0; set < 16; set++)
      for (int tag = 1; tag <= env.ways / 2; tag++)
        env.write(set % env.num_sp, 2, env.addr(1400 + set, tag, (set + tag) % 16, 0), 3, 5, 1,
                  0, 1'b0);
    occupancy(2, installed);
    if (installed != 16 * (env.ways / 2))
      gk_tb::error($sformatf("partition 2 holds %0d sectors before the cut, %0d written", installed,
                             16 * (env.ways / 2)));

    // GK_ROUND=0 (upper half of the ways) or 1 (way 0 only) runs one round
    for (int round = 0; round < 2; round++) begin
      if (only_round >= 0 && round != only_round) continue;
      running = 1'b1;
      for (int port = 0; port < env.num_sp; port++) begin
        automatic int p = port;
        fork
          hammer(p);
        join_none
      end
      env.wait_cycles(1000);

      // Cut, flush, restore, all under traffic
      part_config(2, 0, cut_max, (round == 0) ? (all_ways() >> (env.ways / 2)) : 1);
      env.commit();
      expect_within("after the cut", cut_max);
      env.maint(gk_model_pkg::GK_MAINT_CLEAN_INV, gk_model_pkg::GK_SCOPE_PART, 2, '0, '0);
      expect_within("after the flush", cut_max);
      env.wait_cycles(1000);
      expect_within("under traffic at the cut quota", cut_max);
      part_config(2, 0, capacity(), all_ways());
      env.commit();
      env.wait_cycles(1000);
      running = 1'b0;
      env.wait_idle();
    end
    env.clean_and_check_image();
  endtask

endclass
