// ============================================================================
// gk_test_poison_clear.sv : write miss in a poisoned set, then POISON_CLEAR
// ============================================================================
class gk_test_poison_clear extends gk_test;

  int set = 340;

  virtual task run();
    int        way;
    int        log_type;
    int        busy_seen;
    bit [31:0] status;
    bit [gk_tag_access::MAX_ROW_BITS-1:0] row;
    gk_axi_txn txn;
    int        mark;
    bring_up();
    env.exact_mode();
    env.quiet();

    // A dirty sector loses its identity word, so the set is poisoned
    env.write(0, 5, env.addr(set, 1, 2, 0), 7, 5);
    way = model_way();
    tag_error(set, way, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_IDENTITY, log_type);
    env.read(0, 5, env.addr(set, 1, 2, 0), 7, 5);
    expect_kind("read of the lost subsector", gk_model_pkg::GK_KIND_POISON_SET);

    // Write miss: far write with WUSER on partly written beats, B after far B
    txn  = env.make_write(0, 5, env.addr(set, 1, 2, 16), 4, 5, 1, 3, 1'b1);
    mark = env.far.wr_log.size();
    env.run_txn(txn);
    expect_kind("write miss in the poisoned set", gk_model_pkg::GK_KIND_POISON_SET);
    if (env.far.wr_log.size() != mark + 1)
      gk_tb::error($sformatf("write miss: %0d far writes, expected 1", env.far.wr_log.size() - mark));
    else if (txn.t_done <= env.far.wr_log[mark].t_done)
      gk_tb::error($sformatf("write miss: B at cycle %0d, far B at cycle %0d", txn.t_done,
                             env.far.wr_log[mark].t_done));

    // The flag is cleared by a rewritten row before POISON_CLEAR_BUSY drops
    env.tag_row(set, row);
    if (!row[env.data_bit(0, WORD_FLAG)]) gk_tb::error("poison flag not set in the tag row");
    env.apb.write(gk_reg_map::REG_POISON_CLEAR, 32'(set));
    busy_seen = 0;
    do begin
      env.apb.read(gk_reg_map::REG_STATUS, status);
      busy_seen += status[3];
    end while (status[3] && busy_seen < 1000);
    env.tag_row(set, row);
    if (row[env.data_bit(0, WORD_FLAG)])
      gk_tb::error($sformatf("POISON_CLEAR_BUSY clear (seen busy in %0d polls) before the row was rewritten",
                             busy_seen));
    gk_model_pkg::gk_model_clear_set_poison(set);
    expect_log(2, set, way, 1'b0, "identity error on a dirty sector");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "identity error on a dirty sector");

    // Misses allocate again, and the written-through beats come back poisoned
    env.read(0, 5, env.addr(set, 1, 2, 0), 7, 5);
    expect_kind("read after POISON_CLEAR", gk_model_pkg::GK_KIND_SECTOR_MISS);
    env.read(0, 5, env.addr(set, 3, 0, 0), 7, 5);
    expect_kind("other sector after POISON_CLEAR", gk_model_pkg::GK_KIND_SECTOR_MISS);

    // A write for a set out of range is ignored. SET has 13 bits, so only
    // the small build can name one.
    if (env.sets < 8192) begin
      env.apb.write(gk_reg_map::REG_POISON_CLEAR, 32'(env.sets));
      env.apb.read_expect(gk_reg_map::REG_STATUS, 32'h0, 32'h8,
                          "STATUS after POISON_CLEAR of no set");
    end
    env.clean_and_check_image();
  endtask

endclass
