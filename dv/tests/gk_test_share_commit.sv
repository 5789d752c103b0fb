// ============================================================================
// gk_test_share_commit.sv : far-bandwidth shares committed under traffic
// ============================================================================
// Random reads and writes on every port while the shares are changed and
// committed several times, with a share of 0 on some partitions. Data is
// checked by the scoreboard and the final image after a full clean.
class gk_test_share_commit extends gk_test;

  int count   = 400;
  int commits = 6;

  virtual function void configure();
    void'($value$plusargs("GK_COUNT=%d", count));
    void'($value$plusargs("GK_COMMITS=%d", commits));
    env.near.latency    = 20 + $urandom_range(40);
    env.near.wr_latency = 20 + $urandom_range(40);
    env.far.latency     = 100 + $urandom_range(80);
    env.far.wr_latency  = 100 + $urandom_range(80);
    env.far.ready_pct   = 50 + $urandom_range(40);
    env.far.turnaround  = 8;
    for (int port = 0; port < env.num_sp; port++) begin
      env.gen[port].id_count  = 1 + $urandom_range(7);
      env.gen[port].write_pct = 40 + $urandom_range(30);
      env.gen[port].add_pool(-1, 100, 3, 37, 1, env.ways + 4);
      for (int part = 0; part < env.num_parts; part++)
        env.gen[port].add_pool(part, 400 + part * 8, 2, 4, 64 + part * 16, env.ways / 2);
    end
  endfunction

  // New shares, keeping the sum above zero
  task automatic change_shares(int round);
    for (int part = 0; part < env.num_parts; part++) begin
      int share = $urandom_range(32);
      if ((part + round) % 3 == 0) share = 0;
      if (part == round % env.num_parts) share = 1 + $urandom_range(60);
      env.set_part(part, gk_model_pkg::GK_PART_SHARE, share);
    end
    env.commit();
    gk_tb::info($sformatf("share commit %0d accepted at cycle %0d", round, gk_tb::cycle));
  endtask

  virtual task run();
    bring_up();
    fork
      env.traffic_all(count);
      begin
        for (int round = 0; round < commits; round++) begin
          env.wait_cycles(400 + $urandom_range(1200));
          change_shares(round);
        end
      end
    join
    env.clean_and_check_image();
  endtask

endclass
