// ============================================================================
// gk_test_rc4_rob_reserve.sv : reserved reorder space keeps a partition going
// ============================================================================
// Partition 1 fills its reserved slots and the whole shared part of the
// port's reorder buffer with hits held behind a slow miss of the same ID.
// A hit of partition 2 must still complete through its own reserved slots.
class gk_test_rc4_rob_reserve extends gk_test;

  virtual function void configure();
    env.quiet();
    env.master[0].max_outstanding = 512;
    env.watchdog_limit            = 20000;
  endfunction

  virtual task run();
    int        shared = 128 - 4 * env.num_parts;
    bit [47:0] warm1  = env.addr(1650, 1, 0, 0);
    bit [47:0] warm2  = env.addr(1651, 1, 0, 0);
    gk_axi_txn miss;
    gk_axi_txn other;
    bring_up();
    for (int sub = 0; sub < 16; sub++) begin
      env.read(0, 1, warm1 | 48'(sub << 8), 7, 5);
      env.read(0, 2, warm2 | 48'(sub << 8), 7, 5);
    end

    // Slow miss, then hits of the same ID that must wait behind it
    env.far.latency = 4000;
    miss = env.make_read(0, 1, env.addr(1652, 1, 0, 0), 1, 5, 1, 1);
    env.master[0].send(miss);
    for (int index = 0; index < 4 + shared - 1; index++)
      env.master[0].send(env.make_read(0, 1, warm1 | 48'(64 * (index % 64)), 1, 5, 1, 1));
    other = env.make_read(0, 2, warm2 | 48'h100, 1, 5, 1, 2);
    env.master[0].send(other);
    env.master[0].wait_txn(other);
    check("reserved_read", miss.done || other.t_done - other.t_addr <= 1000,
          $sformatf("partition 2 read took %0d cycles", other.t_done - other.t_addr));
    check("reserved_read", !miss.done, "partition 2 read completed only after the slow miss");
    $display("GK_FIGURE %-28s %8d %-12s", "reserved-slot read latency",
             other.t_done - other.t_addr, "cycles");
    env.wait_idle();
    env.far.latency = 150;
  endtask

endclass
