// ============================================================================
// gk_test_init_walk.sv : no transfer accepted during the initialization walk
// ============================================================================
class gk_test_init_walk extends gk_test;

  longint first_ready;
  longint last_busy;
  longint walk_done;

  longint first_issue;

  task automatic watch_ready();
    first_ready = -1;
    first_issue = -1;
    while (first_ready < 0 || first_issue < 0) begin
      @(posedge env.ctrl.clk);
      if (env.ctrl.rst_n && env.any_ready() && first_ready < 0) first_ready = gk_tb::cycle;
      if (env.ctrl.rst_n && !env.masters_idle() && first_issue < 0) first_issue = gk_tb::cycle;
    end
  endtask

  virtual task run();
    bit [31:0] status;
    env.exact_mode();
    env.quiet();

    // Requests wait on every port from the first cycle after reset
    for (int port = 0; port < env.num_sp; port++)
      env.release_txns.push_back(env.make_read(port, port, env.addr(7 + port, 2, port, 0), 0, 5,
                                               1, port));
    env.sb.exact = 1'b0;
    fork
      watch_ready();
      check_first_cycle(1'b1, 1'b0);
    join_none
    env.reset(16);

    // Register reads are served during the walk, and STATUS shows it busy
    env.apb.read(gk_reg_map::REG_STATUS, status);
    if (status[gk_reg_map::STATUS_INIT_BUSY] !== 1'b1)
      gk_tb::error($sformatf("STATUS %08h right after reset, INIT_BUSY should be set", status));
    env.apb.read_expect(gk_reg_map::REG_ID, gk_reg_map::ID_VALUE, 32'hffff_ffff,
                        "ID during the walk");
    last_busy = gk_tb::cycle;
    do begin
      env.apb.read(gk_reg_map::REG_STATUS, status);
      if (status[gk_reg_map::STATUS_INIT_BUSY]) last_busy = gk_tb::cycle;
      if (gk_tb::cycle - env.reset_release > env.init_walk_limit()) begin
        gk_tb::error("initialization walk did not end");
        break;
      end
    end while (status[gk_reg_map::STATUS_INIT_BUSY] === 1'b1);
    walk_done = gk_tb::cycle;
    $display("GK_FIGURE %-28s %8d %-12s walk %0d, limit %0d", "initialization walk",
             walk_done - env.reset_release, "cycles", env.init_walk_cycles(),
             env.init_walk_limit() - 2);
    if (last_busy - env.reset_release < env.init_walk_cycles() - 3)
      gk_tb::error("INIT_BUSY cleared before the walk could have written every row and hint entry");

    env.wait_idle();
    if (first_ready >= 0 && first_ready <= last_busy)
      gk_tb::error($sformatf("a slave port was ready at cycle %0d while STATUS showed the walk busy at %0d",
                             first_ready, last_busy));
    if (first_issue >= 0 && first_issue <= last_busy)
      gk_tb::error($sformatf("a master port issued a transfer at cycle %0d during the walk",
                             first_issue));
    for (int port = 0; port < env.num_sp; port++)
      if (env.master[port].reads_done != 1)
        gk_tb::error($sformatf("port %0d: the read queued at reset did not complete", port));
  endtask

endclass
