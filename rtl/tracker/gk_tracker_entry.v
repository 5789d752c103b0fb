// ============================================================================
// gk_tracker_entry.v : one request tracker entry and its chain link
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_entry #(
    parameter INDEX   = 0,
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
    input wire [               NUM_SP-1:0] alloc_accept,
    input wire [       NUM_SP*ENTRY_W-1:0] alloc_entry,
    input wire [               NUM_SP-1:0] alloc_write,
    input wire [  NUM_SP*`GK_SSADDR_W-1:0] alloc_ssaddr,
    input wire [    NUM_SP*`GK_PART_W-1:0] alloc_part,
    input wire [NUM_SP*`GK_PORT_TAG_W-1:0] alloc_tag,
    input wire [    NUM_SP*`GK_BEAT_W-1:0] alloc_beat_first,
    input wire [    NUM_SP*`GK_BEAT_W-1:0] alloc_beat_last,
    input wire [               NUM_SP-1:0] alloc_full,

    // ------------------------------------------------------------------------
    // Lookup issue of waiting entries, per bank
    // ------------------------------------------------------------------------
    input wire [        BANKS-1:0] issue_load,
    input wire [BANKS*ENTRY_W-1:0] issue_entry,

    // ------------------------------------------------------------------------
    // Decisions as presented, for the link search, per bank
    // ------------------------------------------------------------------------
    input wire [             BANKS-1:0] dec_chain,
    input wire [BANKS*`GK_SECTOR_W-1:0] dec_sector,

    // ------------------------------------------------------------------------
    // Registered decisions, links and chain wakeups, per bank
    // ------------------------------------------------------------------------
    input wire [          BANKS-1:0] apply_valid,
    input wire [  BANKS*ENTRY_W-1:0] apply_entry,
    input wire [BANKS*`GK_DEC_W-1:0] apply_kind,
    input wire [BANKS*`GK_RPL_W-1:0] apply_reason,
    input wire [          BANKS-1:0] apply_found,
    input wire [          BANKS-1:0] apply_recent,
    input wire [          BANKS-1:0] link_valid,
    input wire [  BANKS*ENTRY_W-1:0] link_tail,
    input wire [          BANKS-1:0] wake_valid,
    input wire [  BANKS*ENTRY_W-1:0] wake_entry,

    // ------------------------------------------------------------------------
    // Replay list append, per bank
    // ------------------------------------------------------------------------
    input wire [        BANKS-1:0] rlink_valid,
    input wire [BANKS*ENTRY_W-1:0] rlink_tail,
    input wire [BANKS*ENTRY_W-1:0] rlink_entry,

    // ------------------------------------------------------------------------
    // Sector search, per bank
    // ------------------------------------------------------------------------
    input wire [             BANKS-1:0] srch_valid,
    input wire [     BANKS*ENTRY_W-1:0] srch_entry,
    input wire [BANKS*`GK_SECTOR_W-1:0] srch_sector,

    // ------------------------------------------------------------------------
    // Completion and record release
    // ------------------------------------------------------------------------
    input wire               done_valid,
    input wire [ENTRY_W-1:0] done_entry,
    input wire               rel_valid,
    input wire [  SET_W-1:0] rel_set,

    // ------------------------------------------------------------------------
    // Entry status
    // ------------------------------------------------------------------------
    output wire [           2:0] state,
    output wire                  valid,
    output wire                  issue_wait,
    output wire                  replay_due,
    output wire                  in_chain,
    output wire                  head,
    output wire                  has_next,
    output wire [   ENTRY_W-1:0] next,
    output wire [   ENTRY_W-1:0] rnext,
    output wire [`GK_BANK_W-1:0] bank,
    output wire                  srch_hit,
    output wire                  link_hit,

    // ------------------------------------------------------------------------
    // Entry payload
    // ------------------------------------------------------------------------
    output wire                      write,
    output wire [  `GK_SSADDR_W-1:0] ssaddr,
    output wire [    `GK_PART_W-1:0] part,
    output wire [               1:0] port,
    output wire [`GK_PORT_TAG_W-1:0] tag,
    output wire [    `GK_BEAT_W-1:0] beat_first,
    output wire [    `GK_BEAT_W-1:0] beat_last,
    output wire                      full
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam SECTOR_W = `GK_SECTOR_W;
  localparam SUB_W = `GK_SUB_W;
  localparam BANK_W = `GK_BANK_W;
  localparam PART_W = `GK_PART_W;
  localparam TAG_W = `GK_PORT_TAG_W;
  localparam BEAT_W = `GK_BEAT_W;
  localparam DEC_W = `GK_DEC_W;
  localparam RPL_W = `GK_RPL_W;
  localparam TIMER_W = 8;

  localparam [ENTRY_W-1:0] SELF = INDEX;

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

  reg write_reg;
  reg [SSADDR_W-1:0] ssaddr_reg;
  reg [PART_W-1:0] part_reg;
  reg [1:0] port_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [BEAT_W-1:0] first_reg;
  reg [BEAT_W-1:0] last_reg;
  reg full_reg;

  wire [BANK_W-1:0] bank_index = ssaddr_reg[SUB_W+:BANK_W];
  wire [SECTOR_W-1:0] sector = ssaddr_reg[SSADDR_W-1:SUB_W];
  wire [SET_W-1:0] set = ssaddr_reg[SUB_W+:SET_W];

  // ==========================================================================
  // Own bank's buses
  // ==========================================================================
  wire [ENTRY_W-1:0] bank_dec_entry = apply_entry[bank_index*ENTRY_W+:ENTRY_W];
  wire [DEC_W-1:0] bank_dec_kind = apply_kind[bank_index*DEC_W+:DEC_W];
  wire [RPL_W-1:0] bank_dec_reason = apply_reason[bank_index*RPL_W+:RPL_W];
  wire [SECTOR_W-1:0] bank_dec_sector = dec_sector[bank_index*SECTOR_W+:SECTOR_W];
  wire [ENTRY_W-1:0] bank_link_tail = link_tail[bank_index*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] bank_wake_entry = wake_entry[bank_index*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] bank_issue_entry = issue_entry[bank_index*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] bank_rlink_tail = rlink_tail[bank_index*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] bank_rlink_entry = rlink_entry[bank_index*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] bank_srch_entry = srch_entry[bank_index*ENTRY_W+:ENTRY_W];
  wire [SECTOR_W-1:0] bank_srch_sector = srch_sector[bank_index*SECTOR_W+:SECTOR_W];

  // ==========================================================================
  // Events
  // ==========================================================================
  wire is_valid = (state_reg != ST_FREE);
  wire is_chained = is_valid && (head_reg || (state_reg == ST_CHAIN));

  wire my_issue = is_valid && issue_load[bank_index] && (bank_issue_entry == SELF);
  wire my_dec = is_valid && apply_valid[bank_index] && (bank_dec_entry == SELF);
  wire my_link = is_valid && link_valid[bank_index] && (bank_link_tail == SELF);
  wire my_done = is_valid && done_valid && (done_entry == SELF);
  wire my_wake = (state_reg == ST_CHAIN) && wake_valid[bank_index] && (bank_wake_entry == SELF);
  wire my_rlink = is_valid && rlink_valid[bank_index] && (bank_rlink_tail == SELF);

  wire                inflight_wake = (state_reg == ST_REPLAY) && inflight_reg &&
                                      ((timer_reg == {TIMER_W{1'b0}}) ||
                                       (rel_valid && (rel_set == set)));

  // A younger lookup of the sector may link behind this entry when it is the
  // tail. The tracker masks the decided entry itself and registers the match.
  assign link_hit = is_chained && !has_next_reg && dec_chain[bank_index] &&
                    (bank_dec_sector == sector);

  assign srch_hit = is_chained && srch_valid[bank_index] && (bank_srch_entry != SELF) &&
                    (bank_srch_sector == sector);

  // ==========================================================================
  // Allocation select
  // ==========================================================================
  reg                    my_alloc;
  reg                    alloc_write_sel;
  reg     [SSADDR_W-1:0] alloc_ssaddr_sel;
  reg     [  PART_W-1:0] alloc_part_sel;
  reg     [         1:0] alloc_port_sel;
  reg     [   TAG_W-1:0] alloc_tag_sel;
  reg     [  BEAT_W-1:0] alloc_first_sel;
  reg     [  BEAT_W-1:0] alloc_last_sel;
  reg                    alloc_full_sel;

  integer                sp;
  always @(*) begin
    my_alloc         = 1'b0;
    alloc_write_sel  = 1'b0;
    alloc_ssaddr_sel = {SSADDR_W{1'b0}};
    alloc_part_sel   = {PART_W{1'b0}};
    alloc_port_sel   = 2'd0;
    alloc_tag_sel    = {TAG_W{1'b0}};
    alloc_first_sel  = {BEAT_W{1'b0}};
    alloc_last_sel   = {BEAT_W{1'b0}};
    alloc_full_sel   = 1'b0;
    for (sp = 0; sp < NUM_SP; sp = sp + 1) begin
      if (alloc_accept[sp] && (alloc_entry[sp*ENTRY_W+:ENTRY_W] == SELF)) begin
        my_alloc         = 1'b1;
        alloc_write_sel  = alloc_write[sp];
        alloc_ssaddr_sel = alloc_ssaddr[sp*SSADDR_W+:SSADDR_W];
        alloc_part_sel   = alloc_part[sp*PART_W+:PART_W];
        alloc_port_sel   = sp[1:0];
        alloc_tag_sel    = alloc_tag[sp*TAG_W+:TAG_W];
        alloc_first_sel  = alloc_beat_first[sp*BEAT_W+:BEAT_W];
        alloc_last_sel   = alloc_beat_last[sp*BEAT_W+:BEAT_W];
        alloc_full_sel   = alloc_full[sp];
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

    // decision at T6
    if (my_dec) begin
      case (bank_dec_kind)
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
          inflight_next = (bank_dec_reason == `GK_RPL_INFLIGHT);
          if (bank_dec_reason != `GK_RPL_INFLIGHT) begin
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
      next_next     = bank_dec_entry;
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
        rnext_reg <= bank_rlink_entry;
      end
    end
  end

  // ==========================================================================
  // Payload registers
  // ==========================================================================
  always @(posedge clk) begin
    if (my_alloc) begin
      write_reg  <= alloc_write_sel;
      ssaddr_reg <= alloc_ssaddr_sel;
      part_reg   <= alloc_part_sel;
      port_reg   <= alloc_port_sel;
      tag_reg    <= alloc_tag_sel;
      first_reg  <= alloc_first_sel;
      last_reg   <= alloc_last_sel;
      full_reg   <= alloc_full_sel;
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

  assign write      = write_reg;
  assign ssaddr     = ssaddr_reg;
  assign part       = part_reg;
  assign port       = port_reg;
  assign tag        = tag_reg;
  assign beat_first = first_reg;
  assign beat_last  = last_reg;
  assign full       = full_reg;

endmodule
