// ============================================================================
// gk_test_exact_random.sv : one request at a time, every prediction checked
// ============================================================================
class gk_test_exact_random extends gk_test;

  int count = 2000;
  int epoch = 500;

  virtual function void configure();
    void'($value$plusargs("GK_COUNT=%d", count));
    env.near.latency    = 10 + $urandom_range(60);
    env.near.wr_latency = 10 + $urandom_range(60);
    env.far.latency     = 20 + $urandom_range(150);
    env.far.wr_latency  = 20 + $urandom_range(150);
    for (int port = 0; port < env.num_sp; port++) begin
      env.gen[port].write_pct = 45;
      env.gen[port].long_pct  = 3;

      // Few sets and more sectors than ways, so victims of every class occur
      env.gen[port].add_pool(-1, 200, 2, 8, 1, env.ways + 2);
      for (int part = 0; part < env.num_parts; part++)
        env.gen[port].add_pool(part, 200 + part % 4, 1, 1, 100 + part * 8, env.ways / 2 + 2);
    end
  endfunction

  // Random quotas and way masks that keep every partition at or below its
  // new maximum, so the commit walk removes only sectors outside the masks
  task automatic new_quotas();
    int min_sum = 0;
    for (int part = 0; part < env.num_parts; part++) begin
      int occupancy = int'(gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_OCCUPANCY));
      int mask      = $urandom_range(all_ways(), 1);
      int min_part  = gk_tb::chance(50) ? $urandom_range(env.ways * 4) : 0;
      int max_part  = occupancy + $urandom_range(env.ways * 2);
      if (gk_tb::chance(30)) mask = all_ways();
      if (min_part > max_part) min_part = max_part;
      if (min_sum + min_part > capacity()) min_part = 0;
      min_sum += min_part;
      part_config(part, min_part, max_part, mask, 0, 1, 1);
    end
    env.commit();
  endtask

  virtual task run();
    bring_up();
    env.exact_mode();
    for (int index = 0; index < count; index++) begin
      int        port = $urandom_range(env.num_sp - 1);
      gk_axi_txn txn  = env.gen[port].random($urandom_range(env.num_parts - 1));
      txn.port = port;
      if (index % epoch == 0) new_quotas();
      env.run_txn(txn);
      if (gk_tb::errors > 0) break;
    end
    env.clean_and_check_image();
    env.check_counters();
  endtask

endclass
