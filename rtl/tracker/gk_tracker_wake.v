// ============================================================================
// gk_tracker_wake.v : payload RAMs, wakeup pick and replay lists
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_wake #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter ENTRIES = `GK_TRK,
    parameter ENTRY_W = `GK_TRK_W,
    parameter BANKS   = `GK_BANKS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Allocated sub-requests
    // ------------------------------------------------------------------------
    input wire [               NUM_SP-1:0] accepted,
    input wire [       NUM_SP*ENTRY_W-1:0] pick_entry,
    input wire [               NUM_SP-1:0] sp_req_write,
    input wire [  NUM_SP*`GK_SSADDR_W-1:0] sp_req_ssaddr,
    input wire [    NUM_SP*`GK_PART_W-1:0] sp_req_part,
    input wire [NUM_SP*`GK_PORT_TAG_W-1:0] sp_req_tag,
    input wire [    NUM_SP*`GK_BEAT_W-1:0] sp_req_beat_first,
    input wire [    NUM_SP*`GK_BEAT_W-1:0] sp_req_beat_last,
    input wire [               NUM_SP-1:0] sp_req_full,

    // ------------------------------------------------------------------------
    // Entry status
    // ------------------------------------------------------------------------
    input wire [     BANKS*ENTRIES-1:0] bank_member,
    input wire [           ENTRIES-1:0] entry_issue,
    input wire [           ENTRIES-1:0] entry_due,
    input wire [   ENTRIES*ENTRY_W-1:0] entry_rnext,
    input wire [ENTRIES*`GK_BANK_W-1:0] entry_bank,
    input wire [         ENTRIES*2-1:0] entry_port,

    // ------------------------------------------------------------------------
    // Replays pushed by the registered decisions
    // ------------------------------------------------------------------------
    input  wire [        BANKS-1:0] replay_push,
    input  wire [BANKS*ENTRY_W-1:0] push_entry,
    output wire [        BANKS-1:0] rlink_valid,
    output wire [BANKS*ENTRY_W-1:0] rlink_tail,

    // ------------------------------------------------------------------------
    // Picked entry per bank, with its payload
    // ------------------------------------------------------------------------
    output wire [               BANKS-1:0] cand_valid,
    output wire [       BANKS*ENTRY_W-1:0] cand_entry,
    output wire [             BANKS*2-1:0] cand_port,
    output wire [               BANKS-1:0] cand_write,
    output wire [  BANKS*`GK_SSADDR_W-1:0] cand_ssaddr,
    output wire [    BANKS*`GK_PART_W-1:0] cand_part,
    output wire [BANKS*`GK_PORT_TAG_W-1:0] cand_tag,
    output wire [    BANKS*`GK_BEAT_W-1:0] cand_beat_first,
    output wire [    BANKS*`GK_BEAT_W-1:0] cand_beat_last,
    output wire [               BANKS-1:0] cand_full,
    input  wire [               BANKS-1:0] cand_take
);

  // ==========================================================================
  // Widths and encodings
  // ==========================================================================
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam BANK_W = `GK_BANK_W;
  localparam PART_W = `GK_PART_W;
  localparam TAG_W = `GK_PORT_TAG_W;
  localparam BEAT_W = `GK_BEAT_W;
  localparam SP_IDX_W = (NUM_SP > 1) ? $clog2(NUM_SP) : 1;

  localparam KIND_ISSUE = 0;
  localparam KINDS = BANKS + 1;
  localparam KIND_IDX_W = $clog2(KINDS);

  // Payload word, low bits first
  localparam P_SSADDR = 0;
  localparam P_PART = P_SSADDR + SSADDR_W;
  localparam P_TAG = P_PART + PART_W;
  localparam P_FIRST = P_TAG + TAG_W;
  localparam P_LAST = P_FIRST + BEAT_W;
  localparam P_FULL = P_LAST + BEAT_W;
  localparam P_WRITE = P_FULL + 1;
  localparam PAYLOAD_W = P_WRITE + 1;

  localparam [ENTRIES-1:0] ONE = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Payload RAMs, one per slave port
  // ==========================================================================
  // Each port writes the payload of the entries it allocates into its own
  // RAM, so no RAM takes more than one write per cycle. An entry's port
  // number chooses the RAM that holds it. The flop limit is lowered so that
  // the small build's 32-entry RAMs are register-file tiles as well,
  // because the flops and read mux of a flop array cost more than a tile.
  localparam PAYLOAD_FLOP_BITS = 1024;

  wire                        read_valid;
  wire [         ENTRY_W-1:0] read_entry;
  wire [NUM_SP*PAYLOAD_W-1:0] read_word;
  reg                         read_valid_reg;
  reg  [         ENTRY_W-1:0] read_entry_reg;
  reg  [          BANK_W-1:0] read_bank_reg;
  reg  [                 1:0] read_port_reg;

  genvar sp;
  generate
    for (sp = 0; sp < NUM_SP; sp = sp + 1) begin : g_payload
      wire [PAYLOAD_W-1:0] word;

      assign word[P_SSADDR+:SSADDR_W] = sp_req_ssaddr[sp*SSADDR_W+:SSADDR_W];
      assign word[P_PART+:PART_W]     = sp_req_part[sp*PART_W+:PART_W];
      assign word[P_TAG+:TAG_W]       = sp_req_tag[sp*TAG_W+:TAG_W];
      assign word[P_FIRST+:BEAT_W]    = sp_req_beat_first[sp*BEAT_W+:BEAT_W];
      assign word[P_LAST+:BEAT_W]     = sp_req_beat_last[sp*BEAT_W+:BEAT_W];
      assign word[P_FULL]             = sp_req_full[sp];
      assign word[P_WRITE]            = sp_req_write[sp];

      gk_ram_1r1w #(
          .WIDTH    (PAYLOAD_W),
          .DEPTH    (ENTRIES),
          .ADDR_W   (ENTRY_W),
          .FLOP_BITS(PAYLOAD_FLOP_BITS)
      ) u_ram (
          .clk  (clk),
          .re   (read_valid),
          .raddr(read_entry),
          .rdata(read_word[sp*PAYLOAD_W+:PAYLOAD_W]),
          .we   (accepted[sp]),
          .waddr(pick_entry[sp*ENTRY_W+:ENTRY_W]),
          .wdata(word)
      );
    end
  endgenerate

  wire [PAYLOAD_W-1:0] read_payload = read_word[read_port_reg[SP_IDX_W-1:0]*PAYLOAD_W+:PAYLOAD_W];

  // ==========================================================================
  // Internal issue: one payload read per cycle
  // ==========================================================================
  // Woken heads and due replays are picked here and their payload is read a
  // cycle ahead of the lookup register. A bank holds at most one picked
  // entry, in flight from the RAM or held in its stage register, and takes
  // a new pick only while it holds none.
  wire [BANKS-1:0] head_due;
  wire [BANKS*ENTRY_W-1:0] list_head;
  wire [BANKS-1:0] replay_pop;
  reg [ENTRIES-1:0] cand_mask;
  reg [ENTRIES-1:0] open_mask;

  integer mask_bank;
  always @(*) begin
    cand_mask = {ENTRIES{1'b0}};
    open_mask = {ENTRIES{1'b0}};
    for (mask_bank = 0; mask_bank < BANKS; mask_bank = mask_bank + 1) begin
      if (cand_valid[mask_bank]) begin
        cand_mask = cand_mask | (ONE << cand_entry[mask_bank*ENTRY_W+:ENTRY_W]);
      end else begin
        open_mask = open_mask | bank_member[mask_bank*ENTRIES+:ENTRIES];
      end
    end
  end

  wire [   ENTRIES-1:0] issue_req = entry_issue & ~cand_mask & open_mask;
  wire [     KINDS-1:0] kind_req = {head_due & ~cand_valid, |issue_req};
  wire [     KINDS-1:0] kind_grant;
  wire [   ENTRY_W-1:0] issue_idx;
  // The kind grant is used one-hot and the entry grant by index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KIND_IDX_W-1:0] kind_idx;
  wire [   ENTRIES-1:0] issue_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  gk_rr_arb #(
      .N    (KINDS),
      .IDX_W(KIND_IDX_W)
  ) u_kind_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (kind_req),
      .advance  (read_valid),
      .grant    (kind_grant),
      .grant_idx(kind_idx)
  );

  gk_rr_arb #(
      .N    (ENTRIES),
      .IDX_W(ENTRY_W)
  ) u_issue_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (issue_req),
      .advance  (kind_grant[KIND_ISSUE]),
      .grant    (issue_grant),
      .grant_idx(issue_idx)
  );

  reg     [ENTRY_W-1:0] pick_idx;
  reg     [ BANK_W-1:0] pick_bank;
  integer               pick_list;
  always @(*) begin
    pick_idx  = issue_idx;
    pick_bank = entry_bank[issue_idx*BANK_W+:BANK_W];
    for (pick_list = 0; pick_list < BANKS; pick_list = pick_list + 1) begin
      if (kind_grant[pick_list+1]) begin
        pick_idx  = list_head[pick_list*ENTRY_W+:ENTRY_W];
        pick_bank = pick_list[BANK_W-1:0];
      end
    end
  end

  assign read_valid = |kind_req;
  assign read_entry = pick_idx;
  assign replay_pop = kind_grant[KINDS-1:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= read_valid;
    end
    read_entry_reg <= pick_idx;
    read_bank_reg  <= pick_bank;
    read_port_reg  <= entry_port[pick_idx*2+:2];
  end

  // ==========================================================================
  // Replay lists and stage registers, per bank
  // ==========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [ENTRIES-1:0] member = bank_member[bank*ENTRIES+:ENTRIES];

      // ----------------------------------------------------------------------
      // Replay list, oldest first
      // ----------------------------------------------------------------------
      reg list_busy_reg;
      reg [ENTRY_W-1:0] list_head_reg;
      reg [ENTRY_W-1:0] list_tail_reg;

      wire [ENTRY_W-1:0] push_sel = push_entry[bank*ENTRY_W+:ENTRY_W];
      wire push = replay_push[bank];
      wire pop = replay_pop[bank];
      wire pop_last = pop && (list_head_reg == list_tail_reg);
      wire [ENTRY_W-1:0] head_after = entry_rnext[list_head_reg*ENTRY_W+:ENTRY_W];

      assign head_due[bank] = list_busy_reg && entry_due[list_head_reg] && member[list_head_reg];
      assign list_head[bank*ENTRY_W+:ENTRY_W] = list_head_reg;
      assign rlink_valid[bank] = push && list_busy_reg && !pop_last;
      assign rlink_tail[bank*ENTRY_W+:ENTRY_W] = list_tail_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          list_busy_reg <= 1'b0;
          list_head_reg <= {ENTRY_W{1'b0}};
          list_tail_reg <= {ENTRY_W{1'b0}};
        end else if (push) begin
          list_tail_reg <= push_sel;
          if (!list_busy_reg || pop_last) begin
            list_busy_reg <= 1'b1;
            list_head_reg <= push_sel;
          end else if (pop) begin
            list_head_reg <= head_after;
          end
        end else if (pop) begin
          if (pop_last) begin
            list_busy_reg <= 1'b0;
          end else begin
            list_head_reg <= head_after;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Picked entry, from the RAM or from the stage register
      // ----------------------------------------------------------------------
      reg                  stage_valid_reg;
      reg  [  ENTRY_W-1:0] stage_entry_reg;
      reg  [          1:0] stage_port_reg;
      reg  [PAYLOAD_W-1:0] stage_payload_reg;

      wire                 arrive = read_valid_reg && (read_bank_reg == bank);
      wire [PAYLOAD_W-1:0] payload = stage_valid_reg ? stage_payload_reg : read_payload;

      assign cand_valid[bank] = stage_valid_reg || arrive;
      assign cand_entry[bank*ENTRY_W+:ENTRY_W] = stage_valid_reg ? stage_entry_reg : read_entry_reg;
      assign cand_port[bank*2+:2] = stage_valid_reg ? stage_port_reg : read_port_reg;

      assign cand_write[bank] = payload[P_WRITE];
      assign cand_ssaddr[bank*SSADDR_W+:SSADDR_W] = payload[P_SSADDR+:SSADDR_W];
      assign cand_part[bank*PART_W+:PART_W] = payload[P_PART+:PART_W];
      assign cand_tag[bank*TAG_W+:TAG_W] = payload[P_TAG+:TAG_W];
      assign cand_beat_first[bank*BEAT_W+:BEAT_W] = payload[P_FIRST+:BEAT_W];
      assign cand_beat_last[bank*BEAT_W+:BEAT_W] = payload[P_LAST+:BEAT_W];
      assign cand_full[bank] = payload[P_FULL];

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg <= 1'b0;
        end else if (arrive && !cand_take[bank]) begin
          stage_valid_reg <= 1'b1;
        end else if (cand_take[bank]) begin
          stage_valid_reg <= 1'b0;
        end
        if (arrive) begin
          stage_entry_reg   <= read_entry_reg;
          stage_port_reg    <= read_port_reg;
          stage_payload_reg <= read_payload;
        end
      end
    end
  endgenerate

endmodule
