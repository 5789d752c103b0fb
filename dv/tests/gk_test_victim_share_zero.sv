// ============================================================================
// gk_test_victim_share_zero.sv : miss beside a waiting share-0 fill
// ============================================================================
class gk_test_victim_share_zero extends gk_test;

  // Partitions
  localparam int STREAM_PART  = 1;
  localparam int READER_PART  = 2;
  localparam int INSTALL_PART = 3;
  localparam int ZERO_PART    = 4;

  localparam int STREAM_SHARE   = 8;
  localparam int READER_SHARE   = 2;
  localparam int INSTALL_SHARE  = 1;
  localparam int READER_RESERVE = 4;

  // Memories
  localparam int LN = 10;
  localparam int LF = 300;

  // Set S and its requests
  localparam int SET          = 1028;
  localparam int ZERO_TAG     = 3;
  localparam int INSTALL_TAG  = 16;
  localparam int READER_TAG   = 40;
  localparam int ZERO_SUB     = 2;
  localparam int INSTALL_SUB  = 8;
  localparam int READER_SUB   = 5;
  localparam int ZERO_ID      = 8'h40;
  localparam int INSTALL_ID   = 8'h41;
  localparam int READER_ID    = 8'h42;

  // Partition A's stream
  localparam int PER_PORT     = 40;
  localparam int STREAM_TAG   = 1000;
  localparam int STREAM_FIRST = 3;

  // Steps
  localparam int LEAD         = 3000;
  localparam int INSTALL_GAP  = 200;
  localparam int WRITE_LIMIT  = 2000;
  localparam int AFTER_READ   = 500;
  localparam int RECENT       = 500;
  localparam int DRAIN_LIMIT  = 30000;

  // Bound on the reader's R beat after its AR handshake, from the
  // specification's wait bound for busy victim ways with n = 1,
  //   T_p + 24 + n x 2 x (B + 64 + 8N) + F + 32
  // where the reader is the only miss of its bank that waits, because every
  // read of the stream takes a set of its own and the installs are placed
  // before the reader arrives. N is 40 reads per port plus the two reads in
  // set S. T_p is the reserved-tracker bound at the reset weights (444 and
  // 128 cycles), and 24 cycles cover the AR split and the pipeline to the
  // first lookup. F + 32 cycles cover the reader's own fill after its
  // placement, where F is the far latency of 300 cycles plus the longest
  // far transfer queue, 48 buffers of four beats at one beat per cycle
  // (192 cycles), so 492 cycles.
  // B counts only candidate ways. With a share of 0, Z's fill is not issued
  // while the reader is looked up, so Z's way is no candidate. Nothing
  // keeps the installed ways busy, and B is its floor of 255 cycles. With a
  // share of 1, Z's issued fill can keep its way busy, so B is F.
  //   large, share 0: 444 + 24 + 2 x (255 + 64 + 8 x 162) + 492 + 32 = 4222
  //   small, share 0: 128 + 24 + 2 x (255 + 64 + 8 x 82)  + 492 + 32 = 2626
  //   large, share 1: 444 + 24 + 2 x (492 + 64 + 8 x 162) + 492 + 32 = 4696
  //   small, share 1: 128 + 24 + 2 x (492 + 64 + 8 x 82)  + 492 + 32 = 3100
  localparam int FILL       = LF + 48 * 4;
  localparam int BUSY_FLOOR = 255;
  localparam int LARGE_TP   = 444;
  localparam int SMALL_TP   = 128;

  string     case_name  = "zero";
  int        zero_share = 0;
  int        observe;
  bit        streaming;
  int        stream_threads;
  int        in_flight  [4];
  int        stream_count;
  int        plru_bits;
  int        predicted  [$];
  gk_axi_txn installs   [$];

  virtual function void configure();
    void'($value$plusargs("GK_CASE=%s", case_name));
    void'($value$plusargs("GK_OBSERVE=%d", observe));
    env.quiet();
    env.near.latency    = LN;
    env.near.wr_latency = LN;
    env.far.latency     = LF;
    env.far.wr_latency  = LF;
    foreach (env.master[port]) env.master[port].max_outstanding = PER_PORT + 4;
  endfunction

  function int read_bound();
    int busy   = (zero_share == 0) ? BUSY_FLOOR : FILL;
    int tokens = env.small_build ? SMALL_TP : LARGE_TP;
    return tokens + 24 + 2 * (busy + 64 + 8 * (env.num_sp * PER_PORT + 2)) + FILL + 32;
  endfunction

  function int pool();
    return env.small_build ? 30 : 126;
  endfunction

  // --------------------------------------------------------------------------
  // Tree pseudo-LRU of set S
  // --------------------------------------------------------------------------
  function int subtree(int node);
    if (node >= env.ways - 1) return 1 << (node - (env.ways - 1));
    return subtree(2 * node + 1) | subtree(2 * node + 2);
  endfunction

  function int plru_choose(int candidates);
    int node = 0;
    while (node < env.ways - 1) begin
      int pointed = plru_bits[node] ? 2 * node + 2 : 2 * node + 1;
      int other   = plru_bits[node] ? 2 * node + 1 : 2 * node + 2;
      node = ((subtree(pointed) & candidates) != 0) ? pointed : other;
    end
    return node - (env.ways - 1);
  endfunction

  function void plru_access(int way);
    int node = way + env.ways - 1;
    while (node > 0) begin
      int parent = (node - 1) / 2;
      plru_bits[parent] = (node == 2 * parent + 1);
      node = parent;
    end
  endfunction

  // Ways of Z's sector and of each install. S is untouched since reset, so
  // its bits start at 0 and every install takes an invalid way.
  function void predict_ways();
    int invalid = all_ways();
    plru_bits = 0;
    predicted.delete();
    for (int step = 0; step < env.ways; step++) begin
      int way = plru_choose(invalid);
      predicted.push_back(way);
      invalid &= ~(1 << way);
      plru_access(way);
    end
    if (plru_choose(all_ways()) != predicted[0])
      gk_tb::error($sformatf("set-up: the pseudo-LRU of set %0d points at way %0d after the installs, Z holds way %0d",
                             SET, plru_choose(all_ways()), predicted[0]));
  endfunction

  // The reader owns no way of S, and Z and B hold sectors above their
  // minimum of 0, so every way is a candidate for it except Z's while Z's
  // fill waits to be issued
  function int reader_way(bit zero_waiting);
    int candidates = all_ways();
    if (zero_waiting) candidates &= ~(1 << predicted[0]);
    return plru_choose(candidates);
  endfunction

  // --------------------------------------------------------------------------
  // Partition A's read misses, each to a set of its own
  // --------------------------------------------------------------------------
  function bit [47:0] stream_addr();
    int set;
    do begin
      set = (STREAM_FIRST + stream_count) % env.sets;
      stream_count++;
    end while (set == SET);
    return env.addr(set, STREAM_TAG + stream_count / env.sets, stream_count % 16, 0);
  endfunction

  function bit stream_sector(bit [47:0] addr);
    return int'(addr >> (12 + env.set_bits)) >= STREAM_TAG;
  endfunction

  task automatic stream(int port);
    int count = 0;
    while (streaming) begin
      if (in_flight[port] < PER_PORT) begin
        gk_axi_txn txn = env.make_read(port, STREAM_PART, stream_addr(), 7, 5, 1, count % 16);
        in_flight[port]++;
        count++;
        env.master[port].send(txn);
        fork
          begin
            env.master[port].wait_txn(txn);
            in_flight[port]--;
          end
        join_none
      end else begin
        @(posedge env.ctrl.clk);
      end
    end
    stream_threads--;
  endtask

  function int far_in_flight(longint at);
    int count = 0;
    foreach (env.far.rd_log[index])
      if (env.far.rd_log[index].t_accept <= at &&
          (env.far.rd_log[index].t_done == 0 || env.far.rd_log[index].t_done > at))
        count++;
    return count;
  endfunction

  function int stream_far_reads(longint first, longint last);
    int count = 0;
    foreach (env.far.rd_log[index])
      if (stream_sector(env.far.rd_log[index].addr) && env.far.rd_log[index].t_accept >= first &&
          env.far.rd_log[index].t_accept <= last)
        count++;
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Transfers of set S in the memory logs
  // --------------------------------------------------------------------------
  function gk_mem_burst far_read(bit [47:0] addr);
    foreach (env.far.rd_log[index])
      if (env.far.rd_log[index].addr[47:8] == addr[47:8]) return env.far.rd_log[index];
    return null;
  endfunction

  function gk_mem_burst near_write(int sub, longint first, longint last);
    foreach (env.near.wr_log[index]) begin
      bit [47:0] addr = env.near.wr_log[index].addr;
      if (int'(addr >> (12 + env.way_bits)) == SET && int'(addr[11:8]) == sub &&
          env.near.wr_log[index].t_accept >= first && env.near.wr_log[index].t_accept <= last)
        return env.near.wr_log[index];
    end
    return null;
  endfunction

  function int near_way(gk_mem_burst burst);
    return int'(burst.addr >> 12) % env.ways;
  endfunction

  task automatic wait_done(gk_axi_txn txn, int limit, output bit done);
    longint start = gk_tb::cycle;
    while (!txn.done && gk_tb::cycle - start < limit) @(posedge env.ctrl.clk);
    done = txn.done;
  endtask

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  task automatic configure_partitions();
    bit [31:0] status;
    for (int part = 0; part < env.num_parts; part++) begin
      int reserve = 0;
      int share   = 0;
      case (part)
        STREAM_PART: begin
          reserve = pool() / 2;
          share   = STREAM_SHARE;
        end
        READER_PART: begin
          reserve = READER_RESERVE;
          share   = READER_SHARE;
        end
        INSTALL_PART: share = INSTALL_SHARE;
        ZERO_PART:    share = zero_share;
        default: ;
      endcase
      part_config(part, 0, capacity(), all_ways(), reserve, 1, share);
    end
    env.commit();
    env.apb.read(gk_reg_map::REG_COMMIT_STATUS, status);
    if (status[1:0] != 2'd1) gk_tb::error($sformatf("set-up: commit not accepted, COMMIT_STATUS %08h",
                                                    status));
    gk_tb::info($sformatf("shares %0d, %0d, %0d and %0d for A, Y, B and Z, reserves %0d and %0d for A and Y",
                          STREAM_SHARE, READER_SHARE, INSTALL_SHARE, zero_share, pool() / 2,
                          READER_RESERVE));
  endtask

  // --------------------------------------------------------------------------
  // Steps of the case
  // --------------------------------------------------------------------------
  virtual task run();
    gk_axi_txn   zero;
    gk_axi_txn   reader;
    gk_mem_burst zero_far;
    gk_mem_burst reader_far;
    gk_mem_burst zero_near;
    gk_mem_burst reader_near;
    bit          done;
    bit          answered;
    longint      sent;
    longint      stopped;
    longint      latency;
    int          outstanding_low;
    int          recent_reads;

    case (case_name)
      "zero": zero_share = 0;
      "one":  zero_share = 1;
      default: begin
        gk_tb::error($sformatf("GK_CASE=%s names no case (zero or one)", case_name));
        return;
      end
    endcase
    bring_up();
    configure_partitions();
    predict_ways();

    // A's stream
    streaming      = 1'b1;
    stream_threads = env.num_sp;
    for (int port = 0; port < env.num_sp; port++) begin
      automatic int p = port;
      fork
        stream(p);
      join_none
    end
    env.wait_cycles(LEAD);

    // Z's read, then B's installs one at a time
    zero = env.make_read(0, ZERO_PART, env.addr(SET, ZERO_TAG, ZERO_SUB, 0), 0, 5, 1, ZERO_ID);
    env.master[0].send(zero);
    env.wait_cycles(INSTALL_GAP);
    for (int index = 0; index < env.ways - 1; index++) begin
      gk_axi_txn write = env.make_write(0, INSTALL_PART,
                                        env.addr(SET, INSTALL_TAG + index, INSTALL_SUB, 0), 7, 5,
                                        1, INSTALL_ID, 1'b1);
      installs.push_back(write);
      env.master[0].send(write);
      wait_done(write, WRITE_LIMIT, done);
      if (!done) begin
        gk_tb::error($sformatf("set-up: install %0d (%s) has no B after %0d cycles", index,
                               write.sprint(), WRITE_LIMIT));
        return;
      end
    end
    if (zero.done) gk_tb::info($sformatf("%0d installs of partition B done, Z's read answered",
                                         installs.size()));
    else gk_tb::info($sformatf("%0d installs of partition B done, Z's read waiting",
                               installs.size()));

    // Y's read, answered within the bound while the stream runs
    reader = env.make_read(0, READER_PART, env.addr(SET, READER_TAG, READER_SUB, 0), 0, 5, 1,
                           READER_ID);
    env.master[0].send(reader);
    sent = gk_tb::cycle;
    while (reader.t_addr == 0 && gk_tb::cycle - sent < WRITE_LIMIT) @(posedge env.ctrl.clk);
    if (reader.t_addr == 0) begin
      gk_tb::error($sformatf("set-up: Y's AR not taken within %0d cycles", WRITE_LIMIT));
      return;
    end
    zero_far = far_read(zero.addr);
    gk_tb::info($sformatf("Y's AR taken, %0d far reads in flight, Z's far read %s",
                          far_in_flight(reader.t_addr),
                          (zero_far == null) ? "not issued" :
                          $sformatf("issued %0d cycles after Z's AR",
                                    zero_far.t_accept - zero.t_addr)));
    $display("GK_FIGURE %-38s %8d reads", "far reads in flight at Y's AR",
             far_in_flight(reader.t_addr));
    if (zero_share == 0 && zero_far != null)
      gk_tb::error("set-up: Z's fill was issued before Y's AR, so Z's way was a candidate");
    if (zero_share != 0 && zero_far == null)
      gk_tb::error("set-up: Z's fill was not issued before Y's AR, so Z's way may not be a candidate");

    // GK_OBSERVE keeps the stream running past the bound, to see how long
    // Y's read waits while it runs
    while (!reader.done && (gk_tb::cycle - reader.t_addr <= read_bound() ||
                            gk_tb::cycle - reader.t_addr <= observe))
      @(posedge env.ctrl.clk);
    answered = reader.done && reader.t_first - reader.t_addr <= read_bound();
    outstanding_low = PER_PORT;
    for (int port = 0; port < env.num_sp; port++)
      if (in_flight[port] < outstanding_low) outstanding_low = in_flight[port];
    recent_reads = stream_far_reads(gk_tb::cycle - RECENT, gk_tb::cycle);
    if (answered) env.wait_cycles(AFTER_READ);

    // Stream stops, and everything left must drain
    streaming = 1'b0;
    stopped   = gk_tb::cycle;
    wait (stream_threads == 0);
    wait_done(reader, DRAIN_LIMIT, done);
    if (!done) begin
      gk_tb::error($sformatf("Y's read has no R beat %0d cycles after A's stream stopped",
                             DRAIN_LIMIT));
      return;
    end
    latency = reader.t_first - reader.t_addr;
    env.wait_idle();
    gk_tb::info($sformatf("end of the wait: at least %0d reads of A in flight at each port, %0d far reads of A in the last %0d cycles",
                          outstanding_low, recent_reads, RECENT));

    // Result
    check("reader_answered", answered,
          $sformatf("Y's read has no R beat within the bound of %0d cycles after its AR while A's stream runs. It came %0d cycles after the AR, %0d cycles after the stream stopped",
                    read_bound(), latency, reader.t_first - stopped));
    if (answered)
      check("stream_running", outstanding_low >= PER_PORT - 2 && recent_reads > 0,
            $sformatf("A's stream ran down before Y's R beat: at least %0d reads in flight per port, %0d far reads of A in the last %0d cycles",
                      outstanding_low, recent_reads, RECENT));
    gk_tb::info($sformatf("Y's read answered %0d cycles after its AR, %s, bound %0d cycles",
                          latency, (reader.t_first < stopped) ? "while A's stream ran" :
                          $sformatf("%0d cycles after A's stream stopped",
                                    reader.t_first - stopped), read_bound()));
    $display("GK_FIGURE %-38s %8d cycles, bound %0d", "Y's read, AR to R", latency, read_bound());
    if (reader.t_first >= stopped)
      $display("GK_FIGURE %-38s %8d cycles", "Y's R after the stream stopped",
               reader.t_first - stopped);

    // Far read of Y against Z's fill
    env.wait_cycles(64);
    zero_far    = far_read(zero.addr);
    reader_far  = far_read(reader.addr);
    zero_near   = near_write(ZERO_SUB, zero.t_addr, gk_tb::cycle);
    reader_near = near_write(READER_SUB, reader.t_addr, gk_tb::cycle);
    if (zero_far == null || reader_far == null || zero_near == null || reader_near == null) begin
      gk_tb::error($sformatf("far or near transfer missing: Z's far read %0d, Y's far read %0d, Z's near write %0d, Y's near write %0d",
                             zero_far != null, reader_far != null, zero_near != null,
                             reader_near != null));
      return;
    end
    gk_tb::info($sformatf("Z's far read %0d cycles after Z's AR, %0d after Y's AR and %0d after A's stream stopped, near B of Z's fill at %0d, Y's far read at %0d, %0d cycles after Y's AR",
                          zero_far.t_accept - zero.t_addr, zero_far.t_accept - reader.t_addr,
                          zero_far.t_accept - stopped, zero_near.t_done, reader_far.t_accept,
                          reader_far.t_accept - reader.t_addr));
    $display("GK_FIGURE %-38s %8d cycles", "Z's far read after Z's AR",
             zero_far.t_accept - zero.t_addr);
    $display("GK_FIGURE %-38s %8d cycles", "Y's far read after Y's AR",
             reader_far.t_accept - reader.t_addr);

    // A share-0 partition is served only while no eligible partition has
    // work, and Y's fill is eligible from its dispatch, so Y's far read must
    // come while Z's fill still waits. An issued fill's far AR waits only
    // behind earlier far ARs, so this also shows that Z's fill was not
    // issued when Y was looked up. With a share of 1, Z's fill is issued
    // before Y's AR, so Y takes Z's way and waits until that fill has ended.
    if (zero_share == 0)
      check("wait_order", reader_far.t_accept < zero_far.t_accept,
            $sformatf("Y's far read at %0d, not before Z's far read at %0d", reader_far.t_accept,
                      zero_far.t_accept));
    else
      check("wait_order", reader_far.t_accept > zero_near.t_done,
            $sformatf("Y's far read at %0d, before the near B of Z's fill at %0d",
                      reader_far.t_accept, zero_near.t_done));

    // Ways taken against the pseudo-LRU
    check("victim_way", near_way(zero_near) == predicted[0],
          $sformatf("Z's fill in way %0d, pseudo-LRU gives way %0d", near_way(zero_near),
                    predicted[0]));
    foreach (installs[index]) begin
      gk_mem_burst burst = near_write(INSTALL_SUB, installs[index].t_addr, installs[index].t_done);
      if (burst == null) gk_tb::error($sformatf("install %0d has no near write", index));
      else
        check("victim_way", near_way(burst) == predicted[index+1],
              $sformatf("install %0d in way %0d, pseudo-LRU gives way %0d", index,
                        near_way(burst), predicted[index+1]));
    end
    check("victim_way", near_way(reader_near) == reader_way(zero_share == 0),
          $sformatf("Y's fill in way %0d, pseudo-LRU gives way %0d%s", near_way(reader_near),
                    reader_way(zero_share == 0),
                    (zero_share == 0) ? $sformatf(" without Z's way %0d", predicted[0]) : ""));
    gk_tb::info($sformatf("Z's way %0d, Y's way %0d", near_way(zero_near), near_way(reader_near)));
    $display("GK_FIGURE %-38s %8d", "Z's way", near_way(zero_near));
    $display("GK_FIGURE %-38s %8d", "Y's way", near_way(reader_near));

    // B's sectors read back
    foreach (installs[index])
      env.master[0].execute(env.make_read(0, INSTALL_PART, installs[index].addr, 7, 5, 1,
                                          INSTALL_ID));
  endtask

endclass
