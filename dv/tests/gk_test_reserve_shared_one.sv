// ============================================================================
// gk_test_reserve_shared_one.sv : one shared tracker entry on an idle block
// ============================================================================
// The last partition reserves all of the pool but one entry and stays idle,
// so the shared part is a single entry and fewer than the slave ports. Single
// reads of partitions with no reserve then go to every port in turn, each
// alone on an otherwise idle block, and each must be answered because the
// shared entry is free whenever a read arrives.
//
// The answer bound is T_p of the reset weights for the piece to reach the
// tracker, the read-hit latency, the far and near latencies set below and
// 64 cycles of lookup, fill and data return. A read that is not answered in
// that time ends the run, because later reads would no longer be alone on
// the block.
// +GK_SHARED=n leaves n shared entries instead of one.
class gk_test_reserve_shared_one extends gk_test;

  localparam int HIT_LATENCY  = 8;
  localparam int FAR_LATENCY  = 100;
  localparam int NEAR_LATENCY = 60;
  localparam int MARGIN       = 64;
  localparam int FIRST_SET    = 16;
  localparam int SHUFFLED     = 3;
  localparam int RANDOM_READS = 16;

  int     reads;
  longint worst;
  int     worst_port;
  int     shared = 1;

  virtual function void configure();
    void'($value$plusargs("GK_SHARED=%d", shared));
    env.exact_mode();
    env.quiet();
    env.far.latency  = FAR_LATENCY;
    env.near.latency = NEAR_LATENCY;
  endfunction

  function int allocation_bound();
    int others = env.num_parts - 1;
    return 2 * (others + 2) * (3 * env.num_sp + 1) + 2;
  endfunction

  function int answer_bound();
    return allocation_bound() + HIT_LATENCY + FAR_LATENCY + NEAR_LATENCY + MARGIN;
  endfunction

  // --------------------------------------------------------------------------
  // One read, alone on the block
  // --------------------------------------------------------------------------
  // Reads go in pairs to one subsector, so the first of a pair is a sector
  // miss and the second a hit at the next port of the order.
  task automatic single_read(int port, string order_name, int step);
    int        pair   = reads / 2;
    int        part   = pair % (env.num_parts - 1);
    bit [47:0] target = env.addr(FIRST_SET + pair, 3, pair % 16, 32 * (reads % 8));
    gk_axi_txn txn    = env.make_read(port, part, target, 0, 5, 1, 10 + reads % 8);
    gk_near_op expected [$];
    int        rd_mark = env.far.rd_log.size();
    longint    sent;
    longint    start;
    longint    latency;

    env.near_rd_mark = env.near.rd_log.size();
    env.near_wr_mark = env.near.wr_log.size();
    env.master[port].send(txn);
    sent = gk_tb::cycle;
    do begin
      @(posedge env.ctrl.clk);
      start = (txn.t_addr != 0) ? txn.t_addr : sent;
    end while (!txn.done && gk_tb::cycle - start <= answer_bound());

    if (!txn.done) begin
      string address_state = "AR accepted";
      if (txn.t_addr == 0) address_state = "AR not accepted";
      gk_tb::error($sformatf("%s order, step %0d: read of partition %0d at port %0d not answered within %0d cycles (%s, %s, %0d R beats)",
                             order_name, step, part, port, answer_bound(), txn.sprint(),
                             address_state, txn.rdata.size()));
      gk_tb::info($sformatf("%0d reads answered before it, longest %0d cycles", reads, worst));
      $display("GK_RESULT FAIL %s read not answered", name);
      $fatal(1, "read not answered");
    end

    latency = txn.t_done - txn.t_addr;
    if (latency > worst) begin
      worst      = latency;
      worst_port = port;
    end
    gk_tb::info($sformatf("%s order, step %0d: port %0d, partition %0d answered in %0d cycles", order_name,
                          step, port, part, latency));

    // Far and near transfers and counts against the model
    env.collect_far_ops();
    env.predict_near_ops(expected);
    env.check_far_reads(rd_mark, txn.sprint());
    env.check_near_ops(expected, txn.sprint());
    env.check_lookup_counts(part, txn.sprint());
    env.wait_near_writes();
    reads++;
  endtask

  task automatic run_order(string order_name, int order[$]);
    foreach (order[step]) single_read(order[step], order_name, step);
  endtask

  // --------------------------------------------------------------------------
  // Port orders
  // --------------------------------------------------------------------------
  function void shuffle(ref int order[$]);
    for (int index = order.size() - 1; index > 0; index--) begin
      int other = $urandom_range(index);
      int value = order[index];
      order[index] = order[other];
      order[other] = value;
    end
  endfunction

  virtual task run();
    int        pool;
    int        last = env.num_parts - 1;
    int        expected;
    int        order [$];
    bit [31:0] word;
    bring_up();

    // Reserve all but one entry of the pool for the last partition
    env.apb.read(gk_reg_map::REG_TRACKERS, word);
    pool = int'(word[15:8]);
    if (pool != (env.small_build ? 30 : 126))
      gk_tb::error($sformatf("TRACKERS.POOL reads %0d", pool));
    env.set_part(last, gk_model_pkg::GK_PART_RESERVE, pool - shared);
    env.commit_start(expected);
    env.commit_wait(expected);
    env.apb.read_expect(gk_reg_map::REG_COMMIT_STATUS, 32'h1, 32'hffff_ffff,
                        $sformatf("COMMIT_STATUS after PART_RESERVE %0d = %0d", last, pool - shared));
    gk_tb::info($sformatf("partition %0d reserves %0d of %0d entries, bound %0d cycles per read",
                          last, pool - shared, pool, answer_bound()));

    // Fixed orders
    for (int port = 0; port < env.num_sp; port++) order.push_back(port);
    run_order("ascending", order);
    order.reverse();
    run_order("descending", order);

    // Shuffled orders, then ports drawn at random
    for (int round = 0; round < SHUFFLED; round++) begin
      shuffle(order);
      run_order($sformatf("shuffled %0d", round), order);
    end
    order.delete();
    for (int step = 0; step < RANDOM_READS; step++) order.push_back($urandom_range(env.num_sp - 1));
    run_order("random", order);

    $display("GK_FIGURE %-28s %8d %-12s at port %0d, %0d reads", "shared read latency, worst",
             worst, "cycles", worst_port, reads);
    report("shared read answer, worst", real'(worst), "cycles", "<=", real'(answer_bound()));
  endtask

endclass
