// ============================================================================
// gk_capacity.v : partition occupancy counters and victim approval
// ============================================================================
`include "gk_defs.vh"

module gk_capacity #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter BANKS    = `GK_BANKS,
    parameter OCC_W    = `GK_OCC_W,
    parameter ROOM_W   = 3
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [NUM_PART*OCC_W-1:0] cfg_min,
    input wire [NUM_PART*OCC_W-1:0] cfg_max,

    // ------------------------------------------------------------------------
    // Margins for victim choice (registered, signed, clipped)
    // ------------------------------------------------------------------------
    output wire [NUM_PART*ROOM_W-1:0] room_min,
    output wire [NUM_PART*ROOM_W-1:0] room_max,

    // ------------------------------------------------------------------------
    // Approval requests registered in the tag banks (T5)
    // ------------------------------------------------------------------------
    input  wire [           BANKS-1:0] req_valid,
    input  wire [BANKS*`GK_PART_W-1:0] req_part,
    input  wire [           BANKS-1:0] req_victim_valid,
    input  wire [BANKS*`GK_PART_W-1:0] req_victim_part,
    output wire [           BANKS-1:0] grant,

    // ------------------------------------------------------------------------
    // Approvals used, registered in the tag banks (T6)
    // ------------------------------------------------------------------------
    input wire [           BANKS-1:0] charge_valid,
    input wire [BANKS*`GK_PART_W-1:0] charge_part,
    input wire [           BANKS-1:0] charge_victim_valid,
    input wire [BANKS*`GK_PART_W-1:0] charge_victim_part,

    // ------------------------------------------------------------------------
    // Sectors released by maintenance or errors
    // ------------------------------------------------------------------------
    input wire [           BANKS-1:0] drop_valid,
    input wire [BANKS*`GK_PART_W-1:0] drop_part,

    // ------------------------------------------------------------------------
    // Drops decided at T5, landing on drop_valid a cycle later or, for any
    // partition, while announce_any is held
    // ------------------------------------------------------------------------
    input wire [           BANKS-1:0] announce_valid,
    input wire [BANKS*`GK_PART_W-1:0] announce_part,
    input wire [           BANKS-1:0] announce_any,

    // ------------------------------------------------------------------------
    // Occupancy
    // ------------------------------------------------------------------------
    output wire [NUM_PART*OCC_W-1:0] occupancy
);

  // ==========================================================================
  // Approval rule
  // ==========================================================================
  // Banks are taken in rotating order. A request that takes no sector from
  // another partition (its victim is its own) is always granted. Otherwise
  // it is granted when the requester's room below its maximum exceeds the
  // number of earlier banks in the order that ask to gain for the same
  // requester, and its victim's room above its minimum exceeds the number
  // of earlier banks that ask to take from the same partition plus the
  // drops of that partition announced by any bank. Requests are counted
  // whether or not they are granted, so no grant depends on another grant
  // of its cycle. The rooms are registered and already count every grant
  // and every announced drop of the last cycle as used, because those land
  // only now. While any bank holds announce_any no take is granted, because
  // an ECC drop may land for a partition that the unit cannot know yet.
  //
  // A request from a bank that announces a drop in the same cycle is
  // refused and not counted. Each bank then adds at most one to a count, so
  // the counts stay below BANKS for a request and at most BANKS for the
  // next rooms.
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam COUNT_W = BANK_W + 1;
  localparam DELTA_W = BANK_W + 3;
  localparam MARGIN_W = BANK_W + 5;
  localparam SUM_W = MARGIN_W + 1;
  localparam [BANK_W:0] LAST_BANK_WIDE = BANKS - 1;
  localparam [BANK_W-1:0] LAST_BANK = LAST_BANK_WIDE[BANK_W-1:0];
  localparam [OCC_W+1:0] HELD_CAP = 6 * BANKS;
  localparam [OCC_W+1:0] HELD_FLOOR = ~HELD_CAP + 1'b1;
  localparam [SUM_W-1:0] ROOM_CAP = (1 << (ROOM_W - 1)) - 1;
  localparam [SUM_W-1:0] ROOM_FLOOR = ~ROOM_CAP + 1'b1;

  // ==========================================================================
  // Registered state
  // ==========================================================================
  // The held margins are registered from the occupancy one cycle early and
  // clipped to 6 * BANKS. The change of the last cycle, this cycle's charges
  // and drops and this cycle's grants and announced drops correct them by at
  // most 5 * BANKS.
  // Each grant room is kept as a thermometer, bit k set when the room
  // exceeds k.
  reg [NUM_PART*OCC_W-1:0] occupancy_reg;
  reg [NUM_PART*DELTA_W-1:0] delta_reg;
  reg [NUM_PART*MARGIN_W-1:0] above_min_reg;
  reg [NUM_PART*MARGIN_W-1:0] below_max_reg;
  reg [NUM_PART*BANKS-1:0] gain_room_reg;
  reg [NUM_PART*BANKS-1:0] loss_room_reg;
  reg [NUM_PART*ROOM_W-1:0] room_min_reg;
  reg [NUM_PART*ROOM_W-1:0] room_max_reg;
  reg [BANKS*BANKS-1:0] before_reg;
  reg [BANK_W-1:0] start_reg;

  // ==========================================================================
  // Change of this cycle
  // ==========================================================================
  reg [NUM_PART*DELTA_W-1:0] delta_next;
  reg [DELTA_W-1:0] change;

  integer p;
  integer b;
  integer c;
  always @(*) begin
    for (p = 0; p < NUM_PART; p = p + 1) begin
      change = {DELTA_W{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        if (charge_valid[b] && (charge_part[b*`GK_PART_W+:`GK_PART_W] == p[`GK_PART_W-1:0])) begin
          change = change + 1'b1;
        end
        if (charge_valid[b] && charge_victim_valid[b] &&
            (charge_victim_part[b*`GK_PART_W+:`GK_PART_W] == p[`GK_PART_W-1:0])) begin
          change = change - 1'b1;
        end
        if (drop_valid[b] && (drop_part[b*`GK_PART_W+:`GK_PART_W] == p[`GK_PART_W-1:0])) begin
          change = change - 1'b1;
        end
      end
      delta_next[p*DELTA_W+:DELTA_W] = change;
    end
  end

  // ==========================================================================
  // Parallel approval
  // ==========================================================================
  // before_reg[c*BANKS+b] is set when bank c comes ahead of bank b in this
  // cycle's order
  reg [BANKS-1:0] gains;
  reg [BANKS-1:0] takes;
  reg [BANKS-1:0] grant_all;
  reg [BANK_W-1:0] gain_ahead;
  reg [BANK_W-1:0] take_ahead;
  reg [BANKS-1:0] gain_room;
  reg [BANKS-1:0] loss_room;
  reg [`GK_PART_W-1:0] requester;
  reg [`GK_PART_W-1:0] victim;
  reg max_ok;
  reg min_ok;

  wire held = |announce_any;
  wire [BANKS-1:0] asking = req_valid & ~announce_valid;

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      gains[b] = asking[b] &&
          !(req_victim_valid[b] &&
            (req_victim_part[b*`GK_PART_W+:`GK_PART_W] == req_part[b*`GK_PART_W+:`GK_PART_W]));
      takes[b] = gains[b] && req_victim_valid[b];
    end

    for (b = 0; b < BANKS; b = b + 1) begin
      requester  = req_part[b*`GK_PART_W+:`GK_PART_W];
      victim     = req_victim_part[b*`GK_PART_W+:`GK_PART_W];

      gain_ahead = {BANK_W{1'b0}};
      take_ahead = {BANK_W{1'b0}};
      for (c = 0; c < BANKS; c = c + 1) begin
        if (before_reg[c*BANKS+b] && gains[c] &&
            (req_part[c*`GK_PART_W+:`GK_PART_W] == requester)) begin
          gain_ahead = gain_ahead + 1'b1;
        end
        if (before_reg[c*BANKS+b] && takes[c] &&
            (req_victim_part[c*`GK_PART_W+:`GK_PART_W] == victim)) begin
          take_ahead = take_ahead + 1'b1;
        end
        if (announce_valid[c] && (announce_part[c*`GK_PART_W+:`GK_PART_W] == victim)) begin
          take_ahead = take_ahead + 1'b1;
        end
      end

      gain_room = {BANKS{1'b0}};
      loss_room = {BANKS{1'b0}};
      for (p = 0; p < NUM_PART; p = p + 1) begin
        if (requester == p[`GK_PART_W-1:0]) begin
          gain_room = gain_room_reg[p*BANKS+:BANKS];
        end
        if (victim == p[`GK_PART_W-1:0]) begin
          loss_room = loss_room_reg[p*BANKS+:BANKS] & {BANKS{!held}};
        end
      end

      max_ok       = !gains[b] || gain_room[gain_ahead];
      min_ok       = !takes[b] || loss_room[take_ahead];
      grant_all[b] = asking[b] && max_ok && min_ok;
    end
  end

  assign grant = grant_all;

  // ==========================================================================
  // Margins after every charge so far
  // ==========================================================================
  function [SUM_W-1:0] widen_delta;
    input [DELTA_W-1:0] delta;
    begin
      widen_delta = {{(SUM_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
    end
  endfunction

  function [SUM_W-1:0] widen_margin;
    input [MARGIN_W-1:0] margin;
    begin
      widen_margin = {margin[MARGIN_W-1], margin};
    end
  endfunction

  function [ROOM_W-1:0] room_margin;
    input [SUM_W-1:0] margin;
    begin
      if (!margin[SUM_W-1] && (margin > ROOM_CAP)) begin
        room_margin = ROOM_CAP[ROOM_W-1:0];
      end else if (margin[SUM_W-1] && (margin < ROOM_FLOOR)) begin
        room_margin = ~ROOM_CAP[ROOM_W-1:0] + 1'b1;
      end else begin
        room_margin = margin[ROOM_W-1:0];
      end
    end
  endfunction

  // Bit k is set when the signed margin less used exceeds k. The margin is
  // compared with constants only, and used selects among the results.
  function [BANKS-1:0] thermometer;
    input [SUM_W-1:0] margin;
    input [COUNT_W-1:0] used;
    integer j;
    integer k;
    reg [2*BANKS-1:0] exceeds;
    reg [COUNT_W-1:0] at;
    begin
      for (j = 0; j < 2 * BANKS; j = j + 1) begin
        exceeds[j] = !margin[SUM_W-1] && (margin > j[SUM_W-1:0]);
      end
      thermometer = {BANKS{1'b0}};
      for (k = 0; k < BANKS; k = k + 1) begin
        at = k[COUNT_W-1:0] + used;
        thermometer[k] = exceeds[at];
      end
    end
  endfunction

  reg [NUM_PART*SUM_W-1:0] margin_min;
  reg [NUM_PART*SUM_W-1:0] margin_max;
  reg [NUM_PART*BANKS-1:0] gain_room_next;
  reg [NUM_PART*BANKS-1:0] loss_room_next;
  reg [SUM_W-1:0] moved;
  reg [COUNT_W-1:0] gained;
  reg [COUNT_W-1:0] lost;

  always @(*) begin
    for (p = 0; p < NUM_PART; p = p + 1) begin
      moved = widen_delta(delta_reg[p*DELTA_W+:DELTA_W]) +
          widen_delta(delta_next[p*DELTA_W+:DELTA_W]);
      margin_min[p*SUM_W+:SUM_W] = widen_margin(above_min_reg[p*MARGIN_W+:MARGIN_W]) + moved;
      margin_max[p*SUM_W+:SUM_W] = widen_margin(below_max_reg[p*MARGIN_W+:MARGIN_W]) - moved;

      gained = {COUNT_W{1'b0}};
      lost = {COUNT_W{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        if (grant_all[b] && gains[b] && (req_part[b*`GK_PART_W+:`GK_PART_W] == p[`GK_PART_W-1:0]))
        begin
          gained = gained + 1'b1;
        end
        if (grant_all[b] && takes[b] &&
            (req_victim_part[b*`GK_PART_W+:`GK_PART_W] == p[`GK_PART_W-1:0])) begin
          lost = lost + 1'b1;
        end
        if (announce_valid[b] && (announce_part[b*`GK_PART_W+:`GK_PART_W] == p[`GK_PART_W-1:0]))
        begin
          lost = lost + 1'b1;
        end
      end
      gain_room_next[p*BANKS+:BANKS] = thermometer(margin_max[p*SUM_W+:SUM_W], gained);
      loss_room_next[p*BANKS+:BANKS] = thermometer(margin_min[p*SUM_W+:SUM_W], lost);
    end
  end

  // Order of the next cycle. The ranks wrap at BANKS, which is a power of two.
  function [BANKS*BANKS-1:0] order;
    input [BANK_W-1:0] first;
    integer i;
    integer j;
    reg [BANK_W-1:0] rank_i;
    reg [BANK_W-1:0] rank_j;
    begin
      order = {BANKS * BANKS{1'b0}};
      for (i = 0; i < BANKS; i = i + 1) begin
        for (j = 0; j < BANKS; j = j + 1) begin
          rank_i = i[BANK_W-1:0] - first;
          rank_j = j[BANK_W-1:0] - first;
          order[j*BANKS+i] = rank_j < rank_i;
        end
      end
    end
  endfunction

  localparam [BANKS*BANKS-1:0] FIRST_ORDER = order({BANK_W{1'b0}});

  wire [BANK_W-1:0] start_next = (start_reg == LAST_BANK) ? {BANK_W{1'b0}} : start_reg + 1'b1;
  wire [BANKS*BANKS-1:0] before_next = order(start_next);

  // ==========================================================================
  // Counters and next margins
  // ==========================================================================
  // occupancy_now includes every charge and drop before this cycle
  function [MARGIN_W-1:0] held_margin;
    input [OCC_W+1:0] difference;
    begin
      if (!difference[OCC_W+1] && (difference > HELD_CAP)) begin
        held_margin = HELD_CAP[MARGIN_W-1:0];
      end else if (difference[OCC_W+1] && (difference < HELD_FLOOR)) begin
        held_margin = ~HELD_CAP[MARGIN_W-1:0] + 1'b1;
      end else begin
        held_margin = difference[MARGIN_W-1:0];
      end
    end
  endfunction

  reg [NUM_PART*OCC_W-1:0] occupancy_now;

  always @(*) begin
    for (p = 0; p < NUM_PART; p = p + 1) begin
      occupancy_now[p*OCC_W+:OCC_W] = occupancy_reg[p*OCC_W+:OCC_W] +
          {{(OCC_W - DELTA_W) {delta_reg[p*DELTA_W+DELTA_W-1]}}, delta_reg[p*DELTA_W+:DELTA_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy_reg <= {NUM_PART * OCC_W{1'b0}};
      delta_reg     <= {NUM_PART * DELTA_W{1'b0}};
      above_min_reg <= {NUM_PART * MARGIN_W{1'b0}};
      below_max_reg <= {NUM_PART * MARGIN_W{1'b0}};
      gain_room_reg <= {NUM_PART * BANKS{1'b0}};
      loss_room_reg <= {NUM_PART * BANKS{1'b0}};
      room_min_reg  <= {NUM_PART * ROOM_W{1'b0}};
      room_max_reg  <= {NUM_PART * ROOM_W{1'b0}};
      before_reg    <= FIRST_ORDER;
      start_reg     <= {BANK_W{1'b0}};
    end else begin
      occupancy_reg <= occupancy_now;
      delta_reg     <= delta_next;
      for (p = 0; p < NUM_PART; p = p + 1) begin
        above_min_reg[p*MARGIN_W+:MARGIN_W] <= held_margin(
            {2'b00, occupancy_now[p*OCC_W+:OCC_W]} - {2'b00, cfg_min[p*OCC_W+:OCC_W]}
        );
        below_max_reg[p*MARGIN_W+:MARGIN_W] <= held_margin(
            {2'b00, cfg_max[p*OCC_W+:OCC_W]} - {2'b00, occupancy_now[p*OCC_W+:OCC_W]}
        );
        room_min_reg[p*ROOM_W+:ROOM_W] <= room_margin(margin_min[p*SUM_W+:SUM_W]);
        room_max_reg[p*ROOM_W+:ROOM_W] <= room_margin(margin_max[p*SUM_W+:SUM_W]);
      end
      gain_room_reg <= gain_room_next;
      loss_room_reg <= loss_room_next;
      before_reg    <= before_next;
      start_reg     <= start_next;
    end
  end

  assign room_min  = room_min_reg;
  assign room_max  = room_max_reg;
  assign occupancy = occupancy_now;

endmodule
