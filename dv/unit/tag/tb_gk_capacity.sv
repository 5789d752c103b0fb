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
  logic [BANKS-1:0]            drop_valid;
  logic [BANKS*`GK_PART_W-1:0] drop_part;
  logic [BANKS-1:0]            announce_valid = '0;
  logic [BANKS*`GK_PART_W-1:0] announce_part = '0;
  logic [BANKS-1:0]            announce_any;
  logic [NUM_PART*OCC_W-1:0]   occupancy;

  logic [BANKS-1:0]            drive_drop_valid = '0;
  logic [BANKS*`GK_PART_W-1:0] drive_drop_part = '0;
  logic [BANKS-1:0]            drive_announce_any = '0;

  // ==========================================================================
  // Error drain of the last bank
  // ==========================================================================
  // Its drops and hold join the driven ones, as the tag bank joins them.
  localparam int WAYS = `GK_WAYS;
  localparam int ERR_W = 15 * WAYS + 2;
  localparam int DRAIN_BANK = BANKS - 1;

  logic                      early_valid = 1'b0;
  logic [WAYS-1:0]           early_id_lost = '0;
  logic [WAYS-1:0]           early_counted = '0;
  logic                      load_valid = 1'b0;
  logic [ERR_W-1:0]          load_errors = '0;
  logic                      drain_busy;
  logic                      drain_hold;
  logic                      drain_event;
  logic [`GK_ERR_KIND_W-1:0] drain_kind;
  logic [`GK_SET_W-1:0]      drain_set;
  logic [`GK_WAY_W-1:0]      drain_way;
  logic                      drain_drop;
  logic [`GK_PART_W-1:0]     drain_drop_part;
  logic                      drain_loss;
  logic [`GK_PART_W-1:0]     drain_loss_part;
  logic [`GK_SUB_W:0]        drain_loss_count;

  gk_tag_err_drain #(
      .SET_W(`GK_SET_W),
      .WAYS (WAYS),
      .WAY_W(`GK_WAY_W)
  ) u_drain (
      .clk            (clk),
      .rst_n          (rst_n),
      .early_valid    (early_valid),
      .early_id_lost  (early_id_lost),
      .early_counted  (early_counted),
      .load_valid     (load_valid),
      .load_set       ('0),
      .load_errors    (load_errors),
      .busy           (drain_busy),
      .drop_ahead     (drain_hold),
      .err_valid      (drain_event),
      .err_kind       (drain_kind),
      .err_set        (drain_set),
      .err_way        (drain_way),
      .drop_valid     (drain_drop),
      .drop_part      (drain_drop_part),
      .vsub_loss      (drain_loss),
      .vsub_loss_part (drain_loss_part),
      .vsub_loss_count(drain_loss_count)
  );

  always_comb begin
    drop_valid   = drive_drop_valid;
    drop_part    = drive_drop_part;
    announce_any = drive_announce_any;
    if (drain_drop) begin
      drop_valid[DRAIN_BANK] = 1'b1;
      drop_part[DRAIN_BANK*4+:4] = drain_drop_part;
    end
    if (drain_hold) announce_any[DRAIN_BANK] = 1'b1;
  end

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
  // cycle's charges and drops, less the last cycle's grants and announced
  // drops where they narrow its room, and against the requests ahead of it
  // in this cycle's order, granted or not, and every drop announced in this
  // cycle. No request takes from another partition while any bank holds
  // announce_any. A bank that announces a drop is refused in that cycle and
  // counts as no request.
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
  int m_announced_prev[NUM_PART];
  int quiet_cycles = 0;
  int start = 0;
  int first_cycle = 0;
  int min_checks = 0;
  int max_checks = 0;
  int held_refusals = 0;
  int announce_refusals = 0;
  int same_bank_refusals = 0;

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
      automatic int taken[NUM_PART];
      automatic int announced[NUM_PART];
      automatic logic held;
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

      // This cycle's charges and drops. The maximum check adds back the last
      // cycle's drops, which gave no room to the approvals charged now.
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

      // No charge takes a partition above its maximum, counted over charges
      // alone, or leaves another below its minimum once this cycle's drops
      // have landed, with quotas held for four cycles. Gains of this cycle
      // are left out of the minimum side because no approval counts them.
      taken = m_occ;
      for (int b = 0; b < BANKS; b++) begin
        if (charge_valid[b] && charge_victim_valid[b] &&
            charge_victim_part[b*4+:4] != charge_part[b*4+:4])
          taken[int'(charge_victim_part[b*4+:4])]--;
        if (drop_valid[b]) taken[int'(drop_part[b*4+:4])]--;
      end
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
              if (taken[v] < m_min[v])
                fail($sformatf("partition %0d left at %0d below its minimum %0d by a fill", v,
                               taken[v], m_min[v]));
            end
          end

      foreach (announced[p]) announced[p] = 0;
      held = |announce_any;
      for (int b = 0; b < BANKS; b++)
        if (announce_valid[b]) announced[int'(announce_part[b*4+:4])]++;

      foreach (gained[p]) begin
        gained[p] = 0;
        lost[p]   = 0;
      end
      for (int k = 0; k < BANKS; k++) begin
        automatic int b = (start + k) % BANKS;
        automatic int req = int'(req_part[b*4+:4]);
        automatic int vic = int'(req_victim_part[b*4+:4]);
        automatic logic own = req_victim_valid[b] && vic == req;
        automatic logic asked = req_valid[b] && !announce_valid[b];
        automatic logic max_ok =
            own || gained[req] + 1 <= m_max_prev2[req] - m_occ[req] - m_gained_prev[req];
        automatic logic min_ok = !req_victim_valid[b] || own ||
            (!held && lost[vic] + announced[vic] + 1 <=
             m_occ[vic] - m_lost_prev[vic] - m_announced_prev[vic] - m_min_prev2[vic]);
        automatic logic ok = asked && max_ok && min_ok;
        expect_grant[b] = ok;
        if (req_valid[b] && announce_valid[b]) same_bank_refusals++;
        if (asked && max_ok && !min_ok &&
            lost[vic] + 1 <= m_occ[vic] - m_lost_prev[vic] - m_min_prev2[vic]) begin
          if (held) held_refusals++;
          else announce_refusals++;
        end
        if (asked && !own) begin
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
      m_announced_prev = announced;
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
  // Directed: drops that meet an approval
  // ==========================================================================
  // Called at the falling edge. Every grant of the last cycle is charged.
  task automatic idle();
    for (int b = 0; b < BANKS; b++) begin
      charge_valid[b]            <= granted[b];
      charge_part[b*4+:4]        <= req_part[b*4+:4];
      charge_victim_valid[b]     <= req_victim_valid[b];
      charge_victim_part[b*4+:4] <= req_victim_part[b*4+:4];
      req_valid[b]               <= 1'b0;
      announce_valid[b]          <= 1'b0;
      drive_drop_valid[b]        <= 1'b0;
      drive_announce_any[b]      <= 1'b0;
    end
    early_valid <= 1'b0;
    load_valid  <= 1'b0;
  endtask

  task automatic quiet(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      idle();
    end
  endtask

  task automatic request(int bank, int part, logic victim_valid, int victim);
    req_valid[bank]               <= 1'b1;
    req_part[bank*4+:4]           <= 4'(part);
    req_victim_valid[bank]        <= victim_valid;
    req_victim_part[bank*4+:4]    <= 4'(victim);
  endtask

  task automatic expect_result(int bank, logic expected, string what);
    #1;
    if (grant[bank] !== expected)
      fail($sformatf("%s: bank %0d grant %0d, expected %0d", what, bank, grant[bank], expected));
  endtask

  task automatic expect_occupancy(int part, int expected, string what);
    if (int'(occupancy[part*OCC_W+:OCC_W]) != expected)
      fail($sformatf("%s: partition %0d holds %0d, expected %0d", what, part,
                     occupancy[part*OCC_W+:OCC_W], expected));
  endtask

  // Sectors added one at a time from invalid ways
  task automatic fill(int part, int count);
    repeat (count) begin
      @(negedge clk);
      idle();
      request(0, part, 1'b0, 0);
      @(negedge clk);
      idle();
    end
    quiet(2);
  endtask

  localparam int SHORT = 2;
  localparam int OTHER = 5;
  localparam int SHORT_MIN = 6;

  task automatic drop_cases();
    quiet(4);

    // Two invalidations land in the cycle of the approval
    fill(SHORT, SHORT_MIN + 1);
    expect_occupancy(SHORT, SHORT_MIN + 1, "before landing case");
    @(negedge clk);
    idle();
    announce_valid[0]     <= 1'b1;
    announce_part[0+:4]   <= 4'(SHORT);
    announce_valid[1]     <= 1'b1;
    announce_part[4+:4]   <= 4'(SHORT);
    @(negedge clk);
    idle();
    drive_drop_valid[0]   <= 1'b1;
    drive_drop_part[0+:4] <= 4'(SHORT);
    drive_drop_valid[1]   <= 1'b1;
    drive_drop_part[4+:4] <= 4'(SHORT);
    request(2, OTHER, 1'b1, SHORT);
    expect_result(2, 1'b0, "fill approved as two drops land");
    quiet(3);
    expect_occupancy(SHORT, SHORT_MIN - 1, "after landing case");

    // Two invalidations decided in the cycle of the approval
    fill(SHORT, 2);
    @(negedge clk);
    idle();
    announce_valid[0]     <= 1'b1;
    announce_part[0+:4]   <= 4'(SHORT);
    announce_valid[1]     <= 1'b1;
    announce_part[4+:4]   <= 4'(SHORT);
    request(2, OTHER, 1'b1, SHORT);
    expect_result(2, 1'b0, "fill approved as two drops are decided");
    @(negedge clk);
    idle();
    drive_drop_valid[0]   <= 1'b1;
    drive_drop_part[0+:4] <= 4'(SHORT);
    drive_drop_valid[1]   <= 1'b1;
    drive_drop_part[4+:4] <= 4'(SHORT);
    quiet(3);
    expect_occupancy(SHORT, SHORT_MIN - 1, "after decision case");

    // One invalidation leaves room for exactly one fill
    fill(SHORT, 3);
    @(negedge clk);
    idle();
    announce_valid[3]     <= 1'b1;
    announce_part[12+:4]  <= 4'(SHORT);
    @(negedge clk);
    idle();
    drive_drop_valid[3]   <= 1'b1;
    drive_drop_part[12+:4] <= 4'(SHORT);
    request(1, OTHER, 1'b1, SHORT);
    expect_result(1, 1'b1, "fill with one sector of room");
    quiet(3);
    expect_occupancy(SHORT, SHORT_MIN, "after one fill");
    @(negedge clk);
    idle();
    request(1, OTHER, 1'b1, SHORT);
    expect_result(1, 1'b0, "fill from a partition at its minimum");
    quiet(3);

    // A cancelled invalidation costs one cycle of approvals only
    fill(SHORT, 2);
    @(negedge clk);
    idle();
    announce_valid[0]     <= 1'b1;
    announce_part[0+:4]   <= 4'(SHORT);
    announce_valid[1]     <= 1'b1;
    announce_part[4+:4]   <= 4'(SHORT);
    @(negedge clk);
    idle();
    request(2, OTHER, 1'b1, SHORT);
    expect_result(2, 1'b0, "fill in the cycle after a cancelled drop");
    @(negedge clk);
    idle();
    request(2, OTHER, 1'b1, SHORT);
    expect_result(2, 1'b1, "fill two cycles after a cancelled drop");
    quiet(3);
    expect_occupancy(SHORT, SHORT_MIN + 1, "after cancelled case");

    // An ECC drop of a partition not yet known holds every take
    fill(SHORT, 3);
    @(negedge clk);
    idle();
    drive_announce_any[3] <= 1'b1;
    request(0, OTHER, 1'b1, SHORT);
    expect_result(0, 1'b0, "fill while an ECC drop is decided");
    @(negedge clk);
    idle();
    drive_announce_any[3] <= 1'b1;
    request(0, OTHER, 1'b1, SHORT);
    request(1, SHORT, 1'b1, SHORT);
    request(2, OTHER, 1'b0, 0);
    expect_result(0, 1'b0, "fill while an ECC drop is pending");
    expect_result(1, 1'b1, "own-way fill while an ECC drop is pending");
    expect_result(2, 1'b1, "invalid-way fill while an ECC drop is pending");
    @(negedge clk);
    idle();
    drive_announce_any[3] <= 1'b1;
    drive_drop_valid[3]   <= 1'b1;
    drive_drop_part[12+:4] <= 4'(SHORT);
    @(negedge clk);
    idle();
    request(0, OTHER, 1'b1, SHORT);
    expect_result(0, 1'b1, "fill after the ECC drop landed");
    quiet(3);
    expect_occupancy(SHORT, SHORT_MIN + 2, "after ECC case");

    // A bank that announces a drop gets no approval in that cycle
    @(negedge clk);
    idle();
    announce_valid[1]     <= 1'b1;
    announce_part[4+:4]   <= 4'(SHORT);
    request(1, OTHER, 1'b1, SHORT);
    request(2, OTHER, 1'b1, SHORT);
    expect_result(1, 1'b0, "fill from the bank that announces a drop");
    expect_result(2, 1'b1, "fill beside a bank that announces and asks");
    @(negedge clk);
    idle();
    drive_drop_valid[1]   <= 1'b1;
    drive_drop_part[4+:4] <= 4'(SHORT);
    quiet(3);
    expect_occupancy(SHORT, SHORT_MIN, "after the same-bank case");

    // Two banks announce and ask, two more ask, three sectors of room
    fill(SHORT, 3);
    @(negedge clk);
    idle();
    for (int b = 0; b < 2; b++) begin
      announce_valid[b]     <= 1'b1;
      announce_part[b*4+:4] <= 4'(SHORT);
    end
    for (int b = 0; b < BANKS; b++) request(b, OTHER, 1'b1, SHORT);
    expect_result(0, 1'b0, "fill from bank 0 as it announces a drop");
    expect_result(1, 1'b0, "fill from bank 1 as it announces a drop");
    if (grant[3:2] != 2'b01 && grant[3:2] != 2'b10)
      fail($sformatf("grants %b for two fills with one sector of room left", grant[3:2]));
    @(negedge clk);
    idle();
    for (int b = 0; b < 2; b++) begin
      drive_drop_valid[b]     <= 1'b1;
      drive_drop_part[b*4+:4] <= 4'(SHORT);
    end
    quiet(3);
    expect_occupancy(SHORT, SHORT_MIN, "after the two-bank case");

    // Every bank announces and asks
    fill(SHORT, BANKS);
    @(negedge clk);
    idle();
    for (int b = 0; b < BANKS; b++) begin
      announce_valid[b]     <= 1'b1;
      announce_part[b*4+:4] <= 4'(SHORT);
      request(b, OTHER, 1'b1, SHORT);
    end
    #1;
    if (grant != '0) fail($sformatf("grants %b while every bank announces a drop", grant));
    @(negedge clk);
    idle();
    for (int b = 0; b < BANKS; b++) begin
      drive_drop_valid[b]     <= 1'b1;
      drive_drop_part[b*4+:4] <= 4'(SHORT);
    end
    @(negedge clk);
    idle();
    request(2, OTHER, 1'b1, SHORT);
    expect_result(2, 1'b0, "fill from a partition at its minimum after four drops");
    quiet(3);
    expect_occupancy(SHORT, SHORT_MIN, "after the four-bank case");
  endtask

  // ==========================================================================
  // Directed: error drain of the last bank
  // ==========================================================================
  localparam int THIRD = 3;
  localparam int LENDER = 7;
  localparam int STATE_WAY = 6;
  localparam int DROP_WAY = 5;
  localparam int EMPTY_WAY = 7;

  int ce_grants = 0;

  function automatic logic [ERR_W-1:0] error_record(
      logic [WAYS-1:0] id_single, logic [WAYS-1:0] st_single, logic [WAYS-1:0] id_double,
      logic [WAYS-1:0] st_double, logic [WAYS-1:0] counted, int owner);
    logic [ERR_W-1:0] record = '0;
    record[0+:WAYS]          = id_single;
    record[WAYS+:WAYS]       = st_single;
    record[2*WAYS+:WAYS]     = id_double;
    record[3*WAYS+:WAYS]     = st_double;
    record[5*WAYS+2+:WAYS]   = counted;
    for (int w = 0; w < WAYS; w++) record[6*WAYS+2+w*4+:4] = 4'(owner);
    return record;
  endfunction

  task automatic take_from_lender(logic expected, string what);
    request(0, THIRD, 1'b1, LENDER);
    expect_result(0, expected, what);
  endtask

  task automatic drain_cases();
    automatic logic [WAYS-1:0] counted = ~(WAYS'(1) << EMPTY_WAY);
    automatic logic [WAYS-1:0] id_lost = (WAYS'(1) << DROP_WAY) | (WAYS'(1) << EMPTY_WAY);
    fill(LENDER, 12);

    // Corrected words in three ways, takes go on
    @(negedge clk);
    idle();
    early_valid   <= 1'b1;
    early_id_lost <= '0;
    early_counted <= '1;
    take_from_lender(1'b1, "fill at T5 of a corrected error");
    @(negedge clk);
    idle();
    load_valid  <= 1'b1;
    load_errors <= error_record(WAYS'(3), WAYS'(4), '0, '0, '1, LENDER);
    take_from_lender(1'b1, "fill as corrected errors load");
    repeat (3) begin
      @(negedge clk);
      idle();
      take_from_lender(1'b1, "fill while corrected errors are pending");
      if (!drain_busy || drain_hold) fail("drain not busy with corrected errors, or holding");
      else if (grant[0]) ce_grants++;
    end
    @(negedge clk);
    idle();
    if (drain_busy) fail("drain busy after three corrected errors");
    quiet(3);
    expect_occupancy(LENDER, 7, "after corrected errors");

    // A lost identity word of a counted way holds takes until its drop has
    // landed. A lost state word and a lost identity of an empty way do not.
    @(negedge clk);
    idle();
    early_valid   <= 1'b1;
    early_id_lost <= id_lost;
    early_counted <= counted;
    take_from_lender(1'b0, "fill at T5 of a lost identity word");
    @(negedge clk);
    idle();
    load_valid  <= 1'b1;
    load_errors <= error_record(WAYS'(1), '0, id_lost, WAYS'(1) << STATE_WAY, counted, LENDER);
    take_from_lender(1'b0, "fill as a lost identity word loads");
    @(negedge clk);
    idle();
    take_from_lender(1'b0, "fill while a drop is pending");
    @(negedge clk);
    idle();
    take_from_lender(1'b0, "fill as the drop lands");
    if (!drain_drop || drain_drop_part != 4'(LENDER) || drain_way != `GK_WAY_W'(DROP_WAY))
      fail("no drop of the lender's way from the drain");
    repeat (2) begin
      @(negedge clk);
      idle();
      take_from_lender(1'b1, "fill while errors without a drop are pending");
      if (!drain_busy || drain_hold) fail("drain not busy with errors, or holding");
    end
    @(negedge clk);
    idle();
    if (drain_busy) fail("drain busy after its last event");
    quiet(3);
    expect_occupancy(LENDER, 4, "after the lost identity word");
  endtask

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
    automatic int hold_left[BANKS];
    automatic int pending[NUM_PART];
    automatic int victims[BANKS];
    automatic int part;
    automatic logic ask;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int p = 0; p < NUM_PART; p++) begin
      m_occ[p] = 0;
      m_after_prev[p] = 0;
      m_gained_prev[p] = 0;
      m_lost_prev[p] = 0;
      m_drops_prev[p] = 0;
      m_announced_prev[p] = 0;
      m_min[p] = 0;
      m_max[p] = 20;
    end
    foreach (hold_left[b]) hold_left[b] = 0;
    m_min[SHORT] = SHORT_MIN;
    m_min_prev = m_min;
    m_max_prev = m_max;
    m_min_prev2 = m_min;
    m_max_prev2 = m_max;
    quiet_cycles = 1000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    first_cycle = cyc + 1;
    drop_cases();
    drain_cases();

    random_quotas();
    quiet_cycles = 0;
    for (int n = 0; n < 40000; n++) begin
      @(negedge clk);
      if (n % 2000 == 1999) begin
        random_quotas();
        quiet_cycles = 0;
      end else begin
        quiet_cycles++;
      end

      // A partition gets a drop only while it keeps a sector after every drop
      // still to land and every take charged now. Later takes see the drop.
      foreach (pending[p]) pending[p] = 0;
      for (int b = 0; b < BANKS; b++)
        if (announce_valid[b]) pending[int'(announce_part[b*4+:4])]++;
      foreach (victims[b]) victims[b] = $urandom_range(NUM_PART - 1);

      for (int b = 0; b < BANKS; b++) begin
        charge_valid[b]         <= granted[b] && $urandom_range(3) != 0;
        charge_part[b*4+:4]     <= req_part[b*4+:4];
        charge_victim_valid[b]  <= req_victim_valid[b];
        charge_victim_part[b*4+:4] <= req_victim_part[b*4+:4];
        ask = $urandom_range(3) != 0;
        req_valid[b]            <= ask;
        req_part[b*4+:4]        <= 4'($urandom_range(NUM_PART - 1));
        req_victim_valid[b]     <= 1'($urandom_range(1));
        req_victim_part[b*4+:4] <= 4'(victims[b]);

        // Announced invalidations land a cycle later, one in eight is
        // cancelled. Half of them hit a victim of this cycle, and one in four
        // comes from a bank that also asks for approval. An ECC drop lands
        // only while announce_any has been held since the cycle before.
        drive_drop_valid[b]     <= announce_valid[b] && $urandom_range(7) != 0;
        drive_drop_part[b*4+:4] <= announce_part[b*4+:4];
        part = $urandom_range(1) == 1 ? victims[$urandom_range(BANKS - 1)] :
            $urandom_range(NUM_PART - 1);
        announce_valid[b]       <= 1'b0;
        if ((!ask || $urandom_range(3) == 0) && $urandom_range(1) == 0 &&
            m_occ[part] - pending[part] - m_lost_prev[part] > 0) begin
          announce_valid[b]     <= 1'b1;
          announce_part[b*4+:4] <= 4'(part);
          pending[part]++;
        end
        if (hold_left[b] == 0 && $urandom_range(499) == 0) hold_left[b] = 2 + $urandom_range(8);
        drive_announce_any[b] <= hold_left[b] > 0;
        if (hold_left[b] > 0 && drive_announce_any[b] && !announce_valid[b] &&
            $urandom_range(2) == 0 && m_occ[part] - pending[part] - m_lost_prev[part] > 0) begin
          drive_drop_valid[b]     <= 1'b1;
          drive_drop_part[b*4+:4] <= 4'(part);
          pending[part]++;
        end
        if (hold_left[b] > 0) hold_left[b]--;
      end
    end
    @(posedge clk);
    $display("grants %0d refusals %0d minimum checks %0d maximum checks %0d", grants, refusals,
             min_checks, max_checks);
    $display("refusals for announced drops %0d, for held ECC drops %0d, for a drop of the same bank %0d",
             announce_refusals, held_refusals, same_bank_refusals);
    $display("takes granted while corrected errors were pending %0d", ce_grants);
    if (grants < 1000 || refusals < 1000 || min_checks < 1000 || announce_refusals < 100 ||
        held_refusals < 100 || same_bank_refusals < 100 || ce_grants != 3)
      fail("too few grants, refusals or checks to be a test");
    if (errors == 0) $display("PASS tb_gk_capacity");
    else $display("FAIL tb_gk_capacity: %0d errors", errors);
    $finish;
  end

endmodule
