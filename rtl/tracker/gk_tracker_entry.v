// ============================================================================
// gk_tracker_entry.v : tracker entry state, chain links and sector
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_entry #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter ENTRY_W = `GK_TRK_W,
    parameter SET_W   = `GK_SET_W,
    parameter BANKS   = `GK_BANKS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Allocation from the slave ports
    // ------------------------------------------------------------------------
    input wire [             NUM_SP-1:0] alloc_sel,
    input wire [NUM_SP*`GK_SECTOR_W-1:0] alloc_sector,
    input wire [  NUM_SP*`GK_PART_W-1:0] alloc_part,

    // ------------------------------------------------------------------------
    // Events naming this entry
    // ------------------------------------------------------------------------
    input wire issue_sel,
    input wire apply_sel,
    input wire link_sel,
    input wire wake_sel,
    input wire rlink_sel,
    input wire done_sel,

    // ------------------------------------------------------------------------
    // Registered decisions, per bank
    // ------------------------------------------------------------------------
    input wire [  BANKS*ENTRY_W-1:0] apply_entry,
    input wire [BANKS*`GK_DEC_W-1:0] apply_kind,
    input wire [BANKS*`GK_RPL_W-1:0] apply_reason,
    input wire [          BANKS-1:0] apply_found,
    input wire [          BANKS-1:0] apply_recent,

    // ------------------------------------------------------------------------
    // Sector search, per bank
    // ------------------------------------------------------------------------
    input wire [             BANKS-1:0] srch_valid,
    input wire [BANKS*`GK_SECTOR_W-1:0] srch_sector,

    // ------------------------------------------------------------------------
    // Record release
    // ------------------------------------------------------------------------
    input wire             rel_valid,
    input wire [SET_W-1:0] rel_set,

    // ------------------------------------------------------------------------
    // Entry status
    // ------------------------------------------------------------------------
    output wire [             2:0] state,
    output wire                    valid,
    output wire                    issue_wait,
    output wire                    replay_due,
    output wire                    in_chain,
    output wire                    head,
    output wire                    has_next,
    output wire [     ENTRY_W-1:0] next,
    output wire [     ENTRY_W-1:0] rnext,
    output wire [  `GK_BANK_W-1:0] bank,
    output wire                    srch_hit,
    output wire [`GK_SECTOR_W-1:0] sector,
    output wire [  `GK_PART_W-1:0] part,
    output wire [             1:0] port
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam SECTOR_W = `GK_SECTOR_W;
  localparam BANK_W = `GK_BANK_W;
  localparam PART_W = `GK_PART_W;
  localparam DEC_W = `GK_DEC_W;
  localparam RPL_W = `GK_RPL_W;
  localparam TIMER_W = 8;

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_ISSUE = 3'd1;
  localparam [2:0] ST_LOOKUP = 3'd2;
  localparam [2:0] ST_CHAIN = 3'd3;
  localparam [2:0] ST_REPLAY = 3'd4;
  localparam [2:0] ST_BUSY = 3'd5;

  // Loaded at the replay decision and counted down to zero
  localparam [TIMER_W-1:0] RETRY_DELAY = 8'd7;
  localparam [TIMER_W-1:0] INFLIGHT_TIMEOUT = 8'd255;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [2:0] state_reg;
  reg head_reg;
  reg has_next_reg;
  reg [ENTRY_W-1:0] next_reg;
  reg [ENTRY_W-1:0] rnext_reg;
  reg inflight_reg;
  reg [TIMER_W-1:0] timer_reg;

  reg [2:0] state_next;
  reg head_next;
  reg has_next_next;
  reg [ENTRY_W-1:0] next_next;
  reg inflight_next;
  reg [TIMER_W-1:0] timer_next;

  reg [SECTOR_W-1:0] sector_reg;
  reg [PART_W-1:0] part_reg;
  reg [1:0] port_reg;

  wire [BANK_W-1:0] bank_index = sector_reg[BANK_W-1:0];
  wire [SET_W-1:0] set = sector_reg[SET_W-1:0];

  // ==========================================================================
  // Own bank's buses
  // ==========================================================================
  wire [ENTRY_W-1:0] bank_apply_entry = apply_entry[bank_index*ENTRY_W+:ENTRY_W];
  wire [DEC_W-1:0] bank_apply_kind = apply_kind[bank_index*DEC_W+:DEC_W];
  wire [RPL_W-1:0] bank_apply_reason = apply_reason[bank_index*RPL_W+:RPL_W];
  wire [SECTOR_W-BANK_W-1:0] bank_srch_key = srch_sector[bank_index*SECTOR_W+BANK_W+:SECTOR_W-BANK_W];

  // ==========================================================================
  // Events
  // ==========================================================================
  wire is_valid = (state_reg != ST_FREE);
  wire is_chained = is_valid && (head_reg || (state_reg == ST_CHAIN));

  wire my_alloc = |alloc_sel;
  wire my_issue = is_valid && issue_sel;
  wire my_dec = is_valid && apply_sel;
  wire my_link = is_valid && link_sel;
  wire my_done = is_valid && done_sel;
  wire my_wake = (state_reg == ST_CHAIN) && wake_sel;
  wire my_rlink = is_valid && rlink_sel;

  wire inflight_wake = (state_reg == ST_REPLAY) && inflight_reg &&
                       ((timer_reg == {TIMER_W{1'b0}}) || (rel_valid && (rel_set == set)));

  // The tracker masks the searching entry and registers the match, so this
  // is a raw sector compare. The bank bits are left out, because every hit
  // is also masked with the bank's members and a bank's search bus carries
  // only sectors of that bank.
  wire [SECTOR_W-BANK_W-1:0] key = sector_reg[SECTOR_W-1:BANK_W];

  assign srch_hit = is_chained && srch_valid[bank_index] && (bank_srch_key == key);

  // ==========================================================================
  // Allocation select
  // ==========================================================================
  reg     [SECTOR_W-1:0] alloc_sector_sel;
  reg     [  PART_W-1:0] alloc_part_sel;
  reg     [         1:0] alloc_port_sel;

  // The pool gives every port a different entry, so at most one select is
  // set and a mux chain from port 0 is enough
  integer                sp;
  always @(*) begin
    alloc_sector_sel = alloc_sector[0+:SECTOR_W];
    alloc_part_sel   = alloc_part[0+:PART_W];
    alloc_port_sel   = 2'd0;
    for (sp = 1; sp < NUM_SP; sp = sp + 1) begin
      if (alloc_sel[sp]) begin
        alloc_sector_sel = alloc_sector[sp*SECTOR_W+:SECTOR_W];
        alloc_part_sel   = alloc_part[sp*PART_W+:PART_W];
        alloc_port_sel   = sp[1:0];
      end
    end
  end

  // ==========================================================================
  // Next state
  // ==========================================================================
  always @(*) begin
    state_next    = state_reg;
    head_next     = head_reg;
    has_next_next = has_next_reg;
    next_next     = next_reg;
    inflight_next = inflight_reg;
    timer_next    = timer_reg;

    if ((state_reg == ST_REPLAY) && (timer_reg != {TIMER_W{1'b0}})) begin
      timer_next = timer_reg - 8'd1;
    end

    // allocation goes straight to lookup
    if (my_alloc) begin
      state_next    = ST_LOOKUP;
      head_next     = 1'b0;
      has_next_next = 1'b0;
      inflight_next = 1'b0;
    end

    if (my_issue) begin
      state_next = ST_LOOKUP;
    end

    if (my_wake) begin
      state_next = ST_ISSUE;
      head_next  = 1'b1;
    end

    if (inflight_wake) begin
      state_next = ST_ISSUE;
    end

    // decision, one cycle after T6
    if (my_dec) begin
      case (bank_apply_kind)
        `GK_DEC_STREAM: begin
          state_next    = ST_FREE;
          head_next     = 1'b0;
          has_next_next = 1'b0;
        end
        `GK_DEC_DISPATCH: begin
          state_next    = ST_BUSY;
          head_next     = 1'b0;
          has_next_next = 1'b0;
        end
        `GK_DEC_CHAIN: begin
          if (apply_found[bank_index]) begin
            state_next = ST_CHAIN;
            head_next  = 1'b0;
          end else begin
            state_next = ST_ISSUE;
            head_next  = 1'b1;
          end
        end
        default: begin
          state_next    = ST_REPLAY;
          head_next     = 1'b1;
          inflight_next = (bank_apply_reason == `GK_RPL_INFLIGHT);
          if (bank_apply_reason != `GK_RPL_INFLIGHT) begin
            timer_next = RETRY_DELAY;
          end else if (apply_recent[bank_index]) begin
            // the record may have ended while the lookup was in flight
            timer_next = {TIMER_W{1'b0}};
          end else begin
            timer_next = INFLIGHT_TIMEOUT;
          end
        end
      endcase
    end

    if (my_link) begin
      has_next_next = 1'b1;
      next_next     = bank_apply_entry;
    end

    if (my_done) begin
      state_next    = ST_FREE;
      head_next     = 1'b0;
      has_next_next = 1'b0;
    end
  end

  // ==========================================================================
  // Control registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_FREE;
      head_reg     <= 1'b0;
      has_next_reg <= 1'b0;
      next_reg     <= {ENTRY_W{1'b0}};
      rnext_reg    <= {ENTRY_W{1'b0}};
      inflight_reg <= 1'b0;
      timer_reg    <= {TIMER_W{1'b0}};
    end else begin
      state_reg    <= state_next;
      head_reg     <= head_next;
      has_next_reg <= has_next_next;
      next_reg     <= next_next;
      inflight_reg <= inflight_next;
      timer_reg    <= timer_next;
      if (my_rlink) begin
        rnext_reg <= bank_apply_entry;
      end
    end
  end

  // ==========================================================================
  // Sector, partition and port
  // ==========================================================================
  always @(posedge clk) begin
    if (my_alloc) begin
      sector_reg <= alloc_sector_sel;
      part_reg   <= alloc_part_sel;
      port_reg   <= alloc_port_sel;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign state      = state_reg;
  assign valid      = is_valid;
  assign issue_wait = (state_reg == ST_ISSUE);
  assign replay_due = (state_reg == ST_REPLAY) && !inflight_reg && (timer_reg == {TIMER_W{1'b0}});
  assign in_chain   = is_chained;
  assign head       = head_reg;
  assign has_next   = has_next_reg;
  assign next       = next_reg;
  assign rnext      = rnext_reg;
  assign bank       = bank_index;
  assign sector     = sector_reg;
  assign part       = part_reg;
  assign port       = port_reg;

endmodule
