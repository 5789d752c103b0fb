// ============================================================================
// gk_test_err_log_irq.sv : every interrupt class, the error log and clears
// ============================================================================
class gk_test_err_log_irq extends gk_test;

  int set       = 350;
  int other_set = 351;

  virtual task run();
    int        way_a;
    int        way_b;
    int        way_c;
    int        log_type;
    bit [47:0] line;
    bit [31:0] status;
    bring_up();
    env.exact_mode();
    env.quiet();
    env.apb.read_expect(gk_reg_map::REG_INT_STATUS, 32'h0, 32'hffff_ffff, "INT_STATUS at reset");
    expect_log(0, 0, 0, 1'b0, "reset");
    expect_ce_count(0, "reset");
    env.apb.write(gk_reg_map::REG_INT_ENABLE, 32'h7FF);

    // Uncorrectable errors: the first is logged, the next one overflows
    env.read(0, 6, env.addr(set, 1, 0, 0), 7, 5);
    way_a = model_way();
    env.read(0, 6, env.addr(set, 2, 0, 0), 7, 5);
    way_b = model_way();
    tag_error(set, way_a, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_IDENTITY, log_type);
    env.read(0, 6, env.addr(set, 1, 0, 0), 7, 5);
    expect_log(1, set, way_a, 1'b0, "the first uncorrectable error");
    tag_error(set, way_b, WORD_STATE, 1'b1, gk_model_pkg::GK_TERR_STATE, log_type);
    env.read(0, 6, env.addr(set, 2, 0, 0), 7, 5);
    expect_log(1, set, way_a, 1'b1, "the second uncorrectable error");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "two uncorrectable errors");
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h1);
    expect_log(0, 0, 0, 1'b0, "ERR_CLEAR.LOG");
    env.read(0, 6, env.addr(other_set, 1, 0, 0), 7, 5);
    way_c = model_way();
    tag_error(other_set, way_c, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_IDENTITY, log_type);
    env.read(0, 6, env.addr(other_set, 1, 0, 0), 7, 5);
    expect_log(1, other_set, way_c, 1'b0, "an error after the clear");
    expect_int(32'h1 << gk_reg_map::INT_TAG_UE, "an error after the clear");

    // Corrected error
    tag_error(set, way_b, WORD_IDENTITY, 1'b0, gk_model_pkg::GK_TERR_CORRECTED, log_type);
    env.read(0, 6, env.addr(set, 2, 0, 0), 7, 5);
    expect_ce_count(1, "a corrected error");
    expect_int(32'h1 << gk_reg_map::INT_TAG_CE, "a corrected error");

    // Far R error on a fill
    line = env.addr(set + 2, 1, 3, 0);
    env.far.inject_read_error(line, 4'b0100);
    void'(gk_model_pkg::gk_model_far_error(longint'(line), 32'h4));
    env.read(0, 6, line, 7, 5);
    expect_int(32'h1 << gk_reg_map::INT_FAR_RD_ERR, "a far read error");

    // Far B error on a write-back. The data never reaches far memory, so the
    // model is told what far memory holds once the sector has left.
    line = env.addr(set + 3, 1, 0, 0);
    env.write(0, 6, line, 7, 5);
    for (int beat = 0; beat < 4; beat++) env.far.inject_error(line + 48'(64 * beat));
    env.maint(gk_model_pkg::GK_MAINT_CLEAN_INV, gk_model_pkg::GK_SCOPE_RANGE, 0, line, line);
    for (int beat = 0; beat < 4; beat++) begin
      bit [47:0] beat_addr = line + 48'(64 * beat);
      env.far.err_lines.delete(longint'(beat_addr >> 6));
      void'(gk_model_pkg::gk_model_far_sync(longint'(beat_addr), env.far.read_line(beat_addr),
                                            int'(env.far.line_poison(beat_addr))));
    end
    expect_int((32'h1 << gk_reg_map::INT_FAR_WR_ERR) | (32'h1 << gk_reg_map::INT_MAINT_DONE),
               "a far write error in a clean-invalidate");

    // Near R error on a read hit, near B error on a write hit
    line = env.addr(set + 4, 1, 5, 0);
    env.read(0, 6, line, 7, 5);
    env.near.fail_reads = 1;
    void'(gk_model_pkg::gk_model_near_error(longint'(line), 0));
    env.read(0, 6, line, 7, 5);
    expect_kind("read with a near error", gk_model_pkg::GK_KIND_HIT);
    expect_int(32'h1 << gk_reg_map::INT_NEAR_RD_ERR, "a near read error");
    env.near.fail_writes = 1;
    void'(gk_model_pkg::gk_model_near_error(longint'(line), 1));
    env.write(0, 6, line, 7, 5);
    expect_int(32'h1 << gk_reg_map::INT_NEAR_WR_ERR, "a near write error");
    env.write(0, 6, line, 7, 5);

    // Partition ID outside the build, which only the small build can send
    if (env.num_parts < 16) begin
      env.read(0, env.num_parts, line, 3, 5);
      expect_int(32'h1 << gk_reg_map::INT_PART_ERR, "a bad partition ID");
    end else begin
      gk_tb::info("PART_ERR not raised: every 4-bit partition ID exists in the large build");
    end

    // Maintenance rejected, commit accepted and rejected
    env.apb.write(gk_reg_map::REG_MAINT_CMD, 32'h20);
    env.apb.read(gk_reg_map::REG_MAINT_STATUS, status);
    if (!status[gk_reg_map::MAINT_REJECTED])
      gk_tb::error($sformatf("MAINT_STATUS %08h after a command with OP 0", status));
    expect_int(32'h1 << gk_reg_map::INT_MAINT_REJECT, "a maintenance command with OP 0");
    env.commit();
    expect_int(32'h1 << gk_reg_map::INT_COMMIT_DONE, "an accepted commit");
    part_config(1, 10, 5, all_ways());
    env.commit();
    expect_int(32'h1 << gk_reg_map::INT_COMMIT_REJECT, "a rejected commit");
    part_config(1, 0, capacity(), all_ways());

    // A status bit is set whatever its enable, and irq stays low
    env.apb.write(gk_reg_map::REG_INT_ENABLE, 32'h0);
    tag_error(set, way_b, WORD_IDENTITY, 1'b0, gk_model_pkg::GK_TERR_CORRECTED, log_type);
    env.read(0, 6, env.addr(set, 2, 0, 0), 7, 5);
    expect_int(32'h1 << gk_reg_map::INT_TAG_CE, "a corrected error with irq disabled");
    env.apb.write(gk_reg_map::REG_INT_ENABLE, gk_reg_map::INT_ENABLE_RESET);
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h3);
    expect_log(0, 0, 0, 1'b0, "ERR_CLEAR of both");
    expect_ce_count(0, "ERR_CLEAR of both");

    env.clean_and_check_image();
  endtask

endclass
