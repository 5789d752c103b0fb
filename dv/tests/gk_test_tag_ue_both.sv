// ============================================================================
// gk_test_tag_ue_both.sv : errors in both codewords of a way, and in the flag
// ============================================================================
class gk_test_tag_ue_both extends gk_test;

  int set       = 330;
  int flag_set  = 331;
  int mixed_set = 332;

  virtual task run();
    int way;
    int log_type;
    int unused;
    bring_up();
    env.exact_mode();
    env.quiet();

    // Both words uncorrectable on a clean sector: invalidated, set poisoned
    env.read(1 % env.num_sp, 4, env.addr(set, 1, 2, 0), 7, 5);
    way = model_way();
    tag_error(set, way, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_CORRECTED, unused);
    tag_error(set, way, WORD_STATE, 1'b1, gk_model_pkg::GK_TERR_BOTH, log_type);
    if (log_type != 4) gk_tb::error($sformatf("set-up: model log type %0d, expected 4", log_type));
    env.read(0, 4, env.addr(set, 1, 2, 0), 7, 5);
    expect_kind("read after both words failed", gk_model_pkg::GK_KIND_POISON_SET);
    expect_log(4, set, way, 1'b0, "both words uncorrectable");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "both words uncorrectable");
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h1);

    // Flag codeword uncorrectable: the flag is taken as set
    env.read(0, 4, env.addr(flag_set, 1, 0, 0), 7, 5);
    tag_error(flag_set, 0, WORD_FLAG, 1'b1, gk_model_pkg::GK_TERR_FLAG, log_type);
    env.read(0, 4, env.addr(flag_set, 2, 0, 0), 7, 5);
    expect_kind("miss after the flag error", gk_model_pkg::GK_KIND_POISON_SET);
    expect_log(5, flag_set, 0, 1'b0, "flag uncorrectable");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "flag uncorrectable");
    env.read(0, 4, env.addr(flag_set, 1, 0, 0), 7, 5);
    expect_kind("hit in the flagged set", gk_model_pkg::GK_KIND_HIT);
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h1);

    // A corrected identity word beside an uncorrectable state word
    env.write(0, 4, env.addr(mixed_set, 1, 4, 0), 7, 5);
    way = model_way();
    tag_error(mixed_set, way, WORD_IDENTITY, 1'b0, gk_model_pkg::GK_TERR_CORRECTED, unused);
    tag_error(mixed_set, way, WORD_STATE, 1'b1, gk_model_pkg::GK_TERR_STATE, log_type);
    env.read(0, 4, env.addr(mixed_set, 1, 4, 0), 7, 5);
    expect_kind("read after the mixed errors", gk_model_pkg::GK_KIND_POISON_HIT);
    expect_log(3, mixed_set, way, 1'b0, "corrected identity and uncorrectable state");
    expect_ce_count(1, "corrected identity and uncorrectable state");
    expect_int((32'h1 << gk_reg_map::INT_TAG_UE) | (32'h1 << gk_reg_map::INT_TAG_CE),
               "corrected identity and uncorrectable state");
    env.clean_and_check_image();
  endtask

endclass
