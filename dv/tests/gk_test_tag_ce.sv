// ============================================================================
// gk_test_tag_ce.sv : single-bit tag errors corrected, rewritten and counted
// ============================================================================
class gk_test_tag_ce extends gk_test;

  int set = 300;
  int corrected;

  // The codeword must hold its original bits once the row has been rewritten
  task automatic expect_restored(bit [gk_tag_access::MAX_ROW_BITS-1:0] saved, int first, int bits,
                                 string what);
    bit [gk_tag_access::MAX_ROW_BITS-1:0] row;
    env.wait_cycles(32);
    env.tag_row(set, row);
    for (int index = first; index < first + bits; index++)
      if (row[index] != saved[index]) begin
        gk_tb::error($sformatf("%s: row bit %0d not rewritten with the corrected word", what,
                               index));
        return;
      end
  endtask

  // One corrected error in each listed codeword, found by a read of sector a
  task automatic correct(int ways_hit[$], int words[$], string what);
    bit [gk_tag_access::MAX_ROW_BITS-1:0] saved;
    int                                   unused;
    env.tag_row(set, saved);
    foreach (ways_hit[index]) begin
      tag_error(set, ways_hit[index], words[index], 1'b0, gk_model_pkg::GK_TERR_CORRECTED, unused);
      corrected++;
    end
    env.read(0, 1, env.addr(set, 1, 1, 0));
    expect_kind(what, gk_model_pkg::GK_KIND_HIT);
    foreach (ways_hit[index]) begin
      int first = env.data_bit(ways_hit[index], words[index]);
      int bits  = (words[index] == WORD_FLAG) ? 4 : (words[index] == WORD_IDENTITY) ?
          env.identity_bits() + 7 : 40;
      expect_restored(saved, first, bits, what);
    end
    expect_ce_count(corrected, what);
    expect_log(0, 0, 0, 1'b0, what);
    expect_int(32'h1 << gk_reg_map::INT_TAG_CE, what);
  endtask

  virtual task run();
    int way_a;
    int way_b;
    bring_up();
    env.exact_mode();
    env.quiet();

    // Sector a dirty and sector b clean in one set
    env.write(0, 1, env.addr(set, 1, 1, 0));
    way_a = model_way();
    env.read(0, 1, env.addr(set, 2, 4, 0));
    way_b = model_way();

    correct('{way_a}, '{WORD_IDENTITY}, "identity word of the hit way");
    correct('{way_b}, '{WORD_STATE}, "state word of another way");
    correct('{0}, '{WORD_FLAG}, "set poison flag");
    correct('{way_b, way_b}, '{WORD_IDENTITY, WORD_STATE}, "both codewords of one way");
    correct('{way_a, way_b, 0}, '{WORD_STATE, WORD_IDENTITY, WORD_FLAG},
            "three codewords of one row");
    correct('{env.ways - 1}, '{WORD_IDENTITY}, "identity word of an invalid way");

    // The flag error left the set usable, and a corrected error is counted once
    env.read(0, 1, env.addr(set, 3, 0, 0));
    expect_kind("miss after the corrected flag", gk_model_pkg::GK_KIND_SECTOR_MISS);
    env.read(0, 1, env.addr(set, 1, 1, 0));
    expect_ce_count(corrected, "a second lookup of the set");

    // TAG_CE raises irq only when enabled
    env.apb.write(gk_reg_map::REG_INT_ENABLE, 32'h1 << gk_reg_map::INT_TAG_CE);
    correct('{way_a}, '{WORD_IDENTITY}, "identity error with TAG_CE enabled");
    env.apb.write(gk_reg_map::REG_INT_ENABLE, gk_reg_map::INT_ENABLE_RESET);

    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h2);
    expect_ce_count(0, "ERR_CLEAR.CE_COUNT");
    env.clean_and_check_image();
  endtask

endclass
