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

  localparam CLASS_INTERNAL = 0;
  localparam CLASS_PORT = 1;
  localparam CLASSES = 2;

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
  // Entry status, flattened
  // ==========================================================================
  wire [             ENTRIES-1:0] entry_valid;
  wire [             ENTRIES-1:0] entry_issue;
  wire [             ENTRIES-1:0] entry_due;
  wire [             ENTRIES-1:0] entry_head;
  wire [             ENTRIES-1:0] entry_has_next;
  wire [             ENTRIES-1:0] entry_srch_hit;
  wire [             ENTRIES-1:0] entry_link_hit;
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
  wire [      BANKS*SECTOR_W-1:0] dec_sector;
  wire [               BANKS-1:0] wake_valid;
  wire [       BANKS*ENTRY_W-1:0] wake_entry;
  wire [               BANKS-1:0] rlink_valid;
  wire [       BANKS*ENTRY_W-1:0] rlink_tail;
  wire [               BANKS-1:0] stream_free;
  wire [        BANKS*PART_W-1:0] stream_part;
  wire [               BANKS-1:0] replay_push;
  wire [        BANKS*NUM_SP-1:0] port_take;
  wire [               BANKS-1:0] replay_pop;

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

  // ==========================================================================
  // Port requests
  // ==========================================================================
  wire [              NUM_SP-1:0] port_valid = sp_req_valid & {NUM_SP{~init_busy}};
  wire [              NUM_SP-1:0] eligible;
  wire [      NUM_SP*ENTRY_W-1:0] pick_entry;
  reg  [              NUM_SP-1:0] accepted;
  wire [       NUM_SP*BANK_W-1:0] port_bank;
  wire [     NUM_SP*SECTOR_W-1:0] port_sector;

  genvar sp;
  generate
    for (sp = 0; sp < NUM_SP; sp = sp + 1) begin : g_port_bank
      assign port_bank[sp*BANK_W+:BANK_W] = sp_req_ssaddr[sp*SSADDR_W+SUB_W+:BANK_W];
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
      if (apply_valid_reg[sel_bank]) begin
        apply_sel = apply_sel | (ONE << apply_entry_reg[sel_bank*ENTRY_W+:ENTRY_W]);
      end
      if (link_valid[sel_bank]) begin
        link_sel = link_sel | (ONE << apply_tail_reg[sel_bank*ENTRY_W+:ENTRY_W]);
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
  genvar entry;
  genvar bank;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      gk_tracker_entry #(
          .NUM_SP (NUM_SP),
          .ENTRY_W(ENTRY_W),
          .SET_W  (SET_W),
          .BANKS  (BANKS)
      ) u_entry (
          .clk         (clk),
          .rst_n       (rst_n),
          .alloc_sel   (alloc_sel[entry*NUM_SP+:NUM_SP]),
          .alloc_sector(port_sector),
          .alloc_part  (sp_req_part),
          .issue_sel   (issue_sel[entry]),
          .apply_sel   (apply_sel[entry]),
          .link_sel    (link_sel[entry]),
          .wake_sel    (wake_sel[entry]),
          .rlink_sel   (rlink_sel[entry]),
          .done_sel    (done_sel[entry]),
          .dec_chain   (dec_chain),
          .dec_sector  (dec_sector),
          .apply_entry (apply_entry_reg),
          .apply_kind  (apply_kind_reg),
          .apply_reason(apply_reason_reg),
          .apply_found (apply_found_reg),
          .apply_recent(apply_recent),
          .srch_valid  (srch_valid),
          .srch_sector (srch_sector),
          .rel_valid   (rel_valid),
          .rel_set     (rel_set),
          .state       (entry_state[entry*3+:3]),
          .valid       (entry_valid[entry]),
          .issue_wait  (entry_issue[entry]),
          .replay_due  (entry_due[entry]),
          .in_chain    (entry_chained[entry]),
          .head        (entry_head[entry]),
          .has_next    (entry_has_next[entry]),
          .next        (entry_next[entry*ENTRY_W+:ENTRY_W]),
          .rnext       (entry_rnext[entry*ENTRY_W+:ENTRY_W]),
          .bank        (entry_bank[entry*BANK_W+:BANK_W]),
          .srch_hit    (entry_srch_hit[entry]),
          .link_hit    (entry_link_hit[entry]),
          .sector      (entry_sector[entry*SECTOR_W+:SECTOR_W]),
          .part        (entry_part[entry*PART_W+:PART_W]),
          .port        (entry_port[entry*2+:2])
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
      wire leaves = applied && releases_owner;
      wire new_tail = applied && ((kind == `GK_DEC_CHAIN) ||
                                  ((kind == `GK_DEC_REPLAY) && !entry_has_next[entry_sel]));

      assign leave_mask[bank*ENTRIES+:ENTRIES] = leaves ? (ONE << entry_sel) : {ENTRIES{1'b0}};
      assign apply_holds[bank] = applied && ((kind == `GK_DEC_CHAIN) || (kind == `GK_DEC_REPLAY));

      // ----------------------------------------------------------------------
      // Link search
      // ----------------------------------------------------------------------
      wire [ENTRIES-1:0] tail_hits = entry_link_hit & member & ~(ONE << dec_sel) &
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
        apply_part_reg[bank*PART_W+:PART_W]       <= dec_part[bank*PART_W+:PART_W];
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
                                ~(ONE << srch_sel) & ~leave_mask[bank*ENTRIES+:ENTRIES];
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
  // Payload RAMs, one per slave port
  // ==========================================================================
  // Each port writes the payload of the entries it allocates into its own
  // RAM, so no RAM takes more than one write per cycle. An entry's port
  // number chooses the RAM that holds it.
  wire                        read_valid;
  wire [         ENTRY_W-1:0] read_entry;
  wire [NUM_SP*PAYLOAD_W-1:0] read_word;
  reg                         read_valid_reg;
  reg  [         ENTRY_W-1:0] read_entry_reg;
  reg  [          BANK_W-1:0] read_bank_reg;
  reg  [                 1:0] read_port_reg;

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
          .WIDTH (PAYLOAD_W),
          .DEPTH (ENTRIES),
          .ADDR_W(ENTRY_W)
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
  wire [BANKS-1:0] cand_valid;
  wire [BANKS*ENTRY_W-1:0] cand_entry;
  wire [BANKS*PAYLOAD_W-1:0] cand_payload;
  wire [BANKS*2-1:0] cand_port;
  wire [BANKS-1:0] cand_take;
  wire [BANKS-1:0] head_due;
  wire [BANKS*ENTRY_W-1:0] list_head;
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

      wire [ENTRY_W-1:0] push_entry = apply_entry_reg[bank*ENTRY_W+:ENTRY_W];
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
      // Picked entry, from the RAM or from the stage register
      // ----------------------------------------------------------------------
      reg                  stage_valid_reg;
      reg  [  ENTRY_W-1:0] stage_entry_reg;
      reg  [          1:0] stage_port_reg;
      reg  [PAYLOAD_W-1:0] stage_payload_reg;

      wire                 arrive = read_valid_reg && (read_bank_reg == bank);

      assign cand_valid[bank] = stage_valid_reg || arrive;
      assign cand_entry[bank*ENTRY_W+:ENTRY_W] = stage_valid_reg ? stage_entry_reg : read_entry_reg;
      assign cand_port[bank*2+:2] = stage_valid_reg ? stage_port_reg : read_port_reg;
      assign cand_payload[bank*PAYLOAD_W+:PAYLOAD_W] = stage_valid_reg ? stage_payload_reg :
          read_payload;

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

      // ----------------------------------------------------------------------
      // Requesters
      // ----------------------------------------------------------------------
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
      // The class grant is used one-hot
      /* verilator lint_off UNUSEDSIGNAL */
      wire                class_idx;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [  NUM_SP-1:0] port_grant;
      wire [SP_IDX_W-1:0] port_idx;

      assign class_req[CLASS_INTERNAL] = cand_valid[bank];
      assign class_req[CLASS_PORT]     = |port_req;

      gk_rr_arb #(
          .N    (CLASSES),
          .IDX_W(1)
      ) u_class_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (class_req),
          .advance  (slot_free),
          .grant    (class_grant),
          .grant_idx(class_idx)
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

      wire take_internal = slot_free && class_grant[CLASS_INTERNAL];
      wire take_port = slot_free && class_grant[CLASS_PORT];
      wire [PAYLOAD_W-1:0] payload = cand_payload[bank*PAYLOAD_W+:PAYLOAD_W];

      assign cand_take[bank]                    = take_internal;
      assign issue_load[bank]                   = take_internal;
      assign issue_entry[bank*ENTRY_W+:ENTRY_W] = cand_entry[bank*ENTRY_W+:ENTRY_W];
      assign port_take[bank*NUM_SP+:NUM_SP]     = take_port ? port_grant : {NUM_SP{1'b0}};

      // ----------------------------------------------------------------------
      // Lookup register
      // ----------------------------------------------------------------------
      wire [ENTRY_W-1:0] internal_idx = cand_entry[bank*ENTRY_W+:ENTRY_W];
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
        end else if (take_internal) begin
          lk_valid_reg[bank] <= 1'b1;
          lk_entry_reg[bank*ENTRY_W+:ENTRY_W] <= internal_idx;
          lk_op_reg[bank*OP_W+:OP_W] <= payload[P_WRITE] ? `GK_OP_WRITE : `GK_OP_READ;
          lk_head_reg[bank] <= entry_head[internal_idx];
          lk_ssaddr_reg[bank*SSADDR_W+:SSADDR_W] <= payload[P_SSADDR+:SSADDR_W];
          lk_part_reg[bank*PART_W+:PART_W] <= payload[P_PART+:PART_W];
          lk_port_reg[bank*2+:2] <= cand_port[bank*2+:2];
          lk_tag_reg[bank*TAG_W+:TAG_W] <= payload[P_TAG+:TAG_W];
          lk_first_reg[bank*BEAT_W+:BEAT_W] <= payload[P_FIRST+:BEAT_W];
          lk_last_reg[bank*BEAT_W+:BEAT_W] <= payload[P_LAST+:BEAT_W];
          lk_full_reg[bank] <= payload[P_FULL];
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
  reg     [ENTRIES-1:0] stream_sel;
  integer               stream_bank;
  always @(*) begin
    stream_sel = {ENTRIES{1'b0}};
    for (stream_bank = 0; stream_bank < BANKS; stream_bank = stream_bank + 1) begin
      if (stream_free[stream_bank]) begin
        stream_sel = stream_sel | (ONE << apply_entry_reg[stream_bank*ENTRY_W+:ENTRY_W]);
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
      .held         (held)
  );

  assign idle = ~|entry_valid;

endmodule
