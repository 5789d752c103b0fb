// ============================================================================
// gk_test_nt_all_busy.sv : sector miss whose only candidate way is busy
// ============================================================================
// Partition 1 holds one way of the set. A read of A installs A there, and
// while its slow fill keeps the way busy a read of B misses in the same set.
// B must wait for the way instead of going to the NT buffer, and then
// evicts A, whose clear reuse bit makes its hint non-temporal. The expected
// counts follow the specification's placement rule.
class gk_test_nt_all_busy extends gk_test;

  int set = 1370;

  virtual function void configure();
    env.far.latency = 400;
  endfunction

  task automatic read_counts(int part, output longint unsigned hits, output longint unsigned misses);
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_HITS), hits);
    env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_MISSES), misses);
  endtask

  virtual task run();
    bit [47:0]       a = env.addr(set, 1, 0, 0);
    bit [47:0]       b = env.addr(set, 2, 0, 0);
    int              other = 1 % env.num_sp;
    gk_axi_txn       first;
    gk_axi_txn       second;
    longint unsigned hits;
    longint unsigned misses;
    bring_up();
    part_config(1, 0, capacity(), 1);
    env.commit();

    // B misses while the fill of A holds the only way
    first  = env.make_read(0, 1, a, 7, 5, 1, 1);
    second = env.make_read(other, 1, b, 7, 5, 1, 2);
    fork
      env.master[0].send(first);
      begin
        env.wait_cycles(30);
        env.master[other].send(second);
      end
    join
    env.master[0].wait_txn(first);
    env.master[other].wait_txn(second);
    read_counts(1, hits, misses);
    if (hits != 0 || misses != 2)
      gk_tb::error($sformatf("after the pair: %0d hits and %0d misses, expected 0 and 2", hits,
                             misses));

    // A misses into the NT buffer, and B hits in the way it took
    env.read(0, 1, a, 7, 5);
    env.read(other, 1, b, 7, 5);
    env.write(0, 1, b | 48'h40, 0, 5);
    env.read(other, 1, b, 7, 5);
    read_counts(1, hits, misses);
    $display("GK_FIGURE %-28s %8d %-12s target %0d", "all-busy misses", misses, "misses", 3);
    $display("GK_FIGURE %-28s %8d %-12s target %0d", "all-busy hits", hits, "hits", 3);
    if (hits != 3 || misses != 3)
      gk_tb::error($sformatf("after the re-reads: %0d hits and %0d misses, expected 3 and 3", hits,
                             misses));
    env.wait_idle();
    env.clean_and_check_image();
  endtask

endclass
