// ============================================================================
// gk_test_tag_ue_dirty.sv : uncorrectable tag errors on dirty sectors
// ============================================================================
// Design review L4: after the identity word of a dirty sector is lost, no
// read of the set may return stale data and no miss may allocate.
class gk_test_tag_ue_dirty extends gk_test;

  int set   = 320;
  int other = 321;
  int lost[3] = '{3, 5, 7};
  int first_way;

  // A write miss in the poisoned set goes to far memory, and its B follows
  // the far B
  task automatic write_through(bit [47:0] addr, int len, bit full, string what);
    gk_axi_txn txn = env.make_write(0, 3, addr, len, 5, 1, 2, full);
    int        mark = env.far.wr_log.size();
    env.run_txn(txn);
    expect_kind(what, gk_model_pkg::GK_KIND_POISON_SET);
    if (env.far.wr_log.size() != mark + 1) begin
      gk_tb::error($sformatf("%s: %0d far writes, expected 1", what, env.far.wr_log.size() - mark));
      return;
    end
    if (env.far.wr_log[mark].t_done == 0 || txn.t_done <= env.far.wr_log[mark].t_done)
      gk_tb::error($sformatf("%s: B at cycle %0d, far B at cycle %0d", what, txn.t_done,
                             env.far.wr_log[mark].t_done));
  endtask

  virtual task run();
    int way;
    int log_type;
    bring_up();
    env.exact_mode();
    env.quiet();

    // Sector a: subsectors 3 and 5 dirty, 7 clean. Sector c dirty beside it.
    env.write(0, 3, env.addr(set, 1, 3, 0), 7, 5);
    way = model_way();
    env.write(0, 3, env.addr(set, 1, 5, 32), 0, 5, 1, 0, 1'b0);
    env.read(0, 3, env.addr(set, 1, 7, 0), 7, 5);
    env.write(0, 3, env.addr(set, 2, 1, 0), 7, 5);

    tag_error(set, way, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_IDENTITY, log_type);
    if (log_type != 2) gk_tb::error($sformatf("set-up: model log type %0d, expected 2", log_type));

    // Every later read of a returns poison with OKAY and no far read
    for (int round = 0; round < 2; round++)
      foreach (lost[index]) begin
        env.read(index % env.num_sp, 3, env.addr(set, 1, lost[index], 0), 7, 5);
        expect_kind("read of the lost sector", gk_model_pkg::GK_KIND_POISON_SET);
      end
    expect_log(2, set, way, 1'b0, "identity error on a dirty sector");
    first_way = way;
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "identity error on a dirty sector");

    // Hits in the set behave as usual, misses allocate nothing
    env.read(0, 3, env.addr(set, 2, 1, 0), 7, 5);
    expect_kind("hit on the other sector", gk_model_pkg::GK_KIND_HIT);
    env.read(0, 3, env.addr(set, 2, 9, 0), 7, 5);
    expect_kind("subsector miss in the poisoned set", gk_model_pkg::GK_KIND_POISON_SET);
    env.read(0, 3, env.addr(set, 4, 0, 0), 7, 5);
    expect_kind("sector miss in the poisoned set", gk_model_pkg::GK_KIND_POISON_SET);
    write_through(env.addr(set, 1, 3, 32), 3, 1'b0, "partial write of the lost subsector");
    write_through(env.addr(set, 4, 1, 0), 7, 1'b1, "full write of an absent sector");
    write_through(env.addr(set, 4, 2, 64), 1, 1'b1, "full beats of an absent subsector");
    env.read(0, 3, env.addr(set, 1, 3, 0), 7, 5);
    expect_kind("read after the write-through", gk_model_pkg::GK_KIND_POISON_SET);

    // State word of a dirty sector: poisoned, and the log overflows
    env.write(0, 3, env.addr(other, 1, 0, 0), 7, 5);
    env.write(0, 3, env.addr(other, 1, 6, 0), 7, 5);
    way = model_way();
    tag_error(other, way, WORD_STATE, 1'b1, gk_model_pkg::GK_TERR_STATE, log_type);
    env.read(0, 3, env.addr(other, 1, 6, 0), 7, 5);
    expect_kind("read after the state error", gk_model_pkg::GK_KIND_POISON_HIT);
    env.read(0, 3, env.addr(other, 1, 0, 0), 7, 5);
    expect_log(2, set, first_way, 1'b1, "a second uncorrectable error");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "state error on a dirty sector");

    // After a full clean far memory holds the write-through data, with
    // WUSER on its partly written beats and on every poisoned subsector
    env.clean_and_check_image();
  endtask

endclass
