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
    // Occupancy
    // ------------------------------------------------------------------------
    output wire [NUM_PART*OCC_W-1:0] occupancy
);

  // ==========================================================================
  // Approval rule
  // ==========================================================================
  // Banks are taken in rotating order. A request is granted when
  //   - its victim belongs to the requester, or the requester stays at or
  //     below its maximum after this grant, and
  //   - it has no valid victim, or the victim belongs to the requester, or
  //     the victim's partition stays at or above its minimum.
  // Every request and grant comes from a register. A grant is charged a
  // cycle later, when the bank reports that it used it, so a grant given
  // earlier in the same cycle is counted against a later request only in
  // the direction that narrows its margin. The chain needs the margins only
  // up to BANKS and compares no counter-wide number.
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam NET_W = BANK_W + 1;
  localparam DELTA_W = BANK_W + 3;
  localparam MARGIN_W = BANK_W + 4;
  localparam SUM_W = MARGIN_W + 1;
  localparam [BANK_W:0] BANK_COUNT = BANKS;
  localparam [BANK_W:0] LAST_BANK_WIDE = BANKS - 1;
  localparam [BANK_W-1:0] LAST_BANK = LAST_BANK_WIDE[BANK_W-1:0];
  localparam [OCC_W+1:0] HELD_CAP = 5 * BANKS;
  localparam [SUM_W-1:0] CHAIN_CAP = BANKS;
  localparam [SUM_W-1:0] ROOM_CAP = (1 << (ROOM_W - 1)) - 1;

  // ==========================================================================
  // Registered state
  // ==========================================================================
  // The margins are registered one cycle early, clipped to 5 * BANKS, and
  // corrected by the change of the last cycle and of this one, at most
  // 4 * BANKS between them. Changes reach the wide counters a cycle later.
  reg [NUM_PART*OCC_W-1:0] occupancy_reg;
  reg [NUM_PART*DELTA_W-1:0] delta_reg;
  reg [NUM_PART*MARGIN_W-1:0] above_min_reg;
  reg [NUM_PART*MARGIN_W-1:0] below_max_reg;
  reg [NUM_PART*ROOM_W-1:0] room_min_reg;
  reg [NUM_PART*ROOM_W-1:0] room_max_reg;
  reg [BANK_W-1:0] start_reg;

  // ==========================================================================
  // Change of this cycle
  // ==========================================================================
  reg [NUM_PART*DELTA_W-1:0] delta_next;
  reg [DELTA_W-1:0] change;

  integer p;
  integer b;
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

  // Chain margins run from 0 to BANKS, because a margin at or below zero
  // refuses as surely as any smaller one
  function [NET_W-1:0] chain_margin;
    input [SUM_W-1:0] margin;
    begin
      if (margin[SUM_W-1]) begin
        chain_margin = {NET_W{1'b0}};
      end else if (margin > CHAIN_CAP) begin
        chain_margin = CHAIN_CAP[NET_W-1:0];
      end else begin
        chain_margin = margin[NET_W-1:0];
      end
    end
  endfunction

  function [ROOM_W-1:0] room_margin;
    input [SUM_W-1:0] margin;
    begin
      if (!margin[SUM_W-1] && (margin > ROOM_CAP)) begin
        room_margin = ROOM_CAP[ROOM_W-1:0];
      end else if (margin[SUM_W-1] && (~margin + 1'b1 > ROOM_CAP)) begin
        room_margin = ~ROOM_CAP[ROOM_W-1:0] + 1'b1;
      end else begin
        room_margin = margin[ROOM_W-1:0];
      end
    end
  endfunction

  reg [NUM_PART*SUM_W-1:0] margin_min;
  reg [NUM_PART*SUM_W-1:0] margin_max;
  reg [NUM_PART*NET_W-1:0] chain_min;
  reg [NUM_PART*NET_W-1:0] chain_max;
  reg [SUM_W-1:0] moved;

  always @(*) begin
    for (p = 0; p < NUM_PART; p = p + 1) begin
      moved = widen_delta(delta_reg[p*DELTA_W+:DELTA_W]) +
          widen_delta(delta_next[p*DELTA_W+:DELTA_W]);
      margin_min[p*SUM_W+:SUM_W] = widen_margin(above_min_reg[p*MARGIN_W+:MARGIN_W]) + moved;
      margin_max[p*SUM_W+:SUM_W] = widen_margin(below_max_reg[p*MARGIN_W+:MARGIN_W]) - moved;
      chain_min[p*NET_W+:NET_W] = chain_margin(margin_min[p*SUM_W+:SUM_W]);
      chain_max[p*NET_W+:NET_W] = chain_margin(margin_max[p*SUM_W+:SUM_W]);
    end
  end

  // ==========================================================================
  // Approval chain
  // ==========================================================================
  reg [BANKS-1:0] grant_chain;
  reg [NUM_PART*NET_W-1:0] gained;
  reg [NUM_PART*NET_W-1:0] lost;
  reg [BANK_W:0] position;
  reg [BANK_W-1:0] bank;
  reg [`GK_PART_W-1:0] requester;
  reg [`GK_PART_W-1:0] victim;
  reg own_victim;
  reg max_ok;
  reg min_ok;
  reg [NET_W:0] requester_need;
  reg [NET_W:0] victim_need;
  reg [NET_W:0] requester_room;
  reg [NET_W:0] victim_room;

  integer k;
  always @(*) begin
    gained      = {NUM_PART * NET_W{1'b0}};
    lost        = {NUM_PART * NET_W{1'b0}};
    grant_chain = {BANKS{1'b0}};
    for (k = 0; k < BANKS; k = k + 1) begin
      position = {1'b0, start_reg} + k[BANK_W:0];
      if (position >= BANK_COUNT) begin
        position = position - BANK_COUNT;
      end
      bank           = position[BANK_W-1:0];
      requester      = req_part[bank*`GK_PART_W+:`GK_PART_W];
      victim         = req_victim_part[bank*`GK_PART_W+:`GK_PART_W];
      own_victim     = req_victim_valid[bank] && (victim == requester);

      requester_need = {(NET_W + 1) {1'b0}};
      victim_need    = {(NET_W + 1) {1'b0}};
      requester_room = {(NET_W + 1) {1'b0}};
      victim_room    = {(NET_W + 1) {1'b0}};
      for (p = 0; p < NUM_PART; p = p + 1) begin
        if (requester == p[`GK_PART_W-1:0]) begin
          requester_need = {1'b0, gained[p*NET_W+:NET_W]} + 1'b1;
          requester_room = {1'b0, chain_max[p*NET_W+:NET_W]};
        end
        if (victim == p[`GK_PART_W-1:0]) begin
          victim_need = {1'b0, lost[p*NET_W+:NET_W]} + 1'b1;
          victim_room = {1'b0, chain_min[p*NET_W+:NET_W]};
        end
      end

      max_ok = own_victim || (requester_need <= requester_room);
      min_ok = !req_victim_valid[bank] || own_victim || (victim_need <= victim_room);
      grant_chain[bank] = req_valid[bank] && max_ok && min_ok;

      if (grant_chain[bank] && !own_victim) begin
        for (p = 0; p < NUM_PART; p = p + 1) begin
          if (requester == p[`GK_PART_W-1:0]) begin
            gained[p*NET_W+:NET_W] = gained[p*NET_W+:NET_W] + 1'b1;
          end
          if (req_victim_valid[bank] && (victim == p[`GK_PART_W-1:0])) begin
            lost[p*NET_W+:NET_W] = lost[p*NET_W+:NET_W] + 1'b1;
          end
        end
      end
    end
  end

  assign grant = grant_chain;

  // ==========================================================================
  // Counters and next margins
  // ==========================================================================
  // occupancy_now includes every charge and drop before this cycle. It
  // saturates rather than wraps if an error drop meets an empty count.
  function [MARGIN_W-1:0] held_margin;
    input [OCC_W+1:0] difference;
    begin
      if (!difference[OCC_W+1] && (difference > HELD_CAP)) begin
        held_margin = HELD_CAP[MARGIN_W-1:0];
      end else if (difference[OCC_W+1] && (~difference + 1'b1 > HELD_CAP)) begin
        held_margin = ~HELD_CAP[MARGIN_W-1:0] + 1'b1;
      end else begin
        held_margin = difference[MARGIN_W-1:0];
      end
    end
  endfunction

  reg [NUM_PART*OCC_W-1:0] occupancy_now;
  reg [OCC_W+1:0] sum;

  always @(*) begin
    for (p = 0; p < NUM_PART; p = p + 1) begin
      sum = {2'b00, occupancy_reg[p*OCC_W+:OCC_W]} +
          {{(OCC_W + 2 - DELTA_W) {delta_reg[p*DELTA_W+DELTA_W-1]}}, delta_reg[p*DELTA_W+:DELTA_W]};
      if (sum[OCC_W+1]) begin
        occupancy_now[p*OCC_W+:OCC_W] = {OCC_W{1'b0}};
      end else if (sum[OCC_W]) begin
        occupancy_now[p*OCC_W+:OCC_W] = {OCC_W{1'b1}};
      end else begin
        occupancy_now[p*OCC_W+:OCC_W] = sum[OCC_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy_reg <= {NUM_PART * OCC_W{1'b0}};
      delta_reg     <= {NUM_PART * DELTA_W{1'b0}};
      above_min_reg <= {NUM_PART * MARGIN_W{1'b0}};
      below_max_reg <= {NUM_PART * MARGIN_W{1'b0}};
      room_min_reg  <= {NUM_PART * ROOM_W{1'b0}};
      room_max_reg  <= {NUM_PART * ROOM_W{1'b0}};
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
      start_reg <= (start_reg == LAST_BANK) ? {BANK_W{1'b0}} : start_reg + 1'b1;
    end
  end

  assign room_min  = room_min_reg;
  assign room_max  = room_max_reg;
  assign occupancy = occupancy_now;

endmodule
