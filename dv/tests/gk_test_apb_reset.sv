// ============================================================================
// gk_test_apb_reset.sv : register transfers held across a reset
// ============================================================================
// Each round cuts AXI traffic with a reset of 1, 2 or 5 cycles. A STATUS
// read or an INT_ENABLE write either enters its setup phase in the cycle
// that first samples rst_n low, or in the first cycle that samples it high.
// The transfer is driven here rather than by the APB agent, so that PREADY
// and rst_n can be seen at every edge.
class gk_test_apb_reset extends gk_test;

  localparam int COUNT       = 200;
  localparam int HELD_LIMIT  = 16;
  localparam int LENGTHS [3] = '{1, 2, 5};
  localparam int VALUES  [6] = '{32'h01, 32'h3C, 32'h44, 32'h59, 32'h25, 32'h18};

  int rounds;

  virtual function void configure();
    env.far.latency    = 100;
    env.far.wr_latency = 100;
    for (int port = 0; port < env.num_sp; port++) begin
      env.gen[port].id_count = 4;
      env.gen[port].add_pool(-1, 200, 2, 5, 1, env.ways + 2);
      env.gen[port].add_pool(port, 300 + port * 4, 2, 1, 40, 4);
    end
  endfunction

  // --------------------------------------------------------------------------
  // One transfer, edge by edge
  // --------------------------------------------------------------------------
  // The setup phase is driven now and seen at the next edge. in_reset counts
  // the access-phase edges that sample rst_n low, and waits the edges after
  // reset before PREADY. A transfer that completes inside reset is ended
  // there, as a master would end it.
  task automatic transfer(bit write, bit [15:0] addr, bit [31:0] wdata, string what,
                          output bit [31:0] rdata, output bit slverr, output bit setup_low,
                          output bit early, output int in_reset, output int waits);
    virtual gk_apb_if vif = env.apb.vif;
    bit               done = 1'b0;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? 4'hf : 4'h0;
    vif.pprot   <= 3'b000;
    @(posedge vif.clk);
    setup_low    = (vif.rst_n !== 1'b1);
    vif.penable <= 1'b1;
    early        = 1'b0;
    in_reset     = 0;
    waits        = 0;
    while (!done) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        in_reset++;
        if (vif.pready !== 1'b0) begin
          gk_tb::error($sformatf("%s: PREADY %b at access edge %0d inside reset", what, vif.pready,
                                 in_reset));
          done  = (vif.pready === 1'b1);
          early = done;
        end
      end else if (vif.pready === 1'b1) begin
        done = 1'b1;
      end else begin
        waits++;
        if (waits > HELD_LIMIT) begin
          gk_tb::error($sformatf("%s: no PREADY within %0d cycles after reset", what, HELD_LIMIT));
          $display("GK_RESULT FAIL %s register port hung", name);
          $fatal(1, "apb hang");
        end
      end
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // One round: traffic, reset with a transfer, then the result
  // --------------------------------------------------------------------------
  task automatic round(int length, bit write, bit first_cycle);
    bit [15:0] addr  = write ? gk_reg_map::REG_INT_ENABLE : gk_reg_map::REG_STATUS;
    bit [31:0] value = 32'(VALUES[rounds % 6]);
    string     what;
    string     kind;
    string     when;
    bit [31:0] rdata;
    bit [31:0] status;
    bit        slverr;
    bit        setup_low;
    bit        early;
    int        in_reset;
    int        waits;

    if (write) kind = "INT_ENABLE write";
    else kind = "STATUS read";
    if (first_cycle) when = "in the first cycle after reset";
    else when = "presented with reset";
    what = $sformatf("round %0d, %0d-cycle reset, %s %s", rounds, length, kind, when);
    fork
      env.traffic_all(COUNT);
    join_none
    env.wait_cycles(300 + $urandom_range(300));
    env.traffic_stop = 1'b1;
    if (env.traffic_running == 0) gk_tb::error($sformatf("%s: traffic ended before reset", what));

    // Reset of length cycles, with the transfer from its first edge or from
    // the first edge after it
    env.apb.bus.get(1);
    @(posedge env.ctrl.clk);
    fork
      env.reset(length - 1);
      begin
        if (first_cycle) repeat (length) @(posedge env.ctrl.clk);
        transfer(write, addr, value, what, rdata, slverr, setup_low, early, in_reset, waits);
      end
    join
    env.apb.bus.put(1);

    // Where the phases fell against the reset
    if (first_cycle && (setup_low || in_reset != 0))
      gk_tb::error($sformatf("%s: setup phase not in the first cycle after reset", what));
    if (!first_cycle && !early && (!setup_low || in_reset != length - 1))
      gk_tb::error($sformatf("%s: setup edge low %0b and %0d access edges in reset, expected %0d",
                             what, setup_low, in_reset, length - 1));
    if (first_cycle && waits != 0)
      gk_tb::error($sformatf("%s: %0d wait states, an access in the first cycle after reset has none",
                             what, waits));
    if (early)
      gk_tb::info($sformatf("%s: completed inside reset", what));
    else if (first_cycle)
      gk_tb::info($sformatf("%s: %0d wait states", what, waits));
    else
      gk_tb::info($sformatf("%s: PREADY low at %0d access edges in reset, completed at edge %0d after it",
                            what, in_reset, waits + 1));

    // Result of the transfer
    if (slverr) gk_tb::error($sformatf("%s: PSLVERR", what));
    if (!write && rdata !== 32'h0000_0001)
      gk_tb::error($sformatf("%s: STATUS %08h, expected 00000001 (INIT_BUSY set after reset)", what,
                             rdata));
    if (write)
      env.apb.read_expect(gk_reg_map::REG_INT_ENABLE, value, 32'hffff_ffff,
                          $sformatf("INT_ENABLE after the %s", what));

    // Walk, then the traffic that was cut
    do begin
      env.apb.read(gk_reg_map::REG_STATUS, status);
      if (gk_tb::cycle - env.reset_release > env.init_walk_limit()) begin
        gk_tb::error($sformatf("%s: initialization walk did not end", what));
        break;
      end
    end while (status[gk_reg_map::STATUS_INIT_BUSY] !== 1'b0);
    env.wait_idle();
    wait (env.traffic_running == 0);
    env.traffic_stop = 1'b0;
    rounds++;
  endtask

  virtual task run();
    bring_up();
    foreach (LENGTHS[index]) begin
      round(LENGTHS[index], 1'b0, 1'b0);
      round(LENGTHS[index], 1'b1, 1'b0);
      round(LENGTHS[index], 1'b0, 1'b1);
      round(LENGTHS[index], 1'b1, 1'b1);
    end
    gk_tb::info($sformatf("%0d resets under traffic with a register transfer at each", rounds));

    // A last reset with no traffic leaves the model's tags known, so the
    // end of the run checks the counters exactly instead of walking the
    // whole cache.
    env.reset(16);
    env.wait_init();
  endtask

endclass
