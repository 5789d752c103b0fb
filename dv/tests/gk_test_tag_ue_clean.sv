// ============================================================================
// gk_test_tag_ue_clean.sv : uncorrectable tag errors on clean sectors
// ============================================================================
class gk_test_tag_ue_clean extends gk_test;

  int set = 310;

  virtual task run();
    int way;
    int log_type;
    bring_up();
    env.exact_mode();
    env.quiet();

    // Identity word of a clean sector: the way is dropped and refilled
    env.read(0, 2, env.addr(set, 1, 0, 0));
    env.read(0, 2, env.addr(set, 1, 1, 0));
    way = model_way();
    tag_error(set, way, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_IDENTITY, log_type);
    if (log_type != 1) gk_tb::error($sformatf("set-up: model log type %0d, expected 1", log_type));
    env.read(0, 2, env.addr(set, 1, 1, 0));
    expect_kind("read after the identity error", gk_model_pkg::GK_KIND_SECTOR_MISS);
    expect_log(1, set, way, 1'b0, "identity error on a clean sector");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "identity error on a clean sector");
    env.read(0, 2, env.addr(set, 1, 0, 0));
    expect_kind("other subsector after the refill", gk_model_pkg::GK_KIND_SUB_MISS);
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h1);
    expect_log(0, 0, 0, 1'b0, "ERR_CLEAR.LOG");

    // State word of a clean sector: every subsector is poisoned
    env.read(0, 2, env.addr(set, 2, 2, 0));
    way = model_way();
    tag_error(set, way, WORD_STATE, 1'b1, gk_model_pkg::GK_TERR_STATE, log_type);
    env.read(0, 2, env.addr(set, 2, 2, 0));
    expect_kind("read after the state error", gk_model_pkg::GK_KIND_POISON_HIT);
    expect_log(3, set, way, 1'b0, "state error on a clean sector");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "state error on a clean sector");
    env.read(0, 2, env.addr(set, 2, 5, 0), 7, 5);
    expect_kind("never-fetched subsector", gk_model_pkg::GK_KIND_POISON_HIT);

    // A full write clears the poison, a partial one leaves it
    env.write(0, 2, env.addr(set, 2, 5, 0), 7, 5);
    env.read(0, 2, env.addr(set, 2, 5, 0), 7, 5);
    expect_kind("read after a full write", gk_model_pkg::GK_KIND_HIT);
    env.write(0, 2, env.addr(set, 2, 2, 64), 1, 5);
    env.read(0, 2, env.addr(set, 2, 2, 0), 7, 5);
    expect_kind("read after a partial write", gk_model_pkg::GK_KIND_POISON_HIT);

    // Poisoned subsectors leave with WUSER on every beat
    env.clean_and_check_image();
  endtask

endclass
