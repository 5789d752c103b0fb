// ============================================================================
// gk_test.sv : base class of the top-level tests
// ============================================================================
class gk_test;

  gk_env env;
  string name;

  // Knobs that must be set before the components start
  virtual function void configure();
  endfunction

  virtual task run();
  endtask

  task automatic bring_up();
    env.reset(16);
    env.wait_init();
  endtask

  // Shadow registers of one partition, applied later by a commit
  task automatic part_config(int part, int min_sectors, int max_sectors, int way_mask,
                             int reserve = 0, int weight = 1, int share = 1);
    env.set_part(part, gk_model_pkg::GK_PART_MIN, min_sectors);
    env.set_part(part, gk_model_pkg::GK_PART_MAX, max_sectors);
    env.set_part(part, gk_model_pkg::GK_PART_WAY_MASK, way_mask);
    env.set_part(part, gk_model_pkg::GK_PART_RESERVE, reserve);
    env.set_part(part, gk_model_pkg::GK_PART_WEIGHT, weight);
    env.set_part(part, gk_model_pkg::GK_PART_SHARE, share);
  endtask

  // The bursts queued for release by env.reset() must have VALID high at
  // the edge after the first one that samples rst_n high
  task automatic check_first_cycle(bit reads, bit writes);
    wait (env.in_reset);
    wait (!env.in_reset);
    @(posedge env.ctrl.clk);
    for (int port = 0; port < env.num_sp; port++) begin
      if (reads && env.master[port].vif.arvalid !== 1'b1)
        gk_tb::error($sformatf("port %0d: no AR presented in the first cycle after reset", port));
      if (writes && env.master[port].vif.awvalid !== 1'b1)
        gk_tb::error($sformatf("port %0d: no AW presented in the first cycle after reset", port));
    end
  endtask

  function int capacity();
    return env.sets * env.ways;
  endfunction

  function int all_ways();
    return (1 << env.ways) - 1;
  endfunction

  // Outcome of lookup 0 of the last exact request, to confirm the set-up
  function void expect_kind(string what, int kind);
    int seen = int'(gk_model_pkg::gk_model_lookup_field(0, gk_model_pkg::GK_LF_KIND));
    if (seen != kind)
      gk_tb::error($sformatf("%s: model outcome %0d, the test expects %0d", what, seen, kind));
  endfunction

  // Every way of one set gets a sector of the partition, dirty or clean
  task automatic fill_set(int port, int part, int set, int first_tag, int count, bit dirty);
    for (int tag = first_tag; tag < first_tag + count; tag++)
      if (dirty) env.write(port, part, env.addr(set, tag, tag % 16, 0));
      else env.read(port, part, env.addr(set, tag, tag % 16, 0));
  endtask

  // --------------------------------------------------------------------------
  // Tag errors, error log and interrupt
  // --------------------------------------------------------------------------
  localparam int WORD_IDENTITY = 0;
  localparam int WORD_STATE    = 1;
  localparam int WORD_FLAG     = 2;

  // A single error flips one data bit. A double error flips two check bits,
  // so the data read from the damaged word is still exact and the counts
  // derived from it stay predictable.
  task automatic tag_error(int set, int way, int word, bit double_bit, int kind,
                           output int log_type);
    int first = double_bit ? env.check_bit(way, word) : env.data_bit(way, word);
    env.tag_flip(set, first);
    if (double_bit) env.tag_flip(set, first + 1);
    log_type = gk_model_pkg::gk_model_tag_error(set, way, kind);
    if (log_type < 0) gk_tb::error($sformatf("model tag error: %s", gk_model_pkg::gk_model_error()));
  endtask

  function int model_way(int index = 0);
    return int'(gk_model_pkg::gk_model_lookup_field(index, gk_model_pkg::GK_LF_WAY));
  endfunction

  task automatic expect_log(int log_type, int set, int way, bit overflow, string what);
    bit [31:0] expected = 32'h0;
    if (log_type != 0)
      expected = {1'b1, overflow, 1'b0, 13'(set), 8'h0, 4'(way), 1'b0, 3'(log_type)};
    env.apb.read_expect(gk_reg_map::REG_ERR_LOG, expected, 32'hffff_ffff,
                        {"ERR_LOG after ", what});
  endtask

  task automatic expect_ce_count(int count, string what);
    env.apb.read_expect(gk_reg_map::REG_ERR_CE_COUNT, 32'(count), 32'hffff_ffff,
                        {"ERR_CE_COUNT after ", what});
  endtask

  // INT_STATUS must hold exactly these bits. irq must follow the enables,
  // and writing the bits back must clear them and drop irq.
  task automatic expect_int(bit [31:0] bits, string what);
    bit [31:0] status;
    bit [31:0] enable;
    env.apb.read(gk_reg_map::REG_INT_STATUS, status);
    env.apb.read(gk_reg_map::REG_INT_ENABLE, enable);
    if (status != bits)
      gk_tb::error($sformatf("INT_STATUS %08h after %s, expected %08h", status, what, bits));
    if (env.apb.vif.irq !== ((status & enable) != 0))
      gk_tb::error($sformatf("irq %b after %s with INT_STATUS %08h and INT_ENABLE %08h",
                             env.apb.vif.irq, what, status, enable));
    env.apb.write(gk_reg_map::REG_INT_STATUS, status);
    env.wait_cycles(2);
    env.apb.read(gk_reg_map::REG_INT_STATUS, status);
    if (status != 0)
      gk_tb::error($sformatf("INT_STATUS %08h after writing its bits back (%s)", status, what));
    if (env.apb.vif.irq !== 1'b0)
      gk_tb::error($sformatf("irq still high after INT_STATUS was cleared (%s)", what));
  endtask

  // A failed check names its label on a GK_CHECK line, so that a known
  // issue can cover that check alone
  function void check(string label, bit condition, string message);
    if (condition) return;
    $display("GK_CHECK FAIL %s", label);
    gk_tb::error(message);
  endfunction

  function void report(string figure, real value, string unit_name, string relation,
                       real target, string label = "");
    bit    met;
    string message;
    met = (relation == ">=") ? (value >= target) : (value <= target);
    $display("GK_FIGURE %-28s %8.2f %-12s target %s %0.2f %s", figure, value, unit_name, relation,
             target, met ? "met" : "MISSED");
    message = $sformatf("%s %0.2f misses its target %s %0.2f", figure, value, relation, target);
    if (label != "") check(label, met, message);
    else if (!met) gk_tb::error(message);
  endfunction

endclass
