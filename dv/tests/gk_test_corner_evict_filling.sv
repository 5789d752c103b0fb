// ============================================================================
// gk_test_corner_evict_filling.sv : eviction while another subsector fills
// ============================================================================
// Partition 1 may fill only way 0, and a sector miss in the set arrives
// while the resident sector is still fetching one of its subsectors. The
// way is busy until that fill ends, so the miss waits for it and then
// evicts the resident sector: its dirty subsector is written back after the
// fill has ended, and the filled subsector, clean, is not. The miss is sent
// after the fill's far read, because a way whose fill has not been issued
// is no victim candidate and the miss would go to the NT buffer.
class gk_test_corner_evict_filling extends gk_test;

  virtual function void configure();
    env.quiet();
    env.far.latency    = 400;
    env.far.wr_latency = 100;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 8;
  endfunction

  function gk_mem_burst far_burst(gk_mem_burst log [$], int mark, bit [47:0] sub);
    for (int index = mark; index < log.size(); index++)
      if (log[index].addr[47:8] == sub[47:8]) return log[index];
    return null;
  endfunction

  virtual task run();
    bring_up();
    part_config(1, 0, capacity(), 1);
    env.commit();

    for (int round = 0; round < 12; round++) begin
      int          set    = 1200 + round;
      bit [47:0]   a      = env.addr(set, 1, 0, 0);
      bit [47:0]   b      = env.addr(set, 2, 0, 0);
      bit [47:0]   dirty  = a | 48'h300;
      bit [47:0]   absent = a | 48'h900;
      int          delay  = 5 + 40 * (round % 4);
      int          rd_mark;
      int          wr_mark;
      gk_mem_burst fill;
      gk_mem_burst back;

      // A holds one dirty subsector in way 0
      env.write(0, 1, dirty, 7, 5);
      env.wait_cycles(200);
      rd_mark = env.far.rd_log.size();
      wr_mark = env.far.wr_log.size();

      // Fill of another subsector of A, then a miss on B in the same way
      env.master[0].send(env.make_read(0, 1, absent | 48'((round % 4) * 64), 7, 5, 1, 1));
      for (int count = 0; count < 2000 && far_burst(env.far.rd_log, rd_mark, absent) == null; count++)
        env.wait_cycles(1);
      if (far_burst(env.far.rd_log, rd_mark, absent) == null)
        gk_tb::error($sformatf("round %0d: no far read of %012h before the miss", round, absent));
      env.wait_cycles(delay);
      case (round % 3)
        0: env.master[1 % env.num_sp].send(env.make_read(1 % env.num_sp, 1, b | 48'h500, 7, 5,
                                                         1, 2));
        1: env.master[1 % env.num_sp].send(env.make_write(1 % env.num_sp, 1, b | 48'h500, 7, 5,
                                                          1, 2, 1'b1));
        default: env.master[1 % env.num_sp].send(env.make_write(1 % env.num_sp, 1,
                                                                b | 48'h520, 1, 4, 1, 2, 1'b0));
      endcase
      env.wait_idle();
      env.wait_cycles(600);

      fill = far_burst(env.far.rd_log, rd_mark, absent);
      back = far_burst(env.far.wr_log, wr_mark, dirty);
      if (fill == null) gk_tb::error($sformatf("round %0d: no far read of %012h", round, absent));
      else if (back == null)
        gk_tb::error($sformatf("round %0d: dirty subsector %012h of the evicted sector never written back",
                               round, dirty));
      else if (back.t_accept < fill.t_done)
        gk_tb::error($sformatf("round %0d: dirty subsector %012h written back at %0d from a way that the fill of %012h kept busy until %0d",
                               round, dirty, back.t_accept, absent, fill.t_done));
      if (far_burst(env.far.wr_log, wr_mark, absent) != null)
        gk_tb::error($sformatf("round %0d: clean subsector %012h written back", round, absent));

      // Both sectors read back
      env.read(0, 1, absent, 7, 5);
      env.read(0, 1, dirty, 7, 5);
      env.read(1 % env.num_sp, 1, b | 48'h500, 7, 5);
    end
    env.clean_and_check_image();
  endtask

endclass
