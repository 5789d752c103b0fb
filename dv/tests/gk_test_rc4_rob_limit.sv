// ============================================================================
// gk_test_rc4_rob_limit.sv : reserved reorder space within the upstream limit
// ============================================================================
// As rc4_rob_reserve, but partition 1 fills the reorder buffer with 256-byte
// hits, so the port holds no more read bursts and pieces than the upstream
// limit of the specification allows.
class gk_test_rc4_rob_limit extends gk_test;

  localparam int UPSTREAM_BURSTS = 48;
  localparam int UPSTREAM_PIECES = 64;

  virtual function void configure();
    env.quiet();
    env.master[0].max_outstanding = 512;
    env.watchdog_limit            = 20000;
  endfunction

  virtual task run();
    int        shared = 128 - 4 * env.num_parts;
    int        hits   = shared / 4;
    bit [47:0] warm1  = env.addr(1650, 1, 0, 0);
    bit [47:0] warm2  = env.addr(1651, 1, 0, 0);
    gk_axi_txn miss;
    gk_axi_txn other;
    bring_up();
    for (int sub = 0; sub < 16; sub++) begin
      env.read(0, 1, warm1 | 48'(sub << 8), 7, 5);
      env.read(0, 2, warm2 | 48'(sub << 8), 7, 5);
    end

    // One burst and one piece each: the miss, the hits and partition 2's read
    if (hits + 2 > UPSTREAM_BURSTS || hits + 2 > UPSTREAM_PIECES)
      gk_tb::error($sformatf("%0d read bursts exceed the upstream limit", hits + 2));

    // Slow miss, then hits of the same ID that must wait behind it. Each
    // holds four reorder slots, so partition 1 takes its reserve and every
    // shared slot.
    env.far.latency = 4000;
    miss = env.make_read(0, 1, env.addr(1652, 1, 0, 0), 7, 5, 1, 1);
    env.master[0].send(miss);
    for (int index = 0; index < hits; index++)
      env.master[0].send(env.make_read(0, 1, warm1 | 48'(256 * (index % 16)), 7, 5, 1, 1));
    other = env.make_read(0, 2, warm2 | 48'h100, 1, 5, 1, 2);
    env.master[0].send(other);
    env.master[0].wait_txn(other);
    if (!miss.done && other.t_done - other.t_addr > 1000)
      gk_tb::error($sformatf("partition 2 read took %0d cycles", other.t_done - other.t_addr));
    if (miss.done)
      gk_tb::error("partition 2 read completed only after the slow miss");
    $display("GK_FIGURE %-28s %8d %-12s", "reserved-slot read latency",
             other.t_done - other.t_addr, "cycles");
    env.wait_idle();
    env.far.latency = 150;
  endtask

endclass
