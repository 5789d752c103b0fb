// ============================================================================
// gk_test_hint_table.sv : the design's hint table against the model's
// ============================================================================
// Evictions with the reuse bit clear and set write both hint values in every
// slice, and the whole table is then compared entry by entry.
class gk_test_hint_table extends gk_test;

  int first_set = 1600;

  virtual task run();
    bring_up();
    env.exact_mode();
    env.quiet();
    part_config(1, 0, capacity(), 1);
    part_config(2, 0, capacity(), 1);
    env.commit();
    env.check_hint_table(1'b1);

    // Tags 1 and 3 leave unreused, tag 2 after a second access
    for (int bank = 0; bank < 4; bank++)
      for (int part = 1; part <= 2; part++) begin
        env.read(0, part, env.addr(first_set + bank, 1, 0, 0), 0, 5);
        env.read(0, part, env.addr(first_set + bank, 2, 0, 0), 0, 5);
        env.read(0, part, env.addr(first_set + bank, 2, 1, 0), 0, 5);
        env.read(0, part, env.addr(first_set + bank, 2, 1, 0), 0, 5);
        env.read(0, part, env.addr(first_set + bank, 3, 0, 0), 0, 5);
        env.read(0, part, env.addr(first_set + bank, 4, 0, 0), 0, 5);
      end
    env.wait_idle();
    env.check_hint_table(1'b1);
  endtask

endclass
