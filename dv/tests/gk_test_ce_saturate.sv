// ============================================================================
// gk_test_ce_saturate.sv : corrected tag error count up to saturation
// ============================================================================
class gk_test_ce_saturate extends gk_test;

  localparam int CE_MAX = 'hFFFF;

  int first_set = 1100;
  int set_count = 8;
  int corrected;

  // One data bit of every codeword of the row, so each is a single error
  task automatic damage_row(int set);
    bit [gk_tag_access::MAX_ROW_BITS-1:0] unused;
    gk_tag_access::mask = '0;
    for (int way = 0; way < env.ways; way++) begin
      gk_tag_access::mask[env.data_bit(way, WORD_IDENTITY)] = 1'b1;
      gk_tag_access::mask[env.data_bit(way, WORD_STATE)]    = 1'b1;
    end
    gk_tag_access::mask[env.data_bit(0, WORD_FLAG)] = 1'b1;
    env.tag_array(gk_tag_access::OP_XOR_ROW, set, 0, unused);
  endtask

  function int codewords_per_row();
    return 2 * env.ways + 1;
  endfunction

  function int expected_count();
    return (corrected > CE_MAX) ? CE_MAX : corrected;
  endfunction

  // Every set of the group damaged and then read once, so each row is
  // corrected by one lookup before it is damaged again
  task automatic round();
    for (int index = 0; index < set_count; index++) damage_row(first_set + index);
    for (int index = 0; index < set_count; index++) begin
      env.read(index % env.num_sp, 2, env.addr(first_set + index, 1, 0, 0), 0, 5);
      expect_kind("hit on a damaged row", gk_model_pkg::GK_KIND_HIT);
      corrected += codewords_per_row();
    end
    env.wait_cycles(16);
  endtask

  virtual task run();
    bit [31:0] count;
    int        rounds = 0;
    bring_up();
    env.exact_mode();
    env.quiet();
    for (int index = 0; index < set_count; index++)
      env.read(index % env.num_sp, 2, env.addr(first_set + index, 1, 0, 0), 0, 5);

    // Counted exactly below the limit, then held at 0xFFFF
    while (corrected < CE_MAX + 3 * set_count * codewords_per_row()) begin
      round();
      rounds++;
      if (rounds % 16 == 0 || corrected + set_count * codewords_per_row() > CE_MAX) begin
        env.apb.read(gk_reg_map::REG_ERR_CE_COUNT, count);
        if (int'(count) != expected_count()) begin
          gk_tb::error($sformatf("ERR_CE_COUNT %0d after %0d corrected errors, expected %0d",
                                 count, corrected, expected_count()));
          break;
        end
      end
    end
    $display("GK_FIGURE %-28s %8d %-12s", "corrected tag errors", corrected, "codewords");
    expect_ce_count(CE_MAX, "saturation");
    expect_log(0, 0, 0, 1'b0, "corrected errors only");
    expect_int(32'h1 << gk_reg_map::INT_TAG_CE, "saturation");

    // A clear restarts the count from zero
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h2);
    expect_ce_count(0, "ERR_CLEAR.CE_COUNT at saturation");
    corrected = 0;
    round();
    expect_ce_count(expected_count(), "one round after the clear");
    env.clean_and_check_image();
  endtask

endclass
