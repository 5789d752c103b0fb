// ============================================================================
// gk_capacity_chk.sv : capacity unit approval and counter assertions
// ============================================================================
`include "gk_defs.vh"

module gk_capacity_chk #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter BANKS    = `GK_BANKS,
    parameter OCC_W    = `GK_OCC_W,
    parameter DELTA_W  = 5,
    parameter ROOM_W   = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [  NUM_PART*OCC_W-1:0] cfg_min,
    input logic [  NUM_PART*OCC_W-1:0] cfg_max,
    input logic [ NUM_PART*ROOM_W-1:0] room_min,
    input logic [ NUM_PART*ROOM_W-1:0] room_max,
    input logic [           BANKS-1:0] req_valid,
    input logic [BANKS*`GK_PART_W-1:0] req_part,
    input logic [           BANKS-1:0] req_victim_valid,
    input logic [BANKS*`GK_PART_W-1:0] req_victim_part,
    input logic [           BANKS-1:0] grant,
    input logic [           BANKS-1:0] charge_valid,
    input logic [BANKS*`GK_PART_W-1:0] charge_part,
    input logic [           BANKS-1:0] charge_victim_valid,
    input logic [BANKS*`GK_PART_W-1:0] charge_victim_part,
    input logic [           BANKS-1:0] drop_valid,
    input logic [BANKS*`GK_PART_W-1:0] drop_part,
    input logic [           BANKS-1:0] announce_valid,
    input logic [BANKS*`GK_PART_W-1:0] announce_part,
    input logic [           BANKS-1:0] announce_any,
    input logic [  NUM_PART*OCC_W-1:0] occupancy,
    input logic [NUM_PART*DELTA_W-1:0] delta_next
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Margins settle three cycles after reset
  logic [1:0] settle;
  always_ff @(posedge clk) begin
    if (!rst_n) settle <= '0;
    else if (settle != 2'd3) settle <= settle + 2'd1;
  end

  a_grant_requested :
  assert property ((grant & ~req_valid) == '0);

  // A request that replaces its own partition's way changes no count, and
  // only a drop announced by its own bank refuses it
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_grant_own :
    assert property (req_valid[b] && !announce_valid[b] && req_victim_valid[b] &&
                     (req_victim_part[b*`GK_PART_W+:`GK_PART_W] ==
                      req_part[b*`GK_PART_W+:`GK_PART_W]) |-> grant[b]);
  end

  // Drops land one cycle after their announcement, or for an ECC drop while
  // announce_any has been held since the cycle before
  logic [           BANKS-1:0] announce_reg;
  logic [BANKS*`GK_PART_W-1:0] announce_part_reg;
  logic [           BANKS-1:0] announce_any_reg;
  always_ff @(posedge clk) begin
    announce_reg      <= announce_valid;
    announce_part_reg <= announce_part;
    announce_any_reg  <= announce_any;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_announce
    a_announce_refused :
    assert property (announce_valid[b] |-> !grant[b]);
    a_drop_announced :
    assert property (drop_valid[b] |->
                     (announce_reg[b] && (announce_part_reg[b*`GK_PART_W+:`GK_PART_W] ==
                                          drop_part[b*`GK_PART_W+:`GK_PART_W])) ||
                     (announce_any[b] && announce_any_reg[b]));
  end

  // Minimum quotas unchanged since the rooms of this cycle were registered
  logic [NUM_PART*OCC_W-1:0] cfg_min_reg;
  logic [NUM_PART*OCC_W-1:0] cfg_min_reg2;
  always_ff @(posedge clk) begin
    cfg_min_reg  <= cfg_min;
    cfg_min_reg2 <= cfg_min_reg;
  end
  wire min_held = (settle == 2'd3) && (cfg_min == cfg_min_reg) && (cfg_min_reg == cfg_min_reg2);

  // Grants that take from another partition
  logic [BANKS-1:0] taking;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      taking[b] = grant[b] && req_victim_valid[b] &&
          (req_victim_part[b*`GK_PART_W+:`GK_PART_W] != req_part[b*`GK_PART_W+:`GK_PART_W]);
    end
  end

  a_take_held :
  assert property (announce_any != '0 |-> taking == '0);

  function automatic longint taken_from(int part);
    longint count = 0;
    for (int b = 0; b < BANKS; b++) begin
      if (taking[b] && int'(req_victim_part[b*`GK_PART_W+:`GK_PART_W]) == part) count++;
    end
    return count;
  endfunction

  function automatic longint announced_for(int part);
    longint count = 0;
    for (int b = 0; b < BANKS; b++) begin
      if (announce_valid[b] && int'(announce_part[b*`GK_PART_W+:`GK_PART_W]) == part) count++;
    end
    return count;
  endfunction

  // Without charges or drops nothing moves
  a_occupancy_still :
  assert property ((charge_valid == '0) && (drop_valid == '0) |-> delta_next == '0);

  // Victim-choice margins follow the occupancy after the last cycle's
  // charges, against quotas held for two cycles
  function automatic int clip_room(longint value);
    longint cap = (longint'(1) << (ROOM_W - 1)) - 1;
    return int'((value > cap) ? cap : (value < -cap) ? -cap : value);
  endfunction

  // Shadow counts kept from the charge and drop events alone
  function automatic longint change_of(int part);
    longint change = 0;
    for (int b = 0; b < BANKS; b++) begin
      if (charge_valid[b] && int'(charge_part[b*`GK_PART_W+:`GK_PART_W]) == part) change++;
      if (charge_valid[b] && charge_victim_valid[b] &&
          int'(charge_victim_part[b*`GK_PART_W+:`GK_PART_W]) == part)
        change--;
      if (drop_valid[b] && int'(drop_part[b*`GK_PART_W+:`GK_PART_W]) == part) change--;
    end
    return change;
  endfunction

  localparam longint OCC_LIMIT = (longint'(1) << OCC_W) - 1;

  for (genvar p = 0; p < NUM_PART; p++) begin : g_part
    longint shadow;
    always_ff @(posedge clk) begin
      if (!rst_n) shadow <= 0;
      else shadow <= shadow + change_of(p);
    end

    a_occupancy_shadow :
    assert property (longint'(occupancy[p*OCC_W+:OCC_W]) == shadow);

    // A count never goes below zero or past the counter
    a_occupancy_floor :
    assert property (shadow + change_of(p) >= 0);
    a_occupancy_ceiling :
    assert property (shadow + change_of(p) <= OCC_LIMIT);

    longint after_reg;
    always_ff @(posedge clk)
      after_reg <= longint'(occupancy[p*OCC_W+:OCC_W]) +
          longint'(signed'(delta_next[p*DELTA_W+:DELTA_W]));

    // A partition keeps its minimum after every take of this cycle, every
    // drop landing now and every drop announced now
    longint taken;
    longint left;
    always_comb begin
      taken = taken_from(p);
      left  = longint'(occupancy[p*OCC_W+:OCC_W]) + change_of(p) - announced_for(p) - taken;
    end

    a_take_floor :
    assert property (min_held && (taken != 0) |-> left >= longint'(cfg_min[p*OCC_W+:OCC_W]));

    a_room_min :
    assert property ((settle == 2'd3) && $stable(
        cfg_min
    ) && $past(
        $stable(cfg_min)
    ) |-> int'(signed'(room_min[p*ROOM_W+:ROOM_W])) == clip_room(
        after_reg - longint'(cfg_min[p*OCC_W+:OCC_W])
    ));
    a_room_max :
    assert property ((settle == 2'd3) && $stable(
        cfg_max
    ) && $past(
        $stable(cfg_max)
    ) |-> int'(signed'(room_max[p*ROOM_W+:ROOM_W])) == clip_room(
        longint'(cfg_max[p*OCC_W+:OCC_W]) - after_reg
    ));
  end

endmodule

bind gk_capacity gk_capacity_chk #(
    .NUM_PART(NUM_PART),
    .BANKS   (BANKS),
    .OCC_W   (OCC_W),
    .DELTA_W (DELTA_W),
    .ROOM_W  (ROOM_W)
) u_capacity_chk (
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
    .occupancy          (occupancy),
    .delta_next         (delta_next)
);
