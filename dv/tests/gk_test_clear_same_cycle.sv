// ============================================================================
// gk_test_clear_same_cycle.sv : events meeting a counter or error-log clear
// ============================================================================
// Each trial makes one event and writes the snapshot or clear register at a
// swept edge around it. Far beats and interrupt edges are seen at the ports,
// so their split between intervals is checked edge by edge. Hits, misses and
// the state counts are decided inside the block, so the sweep checks that
// every trial counts the event exactly once and covers the edges around it.
class gk_test_clear_same_cycle extends gk_test;

  int     part       = 3;
  int     one_way    = 5;
  int     next_set   = 600;
  int     next_tag   = 1;
  int     write_set  = 700;
  int     error_set  = 800;
  longint lead;
  int     covered_log[int];
  int     covered_count[int];
  bit     in_copy;
  bit     beat_r_met;
  bit     beat_w_met;
  int     split[string][2];

  // --------------------------------------------------------------------------
  // Timed register writes
  // --------------------------------------------------------------------------
  // An APB write is sampled at the third rising edge after the access
  // starts. The edge is read back at the falling edge after it, because the
  // log is filled by another process at that rising edge.
  task automatic write_at(longint target, bit [15:0] addr, bit [31:0] data, output longint seen);
    while (gk_port_log::edge_count < target - 3) @(posedge env.ctrl.clk);
    env.apb.write(addr, data);
    @(negedge env.ctrl.clk);
    seen = gk_port_log::apb_write_edge.exists(addr) ? gk_port_log::apb_write_edge[addr] : -1;
    if (seen < 0) gk_tb::error($sformatf("register write to %04h not seen at the port", addr));
  endtask

  // Counters of the partition, from the snapshot copy as it is
  task automatic read_copy(output longint unsigned values[6]);
    bit [31:0] word;
    env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_HITS), values[0]);
    env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_MISSES), values[1]);
    env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_RD), values[2]);
    env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_WR), values[3]);
    env.apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_OCCUPANCY), word);
    values[4] = longint'(word);
    env.apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_VALID_SUBS), word);
    values[5] = longint'(word);
  endtask

  function longint unsigned model_count(int counter);
    return gk_model_pkg::gk_model_counter(part, counter);
  endfunction

  // --------------------------------------------------------------------------
  // One counter trial
  // --------------------------------------------------------------------------
  // command is 3 (take and clear) or 2 (clear only), written offset edges
  // after the request is handed to the port
  task automatic counter_trial(gk_axi_txn txn, int offset, bit [31:0] command, string what,
                               output longint first_r, output longint first_w);
    longint          start;
    longint          edge_written;
    longint unsigned prior[6];
    longint unsigned copy[6];
    longint unsigned live[6];
    longint unsigned expected[6];
    int              r_old;
    int              w_old;
    string           where;

    env.clear_counters();
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    read_copy(prior);
    env.wait_cycles(4);
    gk_port_log::clear();
    start = gk_port_log::edge_count;
    fork
      env.master[txn.port].execute(txn);
      write_at(start + offset, gk_reg_map::REG_CNT_SNAPSHOT, command, edge_written);
    join
    env.collect_far_ops();
    env.pending_reads.delete();
    env.wait_near_writes();
    env.wait_far_quiet();
    if (command[gk_reg_map::CNT_TAKE]) read_copy(copy);
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h1);
    read_copy(live);

    expected[0] = model_count(gk_model_pkg::GK_CNT_HITS);
    expected[1] = model_count(gk_model_pkg::GK_CNT_MISSES);
    expected[2] = model_count(gk_model_pkg::GK_CNT_FAR_RD);
    expected[3] = model_count(gk_model_pkg::GK_CNT_FAR_WR);
    expected[4] = model_count(gk_model_pkg::GK_CNT_OCCUPANCY);
    expected[5] = model_count(gk_model_pkg::GK_CNT_VALID_SUBSECTORS);
    r_old = gk_port_log::count_before(gk_port_log::far_r_edges, edge_written);
    w_old = gk_port_log::count_before(gk_port_log::far_w_edges, edge_written);
    first_r = (gk_port_log::far_r_edges.size() > 0) ? gk_port_log::far_r_edges[0] - start : -1;
    first_w = (gk_port_log::far_w_edges.size() > 0) ? gk_port_log::far_w_edges[0] - start : -1;
    where = $sformatf("%s, write %0d at edge %0d after the request", what, command,
                      edge_written - start);
    gk_tb::debug($sformatf("%s: first far R beat at edge %0d, first far W beat at edge %0d", where,
                           first_r, first_w));
    foreach (gk_port_log::far_r_edges[index])
      if (gk_port_log::far_r_edges[index] == edge_written) beat_r_met = 1'b1;
    foreach (gk_port_log::far_w_edges[index])
      if (gk_port_log::far_w_edges[index] == edge_written) beat_w_met = 1'b1;

    // Far beats before the write belong to the old interval
    if (64 * longint'(gk_port_log::far_r_edges.size()) != expected[2] ||
        64 * longint'(gk_port_log::far_w_edges.size()) != expected[3])
      gk_tb::error($sformatf("%s: %0d far R and %0d far W beats, model charges %0d and %0d bytes",
                             where, gk_port_log::far_r_edges.size(),
                             gk_port_log::far_w_edges.size(), expected[2], expected[3]));
    if (live[2] != 64 * longint'(gk_port_log::far_r_edges.size() - r_old))
      gk_tb::error($sformatf("%s: far read bytes %0d in the new interval, %0d of %0d beats at or after the write",
                             where, live[2], gk_port_log::far_r_edges.size() - r_old,
                             gk_port_log::far_r_edges.size()));
    if (live[3] != 64 * longint'(gk_port_log::far_w_edges.size() - w_old))
      gk_tb::error($sformatf("%s: far write bytes %0d in the new interval, %0d of %0d beats at or after the write",
                             where, live[3], gk_port_log::far_w_edges.size() - w_old,
                             gk_port_log::far_w_edges.size()));

    // The state counts are never cleared
    if (live[4] != expected[4] || live[5] != expected[5])
      gk_tb::error($sformatf("%s: occupancy %0d and valid subsectors %0d, model %0d and %0d",
                             where, live[4], live[5], expected[4], expected[5]));

    if (command[gk_reg_map::CNT_TAKE]) begin
      if (copy[2] != 64 * longint'(r_old) || copy[3] != 64 * longint'(w_old))
        gk_tb::error($sformatf("%s: snapshot holds %0d far read and %0d far write bytes, %0d and %0d beats came before the write",
                               where, copy[2], copy[3], r_old, w_old));
      for (int index = 0; index < 2; index++)
        if (copy[index] + live[index] != expected[index] ||
            (copy[index] != 0 && live[index] != 0))
          gk_tb::error($sformatf("%s: %s %0d in the snapshot and %0d after it, model %0d", where,
                                 index == 0 ? "hits" : "misses", copy[index], live[index],
                                 expected[index]));
      in_copy = (copy[0] + copy[1]) != 0;
      split[what][in_copy]++;
      for (int index = 4; index < 6; index++)
        if (copy[index] != prior[index] && copy[index] != expected[index])
          gk_tb::error($sformatf("%s: %s %0d in the snapshot, %0d before the request and %0d after",
                                 where, index == 4 ? "occupancy" : "valid subsectors", copy[index],
                                 prior[index], expected[index]));
    end else if (live[0] + live[1] > expected[0] + expected[1]) begin
      gk_tb::error($sformatf("%s: %0d hits and %0d misses after the clear, model %0d and %0d",
                             where, live[0], live[1], expected[0], expected[1]));
    end
  endtask

  // A sector whose hint the model gives as temporal, because the sectors
  // evicted by earlier trials may share its hint entry
  function bit [47:0] temporal_sector(int set, int sub);
    for (int tag = 1; tag < 64; tag++)
      if (gk_model_pkg::gk_model_hint(longint'(env.addr(set, tag, 0, 0)), part) == 0)
        return env.addr(set, tag, sub, 0);
    gk_tb::error($sformatf("set-up: no sector of set %0d has a temporal hint", set));
    return env.addr(set, 1, sub, 0);
  endfunction

  // A read miss to a set not used before, so it installs a sector
  function gk_axi_txn fresh_miss();
    bit [47:0] target = temporal_sector(next_set, 2);
    next_set++;
    return env.make_read(0, part, target, 7, 5, 1, 0);
  endfunction

  // A full write into a one-way partition, evicting the dirty sector of the
  // previous trial
  function gk_axi_txn dirty_evict();
    bit [47:0] target = env.addr(write_set, next_tag, 3, 0);
    next_tag++;
    return env.make_write(0, part, target, 7, 5, 1, 0, 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Error log and corrected count against an error in one cycle
  // --------------------------------------------------------------------------
  // The cycle in which an error is found is the one whose edge sets its
  // INT_STATUS bit. irq follows from a register, so it is first seen high
  // two edges after that one.
  task automatic error_trial(bit uncorrectable, int offset, output longint found_at);
    int        set = error_set;
    bit [47:0] target = temporal_sector(set, 4);
    int        way;
    int        log_type;
    longint    start;
    longint    edge_written;
    longint    found;
    bit [31:0] value;
    bit        recorded;
    error_set++;
    env.read(0, part, target, 0, 5);
    way = model_way();
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h3);
    env.apb.write(gk_reg_map::REG_INT_STATUS, 32'h7FF);
    env.wait_cycles(4);
    tag_error(set, way, WORD_IDENTITY, uncorrectable,
              uncorrectable ? gk_model_pkg::GK_TERR_IDENTITY : gk_model_pkg::GK_TERR_CORRECTED,
              log_type);
    gk_port_log::clear();
    start = gk_port_log::edge_count;
    fork
      env.read(0, part, target, 0, 5);
      write_at(start + offset, gk_reg_map::REG_ERR_CLEAR, uncorrectable ? 32'h1 : 32'h2,
               edge_written);
    join
    found_at = -1;
    if (gk_port_log::irq_rise_edges.size() != 1) begin
      gk_tb::error($sformatf("%s error trial: irq rose %0d times",
                             uncorrectable ? "uncorrectable" : "corrected",
                             gk_port_log::irq_rise_edges.size()));
      return;
    end
    found    = gk_port_log::irq_rise_edges[0] - 2;
    found_at = found - start;
    recorded = edge_written <= found;
    if (uncorrectable) begin
      covered_log[int'(edge_written - found)] = 1;
      expect_log(recorded ? log_type : 0, set, way, 1'b0,
                 $sformatf("ERR_CLEAR.LOG %0d edges after the error", edge_written - found));
    end else begin
      covered_count[int'(edge_written - found)] = 1;
      expect_ce_count(recorded ? 1 : 0,
                      $sformatf("ERR_CLEAR.CE_COUNT %0d edges after the error", edge_written - found));
    end
  endtask

  task automatic error_sweep(bit uncorrectable);
    longint found_at;
    error_trial(uncorrectable, 60, found_at);
    if (found_at < 0) return;
    for (int shift = -3; shift <= 3; shift++) begin
      longint unused;
      error_trial(uncorrectable, int'(found_at) + shift, unused);
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  virtual task run();
    gk_axi_txn calibration;
    longint first_r;
    longint first_w;
    longint unused_r;
    longint unused_w;
    bring_up();
    env.exact_mode();
    env.quiet();
    part_config(part, 0, capacity(), all_ways());
    part_config(one_way, 0, capacity(), 1);
    env.commit();
    gk_port_log::enabled = 1'b1;
    env.apb.write(gk_reg_map::REG_INT_ENABLE,
                  gk_reg_map::INT_ENABLE_RESET | (32'h1 << gk_reg_map::INT_TAG_CE));

    // Misses: the decision and then each far R beat meet the write
    calibration = fresh_miss();
    counter_trial(calibration, 400, 32'h3, "calibration miss", first_r, unused_w);
    for (int offset = 0; offset <= 24; offset++)
      counter_trial(fresh_miss(), offset, 32'h3, "read miss", unused_r, unused_w);
    for (int offset = int'(first_r) - 2; offset <= int'(first_r) + 5; offset++) begin
      counter_trial(fresh_miss(), offset, 32'h3, "far R beats", unused_r, unused_w);
      counter_trial(fresh_miss(), offset, 32'h2, "far R beats", unused_r, unused_w);
    end

    // Hits of the sector installed by the calibration miss
    for (int offset = 0; offset <= 16; offset++)
      counter_trial(env.make_read(0, part, calibration.addr, 7, 5, 1, 0), offset, 32'h3,
                    "read hit", unused_r, unused_w);

    // Far W beats of dirty victims written back
    part = one_way;
    // The far port keeps the direction of its last burst, so the second
    // eviction gives the timing of the sweep
    counter_trial(dirty_evict(), 800, 32'h3, "first dirty sector", unused_r, unused_w);
    counter_trial(dirty_evict(), 800, 32'h3, "calibration eviction", unused_r, unused_w);
    counter_trial(dirty_evict(), 800, 32'h3, "calibration eviction", unused_r, first_w);
    if (first_w < 0) gk_tb::error("set-up: the dirty victim made no far write");
    else
      for (int offset = int'(first_w) - 10; offset <= int'(first_w) + 6; offset++) begin
        counter_trial(dirty_evict(), offset, 32'h3, "far W beats", unused_r, unused_w);
        counter_trial(dirty_evict(), offset, 32'h2, "far W beats", unused_r, unused_w);
      end
    for (int offset = 0; offset <= 40; offset++)
      counter_trial(dirty_evict(), offset, 32'h3, "write miss", unused_r, unused_w);
    part = 3;

    // Each sweep of an internal decision must see it on both sides of the write
    foreach (split[what])
      if (what != "calibration miss" && what != "first dirty sector" &&
          what != "calibration eviction" && what != "far R beats" && what != "far W beats") begin
        $display("GK_FIGURE %-28s %8d %-12s", {what, " before the write"}, split[what][1], "trials");
        $display("GK_FIGURE %-28s %8d %-12s", {what, " after the write"}, split[what][0], "trials");
        if (split[what][0] == 0 || split[what][1] == 0)
          gk_tb::error($sformatf("%s sweep never put the write on both sides of the decision", what));
      end
    if (!beat_r_met) gk_tb::error("no snapshot write fell in the cycle of a far R beat");
    if (!beat_w_met) gk_tb::error("no snapshot write fell in the cycle of a far W beat");

    // Error log and corrected count
    error_sweep(1'b1);
    error_sweep(1'b0);
    if (!covered_log.exists(0))
      gk_tb::error("no ERR_CLEAR.LOG write fell in the cycle of an uncorrectable error");
    if (!covered_count.exists(0))
      gk_tb::error("no ERR_CLEAR.CE_COUNT write fell in the cycle of a corrected error");
    gk_port_log::enabled = 1'b0;

    env.apb.write(gk_reg_map::REG_INT_ENABLE, gk_reg_map::INT_ENABLE_RESET);
    env.apb.write(gk_reg_map::REG_INT_STATUS, 32'h7FF);
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h3);
    env.clear_counters();
    env.clean_and_check_image();
  endtask

endclass
