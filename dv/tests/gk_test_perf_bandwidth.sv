// ============================================================================
// gk_test_perf_bandwidth.sv : all-hit read bandwidth at 64 and 256 bytes
// ============================================================================
class gk_test_perf_bandwidth extends gk_test;

  int        window = 3000;
  int        spread = 256;
  bit [47:0] sectors [$];
  bit        running;

  virtual function void configure();
    void'($value$plusargs("GK_WINDOW=%d", window));
    void'($value$plusargs("GK_SPREAD=%d", spread));
    env.quiet();
    env.near.latency    = 60;
    env.near.wr_latency = 60;
    for (int port = 0; port < env.num_sp; port++) env.master[port].max_outstanding = 256;
  endfunction

  // Streams reads of one size from every port and measures a steady window.
  // An empty label reports the figure without a target.
  task automatic measure(string figure, int len, int sector_count, string label);
    real    percent;
    longint start_beats;
    longint end_beats;
    running = 1'b1;
    fork
      begin
        for (int port = 0; port < env.num_sp; port++) begin
          automatic int p = port;
          fork
            while (running) begin
              bit [47:0] sector = sectors[$urandom_range(sector_count - 1)];
              int        offset = (len == 1) ? 64 * $urandom_range(63) : 256 * $urandom_range(15);
              env.master[p].send(env.make_read(p, 0, sector | 48'(offset), len, 5, 1,
                                               $urandom_range(15)));
            end
          join_none
        end
        env.wait_cycles(400);
        start_beats = 0;
        for (int port = 0; port < env.num_sp; port++) start_beats += env.master[port].r_beats;
        env.wait_cycles(window);
        end_beats = 0;
        for (int port = 0; port < env.num_sp; port++) end_beats += env.master[port].r_beats;
        running = 1'b0;
      end
    join
    gk_tb::info($sformatf("%s: window closed, draining", figure));
    env.wait_idle();
    percent = 100.0 * real'(end_beats - start_beats) / real'(window * env.num_sp);
    if (label == "") $display("GK_FIGURE %-28s %8.2f %-12s", figure, percent, "%");
    else report(figure, percent, "%", ">=", 90.0, label);
  endtask

  // Sectors at random distinct sets and tags, with every subsector present
  virtual task run();
    bit used [int];
    bring_up();
    while (sectors.size() < spread) begin
      int set = $urandom_range(env.sets - 1);
      if (used.exists(set)) continue;
      used[set] = 1'b1;
      sectors.push_back(env.addr(set, 1 + $urandom_range(999), 0, 0));
    end
    foreach (sectors[index])
      for (int sub = 0; sub < 16; sub++)
        env.master[sub % env.num_sp].send(env.make_write(sub % env.num_sp, 0,
                                                         sectors[index] | 48'(sub << 8), 7, 5, 1,
                                                         sub, 1'b1));
    env.wait_idle();
    gk_tb::info($sformatf("%0d sectors present", spread));

    measure("all-hit read bandwidth, 64 B", 1, spread, "bandwidth_64");
    measure("all-hit read bandwidth, 256 B", 7, spread, "bandwidth_256");

    // One sector for comparison, where every read goes to one bank
    sectors = sectors[0:0];
    measure("one-sector read bandwidth", 7, 1, "");
  endtask

endclass
