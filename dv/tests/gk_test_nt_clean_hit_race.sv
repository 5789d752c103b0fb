// ============================================================================
// gk_test_nt_clean_hit_race.sv : NT write hits racing the clean's NT walk
// ============================================================================
// Each WRAP write wraps inside one 64-byte beat of an absent NT subsector,
// so its first piece fills an NT entry and pins it, and its wrapped piece
// waits as a write hit. The fills are held in far memory while a whole-cache
// clean reaches the NT buffer, so the walk waits on every pinned entry and
// retries it as each fill ends, just as the waiting piece replays. Neither
// may win in a way that leaves the piece's bytes out of far memory. Which of
// the two reaches the entry first depends on the replay and retry phases, so
// every round races many entries.
class gk_test_nt_clean_hit_race extends gk_test;

  int set = 1950;

  task automatic whole_clean(output longint cycles);
    longint start = gk_tb::cycle;
    env.maint(gk_model_pkg::GK_MAINT_CLEAN, gk_model_pkg::GK_SCOPE_ALL, 0, 48'h0, 48'h0);
    cycles = gk_tb::cycle - start;
  endtask

  virtual task run();
    int        per_port = (env.num_sp == 4) ? 8 : 6;
    int        count    = per_port * env.num_sp;
    int        rounds   = (env.num_sp == 4) ? 2 : 4;
    longint    walk_cycles;
    longint    unused;
    bit [47:0] targets [$];
    bring_up();
    env.exact_mode();
    env.quiet();
    part_config(1, 0, capacity(), 1);
    env.commit();

    // Sectors installed in turn in a one-way partition leave with an NT hint
    for (int tag = 1; tag <= rounds * count + 1; tag++)
      env.read(0, 1, env.addr(set, tag, 0, 0), 0, 5);
    env.sb.exact = 1'b0;
    foreach (env.master[port]) env.master[port].max_outstanding = 16;

    // The clean of an almost empty cache gives the length of the walk
    whole_clean(walk_cycles);
    gk_tb::info($sformatf("whole-cache clean of the idle cache: %0d cycles", walk_cycles));

    // The fills start before the walk reaches the NT buffer and end after
    // it, so it finds every entry of the round pinned
    env.far.latency = 1000;
    for (int round = 0; round < rounds; round++) begin
      fork
        whole_clean(unused);
        begin
          env.wait_cycles(int'(walk_cycles) - 500);
          for (int index = 0; index < count; index++) begin
            int        port   = index % env.num_sp;
            int        tag    = 1 + round * count + index;
            bit [47:0] target = env.addr(set, tag, tag % 16, 8'h72);
            targets.push_back(target);
            env.master[port].send(env.make_write(port, 1, target, 15, 1, 2, index % 4, 1'b1));
          end
        end
      join
      env.wait_idle();
    end
    env.far.latency = 150;

    foreach (targets[index]) env.read(index % env.num_sp, 1, targets[index] & ~48'hff, 7, 5);
    env.wait_idle();
    env.clean_and_check_image();
  endtask

endclass
