// ============================================================================
// gk_test_poison_set_far_error.sv : far B error on a poisoned-set write miss
// ============================================================================
// The set poison flag is set by an uncorrectable identity word on a dirty
// way. A write miss in that set goes to far memory, which answers SLVERR.
// The slave B must be SLVERR and follow the far B, FAR_WR_ERR must be set,
// and the error log and the cache state must not change.

// SLVERR expected on the B of one write instead of the model's response
class gk_error_scoreboard extends gk_scoreboard;

  gk_axi_txn failing;

  virtual function void write_done(gk_axi_txn txn);
    if (txn != failing) begin
      super.write_done(txn);
      return;
    end
    writes_checked++;
    if (txn.bresp != 2'b10)
      gk_tb::error($sformatf("%s: BRESP %0d after a far B error, expected SLVERR", txn.sprint(),
                             txn.bresp));
    void'(gk_model_pkg::gk_model_done(txn.handle));
  endfunction

endclass

class gk_test_poison_set_far_error extends gk_test;

  int set  = 330;
  int part = 4;

  task automatic failing_write(gk_error_scoreboard board, bit [47:0] addr, int len, bit full,
                               string what);
    gk_axi_txn txn  = env.make_write(0, part, addr, len, 5, 1, 2, full);
    int        mark = env.far.wr_log.size();
    bit [47:0] base = {addr[47:8], 8'h0};
    for (int beat = 0; beat < 4; beat++) env.far.inject_error(base + 48'(64 * beat));
    board.failing = txn;
    env.run_txn(txn);
    board.failing = null;
    expect_kind(what, gk_model_pkg::GK_KIND_POISON_SET);
    if (env.far.wr_log.size() != mark + 1) begin
      gk_tb::error($sformatf("%s: %0d far writes, expected 1", what, env.far.wr_log.size() - mark));
    end else begin
      if (env.far.wr_log[mark].resp != 2'b10)
        gk_tb::error($sformatf("%s: the far write did not get the injected error", what));
      if (env.far.wr_log[mark].t_done == 0 || txn.t_done <= env.far.wr_log[mark].t_done)
        gk_tb::error($sformatf("%s: B at cycle %0d, far B at cycle %0d", what, txn.t_done,
                               env.far.wr_log[mark].t_done));
    end

    // Far memory kept its old data, and the model is told so
    for (int beat = 0; beat < 4; beat++) begin
      bit [47:0] beat_addr = base + 48'(64 * beat);
      env.far.err_lines.delete(longint'(beat_addr >> 6));
      void'(gk_model_pkg::gk_model_far_sync(longint'(beat_addr), env.far.read_line(beat_addr),
                                            int'(env.far.line_poison(beat_addr))));
    end
  endtask

  virtual task run();
    gk_error_scoreboard board = new();
    int              way;
    int              log_type;
    bring_up();
    board.exact = 1'b1;
    env.sb      = board;
    foreach (env.master[port]) env.master[port].sb = board;
    env.exact_mode();
    env.quiet();

    // Dirty sector a and its identity word lost, which sets the flag
    env.write(0, part, env.addr(set, 1, 2, 0), 7, 5);
    way = model_way();
    env.write(0, part, env.addr(set, 2, 0, 0), 7, 5);
    tag_error(set, way, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_IDENTITY, log_type);
    if (log_type != 2) gk_tb::error($sformatf("set-up: model log type %0d, expected 2", log_type));
    env.read(0, part, env.addr(set, 1, 2, 0), 7, 5);
    expect_kind("read of the lost sector", gk_model_pkg::GK_KIND_POISON_SET);
    expect_log(2, set, way, 1'b0, "identity error on a dirty sector");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "identity error on a dirty sector");

    // Write misses that fail at far memory: full, partial, and partial beats
    failing_write(board, env.addr(set, 1, 2, 0), 7, 1'b1, "full write of the lost subsector");
    expect_int(32'h1 << gk_reg_map::INT_FAR_WR_ERR, "a far B error on a poisoned-set write");
    failing_write(board, env.addr(set, 5, 1, 32), 2, 1'b0, "partial write of an absent sector");
    expect_int(32'h1 << gk_reg_map::INT_FAR_WR_ERR, "a second far B error");
    expect_log(2, set, way, 1'b0, "far B errors");

    // The flag is still set and the other sector still hits
    env.read(0, part, env.addr(set, 1, 2, 0), 7, 5);
    expect_kind("read after the failed write", gk_model_pkg::GK_KIND_POISON_SET);
    env.read(0, part, env.addr(set, 5, 1, 0), 7, 5);
    expect_kind("read of the failed partial write", gk_model_pkg::GK_KIND_POISON_SET);
    env.read(0, part, env.addr(set, 2, 0, 0), 7, 5);
    expect_kind("hit on the other sector", gk_model_pkg::GK_KIND_HIT);

    // The same write succeeds once far memory answers OKAY
    env.write(0, part, env.addr(set, 5, 1, 0), 7, 5);
    expect_kind("write miss without an error", gk_model_pkg::GK_KIND_POISON_SET);
    env.apb.read_expect(gk_reg_map::REG_INT_STATUS, 32'h0, 32'hffff_ffff,
                        "INT_STATUS after a good write-through");
    env.clean_and_check_image();
  endtask

endclass
