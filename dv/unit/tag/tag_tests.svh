// ============================================================================
// tag_tests.svh : directed and random tag bank tests
// ============================================================================

  // ==========================================================================
  // Configuration
  // ==========================================================================
  task automatic open_quotas();
    for (int p = 0; p < NUM_PART; p++) begin
      cfg_min[p]  = 0;
      cfg_max[p]  = ROWS * WAYS * 4;
      cfg_mask[p] = '1;
    end
  endtask

  function automatic logic [TAG_W-1:0] tag_of(int n);
    return TAG_W'(32'h1000 + n * 32'h35);
  endfunction

  // ==========================================================================
  // Reset and initialization walk
  // ==========================================================================
  task automatic test_reset();
    int walk = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    while (init_busy) begin
      if (lk_ready) fail("lk_ready during the initialization walk");
      walk++;
      @(posedge clk);
    end
    if (walk < 1023) fail($sformatf("initialization walk took %0d cycles", walk));
    for (int r = 0; r < ROWS; r++) begin
      if (u_bank.u_front.u_row_ram.g_flop.mem[r] != '0) fail($sformatf("row %0d not cleared", r));
      if (u_bank.u_front.u_plru_ram.g_flop.mem[r] != '0) fail($sformatf("pseudo-LRU %0d not cleared", r));
    end
    repeat (2) @(posedge clk);
    if (!lk_ready) fail("lk_ready low after the walk");
    $display("reset: walk %0d cycles", walk);
  endtask

  // ==========================================================================
  // Single lookups: every decision kind and op
  // ==========================================================================
  task automatic test_basic();
    int row = 3;
    issue(make(`GK_OP_READ, row, tag_of(0), 0, 1, 12));        // read fill, install
    issue(make(`GK_OP_READ, row, tag_of(0), 0, 1, 40));        // stream
    issue(make(`GK_OP_WRITE, row, tag_of(0), 1, 1, 40));       // write fill or full
    issue(make(`GK_OP_WRITE, row, tag_of(0), 0, 2, 40));       // write hit
    issue(make(`GK_OP_READ, row, tag_of(0), 3, 2, 40));        // subsector fill
    issue(make(`GK_OP_READ, row, tag_of(0), 1, 2, 40));        // stream of a dirty subsector
    for (int t = 1; t <= WAYS + 4; t++) begin
      issue(make(t % 3 == 0 ? `GK_OP_WRITE : `GK_OP_READ, row, tag_of(t), t % SUBS, t % 3, 40));
    end
    issue(make(`GK_OP_READ, row, tag_of(0), 0, 1, 40));        // evicted or still present
    drain();
    compare_arrays("basic");
  endtask

  // ==========================================================================
  // Same-set lookups at every distance from 1 to 8 cycles
  // ==========================================================================
  task automatic test_distance();
    int row = 5;
    for (int d = 1; d <= 8; d++) begin
      for (int pattern = 0; pattern < 6; pattern++) begin
        logic [TAG_W-1:0] a = tag_of(100 + d * 8 + pattern);
        logic [TAG_W-1:0] b = tag_of(300 + d * 8 + pattern);
        case (pattern)
          0: begin  // install then read of the same subsector
            issue(make(`GK_OP_WRITE, row, a, 2, 0, 60));
            issue(make(`GK_OP_READ, row, a, 2, 0, d));
          end
          1: begin  // two installs of different sectors
            issue(make(`GK_OP_READ, row, a, 0, 0, 60));
            issue(make(`GK_OP_READ, row, b, 1, 1, d));
          end
          2: begin  // read hit, then a write hit of the same sector
            issue(make(`GK_OP_WRITE, row, a, 4, 0, 60));
            issue(make(`GK_OP_READ, row, a, 4, 0, 60));
            issue(make(`GK_OP_WRITE, row, a, 5, 0, d));
          end
          3: begin  // two installs of one sector, different subsectors
            issue(make(`GK_OP_WRITE, row, a, 6, 2, 60));
            issue(make(`GK_OP_WRITE, row, a, 7, 2, d));
          end
          4: begin  // a train of same-set lookups at the distance
            for (int k = 0; k < 5; k++)
              issue(make((k % 2 != 0) ? `GK_OP_WRITE : `GK_OP_READ, row, (k % 2 != 0) ? a : b, k, k % 3,
                         k == 0 ? 60 : d));
          end
          default: begin  // non-head lookup behind a replay of its sector
            lookup_t l = make(`GK_OP_READ, row, a, 8, 1, d);
            issue(make(`GK_OP_WRITE, row, a, 8, 1, 60));
            issue(make(`GK_OP_READ, row, a, 8, 1, 1));
            l.head = 1'b0;
            issue(l);
          end
        endcase
      end
    end
    drain();
    compare_arrays("distance");
  endtask

  // ==========================================================================
  // Victim order, way masks and capacity approval
  // ==========================================================================
  task automatic test_victims();
    int row = 9;
    // Fill the set from partitions 0 to 3
    for (int w = 0; w < WAYS; w++) issue(make(`GK_OP_WRITE, row, tag_of(500 + w), w, w % 4, 12));
    drain();

    // Partition 1 over its maximum, partition 2 protected by its minimum
    cfg_max[1] = m_occ[1] - 1;
    cfg_min[2] = m_occ[2];
    issue(make(`GK_OP_READ, row, tag_of(600), 0, 0, 12));
    issue(make(`GK_OP_READ, row, tag_of(601), 0, 3, 40));
    drain();

    // Partition 3 below its minimum takes from partitions above theirs first
    cfg_max[1] = ROWS * WAYS * 4;
    cfg_min[3] = m_occ[3] + 4;
    for (int k = 0; k < 4; k++) issue(make(`GK_OP_READ, row, tag_of(610 + k), 1, 3, 40));
    drain();

    // Way masks: partition 4 confined to two ways
    cfg_mask[4] = '0;
    cfg_mask[4][1] = 1'b1;
    cfg_mask[4][WAYS-2] = 1'b1;
    for (int k = 0; k < 6; k++) issue(make(`GK_OP_WRITE, row, tag_of(620 + k), k, 4, 40));
    drain();

    // Requester at its maximum: refused by approval
    cfg_max[5] = m_occ[5];
    issue(make(`GK_OP_READ, 11, tag_of(630), 0, 5, 12));
    // Victim partition at its minimum with no other candidate: refused
    cfg_mask[6] = '0;
    cfg_mask[6][0] = 1'b1;
    cfg_min[int'(m_ways[row][0].part)] = m_occ[int'(m_ways[row][0].part)];
    issue(make(`GK_OP_READ, row, tag_of(631), 0, 6, 40));
    drain();
    compare_arrays("victims");
    open_quotas();
  endtask

  // ==========================================================================
  // Sector miss whose sequential victim is busy
  // ==========================================================================
  // Partition 7 holds one way of the row. A fill of A keeps that way busy
  // while B misses behind it at every distance, so B must wait for the way
  // and never go to the NT buffer. B looked up again once the records have
  // ended evicts A, as the tracker's replay would.
  task automatic test_busy_victim();
    int row = 12;
    int no_candidate_before = no_candidate_count;
    int wait_before = victim_wait_count;
    logic [TAG_W-1:0] a;
    lookup_t b;
    record_life_min = 40;
    record_life_max = 60;
    cfg_mask[7] = '0;
    cfg_mask[7][2] = 1'b1;
    for (int d = 1; d <= 12; d++) begin
      a = tag_of(1100 + 2 * d);
      b = make(d % 2 == 0 ? `GK_OP_WRITE : `GK_OP_READ, row, tag_of(1101 + 2 * d), (d + 3) % SUBS,
               7, d);
      issue(make(`GK_OP_READ, row, a, d % SUBS, 7, 80));
      issue(b);
      drain();
      repeat (80) @(posedge clk);
      b.gap = 1;
      issue(b);
      drain();
      if (m_ways[row][2].tag != b.tag || !present(m_ways[row][2]))
        fail($sformatf("distance %0d: the miss looked up again did not evict the filled sector", d));
    end
    compare_arrays("busy victim");
    if (no_candidate_count != no_candidate_before)
      fail("a miss with a busy victim went to the NT buffer");
    if (victim_wait_count - wait_before < 12)
      fail($sformatf("%0d waits for a busy victim, expected 12", victim_wait_count - wait_before));
    record_life_min = 4;
    record_life_max = 30;
    open_quotas();
  endtask

  // ==========================================================================
  // Victim ways with an unissued fill
  // ==========================================================================
  // Partition 5 holds four ways of row 16. A subsector fill of the
  // pseudo-LRU victim V waits for far issue and makes no pseudo-LRU access,
  // so miss G places in another of the four ways at once, without waiting.
  task automatic test_wait_way();
    int row = 16;
    int victim;
    int placed;
    int wait_before = victim_wait_count;
    set_t ways;
    lookup_t g;
    logic [TAG_W-1:0] resident[4];
    cfg_mask[5] = WAYS'(8'hF0);
    for (int k = 0; k < 4; k++) begin
      resident[k] = temporal_tag(row, 5, 1400 + 10 * k);
      issue(make(`GK_OP_READ, row, resident[k], 0, 5, 40));
    end
    drain();
    repeat (100) @(posedge clk);
    for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
    victim = choose_victim(ways, 5, m_occ, m_plru[row]);
    if (victim < 4 || victim > 7) fail($sformatf("victim %0d outside the partition's ways", victim));

    fill_wait_min = 300;
    fill_wait_max = 300;
    issue(make(`GK_OP_READ, row, m_ways[row][victim].tag, 6, 5, 1));
    g = make(`GK_OP_READ, row, temporal_tag(row, 5, 1450), 2, 5, 20);
    issue(g);
    drain();
    for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
    placed = find_way(ways, g.tag);
    if (placed < 4 || placed > 7 || placed == victim)
      fail($sformatf("the miss placed in way %0d beside the unissued fill of way %0d", placed, victim));
    if (victim_wait_count != wait_before) fail("the miss waited for a way with an unissued fill");
    repeat (400) @(posedge clk);
    fill_wait_min = 0;
    fill_wait_max = 0;
    compare_arrays("unissued fill");
    $display("unissued fill: victim way %0d passed over, miss placed in way %0d", victim, placed);
    test_wait_distance();
    open_quotas();
  endtask

  // Partition 7 holds way 3 of row 17. The install of A waits for far issue
  // while B misses behind it at every distance. B either waits for a lookup
  // ahead or finds no candidate and goes to the NT buffer, and it never
  // places in the way. B looked up again while the fill still waits goes to
  // the NT buffer.
  task automatic test_wait_distance();
    int row = 17;
    int waited = 0;
    int in_flight_waits = 0;
    int nt_first = 0;
    int nt_before;
    int replay_before;
    int inflight_before;
    lookup_t a;
    lookup_t b;
    cfg_mask[7] = '0;
    cfg_mask[7][3] = 1'b1;
    fill_wait_min = 150;
    fill_wait_max = 150;
    for (int d = 1; d <= 12; d++) begin
      a = make(`GK_OP_READ, row, temporal_tag(row, 7, 1500 + 20 * d), d % SUBS, 7, 80);
      b = make(d % 2 == 0 ? `GK_OP_WRITE : `GK_OP_READ, row, temporal_tag(row, 7, 1510 + 20 * d),
               (d + 3) % SUBS, 7, d);
      nt_before = no_candidate_count;
      replay_before = kind_count[`GK_DEC_REPLAY];
      inflight_before = reason_count[`GK_RPL_INFLIGHT];
      issue(a);
      issue(b);
      drain();
      if (m_ways[row][3].tag != a.tag || !present(m_ways[row][3]))
        fail($sformatf("distance %0d: the install of A is not in the way", d));
      if (kind_count[`GK_DEC_REPLAY] != replay_before) begin
        waited++;
        in_flight_waits += reason_count[`GK_RPL_INFLIGHT] - inflight_before;
        b.gap = 1;
        issue(b);
        drain();
        if (no_candidate_count - nt_before != 1)
          fail($sformatf("distance %0d: B looked up again did not go to the NT buffer", d));
      end else begin
        nt_first++;
        if (no_candidate_count - nt_before != 1)
          fail($sformatf("distance %0d: B neither waited nor went to the NT buffer", d));
      end
      if (m_ways[row][3].tag != a.tag) fail($sformatf("distance %0d: B placed in the way", d));
      repeat (260) @(posedge clk);
    end
    fill_wait_min = 0;
    fill_wait_max = 0;
    compare_arrays("unissued fill distance");
    if (waited == 0 || nt_first == 0) fail("no distance with a wait, or none with a direct NT fill");
    $display("unissued fill at distance 1..12: %0d waited (%0d for a record), %0d to the NT buffer",
             waited, in_flight_waits, nt_first);
  endtask

  // ==========================================================================
  // Misses of one bank waiting for busy ways
  // ==========================================================================
  // First tag from n on whose hint for the partition is temporal, so that
  // its sector miss goes to the main array
  function automatic logic [TAG_W-1:0] temporal_tag(int row, int part, int n);
    while (m_hint[hint_index({tag_of(n), set_of(row)}, part)]) n++;
    return tag_of(n);
  endfunction

  // Clears the per-entry wait records kept by the bench's replays
  task automatic clear_waits();
    for (int entry = 0; entry < (1 << ENTRY_W); entry++) begin
      wait_seen[entry] = 1'b0;
      wait_done[entry] = -1;
    end
  endtask

  // Each waiter holds the lock after at most one turn of every other waiter,
  // and is decided within the specification's bound, with B the longest
  // record life and N the lookups of the case.
  task automatic check_waits(string name, lookup_t misses[$], int outstanding);
    int waiters = 0;
    int limit;
    int longest = 0;
    foreach (misses[k]) if (wait_seen[misses[k].entry]) waiters++;
    limit = waiters * 2 * (record_life_max + 1 + 64 + 8 * outstanding);
    foreach (misses[k]) begin
      int entry = misses[k].entry;
      if (wait_done[entry] < 0) begin
        fail($sformatf("%s: miss %0d never decided", name, k));
        continue;
      end
      if (!wait_seen[entry]) continue;
      if (wait_done[entry] - wait_first[entry] > longest)
        longest = wait_done[entry] - wait_first[entry];
      if (wait_done[entry] - wait_first[entry] > limit)
        fail($sformatf("%s: miss %0d waited %0d cycles, bound %0d", name, k,
                       wait_done[entry] - wait_first[entry], limit));
      if (wait_turns_done[entry] - wait_turns[entry] > waiters)
        fail($sformatf("%s: miss %0d saw %0d turns with %0d waiters", name, k,
                       wait_turns_done[entry] - wait_turns[entry], waiters));
    end
    $display("%s: %0d waiters, longest wait %0d cycles, bound %0d", name, waiters, longest, limit);
  endtask

  // Partition 6 holds one way of row 14. The fill of A keeps it busy, and
  // misses M1 to M4 and a write hit to A arrive behind it. M1 locks the way
  // and the others wait. Three more misses arrive one by one while they
  // wait. Every replay is looked up again after a few cycles, so without
  // the hand-off any waiter could take the way as its fill ends. The way
  // must take the misses in the order in which they first waited.
  task automatic test_victim_lock();
    int row = 14;
    int way = 5;
    int taken_before;
    int blocked_before;
    int handoff_before;
    lookup_t a;
    lookup_t misses[$];
    lookup_t hit_a;
    // Lookups that waited in earlier cases are never looked up again, so one
    // of them may still hold the bank's lock. Start from reset.
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    while (init_busy) @(posedge clk);
    repeat (2) @(posedge clk);
    taken_before   = lock_taken_count;
    blocked_before = lock_block_count;
    handoff_before = lock_handoff_count;

    record_life_min = 50;
    record_life_max = 70;
    cfg_mask[6] = '0;
    cfg_mask[6][way] = 1'b1;
    clear_waits();
    auto_replay = 1'b1;
    a = make(`GK_OP_READ, row, temporal_tag(row, 6, 1200), 3, 6, 40);
    issue(a);
    for (int k = 0; k < 4; k++)
      misses.push_back(make(k % 2 == 1 ? `GK_OP_WRITE : `GK_OP_READ, row,
                            temporal_tag(row, 6, 1210 + 10 * k), k, 6, k == 0 ? 4 : 1));
    hit_a = make(`GK_OP_WRITE, row, a.tag, 7, 2, 1);
    issue(misses[0]);
    issue(hit_a);
    for (int k = 1; k < 4; k++) issue(misses[k]);
    for (int k = 0; k < 3; k++) begin
      repeat (40) @(posedge clk);
      misses.push_back(make(`GK_OP_READ, row, temporal_tag(row, 6, 1260 + 10 * k), 9, 6, 1));
      issue(misses[$]);
    end
    drain();
    auto_replay = 1'b0;
    compare_arrays("victim lock placement");

    // Placement order in the locked way
    for (int k = 1; k < misses.size(); k++)
      if (wait_done[misses[k].entry] <= wait_done[misses[k-1].entry])
        fail($sformatf("miss %0d placed at %0d, before miss %0d at %0d", k,
                       wait_done[misses[k].entry], k - 1, wait_done[misses[k-1].entry]));
    if (m_ways[row][way].tag != misses[$].tag) fail("the last miss did not place in the way");
    if (m_lock.valid) fail("a lock is left after every miss has placed");
    if (lock_handoff_count - handoff_before < misses.size() - 1)
      fail($sformatf("%0d hand-offs, expected %0d or more", lock_handoff_count - handoff_before,
                     misses.size() - 1));
    if (lock_block_count - blocked_before < 4)
      fail($sformatf("%0d lookups met the lock, expected 4 or more", lock_block_count - blocked_before));
    check_waits("victim lock", misses, misses.size() + 2);
    $display("victim lock: %0d locks taken, %0d hand-offs, %0d lookups met the lock",
             lock_taken_count - taken_before, lock_handoff_count - handoff_before,
             lock_block_count - blocked_before);
    test_lock_rows();
    test_lock_yield();
    test_lock_keeps_way(lock_taken_count);
    record_life_min = 4;
    record_life_max = 30;
    open_quotas();
  endtask

  // Misses of three rows of the bank, partition 6 confined to one way, wait
  // for the fills of their rows at once. The first locks its way and the
  // other two become waiters of the bank. A newer miss of each row arrives
  // while they wait. A waiter that does not hold the lock can lose its way
  // to the newer miss of its row, so only the bound is checked here.
  task automatic test_lock_rows();
    int rows[3] = '{16, 18, 21};
    int way = 5;
    lookup_t misses[$];
    lookup_t newer[$];
    lookup_t all[$];
    int passed = 0;
    clear_waits();
    auto_replay = 1'b1;
    foreach (rows[r]) issue(make(`GK_OP_READ, rows[r], temporal_tag(rows[r], 6, 1400 + 10 * r), 0,
                                 6, r == 0 ? 40 : 1));
    foreach (rows[r]) begin
      misses.push_back(make(`GK_OP_READ, rows[r], temporal_tag(rows[r], 6, 1440 + 10 * r), 1, 6,
                            r == 0 ? 6 : 1));
      issue(misses[$]);
    end
    repeat (30) @(posedge clk);
    foreach (rows[r]) begin
      newer.push_back(make(`GK_OP_WRITE, rows[r], temporal_tag(rows[r], 6, 1480 + 10 * r), 2, 6, 3));
      issue(newer[$]);
    end
    drain();
    auto_replay = 1'b0;
    compare_arrays("lock rows");
    foreach (rows[r]) begin
      if (wait_done[newer[r].entry] <= wait_done[misses[r].entry]) passed++;
      if (m_ways[rows[r]][way].tag != newer[r].tag && m_ways[rows[r]][way].tag != misses[r].tag)
        fail($sformatf("row %0d: neither miss of the row is in the way", rows[r]));
    end
    if (m_lock.valid) fail("a lock is left after every miss of the rows has placed");
    all = misses;
    foreach (newer[r]) all.push_back(newer[r]);
    check_waits("lock rows", all, all.size() + 3);
    $display("lock rows: %0d of 3 newer misses placed ahead of the older miss of their row", passed);
  endtask

  // Holder H of row 17 waits for the fill of A in way 5. Once the fill has
  // ended, miss X of another partition reaches T4 of the row with H right
  // behind it. X would ask for approval and make H's view unsure, so X waits
  // instead and H places. X is then handed the lock and places next.
  task automatic test_lock_yield();
    int row = 17;
    int way = 5;
    int yields_before = yield_count;
    lookup_t h;
    lookup_t x;
    if (m_lock.valid) fail("a lock is held before the yield case");
    issue(make(`GK_OP_READ, row, temporal_tag(row, 6, 1500), 0, 6, 40));
    h = make(`GK_OP_READ, row, temporal_tag(row, 6, 1510), 1, 6, 4);
    issue(h);
    drain();
    if (!m_lock.valid || m_lock.entry != h.entry) fail("the waiting miss did not lock the way");
    repeat (100) @(posedge clk);
    x = make(`GK_OP_READ, row, temporal_tag(row, 2, 1520), 2, 2, 1);
    h.gap = 1;
    issue(x);
    issue(h);
    drain();
    if (yield_count - yields_before != 1)
      fail($sformatf("%0d misses waited for the holder behind them, expected 1",
                     yield_count - yields_before));
    if (m_ways[row][way].tag != h.tag) fail("the holder behind a miss of its row did not place");
    if (!m_lock.valid || m_lock.entry != x.entry) fail("the lock did not pass to the waiting miss");
    repeat (20) @(posedge clk);
    x.gap = 1;
    issue(x);
    drain();
    if (find_way_of(row, x.tag) < 0) fail("the miss that waited did not place");
    if (m_lock.valid) fail("a lock is left after the yield case");
    compare_arrays("lock yield");
  endtask

  function automatic int find_way_of(int row, logic [TAG_W-1:0] tag);
    set_t ways;
    for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
    return find_way(ways, tag);
  endfunction

  // The holder keeps its locked way when an access to another way of the
  // set moves the pseudo-LRU choice. Partition 6 holds four ways of the row,
  // a subsector fill keeps the model's victim V busy without a pseudo-LRU
  // access, and miss G locks V. A read hit to the way beside V then points
  // the pseudo-LRU bits at the other pair, and G looked up again still
  // places in V.
  task automatic test_lock_keeps_way(int taken_before);
    int row = 15;
    int victim;
    int moved;
    set_t ways;
    lookup_t g;
    logic [TAG_W-1:0] resident[4];
    cfg_mask[6] = WAYS'(4'hF);
    for (int k = 0; k < 4; k++) begin
      resident[k] = temporal_tag(row, 6, 1300 + 10 * k);
      issue(make(`GK_OP_READ, row, resident[k], 0, 6, 40));
    end
    drain();
    repeat (100) @(posedge clk);
    for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
    victim = choose_victim(ways, 6, m_occ, m_plru[row]);
    if (victim < 0 || victim > 3) fail($sformatf("victim %0d outside the partition's ways", victim));

    issue(make(`GK_OP_READ, row, m_ways[row][victim].tag, 5, 6, 1));
    g = make(`GK_OP_WRITE, row, temporal_tag(row, 6, 1350), 2, 6, 4);
    issue(g);
    issue(make(`GK_OP_READ, row, m_ways[row][victim ^ 1].tag, 0, 2, 3));
    drain();
    if (!m_lock.valid || m_lock.entry != g.entry || m_lock.way != victim)
      fail("the miss did not lock the busy victim");
    for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
    moved = choose_victim(ways, 6, m_occ, m_plru[row]);
    if (moved == victim) fail("the access beside the victim did not move the pseudo-LRU choice");

    repeat (100) @(posedge clk);
    g.gap = 1;
    issue(g);
    drain();
    if (m_ways[row][victim].tag != g.tag) fail("the holder did not place in its locked way");
    if (m_lock.valid) fail("the lock is left after the holder has placed");
    compare_arrays("lock keeps way");
    if (lock_taken_count - taken_before != 1)
      fail($sformatf("%0d locks taken, expected 1", lock_taken_count - taken_before));
    $display("lock keeps way: locked way %0d, pseudo-LRU choice %0d", victim, moved);
  endtask

  // ==========================================================================
  // Full row write queue (design-review case L1)
  // ==========================================================================
  task automatic test_queue_full();
    int full_before = queue_full_seen;
    int low_before = lk_ready_low;
    for (int r = 16; r < 32; r++) issue(make(`GK_OP_READ, r, tag_of(700 + r), 0, 0, 8));
    drain();
    // Back-to-back writes that each change a row, with same-set neighbours
    for (int k = 0; k < 96; k++) begin
      int r = 16 + (k % 16);
      if (k % 7 == 3) r = 16 + ((k - 1) % 16);
      issue(make(`GK_OP_WRITE, r, tag_of(700 + r), (k / 16) + 1, 0, 1));
    end
    drain();
    compare_arrays("queue");
    if (queue_full_seen == full_before) fail("row queue slots never all taken");
    if (lk_ready_low == low_before) fail("lk_ready never dropped for the row queue");
  endtask

  // ==========================================================================
  // Credits and records
  // ==========================================================================
  task automatic test_credits();
    nr_delay_max = 80;
    fe_delay_max = 80;
    for (int k = 0; k < 40; k++) issue(make(k % 4 == 0 ? `GK_OP_WRITE : `GK_OP_READ, 40 + k % 4,
                                            tag_of(800 + k % 4), k % 16, 0, 1));
    drain();
    nr_delay_max = 6;
    fe_delay_max = 10;
    repeat (200) @(posedge clk);
    compare_arrays("credits");
  endtask

  // ==========================================================================
  // Chains from the tracker answer
  // ==========================================================================
  task automatic test_chain();
    lookup_t l;
    issue(make(`GK_OP_READ, 44, tag_of(900), 0, 0, 10));
    l = make(`GK_OP_READ, 44, tag_of(900), 0, 0, 40);
    l.head  = 1'b0;
    l.chain = 1'b1;
    issue(l);
    l = make(`GK_OP_WRITE, 44, tag_of(900), 0, 0, 1);
    l.head  = 1'b1;
    l.chain = 1'b1;
    issue(l);
    drain();
  endtask

  // ==========================================================================
  // Tag ECC errors
  // ==========================================================================
  err_t err_expect[$];

  task automatic flip(int row, int bit_index);
    u_bank.u_front.u_row_ram.g_flop.mem[row][bit_index] = ~u_bank.u_front.u_row_ram.g_flop.mem[row][bit_index];
  endtask

  task automatic expect_err(int kind, int row, int way);
    err_expect.push_back('{kind, int'(set_of(row)), way});
  endtask

  task automatic test_ecc();
    int row = 50;
    int drops_before;
    int clean_way;
    int dirty_way;
    int other_way;
    set_t ways;
    // A set with two clean sectors and a dirty one
    issue(make(`GK_OP_READ, row, tag_of(1000), 0, 2, 10));
    issue(make(`GK_OP_WRITE, row, tag_of(1001), 3, 3, 40));
    issue(make(`GK_OP_READ, row, tag_of(1002), 5, 2, 40));
    drain();
    compare_arrays("ecc setup");
    for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
    clean_way = find_way(ways, tag_of(1000));
    dirty_way = find_way(ways, tag_of(1001));
    other_way = find_way(ways, tag_of(1002));
    err_seen.delete();
    drops_before = drops_seen.size();

    // Single errors in an identity, a state word, a check bit and the flag
    flip(row, clean_way * CODE_W + 3);
    flip(row, dirty_way * CODE_W + ST_AT + 7);
    flip(row, other_way * CODE_W + RID_W + 1);
    flip(row, FLAG_AT + 2);
    if (clean_way < other_way) begin
      expect_err(0, row, clean_way);
      expect_err(0, row, other_way);
    end else begin
      expect_err(0, row, other_way);
      expect_err(0, row, clean_way);
    end
    expect_err(0, row, dirty_way);
    expect_err(0, row, 0);
    issue(make(`GK_OP_READ, row, tag_of(1000), 0, 2, 10));
    drain();
    compare_arrays("ecc single");

    // Uncorrectable state word with a good identity: every subsector poisoned
    flip(row, other_way * CODE_W + ST_AT + 2);
    flip(row, other_way * CODE_W + ST_AT + 9);
    m_ways[row][other_way].valid = '0;
    m_ways[row][other_way].dirty = '1;
    m_ways[row][other_way].reuse = 1'b0;
    expect_err(3, row, other_way);
    issue(make(`GK_OP_READ, row, tag_of(1002), 5, 2, 10));     // poison read
    issue(make(`GK_OP_WRITE, row, tag_of(1002), 6, 2, 40));    // partial or full write
    drain();

    // Uncorrectable identity on a clean way: invalidated, sector dropped
    flip(row, clean_way * CODE_W + 1);
    flip(row, clean_way * CODE_W + 5);
    m_ways[row][clean_way] = '0;
    m_occ[2]--;
    expect_err(1, row, clean_way);
    issue(make(`GK_OP_READ, row, tag_of(1001), 3, 3, 10));
    drain();
    if (drops_seen.size() != drops_before + 1 || drops_seen[$] != 2)
      fail("capacity drop for the invalidated way");

    // Uncorrectable identity on a dirty way: set poison flag, then misses in
    // the set allocate nothing
    flip(row, dirty_way * CODE_W + 2);
    flip(row, dirty_way * CODE_W + 4);
    m_ways[row][dirty_way] = '0;
    m_occ[3]--;
    m_flag[row] = 1'b1;
    expect_err(2, row, dirty_way);
    issue(make(`GK_OP_READ, row, tag_of(1003), 0, 0, 10));     // poison read
    issue(make(`GK_OP_WRITE, row, tag_of(1004), 1, 0, 40));    // write-around
    drain();
    compare_arrays("ecc poisoned set");

    // Poison clear through the registers, then misses allocate again
    @(posedge clk);
    spclr_valid <= 1'b1;
    spclr_set   <= set_of(row);
    @(posedge clk);
    spclr_valid <= 1'b0;
    repeat (20) @(posedge clk);
    m_flag[row] = 1'b0;
    issue(make(`GK_OP_READ, row, tag_of(1003), 0, 0, 10));
    drain();
    compare_arrays("ecc poison clear");

    // Both words lost, and the flag codeword lost
    flip(row, other_way * CODE_W + 0);
    flip(row, other_way * CODE_W + 6);
    flip(row, other_way * CODE_W + ST_AT + 0);
    flip(row, other_way * CODE_W + ST_AT + 1);
    flip(row, FLAG_AT + 0);
    flip(row, FLAG_AT + 1);
    m_ways[row][other_way] = '0;
    m_occ[2]--;
    m_flag[row] = 1'b1;
    expect_err(4, row, other_way);
    expect_err(5, row, 0);
    issue(make(`GK_OP_READ, row, tag_of(1003), 0, 0, 10));
    drain();
    compare_arrays("ecc both");
    @(posedge clk);
    spclr_valid <= 1'b1;
    spclr_set   <= set_of(row);
    @(posedge clk);
    spclr_valid <= 1'b0;
    repeat (20) @(posedge clk);
    m_flag[row] = 1'b0;
    compare_arrays("ecc second clear");

    if (err_seen.size() != err_expect.size()) begin
      fail($sformatf("%0d error reports, expected %0d", err_seen.size(), err_expect.size()));
    end else begin
      foreach (err_expect[i])
        if (err_seen[i] != err_expect[i])
          fail($sformatf("error report %0d: kind %0d set %0d way %0d, expected %0d %0d %0d", i,
                         err_seen[i].kind, err_seen[i].set, err_seen[i].way, err_expect[i].kind,
                         err_expect[i].set, err_expect[i].way));
    end
  endtask

  // ==========================================================================
  // Uncorrectable words that must leave the occupancy equal to the rows
  // ==========================================================================
  task automatic test_ecc_empty_way();
    int row = 60;
    int drops_before;
    int used_way;
    int empty_way;
    set_t ways;
    issue(make(`GK_OP_READ, row, tag_of(2000), 0, 2, 10));
    issue(make(`GK_OP_READ, row, tag_of(2001), 1, 5, 40));
    drain();
    compare_arrays("ecc_empty_way setup");
    for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
    used_way  = find_way(ways, tag_of(2000));
    empty_way = find_way(ways, tag_of(2001)) == 0 ? 1 : 0;
    if (empty_way == used_way) empty_way = WAYS - 1;
    if (present(m_ways[row][empty_way])) fail("ecc_empty_way: no empty way to damage");
    err_expect.delete();
    err_seen.delete();
    drops_before = drops_seen.size();

    // Lost state word of an empty way: stays empty and uncharged
    flip(row, empty_way * CODE_W + ST_AT + 4);
    flip(row, empty_way * CODE_W + ST_AT + 20);
    expect_err(3, row, empty_way);
    issue(make(`GK_OP_READ, row, tag_of(2000), 0, 2, 10));
    drain();
    compare_arrays("ecc_empty_way state");

    // Lost identity word whose partition bits are damaged: the drop goes to
    // the partition in the state word
    flip(row, used_way * CODE_W + TAG_W + 0);
    flip(row, used_way * CODE_W + TAG_W + 3);
    m_ways[row][used_way] = '0;
    m_occ[2]--;
    expect_err(1, row, used_way);
    issue(make(`GK_OP_READ, row, tag_of(2001), 1, 5, 10));
    drain();
    if (drops_seen.size() != drops_before + 1 || drops_seen[$] != 2)
      fail("ecc_empty_way: capacity drop for the invalidated way");
    compare_arrays("ecc_empty_way identity");

    // Misses of the set take the repaired ways as invalid ones
    issue(make(`GK_OP_READ, row, tag_of(2002), 2, 6, 10));
    issue(make(`GK_OP_WRITE, row, tag_of(2003), 3, 6, 40));
    drain();
    compare_arrays("ecc_empty_way refill");

    if (err_seen.size() != err_expect.size()) begin
      fail($sformatf("ecc_empty_way: %0d error reports, expected %0d", err_seen.size(),
                     err_expect.size()));
    end else begin
      foreach (err_expect[i])
        if (err_seen[i] != err_expect[i])
          fail($sformatf("ecc_empty_way: error report %0d: kind %0d set %0d way %0d, expected %0d %0d %0d",
                         i, err_seen[i].kind, err_seen[i].set, err_seen[i].way, err_expect[i].kind,
                         err_expect[i].set, err_expect[i].way));
    end
  endtask

  // ==========================================================================
  // Row patches: one queued row pushed and read in one cycle, and read again
  // ==========================================================================
  task automatic test_row_patch();
    int row = 61;
    int push_find_before = push_find_seen;
    int again_before = find_again_seen;
    int patch_before = t3_patch_seen;
    for (int k = 0; k < 4; k++) issue(make(`GK_OP_WRITE, row, tag_of(1100 + k), k, k, 12));
    drain();
    // Write hits that each change a way, with lookups of the set behind them
    // at every distance from 1 to 5 cycles
    for (int d = 1; d <= 5; d++) begin
      for (int k = 0; k < 4; k++) begin
        issue(make(`GK_OP_WRITE, row, tag_of(1100 + k), 4 + d, k, 1));
        issue(make(k % 2 == 0 ? `GK_OP_READ : `GK_OP_WRITE, row, tag_of(1100 + (k + 1) % 4), 4 + d,
                   (k + 1) % 4, d));
        issue(make(`GK_OP_READ, row, tag_of(1100 + k), 4 + d, k, 1));
      end
    end
    drain();
    compare_arrays("row patch");

    // An eviction writes the victim's hint entry at T6 while a lookup of the
    // victim sector five cycles behind probes the same entry at T1
    for (int k = 4; k < WAYS; k++) issue(make(`GK_OP_READ, row, tag_of(1100 + k), 0, 0, 12));
    drain();
    for (int n = 0; n < 3; n++) begin
      set_t ways;
      int victim;
      for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
      victim = choose_victim(ways, 0, m_occ, m_plru[row]);
      if (victim < 0) begin
        fail("row patch: no victim for the hint case");
      end else begin
        issue(make(`GK_OP_READ, row, tag_of(1150 + n), 0, 0, 12));
        issue(make(`GK_OP_READ, row, ways[victim].tag, 1, int'(ways[victim].part), 5));
      end
      drain();
    end
    compare_arrays("row patch hint");
    if (push_find_seen == push_find_before) fail("row patch: no push in the queue read cycle");
    if (find_again_seen == again_before) fail("row patch: no queued row read twice running");
    if (t3_patch_seen == patch_before) fail("row patch: no patch applied at T3");
    $display("row patch: push in the read cycle %0d, read twice running %0d, T3 patches %0d",
             push_find_seen - push_find_before, find_again_seen - again_before,
             t3_patch_seen - patch_before);
  endtask

  // ==========================================================================
  // ECC errors met by lookups right behind the repair
  // ==========================================================================
  // A lookup of the set 1 to 3 cycles behind a repair applies its patch. A
  // lost word that the repair removed blocks it once, and so does a lost
  // word that struck after the older lookup's read, which the older row
  // write then overwrites.
  task automatic flip_after_read(int entry, int row, int bit_a, int bit_b);
    do @(negedge clk);
    while (!(u_bank.u_front.t3_valid_reg &&
             u_bank.u_front.t3_info_reg[0+:ENTRY_W] == ENTRY_W'(entry)));
    flip(row, bit_a);
    flip(row, bit_b);
  endtask

  task automatic test_ecc_snoop();
    int row = 63;
    int drops_before;
    int blocks_before;
    int way_of[8];
    set_t ways;
    lookup_t x;
    // Two dirty sectors and six clean ones
    for (int k = 0; k < 8; k++)
      issue(make(k < 2 ? `GK_OP_WRITE : `GK_OP_READ, row, tag_of(1200 + k), 0, 2, 12));
    drain();
    compare_arrays("ecc snoop setup");
    for (int w = 0; w < WAYS; w++) ways[w] = m_ways[row][w];
    for (int k = 0; k < 8; k++) way_of[k] = find_way(ways, tag_of(1200 + k));
    err_expect.delete();
    err_seen.delete();
    drops_before = drops_seen.size();
    blocks_before = lost_block_seen;
    replay_free = 1'b1;

    // Single error: corrected and reported once
    for (int d = 1; d <= 3; d++) begin
      flip(row, way_of[2] * CODE_W + ST_AT + 3 + d);
      expect_err(0, row, way_of[2]);
      issue(make(`GK_OP_WRITE, row, tag_of(1200), d, 2, 20));
      issue(make(`GK_OP_WRITE, row, tag_of(1201), d, 2, d));
      drain();
    end
    compare_arrays("ecc snoop single");

    // Lost identity of a clean way: invalidated and dropped once
    for (int d = 1; d <= 3; d++) begin
      flip(row, way_of[2 + d] * CODE_W + 1);
      flip(row, way_of[2 + d] * CODE_W + 5);
      m_ways[row][way_of[2+d]] = '0;
      m_occ[2]--;
      expect_err(1, row, way_of[2 + d]);
      issue(make(`GK_OP_WRITE, row, tag_of(1200), 4 + d, 2, 20));
      issue(make(`GK_OP_WRITE, row, tag_of(1201), 4 + d, 2, d));
      drain();
    end
    compare_arrays("ecc snoop lost");
    if (drops_seen.size() != drops_before + 3) fail("ecc snoop: three drops expected");

    // Lost identity after the older lookup's read: overwritten by its row
    for (int d = 1; d <= 3; d++) begin
      x = make(`GK_OP_WRITE, row, tag_of(1200), 8 + d, 2, 20);
      issue(x);
      issue(make(`GK_OP_WRITE, row, tag_of(1201), 8 + d, 2, d));
      flip_after_read(x.entry, row, way_of[6] * CODE_W + 2, way_of[6] * CODE_W + 7);
      drain();
    end
    compare_arrays("ecc snoop late");
    replay_free = 1'b0;

    if (lost_block_seen - blocks_before < 6)
      fail($sformatf("ecc snoop: %0d lookups blocked by a lost word, expected 6",
                     lost_block_seen - blocks_before));
    if (err_seen.size() != err_expect.size()) begin
      fail($sformatf("ecc snoop: %0d error reports, expected %0d", err_seen.size(),
                     err_expect.size()));
    end else begin
      foreach (err_expect[i])
        if (err_seen[i] != err_expect[i])
          fail($sformatf("ecc snoop: error report %0d: kind %0d set %0d way %0d, expected %0d %0d %0d",
                         i, err_seen[i].kind, err_seen[i].set, err_seen[i].way, err_expect[i].kind,
                         err_expect[i].set, err_expect[i].way));
    end
    $display("ecc snoop: %0d lookups blocked by a lost word, %0d replays taken",
             lost_block_seen - blocks_before, free_replay_count);
  endtask

  // ==========================================================================
  // Random traffic on a few sets
  // ==========================================================================
  task automatic test_random(int count);
    for (int p = 0; p < NUM_PART; p++) begin
      cfg_min[p]  = (p == 1) ? 6 : 0;
      cfg_max[p]  = (p == 2) ? 10 : ROWS * WAYS * 4;
      cfg_mask[p] = '1;
    end
    cfg_mask[3] = WAYS'(16'h00F0);
    for (int k = 0; k < count; k++) begin
      int      gap = ($urandom_range(3) == 0) ? $urandom_range(12, 1) : $urandom_range(3, 1);
      lookup_t l = make($urandom_range(2) == 0 ? `GK_OP_WRITE : `GK_OP_READ,
                        60 + $urandom_range(3), tag_of($urandom_range(WAYS + 6)),
                        $urandom_range(5), $urandom_range(3), gap);
      if ($urandom_range(7) == 0) begin
        l.head  = 1'b0;
        l.chain = 1'($urandom_range(1));
      end
      issue(l);
      if (waiting.size() > 32) @(posedge clk);
      while (waiting.size() > 32) @(posedge clk);
    end
    drain();
    compare_arrays("random");
    open_quotas();
  endtask

  // ==========================================================================
  // Row writes of the set named on the idle maintenance input
  // ==========================================================================
  // With no lookup entering, T1 loads the maintenance request fields, so the
  // empty T2 to T5 stages carry the row of mreq_set. A queued write of that
  // row must still reach the RAM while T5 is empty.
  task automatic test_idle_row();
    int row = 36;
    mreq_set = set_of(row);
    repeat (8) @(posedge clk);
    for (int k = 0; k < 4; k++)
      issue(make(`GK_OP_WRITE, row, tag_of(1700 + k), k, k % 3, 40));
    drain();
    compare_arrays("idle row single");
    for (int k = 0; k < 12; k++)
      issue(make(k % 3 == 0 ? `GK_OP_READ : `GK_OP_WRITE, row, tag_of(1700 + k % 6), 4 + k % 8,
                 k % 3, 1 + k % 4));
    drain();
    compare_arrays("idle row train");
    mreq_set = '0;
  endtask

  // ==========================================================================
  // Reset in mid-traffic, then a lookup waiting for the first ready cycle
  // ==========================================================================
  task automatic test_reset_in_traffic();
    for (int k = 0; k < 200; k++)
      issue(make(k % 3 == 0 ? `GK_OP_WRITE : `GK_OP_READ, 20 + k % 5, tag_of(k % 23), k % 16,
                 k % 3, 1 + k % 2));
    repeat (150) @(posedge clk);
    if (in_flight.size() == 0) fail("no lookup in flight at the reset");
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    model_reset();
    issue(make(`GK_OP_READ, 20, tag_of(1), 0, 0, 1));
    rst_n = 1'b1;
    while (in_flight.size() == 0) @(posedge clk);
    if (in_flight[0].issue != last_issue || !init_busy_fell(last_issue))
      fail("first lookup after the walk not taken in the first ready cycle");
    for (int k = 0; k < 300; k++)
      issue(make(k % 2 == 0 ? `GK_OP_WRITE : `GK_OP_READ, 20 + k % 5, tag_of(k % 29), k % 16,
                 k % 3, 1 + k % 3));
    drain();
    compare_arrays("reset");
  endtask

  int init_fell_at = -1;
  always @(negedge init_busy) init_fell_at = cyc;

  function automatic logic init_busy_fell(int at);
    // lk_ready follows the end of the walk by one register
    return at == init_fell_at + 1;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    open_quotas();
    for (int i = 0; i < 1024; i++) m_hint[i] = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      m_plru[r] = '0;
      m_flag[r] = 1'b0;
      for (int w = 0; w < WAYS; w++) m_ways[r][w] = '0;
    end
    for (int p = 0; p < NUM_PART; p++) begin
      m_occ[p]  = 0;
      tb_occ[p] = 0;
    end

    test_reset();
    test_basic();
    test_distance();
    test_victims();
    test_queue_full();
    test_credits();
    test_chain();
    test_busy_victim();
    test_wait_way();
    test_victim_lock();
    test_ecc();
    test_ecc_empty_way();
    test_row_patch();
    test_ecc_snoop();
    test_reset_in_traffic();
    test_random(20000);
    fill_wait_max = 40;
    test_random(5000);
    fill_wait_max = 0;
    test_idle_row();

    $display("decisions %0d: stream %0d dispatch %0d chain %0d replay %0d", decisions,
             kind_count[`GK_DEC_STREAM], kind_count[`GK_DEC_DISPATCH], kind_count[`GK_DEC_CHAIN],
             kind_count[`GK_DEC_REPLAY]);
    $display("replays: inflight %0d capacity %0d resource %0d", reason_count[`GK_RPL_INFLIGHT],
             reason_count[`GK_RPL_CAPACITY], reason_count[`GK_RPL_RESOURCE]);
    $display("NT fills with no candidate way: %0d", no_candidate_count);
    $display("wait class: %0d near-only dispatches ordered behind a waiting one, %0d replays for a wait credit",
             ordered_count, wait_block_count);
    $display("waits for a busy victim: %0d, behind an unsure view: %0d", victim_wait_count,
             stale_wait_count);
    $display("victim lock: %0d taken, %0d handed on, %0d misses waited for the holder behind them",
             lock_taken_count, lock_handoff_count, yield_count);
    $display("forwarding: queue %0d T4 %0d T5 %0d hit rechecks %0d", seen_queue_forward,
             seen_t4_forward, seen_t5_forward, seen_recheck);
    $display("hint slice: written and probed at one entry %0d, probed twice running %0d",
             hint_write_probe_seen, hint_probe_again_seen);
    if (hint_write_probe_seen == 0 || hint_probe_again_seen == 0)
      fail("hint slice: no same-cycle write and probe, or no repeated probe");
    $display("same-set distance 1..8: %0d %0d %0d %0d %0d %0d %0d %0d", distance_count[1],
             distance_count[2], distance_count[3], distance_count[4], distance_count[5],
             distance_count[6], distance_count[7], distance_count[8]);
    for (int d = 1; d <= 8; d++) if (distance_count[d] == 0) fail($sformatf("no distance %0d", d));
    // A miss with no candidate way goes to the NT buffer and one with a busy
    // victim waits, so capacity replays come only from refused approvals
    // and are rare here
    if (reason_count[`GK_RPL_INFLIGHT] == 0 || no_candidate_count == 0 ||
        victim_wait_count == 0 || stale_wait_count == 0 ||
        reason_count[`GK_RPL_RESOURCE] == 0 || kind_count[`GK_DEC_CHAIN] == 0)
      fail("a decision kind or replay reason never occurred");
    if (ordered_count == 0 || wait_block_count == 0)
      fail("no dispatch ordered behind a waiting one, or no replay for a wait credit");
    if (seen_queue_forward == 0 || seen_t4_forward == 0 || seen_t5_forward == 0 || seen_recheck == 0)
      fail("a forwarding path was never used");
    if (errors == 0) $display("PASS tb_gk_tag_bank");
    else $display("FAIL tb_gk_tag_bank: %0d errors", errors);
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL tb_gk_tag_bank: time-out");
    $finish;
  end
