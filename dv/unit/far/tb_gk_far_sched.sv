// ============================================================================
// tb_gk_far_sched.sv : far scheduler regulation and batching unit test
// ============================================================================
`timescale 1ns / 1ps
`include "gk_defs.vh"

module tb_gk_far_sched;

  localparam int PARTS = `GK_NUM_PART;
  localparam int SW = `GK_SHARE_W;
  localparam int BUF_W = `GK_FILL_BUF_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic [PARTS*SW-1:0] cfg_share;
  logic [   PARTS-1:0] rd_work;
  logic [   PARTS-1:0] rd_held;
  logic                rd_room;
  logic [   PARTS-1:0] wr_work;
  logic                wr_room;
  logic [     BUF_W:0] wr_waiting;
  logic                force_batch;
  logic                grant_valid;
  logic                grant_write;
  logic [`GK_PART_W-1:0] grant_part;

  // Far port and fill engine data paths stay quiet
  logic                far_awvalid, far_wvalid, far_arvalid, far_bready, far_rready;
  logic                frd_ready, fwr_ready, fwd_ready, frr_valid, fb_valid;
  logic                mon_rd_valid, mon_wr_valid, sched_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  gk_far_sched u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_share     (cfg_share),
      .frd_valid     (1'b0),
      .frd_ready     (frd_ready),
      .frd_buf       ('0),
      .frd_ssaddr    ('0),
      .frd_beat      ('0),
      .frd_part      ('0),
      .frr_valid     (frr_valid),
      .frr_ready     (1'b1),
      .frr_buf       (),
      .frr_beat      (),
      .frr_data      (),
      .frr_poison    (),
      .frr_resp      (),
      .fwr_valid     (1'b0),
      .fwr_ready     (fwr_ready),
      .fwr_buf       ('0),
      .fwr_ssaddr    ('0),
      .fwr_part      ('0),
      .fwd_valid     (1'b0),
      .fwd_ready     (fwd_ready),
      .fwd_data      ('0),
      .fwd_poison    (1'b0),
      .fwd_last      (1'b0),
      .fb_valid      (fb_valid),
      .fb_buf        (),
      .fb_resp       (),
      .fq_rd_work    (rd_work),
      .fq_rd_held    (rd_held),
      .fq_rd_room    (rd_room),
      .fq_wr_work    (wr_work),
      .fq_wr_room    (wr_room),
      .fq_wr_waiting (wr_waiting),
      .fq_force      (force_batch),
      .fq_grant_valid(grant_valid),
      .fq_grant_write(grant_write),
      .fq_grant_part (grant_part),
      .mon_rd_valid  (mon_rd_valid),
      .mon_rd_part   (),
      .mon_wr_valid  (mon_wr_valid),
      .mon_wr_part   (),
      .m_far_awvalid (far_awvalid),
      .m_far_awready (1'b1),
      .m_far_awid    (),
      .m_far_awaddr  (),
      .m_far_awlen   (),
      .m_far_awsize  (),
      .m_far_awburst (),
      .m_far_wvalid  (far_wvalid),
      .m_far_wready  (1'b1),
      .m_far_wdata   (),
      .m_far_wstrb   (),
      .m_far_wlast   (),
      .m_far_wuser   (),
      .m_far_bvalid  (1'b0),
      .m_far_bready  (far_bready),
      .m_far_bid     ('0),
      .m_far_bresp   ('0),
      .m_far_arvalid (far_arvalid),
      .m_far_arready (1'b1),
      .m_far_arid    (),
      .m_far_araddr  (),
      .m_far_arlen   (),
      .m_far_arsize  (),
      .m_far_arburst (),
      .m_far_rvalid  (1'b0),
      .m_far_rready  (far_rready),
      .m_far_rid     ('0),
      .m_far_rdata   ('0),
      .m_far_rresp   ('0),
      .m_far_rlast   (1'b0),
      .m_far_ruser   (1'b0),
      .idle          (sched_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Independent model
  // ==========================================================================
  // Active rates follow cfg_share two cycles later. A bucket gains its share,
  // is capped at 64 * SUM and pays 4 * SUM for each issued transfer, never
  // going below zero.
  int          errors = 0;
  longint      cycle = 0;
  int          share_now  [PARTS];
  int          share_d1   [PARTS];
  int          share_d2   [PARTS];
  longint      bucket     [PARTS];
  bit          write_mode;
  int          write_age;
  bit          zero_rule_on;
  longint      grants     [2][PARTS];
  int          idle_cycles;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic int share_sum();
    int sum = 0;
    foreach (share_d2[p]) sum += share_d2[p];
    return sum;
  endfunction

  function automatic bit eligible(int p);
    return bucket[p] >= 4 * share_sum();
  endfunction

  function automatic bit any_eligible_work(logic [PARTS-1:0] work);
    foreach (share_d2[p]) if (work[p] && eligible(p)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit positive_work(logic [PARTS-1:0] work);
    foreach (share_d2[p]) if (work[p] && share_d2[p] != 0) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      foreach (bucket[p]) begin
        bucket[p]   = 0;
        share_d1[p] = 0;
        share_d2[p] = 0;
      end
      write_mode = 1'b0;
      write_age  = 0;
    end else begin
      logic [PARTS-1:0] work;
      bit ready;
      int sum;
      bit waits;
      bit read_eligible;
      work = write_mode ? wr_work : rd_work;
      ready = write_mode ? wr_room : rd_room;
      sum = share_sum();
      waits = (wr_waiting != 0);
      read_eligible = any_eligible_work(rd_work);

      // Bucket image against the design
      foreach (bucket[p])
        if (longint'(u_dut.u_regulator.bucket_reg[p]) != bucket[p])
          fail($sformatf("partition %0d bucket %0d, model %0d", p,
                         u_dut.u_regulator.bucket_reg[p], bucket[p]));

      // Grant rules
      if (grant_valid) begin
        int p;
        p = int'(grant_part);
        if (grant_write != write_mode)
          fail($sformatf("grant in direction %0d, the batch rules give %0d", grant_write,
                         write_mode));
        if (!ready) fail("grant without room");
        if (!work[p]) fail($sformatf("grant to partition %0d, which has no work", p));
        if (!(write_mode && force_batch_d) && any_eligible_work(work) && !eligible(p))
          fail($sformatf("grant to partition %0d without tokens while another has them", p));
        if (zero_rule_on && share_d2[p] == 0 && !eligible(p) && positive_work(work))
          fail($sformatf("grant to share-0 partition %0d while others have work", p));
        grants[grant_write][p]++;
        idle_cycles = 0;
      end else if (ready && work != 0) begin
        idle_cycles++;
        // A refill takes a cycle, and a change of candidates may need another
        if (idle_cycles > 3) fail("work and room but no grant for four cycles");
      end else begin
        idle_cycles = 0;
      end

      // Buckets for the next cycle
      foreach (bucket[p]) begin
        bucket[p] += share_d2[p];
        if (bucket[p] > 64 * sum) bucket[p] = 64 * sum;
        if (grant_valid && int'(grant_part) == p) begin
          bucket[p] -= 4 * sum;
          if (bucket[p] < 0) bucket[p] = 0;
        end
      end
      foreach (share_d2[p]) begin
        share_d2[p] = share_d1[p];
        share_d1[p] = int'(cfg_share[p*SW+:SW]);
      end

      // Batch rules: start at 8 waiting, with no read waiting, when forced or
      // aged; end with none waiting, or fewer than 2 and an eligible read.
      if (!write_mode) begin
        if (waits && (force_batch || wr_waiting >= 8 || rd_work == 0 || write_age == 511))
          write_mode = 1'b1;
      end else if (!force_batch && (!waits || (read_eligible && wr_waiting < 2 &&
                                               write_age != 511))) begin
        write_mode = 1'b0;
      end
      if (!waits) write_age = 0;
      else if (write_age != 511) write_age++;
    end
  end

  // Tokens are ignored from the cycle after the forced condition is seen
  bit force_batch_d;
  always @(posedge clk) force_batch_d <= rst_n ? force_batch : 1'b0;

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic set_shares(int values[PARTS]);
    foreach (values[p]) cfg_share[p*SW+:SW] = SW'(values[p]);
    foreach (values[p]) share_now[p] = values[p];
  endtask

  task automatic clear_counts();
    foreach (grants[d, p]) grants[d][p] = 0;
  endtask

  // Grants of one direction against the shares of the partitions with work
  task automatic check_ratio(string label, int dir, logic [PARTS-1:0] worked, real tolerance);
    longint total;
    int     sum;
    total = 0;
    sum = 0;
    foreach (share_now[p]) if (worked[p]) begin
      total += grants[dir][p];
      sum += share_now[p];
    end
    foreach (share_now[p]) if (worked[p]) begin
      real expected;
      real measured;
      real error;
      expected = real'(share_now[p]) / real'(sum);
      measured = real'(grants[dir][p]) / real'(total);
      error = (share_now[p] == 0) ? 100.0 * measured : 100.0 * (measured - expected) / expected;
      if (error < 0) error = -error;
      $display("%s: partition %0d share %0d grants %0d error %0.2f%%", label, p, share_now[p],
               grants[dir][p], error);
      if (error > tolerance) fail($sformatf("%s: partition %0d off its share by %0.2f%%", label, p,
                                            error));
    end
  endtask

  // Partition 4 keeps three reads, each back at the regulator a gap after
  // its grant, as a partition with a small reserve does. The others in
  // worked always have work, and every partition in worked holds entries.
  localparam int ENTRIES = 3;
  int gap_shares [8] = '{1, 4, 5, 5, 10, 3, 5, 5};
  int idle_shares [6] = '{12, 8, 6, 4, 2, 0};

  task automatic gapped_phase(string label, int shares[PARTS], logic [PARTS-1:0] worked,
                              int room_period, int gap);
    int     ready_count;
    longint due [$];
    bit     granted;
    set_shares(shares);
    rd_work = '0;
    rd_room = 1'b0;
    repeat (200) @(negedge clk);
    rd_work = worked;
    rd_held = worked;
    ready_count = ENTRIES;
    clear_counts();
    for (int step = 0; step < 60000; step++) begin
      rd_room = (step % room_period) == 0;
      #0.5;
      granted = grant_valid && !grant_write && int'(grant_part) == 4;
      @(negedge clk);
      if (granted) begin
        ready_count--;
        due.push_back(cycle + gap);
      end
      while (due.size() > 0 && due[0] <= cycle) begin
        void'(due.pop_front());
        ready_count++;
      end
      rd_work[4] = ready_count > 0;
    end
    check_ratio(label, 0, worked, 3.0);
  endtask

  int base_shares [PARTS];
  int first_shares [6] = '{12, 8, 6, 4, 2, 0};
  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    foreach (base_shares[p]) base_shares[p] = (p < 6) ? first_shares[p] : 1;
    set_shares(base_shares);
    rd_work = '0;
    rd_held = '0;
    wr_work = '0;
    rd_room = 1'b0;
    wr_room = 1'b0;
    wr_waiting = '0;
    force_batch = 1'b0;
    zero_rule_on = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Deficit round robin: everyone backlogged, room every cycle, so tokens
    // run dry and the port is served in proportion without them.
    clear_counts();
    @(negedge clk);
    rd_work = '1;
    rd_room = 1'b1;
    repeat (40000) @(negedge clk);
    check_ratio("backlogged, room every cycle", 0, '1, 2.0);

    // Token-limited: room one cycle in four, the peak rate of the far port
    clear_counts();
    for (int step = 0; step < 40000; step++) begin
      rd_room = (step % 4) == 0;
      @(negedge clk);
    end
    check_ratio("backlogged, far port rate", 0, '1, 2.0);

    // Idle partitions: the others share in proportion
    clear_counts();
    rd_work = '1;
    rd_work[1] = 1'b0;
    rd_work[3] = 1'b0;
    for (int step = 0; step < 40000; step++) begin
      rd_room = (step % 4) == 0;
      @(negedge clk);
    end
    check_ratio("two idle", 0, rd_work, 2.0);

    // Only the share-0 partition has work: it is served
    clear_counts();
    rd_work = '0;
    rd_work[5] = 1'b1;
    rd_room = 1'b1;
    repeat (400) @(negedge clk);
    if (grants[0][5] == 0) fail("share-0 partition alone was never served");

    // Random work, rooms and write-backs, with batching and forced batches
    clear_counts();
    for (int step = 0; step < 60000; step++) begin
      if ($urandom_range(7, 0) == 0) rd_work = PARTS'($urandom) & PARTS'($urandom);
      if ($urandom_range(7, 0) == 0) begin
        wr_waiting = (BUF_W + 1)'($urandom_range(12, 0));
        wr_work = (wr_waiting == 0) ? '0 : (PARTS'($urandom) | PARTS'(1 << $urandom_range(PARTS - 1, 0)));
      end
      rd_room = $urandom_range(3, 0) != 0;
      wr_room = $urandom_range(3, 0) != 0;
      if ($urandom_range(199, 0) == 0) force_batch = !force_batch;
      @(negedge clk);
    end
    force_batch = 1'b0;
    if (grants[1].sum() == 0) fail("no write was granted in the random phase");

    // Forced batch: writes of partitions without tokens are granted
    clear_counts();
    rd_work = '1;
    wr_waiting = 3;
    wr_work = '0;
    wr_work[4] = 1'b1;
    wr_room = 1'b1;
    rd_room = 1'b1;
    repeat (2000) @(negedge clk);
    force_batch = 1'b1;
    repeat (200) @(negedge clk);
    if (grants[1][4] == 0) fail("forced batch granted no write");
    force_batch = 1'b0;
    wr_waiting = 0;
    wr_work = '0;

    // A partition whose next read is on the way keeps its turns. The port
    // first runs below its peak, so the buckets stay full and the deficit
    // round robin alone sets the shares. Then it runs at its peak with two
    // partitions idle, so no bucket keeps the cost of a transfer and every
    // partition with work is served without tokens.
    begin
      int          shares [PARTS];
      logic [PARTS-1:0] worked;
      foreach (shares[p]) shares[p] = (p < 8) ? gap_shares[p] : 0;
      worked = '0;
      for (int p = 0; p < 8; p++) worked[p] = 1'b1;
      gapped_phase("three reads with a gap", shares, worked, 5, 40);
      foreach (shares[p]) shares[p] = (p < 6) ? idle_shares[p] : 0;
      worked = '0;
      worked[0] = 1'b1;
      worked[2] = 1'b1;
      worked[4] = 1'b1;
      gapped_phase("three reads with a gap, two idle", shares, worked, 4, 100);
    end

    // A partition that holds entries but has no work gains at most two quanta
    rd_work = '1;
    rd_work[4] = 1'b0;
    for (int step = 0; step < 4000; step++) begin
      rd_room = (step % 5) == 0;
      @(negedge clk);
      if (u_dut.u_regulator.deficit_reg[4] >= 20)
        fail($sformatf("held partition without work has deficit %0d, two quanta are 20",
                       u_dut.u_regulator.deficit_reg[4]));
    end
    rd_held = '0;
    set_shares(base_shares);
    repeat (4) @(negedge clk);

    // Share change under traffic: buckets carry over, checked every cycle
    zero_rule_on = 1'b0;
    clear_counts();
    rd_work = '1;
    for (int step = 0; step < 3; step++) begin
      int changed [PARTS];
      foreach (changed[p]) changed[p] = $urandom_range(20, 0);
      changed[0] = 1 + changed[0];
      set_shares(changed);
      for (int inner = 0; inner < 20000; inner++) begin
        rd_room = (inner % 4) == 0;
        @(negedge clk);
      end
    end
    clear_counts();
    for (int inner = 0; inner < 40000; inner++) begin
      rd_room = (inner % 4) == 0;
      @(negedge clk);
    end
    check_ratio("after share changes", 0, '1, 2.0);

    if (errors == 0) $display("PASS tb_gk_far_sched %0d cycles", cycle);
    else $display("FAIL tb_gk_far_sched: %0d errors", errors);
    $finish;
  end

endmodule
