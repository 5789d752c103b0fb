// ============================================================================
// gk_test_b2b_victims.sv : back-to-back misses to one set, victims checked
// ============================================================================
// Two misses to one full set leave one port back to back, so the second
// lookup chooses its victim while the first is in T5 or T6. One port keeps
// their order through the tracker, whatever the bank arbitration does. Each
// fill's near write gives the way taken, and the model, run on the two
// misses in order, gives the way expected.
class gk_test_b2b_victims extends gk_test;

  int part = 5;
  int pairs;

  // Way holding a sector in the model, or -1
  function int model_way(int set, bit [47:0] sector_addr);
    for (int way = 0; way < env.ways; way++)
      if (gk_model_pkg::gk_model_way_valid(set, way) != 0 &&
          gk_model_pkg::gk_model_way_sector(set, way) == longint'(sector_addr))
        return way;
    return -1;
  endfunction

  // Way of the first near write into a subsector of the set since a mark
  function int near_way(int wr_mark, int set, int sub);
    for (int index = wr_mark; index < env.near.wr_log.size(); index++) begin
      bit [47:0] addr = env.near.wr_log[index].addr;
      int        line = int'(addr >> 12);
      if ((line >> env.way_bits) == set && int'(addr[11:8]) == sub)
        return line & (env.ways - 1);
    end
    return -1;
  endfunction

  // The model runs the two misses in order, one at a time, because exact
  // mode allows one request in flight. The scoreboard is off while the
  // design runs them together, and the data are read back afterwards.
  function void model_read(gk_axi_txn txn);
    int handle = gk_model_pkg::gk_model_begin(txn.port, int'(txn.part), int'(txn.id), 0,
                                              longint'(txn.addr), int'(txn.len),
                                              int'(txn.size), int'(txn.burst));
    if (handle < 0 || gk_model_pkg::gk_model_exec(handle) < 0) begin
      gk_tb::error($sformatf("model refused %s: %s", txn.sprint(),
                             gk_model_pkg::gk_model_error()));
      return;
    end
    void'(gk_model_pkg::gk_model_done(handle));
  endfunction

  task automatic pair(int set, int first_tag, int id_base);
    gk_axi_txn txn[2];
    int        wr_mark = env.near.wr_log.size();
    int        rd_mark = env.far.rd_log.size();
    string     what = $sformatf("set %0d, misses to tags %0d and %0d", set, first_tag,
                                    first_tag + 1);

    for (int k = 0; k < 2; k++) begin
      txn[k] = env.make_read(0, part, env.addr(set, first_tag + k, 3 + k, 0), 0, 5, 1,
                             id_base + k);
      model_read(txn[k]);
      env.collect_far_ops();
    end

    env.sb.enabled = 1'b0;
    env.master[0].max_outstanding = 2;
    env.master[0].send(txn[0]);
    env.master[0].send(txn[1]);
    env.wait_idle();
    env.master[0].max_outstanding = 1;
    env.wait_cycles(200);
    env.sb.enabled = 1'b1;
    env.check_far_reads(rd_mark, what);

    for (int k = 0; k < 2; k++) begin
      int expected = model_way(set, {txn[k].addr[47:12], 12'h0});
      int seen = near_way(wr_mark, set, 3 + k);
      if (expected < 0) gk_tb::error($sformatf("%s: model holds no way for miss %0d", what, k));
      else if (seen != expected)
        gk_tb::error($sformatf("%s: miss %0d filled way %0d, model expects way %0d", what, k,
                               seen, expected));
    end

    // Both subsectors now hit, and their data are checked
    for (int k = 0; k < 2; k++) env.read(0, part, txn[k].addr, 0, 5);
    pairs++;
  endtask

  virtual task run();
    bring_up();
    env.exact_mode();
    env.quiet();
    part_config(part, 0, capacity(), all_ways());
    env.commit();

    for (int round = 0; round < 12; round++) begin
      int set = 2000 + 2 * round;

      // Fill every way, then touch some again to spread the pseudo-LRU bits
      for (int tag = 1; tag <= env.ways; tag++)
        env.read(0, part, env.addr(set, tag, 0, 0), 0, 5);
      for (int touch = 0; touch < round % 5; touch++)
        env.read(0, part, env.addr(set, 1 + (touch * 5 + round) % env.ways, 0, 0), 0, 5);

      // Let the fills' near writes finish, so that no way is busy
      env.wait_cycles(200);
      pair(set, 100, 0);
      pair(set, 200, 2 * (round % 2));
    end
    if (pairs != 24) gk_tb::error($sformatf("%0d pairs run, 24 planned", pairs));
    env.clean_and_check_image();
  endtask

endclass
