// ============================================================================
// gk_tracker.v : request tracker with sector chains and bank arbitration
// ============================================================================
`include "gk_defs.vh"

module gk_tracker #(
    parameter NUM_SP   = `GK_NUM_SP,
    parameter NUM_PART = `GK_NUM_PART,
    parameter ENTRIES  = `GK_TRK,
    parameter ENTRY_W  = `GK_TRK_W,
    parameter SET_W    = `GK_SET_W,
    parameter BANKS    = `GK_BANKS
) (
    input wire clk,
    input wire rst_n,
    input wire init_busy,

    // ------------------------------------------------------------------------
    // Configuration and partition status
    // ------------------------------------------------------------------------
    input wire [NUM_PART*`GK_RESERVE_W-1:0] cfg_reserve,

    // ------------------------------------------------------------------------
    // Entry tokens of the slave ports
    // ------------------------------------------------------------------------
    input  wire [  NUM_SP*NUM_PART-1:0] sp_want,
    input  wire [           NUM_SP-1:0] sp_load_valid,
    input  wire [NUM_SP*`GK_PART_W-1:0] sp_load_part,
    output wire [  NUM_SP*NUM_PART-1:0] sp_port_ok,

    // ------------------------------------------------------------------------
    // Sub-requests from the slave ports
    // ------------------------------------------------------------------------
    input  wire [               NUM_SP-1:0] sp_req_valid,
    output wire [               NUM_SP-1:0] sp_req_ready,
    input  wire [               NUM_SP-1:0] sp_req_write,
    input  wire [  NUM_SP*`GK_SSADDR_W-1:0] sp_req_ssaddr,
    input  wire [    NUM_SP*`GK_PART_W-1:0] sp_req_part,
    input  wire [NUM_SP*`GK_PORT_TAG_W-1:0] sp_req_tag,
    input  wire [    NUM_SP*`GK_BEAT_W-1:0] sp_req_beat_first,
    input  wire [    NUM_SP*`GK_BEAT_W-1:0] sp_req_beat_last,
    input  wire [               NUM_SP-1:0] sp_req_full,

    // ------------------------------------------------------------------------
    // Lookups to the tag banks (T1)
    // ------------------------------------------------------------------------
    output wire [               BANKS-1:0] lk_valid,
    input  wire [               BANKS-1:0] lk_ready,
    output wire [       BANKS*ENTRY_W-1:0] lk_entry,
    output wire [      BANKS*`GK_OP_W-1:0] lk_op,
    output wire [               BANKS-1:0] lk_head,
    output wire [  BANKS*`GK_SSADDR_W-1:0] lk_ssaddr,
    output wire [    BANKS*`GK_PART_W-1:0] lk_part,
    output wire [             BANKS*2-1:0] lk_port,
    output wire [BANKS*`GK_PORT_TAG_W-1:0] lk_tag,
    output wire [    BANKS*`GK_BEAT_W-1:0] lk_beat_first,
    output wire [    BANKS*`GK_BEAT_W-1:0] lk_beat_last,
    output wire [               BANKS-1:0] lk_full,

    // ------------------------------------------------------------------------
    // Sector search from the tag banks (issued T3, answered T4)
    // ------------------------------------------------------------------------
    input  wire [             BANKS-1:0] srch_valid,
    input  wire [     BANKS*ENTRY_W-1:0] srch_entry,
    input  wire [BANKS*`GK_SECTOR_W-1:0] srch_sector,
    output wire [             BANKS-1:0] srch_chain,

    // ------------------------------------------------------------------------
    // Decisions from the tag banks (T6)
    // ------------------------------------------------------------------------
    input wire [             BANKS-1:0] dec_valid,
    input wire [     BANKS*ENTRY_W-1:0] dec_entry,
    input wire [   BANKS*`GK_DEC_W-1:0] dec_kind,
    input wire [   BANKS*`GK_RPL_W-1:0] dec_reason,
    input wire [  BANKS*`GK_PART_W-1:0] dec_part,
    input wire [BANKS*`GK_SSADDR_W-1:0] dec_ssaddr,

    // ------------------------------------------------------------------------
    // Completion and record release from the fill engine
    // ------------------------------------------------------------------------
    input wire               done_valid,
    input wire [ENTRY_W-1:0] done_entry,
    input wire               rel_valid,
    input wire [  SET_W-1:0] rel_set,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire [NUM_PART-1:0] part_held,
    output wire                idle
);

  // ==========================================================================
  // Widths and encodings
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
  localparam RELEASES = BANKS + 1;

  localparam [ENTRIES-1:0] ONE = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Entry status, flattened
  // ==========================================================================
  wire [             ENTRIES-1:0] entry_valid;
  wire [             ENTRIES-1:0] entry_issue;
  wire [             ENTRIES-1:0] entry_due;
  wire [             ENTRIES-1:0] entry_head;
  wire [             ENTRIES-1:0] entry_has_next;
  wire [             ENTRIES-1:0] entry_srch_hit;
  wire [     ENTRIES*ENTRY_W-1:0] entry_next;
  wire [     ENTRIES*ENTRY_W-1:0] entry_rnext;
  wire [      ENTRIES*BANK_W-1:0] entry_bank;
  wire [      ENTRIES*PART_W-1:0] entry_part;
  wire [           ENTRIES*2-1:0] entry_port;

  // Chain membership, states, sectors and held counts are read only by the
  // bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ENTRIES*SECTOR_W-1:0] entry_sector;
  wire [             ENTRIES-1:0] entry_chained;
  wire [           ENTRIES*3-1:0] entry_state;
  wire [NUM_PART*(ENTRY_W+1)-1:0] held;
  /* verilator lint_on UNUSEDSIGNAL */

  // bank_member[b*ENTRIES+e] is set when entry e belongs to bank b
  wire [       BANKS*ENTRIES-1:0] bank_member;

  // ==========================================================================
  // Per-bank buses shared by the entries
  // ==========================================================================
  wire [               BANKS-1:0] issue_load;
  wire [       BANKS*ENTRY_W-1:0] issue_entry;
  wire [               BANKS-1:0] wake_valid;
  wire [       BANKS*ENTRY_W-1:0] wake_entry;
  wire [               BANKS-1:0] rlink_valid;
  wire [       BANKS*ENTRY_W-1:0] rlink_tail;
  wire [               BANKS-1:0] stream_free;
  wire [        BANKS*PART_W-1:0] stream_part;
  wire [               BANKS-1:0] replay_push;
  wire [        BANKS*NUM_SP-1:0] port_take;
  wire [               BANKS-1:0] link_valid;

  wire [               BANKS-1:0] apply_valid;
  wire [       BANKS*ENTRY_W-1:0] apply_entry;
  wire [         BANKS*DEC_W-1:0] apply_kind;
  wire [         BANKS*RPL_W-1:0] apply_reason;
  wire [               BANKS-1:0] apply_found;
  wire [       BANKS*ENTRY_W-1:0] apply_tail;
  wire [               BANKS-1:0] apply_recent;

  // The applied sector and partition and the carried tails are read only by
  // the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      BANKS*SECTOR_W-1:0] apply_sector;
  wire [        BANKS*PART_W-1:0] apply_part;
  wire [             BANKS*3-1:0] carry_found;
  wire [     BANKS*3*ENTRY_W-1:0] carry_tail;
  /* verilator lint_on UNUSEDSIGNAL */

  // Picked entries of the banks, with their payload
  wire [               BANKS-1:0] cand_valid;
  wire [       BANKS*ENTRY_W-1:0] cand_entry;
  wire [             BANKS*2-1:0] cand_port;
  wire [               BANKS-1:0] cand_write;
  wire [      BANKS*SSADDR_W-1:0] cand_ssaddr;
  wire [        BANKS*PART_W-1:0] cand_part;
  wire [         BANKS*TAG_W-1:0] cand_tag;
  wire [        BANKS*BEAT_W-1:0] cand_beat_first;
  wire [        BANKS*BEAT_W-1:0] cand_beat_last;
  wire [               BANKS-1:0] cand_full;
  wire [               BANKS-1:0] cand_take;

  // ==========================================================================
  // Port requests
  // ==========================================================================
  wire [              NUM_SP-1:0] port_valid = sp_req_valid & {NUM_SP{~init_busy}};
  wire [              NUM_SP-1:0] eligible;
  wire [      NUM_SP*ENTRY_W-1:0] pick_entry;
  reg  [              NUM_SP-1:0] accepted;
  wire [     NUM_SP*SECTOR_W-1:0] port_sector;

  genvar sp;
  generate
    for (sp = 0; sp < NUM_SP; sp = sp + 1) begin : g_port_sector
      assign port_sector[sp*SECTOR_W+:SECTOR_W] = sp_req_ssaddr[sp*SSADDR_W+SUB_W+:SECTOR_W];
    end
  endgenerate

  integer take_bank;
  always @(*) begin
    accepted = {NUM_SP{1'b0}};
    for (take_bank = 0; take_bank < BANKS; take_bank = take_bank + 1) begin
      accepted = accepted | port_take[take_bank*NUM_SP+:NUM_SP];
    end
  end

  assign sp_req_ready = accepted;

  // ==========================================================================
  // Entry selects
  // ==========================================================================
  // Every index bus is decoded once here, so an entry sees one bit per event
  reg [ENTRIES*NUM_SP-1:0] alloc_sel;
  reg [       ENTRIES-1:0] issue_sel;
  reg [       ENTRIES-1:0] apply_sel;
  reg [       ENTRIES-1:0] link_sel;
  reg [       ENTRIES-1:0] wake_sel;
  reg [       ENTRIES-1:0] rlink_sel;
  reg [       ENTRIES-1:0] done_sel;
  reg [       ENTRIES-1:0] port_onehot;

  // Entry numbers from ENTRIES up belong to the maintenance engine, and
  // their completions are ignored
  localparam integer ENTRY_LIMIT_I = ENTRIES;
  localparam [ENTRY_W:0] ENTRY_LIMIT = ENTRY_LIMIT_I[ENTRY_W:0];
  wire done_tracked = done_valid && ({1'b0, done_entry} < ENTRY_LIMIT);

  integer sel_bank;
  integer sel_port;
  integer sel_entry;
  always @(*) begin
    issue_sel = {ENTRIES{1'b0}};
    apply_sel = {ENTRIES{1'b0}};
    link_sel  = {ENTRIES{1'b0}};
    wake_sel  = {ENTRIES{1'b0}};
    rlink_sel = {ENTRIES{1'b0}};
    done_sel  = done_tracked ? (ONE << done_entry) : {ENTRIES{1'b0}};
    for (sel_bank = 0; sel_bank < BANKS; sel_bank = sel_bank + 1) begin
      if (issue_load[sel_bank]) begin
        issue_sel = issue_sel | (ONE << issue_entry[sel_bank*ENTRY_W+:ENTRY_W]);
      end
      if (apply_valid[sel_bank]) begin
        apply_sel = apply_sel | (ONE << apply_entry[sel_bank*ENTRY_W+:ENTRY_W]);
      end
      if (link_valid[sel_bank]) begin
        link_sel = link_sel | (ONE << apply_tail[sel_bank*ENTRY_W+:ENTRY_W]);
      end
      if (wake_valid[sel_bank]) begin
        wake_sel = wake_sel | (ONE << wake_entry[sel_bank*ENTRY_W+:ENTRY_W]);
      end
      if (rlink_valid[sel_bank]) begin
        rlink_sel = rlink_sel | (ONE << rlink_tail[sel_bank*ENTRY_W+:ENTRY_W]);
      end
    end
    alloc_sel = {(ENTRIES * NUM_SP) {1'b0}};
    for (sel_port = 0; sel_port < NUM_SP; sel_port = sel_port + 1) begin
      port_onehot = accepted[sel_port] ? (ONE << pick_entry[sel_port*ENTRY_W+:ENTRY_W]) :
          {ENTRIES{1'b0}};
      for (sel_entry = 0; sel_entry < ENTRIES; sel_entry = sel_entry + 1) begin
        alloc_sel[sel_entry*NUM_SP+sel_port] = port_onehot[sel_entry];
      end
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Entries are grouped into modules of 32, because the flow flattens each
  // entry into its parent and the 128 entries of the large build in one
  // module are too large for the technology mapper.
  localparam GROUP = (ENTRIES < 32) ? ENTRIES : 32;
  localparam GROUPS = (ENTRIES + GROUP - 1) / GROUP;

  genvar group;
  genvar entry;
  genvar bank;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      // The last group takes the entries left over
      localparam FIRST = group * GROUP;
      localparam SIZE = (group == GROUPS - 1) ? ENTRIES - FIRST : GROUP;

      gk_tracker_entries #(
          .NUM_SP (NUM_SP),
          .GROUP  (SIZE),
          .ENTRY_W(ENTRY_W),
          .SET_W  (SET_W),
          .BANKS  (BANKS)
      ) u_entries (
          .clk         (clk),
          .rst_n       (rst_n),
          .alloc_sel   (alloc_sel[FIRST*NUM_SP+:SIZE*NUM_SP]),
          .alloc_sector(port_sector),
          .alloc_part  (sp_req_part),
          .issue_sel   (issue_sel[FIRST+:SIZE]),
          .apply_sel   (apply_sel[FIRST+:SIZE]),
          .link_sel    (link_sel[FIRST+:SIZE]),
          .wake_sel    (wake_sel[FIRST+:SIZE]),
          .rlink_sel   (rlink_sel[FIRST+:SIZE]),
          .done_sel    (done_sel[FIRST+:SIZE]),
          .apply_entry (apply_entry),
          .apply_kind  (apply_kind),
          .apply_reason(apply_reason),
          .apply_found (apply_found),
          .apply_recent(apply_recent),
          .srch_valid  (srch_valid),
          .srch_sector (srch_sector),
          .rel_valid   (rel_valid),
          .rel_set     (rel_set),
          .state       (entry_state[FIRST*3+:SIZE*3]),
          .valid       (entry_valid[FIRST+:SIZE]),
          .issue_wait  (entry_issue[FIRST+:SIZE]),
          .replay_due  (entry_due[FIRST+:SIZE]),
          .in_chain    (entry_chained[FIRST+:SIZE]),
          .head        (entry_head[FIRST+:SIZE]),
          .has_next    (entry_has_next[FIRST+:SIZE]),
          .next        (entry_next[FIRST*ENTRY_W+:SIZE*ENTRY_W]),
          .rnext       (entry_rnext[FIRST*ENTRY_W+:SIZE*ENTRY_W]),
          .bank        (entry_bank[FIRST*BANK_W+:SIZE*BANK_W]),
          .srch_hit    (entry_srch_hit[FIRST+:SIZE]),
          .sector      (entry_sector[FIRST*SECTOR_W+:SIZE*SECTOR_W]),
          .part        (entry_part[FIRST*PART_W+:SIZE*PART_W]),
          .port        (entry_port[FIRST*2+:SIZE*2])
      );
    end

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_member
        assign bank_member[bank*ENTRIES+entry] =
            entry_valid[entry] && (entry_bank[entry*BANK_W+:BANK_W] == bank);
      end
    end
  endgenerate


  // ==========================================================================
  // Decisions, link search and sector search
  // ==========================================================================
  gk_tracker_link #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .SET_W  (SET_W),
      .BANKS  (BANKS)
  ) u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .dec_valid     (dec_valid),
      .dec_entry     (dec_entry),
      .dec_kind      (dec_kind),
      .dec_reason    (dec_reason),
      .dec_part      (dec_part),
      .dec_ssaddr    (dec_ssaddr),
      .srch_valid    (srch_valid),
      .srch_entry    (srch_entry),
      .srch_sector   (srch_sector),
      .srch_chain    (srch_chain),
      .rel_valid     (rel_valid),
      .rel_set       (rel_set),
      .bank_member   (bank_member),
      .entry_head    (entry_head),
      .entry_has_next(entry_has_next),
      .entry_next    (entry_next),
      .entry_srch_hit(entry_srch_hit),
      .carry_found   (carry_found),
      .carry_tail    (carry_tail),
      .apply_valid   (apply_valid),
      .apply_entry   (apply_entry),
      .apply_kind    (apply_kind),
      .apply_reason  (apply_reason),
      .apply_sector  (apply_sector),
      .apply_part    (apply_part),
      .apply_found   (apply_found),
      .apply_tail    (apply_tail),
      .apply_recent  (apply_recent),
      .link_valid    (link_valid),
      .wake_valid    (wake_valid),
      .wake_entry    (wake_entry),
      .stream_free   (stream_free),
      .stream_part   (stream_part),
      .replay_push   (replay_push)
  );

  // ==========================================================================
  // Payloads, wakeup pick and replay lists
  // ==========================================================================
  gk_tracker_wake #(
      .NUM_SP (NUM_SP),
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .BANKS  (BANKS)
  ) u_wake (
      .clk              (clk),
      .rst_n            (rst_n),
      .accepted         (accepted),
      .pick_entry       (pick_entry),
      .sp_req_write     (sp_req_write),
      .sp_req_ssaddr    (sp_req_ssaddr),
      .sp_req_part      (sp_req_part),
      .sp_req_tag       (sp_req_tag),
      .sp_req_beat_first(sp_req_beat_first),
      .sp_req_beat_last (sp_req_beat_last),
      .sp_req_full      (sp_req_full),
      .bank_member      (bank_member),
      .entry_issue      (entry_issue),
      .entry_due        (entry_due),
      .entry_rnext      (entry_rnext),
      .entry_bank       (entry_bank),
      .entry_port       (entry_port),
      .replay_push      (replay_push),
      .push_entry       (apply_entry),
      .rlink_valid      (rlink_valid),
      .rlink_tail       (rlink_tail),
      .cand_valid       (cand_valid),
      .cand_entry       (cand_entry),
      .cand_port        (cand_port),
      .cand_write       (cand_write),
      .cand_ssaddr      (cand_ssaddr),
      .cand_part        (cand_part),
      .cand_tag         (cand_tag),
      .cand_beat_first  (cand_beat_first),
      .cand_beat_last   (cand_beat_last),
      .cand_full        (cand_full),
      .cand_take        (cand_take)
  );

  // ==========================================================================
  // Bank arbitration and lookup registers
  // ==========================================================================
  gk_tracker_lookup #(
      .NUM_SP (NUM_SP),
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .BANKS  (BANKS)
  ) u_lookup (
      .clk              (clk),
      .rst_n            (rst_n),
      .eligible         (eligible),
      .pick_entry       (pick_entry),
      .sp_req_write     (sp_req_write),
      .sp_req_ssaddr    (sp_req_ssaddr),
      .sp_req_part      (sp_req_part),
      .sp_req_tag       (sp_req_tag),
      .sp_req_beat_first(sp_req_beat_first),
      .sp_req_beat_last (sp_req_beat_last),
      .sp_req_full      (sp_req_full),
      .port_take        (port_take),
      .cand_valid       (cand_valid),
      .cand_entry       (cand_entry),
      .cand_port        (cand_port),
      .cand_write       (cand_write),
      .cand_ssaddr      (cand_ssaddr),
      .cand_part        (cand_part),
      .cand_tag         (cand_tag),
      .cand_beat_first  (cand_beat_first),
      .cand_beat_last   (cand_beat_last),
      .cand_full        (cand_full),
      .cand_take        (cand_take),
      .entry_head       (entry_head),
      .lk_valid         (lk_valid),
      .lk_ready         (lk_ready),
      .lk_entry         (lk_entry),
      .lk_op            (lk_op),
      .lk_head          (lk_head),
      .lk_ssaddr        (lk_ssaddr),
      .lk_part          (lk_part),
      .lk_port          (lk_port),
      .lk_tag           (lk_tag),
      .lk_beat_first    (lk_beat_first),
      .lk_beat_last     (lk_beat_last),
      .lk_full          (lk_full)
  );

  assign issue_load  = cand_take;
  assign issue_entry = cand_entry;

  // ==========================================================================
  // Reserve and shared pool
  // ==========================================================================
  reg     [ENTRIES-1:0] stream_sel;
  integer               stream_bank;
  always @(*) begin
    stream_sel = {ENTRIES{1'b0}};
    for (stream_bank = 0; stream_bank < BANKS; stream_bank = stream_bank + 1) begin
      if (stream_free[stream_bank]) begin
        stream_sel = stream_sel | (ONE << apply_entry[stream_bank*ENTRY_W+:ENTRY_W]);
      end
    end
  end

  wire done_release = done_tracked && entry_valid[done_entry];
  wire [RELEASES-1:0] release_valid = {done_release, stream_free};
  wire [RELEASES*PART_W-1:0] release_part = {entry_part[done_entry*PART_W+:PART_W], stream_part};
  wire [        ENTRIES-1:0] entry_freed = (done_release ? (ONE << done_entry) : {ENTRIES{1'b0}}) |
                                           stream_sel;

  gk_tracker_pool #(
      .NUM_SP  (NUM_SP),
      .NUM_PART(NUM_PART),
      .ENTRIES (ENTRIES),
      .ENTRY_W (ENTRY_W),
      .RELEASES(RELEASES)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_reserve  (cfg_reserve),
      .want         (sp_want),
      .load_valid   (sp_load_valid),
      .load_part    (sp_load_part),
      .port_ok      (sp_port_ok),
      .req_valid    (port_valid),
      .req_part     (sp_req_part),
      .eligible     (eligible),
      .pick_entry   (pick_entry),
      .accepted     (accepted),
      .entry_free   (~entry_valid),
      .entry_freed  (entry_freed),
      .release_valid(release_valid),
      .release_part (release_part),
      .held         (held),
      .part_held    (part_held)
  );

  assign idle = ~|entry_valid;

endmodule
