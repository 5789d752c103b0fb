// ============================================================================
// gk_tag_err_drain.v : tag ECC events reported one per cycle
// ============================================================================
`include "gk_defs.vh"

module gk_tag_err_drain #(
    parameter SET_W = `GK_SET_W,
    parameter WAYS  = `GK_WAYS,
    parameter WAY_W = `GK_WAY_W
) (
    input wire clk,
    input wire rst_n,

    input  wire               early_valid,
    input  wire [   WAYS-1:0] early_id_lost,
    input  wire [   WAYS-1:0] early_counted,
    input  wire               load_valid,
    input  wire [  SET_W-1:0] load_set,
    input  wire [15*WAYS+1:0] load_errors,
    output wire               busy,
    output wire               drop_ahead,

    output wire                      err_valid,
    output reg  [`GK_ERR_KIND_W-1:0] err_kind,
    output wire [         SET_W-1:0] err_set,
    output reg  [         WAY_W-1:0] err_way,
    output wire                      drop_valid,
    output wire [    `GK_PART_W-1:0] drop_part,
    output wire                      vsub_loss,
    output wire [    `GK_PART_W-1:0] vsub_loss_part,
    output wire [       `GK_SUB_W:0] vsub_loss_count
);

  // ==========================================================================
  // Error kinds (the TYPE field of the error log, 0 for a corrected codeword)
  // ==========================================================================
  localparam [`GK_ERR_KIND_W-1:0] ERR_CORRECTED = 3'd0;
  localparam [`GK_ERR_KIND_W-1:0] ERR_ID_CLEAN = 3'd1;
  localparam [`GK_ERR_KIND_W-1:0] ERR_ID_DIRTY = 3'd2;
  localparam [`GK_ERR_KIND_W-1:0] ERR_STATE = 3'd3;
  localparam [`GK_ERR_KIND_W-1:0] ERR_BOTH = 3'd4;
  localparam [`GK_ERR_KIND_W-1:0] ERR_FLAG = 3'd5;

  // ==========================================================================
  // Pending events
  // ==========================================================================
  // Event bits: corrected identity per way, corrected state per way,
  // uncorrectable per way, corrected flag, uncorrectable flag.
  localparam EVENTS = 4 * WAYS;
  localparam EVENT_W = WAY_W + 2;

  wire [              WAYS-1:0] load_id_single = load_errors[0+:WAYS];
  wire [              WAYS-1:0] load_st_single = load_errors[WAYS+:WAYS];
  wire [              WAYS-1:0] load_id_double = load_errors[2*WAYS+:WAYS];
  wire [              WAYS-1:0] load_st_double = load_errors[3*WAYS+:WAYS];
  wire                          load_flag_single = load_errors[4*WAYS];
  wire                          load_flag_double = load_errors[4*WAYS+1];

  reg  [            EVENTS-1:0] pending_reg;
  reg  [             SET_W-1:0] set_reg;
  reg  [              WAYS-1:0] id_double_reg;
  reg  [              WAYS-1:0] st_double_reg;
  reg  [              WAYS-1:0] dirty_reg;
  reg  [              WAYS-1:0] counted_reg;
  reg  [   WAYS*`GK_PART_W-1:0] owner_reg;
  reg  [WAYS*(`GK_SUB_W+1)-1:0] count_reg;

  wire                          event_found;
  wire [           EVENT_W-1:0] event_index;

  gk_prio_enc #(
      .N    (EVENTS),
      .IDX_W(EVENT_W)
  ) u_next (
      .in   (pending_reg),
      .valid(event_found),
      .idx  (event_index)
  );

  wire [1:0] event_group = event_index[WAY_W+:2];
  wire [WAY_W-1:0] event_way = event_index[WAY_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {EVENTS{1'b0}};
    end else if (load_valid) begin
      pending_reg <= {
        {(WAYS - 2) {1'b0}},
        load_flag_double,
        load_flag_single,
        load_id_double | load_st_double,
        load_st_single,
        load_id_single
      };
    end else if (event_found) begin
      pending_reg[event_index] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_valid) begin
      set_reg       <= load_set;
      id_double_reg <= load_id_double;
      st_double_reg <= load_st_double;
      dirty_reg     <= load_errors[4*WAYS+2+:WAYS];
      counted_reg   <= load_errors[5*WAYS+2+:WAYS];
      owner_reg     <= load_errors[6*WAYS+2+:WAYS*`GK_PART_W];
      count_reg     <= load_errors[10*WAYS+2+:WAYS*(`GK_SUB_W+1)];
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================
  wire lost_id = (event_group == 2'd2) && id_double_reg[event_way];

  always @(*) begin
    err_way  = event_way;
    err_kind = ERR_CORRECTED;
    case (event_group)
      2'd2: begin
        if (id_double_reg[event_way] && st_double_reg[event_way]) begin
          err_kind = ERR_BOTH;
        end else if (id_double_reg[event_way]) begin
          err_kind = dirty_reg[event_way] ? ERR_ID_DIRTY : ERR_ID_CLEAN;
        end else begin
          err_kind = ERR_STATE;
        end
      end
      2'd3: begin
        err_way  = {WAY_W{1'b0}};
        err_kind = event_way[0] ? ERR_FLAG : ERR_CORRECTED;
      end
      default: begin
        err_kind = ERR_CORRECTED;
      end
    endcase
  end

  assign busy       = |pending_reg;
  assign err_valid  = event_found;
  assign err_set    = set_reg;

  // A way that was counted and is invalidated leaves the occupancy count of
  // the partition that the surviving word names
  assign drop_valid = event_found && lost_id && counted_reg[event_way];
  assign drop_part  = owner_reg[event_way*`GK_PART_W+:`GK_PART_W];

  // A way that is invalidated or poisoned whole loses its valid subsectors
  wire lost_way = event_found && (event_group == 2'd2);
  assign vsub_loss       = lost_way && (count_reg[event_way*(`GK_SUB_W+1)+:`GK_SUB_W+1] != 0);
  assign vsub_loss_part  = owner_reg[event_way*`GK_PART_W+:`GK_PART_W];
  assign vsub_loss_count = count_reg[event_way*(`GK_SUB_W+1)+:`GK_SUB_W+1];

  // ==========================================================================
  // Drops still to land
  // ==========================================================================
  // Only a counted way with a lost identity word drops a sector. The flag
  // covers the T5 decision, the load and every pending drop, including the
  // cycle in which the last one is reported.
  wire [WAYS-1:0] early_drops = early_id_lost & early_counted;
  wire [WAYS-1:0] load_drops = load_id_double & load_errors[5*WAYS+2+:WAYS];
  wire [WAYS-1:0] pending_drops = pending_reg[2*WAYS+:WAYS] & id_double_reg & counted_reg;

  assign drop_ahead = (early_valid && (|early_drops)) || (load_valid && (|load_drops)) ||
      (|pending_drops);

endmodule
