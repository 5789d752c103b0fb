// ============================================================================
// gk_test_maint_traffic.sv : random traffic under maintenance, commits and errors
// ============================================================================
// Each phase runs traffic on every port while a control thread starts
// maintenance operations and commits one after another, an error thread
// arms far errors on the volatile sectors, and a tag thread flips single
// bits of the tag RAM. Every phase after the first starts from a reset, so
// that a few sectors can be placed in the error sets one at a time and given
// two-bit tag errors with the model's outcome, which traffic or a walk then
// finds. The phase ends at a quiescent point with counter, error log and
// interrupt checks and a whole-cache clean-invalidate, after which far
// memory is the only copy of the data. GK_ACTIONS selects the action kinds
// of a run, so the large build can split them over several runs.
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

  // Two-bit tag errors: target way and damaged words
  localparam int UE_DIRTY           = 0;
  localparam int UE_CLEAN           = 1;
  localparam int UE_EMPTY           = 2;
  localparam int UE_IDENTITY        = 0;
  localparam int UE_STATE           = 1;
  localparam int UE_BOTH            = 2;
  localparam int ERROR_SETS         = 4;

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
  int                 selected     [$];
  int                 final_actions = 3;
  int                 ue_per_phase  = 3;
  int                 ue_done      [3][3];
  int                 ue_found;
  int                 ue_kinds     [$];
  int                 ue_first      = -1;
  int                 ue_type      [$];
  int                 ue_set       [$];
  int                 ue_way       [$];
  longint unsigned    ce_total;

  virtual function void configure();
    string action_list;
    void'($value$plusargs("GK_PHASES=%d", phases));
    void'($value$plusargs("GK_FINAL_ACTIONS=%d", final_actions));
    void'($value$plusargs("GK_TAG_UE=%d", ue_per_phase));
    void'($value$plusargs("GK_TAG_UE_FIRST=%d", ue_first));
    if ($value$plusargs("GK_ACTIONS=%s", action_list)) parse_actions(action_list);
    if (ue_per_phase > ERROR_SETS) ue_per_phase = ERROR_SETS;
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
  // Comma-separated action kinds
  function void parse_actions(string text);
    int value = -1;
    for (int index = 0; index <= text.len(); index++) begin
      byte code = (index < text.len()) ? text[index] : 8'h2C;
      if (code >= 8'h30 && code <= 8'h39) value = (value < 0 ? 0 : 10 * value) + (code - 8'h30);
      else begin
        if (value >= 0 && value < ACT_COUNT) selected.push_back(value);
        else if (value >= 0) gk_tb::error($sformatf("GK_ACTIONS: no action %0d", value));
        value = -1;
      end
    end
  endfunction

  // The error sets follow the two volatile sets and carry volatile tags only
  function bit is_error_set(int set);
    return set >= volatile_set + 2 && set < volatile_set + 2 + ERROR_SETS;
  endfunction

  function bit [47:0] volatile_sector();
    int set = volatile_set + $urandom_range(1);
    if (ue_per_phase > 0 && gk_tb::chance(40))
      set = volatile_set + 2 + $urandom_range(ERROR_SETS - 1);
    return env.addr(set, int'(volatile_tag) + $urandom_range(env.ways + 1), 0, 0);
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
      if (flipped_sets.exists(set) || is_error_set(set)) continue;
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
    expected[gk_reg_map::INT_TAG_UE]   = ue_type.size() > 0;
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

  // Every two-bit error was found by the walks at the latest. The log holds
  // whichever was found first, and OVERFLOW tells that there were more.
  task automatic check_error_log(int phase);
    bit [31:0] log_word;
    bit        matched = 1'b0;
    env.apb.read(gk_reg_map::REG_ERR_LOG, log_word);
    if (ue_type.size() == 0) begin
      if (log_word != 0)
        gk_tb::error($sformatf("phase %0d: ERR_LOG %08h with no two-bit error injected", phase,
                               log_word));
      return;
    end
    foreach (ue_type[index])
      if (log_word[2:0] == 3'(ue_type[index]) && log_word[7:4] == 4'(ue_way[index]) &&
          log_word[28:16] == 13'(ue_set[index]))
        matched = 1'b1;
    if (!log_word[31] || !matched || log_word[30] != (ue_type.size() > 1)) begin
      string injected = "";
      foreach (ue_type[index])
        injected = {injected, $sformatf(" type %0d set %0d way %0d;", ue_type[index],
                                        ue_set[index], ue_way[index])};
      gk_tb::error($sformatf("phase %0d: ERR_LOG %08h, model expects one of%s overflow %0d", phase,
                             log_word, injected, ue_type.size() > 1));
    end
    ue_found += ue_type.size();
    env.apb.write(gk_reg_map::REG_ERR_CLEAR, 32'h1);
  endtask

  // --------------------------------------------------------------------------
  // Two-bit tag errors
  // --------------------------------------------------------------------------
  function string word_name(int words);
    case (words)
      UE_IDENTITY: return "the identity word";
      UE_STATE:    return "the state word";
      default:     return "both words";
    endcase
  endfunction

  function string target_name(int target);
    case (target)
      UE_DIRTY: return "dirty";
      UE_CLEAN: return "clean";
      default:  return "empty";
    endcase
  endfunction

  // One burst in exact mode, for a sector whose way the model places
  task automatic placed_access(gk_axi_txn txn, output int way);
    int handle = gk_model_pkg::gk_model_begin(txn.port, int'(txn.part), int'(txn.id),
                                              int'(txn.is_write), longint'(txn.addr),
                                              int'(txn.len), int'(txn.size), int'(txn.burst));
    way = -1;
    if (handle < 0) begin
      gk_tb::error($sformatf("model refused %s: %s", txn.sprint(), gk_model_pkg::gk_model_error()));
      return;
    end
    if (txn.is_write)
      for (int beat = 0; beat < txn.beats(); beat++)
        void'(gk_model_pkg::gk_model_wbeat(handle, beat, txn.wdata[beat], txn.wstrb[beat]));
    if (gk_model_pkg::gk_model_exec(handle) != 1 ||
        gk_model_pkg::gk_model_lookup_field(0, gk_model_pkg::GK_LF_KIND) !=
        gk_model_pkg::GK_KIND_SECTOR_MISS)
      gk_tb::error($sformatf("set-up %s: model gives no sector miss in the main array (%s)",
                             txn.sprint(), gk_model_pkg::gk_model_error()));
    else way = model_way();
    env.master[txn.port].execute(txn);
    void'(gk_model_pkg::gk_model_done(handle));
    env.wait_near_writes();
  endtask

  // The model leaves volatile lines out, so the lines of a sector placed
  // for a tag error are given to it first. An earlier phase can have
  // written a poisoned way back, and a fill from those lines poisons its
  // subsector, which makes an identity-word error dirty (log type 2).
  function void far_to_model(bit [47:0] sector);
    for (int line = 0; line < 64; line++) begin
      longint key = longint'(sector >> 6) + line;
      if (env.far.lines.exists(key))
        void'(gk_model_pkg::gk_model_far_sync(key << 6, env.far.lines[key],
                                              int'(env.far.line_poison(48'(key) << 6))));
    end
  endfunction

  // After a reset the model knows every way, so a dirty and a clean sector
  // are placed in each error set, and one way of the set gets two-bit
  // errors in one or both words. Check bits are flipped, so the data read
  // from a damaged word is exact and the counts stay predictable. The nine
  // combinations of way and words are taken in a shuffled cycle, or in
  // order from GK_TAG_UE_FIRST, so that split runs share them out.
  task automatic inject_tag_errors(int phase);
    int count = ue_per_phase;
    ue_type.delete();
    ue_set.delete();
    ue_way.delete();
    for (int index = 0; index < count; index++) begin
      int        set    = volatile_set + 2 + index;
      int        part   = $urandom_range(env.num_parts - 1);
      int        port   = $urandom_range(env.num_sp - 1);
      int        tag    = int'(volatile_tag) + $urandom_range(env.ways);
      int        target;
      int        words;
      int        way    = -1;
      int        ways_used [2];
      int        log_type;
      int        unused;
      bit [15:0] poisoned = '0;
      bit [47:0] sectors [2];
      if (ue_kinds.size() == 0) begin
        for (int kind = 0; kind < 9; kind++) ue_kinds.push_back(kind);
        if (ue_first < 0) ue_kinds.shuffle();
        else
          for (int turn = 0; turn < ue_first % 9; turn++)
            ue_kinds.push_back(ue_kinds.pop_front());
      end
      target     = ue_kinds[0] / 3;
      words      = ue_kinds.pop_front() % 3;
      sectors[0] = env.addr(set, tag, 0, 0);
      sectors[1] = env.addr(set, tag + 1, 0, 0);
      foreach (sectors[index]) far_to_model(sectors[index]);
      placed_access(env.make_write(port, part, sectors[0] | 48'($urandom_range(15) << 8), 7, 5, 1,
                                   0, gk_tb::chance(50)), ways_used[0]);
      placed_access(env.make_read(port, part, sectors[1] | 48'($urandom_range(15) << 8), 7, 5, 1,
                                  0), ways_used[1]);
      if (ways_used[0] < 0 || ways_used[1] < 0) return;
      if (target != UE_EMPTY) way = ways_used[target];
      else
        for (int candidate = env.ways - 1; candidate >= 0; candidate--)
          if (!gk_model_pkg::gk_model_way_valid(set, candidate)) way = candidate;
      if (way >= 0)
        poisoned = gk_model_pkg::gk_model_way_dirty_mask(set, way) &
                   ~gk_model_pkg::gk_model_way_valid_mask(set, way);
      env.wait_cycles(32);
      case (words)
        UE_IDENTITY:
          tag_error(set, way, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_IDENTITY, log_type);
        UE_STATE: tag_error(set, way, WORD_STATE, 1'b1, gk_model_pkg::GK_TERR_STATE, log_type);
        default: begin
          tag_error(set, way, WORD_IDENTITY, 1'b1, gk_model_pkg::GK_TERR_CORRECTED, unused);
          tag_error(set, way, WORD_STATE, 1'b1, gk_model_pkg::GK_TERR_BOTH, log_type);
        end
      endcase
      gk_tb::info($sformatf("phase %0d: two-bit error in %s of set %0d way %0d (%s way%s), log type %0d",
                            phase, word_name(words), set, way, target_name(target),
                            (poisoned != 0) ? $sformatf(", poisoned subsectors %04h", poisoned) : "",
                            log_type));
      ue_type.push_back(log_type);
      ue_set.push_back(set);
      ue_way.push_back(way);
      ue_done[target][words]++;

      // Poison that the repair may return: a poisoned set on every miss,
      // a poisoned way on its own sector
      if (gk_model_pkg::gk_model_set_poisoned(set) != 0)
        for (int other = 0; other < env.ways + 2; other++)
          for (int sub = 0; sub < 16; sub++)
            msb.mark_poison(env.addr(set, int'(volatile_tag) + other, sub, 0));
      else if (log_type == 3 && target != UE_EMPTY)
        for (int sub = 0; sub < 16; sub++) msb.mark_poison(sectors[target] | 48'(sub << 8));
    end

    // The error sets leave the model, like every volatile sector
    resync_model();
  endtask

  // A reset between phases, with the quotas back at their reset values
  task automatic phase_reset();
    bit [31:0] ce_count;
    env.apb.read(gk_reg_map::REG_ERR_CE_COUNT, ce_count);
    ce_total += ce_count;
    env.reset(8 + $urandom_range(8));
    env.wait_init();
    default_regs();
    resync_model();
    msb.sync();
  endtask

  function void default_regs();
    for (int part = 0; part < env.num_parts; part++) begin
      part_regs[part][gk_model_pkg::GK_PART_MIN]      = 0;
      part_regs[part][gk_model_pkg::GK_PART_MAX]      = capacity();
      part_regs[part][gk_model_pkg::GK_PART_WAY_MASK] = all_ways();
      part_regs[part][gk_model_pkg::GK_PART_RESERVE]  = 0;
      part_regs[part][gk_model_pkg::GK_PART_WEIGHT]   = 1;
      part_regs[part][gk_model_pkg::GK_PART_SHARE]    = 1;
    end
  endfunction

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
    check_error_log(phase);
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
    if (phase > 0) phase_reset();
    inject_tag_errors(phase);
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
    default_regs();
    msb.clear_pieces();
    msb.sync();
    env.apb.write(gk_reg_map::REG_CNT_SNAPSHOT, 32'h3);

    // Every selected kind of action once, shuffled over the phases before
    // the last
    if (selected.size() == 0)
      for (int action = 0; action < ACT_COUNT; action++) selected.push_back(action);
    schedule = selected;
    schedule.shuffle();

    // A single phase runs the selection alone, and its final check is the
    // model's image when no invalidate is among it
    if (phases == 1) begin
      phase_run(0, schedule);
      schedule.delete();
    end
    for (int phase = 0; phase < phases - 1; phase++) begin
      int actions [$];
      int share = (schedule.size() + (phases - 2 - phase)) / (phases - 1 - phase);
      for (int index = 0; index < share && schedule.size() > 0; index++)
        actions.push_back(schedule.pop_front());
      gk_tb::info($sformatf("phase %0d: %0d actions", phase, actions.size()));
      phase_run(phase, actions);
    end

    // The last phase leaves the model in step for the final image
    if (phases > 1) begin
      for (int action = 0; action < ACT_COUNT; action++)
        if (!is_window(action)) safe.push_back(action);
      safe.shuffle();
      while (safe.size() > final_actions) void'(safe.pop_back());
      phase_run(phases - 1, safe);
    end

    // A far read error must poison the beats it reaches, so SLVERR with
    // RUSER 0 fails the test once, and the run goes on to check the rest
    if (msb.slverr_unpoisoned != 0)
      gk_tb::error($sformatf("%0d R beats returned SLVERR with RUSER 0 after far read errors",
                             msb.slverr_unpoisoned));
    foreach (selected[index])
      if (actions_done[selected[index]] == 0)
        gk_tb::error($sformatf("action %0d never ran", selected[index]));
    env.apb.read(gk_reg_map::REG_ERR_CE_COUNT, ce_count);
    ce_total += ce_count;
    if (tag_flips > 0 && ce_total == 0)
      gk_tb::error($sformatf("%0d tag bits flipped and no corrected error counted", tag_flips));
    if (ue_per_phase > 0 && ue_found == 0) gk_tb::error("no two-bit tag error was injected");
    gk_tb::info($sformatf("%0d phases, %0d with a model resynchronization, %0d read errors and %0d line errors armed, %0d tag bits flipped, %0d corrected errors counted, %0d two-bit errors injected, %0d shadow beats checked",
                          phases, window_phases, error_reads, error_writes, tag_flips, ce_total,
                          ue_found, msb.shadow_beats));
    for (int target = 0; target < 3; target++)
      gk_tb::info($sformatf("two-bit errors on %s ways: %0d identity, %0d state, %0d both",
                            target_name(target), ue_done[target][UE_IDENTITY],
                            ue_done[target][UE_STATE], ue_done[target][UE_BOTH]));
    for (int port = 0; port < env.num_sp; port++)
      gk_tb::info($sformatf("port %0d: %0d reads, %0d writes, %0d partition switches", port,
                            env.master[port].reads_done, env.master[port].writes_done,
                            env.switcher[port].switches));
  endtask

endclass
