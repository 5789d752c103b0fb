// ============================================================================
// gk_test_corner_evict_filling.sv : eviction while another subsector fills
// ============================================================================
// Partition 1 may fill only way 0, and a sector miss in the set meets a fill
// of another subsector of the resident sector. Once that fill is issued the
// way is a candidate, so the miss waits for the fill to end and evicts the
// sector. Before the issue the way is passed over, so the miss finds no
// candidate and goes to the NT buffer.
class gk_test_corner_evict_filling extends gk_test;

  virtual function void configure();
    env.quiet();
    env.far.latency    = 400;
    env.far.wr_latency = 100;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 24;
  endfunction

  // Fill limit and the partition that holds it
  localparam int FILL_LIMIT = 40;
  localparam int HOLD_PART  = 2;
  localparam int HOLD_TAG   = 7;
  localparam int HOLD_SET   = 300;

  bit [47:0] held [$];

  // Far reads of the holding fills in flight at one cycle. Each holds a
  // fill and eviction buffer from its issue until its data has arrived.
  function int held_in_flight(longint at);
    int count = 0;
    foreach (env.far.rd_log[index])
      foreach (held[sub])
        if (env.far.rd_log[index].addr[47:8] == held[sub][47:8] &&
            env.far.rd_log[index].t_accept <= at &&
            (env.far.rd_log[index].t_done == 0 || env.far.rd_log[index].t_done > at))
          count++;
    return count;
  endfunction

  function int held_low(longint first, longint last);
    int low = FILL_LIMIT;
    for (longint at = first; at <= last; at++) begin
      int count = held_in_flight(at);
      if (count < low) low = count;
    end
    return low;
  endfunction

  function gk_mem_burst near_write(int mark, int set, int way, int sub);
    for (int index = mark; index < env.near.wr_log.size(); index++) begin
      bit [47:0] addr = env.near.wr_log[index].addr;
      if (int'(addr >> (12 + env.way_bits)) == set && int'(addr >> 12) % env.ways == way &&
          int'(addr[11:8]) == sub)
        return env.near.wr_log[index];
    end
    return null;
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
      int          near_mark;
      gk_mem_burst fill;
      gk_mem_burst filled;
      gk_mem_burst back;

      // A holds one dirty subsector in way 0
      env.write(0, 1, dirty, 7, 5);
      env.wait_cycles(200);
      rd_mark   = env.far.rd_log.size();
      wr_mark   = env.far.wr_log.size();
      near_mark = env.near.wr_log.size();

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

      // The fill ends with the near B of its write to way 0
      fill   = far_burst(env.far.rd_log, rd_mark, absent);
      filled = near_write(near_mark, set, 0, 9);
      back   = far_burst(env.far.wr_log, wr_mark, dirty);
      if (fill == null) gk_tb::error($sformatf("round %0d: no far read of %012h", round, absent));
      else if (filled == null)
        gk_tb::error($sformatf("round %0d: no near write of the fill of %012h to way 0", round,
                               absent));
      else if (back == null)
        gk_tb::error($sformatf("round %0d: dirty subsector %012h of the evicted sector never written back",
                               round, dirty));
      else if (back.t_accept < filled.t_done)
        gk_tb::error($sformatf("round %0d: dirty subsector %012h written back at %0d from a way that the fill of %012h kept busy until %0d",
                               round, dirty, back.t_accept, absent, filled.t_done));
      if (far_burst(env.far.wr_log, wr_mark, absent) != null)
        gk_tb::error($sformatf("round %0d: clean subsector %012h written back", round, absent));

      // Both sectors read back
      env.read(0, 1, absent, 7, 5);
      env.read(0, 1, dirty, 7, 5);
      env.read(1 % env.num_sp, 1, b | 48'h500, 7, 5);
    end

    for (int round = 0; round < 3; round++) pass_over(round);
    env.clean_and_check_image();
  endtask

  // --------------------------------------------------------------------------
  // Miss before the fill is issued
  // --------------------------------------------------------------------------
  // Partition 2 holds the fill limit with fills in flight, so the fill of A
  // cannot be issued. A full write of sector B, which needs no far read, is
  // looked up between its AW handshake and its B response.
  task automatic pass_over(int round);
    int          set    = 1212 + round;
    bit [47:0]   a      = env.addr(set, 1, 0, 0);
    bit [47:0]   b      = env.addr(set, 2, 0, 0);
    bit [47:0]   dirty  = a | 48'h300;
    bit [47:0]   absent = a | 48'h900;
    int          delay  = 40 * (round + 1);
    int          rd_mark;
    int          wr_mark;
    int          near_mark;
    int          low;
    gk_axi_txn   fill;
    gk_axi_txn   write;
    gk_mem_burst back;

    // A holds one dirty subsector in way 0
    env.write(0, 1, dirty, 7, 5);
    env.wait_cycles(200);
    wr_mark   = env.far.wr_log.size();
    near_mark = env.near.wr_log.size();

    // Fill limit held by partition 2
    held.delete();
    for (int index = 0; index < FILL_LIMIT; index++) begin
      int        port = index % env.num_sp;
      gk_axi_txn txn  = env.make_read(port, HOLD_PART,
                                      env.addr(HOLD_SET + FILL_LIMIT * round + index, HOLD_TAG,
                                               0, 0), 7, 5, 1, 3);
      held.push_back(txn.addr);
      env.master[port].send(txn);
    end
    for (int count = 0; count < 2000 && held_in_flight(gk_tb::cycle) < FILL_LIMIT; count++)
      env.wait_cycles(1);
    if (held_in_flight(gk_tb::cycle) < FILL_LIMIT) begin
      gk_tb::error($sformatf("pass-over round %0d: set-up: %0d of the %0d holding fills in flight",
                             round, held_in_flight(gk_tb::cycle), FILL_LIMIT));
      return;
    end

    // Fill of another subsector of A, then a full write of B. The write
    // follows the read's AR by 40 cycles or more, so that the read is
    // looked up first.
    fill = env.make_read(0, 1, absent, 7, 5, 1, 1);
    env.master[0].send(fill);
    while (fill.t_addr == 0) env.wait_cycles(1);
    env.wait_cycles(delay);
    write = env.make_write(1 % env.num_sp, 1, b | 48'h500, 7, 5, 1, 2, 1'b1);
    env.master[1 % env.num_sp].send(write);
    env.wait_idle();
    env.wait_cycles(600);

    // The fill limit was held from the write's AW to its B, so the fill of
    // A was not issued when the write was looked up
    low = held_low(write.t_addr, write.t_done);
    gk_tb::info($sformatf("pass-over round %0d: write %0d cycles after the read's AR, B after %0d cycles, at least %0d holding fills in flight",
                          round, write.t_addr - fill.t_addr, write.t_done - write.t_addr, low));
    if (low < FILL_LIMIT) begin
      gk_tb::error($sformatf("pass-over round %0d: set-up: only %0d holding fills in flight between the write's AW at %0d and its B at %0d",
                             round, low, write.t_addr, write.t_done));
      return;
    end

    // B went to the NT buffer, and A stayed in way 0 with its fill
    back = null;
    for (int index = wr_mark; index < env.far.wr_log.size(); index++)
      if (env.far.wr_log[index].addr[47:8] == dirty[47:8]) back = env.far.wr_log[index];
    check("pass_over", back == null,
          $sformatf("pass-over round %0d: dirty subsector %012h written back at %0d, so the write evicted the way of an unissued fill",
                    round, dirty, (back == null) ? 0 : back.t_accept));
    check("pass_over", near_write(near_mark, set, 0, 5) == null,
          $sformatf("pass-over round %0d: the write of %012h was placed in way 0", round,
                    b | 48'h500));
    check("pass_over", near_write(near_mark, set, 0, 9) != null,
          $sformatf("pass-over round %0d: no near write of the fill of %012h to way 0", round,
                    absent));

    // All three subsectors hit
    rd_mark = env.far.rd_log.size();
    env.read(0, 1, absent, 7, 5);
    env.read(0, 1, dirty, 7, 5);
    env.read(1 % env.num_sp, 1, b | 48'h500, 7, 5);
    check("pass_over", env.far.rd_log.size() == rd_mark,
          $sformatf("pass-over round %0d: %0d far reads for the read-back of A and B", round,
                    env.far.rd_log.size() - rd_mark));
  endtask

endclass
