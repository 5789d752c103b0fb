// ============================================================================
// gk_test_worked_sequences.sv : (ab)^n and (a^n b)^n in a one-way partition
// ============================================================================
// The miss counts must match the non-temporal rows of Tables 1 and 2 in
// "On effective data supply for multi-issue processors", Section 3.3. Each
// access is charged to a or b by the change of the partition's miss counter.
class gk_test_worked_sequences extends gk_test;

  int n = 6;

  task automatic read_misses(int part, output longint unsigned misses);
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_MISSES), misses);
  endtask

  task automatic sequence_misses(int which, int part, int set, int expected, int expected_a,
                                 int expected_b, string what);
    bit [47:0]       a = env.addr(set, 1, 0, 0);
    bit [47:0]       b = env.addr(set, 2, 0, 0);
    int              count;
    int              misses_a = 0;
    int              misses_b = 0;
    longint unsigned misses;
    longint unsigned previous;
    count = (which == gk_model_pkg::GK_SEQ_AB) ? 2 * n : n * (n + 1);
    read_misses(part, previous);
    for (int k = 0; k < count; k++) begin
      bit [47:0] target = 48'(gk_model_pkg::gk_model_sequence_addr(which, n, k, longint'(a),
                                                                  longint'(b)));
      env.read(k % env.num_sp, part, target, 0, 5);
      read_misses(part, misses);
      if (misses != previous) begin
        if (target == a) misses_a += int'(misses - previous);
        else misses_b += int'(misses - previous);
      end
      previous = misses;
    end
    $display("GK_FIGURE %-28s %8d %-12s target %0d", what, misses, "misses", expected);
    $display("GK_FIGURE %-28s %8d %-12s target %0d", {what, " a"}, misses_a, "misses", expected_a);
    $display("GK_FIGURE %-28s %8d %-12s target %0d", {what, " b"}, misses_b, "misses", expected_b);
    if (misses != longint'(expected))
      gk_tb::error($sformatf("%s: %0d misses, expected %0d", what, misses, expected));
    if (misses_a != expected_a || misses_b != expected_b)
      gk_tb::error($sformatf("%s: %0d misses for a and %0d for b, expected %0d and %0d", what,
                             misses_a, misses_b, expected_a, expected_b));
    if (gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_MISSES) != longint'(expected))
      gk_tb::error($sformatf("%s: the model counts %0d misses", what,
                             gk_model_pkg::gk_model_counter(part, gk_model_pkg::GK_CNT_MISSES)));
  endtask

  virtual task run();
    bring_up();
    env.exact_mode();
    env.quiet();
    part_config(1, 0, capacity(), 1);
    part_config(2, 0, capacity(), 1);
    env.commit();
    sequence_misses(gk_model_pkg::GK_SEQ_AB, 1, 1800 % env.sets, 3, 2, 1, "(ab)^n");
    sequence_misses(gk_model_pkg::GK_SEQ_ANB, 2, 1810 % env.sets, 4, 2, 2, "(a^n b)^n");
    env.check_counters();
  endtask

endclass
