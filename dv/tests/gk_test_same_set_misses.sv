// ============================================================================
// gk_test_same_set_misses.sv : back-to-back misses to one set, victim order
// ============================================================================
// The misses leave one port with one ID, so the tag pipeline decides them
// in issue order, and every victim must be the one the model picks when it
// performs them one after another. The first batch replaces every way of
// the full set once, so no miss finds its sequential victim busy. The
// second batch starts when the first has written near memory and replaces
// ways that the first installed. A miss that finds its sequential victim
// still filling takes another way or the NT buffer, depending on when the
// older fills complete, so no batch has more misses than ways.
class gk_test_same_set_misses extends gk_test;

  int set  = 360;
  int part = 7;

  task automatic compare_plru(string what);
    int bits;
    env.wait_cycles(16);
    env.plru_row(set, bits);
    if (bits != int'(gk_model_pkg::gk_model_plru(set)))
      gk_tb::error($sformatf("%s: pseudo-LRU array holds %04h, model %04h", what, bits,
                             gk_model_pkg::gk_model_plru(set)));
  endtask

  // The model performs the misses in order before any is issued, and the
  // design then runs them together
  task automatic batch(int first, int count, string what);
    gk_axi_txn txns     [$];
    gk_near_op expected [$];
    int        rd_mark = env.far.rd_log.size();
    env.near_rd_mark = env.near.rd_log.size();
    env.near_wr_mark = env.near.wr_log.size();
    for (int index = first; index < first + count; index++) begin
      gk_axi_txn txn = env.make_read(0, part, env.addr(set, 100 + index, index % 16, 32), 0, 5, 1,
                                     1);
      int        handle;
      handle = gk_model_pkg::gk_model_begin(0, part, 1, 0, longint'(txn.addr), 0, 5, 1);
      if (gk_model_pkg::gk_model_exec(handle) != 1)
        gk_tb::error($sformatf("model exec: %s", gk_model_pkg::gk_model_error()));
      expect_kind("a new sector", gk_model_pkg::GK_KIND_SECTOR_MISS);
      env.collect_far_ops();
      env.predict_near_ops(expected);
      void'(gk_model_pkg::gk_model_done(handle));
      txns.push_back(txn);
    end

    env.sb.enabled = 1'b0;
    env.master[0].max_outstanding = count;
    foreach (txns[index]) env.master[0].send(txns[index]);
    env.wait_idle();
    env.master[0].max_outstanding = 1;
    env.sb.enabled = 1'b1;
    foreach (txns[index]) begin
      bit [511:0] line = env.far.read_line(txns[index].addr);
      if (txns[index].rdata.size() != 1 || txns[index].rdata[0] != line[511:256] ||
          txns[index].rresp[0] != 2'b00 || txns[index].ruser[0] != 1'b0)
        gk_tb::error($sformatf("%s: wrong data or response", txns[index].sprint()));
    end
    env.check_far_reads(rd_mark, what);
    env.check_near_ops(expected, what);
  endtask

  virtual task run();
    bring_up();
    env.exact_mode();
    env.quiet();

    // Every way holds a sector of the partition, every other one dirty
    for (int tag = 1; tag <= env.ways; tag++)
      if (tag % 2) env.write(0, part, env.addr(set, tag, 0, 0), 7, 5);
      else env.read(0, part, env.addr(set, tag, 0, 0), 0, 5);
    env.read(0, part, env.addr(set, 3, 0, 0), 0, 5);
    env.read(0, part, env.addr(set, 6, 0, 0), 0, 5);
    compare_plru("after the fills and hits");
    env.plru_flip(set, 0);
    env.plru_flip(set, 2);

    batch(0, env.ways, "back-to-back misses");
    env.wait_cycles(200);
    batch(env.ways, 4, "misses into the ways just installed");
    compare_plru("after the misses");
    env.clean_and_check_image();
  endtask

endclass
