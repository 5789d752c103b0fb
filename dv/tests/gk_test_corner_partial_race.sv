// ============================================================================
// gk_test_corner_partial_race.sv : partial write to an absent subsector racing a read
// ============================================================================
// The write and the read of one absent subsector are issued within two
// cycles of each other on two ports. One far read must serve both, and the
// read must return the old data or the merged data, all or none of the
// written bytes.
class gk_test_corner_partial_race extends gk_test;

  virtual function void configure();
    env.quiet();
    env.far.latency = 300;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 8;
  endfunction

  virtual task run();
    int reader = 1 % env.num_sp;
    bring_up();
    for (int round = 0; round < 40; round++) begin
      int        set    = 1300 + round;
      bit [47:0] sector = env.addr(set, 3, 0, 0);
      bit [47:0] target = sector | 48'((round % 16) << 8);
      int        skew   = round % 5 - 2;
      int        rd_mark;
      int        fetches = 0;

      // Odd rounds: the sector is present and only the subsector is absent
      if (round % 2 == 1) env.read(0, 4, sector | 48'(((round + 5) % 16) << 8), 0, 5);
      rd_mark = env.far.rd_log.size();
      fork
        begin
          if (skew > 0) env.wait_cycles(skew);
          env.master[0].send(env.make_write(0, 4, target | 48'(32 * (round % 4)), round % 3, 5,
                                            1, 1, 1'b0));
        end
        begin
          if (skew < 0) env.wait_cycles(-skew);
          env.master[reader].send(env.make_read(reader, 4, target, 7, 5, 1, 2));
        end
      join
      env.wait_idle();
      env.wait_cycles(20);
      for (int index = rd_mark; index < env.far.rd_log.size(); index++)
        if (env.far.rd_log[index].addr[47:8] == target[47:8]) fetches++;
      if (fetches != 1)
        gk_tb::error($sformatf("round %0d: %0d far reads of %012h, one fill must serve both", round,
                               fetches, target));

      // Afterwards every reader sees the merged data
      env.read(reader, 4, target, 7, 5);
    end
    env.clean_and_check_image();
  endtask

endclass
