// ============================================================================
// gk_test_errors.sv : far errors, poison, bad partition IDs and interrupts
// ============================================================================
class gk_test_errors extends gk_test;

  task automatic expect_int(int bit_index, string what);
    bit [31:0] status;
    env.apb.read(gk_reg_map::REG_INT_STATUS, status);
    if (!status[bit_index])
      gk_tb::error($sformatf("INT_STATUS %08h: %s bit %0d not set", status, what, bit_index));
    env.wait_cycles(2);
    if (gk_reg_map::INT_ENABLE_RESET[bit_index] && env.apb.vif.irq !== 1'b1)
      gk_tb::error($sformatf("irq low with %s pending and enabled", what));
    env.apb.write(gk_reg_map::REG_INT_STATUS, 32'h1 << bit_index);
    env.apb.read(gk_reg_map::REG_INT_STATUS, status);
    if (status[bit_index])
      gk_tb::error($sformatf("INT_STATUS %08h: %s bit not cleared by writing 1", status, what));
  endtask

  virtual task run();
    bit [47:0] sector;
    bit [47:0] poisoned;
    bit [511:0] line;
    bring_up();
    env.exact_mode();
    env.quiet();
    env.apb.read_expect(gk_reg_map::REG_INT_STATUS, 32'h0, 32'hffff_ffff, "INT_STATUS");

    // Far read error on the second beat of a fill
    sector = env.addr(1750, 1, 0, 0);
    env.far.inject_read_error(sector | 48'h200, 4'b0010);
    void'(gk_model_pkg::gk_model_far_error(longint'(sector | 48'h200), 32'h2));
    env.read(0, 2, sector | 48'h200, 7, 5);
    expect_int(gk_reg_map::INT_FAR_RD_ERR, "FAR_RD_ERR");

    // The failed subsector now reads as poison, until a full write
    env.read(1 % env.num_sp, 2, sector | 48'h200, 7, 5);
    expect_kind("read of the failed subsector", gk_model_pkg::GK_KIND_POISON_HIT);
    env.write(0, 2, sector | 48'h210, 0, 4, 1, 1, 1'b1);
    env.read(0, 2, sector | 48'h200, 7, 5);
    env.write(0, 2, sector | 48'h200, 7, 5, 1, 1, 1'b1);
    env.read(0, 2, sector | 48'h200, 7, 5);

    // A far R error under a partial write fails its B and poisons the subsector
    env.far.inject_read_error(sector | 48'h300, 4'b1000);
    void'(gk_model_pkg::gk_model_far_error(longint'(sector | 48'h300), 32'h8));
    env.write(0, 2, sector | 48'h320, 1, 5, 1, 2, 1'b0);
    expect_int(gk_reg_map::INT_FAR_RD_ERR, "FAR_RD_ERR under a merged write");
    env.read(0, 2, sector | 48'h300, 7, 5);
    expect_kind("read of the merged subsector", gk_model_pkg::GK_KIND_POISON_HIT);

    // Poison stored in far memory reaches RUSER through a fill, with no interrupt
    poisoned = env.addr(1751, 1, 4, 0);
    line     = env.far.read_line(poisoned | 48'h40);
    env.far.write_line(poisoned | 48'h40, line, '1, 1'b1);
    void'(gk_model_pkg::gk_model_far_sync(longint'(poisoned | 48'h40), line, 1));
    env.read(0, 2, poisoned, 7, 5);
    env.apb.read_expect(gk_reg_map::REG_INT_STATUS, 32'h0, 32'hffff_ffff,
                        "INT_STATUS after a far beat with RUSER");

    // A poisoned subsector is written back with poison when its sector leaves
    env.read(0, 2, sector | 48'h800, 0, 5);
    for (int tag = 2; tag < 2 + env.ways; tag++) env.read(0, 2, env.addr(1750, tag, 0, 0), 0, 5);

    // Partition IDs outside the small build are answered at the port
    if (env.num_parts < 16) begin
      env.read(0, env.num_parts + 1, sector, 3, 5);
      env.write(0, 15, sector | 48'h100, 1, 5);
      expect_int(gk_reg_map::INT_PART_ERR, "PART_ERR");
    end
    env.check_counters();
    env.clean_and_check_image();
  endtask

endclass
