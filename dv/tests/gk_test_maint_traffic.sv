// ============================================================================
// gk_test_maint_traffic.sv : random traffic under maintenance, commits and errors
// ============================================================================
// Each phase runs traffic on every port while a control thread starts
// maintenance operations and commits one after another, an error thread
// arms far errors on the volatile sectors, and a tag thread flips single
// bits of the tag RAM. The phase ends at a quiescent
// point with counter and interrupt checks and a whole-cache
// clean-invalidate, after which far memory is the only copy of the data.
class gk_test_maint_traffic extends gk_test;

  localparam int ACT_CLEAN_RANGE    = 0;
  localparam int ACT_CLEAN_PART     = 1;
  localparam int ACT_CLEAN_ALL      = 2;
  localparam int ACT_INV_RANGE_VOL  = 3;
  localparam int ACT_INV_RANGE      = 4;
  localparam int ACT_INV_PART       = 5;
  localparam int ACT_INV_ALL        = 6;
  localparam int ACT_CINV_RANGE     = 7;
  localparam int ACT_CINV_PART      = 8;
  localparam int ACT_CINV_ALL       = 9;
  localparam int ACT_COMMIT_FLUSH   = 10;
  localparam int ACT_COUNT          = 11;

  gk_maint_scoreboard msb;
  int                 phases       = 4;
  int                 volatile_pct = 15;
  int                 action_gap   = 1500;
  int                 error_gap    = 1500;
  int                 tag_gap      = 2500;
  longint             volatile_tag = 2000;
  int                 volatile_set = 900;
  bit                 stop_traffic;
  bit                 stop_errors;
  bit                 error_running;
  bit                 tag_running;
  bit                 flipped_sets [int];
  int                 tag_flips;
  int                 traffic_threads;
  int                 actions_done [ACT_COUNT];
  int                 part_regs    [16][6];
  longint unsigned    counts       [16][6];
  int                 rd_mark;
  int                 wr_mark;
  int                 error_reads;
  int                 error_writes;
  int                 window_phases;

  virtual function void configure();
    void'($value$plusargs("GK_PHASES=%d", phases));
    env.near.latency           = 20 + $urandom_range(60);
    env.near.wr_latency        = 20 + $urandom_range(60);
    env.near.ready_pct         = 50 + $urandom_range(40);
    env.near.reorder_pct       = 30;
    env.far.latency            = 60 + $urandom_range(140);
    env.far.wr_latency         = 60 + $urandom_range(140);
    env.far.ready_pct          = 40 + $urandom_range(50);
    env.far.turnaround         = $urandom_range(12);
    env.far.reorder_pct        = 30;
    env.near.ready_after_valid = gk_tb::chance(50);
    env.far.ready_after_valid  = gk_tb::chance(50);
    for (int port = 0; port < env.num_sp; port++) begin
      env.master[port].rready_pct        = 40 + $urandom_range(60);
      env.master[port].bready_pct        = 40 + $urandom_range(60);
      env.master[port].addr_gap_max      = 2 + $urandom_range(6);
      env.master[port].ready_after_valid = gk_tb::chance(50);
      env.master[port].max_outstanding   = 24;
      env.gen[port].id_count             = 1 + $urandom_range(5);
      env.gen[port].write_pct            = 30 + $urandom_range(30);
      env.gen[port].bad_part_pct         = 1;
      env.gen[port].add_pool(-1, 100, 3, 37, 1, env.ways + 4);
      for (int part = 0; part < env.num_parts; part++)
        env.gen[port].add_pool(part, 400 + part * 8, 2, 4, 64 + part * 16, env.ways / 2);
    end
    env.maint_limit = 400000;
    msb = new(env.far, env.num_parts, env.set_bits, volatile_tag);
    env.sb = msb;
    for (int port = 0; port < env.num_sp; port++) env.master[port].sb = msb;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function bit [47:0] volatile_sector();
    return env.addr(volatile_set + $urandom_range(1), int'(volatile_tag) + $urandom_range(env.ways + 1),
                    0, 0);
  endfunction

  task automatic port_traffic(int port);
    traffic_threads++;
    while (!stop_traffic) begin
      gk_axi_txn txn = env.gen[port].random(env.switcher[port].next());
      if (gk_tb::chance(volatile_pct)) txn.addr = volatile_sector() | {36'h0, txn.addr[11:0]};
      env.master[port].send(txn);
    end
    traffic_threads--;
  endtask

  task automatic random_gap(int mean);
    env.wait_cycles(1 + $urandom_range(2 * mean));
  endtask

  // A read error on chosen beats of the next fill, or every far access to
  // one line failing for a while
  task automatic error_thread();
    error_running = 1'b1;
    while (!stop_errors) begin
      bit [47:0] sub = volatile_sector() | 48'($urandom_range(15) << 8);
      random_gap(error_gap);
      if (stop_errors) break;
      msb.mark_error(sub);
      if (gk_tb::chance(50)) begin
        env.far.inject_read_error(sub, 4'($urandom_range(1, 15)));
        error_reads++;
      end else begin
        bit [47:0] line = sub | 48'($urandom_range(3) << 6);
        env.far.inject_error(line);
        error_writes++;
        random_gap(300);
        env.far.err_lines.delete(longint'(line >> 6));
      end
    end
    error_running = 1'b0;
  endtask

  // One bit per set and phase, so every tag error stays correctable. A row
  // that the bank rewrites before it reads it again loses the error unseen,
  // so the CE interrupt is not required.
  task automatic tag_error_thread();
    tag_running = 1'b1;
    while (!stop_errors) begin
      int set = $urandom_range(env.sets - 1);
      random_gap(tag_gap);
      if (stop_errors) break;
      if (flipped_sets.exists(set)) continue;
      env.tag_flip(set, $urandom_range(env.tag_row_bits() - 1));
      flipped_sets[set] = 1'b1;
      tag_flips++;
    end
    tag_running = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Control actions
  // --------------------------------------------------------------------------
  function bit is_window(int action);
    return action == ACT_INV_RANGE || action == ACT_INV_PART || action == ACT_INV_ALL;
  endfunction

  function bit [47:0] random_sector();
    gk_axi_gen gen = env.gen[$urandom_range(env.num_sp - 1)];
    if (gk_tb::chance(30)) return volatile_sector();
    return gen.pick_sector($urandom_range(env.num_parts - 1));
  endfunction

  task automatic do_maint(int op, int scope, int part, bit [47:0] first, bit [47:0] last);
    gk_tb::info($sformatf("maintenance op %0d scope %0d partition %0d range %012h..%012h", op,
                          scope, part, first, last));
    env.maint(op, scope, part, first, last);
  endtask

  task automatic do_action(int action);
    int        part  = $urandom_range(env.num_parts - 1);
    bit [47:0] first = random_sector();
    bit [47:0] last  = first + (48'($urandom_range(3 << env.set_bits)) << 12);
    int        op;
    if (is_window(action)) msb.window_open = 1'b1;
    op = (action <= ACT_CLEAN_ALL) ? gk_model_pkg::GK_MAINT_CLEAN :
         (action <= ACT_INV_ALL) ? gk_model_pkg::GK_MAINT_INVAL : gk_model_pkg::GK_MAINT_CLEAN_INV;
    case (action)
      ACT_CLEAN_RANGE, ACT_INV_RANGE, ACT_CINV_RANGE:
        do_maint(op, gk_model_pkg::GK_SCOPE_RANGE, 0, first, last);
      ACT_INV_RANGE_VOL: begin
        first = volatile_sector();
        last  = first + (48'($urandom_range(2 << env.set_bits)) << 12);
        do_maint(op, gk_model_pkg::GK_SCOPE_RANGE, 0, first, last);
      end
      ACT_CLEAN_PART, ACT_INV_PART, ACT_CINV_PART:
        do_maint(op, gk_model_pkg::GK_SCOPE_PART, part, '0, '0);
      ACT_CLEAN_ALL, ACT_INV_ALL, ACT_CINV_ALL:
        do_maint(op, gk_model_pkg::GK_SCOPE_ALL, 0, '0, '0);
      default: commit_flush(part);
    endcase
    actions_done[action]++;
  endtask

  task automatic set_reg(int part, int reg_index, int value);
    env.set_part(part, reg_index, value);
    part_regs[part][reg_index] = value;
  endtask

  // Quota cut, a flush of the partition, then its quota back
  task automatic commit_flush(int part);
    int cut_max  = 2 * env.ways + $urandom_range(2 * env.ways);
    int cut_mask = ($urandom() & all_ways()) | (1 << $urandom_range(env.ways - 1));
    gk_tb::info($sformatf("commit: partition %0d maximum %0d way mask %0h, then a flush", part,
                          cut_max, cut_mask));
    set_reg(part, gk_model_pkg::GK_PART_MAX, cut_max);
    set_reg(part, gk_model_pkg::GK_PART_WAY_MASK, cut_mask);
    env.commit();
    check_limits("after a quota cut");
    do_maint(gk_model_pkg::GK_MAINT_CLEAN_INV, gk_model_pkg::GK_SCOPE_PART, part, '0, '0);
    set_reg(part, gk_model_pkg::GK_PART_MAX, capacity());
    set_reg(part, gk_model_pkg::GK_PART_WAY_MASK, all_ways());
    env.commit();
  endtask

  // --------------------------------------------------------------------------
  // Counter and interrupt checks
  // --------------------------------------------------------------------------
  task automatic read_counters(bit clear);
    longint unsigned value;
    bit [31:0]       word;
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, clear ? 32'h3 : 32'h1);
    for (int part = 0; part < env.num_parts; part++) begin
      env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_HITS), value);
      counts[part][0] = value;
      env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_MISSES), value);
      counts[part][1] = value;
      env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_RD), value);
      counts[part][2] = value;
      env.apb.read64(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_FAR_WR), value);
      counts[part][3] = value;
      env.apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_OCCUPANCY), word);
      counts[part][4] = word;
      env.apb.read(gk_reg_map::cnt_reg(part, gk_reg_map::CNT_VALID_SUBS), word);
      counts[part][5] = word;
    end
  endtask

  // Every partition inside its maximum, at any time after a commit. Each
  // kind of mismatch is one error listing the partitions, so that a counter
  // fault does not use up the error limit before the data checks run.
  task automatic check_limits(string what);
    longint unsigned total = 0;
    string           over  = "";
    string           subs  = "";
    read_counters(1'b0);
    for (int part = 0; part < env.num_parts; part++) begin
      total += counts[part][4];
      if (counts[part][4] > longint'(part_regs[part][gk_model_pkg::GK_PART_MAX]))
        over = {over, $sformatf(" p%0d:%0d>%0d", part, counts[part][4],
                                part_regs[part][gk_model_pkg::GK_PART_MAX])};
      if (counts[part][5] > 16 * counts[part][4])
        subs = {subs, $sformatf(" p%0d:%0d/%0d", part, counts[part][5], counts[part][4])};
    end
    if (over != "") gk_tb::error($sformatf("%s: occupancy above the maximum:%s", what, over));
    if (subs != "")
      gk_tb::error($sformatf("%s: more valid subsectors than 16 per sector held (valid/sectors):%s",
                             what, subs));
    if (total > capacity())
      gk_tb::error($sformatf("%s: %0d sectors held in a cache of %0d", what, total, capacity()));
  endtask

  // After the whole-cache clean-invalidate: pieces counted exactly once,
  // every far beat charged, and nothing held
  task automatic check_quiescent_counters(int phase);
    longint unsigned far_rd  = 0;
    longint unsigned far_wr  = 0;
    longint unsigned seen_rd = 0;
    longint unsigned seen_wr = 0;
    string           pieces  = "";
    string           held    = "";
    read_counters(1'b1);

    // The model's counts and the far marks restart with the design's, for
    // the end-of-test check
    env.clear_counters();
    for (int index = rd_mark; index < env.far.rd_log.size(); index++)
      far_rd += 64 * env.far.rd_log[index].beats();
    for (int index = wr_mark; index < env.far.wr_log.size(); index++)
      far_wr += 64 * env.far.wr_log[index].beats();
    for (int part = 0; part < env.num_parts; part++) begin
      if (counts[part][0] + counts[part][1] != msb.pieces[part])
        pieces = {pieces, $sformatf(" p%0d:%0d+%0d/%0d", part, counts[part][0], counts[part][1],
                                    msb.pieces[part])};
      if (counts[part][4] != 0 || counts[part][5] != 0)
        held = {held, $sformatf(" p%0d:%0d/%0d", part, counts[part][4], counts[part][5])};
      seen_rd += counts[part][2];
      seen_wr += counts[part][3];
    end
    if (pieces != "")
      gk_tb::error($sformatf("phase %0d: hits and misses do not add up to the pieces sent (hits+misses/pieces):%s",
                             phase, pieces));
    if (held != "")
      gk_tb::error($sformatf("phase %0d: counts left after a whole-cache clean-invalidate (sectors/valid subsectors):%s",
                             phase, held));
    if (seen_rd != far_rd)
      gk_tb::error($sformatf("phase %0d: far read counters sum to %0d bytes, far port carried %0d",
                             phase, seen_rd, far_rd));
    if (seen_wr != far_wr)
      gk_tb::error($sformatf("phase %0d: far write counters sum to %0d bytes, far port carried %0d",
                             phase, seen_wr, far_wr));
    gk_tb::info($sformatf("phase %0d: %0d far read and %0d far write bytes counted", phase,
                          seen_rd, seen_wr));
  endtask

  task automatic check_interrupts(int phase);
    bit [31:0] status;
    bit [31:0] expected = '0;
    bit [31:0] mask;
    for (int index = rd_mark; index < env.far.rd_log.size(); index++)
      foreach (env.far.rd_log[index].beat_resp[beat])
        if (env.far.rd_log[index].beat_resp[beat] != 2'b00)
          expected[gk_reg_map::INT_FAR_RD_ERR] = 1'b1;
    for (int index = wr_mark; index < env.far.wr_log.size(); index++)
      if (env.far.wr_log[index].resp != 2'b00) expected[gk_reg_map::INT_FAR_WR_ERR] = 1'b1;
    expected[gk_reg_map::INT_PART_ERR] = msb.bad_part_bursts > 0;
    mask = 32'h7F;
    if (flipped_sets.size() > 0) mask[gk_reg_map::INT_TAG_CE] = 1'b0;
    env.apb.read(gk_reg_map::REG_INT_STATUS, status);
    if ((status & mask) != expected)
      gk_tb::error($sformatf("phase %0d: INT_STATUS error bits %02h, expected %02h", phase,
                             status & mask, expected));
    if (env.apb.vif.irq !== |(status & gk_reg_map::INT_ENABLE_RESET))
      gk_tb::error($sformatf("phase %0d: irq %b with INT_STATUS %03h", phase, env.apb.vif.irq,
                             status));
    env.apb.write(gk_reg_map::REG_INT_STATUS, 32'h7FF);
    env.wait_cycles(2);
    if (env.apb.vif.irq !== 1'b0)
      gk_tb::error($sformatf("phase %0d: irq still high after INT_STATUS was cleared", phase));
  endtask

  // --------------------------------------------------------------------------
  // Quiescent point
  // --------------------------------------------------------------------------
  // Volatile lines stay out of the model, because its final image would
  // otherwise hold their values from this point and miss later writes
  task automatic resync_model();
    gk_model_pkg::gk_model_reset();
    foreach (env.far.lines[key])
      if (!msb.is_volatile(48'(key) << 6))
        void'(gk_model_pkg::gk_model_far_sync(longint'(key) << 6, env.far.lines[key],
                                              int'(env.far.line_poison(48'(key) << 6))));
    for (int part = 0; part < env.num_parts; part++)
      for (int reg_index = 0; reg_index < 6; reg_index++)
        void'(gk_model_pkg::gk_model_set_part(part, reg_index, part_regs[part][reg_index]));
    void'(gk_model_pkg::gk_model_commit());
  endtask

  task automatic quiescent_point(int phase);
    bit window = msb.window_open;
    env.wait_idle();
    check_limits($sformatf("phase %0d", phase));
    env.far.err_once.delete();
    env.far.err_lines.delete();
    if (!window) env.clean_and_check_image();
    env.maint(gk_model_pkg::GK_MAINT_CLEAN_INV, gk_model_pkg::GK_SCOPE_ALL, 0, '0, '0);
    check_quiescent_counters(phase);
    check_interrupts(phase);
    if (msb.check_far_image(1'b0) != 0)
      gk_tb::error($sformatf("phase %0d: far image holds values never written", phase));
    msb.clear_pieces();
    flipped_sets.delete();
    rd_mark = env.far.rd_log.size();
    wr_mark = env.far.wr_log.size();
    if (window) begin
      resync_model();
      window_phases++;
    end
    msb.sync();
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic phase_run(int phase, int actions [$]);
    stop_traffic = 1'b0;
    stop_errors  = 1'b0;
    for (int port = 0; port < env.num_sp; port++) begin
      automatic int p = port;
      fork
        port_traffic(p);
      join_none
    end
    fork
      error_thread();
      tag_error_thread();
    join_none
    foreach (actions[index]) begin
      random_gap(action_gap);
      do_action(actions[index]);
    end
    random_gap(action_gap);
    stop_errors  = 1'b1;
    stop_traffic = 1'b1;
    wait (traffic_threads == 0 && !error_running && !tag_running);
    quiescent_point(phase);
  endtask

  virtual task run();
    int        schedule [$];
    int        safe     [$];
    bit [31:0] ce_count;
    bring_up();
    for (int part = 0; part < env.num_parts; part++) begin
      part_regs[part][gk_model_pkg::GK_PART_MIN]      = 0;
      part_regs[part][gk_model_pkg::GK_PART_MAX]      = capacity();
      part_regs[part][gk_model_pkg::GK_PART_WAY_MASK] = all_ways();
      part_regs[part][gk_model_pkg::GK_PART_RESERVE]  = 0;
      part_regs[part][gk_model_pkg::GK_PART_WEIGHT]   = 1;
      part_regs[part][gk_model_pkg::GK_PART_SHARE]    = 1;
    end
    msb.clear_pieces();
    msb.sync();
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h3);

    // Every kind of action once, shuffled over the phases before the last
    for (int action = 0; action < ACT_COUNT; action++) schedule.push_back(action);
    schedule.shuffle();
    for (int phase = 0; phase < phases - 1; phase++) begin
      int actions [$];
      int share = (schedule.size() + (phases - 2 - phase)) / (phases - 1 - phase);
      for (int index = 0; index < share && schedule.size() > 0; index++)
        actions.push_back(schedule.pop_front());
      gk_tb::info($sformatf("phase %0d: %0d actions", phase, actions.size()));
      phase_run(phase, actions);
    end

    // The last phase leaves the model in step for the final image
    for (int action = 0; action < ACT_COUNT; action++)
      if (!is_window(action)) safe.push_back(action);
    safe.shuffle();
    while (safe.size() > 3) void'(safe.pop_back());
    phase_run(phases - 1, safe);

    // A far read error must poison the beats it reaches, so SLVERR with
    // RUSER 0 fails the test once, and the run goes on to check the rest
    if (msb.slverr_unpoisoned != 0)
      gk_tb::error($sformatf("%0d R beats returned SLVERR with RUSER 0 after far read errors",
                             msb.slverr_unpoisoned));
    for (int action = 0; action < ACT_COUNT; action++)
      if (actions_done[action] == 0)
        gk_tb::error($sformatf("action %0d never ran", action));
    env.apb.read(gk_reg_map::REG_ERR_CE_COUNT, ce_count);
    if (tag_flips > 0 && ce_count == 0)
      gk_tb::error($sformatf("%0d tag bits flipped and no corrected error counted", tag_flips));
    gk_tb::info($sformatf("%0d phases, %0d with a model resynchronization, %0d read errors and %0d line errors armed, %0d tag bits flipped, %0d corrected errors counted, %0d shadow beats checked",
                          phases, window_phases, error_reads, error_writes, tag_flips, ce_count,
                          msb.shadow_beats));
    for (int port = 0; port < env.num_sp; port++)
      gk_tb::info($sformatf("port %0d: %0d reads, %0d writes, %0d partition switches", port,
                            env.master[port].reads_done, env.master[port].writes_done,
                            env.switcher[port].switches));
  endtask

endclass
