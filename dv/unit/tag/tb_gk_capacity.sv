// ============================================================================
// tb_gk_capacity.sv : capacity unit test against a counting model
// ============================================================================
`include "gk_defs.vh"

module tb_gk_capacity;

  localparam int NUM_PART = `GK_NUM_PART;
  localparam int BANKS    = `GK_BANKS;
  localparam int OCC_W    = `GK_OCC_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   errors = 0;
  int   grants = 0;
  int   refusals = 0;

  always #5 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================
  localparam int ROOM_W = 3;
  localparam int ROOM_CAP = (1 << (ROOM_W - 1)) - 1;

  logic [NUM_PART*OCC_W-1:0]   cfg_min;
  logic [NUM_PART*OCC_W-1:0]   cfg_max;
  logic [NUM_PART*ROOM_W-1:0]  room_min;
  logic [NUM_PART*ROOM_W-1:0]  room_max;
  logic [BANKS-1:0]            req_valid = '0;
  logic [BANKS*`GK_PART_W-1:0] req_part = '0;
  logic [BANKS-1:0]            req_victim_valid = '0;
  logic [BANKS*`GK_PART_W-1:0] req_victim_part = '0;
  logic [BANKS-1:0]            grant;
  logic [BANKS-1:0]            charge_valid = '0;
  logic [BANKS*`GK_PART_W-1:0] charge_part = '0;
  logic [BANKS-1:0]            charge_victim_valid = '0;
  logic [BANKS*`GK_PART_W-1:0] charge_victim_part = '0;
  logic [BANKS-1:0]            drop_valid = '0;
  logic [BANKS*`GK_PART_W-1:0] drop_part = '0;
  logic [BANKS-1:0]            announce_valid = '0;
  logic [BANKS*`GK_PART_W-1:0] announce_part = '0;
  logic [BANKS-1:0]            announce_any = '0;
  logic [NUM_PART*OCC_W-1:0]   occupancy;

  gk_capacity #(
      .NUM_PART(NUM_PART),
      .BANKS   (BANKS),
      .OCC_W   (OCC_W),
      .ROOM_W  (ROOM_W)
  ) u_capacity (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_min            (cfg_min),
      .cfg_max            (cfg_max),
      .room_min           (room_min),
      .room_max           (room_max),
      .req_valid          (req_valid),
      .req_part           (req_part),
      .req_victim_valid   (req_victim_valid),
      .req_victim_part    (req_victim_part),
      .grant              (grant),
      .charge_valid       (charge_valid),
      .charge_part        (charge_part),
      .charge_victim_valid(charge_victim_valid),
      .charge_victim_part (charge_victim_part),
      .drop_valid         (drop_valid),
      .drop_part          (drop_part),
      .announce_valid     (announce_valid),
      .announce_part      (announce_part),
      .announce_any       (announce_any),
      .occupancy          (occupancy)
  );

  // ==========================================================================
  // Model: full-width counters, banks in rotating order from bank 0 after
  // reset. A request is checked against the occupancy after every earlier
  // cycle's charges and drops, less the last cycle's grants where they
  // narrow its room, and against the requests ahead of it in this cycle's
  // order, granted or not.
  // ==========================================================================
  int m_occ[NUM_PART];
  int m_min[NUM_PART];
  int m_max[NUM_PART];
  int m_min_prev[NUM_PART];
  int m_max_prev[NUM_PART];
  int m_min_prev2[NUM_PART];
  int m_max_prev2[NUM_PART];
  int m_after_prev[NUM_PART];
  int m_gained_prev[NUM_PART];
  int m_lost_prev[NUM_PART];
  int m_drops_prev[NUM_PART];
  int quiet_cycles = 0;
  int start = 0;
  int first_cycle = 0;
  int min_checks = 0;
  int max_checks = 0;

  // Grants as sampled at the clock edge; the banks charge these a cycle later
  logic [BANKS-1:0] granted = '0;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      cfg_min[p*OCC_W+:OCC_W] = OCC_W'(m_min[p]);
      cfg_max[p*OCC_W+:OCC_W] = OCC_W'(m_max[p]);
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, what);
  endtask

  function automatic int clip_room(int value);
    return value > ROOM_CAP ? ROOM_CAP : value < -ROOM_CAP ? -ROOM_CAP : value;
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      automatic int after[NUM_PART];
      automatic int charged[NUM_PART];
      automatic int gained[NUM_PART];
      automatic int lost[NUM_PART];
      automatic logic [BANKS-1:0] expect_grant = '0;

      // Occupancy before this cycle's charges, margins of the cycle before
      for (int p = 0; p < NUM_PART; p++) begin
        if (occupancy[p*OCC_W+:OCC_W] != OCC_W'(m_occ[p]))
          fail($sformatf("occupancy of partition %0d: %0d, expected %0d", p,
                         occupancy[p*OCC_W+:OCC_W], m_occ[p]));
        if (cyc > first_cycle + 2 && quiet_cycles >= 2 &&
            (int'(signed'(room_min[p*ROOM_W+:ROOM_W])) != clip_room(m_after_prev[p] - m_min[p]) ||
             int'(signed'(room_max[p*ROOM_W+:ROOM_W])) != clip_room(m_max[p] - m_after_prev[p])))
          fail($sformatf("margins of partition %0d: %0d and %0d, occupancy %0d min %0d max %0d",
                         p, int'(signed'(room_min[p*ROOM_W+:ROOM_W])),
                         int'(signed'(room_max[p*ROOM_W+:ROOM_W])), m_after_prev[p], m_min[p],
                         m_max[p]));
      end

      // This cycle's charges and drops. A drop is not counted by the
      // approvals of its own cycle, so the minimum check adds back the last
      // cycle's drops.
      after = m_occ;
      foreach (charged[p]) charged[p] = m_occ[p] + m_drops_prev[p];
      for (int b = 0; b < BANKS; b++) begin
        if (charge_valid[b]) begin
          after[int'(charge_part[b*4+:4])]++;
          charged[int'(charge_part[b*4+:4])]++;
          if (charge_victim_valid[b]) begin
            after[int'(charge_victim_part[b*4+:4])]--;
            charged[int'(charge_victim_part[b*4+:4])]--;
          end
        end
        if (drop_valid[b]) after[int'(drop_part[b*4+:4])]--;
      end

      // No charge takes a partition below its minimum or another above its
      // maximum, counted over charges alone with quotas held for four cycles
      if (quiet_cycles >= 4)
        for (int b = 0; b < BANKS; b++)
          if (charge_valid[b] && !(charge_victim_valid[b] &&
                                   charge_victim_part[b*4+:4] == charge_part[b*4+:4])) begin
            automatic int r = int'(charge_part[b*4+:4]);
            automatic int v = int'(charge_victim_part[b*4+:4]);
            max_checks++;
            if (charged[r] > m_max[r] && charged[r] > m_occ[r] + m_drops_prev[r])
              fail($sformatf("partition %0d charged to %0d above its maximum %0d", r, charged[r],
                             m_max[r]));
            if (charge_victim_valid[b]) begin
              min_checks++;
              if (charged[v] < m_min[v] && charged[v] < m_occ[v] + m_drops_prev[v])
                fail($sformatf("partition %0d charged to %0d below its minimum %0d", v,
                               charged[v], m_min[v]));
            end
          end

      foreach (gained[p]) begin
        gained[p] = 0;
        lost[p]   = 0;
      end
      for (int k = 0; k < BANKS; k++) begin
        automatic int b = (start + k) % BANKS;
        automatic int req = int'(req_part[b*4+:4]);
        automatic int vic = int'(req_victim_part[b*4+:4]);
        automatic logic own = req_victim_valid[b] && vic == req;
        automatic logic ok = req_valid[b] &&
            (own || gained[req] + 1 <= m_max_prev2[req] - m_occ[req] - m_gained_prev[req]) &&
            (!req_victim_valid[b] || own ||
             lost[vic] + 1 <= m_occ[vic] - m_lost_prev[vic] - m_min_prev2[vic]);
        expect_grant[b] = ok;
        if (req_valid[b] && !own) begin
          gained[req]++;
          if (req_victim_valid[b]) lost[vic]++;
        end
      end
      foreach (m_gained_prev[p]) begin
        m_gained_prev[p] = 0;
        m_lost_prev[p]   = 0;
        m_drops_prev[p]  = 0;
      end
      for (int b = 0; b < BANKS; b++) begin
        automatic int req = int'(req_part[b*4+:4]);
        automatic int vic = int'(req_victim_part[b*4+:4]);
        if (expect_grant[b] && !(req_victim_valid[b] && vic == req)) begin
          m_gained_prev[req]++;
          if (req_victim_valid[b]) m_lost_prev[vic]++;
        end
        if (drop_valid[b]) m_drops_prev[int'(drop_part[b*4+:4])]++;
      end
      if (grant != expect_grant) begin
        fail($sformatf("grant %b, expected %b, start %0d", grant, expect_grant, start));
        for (int b = 0; b < BANKS; b++)
          $display("  bank %0d: valid %0d part %0d victim %0d/%0d", b, req_valid[b],
                   req_part[b*4+:4], req_victim_valid[b], req_victim_part[b*4+:4]);
        for (int p = 0; p < NUM_PART; p++)
          $display("  part %0d: occ %0d min %0d max %0d", p, after[p], m_min_prev[p],
                   m_max_prev[p]);
      end
      for (int b = 0; b < BANKS; b++)
        if (req_valid[b]) begin
          if (expect_grant[b]) grants++;
          else refusals++;
        end
      granted = grant;

      m_after_prev = after;
      m_occ = after;
      m_min_prev2 = m_min_prev;
      m_max_prev2 = m_max_prev;
      m_min_prev = m_min;
      m_max_prev = m_max;
      start = (start + 1) % BANKS;
    end
  end

  // ==========================================================================
  // Stimulus: random requests near the quota edges, three in four grants used
  // ==========================================================================
  task automatic random_quotas();
    for (int p = 0; p < NUM_PART; p++) begin
      m_min[p] = $urandom_range(12);
      m_max[p] = m_min[p] + $urandom_range(12);
    end
  endtask

  initial begin
    automatic int seed = 1;
    automatic int drop;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int p = 0; p < NUM_PART; p++) begin
      m_occ[p] = 0;
      m_after_prev[p] = 0;
      m_gained_prev[p] = 0;
      m_lost_prev[p] = 0;
      m_drops_prev[p] = 0;
    end
    random_quotas();
    m_min_prev = m_min;
    m_max_prev = m_max;
    m_min_prev2 = m_min;
    m_max_prev2 = m_max;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    first_cycle = cyc + 1;
    for (int n = 0; n < 40000; n++) begin
      @(negedge clk);
      if (n % 2000 == 1999) begin
        random_quotas();
        quiet_cycles = 0;
      end else begin
        quiet_cycles++;
      end
      for (int b = 0; b < BANKS; b++) begin
        charge_valid[b]         <= granted[b] && $urandom_range(3) != 0;
        charge_part[b*4+:4]     <= req_part[b*4+:4];
        charge_victim_valid[b]  <= req_victim_valid[b];
        charge_victim_part[b*4+:4] <= req_victim_part[b*4+:4];
        req_valid[b]            <= $urandom_range(3) != 0 && n > 2;
        req_part[b*4+:4]        <= 4'($urandom_range(NUM_PART - 1));
        req_victim_valid[b]     <= 1'($urandom_range(1));
        req_victim_part[b*4+:4] <= 4'($urandom_range(NUM_PART - 1));
        // Drops only from partitions that cannot run empty this cycle
        drop = $urandom_range(NUM_PART - 1);
        drop_valid[b]           <= $urandom_range(7) == 0 && n > 2 && m_occ[drop] > 3 * BANKS;
        drop_part[b*4+:4]       <= 4'(drop);
      end
    end
    @(posedge clk);
    $display("grants %0d refusals %0d minimum checks %0d maximum checks %0d", grants, refusals,
             min_checks, max_checks);
    if (grants < 1000 || refusals < 1000 || min_checks < 1000)
      fail("too few grants, refusals or checks to be a test");
    if (errors == 0) $display("PASS tb_gk_capacity");
    else $display("FAIL tb_gk_capacity: %0d errors", errors);
    $finish;
  end

endmodule
