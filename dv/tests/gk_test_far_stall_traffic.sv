// ============================================================================
// gk_test_far_stall_traffic.sv : random traffic through far-memory stall windows
// ============================================================================
// Far memory goes through windows in which it holds ARREADY low, holds every
// B (and with it the commit of the write data), does both, or answers very
// slowly, so that fills pile up at the fill limit, write-back records stay
// live and refills wait for the B of their subsector's write-back. Besides
// the data, response and final image checks of the model, the far-port log
// is checked against two rules of the specification's data order. A far
// read must follow the B of every write-back of its subsector whose AW came
// before it. Two write-backs of one subsector that overlap on the port must
// share an AXI ID, because far memory may answer, and here commit, writes
// of different IDs in any order.
class gk_test_far_stall_traffic extends gk_test;

  localparam int FILL_LIMIT = 40;
  localparam int COLD_TAG   = 1000;

  localparam int WINDOW_AR   = 0;
  localparam int WINDOW_B    = 1;
  localparam int WINDOW_BOTH = 2;
  localparam int WINDOW_SLOW = 3;

  int          count      = 400;
  int          hold_min   = 200;
  int          hold_max   = 3000;
  int          gap_min    = 100;
  int          gap_max    = 1500;
  int          full_pct   = 8;
  int          narrow_pct = 8;
  int          recent_pct = 25;
  int          cold_pct   = 5;
  int          cold_sent;
  int          base_latency;
  int          base_wr_latency;

  bit          stop_windows;
  bit          windows_running;
  bit          sampling;
  int          senders;
  gk_axi_txn   sent       [$];
  bit [47:0]   recent     [$];

  // Window record
  int          windows    [4];
  longint      held_cycles[4];
  longint      b_held_from[$];
  longint      b_held_to  [$];

  // Far-port peaks, sampled after every clock edge
  int          peak_reads;
  int          peak_writes;
  longint      limit_cycles;

  virtual function void configure();
    void'($value$plusargs("GK_COUNT=%d", count));
    void'($value$plusargs("GK_HOLD_MIN=%d", hold_min));
    void'($value$plusargs("GK_HOLD_MAX=%d", hold_max));
    void'($value$plusargs("GK_GAP_MIN=%d", gap_min));
    void'($value$plusargs("GK_GAP_MAX=%d", gap_max));
    env.near.latency           = 20 + $urandom_range(60);
    env.near.wr_latency        = 20 + $urandom_range(60);
    env.near.ready_pct         = 50 + $urandom_range(40);
    env.near.reorder_pct       = 30;
    env.far.latency            = 60 + $urandom_range(150);
    env.far.wr_latency         = 60 + $urandom_range(150);
    env.far.ready_pct          = 40 + $urandom_range(50);
    env.far.turnaround         = $urandom_range(12);
    env.far.reorder_pct        = 30;
    env.near.ready_after_valid = gk_tb::chance(50);
    env.far.ready_after_valid  = gk_tb::chance(50);
    base_latency               = env.far.latency;
    base_wr_latency            = env.far.wr_latency;

    // No response comes while a window holds both far channels, so the
    // watchdog allows the longest window on top of its usual limit
    if (!$test$plusargs("GK_WATCHDOG=")) env.watchdog_limit = hold_max + 20000;
    env.maint_limit = 400000;

    for (int port = 0; port < env.num_sp; port++) begin
      env.master[port].rready_pct        = 40 + $urandom_range(60);
      env.master[port].bready_pct        = 40 + $urandom_range(60);
      env.master[port].addr_gap_max      = $urandom_range(3);
      env.master[port].ready_after_valid = gk_tb::chance(50);
      env.gen[port].id_count             = 1 + $urandom_range(7);
      env.gen[port].write_pct            = 30 + $urandom_range(20);
      env.gen[port].bad_part_pct         = 1;

      // Shared sets of one tag bank and of the others, more sectors than
      // ways in each, and a private pool per partition that also overflows
      // its sets, so dirty victims and refills of them are frequent
      env.gen[port].add_pool(-1, 100, 4, 4, 1, env.ways + 4);
      env.gen[port].add_pool(-1, 201, 3, 1, 1, env.ways + 2);
      for (int part = 0; part < env.num_parts; part++)
        env.gen[port].add_pool(part, 400 + part * 8, 2, 1, 64 + part * 16, env.ways + 2);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Partitions
  // --------------------------------------------------------------------------
  // Reserves differ among partitions 0 to 3, partition 1 fills the NT buffer
  // only, partition 2 has two ways, partition 3 a minimum and partition 4 a
  // small maximum. The others get random way masks.
  task automatic program_partitions();
    int reserves[4] = '{8, 4, 2, 1};
    if (env.num_parts < 16) reserves = '{4, 2, 1, 1};
    for (int part = 0; part < env.num_parts; part++) begin
      int min     = 0;
      int max     = capacity();
      int mask    = all_ways();
      int reserve = (part < 4) ? reserves[part] : 0;
      case (part)
        1:       max = 0;
        2:       mask = 3 << (2 * $urandom_range(env.ways / 2 - 1));
        3:       min = 8;
        4:       max = 4;
        default:
          if (part != 0 && gk_tb::chance(50))
            mask = ($urandom() & all_ways()) | (1 << $urandom_range(env.ways - 1));
      endcase
      part_config(part, min, max, mask, reserve, 1 + $urandom_range(3), 1 + $urandom_range(7));
    end
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  // A subsector written lately at a slave port, or one whose write-back
  // far memory has taken lately or still holds without a B
  function bit [47:0] hot_subsector();
    int written = env.far.wr_log.size();
    if (env.far.b_queue.size() > 0 && gk_tb::chance(60))
      return {env.far.b_queue[$urandom_range(env.far.b_queue.size() - 1)].addr[47:8], 8'h0};
    if (written > 0 && gk_tb::chance(50))
      return {env.far.wr_log[written - 1 - $urandom_range((written > 32) ? 31 : written - 1)].addr[47:8],
              8'h0};
    return recent[$urandom_range(recent.size() - 1)];
  endfunction

  // Reads of sectors never touched before, in the shared sets, so that
  // they also evict dirty pool sectors. Most requests are such reads while
  // far memory is slow, so that fills pile up to the fill limit.
  function gk_axi_txn cold_read(int port, int part, int id);
    int index = cold_sent++;
    int set   = (index % 2 == 0) ? 100 + 4 * $urandom_range(3) : 201 + $urandom_range(2);
    return env.make_read(port, part, env.addr(set, COLD_TAG + index, $urandom_range(15),
                                              64 * $urandom_range(3)),
                         1, 5, 1, id);
  endfunction

  function gk_axi_txn next_txn(int port);
    int        part   = env.switcher[port].next();
    int        id     = $urandom_range(env.gen[port].id_count - 1);
    bit [47:0] sector = env.gen[port].pick_sector(part);
    bit [47:0] sub    = sector | (48'($urandom_range(15)) << 8);
    bit        slow    = env.far.latency != base_latency;
    gk_axi_txn txn;
    if (gk_tb::chance(slow ? 70 : env.far.hold_arready ? 30 : cold_pct))
      return cold_read(port, part, id);
    if (recent.size() > 0 &&
        gk_tb::chance((env.far.hold_bvalid && env.far.b_queue.size() > 0) ? 50 : recent_pct)) begin
      sub = hot_subsector();
      if (gk_tb::chance(70)) return env.make_read(port, part, sub | 48'(64 * $urandom_range(3)),
                                                  1, 5, 1, id);
      txn = env.make_write(port, part, sub | 48'(64 * $urandom_range(3)), 1, 5, 1, id,
                           gk_tb::chance(50));
    end else if (gk_tb::chance(full_pct)) begin
      txn = env.make_write(port, part, sub, 7, 5, 1, id, 1'b1);
    end else if (gk_tb::chance(narrow_pct)) begin
      txn = env.make_write(port, part, sub | 48'(64 * $urandom_range(3)), 1, 5, 1, id, 1'b0);
    end else begin
      txn = env.gen[port].random(part);
    end
    if (txn.is_write) begin
      recent.push_back({txn.addr[47:8], 8'h0});
      if (recent.size() > 48) void'(recent.pop_front());
    end
    return txn;
  endfunction

  task automatic port_traffic(int port);
    for (int index = 0; index < count; index++) begin
      gk_axi_txn txn = next_txn(port);
      sent.push_back(txn);
      env.master[port].send(txn);
    end
    senders--;
  endtask

  // --------------------------------------------------------------------------
  // Far-memory windows
  // --------------------------------------------------------------------------
  // The first four windows take every kind once, in random order
  task automatic window_thread();
    int kinds[$] = '{WINDOW_AR, WINDOW_B, WINDOW_BOTH, WINDOW_SLOW};
    kinds.shuffle();
    windows_running = 1'b1;
    env.wait_cycles(200 + $urandom_range(800));
    while (!stop_windows) begin
      int kind   = (kinds.size() > 0) ? kinds.pop_front() : $urandom_range(3);
      int length = $urandom_range(hold_min, hold_max);
      windows[kind]++;
      held_cycles[kind] += length;
      case (kind)
        WINDOW_AR:   env.far.hold_arready = 1'b1;
        WINDOW_B:    env.far.hold_bvalid = 1'b1;
        WINDOW_BOTH: begin
          env.far.hold_arready = 1'b1;
          env.far.hold_bvalid  = 1'b1;
        end
        default: begin
          env.far.latency    = 400 + $urandom_range(1100);
          env.far.wr_latency = 400 + $urandom_range(1100);
        end
      endcase
      if (env.far.hold_bvalid) b_held_from.push_back(gk_tb::cycle);
      env.wait_cycles(length);
      if (env.far.hold_bvalid) b_held_to.push_back(gk_tb::cycle);
      env.far.hold_arready = 1'b0;
      env.far.hold_bvalid  = 1'b0;
      env.far.latency      = base_latency;
      env.far.wr_latency   = base_wr_latency;
      if (!stop_windows) env.wait_cycles($urandom_range(gap_min, gap_max));
    end
    windows_running = 1'b0;
  endtask

  // Far reads from the AR handshake to the last R beat, far writes from the
  // AW handshake to the B handshake
  task automatic sample_thread();
    while (sampling) begin
      int reads;
      int writes;
      @(negedge env.ctrl.clk);
      reads  = env.far.rd_queue.size() + ((env.far.r_burst != null) ? 1 : 0);
      writes = env.far.aw_queue.size() + env.far.b_queue.size() + (env.far.vif.bvalid ? 1 : 0);
      if (reads > peak_reads) peak_reads = reads;
      if (writes > peak_writes) peak_writes = writes;
      if (reads >= FILL_LIMIT) limit_cycles++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Far-port order
  // --------------------------------------------------------------------------
  function bit b_was_held(gk_mem_burst burst);
    foreach (b_held_from[index])
      if (b_held_from[index] <= burst.t_done &&
          (index >= b_held_to.size() || b_held_to[index] >= burst.t_ready))
        return 1'b1;
    return 1'b0;
  endfunction

  function void check_far_order(output int refills, output int held_refills);
    gk_mem_burst writes [longint][$];
    int          late   = 0;
    int          crossed = 0;
    refills      = 0;
    held_refills = 0;
    foreach (env.far.wr_log[index]) begin
      gk_mem_burst burst = env.far.wr_log[index];
      writes[longint'(burst.addr >> 8)].push_back(burst);
    end

    // Overlapping write-backs of one subsector
    foreach (writes[key])
      for (int first = 0; first + 1 < writes[key].size(); first++) begin
        gk_mem_burst older = writes[key][first];
        gk_mem_burst newer = writes[key][first+1];
        if (newer.t_accept <= older.t_done && newer.id != older.id) begin
          crossed++;
          if (crossed <= 4)
            check("writeback_order", 1'b0,
                  $sformatf("far write-backs of %012h overlap with IDs %02h and %02h: AW at %0d and %0d, B of the first at %0d",
                            {key, 8'h0}, older.id, newer.id, older.t_accept, newer.t_accept,
                            older.t_done));
        end
      end

    // Refills against the write-backs of their subsector
    foreach (env.far.rd_log[index]) begin
      gk_mem_burst read = env.far.rd_log[index];
      longint      key  = longint'(read.addr >> 8);
      gk_mem_burst last = null;
      if (!writes.exists(key)) continue;
      foreach (writes[key][slot]) begin
        gk_mem_burst write = writes[key][slot];
        if (write.t_accept >= read.t_accept) break;
        last = write;
        if (write.t_done == 0 || write.t_done >= read.t_accept) begin
          late++;
          if (late <= 4)
            check("refill_wait", 1'b0,
                  $sformatf("far read of %012h accepted at %0d, before the B of its write-back (AW at %0d, B %s)",
                            read.addr, read.t_accept, write.t_accept,
                            (write.t_done == 0) ? "never" : $sformatf("at %0d", write.t_done)));
        end
      end
      if (last != null) begin
        refills++;
        if (b_was_held(last)) held_refills++;
      end
    end
    if (crossed > 4) check("writeback_order", 1'b0, $sformatf("%0d overlapping pairs in all", crossed));
    if (late > 4) check("refill_wait", 1'b0, $sformatf("%0d early refills in all", late));
  endfunction

  // --------------------------------------------------------------------------
  // Figures
  // --------------------------------------------------------------------------
  function longint longest_response(bit writes);
    longint longest = 0;
    foreach (sent[index])
      if (sent[index].done && sent[index].is_write == writes &&
          sent[index].t_done - sent[index].t_addr > longest)
        longest = sent[index].t_done - sent[index].t_addr;
    return longest;
  endfunction

  function void figure(string name, longint value, string unit_name = "");
    $display("GK_FIGURE %-36s %10d %s", name, value, unit_name);
  endfunction

  virtual task run();
    int     reads  = 0;
    int     writes = 0;
    int     refills;
    int     held_refills;
    int     commit_status;
    longint start;
    longint traffic_cycles;
    bring_up();

    // The commit walk of the empty cache runs beside the first traffic,
    // because in the large build it takes longer than the traffic
    program_partitions();
    env.commit_start(commit_status);

    start   = gk_tb::cycle;
    senders = env.num_sp;
    sampling = 1'b1;
    fork
      window_thread();
      sample_thread();
    join_none
    for (int port = 0; port < env.num_sp; port++) begin
      automatic int p = port;
      fork
        port_traffic(p);
      join_none
    end
    env.commit_wait(commit_status);
    wait (senders == 0);

    // Drain with every hold released
    stop_windows = 1'b1;
    wait (!windows_running);
    env.wait_idle();
    traffic_cycles = gk_tb::cycle - start;
    env.clean_and_check_image();
    sampling = 1'b0;
    check_far_order(refills, held_refills);

    for (int port = 0; port < env.num_sp; port++) begin
      reads  += env.master[port].reads_done;
      writes += env.master[port].writes_done;
    end
    figure("reads", reads);
    figure("writes", writes);
    figure("far reads (fills)", env.far.rd_log.size());
    figure("far writes (write-backs)", env.far.wr_log.size());
    figure("refills after a write-back", refills);
    figure("refills after a held B", held_refills);
    figure("windows, ARREADY held", windows[WINDOW_AR]);
    figure("windows, B held", windows[WINDOW_B]);
    figure("windows, both held", windows[WINDOW_BOTH]);
    figure("windows, far memory slow", windows[WINDOW_SLOW]);
    figure("far ARREADY held", held_cycles[WINDOW_AR] + held_cycles[WINDOW_BOTH], "cycles");
    figure("far B held", held_cycles[WINDOW_B] + held_cycles[WINDOW_BOTH], "cycles");
    figure("far memory slow", held_cycles[WINDOW_SLOW], "cycles");
    figure("traffic", traffic_cycles, "cycles");
    figure("peak far reads in flight", peak_reads);
    figure("cycles at the fill limit", limit_cycles, "cycles");
    figure("peak far writes awaiting B", peak_writes);
    figure("longest read response", longest_response(1'b0), "cycles");
    figure("longest write response", longest_response(1'b1), "cycles");

    // The specification's limit of fills in buffers
    check("fill_limit", peak_reads <= FILL_LIMIT,
          $sformatf("%0d far reads in flight, above the specification's fill limit of %0d",
                    peak_reads, FILL_LIMIT));

    // The run must have reached what it stresses
    check("stress_reached", peak_reads == FILL_LIMIT && held_refills > 0,
          $sformatf("stress not reached: peak of %0d far reads in flight (limit %0d), %0d refills after a held B",
                    peak_reads, FILL_LIMIT, held_refills));
  endtask

endclass
