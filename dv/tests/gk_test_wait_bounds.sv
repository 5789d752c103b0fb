// ============================================================================
// gk_test_wait_bounds.sv : request and maintenance completion bounds
// ============================================================================
// Memories answer after fixed latencies and never stall, so that the bounds
// follow from the specification's figures and the latencies set here.
//
// Part a: every port sends misses of new sectors to one set, a third of
// them writes, so each miss waits for victim ways that are busy with fills
// and write-backs. A request may wait for every other outstanding request,
// each served alone, after the reserved-tracker bound T_p:
//   age <= T_p + OUTSTANDING * (LF + LN + LN_WR + LF_WR + 4 * 4 + PIPELINE)
//
// Part b: a dirty subsector is held in the NT buffer, and every port reads
// it back to back while a clean or clean-invalidate of its sector runs.
// The walk must end within twice the specification's walk times, plus the
// read hits that can be ahead of the visit in the sector chain and the
// write-back of the entry:
//   time <= 2 * (SETS * WAYS / 4 + 64 * 10) + OUTSTANDING * HIT + LN + LF_WR + PIPELINE
//
// Part c: every port streams read misses of new sectors into three sets of
// one bank, two thirds from a partition confined to way 0 and the rest from
// one confined to the other ways, so that several misses of the bank wait for
// busy ways at once and pass the bank's victim lock. Each read must
// complete within the specification's wait bound for a miss that waits,
//   W = n * 2 * (B + 64 + 8 * N),
// plus the reserved-tracker bound ahead of its first lookup and one busy
// time for its fill after the placement.
class gk_test_wait_bounds extends gk_test;

  localparam int LF          = 120;
  localparam int LF_WR       = 120;
  localparam int LN          = 40;
  localparam int LN_WR       = 40;
  localparam int PIPELINE    = 32;
  localparam int HIT         = 32;
  localparam int PER_PORT    = 8;
  localparam int MISS_SET    = 1500;
  localparam int NT_SET      = 1700;
  localparam int NT_PART     = 7;
  localparam int LOCK_SET    = 1800;
  localparam int LOCK_SETS   = 3;
  localparam int LOCK_PART   = 5;
  localparam int OTHER_PART  = 6;
  localparam int LOCK_DEPTH  = 8;

  int        count          = 120;
  string     parts          = "ab";
  bit        hammer;
  int        hammer_threads;
  bit        watching;
  int        watch_threads;
  gk_axi_txn txns           [$];
  bit [47:0] lock_addr      [4][$];
  bit        lock_writes;

  virtual function void configure();
    void'($value$plusargs("GK_COUNT=%d", count));
    void'($value$plusargs("GK_PARTS=%s", parts));
    lock_writes = $test$plusargs("GK_LOCK_WRITES");
    env.near.latency     = LN;
    env.near.wr_latency  = LN_WR;
    env.far.latency      = LF;
    env.far.wr_latency   = LF_WR;
    env.near.never_stall = 1'b1;
    env.far.never_stall  = 1'b1;
    env.maint_limit      = 100000;
    for (int port = 0; port < env.num_sp; port++) begin
      env.master[port].set_quiet_backpressure();
      env.master[port].max_outstanding = PER_PORT;
    end
  endfunction

  // Reserved-tracker bound for the reset weights, in the specification's
  // table of that bound
  function int tracker_bound();
    return env.small_build ? 128 : 444;
  endfunction

  function int outstanding();
    return env.num_sp * PER_PORT;
  endfunction

  function longint miss_bound();
    return tracker_bound() + outstanding() * (LF + LN + LN_WR + LF_WR + 16 + PIPELINE);
  endfunction

  function longint maint_bound();
    return 2 * (env.sets * env.ways / 4 + 64 * 10) + outstanding() * HIT + LN + LF_WR + PIPELINE;
  endfunction

  // --------------------------------------------------------------------------
  // Age of every request, from its address handshake to its last response
  // --------------------------------------------------------------------------
  // Outstanding requests are checked while they wait, so that a request
  // that never completes is reported against its bound.
  task automatic age_watch(longint bound, string what);
    int first = 0;
    bit late  = 1'b0;
    while (watching && !late) begin
      env.wait_cycles(64);
      while (first < txns.size() && txns[first].done) first++;
      for (int index = first; index < txns.size() && !late; index++)
        if (!txns[index].done && txns[index].t_addr != 0 &&
            gk_tb::cycle - txns[index].t_addr > bound) begin
          gk_tb::error($sformatf("%s: %s still waiting %0d cycles after its handshake, bound %0d",
                                 what, txns[index].sprint(), gk_tb::cycle - txns[index].t_addr,
                                 bound));
          late = 1'b1;
        end
    end
    watch_threads--;
  endtask

  task automatic start_watch(longint bound, string what);
    txns.delete();
    watching      = 1'b1;
    watch_threads = 1;
    fork
      age_watch(bound, what);
    join_none
  endtask

  task automatic stop_watch();
    watching = 1'b0;
    wait (watch_threads == 0);
  endtask

  function void check_ages(longint bound, string what);
    longint worst = 0;
    foreach (txns[index]) begin
      longint age = txns[index].t_done - txns[index].t_addr;
      if (!txns[index].done) begin
        gk_tb::error($sformatf("%s: %s never completed", what, txns[index].sprint()));
        continue;
      end
      if (age > worst) worst = age;
      if (age > bound)
        gk_tb::error($sformatf("%s: %s took %0d cycles, bound %0d", what, txns[index].sprint(), age,
                               bound));
    end
    gk_tb::info($sformatf("%s: %0d requests, longest %0d cycles, bound %0d", what, txns.size(),
                          worst, bound));
    $display("GK_FIGURE %-38s %8d cycles, bound %0d", {what, " longest wait"}, worst, bound);
  endfunction

  // --------------------------------------------------------------------------
  // Part a: misses to one set from every port
  // --------------------------------------------------------------------------
  task automatic miss_port(int port);
    for (int index = 0; index < count; index++) begin
      int        tag  = 100 + index * env.num_sp + port;
      bit [47:0] addr = env.addr(MISS_SET, tag, $urandom_range(15), 32 * $urandom_range(7));
      int        id   = $urandom_range(3);
      gk_axi_txn txn;
      if (gk_tb::chance(33))
        txn = env.make_write(port, port % env.num_parts, addr, 0, 5, 1, id, gk_tb::chance(50));
      else txn = env.make_read(port, port % env.num_parts, addr, 0, 5, 1, id);
      txns.push_back(txn);
      env.master[port].send(txn);
    end
  endtask

  task automatic same_set_misses();
    start_watch(miss_bound(), "misses to one set");
    fork
      begin
        for (int port = 0; port < env.num_sp; port++) begin
          automatic int p = port;
          fork
            miss_port(p);
          join_none
        end
        wait fork;
      end
    join
    env.wait_idle();
    stop_watch();
    check_ages(miss_bound(), "misses to one set");
  endtask

  // --------------------------------------------------------------------------
  // Part b: maintenance of an NT entry under read hits
  // --------------------------------------------------------------------------
  task automatic hammer_port(int port, bit [47:0] addr);
    int index = 0;
    while (hammer) begin
      gk_axi_txn txn = env.make_read(port, NT_PART, addr | 48'(32 * (index % 8)), 0, 5, 1,
                                     index % 4);
      txns.push_back(txn);
      env.master[port].send(txn);
      index++;
    end
    hammer_threads--;
  endtask

  // The reads stop once the operation completes or its bound has passed,
  // so a walk starved by them is reported and still completes afterwards
  task automatic nt_maintenance(int op, bit by_part);
    bit [47:0] addr      = env.addr(NT_SET, 1 + op, 5, 0);
    int        rd_mark;
    int        wr_mark;
    int        written   = 0;
    longint    start;
    longint    finish    = 0;
    longint    stopped   = 0;
    bit        completed = 1'b0;
    string     op_name   = "clean";
    string     scope     = "range";
    string     what;
    if (op != gk_model_pkg::GK_MAINT_CLEAN) op_name = "clean-invalidate";
    if (by_part) scope = "partition";
    what = $sformatf("%s by %s of an NT entry under read hits", op_name, scope);

    // Dirty NT entry: a full write of an absent subsector needs no fetch
    rd_mark = env.far.rd_log.size();
    env.master[0].execute(env.make_write(0, NT_PART, addr, 7, 5, 1, 0, 1'b1));
    env.master[0].execute(env.make_read(0, NT_PART, addr, 7, 5, 1, 0));
    for (int index = rd_mark; index < env.far.rd_log.size(); index++)
      if (env.far.rd_log[index].addr[47:8] == addr[47:8])
        gk_tb::error($sformatf("%s: the full write of %012h was fetched", what, addr));

    start_watch(maint_bound(), what);
    hammer         = 1'b1;
    hammer_threads = env.num_sp;
    for (int port = 0; port < env.num_sp; port++) begin
      automatic int p = port;
      fork
        hammer_port(p, addr);
      join_none
    end
    env.wait_cycles(200);

    wr_mark = env.far.wr_log.size();
    start   = gk_tb::cycle;
    fork
      begin
        if (by_part)
          env.maint_status(op, gk_model_pkg::GK_SCOPE_PART, NT_PART, '0, '0, completed);
        else env.maint_status(op, gk_model_pkg::GK_SCOPE_RANGE, 0, addr, addr, completed);
        finish = gk_tb::cycle;
      end
    join_none
    while (finish == 0 && gk_tb::cycle - start <= maint_bound()) env.wait_cycles(1);
    if (finish != 0) env.wait_cycles(200);
    stopped = gk_tb::cycle;
    hammer  = 1'b0;
    wait (hammer_threads == 0);
    env.wait_idle();
    stop_watch();
    wait (finish != 0);

    // The dirty subsector must have been written back by the operation
    for (int index = wr_mark; index < env.far.wr_log.size(); index++)
      if (env.far.wr_log[index].addr[47:8] == addr[47:8] && env.far.wr_log[index].t_accept <= finish)
        written++;
    if (!completed) gk_tb::error($sformatf("%s: not completed", what));
    else if (written != 1)
      gk_tb::error($sformatf("%s: %0d far writes of %012h before completion, expected 1", what,
                             written, addr));
    if (finish - start > maint_bound())
      gk_tb::error($sformatf("%s: completed after %0d cycles, %0d cycles after the reads stopped at the bound of %0d",
                             what, finish - start, finish - stopped, maint_bound()));
    gk_tb::info($sformatf("%s: completed after %0d cycles, bound %0d, with %0d read hits", what,
                          finish - start, maint_bound(), txns.size()));
    $display("GK_FIGURE %-38s %8d cycles, bound %0d", "NT maintenance under hits", finish - start,
             maint_bound());
    check_ages(maint_bound(), {what, ", reads"});
  endtask

  // --------------------------------------------------------------------------
  // Part c: misses of one bank passing the victim lock
  // --------------------------------------------------------------------------
  // A way is kept busy by one fill at a time, which may wait for the
  // read-out of a dirty victim and queue behind one far burst and one near
  // burst of every other outstanding request.
  function longint lock_busy(int requests);
    return LF + 4 + LN + LN_WR + 4 + 16 * requests + 2 * PIPELINE;
  endfunction

  function longint lock_turn(int requests);
    return 2 * (lock_busy(requests) + 64 + 8 * requests);
  endfunction

  function longint lock_bound(int waiters, int requests);
    return tracker_bound() + PIPELINE + waiters * lock_turn(requests) + lock_busy(requests) +
        PIPELINE;
  endfunction

  function int set_of(gk_axi_txn txn);
    return int'(txn.addr >> 12) & (env.sets - 1);
  endfunction

  function int lock_part(int index);
    return (index % 3 == 2) ? OTHER_PART : LOCK_PART;
  endfunction

  // Evicted sectors that were never reused leave non-temporal hints, and a
  // new sector that shares one would go to the NT buffer. Every sector of
  // the stream therefore takes a tag whose hint entry no other one uses.
  function void lock_addresses();
    int used [int];
    int tag = 100;
    foreach (lock_addr[port]) lock_addr[port].delete();
    for (int index = 0; index < count; index++)
      for (int port = 0; port < env.num_sp; port++) begin
        int        serial = index * env.num_sp + port;
        int        set    = LOCK_SET + 4 * (serial % LOCK_SETS);
        int        hint;
        bit [47:0] addr;
        do begin
          addr = env.addr(set, tag, serial % 16, 32 * (serial % 8));
          hint = gk_model_pkg::gk_model_hint_index(longint'(addr), lock_part(index));
          tag++;
        end while (used.exists(hint));
        used[hint] = 1;
        lock_addr[port].push_back(addr);
      end
  endfunction

  // With GK_LOCK_WRITES the third request of each group is a full write of
  // another subsector of the port's last sector in way 0, so that writes
  // meet the locked way and victims are dirty
  task automatic lock_port(int port);
    for (int index = 0; index < count; index++) begin
      gk_axi_txn txn;
      if (lock_writes && index % 3 == 2) begin
        bit [47:0] addr = lock_addr[port][index-1] & ~48'hfff;
        txn = env.make_write(port, LOCK_PART, addr | (48'((index + port) % 16) << 8), 7, 5, 1,
                             index % 256, 1'b1);
      end else begin
        txn = env.make_read(port, lock_part(index), lock_addr[port][index], 0, 5, 1, index % 256);
      end
      txns.push_back(txn);
      env.master[port].send(txn);
    end
  endtask

  // Every request of the stream is taken as a sector miss of the bank that
  // may wait, so n counts the requests whose lifetime overlaps a read's.
  // Only the reads, which are all sector misses, are held to the bound.
  task automatic lock_waiters();
    longint worst       = 0;
    longint worst_bound = 0;
    int     worst_txn   = 0;
    int     overtaken   = 0;
    int     requests    = env.num_sp * LOCK_DEPTH;
    int     most        = 0;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = LOCK_DEPTH;
    part_config(LOCK_PART, 0, capacity(), 1);
    part_config(OTHER_PART, 0, capacity(), all_ways() & ~1);
    env.commit();

    lock_addresses();
    start_watch(lock_bound(count * env.num_sp, requests), "misses passing the victim lock");
    fork
      begin
        for (int port = 0; port < env.num_sp; port++) begin
          automatic int p = port;
          fork
            lock_port(p);
          join_none
        end
        wait fork;
      end
    join
    env.wait_idle();
    stop_watch();

    foreach (txns[index]) begin
      int     waiters = 0;
      longint age;
      longint bound;
      if (!txns[index].done) begin
        gk_tb::error($sformatf("victim lock: %s never completed", txns[index].sprint()));
        continue;
      end
      foreach (txns[other])
        if (txns[other].t_addr <= txns[index].t_done && txns[other].t_done >= txns[index].t_addr)
          waiters++;
      if (txns[index].is_write) continue;
      age   = txns[index].t_done - txns[index].t_addr;
      bound = lock_bound(waiters, requests);
      if (waiters > most) most = waiters;
      if (age > worst) begin
        worst       = age;
        worst_bound = bound;
        worst_txn   = index;
      end
      if (age > bound)
        gk_tb::error($sformatf("victim lock: %s took %0d cycles, bound %0d for n = %0d and N = %0d",
                               txns[index].sprint(), age, bound, waiters, requests));
    end
    gk_tb::info($sformatf("victim lock: %0d requests, longest read %0d cycles against %0d, n at most %0d, B taken as %0d",
                          txns.size(), worst, worst_bound, most, lock_busy(requests)));

    // Younger reads of the same one-way set that completed first were
    // placed in its way ahead of the longest read. The bound allows this,
    // so the count is reported and not checked.
    foreach (txns[other])
      if (txns[worst_txn].part == LOCK_PART && txns[other].part == LOCK_PART &&
          !txns[other].is_write &&
          set_of(txns[other]) == set_of(txns[worst_txn]) &&
          txns[other].t_addr > txns[worst_txn].t_addr &&
          txns[other].t_done < txns[worst_txn].t_done)
        overtaken++;
    gk_tb::info($sformatf("victim lock: the longest read, %s, was passed by %0d younger reads of its set",
                          txns[worst_txn].sprint(), overtaken));

    // The case needs three misses of the bank waiting at once. A read of
    // the one-way partition that returns its last beat at t_done was placed
    // no later than t_done - LF, and only one read of a set can be placed
    // and not yet written at any time, so all but one of the reads of a set
    // whose span [t_addr, t_done - LF] holds a cycle are waiting in it.
    most = 0;
    foreach (txns[index]) begin
      int waiting = 0;
      for (int set = 0; set < LOCK_SETS; set++) begin
        int open = 0;
        foreach (txns[other])
          if (txns[other].part == LOCK_PART && !txns[other].is_write &&
              set_of(txns[other]) == LOCK_SET + 4 * set &&
              txns[other].t_addr <= txns[index].t_addr &&
              txns[other].t_done - LF >= txns[index].t_addr)
            open++;
        if (open > 1) waiting += open - 1;
      end
      if (waiting > most) most = waiting;
    end
    gk_tb::info($sformatf("victim lock: at least %0d misses of the bank waiting at once", most));
    if (most < 3)
      gk_tb::error($sformatf("victim lock: at most %0d misses were seen waiting at once, the case needs 3",
                             most));
    $display("GK_FIGURE %-38s %8d cycles, bound %0d", "miss waiting for the victim lock", worst,
             worst_bound);
  endtask

  function bit selected(string part);
    for (int index = 0; index < parts.len(); index++)
      if (parts.substr(index, index) == part) return 1'b1;
    return 1'b0;
  endfunction

  virtual task run();
    bring_up();
    part_config(NT_PART, 0, 0, all_ways());
    env.commit();

    // The large build runs the parts as separate seeds to keep each run
    // short
    if (selected("a")) same_set_misses();
    if (selected("b"))
      nt_maintenance(gk_tb::chance(50) ? gk_model_pkg::GK_MAINT_CLEAN :
                     gk_model_pkg::GK_MAINT_CLEAN_INV, gk_tb::chance(50));
    if (selected("c")) lock_waiters();
    env.clean_and_check_image();
  endtask

endclass
