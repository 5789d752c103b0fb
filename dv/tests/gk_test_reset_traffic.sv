// ============================================================================
// gk_test_reset_traffic.sv : reset under traffic, access right after reset
// ============================================================================
class gk_test_reset_traffic extends gk_test;

  int        count = 200;
  longint    first_ready;
  longint    walk_end;
  gk_axi_txn first_txns [$];
  int        gap_max;

  virtual function void configure();
    void'($value$plusargs("GK_COUNT=%d", count));
    env.far.latency    = 100;
    env.far.wr_latency = 100;
    for (int port = 0; port < env.num_sp; port++) begin
      env.gen[port].id_count = 4;
      env.gen[port].add_pool(-1, 200, 2, 5, 1, env.ways + 2);
      env.gen[port].add_pool(port, 300 + port * 4, 2, 1, 40, 4);
    end
    gap_max = env.master[0].addr_gap_max;
  endfunction

  // First cycle after a reset with any slave READY high
  task automatic watch_ready();
    first_ready = -1;
    while (first_ready < 0) begin
      @(posedge env.ctrl.clk);
      if (env.ctrl.rst_n && env.any_ready()) first_ready = gk_tb::cycle;
    end
  endtask

  virtual task run();
    bring_up();
    for (int round = 0; round < 2; round++) begin
      bit [31:0] status;

      // Traffic, cut by a reset at a random point
      fork
        env.traffic_all(count);
      join_none
      env.wait_cycles(1500 + $urandom_range(3000));
      env.traffic_stop = 1'b1;
      first_txns.delete();
      for (int port = 0; port < env.num_sp; port++) begin
        first_txns.push_back(env.make_write(port, port, env.addr(300 + port * 4, 40, 1, 32), 1, 5,
                                            1, 1, 1'b1));
        first_txns.push_back(env.make_read(port, port, env.addr(300 + port * 4, 40, 2, 0), 7, 5,
                                           1, 2));
      end
      foreach (first_txns[index]) env.release_txns.push_back(first_txns[index]);

      // A master keeps an address gap drawn before reset and spends it
      // after, which would delay the first requests. The gaps are run out
      // before the reset and restored after it.
      for (int port = 0; port < env.num_sp; port++) env.master[port].addr_gap_max = 0;
      env.wait_cycles(3);
      fork
        watch_ready();
        check_first_cycle(1'b1, 1'b1);
      join_none
      env.reset(8 + $urandom_range(8));
      for (int port = 0; port < env.num_sp; port++) env.master[port].addr_gap_max = gap_max;

      // The walk must end before any port accepts a transfer
      walk_end = -1;
      while (walk_end < 0) begin
        env.apb.read(gk_reg_map::REG_STATUS, status);
        if (status[gk_reg_map::STATUS_INIT_BUSY] === 1'b0) walk_end = gk_tb::cycle;
        else if (first_ready >= 0)
          gk_tb::error($sformatf("round %0d: slave port ready at %0d during the walk", round,
                                 first_ready));
        if (gk_tb::cycle - env.reset_release > env.init_walk_limit()) begin
          gk_tb::error("initialization walk did not end");
          break;
        end
      end
      env.wait_idle();
      wait (env.traffic_running == 0);

      // The requests of the first cycle waited for the walk and completed
      if (first_ready >= 0 && first_ready - env.reset_release < env.init_walk_cycles() - 1)
        gk_tb::error($sformatf("round %0d: slave port ready %0d cycles after reset, the walk takes %0d",
                               round, first_ready - env.reset_release, env.init_walk_cycles()));
      foreach (first_txns[index])
        if (!first_txns[index].done)
          gk_tb::error($sformatf("round %0d: %s presented in the first cycle after reset did not complete",
                                 round, first_txns[index].sprint()));
        else if (first_txns[index].t_addr < env.reset_release)
          gk_tb::error($sformatf("round %0d: %s accepted at %0d, before reset ended at %0d", round,
                                 first_txns[index].sprint(), first_txns[index].t_addr,
                                 env.reset_release));
      env.traffic_stop = 1'b0;
    end

    // Traffic after the last reset, then the image
    env.traffic_all(count);
    env.clean_and_check_image();
  endtask

endclass
