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
    // The subsector bits of the decided lookup are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [BANKS*`GK_SSADDR_W-1:0] dec_ssaddr,
    /* verilator lint_on UNUSEDSIGNAL */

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
    output wire idle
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
  localparam OP_W = `GK_OP_W;
  localparam SP_IDX_W = (NUM_SP > 1) ? $clog2(NUM_SP) : 1;
  localparam RELEASES = BANKS + 1;
  localparam REL_HISTORY = 5;

  localparam CLASS_ISSUE = 0;
  localparam CLASS_REPLAY = 1;
  localparam CLASS_PORT = 2;
  localparam CLASSES = 3;

  // ==========================================================================
  // Entry status and payload, flattened
  // ==========================================================================
  wire [             ENTRIES-1:0] entry_valid;
  wire [             ENTRIES-1:0] entry_issue;
  wire [             ENTRIES-1:0] entry_due;
  wire [             ENTRIES-1:0] entry_head;
  wire [             ENTRIES-1:0] entry_has_next;
  wire [             ENTRIES-1:0] entry_srch_hit;
  wire [             ENTRIES-1:0] entry_link_hit;
  wire [             ENTRIES-1:0] entry_write;
  wire [             ENTRIES-1:0] entry_full;
  wire [     ENTRIES*ENTRY_W-1:0] entry_next;
  wire [     ENTRIES*ENTRY_W-1:0] entry_rnext;
  wire [      ENTRIES*BANK_W-1:0] entry_bank;
  wire [    ENTRIES*SSADDR_W-1:0] entry_ssaddr;
  wire [      ENTRIES*PART_W-1:0] entry_part;
  wire [           ENTRIES*2-1:0] entry_port;
  wire [       ENTRIES*TAG_W-1:0] entry_tag;
  wire [      ENTRIES*BEAT_W-1:0] entry_first;
  wire [      ENTRIES*BEAT_W-1:0] entry_last;

  // Chain membership, states and held counts are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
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
  wire [      BANKS*SECTOR_W-1:0] dec_sector;
  reg  [               BANKS-1:0] apply_valid_reg;
  reg  [       BANKS*ENTRY_W-1:0] apply_entry_reg;
  reg  [         BANKS*DEC_W-1:0] apply_kind_reg;
  reg  [         BANKS*RPL_W-1:0] apply_reason_reg;
  reg  [      BANKS*SECTOR_W-1:0] apply_sector_reg;
  reg  [        BANKS*PART_W-1:0] apply_part_reg;
  reg  [               BANKS-1:0] apply_found_reg;
  reg  [       BANKS*ENTRY_W-1:0] apply_tail_reg;
  wire [               BANKS-1:0] apply_recent;
  wire [               BANKS-1:0] link_valid;
  wire [               BANKS-1:0] dec_chain;
  wire [               BANKS-1:0] found_next;
  wire [       BANKS*ENTRY_W-1:0] tail_next;
  wire [       BANKS*ENTRIES-1:0] leave_mask;
  wire [               BANKS-1:0] apply_holds;
  wire [               BANKS-1:0] wake_valid;
  wire [       BANKS*ENTRY_W-1:0] wake_entry;
  wire [               BANKS-1:0] rlink_valid;
  wire [       BANKS*ENTRY_W-1:0] rlink_tail;
  wire [       BANKS*ENTRY_W-1:0] rlink_entry;
  wire [               BANKS-1:0] stream_free;
  wire [        BANKS*PART_W-1:0] stream_part;
  wire [               BANKS-1:0] replay_push;
  wire [        BANKS*NUM_SP-1:0] port_take;

  // ==========================================================================
  // Port requests
  // ==========================================================================
  wire [              NUM_SP-1:0] port_valid = sp_req_valid & {NUM_SP{~init_busy}};
  wire [              NUM_SP-1:0] eligible;
  wire [      NUM_SP*ENTRY_W-1:0] pick_entry;
  reg  [              NUM_SP-1:0] accepted;
  wire [       NUM_SP*BANK_W-1:0] port_bank;

  genvar sp;
  generate
    for (sp = 0; sp < NUM_SP; sp = sp + 1) begin : g_port_bank
      assign port_bank[sp*BANK_W+:BANK_W] = sp_req_ssaddr[sp*SSADDR_W+SUB_W+:BANK_W];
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
  // Entries
  // ==========================================================================
  genvar entry;
  genvar bank;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      gk_tracker_entry #(
          .INDEX  (entry),
          .NUM_SP (NUM_SP),
          .ENTRY_W(ENTRY_W),
          .SET_W  (SET_W),
          .BANKS  (BANKS)
      ) u_entry (
          .clk             (clk),
          .rst_n           (rst_n),
          .alloc_accept    (accepted),
          .alloc_entry     (pick_entry),
          .alloc_write     (sp_req_write),
          .alloc_ssaddr    (sp_req_ssaddr),
          .alloc_part      (sp_req_part),
          .alloc_tag       (sp_req_tag),
          .alloc_beat_first(sp_req_beat_first),
          .alloc_beat_last (sp_req_beat_last),
          .alloc_full      (sp_req_full),
          .issue_load      (issue_load),
          .issue_entry     (issue_entry),
          .dec_chain       (dec_chain),
          .dec_sector      (dec_sector),
          .apply_valid     (apply_valid_reg),
          .apply_entry     (apply_entry_reg),
          .apply_kind      (apply_kind_reg),
          .apply_reason    (apply_reason_reg),
          .apply_found     (apply_found_reg),
          .apply_recent    (apply_recent),
          .link_valid      (link_valid),
          .link_tail       (apply_tail_reg),
          .wake_valid      (wake_valid),
          .wake_entry      (wake_entry),
          .rlink_valid     (rlink_valid),
          .rlink_tail      (rlink_tail),
          .rlink_entry     (rlink_entry),
          .srch_valid      (srch_valid),
          .srch_entry      (srch_entry),
          .srch_sector     (srch_sector),
          .done_valid      (done_valid),
          .done_entry      (done_entry),
          .rel_valid       (rel_valid),
          .rel_set         (rel_set),
          .state           (entry_state[entry*3+:3]),
          .valid           (entry_valid[entry]),
          .issue_wait      (entry_issue[entry]),
          .replay_due      (entry_due[entry]),
          .in_chain        (entry_chained[entry]),
          .head            (entry_head[entry]),
          .has_next        (entry_has_next[entry]),
          .next            (entry_next[entry*ENTRY_W+:ENTRY_W]),
          .rnext           (entry_rnext[entry*ENTRY_W+:ENTRY_W]),
          .bank            (entry_bank[entry*BANK_W+:BANK_W]),
          .srch_hit        (entry_srch_hit[entry]),
          .link_hit        (entry_link_hit[entry]),
          .write           (entry_write[entry]),
          .ssaddr          (entry_ssaddr[entry*SSADDR_W+:SSADDR_W]),
          .part            (entry_part[entry*PART_W+:PART_W]),
          .port            (entry_port[entry*2+:2]),
          .tag             (entry_tag[entry*TAG_W+:TAG_W]),
          .beat_first      (entry_first[entry*BEAT_W+:BEAT_W]),
          .beat_last       (entry_last[entry*BEAT_W+:BEAT_W]),
          .full            (entry_full[entry])
      );

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_member
        assign bank_member[bank*ENTRIES+entry] =
            entry_valid[entry] && (entry_bank[entry*BANK_W+:BANK_W] == bank);
      end
    end
  endgenerate

  // ==========================================================================
  // Recent record releases
  // ==========================================================================
  reg [      REL_HISTORY-1:0] rel_history_valid;
  reg [REL_HISTORY*SET_W-1:0] rel_history_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_history_valid <= {REL_HISTORY{1'b0}};
      rel_history_set   <= {(REL_HISTORY * SET_W) {1'b0}};
    end else begin
      rel_history_valid <= {rel_history_valid[REL_HISTORY-2:0], rel_valid};
      rel_history_set   <= {rel_history_set[(REL_HISTORY-1)*SET_W-1:0], rel_set};
    end
  end

  // ==========================================================================
  // Decisions: link search as presented, applied from registers
  // ==========================================================================
  // A decision is applied one cycle after the bank presents it, so the link
  // search and the sector search see the entries one decision late. Both
  // take the registered decision of their bank into account: a decision
  // that leaves the chain is masked out, and one that makes its entry the
  // sector's tail is matched directly.

  function automatic [ENTRY_W-1:0] encode;
    input [ENTRIES-1:0] onehot;
    integer index;
    begin
      encode = {ENTRY_W{1'b0}};
      for (index = 0; index < ENTRIES; index = index + 1) begin
        if (onehot[index]) begin
          encode = encode | index[ENTRY_W-1:0];
        end
      end
    end
  endfunction

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_dec
      wire [ENTRIES-1:0] member = bank_member[bank*ENTRIES+:ENTRIES];
      wire [ENTRY_W-1:0] dec_sel = dec_entry[bank*ENTRY_W+:ENTRY_W];
      wire [DEC_W-1:0] dec_type = dec_kind[bank*DEC_W+:DEC_W];
      // The bank's T6 register carries the sector, so no entry is read here
      wire [SECTOR_W-1:0] sector = dec_ssaddr[bank*SSADDR_W+SUB_W+:SECTOR_W];

      wire applied = apply_valid_reg[bank];
      wire [ENTRY_W-1:0] entry_sel = apply_entry_reg[bank*ENTRY_W+:ENTRY_W];
      wire [DEC_W-1:0] kind = apply_kind_reg[bank*DEC_W+:DEC_W];
      wire [RPL_W-1:0] reason = apply_reason_reg[bank*RPL_W+:RPL_W];
      wire [SECTOR_W-1:0] applied_sector = apply_sector_reg[bank*SECTOR_W+:SECTOR_W];
      wire [SET_W-1:0] set = applied_sector[SET_W-1:0];
      wire releases_owner = (kind == `GK_DEC_STREAM) || (kind == `GK_DEC_DISPATCH);

      // ----------------------------------------------------------------------
      // Effect of the registered decision on the chains
      // ----------------------------------------------------------------------
      wire [ENTRIES-1:0] applied_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << entry_sel;
      wire leaves = applied && releases_owner;
      wire new_tail = applied && ((kind == `GK_DEC_CHAIN) ||
                                  ((kind == `GK_DEC_REPLAY) && !entry_has_next[entry_sel]));

      assign leave_mask[bank*ENTRIES+:ENTRIES] = leaves ? applied_onehot : {ENTRIES{1'b0}};
      assign apply_holds[bank] = applied && ((kind == `GK_DEC_CHAIN) || (kind == `GK_DEC_REPLAY));

      // ----------------------------------------------------------------------
      // Link search
      // ----------------------------------------------------------------------
      wire [ENTRIES-1:0] dec_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << dec_sel;
      wire [ENTRIES-1:0] tail_hits = entry_link_hit & member & ~dec_onehot &
                                     ~leave_mask[bank*ENTRIES+:ENTRIES];
      wire tail_forward = new_tail && (applied_sector == sector);

      assign dec_sector[bank*SECTOR_W+:SECTOR_W] = sector;
      assign dec_chain[bank] = dec_valid[bank] && (dec_type == `GK_DEC_CHAIN);
      assign found_next[bank] = dec_chain[bank] && (tail_forward || (|tail_hits));
      assign tail_next[bank*ENTRY_W+:ENTRY_W] = tail_forward ? entry_sel : encode(tail_hits);

      // ----------------------------------------------------------------------
      // Decision register
      // ----------------------------------------------------------------------
      always @(posedge clk) begin
        if (!rst_n) begin
          apply_valid_reg[bank] <= 1'b0;
          apply_found_reg[bank] <= 1'b0;
        end else begin
          apply_valid_reg[bank] <= dec_valid[bank];
          apply_found_reg[bank] <= found_next[bank];
        end
        apply_entry_reg[bank*ENTRY_W+:ENTRY_W]    <= dec_sel;
        apply_kind_reg[bank*DEC_W+:DEC_W]         <= dec_type;
        apply_reason_reg[bank*RPL_W+:RPL_W]       <= dec_reason[bank*RPL_W+:RPL_W];
        apply_sector_reg[bank*SECTOR_W+:SECTOR_W] <= sector;
        apply_part_reg[bank*PART_W+:PART_W]       <= entry_part[dec_sel*PART_W+:PART_W];
        apply_tail_reg[bank*ENTRY_W+:ENTRY_W]     <= tail_next[bank*ENTRY_W+:ENTRY_W];
      end

      // ----------------------------------------------------------------------
      // Application
      // ----------------------------------------------------------------------
      reg recent;
      integer age;
      always @(*) begin
        recent = rel_valid && (rel_set == set);
        for (age = 0; age < REL_HISTORY; age = age + 1) begin
          if (rel_history_valid[age] && (rel_history_set[age*SET_W+:SET_W] == set)) begin
            recent = 1'b1;
          end
        end
      end

      assign apply_recent[bank] = recent;
      assign link_valid[bank] = applied && apply_found_reg[bank];

      // the head's successor becomes head when ownership ends
      assign wake_valid[bank] = applied && releases_owner && entry_head[entry_sel] &&
                                entry_has_next[entry_sel];
      assign wake_entry[bank*ENTRY_W+:ENTRY_W] = entry_next[entry_sel*ENTRY_W+:ENTRY_W];

      assign stream_free[bank] = applied && (kind == `GK_DEC_STREAM);
      assign stream_part[bank*PART_W+:PART_W] = apply_part_reg[bank*PART_W+:PART_W];
      assign replay_push[bank] = applied && (kind == `GK_DEC_REPLAY) &&
                                 (reason != `GK_RPL_INFLIGHT);
    end
  endgenerate

  // ==========================================================================
  // Sector search answer
  // ==========================================================================
  reg [BANKS-1:0] srch_chain_reg;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_srch
      wire [ENTRY_W-1:0] srch_sel = srch_entry[bank*ENTRY_W+:ENTRY_W];
      wire [SECTOR_W-1:0] sector = srch_sector[bank*SECTOR_W+:SECTOR_W];
      wire [ENTRIES-1:0] hits = entry_srch_hit & bank_member[bank*ENTRIES+:ENTRIES] &
                                ~leave_mask[bank*ENTRIES+:ENTRIES];
      wire forward = apply_holds[bank] &&
                     (apply_sector_reg[bank*SECTOR_W+:SECTOR_W] == sector) &&
                     (apply_entry_reg[bank*ENTRY_W+:ENTRY_W] != srch_sel);

      always @(posedge clk) begin
        if (!rst_n) begin
          srch_chain_reg[bank] <= 1'b0;
        end else begin
          srch_chain_reg[bank] <= srch_valid[bank] && ((|hits) || forward);
        end
      end
    end
  endgenerate

  assign srch_chain = srch_chain_reg;

  // ==========================================================================
  // Bank arbitration, replay lists and lookup registers
  // ==========================================================================
  reg [         BANKS-1:0] lk_valid_reg;
  reg [ BANKS*ENTRY_W-1:0] lk_entry_reg;
  reg [    BANKS*OP_W-1:0] lk_op_reg;
  reg [         BANKS-1:0] lk_head_reg;
  reg [BANKS*SSADDR_W-1:0] lk_ssaddr_reg;
  reg [  BANKS*PART_W-1:0] lk_part_reg;
  reg [       BANKS*2-1:0] lk_port_reg;
  reg [   BANKS*TAG_W-1:0] lk_tag_reg;
  reg [  BANKS*BEAT_W-1:0] lk_first_reg;
  reg [  BANKS*BEAT_W-1:0] lk_last_reg;
  reg [         BANKS-1:0] lk_full_reg;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [ENTRIES-1:0] member = bank_member[bank*ENTRIES+:ENTRIES];

      // ----------------------------------------------------------------------
      // Replay list, oldest first
      // ----------------------------------------------------------------------
      reg list_busy_reg;
      reg [ENTRY_W-1:0] list_head_reg;
      reg [ENTRY_W-1:0] list_tail_reg;

      wire head_due = list_busy_reg && entry_due[list_head_reg] && member[list_head_reg];
      wire [ENTRY_W-1:0] push_entry = apply_entry_reg[bank*ENTRY_W+:ENTRY_W];
      wire push = replay_push[bank];
      wire pop;
      wire pop_last = pop && (list_head_reg == list_tail_reg);
      wire [ENTRY_W-1:0] head_after = entry_rnext[list_head_reg*ENTRY_W+:ENTRY_W];

      assign rlink_valid[bank]                  = push && list_busy_reg && !pop_last;
      assign rlink_tail[bank*ENTRY_W+:ENTRY_W]  = list_tail_reg;
      assign rlink_entry[bank*ENTRY_W+:ENTRY_W] = push_entry;

      always @(posedge clk) begin
        if (!rst_n) begin
          list_busy_reg <= 1'b0;
          list_head_reg <= {ENTRY_W{1'b0}};
          list_tail_reg <= {ENTRY_W{1'b0}};
        end else if (push) begin
          list_tail_reg <= push_entry;
          if (!list_busy_reg || pop_last) begin
            list_busy_reg <= 1'b1;
            list_head_reg <= push_entry;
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
      // Requesters
      // ----------------------------------------------------------------------
      wire [ENTRIES-1:0] issue_req = entry_issue & member;
      reg [NUM_SP-1:0] port_req;

      integer req_port;
      always @(*) begin
        for (req_port = 0; req_port < NUM_SP; req_port = req_port + 1) begin
          port_req[req_port] = eligible[req_port] && (port_bank[req_port*BANK_W+:BANK_W] == bank);
        end
      end

      wire                slot_free = !lk_valid_reg[bank] || lk_ready[bank];
      wire [ CLASSES-1:0] class_req;
      wire [ CLASSES-1:0] class_grant;
      wire [ ENTRY_W-1:0] issue_idx;
      // The class grant is used one-hot and the entry grant by index
      /* verilator lint_off UNUSEDSIGNAL */
      wire [         1:0] class_idx;
      wire [ ENTRIES-1:0] issue_grant;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [  NUM_SP-1:0] port_grant;
      wire [SP_IDX_W-1:0] port_idx;

      assign class_req[CLASS_ISSUE]  = |issue_req;
      assign class_req[CLASS_REPLAY] = head_due;
      assign class_req[CLASS_PORT]   = |port_req;

      gk_rr_arb #(
          .N    (CLASSES),
          .IDX_W(2)
      ) u_class_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (class_req),
          .advance  (slot_free),
          .grant    (class_grant),
          .grant_idx(class_idx)
      );

      gk_rr_arb #(
          .N    (ENTRIES),
          .IDX_W(ENTRY_W)
      ) u_issue_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (issue_req),
          .advance  (slot_free && class_grant[CLASS_ISSUE]),
          .grant    (issue_grant),
          .grant_idx(issue_idx)
      );

      gk_rr_arb #(
          .N    (NUM_SP),
          .IDX_W(SP_IDX_W)
      ) u_port_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (port_req),
          .advance  (slot_free && class_grant[CLASS_PORT]),
          .grant    (port_grant),
          .grant_idx(port_idx)
      );

      wire               take_issue = slot_free && class_grant[CLASS_ISSUE];
      wire               take_replay = slot_free && class_grant[CLASS_REPLAY];
      wire               take_port = slot_free && class_grant[CLASS_PORT];
      wire [ENTRY_W-1:0] internal_idx = take_issue ? issue_idx : list_head_reg;

      assign pop                                = take_replay;
      assign issue_load[bank]                   = take_issue || take_replay;
      assign issue_entry[bank*ENTRY_W+:ENTRY_W] = internal_idx;
      assign port_take[bank*NUM_SP+:NUM_SP]     = take_port ? port_grant : {NUM_SP{1'b0}};

      // ----------------------------------------------------------------------
      // Lookup register
      // ----------------------------------------------------------------------
      wire [1:0] port_number = {{(2 - SP_IDX_W) {1'b0}}, port_idx};

      always @(posedge clk) begin
        if (!rst_n) begin
          lk_valid_reg[bank]                     <= 1'b0;
          lk_entry_reg[bank*ENTRY_W+:ENTRY_W]    <= {ENTRY_W{1'b0}};
          lk_op_reg[bank*OP_W+:OP_W]             <= {OP_W{1'b0}};
          lk_head_reg[bank]                      <= 1'b0;
          lk_ssaddr_reg[bank*SSADDR_W+:SSADDR_W] <= {SSADDR_W{1'b0}};
          lk_part_reg[bank*PART_W+:PART_W]       <= {PART_W{1'b0}};
          lk_port_reg[bank*2+:2]                 <= 2'd0;
          lk_tag_reg[bank*TAG_W+:TAG_W]          <= {TAG_W{1'b0}};
          lk_first_reg[bank*BEAT_W+:BEAT_W]      <= {BEAT_W{1'b0}};
          lk_last_reg[bank*BEAT_W+:BEAT_W]       <= {BEAT_W{1'b0}};
          lk_full_reg[bank]                      <= 1'b0;
        end else if (take_port) begin
          lk_valid_reg[bank] <= 1'b1;
          lk_entry_reg[bank*ENTRY_W+:ENTRY_W] <= pick_entry[port_idx*ENTRY_W+:ENTRY_W];
          lk_op_reg[bank*OP_W+:OP_W] <= sp_req_write[port_idx] ? `GK_OP_WRITE : `GK_OP_READ;
          lk_head_reg[bank] <= 1'b0;
          lk_ssaddr_reg[bank*SSADDR_W+:SSADDR_W] <= sp_req_ssaddr[port_idx*SSADDR_W+:SSADDR_W];
          lk_part_reg[bank*PART_W+:PART_W] <= sp_req_part[port_idx*PART_W+:PART_W];
          lk_port_reg[bank*2+:2] <= port_number;
          lk_tag_reg[bank*TAG_W+:TAG_W] <= sp_req_tag[port_idx*TAG_W+:TAG_W];
          lk_first_reg[bank*BEAT_W+:BEAT_W] <= sp_req_beat_first[port_idx*BEAT_W+:BEAT_W];
          lk_last_reg[bank*BEAT_W+:BEAT_W] <= sp_req_beat_last[port_idx*BEAT_W+:BEAT_W];
          lk_full_reg[bank] <= sp_req_full[port_idx];
        end else if (issue_load[bank]) begin
          lk_valid_reg[bank] <= 1'b1;
          lk_entry_reg[bank*ENTRY_W+:ENTRY_W] <= internal_idx;
          lk_op_reg[bank*OP_W+:OP_W] <= entry_write[internal_idx] ? `GK_OP_WRITE : `GK_OP_READ;
          lk_head_reg[bank] <= entry_head[internal_idx];
          lk_ssaddr_reg[bank*SSADDR_W+:SSADDR_W] <= entry_ssaddr[internal_idx*SSADDR_W+:SSADDR_W];
          lk_part_reg[bank*PART_W+:PART_W] <= entry_part[internal_idx*PART_W+:PART_W];
          lk_port_reg[bank*2+:2] <= entry_port[internal_idx*2+:2];
          lk_tag_reg[bank*TAG_W+:TAG_W] <= entry_tag[internal_idx*TAG_W+:TAG_W];
          lk_first_reg[bank*BEAT_W+:BEAT_W] <= entry_first[internal_idx*BEAT_W+:BEAT_W];
          lk_last_reg[bank*BEAT_W+:BEAT_W] <= entry_last[internal_idx*BEAT_W+:BEAT_W];
          lk_full_reg[bank] <= entry_full[internal_idx];
        end else if (lk_ready[bank]) begin
          lk_valid_reg[bank] <= 1'b0;
        end
      end
    end
  endgenerate

  assign lk_valid      = lk_valid_reg;
  assign lk_entry      = lk_entry_reg;
  assign lk_op         = lk_op_reg;
  assign lk_head       = lk_head_reg;
  assign lk_ssaddr     = lk_ssaddr_reg;
  assign lk_part       = lk_part_reg;
  assign lk_port       = lk_port_reg;
  assign lk_tag        = lk_tag_reg;
  assign lk_beat_first = lk_first_reg;
  assign lk_beat_last  = lk_last_reg;
  assign lk_full       = lk_full_reg;

  // ==========================================================================
  // Reserve and shared pool
  // ==========================================================================
  // Entry numbers from ENTRIES up belong to the maintenance engine, and
  // their completions are ignored
  localparam integer ENTRY_LIMIT_I = ENTRIES;
  localparam [ENTRY_W:0] ENTRY_LIMIT = ENTRY_LIMIT_I[ENTRY_W:0];
  wire                   done_tracked = done_valid && ({1'b0, done_entry} < ENTRY_LIMIT);
  wire                   done_release = done_tracked && entry_valid[done_entry];
  wire    [RELEASES-1:0] release_valid = {done_release, stream_free};
  reg     [ ENTRIES-1:0] entry_freed;

  integer                free_bank;
  integer                free_entry;
  always @(*) begin
    for (free_entry = 0; free_entry < ENTRIES; free_entry = free_entry + 1) begin
      entry_freed[free_entry] = done_release && (done_entry == free_entry[ENTRY_W-1:0]);
      for (free_bank = 0; free_bank < BANKS; free_bank = free_bank + 1) begin
        if (stream_free[free_bank] &&
            (apply_entry_reg[free_bank*ENTRY_W+:ENTRY_W] == free_entry[ENTRY_W-1:0])) begin
          entry_freed[free_entry] = 1'b1;
        end
      end
    end
  end
  wire [RELEASES*PART_W-1:0] release_part = {entry_part[done_entry*PART_W+:PART_W], stream_part};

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
      .held         (held)
  );

  assign idle = ~|entry_valid;

endmodule
