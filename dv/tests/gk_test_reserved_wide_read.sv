// ============================================================================
// gk_test_reserved_wide_read.sv : reserved 256-byte read beside single-block hits
// ============================================================================
// Partitions 1 to 3 load read hits at port 0 one AR a cycle, most of one
// 64-byte block and every eighth of two, while partition 0, with a reserve
// of four tracker entries, presents one 256-byte read hit there. The stream
// uses sets with bit 0 set and partition 0 a set with bit 0 clear, so in the
// large build they meet only at the slave port and partition 0's near port
// stays idle. The stream keeps going long after the check's deadline, so a
// read that waits for the stream to end fails the check.
class gk_test_reserved_wide_read extends gk_test;

  localparam int PORT             = 0;
  localparam int OWN_PART         = 0;
  localparam int OWN_ID           = 5;
  localparam int OWN_RESERVE      = 4;
  localparam int OWN_SET          = 200;
  localparam int STREAM_PARTS     = 3;
  localparam int STREAM_SUBS      = 4;
  localparam int STREAM_SET       = 301;
  localparam int STREAM_LIMIT     = 44;
  localparam int UPSTREAM_BURSTS  = 48;
  localparam int UPSTREAM_PIECES  = 64;
  localparam int TAG              = 9;
  localparam int LEAD_CYCLES      = 200;
  localparam int STREAM_AFTER     = 3000;
  localparam int PORT_MARGIN      = 24;

  bit        streaming;
  bit        watching;
  int        in_flight;
  int        peak_in_flight;
  int        stream_reads;
  int        two_block_reads;
  longint    own_handshake;
  longint    near_ar        = -1;
  int        near_ar_port   = -1;
  int        other_near_ars;

  virtual function void configure();
    env.quiet();
    env.near.latency    = 4;
    env.near.wr_latency = 4;
    env.far.latency     = 30;
    env.far.wr_latency  = 30;
    env.master[PORT].max_outstanding = STREAM_LIMIT + 2;
  endfunction

  function bit [47:0] own_addr();
    return env.addr(OWN_SET, TAG, 2, 0);
  endfunction

  // Subsector k of stream partition q, each in a set of its own
  function bit [47:0] stream_base(int q, int k);
    return env.addr(STREAM_SET + 2 * (STREAM_SUBS * q + k), TAG, 4 + k, 0);
  endfunction

  // --------------------------------------------------------------------------
  // Read hits of partitions 1 to 3 in turn
  // --------------------------------------------------------------------------
  // Every eighth read is 64 bytes from offset 32 of a block, so it covers
  // two blocks and stays in its subsector.
  function gk_axi_txn stream_read(int count);
    int        q    = count % STREAM_PARTS;
    bit [47:0] base = stream_base(q, (count / STREAM_PARTS) % STREAM_SUBS);
    if (count % 8 == 7)
      return env.make_read(PORT, 1 + q, base + 48'(32 + 64 * ((count / 8) % 3)), 1, 5, 1, 1 + q);
    return env.make_read(PORT, 1 + q, base + 48'(32 * ((count / STREAM_PARTS) % 8)), 0, 5, 1,
                         1 + q);
  endfunction

  task automatic stream();
    while (streaming) begin
      if (in_flight < STREAM_LIMIT) begin
        gk_axi_txn txn = stream_read(stream_reads);
        if (txn.len != 0) two_block_reads++;
        stream_reads++;
        in_flight++;
        if (in_flight > peak_in_flight) peak_in_flight = in_flight;
        env.master[PORT].send(txn);
        fork
          begin
            env.master[PORT].wait_txn(txn);
            in_flight--;
          end
        join_none
      end
      @(posedge env.ctrl.clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Near ARs: partition 0's first, and any other on its near port
  // --------------------------------------------------------------------------
  task automatic watch_near();
    while (watching) begin
      @(posedge env.ctrl.clk);
      for (int port = 0; port < env.num_np; port++) begin
        bit own = int'(env.near.vif[port].araddr >> (12 + env.way_bits)) == OWN_SET;
        if (env.near.vif[port].arvalid !== 1'b1) continue;
        if (own && near_ar < 0) begin
          near_ar      = gk_tb::cycle;
          near_ar_port = port;
        end
        if (!own && port == own_near_port() && own_handshake > 0 && near_ar < 0 &&
            env.near.vif[port].arready === 1'b1)
          other_near_ars++;
      end
    end
  endtask

  function int own_near_port();
    return (env.num_np == 2) ? OWN_SET % 2 : 0;
  endfunction

  // --------------------------------------------------------------------------
  // Reserved-tracker bound of the specification
  // --------------------------------------------------------------------------
  task automatic tracker_bound(output int others, output int bound);
    bit [31:0] word;
    others = 0;
    for (int part = 0; part < env.num_parts; part++) begin
      if (part == OWN_PART) continue;
      env.apb.read(gk_reg_map::part_reg(part, gk_reg_map::PART_WEIGHT), word);
      others += (word[3:0] > 0) ? int'(word[3:0]) : 1;
    end
    bound = 2 * (others + 2) * (3 * env.num_sp + 1) + 2;
  endtask

  function int count_between(longint times[$], longint first, longint last);
    int count = 0;
    foreach (times[index]) if (times[index] >= first && times[index] <= last) count++;
    return count;
  endfunction

  virtual task run();
    gk_axi_txn wide;
    int        others;
    int        bound;
    longint    deadline;
    longint    stop;
    longint    window_end;
    int        window_reads;
    int        stream_cycles;
    bit        answered;
    bring_up();

    // Sectors, each by one full 256-byte write
    env.write(PORT, OWN_PART, own_addr(), 7, 5, 1, OWN_ID, 1'b1);
    for (int q = 0; q < STREAM_PARTS; q++)
      for (int k = 0; k < STREAM_SUBS; k++)
        env.write(PORT, 1 + q, stream_base(q, k), 7, 5, 1, 1 + q, 1'b1);
    env.wait_idle();

    // Reserve of partition 0
    env.set_part(OWN_PART, gk_model_pkg::GK_PART_RESERVE, OWN_RESERVE);
    env.commit();
    env.apb.read_expect(gk_reg_map::REG_COMMIT_STATUS, 32'h1, 32'hffff_ffff,
                        $sformatf("COMMIT_STATUS after PART_RESERVE %0d = %0d", OWN_PART,
                                  OWN_RESERVE));
    tracker_bound(others, bound);
    stream_cycles = (STREAM_AFTER > 4 * (bound + PORT_MARGIN)) ? STREAM_AFTER :
        4 * (bound + PORT_MARGIN);
    if (STREAM_LIMIT + 1 > UPSTREAM_BURSTS || STREAM_LIMIT + 1 > UPSTREAM_PIECES)
      gk_tb::error($sformatf("set-up: %0d read bursts exceed the upstream limit", STREAM_LIMIT + 1));
    gk_tb::info($sformatf("G_p %0d, T_p %0d cycles, near AR bound T_p + %0d", others, bound,
                          PORT_MARGIN));

    // Stream, then partition 0's read
    watching  = 1'b1;
    streaming = 1'b1;
    fork
      stream();
      watch_near();
    join_none
    env.wait_cycles(LEAD_CYCLES);
    wide = env.make_read(PORT, OWN_PART, own_addr(), 7, 5, 1, OWN_ID);
    env.master[PORT].send(wide);
    while (wide.t_addr == 0) @(posedge env.ctrl.clk);
    own_handshake = wide.t_addr;
    deadline      = own_handshake + bound + PORT_MARGIN;
    stop          = own_handshake + stream_cycles;

    while (gk_tb::cycle < stop) @(posedge env.ctrl.clk);
    streaming = 1'b0;
    answered  = wide.done;
    env.master[PORT].wait_txn(wide);
    while (near_ar < 0) @(posedge env.ctrl.clk);
    watching = 1'b0;
    env.wait_idle();

    // Set-up: the stream ran at the port up to the check
    window_end   = env.small_build ? stop : deadline;
    window_reads = count_between(env.master[PORT].ar_times, own_handshake, window_end) - 1;
    if (window_reads < (window_end - own_handshake) / 2)
      gk_tb::error($sformatf("set-up: only %0d stream ARs in the %0d cycles after partition %0d's AR",
                             window_reads, window_end - own_handshake, OWN_PART));
    if (near_ar_port != own_near_port())
      gk_tb::error($sformatf("partition %0d's near AR on near port %0d, its set is served by port %0d",
                             OWN_PART, near_ar_port, own_near_port()));
    if (!env.small_build && other_near_ars != 0)
      gk_tb::error($sformatf("set-up: %0d other near ARs on near port %0d before partition %0d's",
                             other_near_ars, own_near_port(), OWN_PART));
    if (wide.handle < 0)
      gk_tb::error($sformatf("set-up: partition %0d's read not taken by the scoreboard", OWN_PART));

    $display("GK_FIGURE %-28s %8d %-12s", "G_p", others, "");
    $display("GK_FIGURE %-28s %8d %-12s", "T_p", bound, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "AR handshake h", own_handshake, "cycle");
    $display("GK_FIGURE %-28s %8d %-12s", "near AR bound, after h", bound + PORT_MARGIN, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "near AR seen, after h", near_ar - own_handshake,
             "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "last R beat, after h", wide.t_done - own_handshake,
             "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "stream stop, after h", stop - own_handshake, "cycles");
    $display("GK_FIGURE %-28s %8d %-12s", "answered while streaming", answered, "");
    $display("GK_FIGURE %-28s %8d %-12s", "stream reads", stream_reads, "");
    $display("GK_FIGURE %-28s %8d %-12s", "two-block stream reads", two_block_reads, "");
    $display("GK_FIGURE %-28s %8d %-12s", "stream ARs after h", window_reads,
             $sformatf("in %0d", window_end - own_handshake));
    $display("GK_FIGURE %-28s %8d %-12s", "stream reads in flight, peak", peak_in_flight, "");

    // The single near port of the small build carries the stream too, so
    // only the answer is checked there
    if (env.small_build)
      check("answered_in_stream", answered,
            $sformatf("partition %0d's 256-byte read hit (AR at cycle %0d) had its last R beat %0d cycles after its AR, the stream of other partitions' reads stopped %0d cycles after it, and its near AR came %0d cycles after it",
                      OWN_PART, own_handshake, wide.t_done - own_handshake,
                      stop - own_handshake, near_ar - own_handshake));
    else
      check("near_ar_bound", near_ar <= deadline,
            $sformatf("partition %0d's 256-byte read hit (AR at cycle %0d) had its near AR at cycle %0d (h + %0d), expected by cycle %0d (h + T_p + %0d = h + %0d), the stream stopped at h + %0d",
                      OWN_PART, own_handshake, near_ar, near_ar - own_handshake, deadline,
                      PORT_MARGIN, bound + PORT_MARGIN, stop - own_handshake));
  endtask

endclass
