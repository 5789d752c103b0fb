// ============================================================================
// gk_fill_engine.v : fill buffers, merges, write-back records and read-outs
// ============================================================================
`include "gk_defs.vh"

module gk_fill_engine #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter NUM_NP  = `GK_NUM_NP,
    parameter BANKS   = `GK_BANKS,
    parameter SET_W   = `GK_SET_W,
    parameter WAYS    = `GK_WAYS,
    parameter WAY_W   = `GK_WAY_W,
    parameter ENTRY_W = `GK_TRK_W,
    parameter NEAR_AW = `GK_NEAR_AW,
    parameter NUM_PART = `GK_NUM_PART,
    parameter ENTRIES  = `GK_TRK
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Owner dispatch from the tag banks (T6)
    // ------------------------------------------------------------------------
    input  wire [               BANKS-1:0] fe_valid,
    input  wire [       BANKS*ENTRY_W-1:0] fe_entry,
    input  wire [   BANKS*`GK_FE_OP_W-1:0] fe_op,
    input  wire [  BANKS*`GK_SSADDR_W-1:0] fe_ssaddr,
    input  wire [    BANKS*`GK_PART_W-1:0] fe_part,
    input  wire [             BANKS*2-1:0] fe_port,
    input  wire [BANKS*`GK_PORT_TAG_W-1:0] fe_tag,
    input  wire [    BANKS*`GK_BEAT_W-1:0] fe_beat_first,
    input  wire [    BANKS*`GK_BEAT_W-1:0] fe_beat_last,
    input  wire [         BANKS*WAY_W-1:0] fe_way,
    input  wire [               BANKS-1:0] fe_wb_valid,
    input  wire [  BANKS*`GK_SECTOR_W-1:0] fe_wb_sector,
    input  wire [      BANKS*`GK_SUBS-1:0] fe_wb_mask,
    input  wire [      BANKS*`GK_SUBS-1:0] fe_wb_poison,
    input  wire [    BANKS*`GK_PART_W-1:0] fe_wb_part,
    output wire [               BANKS-1:0] fe_credit,

    // ------------------------------------------------------------------------
    // Record search from the tag banks (issued T3, answered T4)
    // ------------------------------------------------------------------------
    input  wire [          BANKS-1:0] fsrch_valid,
    input  wire [    BANKS*SET_W-1:0] fsrch_set,
    input  wire [BANKS*`GK_SUB_W-1:0] fsrch_sub,
    output wire [     BANKS*WAYS-1:0] fsrch_busy_ways,
    output wire [     BANKS*WAYS-1:0] fsrch_busy_sub,

    // ------------------------------------------------------------------------
    // Tracker completion and record release
    // ------------------------------------------------------------------------
    output wire               done_valid,
    output wire [ENTRY_W-1:0] done_entry,
    output wire               rel_valid,
    output wire [  SET_W-1:0] rel_set,

    // ------------------------------------------------------------------------
    // Slave port write data buffers and write completion
    // ------------------------------------------------------------------------
    output wire [               NUM_SP-1:0] wdb_rd_valid,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] wdb_rd_tag,
    output wire [    NUM_SP*`GK_BEAT_W-1:0] wdb_rd_beat,
    input  wire [ NUM_SP*`GK_MP_DATA_W-1:0] wdb_rd_data,
    input  wire [ NUM_SP*`GK_MP_STRB_W-1:0] wdb_rd_strb,
    output wire [               NUM_SP-1:0] wdone_valid,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] wdone_tag,
    output wire [             NUM_SP*2-1:0] wdone_resp,

    // ------------------------------------------------------------------------
    // Read data to the slave ports (fill forwarding)
    // ------------------------------------------------------------------------
    output wire [               NUM_SP-1:0] rd_valid,
    input  wire [               NUM_SP-1:0] rd_ready,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] rd_tag,
    output wire [    NUM_SP*`GK_BEAT_W-1:0] rd_beat,
    output wire [ NUM_SP*`GK_MP_DATA_W-1:0] rd_data,
    output wire [               NUM_SP-1:0] rd_poison,
    output wire [             NUM_SP*2-1:0] rd_resp,

    // ------------------------------------------------------------------------
    // Near scheduler: writes, read-outs and their responses
    // ------------------------------------------------------------------------
    output wire                             nw_valid,
    input  wire                             nw_ready,
    output wire [              NEAR_AW-1:0] nw_addr,
    output wire [       `GK_FILL_BUF_W-1:0] nw_buf,
    output wire [           `GK_BEAT_W-1:0] nw_beat_first,
    output wire [           `GK_BEAT_W-1:0] nw_beat_last,
    output wire [               NUM_NP-1:0] nwd_valid,
    input  wire [               NUM_NP-1:0] nwd_ready,
    output wire [ NUM_NP*`GK_MP_DATA_W-1:0] nwd_data,
    output wire [ NUM_NP*`GK_MP_STRB_W-1:0] nwd_strb,
    output wire [               NUM_NP-1:0] nwd_last,
    input  wire [               NUM_NP-1:0] nb_valid,
    input  wire [NUM_NP*`GK_FILL_BUF_W-1:0] nb_buf,
    input  wire [             NUM_NP*2-1:0] nb_resp,
    output wire                             nrd_valid,
    input  wire                             nrd_ready,
    output wire [              NEAR_AW-1:0] nrd_addr,
    output wire [       `GK_FILL_BUF_W-1:0] nrd_buf,
    input  wire [               NUM_NP-1:0] nrr_valid,
    output wire [               NUM_NP-1:0] nrr_ready,
    input  wire [NUM_NP*`GK_FILL_BUF_W-1:0] nrr_buf,
    input  wire [    NUM_NP*`GK_BEAT_W-1:0] nrr_beat,
    input  wire [ NUM_NP*`GK_MP_DATA_W-1:0] nrr_data,
    input  wire [             NUM_NP*2-1:0] nrr_resp,

    // ------------------------------------------------------------------------
    // Far scheduler: fills, write-backs and their responses
    // ------------------------------------------------------------------------
    output wire                      frd_valid,
    input  wire                      frd_ready,
    output wire [`GK_FILL_BUF_W-1:0] frd_buf,
    output wire [  `GK_SSADDR_W-1:0] frd_ssaddr,
    output wire [    `GK_BEAT_W-1:0] frd_beat,
    output wire [    `GK_PART_W-1:0] frd_part,
    input  wire                      frr_valid,
    output wire                      frr_ready,
    input  wire [`GK_FILL_BUF_W-1:0] frr_buf,
    input  wire [    `GK_BEAT_W-1:0] frr_beat,
    input  wire [ `GK_MP_DATA_W-1:0] frr_data,
    input  wire                      frr_poison,
    input  wire [               1:0] frr_resp,
    output wire                      fwr_valid,
    input  wire                      fwr_ready,
    output wire [`GK_FILL_BUF_W-1:0] fwr_buf,
    output wire [  `GK_SSADDR_W-1:0] fwr_ssaddr,
    output wire [    `GK_PART_W-1:0] fwr_part,
    output wire                      fwd_valid,
    input  wire                      fwd_ready,
    output wire [ `GK_MP_DATA_W-1:0] fwd_data,
    output wire                      fwd_poison,
    output wire                      fwd_last,
    input  wire                      fb_valid,
    input  wire [`GK_FILL_BUF_W-1:0] fb_buf,
    input  wire [               1:0] fb_resp,

    // ------------------------------------------------------------------------
    // Far scheduler: work waiting for issue and its grants
    // ------------------------------------------------------------------------
    output wire [    NUM_PART-1:0] fq_rd_work,
    output wire                    fq_rd_room,
    output wire [    NUM_PART-1:0] fq_wr_work,
    output wire                    fq_wr_room,
    output wire [`GK_FILL_BUF_W:0] fq_wr_waiting,
    output wire                    fq_force,
    input  wire                    fq_grant_valid,
    input  wire                    fq_grant_write,
    input  wire [  `GK_PART_W-1:0] fq_grant_part,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire [`GK_WB_RECORDS-1:0] wb_live,
    output wire                      idle
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam DSLOTS = `GK_FILL_BUFS;
  localparam BUF_W = `GK_FILL_BUF_W;
  localparam BUFS = 1 << BUF_W;
  localparam SLOTS = `GK_WB_RECORDS;
  localparam SLOT_W = `GK_WB_RECORD_W;
  localparam BEATS = `GK_BEATS;
  localparam BEAT_W = `GK_BEAT_W;
  localparam SUB_W = `GK_SUB_W;
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam SECTOR_W = `GK_SECTOR_W;
  localparam PART_W = `GK_PART_W;
  localparam TAG_W = `GK_PORT_TAG_W;
  localparam OP_W = `GK_FE_OP_W;
  localparam DATA_W = `GK_MP_DATA_W;
  localparam STRB_W = `GK_MP_STRB_W;
  localparam WORD_W = DATA_W + STRB_W;
  localparam QUEUE_W = 2;
  localparam JOBS = 4;
  localparam JOB_W = 2;



  localparam [BEATS-1:0] ALL_BEATS = {BEATS{1'b1}};
  localparam integer BEAT_MAX = BEATS - 1;
  localparam [BEAT_W-1:0] BEAT_TOP = BEAT_MAX[BEAT_W-1:0];
  localparam [BUF_W:0] FILL_LIMIT = `GK_FILL_BUF_LIMIT;

  function automatic [BEATS-1:0] beat_range;
    input [BEAT_W-1:0] first;
    input [BEAT_W-1:0] last;
    integer beat;
    begin
      beat_range = {BEATS{1'b0}};
      for (beat = 0; beat < BEATS; beat = beat + 1) begin
        beat_range[beat] = (beat >= first) && (beat <= last);
      end
    end
  endfunction

  function automatic needs_buffer;
    input [OP_W-1:0] op;
    begin
      needs_buffer = (op == `GK_FE_READ_FILL) || (op == `GK_FE_WRITE_HIT) ||
          (op == `GK_FE_WRITE_FILL) || (op == `GK_FE_WRITE_FULL);
    end
  endfunction

  function automatic needs_far;
    input [OP_W-1:0] op;
    begin
      needs_far = (op == `GK_FE_READ_FILL) || (op == `GK_FE_WRITE_FILL);
    end
  endfunction

  function automatic is_write;
    input [OP_W-1:0] op;
    begin
      is_write = (op == `GK_FE_WRITE_HIT) || (op == `GK_FE_WRITE_FILL) || (op == `GK_FE_WRITE_FULL);
    end
  endfunction

  function automatic near_port_of;
    input [SSADDR_W-1:0] ssaddr;
    begin
      near_port_of = (NUM_NP > 1) ? ssaddr[SUB_W] : 1'b0;
    end
  endfunction

  integer                      buffer;
  integer                      bank;
  integer                      port;
  integer                      part;

  // ==========================================================================
  // Dispatch queues
  // ==========================================================================
  wire    [         BANKS-1:0] head_valid;
  wire    [ BANKS*ENTRY_W-1:0] head_entry;
  wire    [    BANKS*OP_W-1:0] head_op;
  wire    [BANKS*SSADDR_W-1:0] head_ssaddr;
  wire    [  BANKS*PART_W-1:0] head_part;
  wire    [       BANKS*2-1:0] head_port;
  wire    [   BANKS*TAG_W-1:0] head_tag;
  wire    [  BANKS*BEAT_W-1:0] head_first;
  wire    [  BANKS*BEAT_W-1:0] head_last;
  wire    [   BANKS*WAY_W-1:0] head_way;
  wire    [         BANKS-1:0] head_wb_valid;
  wire    [BANKS*SECTOR_W-1:0] head_wb_sector;
  wire    [BANKS*`GK_SUBS-1:0] head_wb_mask;
  wire    [BANKS*`GK_SUBS-1:0] head_wb_poison;
  wire    [  BANKS*PART_W-1:0] head_wb_part;
  wire    [         BANKS-1:0] queue_empty;
  wire    [    BANKS*WAYS-1:0] queue_busy_ways;
  wire    [    BANKS*WAYS-1:0] queue_busy_sub;
  wire    [         BANKS-1:0] pop_bank;

  genvar gbank;
  generate
    for (gbank = 0; gbank < BANKS; gbank = gbank + 1) begin : g_queue
      gk_fill_queue #(
          .DEPTH  (`GK_FE_CREDITS),
          .PTR_W  (QUEUE_W),
          .SET_W  (SET_W),
          .WAYS   (WAYS),
          .WAY_W  (WAY_W),
          .ENTRY_W(ENTRY_W)
      ) u_queue (
          .clk            (clk),
          .rst_n          (rst_n),
          .in_valid       (fe_valid[gbank]),
          .in_entry       (fe_entry[gbank*ENTRY_W+:ENTRY_W]),
          .in_op          (fe_op[gbank*OP_W+:OP_W]),
          .in_ssaddr      (fe_ssaddr[gbank*SSADDR_W+:SSADDR_W]),
          .in_part        (fe_part[gbank*PART_W+:PART_W]),
          .in_port        (fe_port[gbank*2+:2]),
          .in_tag         (fe_tag[gbank*TAG_W+:TAG_W]),
          .in_beat_first  (fe_beat_first[gbank*BEAT_W+:BEAT_W]),
          .in_beat_last   (fe_beat_last[gbank*BEAT_W+:BEAT_W]),
          .in_way         (fe_way[gbank*WAY_W+:WAY_W]),
          .in_wb_valid    (fe_wb_valid[gbank]),
          .in_wb_sector   (fe_wb_sector[gbank*SECTOR_W+:SECTOR_W]),
          .in_wb_mask     (fe_wb_mask[gbank*`GK_SUBS+:`GK_SUBS]),
          .in_wb_poison   (fe_wb_poison[gbank*`GK_SUBS+:`GK_SUBS]),
          .in_wb_part     (fe_wb_part[gbank*PART_W+:PART_W]),
          .head_valid     (head_valid[gbank]),
          .head_entry     (head_entry[gbank*ENTRY_W+:ENTRY_W]),
          .head_op        (head_op[gbank*OP_W+:OP_W]),
          .head_ssaddr    (head_ssaddr[gbank*SSADDR_W+:SSADDR_W]),
          .head_part      (head_part[gbank*PART_W+:PART_W]),
          .head_port      (head_port[gbank*2+:2]),
          .head_tag       (head_tag[gbank*TAG_W+:TAG_W]),
          .head_beat_first(head_first[gbank*BEAT_W+:BEAT_W]),
          .head_beat_last (head_last[gbank*BEAT_W+:BEAT_W]),
          .head_way       (head_way[gbank*WAY_W+:WAY_W]),
          .head_wb_valid  (head_wb_valid[gbank]),
          .head_wb_sector (head_wb_sector[gbank*SECTOR_W+:SECTOR_W]),
          .head_wb_mask   (head_wb_mask[gbank*`GK_SUBS+:`GK_SUBS]),
          .head_wb_poison (head_wb_poison[gbank*`GK_SUBS+:`GK_SUBS]),
          .head_wb_part   (head_wb_part[gbank*PART_W+:PART_W]),
          .pop            (pop_bank[gbank]),
          .credit         (fe_credit[gbank]),
          .srch_set       (fsrch_set[gbank*SET_W+:SET_W]),
          .srch_sub       (fsrch_sub[gbank*SUB_W+:SUB_W]),
          .busy_ways      (queue_busy_ways[gbank*WAYS+:WAYS]),
          .busy_sub       (queue_busy_sub[gbank*WAYS+:WAYS]),
          .empty          (queue_empty[gbank])
      );
    end
  endgenerate

  // ==========================================================================
  // Buffer table
  // ==========================================================================
  reg  [        BUFS-1:0] busy_reg;
  reg  [        BUFS-1:0] wb_reg;
  reg  [        BUFS-1:0] link_reg;
  reg  [        BUFS-1:0] frd_pend_reg;
  reg  [        BUFS-1:0] copy_pend_reg;
  reg  [        BUFS-1:0] nw_sent_reg;
  reg  [        BUFS-1:0] fwr_sent_reg;
  reg  [        BUFS-1:0] acked_reg;
  reg  [        BUFS-1:0] err_reg;
  reg  [        BUFS-1:0] wdone_pend_reg;
  reg  [        BUFS-1:0] done_pend_reg;
  reg  [        BUFS-1:0] rel_pend_reg;
  reg  [        OP_W-1:0] op_mem         [0:BUFS-1];
  reg  [     ENTRY_W-1:0] entry_mem      [0:BUFS-1];
  reg  [             1:0] port_mem       [0:BUFS-1];
  reg  [       TAG_W-1:0] tag_mem        [0:BUFS-1];
  reg  [      BEAT_W-1:0] first_mem      [0:BUFS-1];
  reg  [      BEAT_W-1:0] last_mem       [0:BUFS-1];
  reg  [    SSADDR_W-1:0] ssaddr_mem     [0:BUFS-1];
  reg  [       WAY_W-1:0] way_mem        [0:BUFS-1];
  reg  [      PART_W-1:0] part_mem       [0:BUFS-1];
  reg  [      SLOT_W-1:0] slot_mem       [0:BUFS-1];
  reg  [       BEATS-1:0] need_mem       [0:BUFS-1];
  reg  [       BEATS-1:0] stored_reg     [0:BUFS-1];
  reg  [       BEATS-1:0] poison_reg     [0:BUFS-1];
  reg  [        BUFS-1:0] data_reg;
  reg  [        BUFS-1:0] freeing;
  reg  [       BUF_W-1:0] dslot_mem      [0:BUFS-1];

  // Flat views for the forwarding and report units
  wire [   BUFS*OP_W-1:0] op_flat;
  wire [      BUFS*2-1:0] port_flat;
  wire [  BUFS*TAG_W-1:0] tag_flat;
  wire [ BUFS*BEAT_W-1:0] first_flat;
  wire [ BUFS*BEAT_W-1:0] last_flat;
  wire [BUFS*ENTRY_W-1:0] entry_flat;
  wire [  BUFS*SET_W-1:0] set_flat;

  genvar gtable;
  generate
    for (gtable = 0; gtable < BUFS; gtable = gtable + 1) begin : g_flat
      assign op_flat[gtable*OP_W+:OP_W]          = op_mem[gtable];
      assign port_flat[gtable*2+:2]              = port_mem[gtable];
      assign tag_flat[gtable*TAG_W+:TAG_W]       = tag_mem[gtable];
      assign first_flat[gtable*BEAT_W+:BEAT_W]   = first_mem[gtable];
      assign last_flat[gtable*BEAT_W+:BEAT_W]    = last_mem[gtable];
      assign entry_flat[gtable*ENTRY_W+:ENTRY_W] = entry_mem[gtable];
      assign set_flat[gtable*SET_W+:SET_W]       = ssaddr_mem[gtable][SUB_W+:SET_W];
    end
  endgenerate

  // ==========================================================================
  // Write-back records
  // ==========================================================================
  wire [         BANKS-1:0] slot_head_raw;
  wire [   BANKS*SLOTS-1:0] slot_head_dep;
  wire                      slot_free_valid;
  wire [        SLOT_W-1:0] slot_alloc_idx;
  wire                      slot_alloc;
  wire                      rdo_buf_valid;
  wire [         BUF_W-1:0] rdo_buf;
  wire                      rdo_take;
  wire [        SLOT_W-1:0] rdo_slot;
  wire [         SUB_W-1:0] rdo_sub;
  reg  [        NUM_NP-1:0] rdo_done_valid;
  reg  [ NUM_NP*SLOT_W-1:0] rdo_done_slot;
  reg  [  NUM_NP*SUB_W-1:0] rdo_done_sub;
  wire [         SLOTS-1:0] slot_dep_clear;
  wire [         SLOTS-1:0] slot_rdo_busy;
  wire [SLOTS*SECTOR_W-1:0] slot_sector;
  wire [  SLOTS*PART_W-1:0] slot_part;
  wire [SLOTS*`GK_SUBS-1:0] slot_poison;
  wire [         SLOTS-1:0] slot_rel_pend;
  wire [         SLOTS-1:0] slot_rel_clear;
  wire [    BANKS*WAYS-1:0] slot_busy_ways;
  wire [    BANKS*WAYS-1:0] slot_busy_sub;
  wire                      slots_idle;
  wire [        SLOT_W-1:0] fb_slot = slot_mem[fb_buf];
  wire [         SUB_W-1:0] fb_sub = ssaddr_mem[fb_buf][SUB_W-1:0];

  // Hazard results belong to the head that stood in the previous cycle
  reg  [         BANKS-1:0] check_reg;
  reg  [         BANKS-1:0] raw_reg;
  reg  [   BANKS*SLOTS-1:0] dep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg <= {BANKS{1'b0}};
      raw_reg   <= {BANKS{1'b0}};
      dep_reg   <= {BANKS * SLOTS{1'b0}};
    end else begin
      check_reg <= head_valid & ~pop_bank;
      raw_reg   <= slot_head_raw;
      dep_reg   <= slot_head_dep;
    end
  end

  // ==========================================================================
  // Dispatch pop
  // ==========================================================================
  // Table entries outnumber the data slots, so an entry can keep guarding
  // its way after its data has left. Fills take the lowest free entry and
  // slot, read-outs the highest.
  wire [  BUFS-1:0] free_vec = ~busy_reg;
  wire [  BUFS-1:0] free_rev;
  wire              free_low_valid;
  wire [ BUF_W-1:0] free_low;
  wire              free_high_valid;
  wire [ BUF_W-1:0] free_high_rev;
  reg  [DSLOTS-1:0] dslot_busy_reg;
  wire [DSLOTS-1:0] dfree_vec = ~dslot_busy_reg;
  wire [DSLOTS-1:0] dfree_rev;
  wire              dfree_low_valid;
  wire [ BUF_W-1:0] dfree_low;
  wire              dfree_high_valid;
  wire [ BUF_W-1:0] dfree_high_rev;
  reg  [   BUF_W:0] fill_held;
  reg  [   BUF_W:0] wb_held;
  reg  [   BUF_W:0] free_count;
  reg  [   BUF_W:0] dfree_count;
  wire              none_busy;
  wire              poison_busy;
  wire              pz_active;
  wire              pz_finish;
  wire              issue_now;

  genvar gbuf;
  generate
    for (gbuf = 0; gbuf < BUFS; gbuf = gbuf + 1) begin : g_free_rev
      assign free_rev[gbuf] = free_vec[BUFS-1-gbuf];
    end
    for (gbuf = 0; gbuf < DSLOTS; gbuf = gbuf + 1) begin : g_dfree_rev
      assign dfree_rev[gbuf] = dfree_vec[DSLOTS-1-gbuf];
    end
  endgenerate

  gk_prio_enc #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_free_low (
      .in   (free_vec),
      .valid(free_low_valid),
      .idx  (free_low)
  );

  gk_prio_enc #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_free_high (
      .in   (free_rev),
      .valid(free_high_valid),
      .idx  (free_high_rev)
  );

  gk_prio_enc #(
      .N    (DSLOTS),
      .IDX_W(BUF_W)
  ) u_dfree_low (
      .in   (dfree_vec),
      .valid(dfree_low_valid),
      .idx  (dfree_low)
  );

  gk_prio_enc #(
      .N    (DSLOTS),
      .IDX_W(BUF_W)
  ) u_dfree_high (
      .in   (dfree_rev),
      .valid(dfree_high_valid),
      .idx  (dfree_high_rev)
  );

  localparam integer BUF_MAX = BUFS - 1;
  localparam [BUF_W-1:0] BUF_TOP = BUF_MAX[BUF_W-1:0];
  localparam integer DSLOT_MAX = DSLOTS - 1;
  localparam [BUF_W-1:0] DSLOT_TOP = DSLOT_MAX[BUF_W-1:0];
  wire [BUF_W-1:0] rdo_dslot = DSLOT_TOP - dfree_high_rev;
  assign rdo_buf_valid = free_high_valid && dfree_high_valid && !issue_now;
  assign rdo_buf       = BUF_TOP - free_high_rev;

  always @(*) begin
    fill_held   = {(BUF_W + 1) {1'b0}};
    wb_held     = {(BUF_W + 1) {1'b0}};
    free_count  = {(BUF_W + 1) {1'b0}};
    dfree_count = {(BUF_W + 1) {1'b0}};
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      fill_held  = fill_held + {{BUF_W{1'b0}}, data_reg[buffer] && !wb_reg[buffer]};
      wb_held    = wb_held + {{BUF_W{1'b0}}, data_reg[buffer] && wb_reg[buffer]};
      free_count = free_count + {{BUF_W{1'b0}}, !busy_reg[buffer]};
    end
    for (buffer = 0; buffer < DSLOTS; buffer = buffer + 1) begin
      dfree_count = dfree_count + {{BUF_W{1'b0}}, !dslot_busy_reg[buffer]};
    end
  end

  // A fill issued by the far scheduler is placed in the cycle after its
  // grant and has both tables to itself then. Pops of other buffered
  // operations keep one data slot back for it.
  wire fill_buf_ok = free_low_valid && dfree_low_valid && !issue_now &&
      (fill_held < FILL_LIMIT - 1'b1) &&
      !(rdo_take && ((rdo_buf == free_low) || (rdo_dslot == dfree_low)));

  reg [BANKS-1:0] pop_ready;
  reg [OP_W-1:0] bank_op;
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_op = head_op[bank*OP_W+:OP_W];
      pop_ready[bank] = head_valid[bank] && check_reg[bank] &&
          (!needs_buffer(bank_op) || needs_far(bank_op) || fill_buf_ok) &&
          (!needs_far(bank_op) || !raw_reg[bank]) && (!head_wb_valid[bank] || slot_free_valid) &&
          ((bank_op != `GK_FE_POISON_READ) || (!pz_active && !pz_finish && !poison_busy)) &&
          ((bank_op != `GK_FE_NONE) || !none_busy);
    end
  end

  wire [`GK_BANK_W-1:0] pop_idx;
  wire [     BANKS-1:0] pop_grant;

  gk_rr_arb #(
      .N    (BANKS),
      .IDX_W(`GK_BANK_W)
  ) u_pop_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (pop_ready),
      .advance  (1'b1),
      .grant    (pop_grant),
      .grant_idx(pop_idx)
  );

  assign pop_bank = pop_grant;

  wire                pop_any = |pop_ready;
  wire [    OP_W-1:0] pop_op = head_op[pop_idx*OP_W+:OP_W];
  wire [ ENTRY_W-1:0] pop_entry = head_entry[pop_idx*ENTRY_W+:ENTRY_W];
  wire [SSADDR_W-1:0] pop_ssaddr = head_ssaddr[pop_idx*SSADDR_W+:SSADDR_W];
  wire [  BEAT_W-1:0] pop_first = head_first[pop_idx*BEAT_W+:BEAT_W];
  wire [  BEAT_W-1:0] pop_last = head_last[pop_idx*BEAT_W+:BEAT_W];
  wire [         1:0] pop_port = head_port[pop_idx*2+:2];
  wire [   TAG_W-1:0] pop_tag = head_tag[pop_idx*TAG_W+:TAG_W];
  wire [   WAY_W-1:0] pop_way = head_way[pop_idx*WAY_W+:WAY_W];
  wire [  PART_W-1:0] pop_part = head_part[pop_idx*PART_W+:PART_W];
  wire                pop_wb = head_wb_valid[pop_idx];
  wire                pop_buffer = pop_any && needs_buffer(pop_op) && !needs_far(pop_op);
  wire                pop_pending = pop_any && needs_far(pop_op);
  assign slot_alloc = pop_any && pop_wb;

  // ==========================================================================
  // Fills waiting for far issue
  // ==========================================================================
  localparam PEND_W = 1 + 2 + TAG_W + 2 * BEAT_W + SSADDR_W + WAY_W + PART_W + SLOT_W + 1;

  wire [    PEND_W-1:0] pend_out;
  wire [   ENTRY_W-1:0] pend_entry;
  wire [BANKS*WAYS-1:0] pend_busy_ways;
  wire [BANKS*WAYS-1:0] pend_busy_sub;
  wire                  pend_idle;
  wire                  pend_write_fill;
  wire [           1:0] pend_port;
  wire [     TAG_W-1:0] pend_tag;
  wire [    BEAT_W-1:0] pend_first;
  wire [    BEAT_W-1:0] pend_last;
  wire [  SSADDR_W-1:0] pend_ssaddr;
  wire [     WAY_W-1:0] pend_way;
  wire [    PART_W-1:0] pend_part;
  wire [    SLOT_W-1:0] pend_slot;
  wire                  pend_link;
  wire                  rd_grant = fq_grant_valid && !fq_grant_write;

  gk_fill_pending #(
      .NUM_PART(NUM_PART),
      .ENTRIES (ENTRIES),
      .ENTRY_W (ENTRY_W),
      .BANKS   (BANKS),
      .SET_W   (SET_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .DATA_W  (PEND_W)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pop_pending),
      .push_entry(pop_entry),
      .push_part(pop_part),
      .push_set(pop_ssaddr[SUB_W+:SET_W]),
      .push_sub(pop_ssaddr[SUB_W-1:0]),
      .push_way(pop_way),
      .push_data({
        pop_op == `GK_FE_WRITE_FILL,
        pop_port,
        pop_tag,
        pop_first,
        pop_last,
        pop_ssaddr,
        pop_way,
        pop_part,
        slot_alloc_idx,
        pop_wb
      }),
      .part_valid(fq_rd_work),
      .pop_valid(rd_grant),
      .pop_part(fq_grant_part),
      .out_valid(issue_now),
      .out_entry(pend_entry),
      .out_data(pend_out),
      .srch_set(fsrch_set),
      .srch_sub(fsrch_sub),
      .busy_ways(pend_busy_ways),
      .busy_sub(pend_busy_sub),
      .idle(pend_idle)
  );

  assign {pend_write_fill, pend_port, pend_tag, pend_first, pend_last, pend_ssaddr, pend_way,
          pend_part, pend_slot, pend_link} = pend_out;

  // Room for one more issue counts the placement still to come from a grant
  // of the previous cycle and the two places a pop and a read-out may take.
  assign fq_rd_room = ({1'b0, fill_held} + {{(BUF_W + 1) {1'b0}}, issue_now} < {1'b0, FILL_LIMIT}) &&
      (free_count >= 3) && (dfree_count >= 3);

  // ==========================================================================
  // Write-back record unit
  // ==========================================================================
  gk_fill_slots #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .NUM_NP (NUM_NP),
      .BANKS  (BANKS),
      .SET_W  (SET_W),
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .NEAR_AW(NEAR_AW)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_ssaddr   (head_ssaddr),
      .head_wb_sector(head_wb_sector),
      .head_raw      (slot_head_raw),
      .head_dep      (slot_head_dep),
      .free_valid    (slot_free_valid),
      .alloc_valid   (slot_alloc),
      .alloc_sector  (head_wb_sector[pop_idx*SECTOR_W+:SECTOR_W]),
      .alloc_way     (head_way[pop_idx*WAY_W+:WAY_W]),
      .alloc_mask    (head_wb_mask[pop_idx*`GK_SUBS+:`GK_SUBS]),
      .alloc_poison  (head_wb_poison[pop_idx*`GK_SUBS+:`GK_SUBS]),
      .alloc_part    (head_wb_part[pop_idx*PART_W+:PART_W]),
      .alloc_dep     (dep_reg[pop_idx*SLOTS+:SLOTS]),
      .alloc_idx     (slot_alloc_idx),
      .rdo_buf_valid (rdo_buf_valid),
      .rdo_buf       (rdo_buf),
      .rdo_take      (rdo_take),
      .rdo_slot      (rdo_slot),
      .rdo_sub       (rdo_sub),
      .nrd_valid     (nrd_valid),
      .nrd_ready     (nrd_ready),
      .nrd_addr      (nrd_addr),
      .nrd_buf       (nrd_buf),
      .rdo_done_valid(rdo_done_valid),
      .rdo_done_slot (rdo_done_slot),
      .rdo_done_sub  (rdo_done_sub),
      .far_done_valid(fb_valid),
      .far_done_slot (fb_slot),
      .far_done_sub  (fb_sub),
      .slot_dep_clear(slot_dep_clear),
      .slot_rdo_busy (slot_rdo_busy),
      .slot_sector   (slot_sector),
      .slot_part     (slot_part),
      .slot_poison   (slot_poison),
      .slot_rel_pend (slot_rel_pend),
      .slot_rel_clear(slot_rel_clear),
      .srch_set      (fsrch_set),
      .srch_sub      (fsrch_sub),
      .busy_ways     (slot_busy_ways),
      .busy_sub      (slot_busy_sub),
      .live          (wb_live),
      .idle          (slots_idle)
  );

  // ==========================================================================
  // Far read issue
  // ==========================================================================
  reg                 frd_valid_reg;
  reg  [   BUF_W-1:0] frd_buf_reg;
  reg  [SSADDR_W-1:0] frd_ssaddr_reg;
  reg  [  BEAT_W-1:0] frd_beat_reg;
  reg  [  PART_W-1:0] frd_part_reg;
  wire [    BUFS-1:0] frd_grant;
  wire [   BUF_W-1:0] frd_pick;
  wire                frd_load;

  gk_rr_arb #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_frd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (frd_pend_reg),
      .advance  (frd_load),
      .grant    (frd_grant),
      .grant_idx(frd_pick)
  );

  assign frd_load = (|frd_grant) && (!frd_valid_reg || frd_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      frd_valid_reg  <= 1'b0;
      frd_buf_reg    <= {BUF_W{1'b0}};
      frd_ssaddr_reg <= {SSADDR_W{1'b0}};
      frd_beat_reg   <= {BEAT_W{1'b0}};
      frd_part_reg   <= {PART_W{1'b0}};
    end else if (frd_load) begin
      frd_valid_reg  <= 1'b1;
      frd_buf_reg    <= frd_pick;
      frd_ssaddr_reg <= ssaddr_mem[frd_pick];
      frd_beat_reg   <= first_mem[frd_pick];
      frd_part_reg   <= part_mem[frd_pick];
    end else if (frd_ready) begin
      frd_valid_reg <= 1'b0;
    end
  end

  assign frd_valid  = frd_valid_reg;
  assign frd_buf    = frd_buf_reg;
  assign frd_ssaddr = frd_ssaddr_reg;
  assign frd_beat   = frd_beat_reg;
  assign frd_part   = frd_part_reg;

  // ==========================================================================
  // Far data, copies and read forwarding
  // ==========================================================================
  wire               far_grant;
  wire               copy_grant;
  wire               copy_load;
  wire [  BUF_W-1:0] copy_pick;
  wire               far_take;
  wire               far_req_valid;
  wire [ BEAT_W-1:0] far_req_beat;
  wire [  BUF_W-1:0] far_req_buf;
  wire [ WORD_W-1:0] far_req_word;
  wire               copy_req_valid;
  wire [ BEAT_W-1:0] copy_req_beat;
  wire [  BUF_W-1:0] copy_req_buf;
  wire [ WORD_W-1:0] copy_req_word;
  wire [ENTRY_W-1:0] pz_finish_entry;
  wire               forward_idle;
  wire               pop_poison = pop_any && (pop_op == `GK_FE_POISON_READ);
  wire               pop_none = pop_any && (pop_op == `GK_FE_NONE);

  gk_fill_forward #(
      .NUM_SP (NUM_SP),
      .ENTRY_W(ENTRY_W),
      .BUFS   (BUFS),
      .BUF_W  (BUF_W)
  ) u_forward (
      .clk            (clk),
      .rst_n          (rst_n),
      .buf_op         (op_flat),
      .buf_port       (port_flat),
      .buf_tag        (tag_flat),
      .buf_first      (first_flat),
      .buf_last       (last_flat),
      .copy_pend      (copy_pend_reg),
      .copy_load      (copy_load),
      .copy_pick      (copy_pick),
      .frr_valid      (frr_valid),
      .frr_ready      (frr_ready),
      .frr_buf        (frr_buf),
      .frr_beat       (frr_beat),
      .frr_data       (frr_data),
      .frr_poison     (frr_poison),
      .frr_resp       (frr_resp),
      .far_take       (far_take),
      .far_req_valid  (far_req_valid),
      .far_req_beat   (far_req_beat),
      .far_req_buf    (far_req_buf),
      .far_req_word   (far_req_word),
      .far_grant      (far_grant),
      .copy_req_valid (copy_req_valid),
      .copy_req_beat  (copy_req_beat),
      .copy_req_buf   (copy_req_buf),
      .copy_req_word  (copy_req_word),
      .copy_grant     (copy_grant),
      .wdb_rd_valid   (wdb_rd_valid),
      .wdb_rd_tag     (wdb_rd_tag),
      .wdb_rd_beat    (wdb_rd_beat),
      .wdb_rd_data    (wdb_rd_data),
      .wdb_rd_strb    (wdb_rd_strb),
      .pz_load        (pop_poison),
      .pz_load_port   (pop_port),
      .pz_load_tag    (pop_tag),
      .pz_load_first  (pop_first),
      .pz_load_last   (pop_last),
      .pz_load_entry  (pop_entry),
      .pz_active      (pz_active),
      .pz_finish      (pz_finish),
      .pz_finish_entry(pz_finish_entry),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_tag         (rd_tag),
      .rd_beat        (rd_beat),
      .rd_data        (rd_data),
      .rd_poison      (rd_poison),
      .rd_resp        (rd_resp),
      .idle           (forward_idle)
  );

  // ==========================================================================
  // Near writes
  // ==========================================================================
  reg                         nw_valid_reg;
  reg  [         NEAR_AW-1:0] nw_addr_reg;
  reg  [           BUF_W-1:0] nw_buf_reg;
  reg  [          BEAT_W-1:0] nw_first_reg;
  reg  [          BEAT_W-1:0] nw_last_reg;
  reg                         nw_port_reg;
  wire [NUM_NP*(JOB_W+1)-1:0] nwd_jobs;
  reg  [          NUM_NP-1:0] nw_room;
  reg  [            BUFS-1:0] nw_ready_vec;
  wire [            BUFS-1:0] nw_grant;
  wire [           BUF_W-1:0] nw_pick;
  wire                        nw_load;
  wire                        nw_accept = nw_valid_reg && nw_ready;

  always @(*) begin
    for (port = 0; port < NUM_NP; port = port + 1) begin
      nw_room[port] = ({1'b0, nwd_jobs[port*(JOB_W+1)+:JOB_W+1]} +
                       {{JOB_W{1'b0}}, nw_valid_reg && (nw_port_reg == port[0])}) < JOBS;
    end
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      nw_ready_vec[buffer] = busy_reg[buffer] && !wb_reg[buffer] && !nw_sent_reg[buffer] &&
          ((stored_reg[buffer] & need_mem[buffer]) == need_mem[buffer]) &&
          !frd_pend_reg[buffer] && !copy_pend_reg[buffer] &&
          !(link_reg[buffer] && slot_rdo_busy[slot_mem[buffer]]) &&
          nw_room[near_port_of(ssaddr_mem[buffer])];
    end
  end

  gk_rr_arb #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_nw_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (nw_ready_vec),
      .advance  (nw_load),
      .grant    (nw_grant),
      .grant_idx(nw_pick)
  );

  assign nw_load = (|nw_grant) && (!nw_valid_reg || nw_ready);

  wire [SSADDR_W-1:0] nw_ssaddr = ssaddr_mem[nw_pick];
  wire nw_partial = (op_mem[nw_pick] == `GK_FE_WRITE_HIT) || (op_mem[nw_pick] == `GK_FE_WRITE_FULL);
  wire [BEAT_W-1:0] nw_first = nw_partial ? first_mem[nw_pick] : {BEAT_W{1'b0}};
  wire [BEAT_W-1:0] nw_last = nw_partial ? last_mem[nw_pick] : BEAT_TOP;

  always @(posedge clk) begin
    if (!rst_n) begin
      nw_valid_reg <= 1'b0;
      nw_addr_reg  <= {NEAR_AW{1'b0}};
      nw_buf_reg   <= {BUF_W{1'b0}};
      nw_first_reg <= {BEAT_W{1'b0}};
      nw_last_reg  <= {BEAT_W{1'b0}};
      nw_port_reg  <= 1'b0;
    end else if (nw_load) begin
      nw_valid_reg <= 1'b1;
      nw_addr_reg <= {
        nw_ssaddr[SUB_W+:SET_W], way_mem[nw_pick], nw_ssaddr[SUB_W-1:0], nw_first, 6'd0
      };
      nw_buf_reg <= nw_pick;
      nw_first_reg <= nw_first;
      nw_last_reg <= nw_last;
      nw_port_reg <= near_port_of(nw_ssaddr);
    end else if (nw_ready) begin
      nw_valid_reg <= 1'b0;
    end
  end

  assign nw_valid      = nw_valid_reg;
  assign nw_addr       = nw_addr_reg;
  assign nw_buf        = nw_buf_reg;
  assign nw_beat_first = nw_first_reg;
  assign nw_beat_last  = nw_last_reg;

  // ==========================================================================
  // Far writes
  // ==========================================================================
  reg                 fwr_valid_reg;
  reg  [   BUF_W-1:0] fwr_buf_reg;
  reg  [SSADDR_W-1:0] fwr_ssaddr_reg;
  reg  [  PART_W-1:0] fwr_part_reg;
  reg  [   BEATS-1:0] fwr_poison_reg;
  wire [     JOB_W:0] fwd_jobs;
  wire                fwd_room = ({1'b0, fwd_jobs} + {{JOB_W{1'b0}}, fwr_valid_reg}) < JOBS;
  reg  [    BUFS-1:0] fwr_ready_vec;
  wire [    BUFS-1:0] fwr_grant;
  wire [   BUF_W-1:0] fwr_pick;
  wire                fwr_load;
  wire                fwr_accept = fwr_valid_reg && fwr_ready;

  reg  [    BUFS-1:0] fwr_cand;
  reg  [NUM_PART-1:0] wr_work_next;
  reg  [NUM_PART-1:0] wr_work_reg;
  reg  [     BUF_W:0] wr_waiting_next;
  reg  [     BUF_W:0] wr_waiting_reg;
  wire                wr_grant = fq_grant_valid && fq_grant_write;

  // Write-backs ready for far issue, by partition. The registered copy
  // leaves out the one picked this cycle, so a grant always finds one.
  always @(*) begin
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      fwr_cand[buffer] = busy_reg[buffer] && wb_reg[buffer] && !fwr_sent_reg[buffer] &&
          (stored_reg[buffer] == ALL_BEATS) && slot_dep_clear[slot_mem[buffer]];
      fwr_ready_vec[buffer] = fwr_cand[buffer] && wr_grant && (part_mem[buffer] == fq_grant_part);
    end
  end

  always @(*) begin
    wr_work_next    = {NUM_PART{1'b0}};
    wr_waiting_next = {(BUF_W + 1) {1'b0}};
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      if (fwr_cand[buffer] && !(fwr_load && (fwr_pick == buffer[BUF_W-1:0]))) begin
        for (part = 0; part < NUM_PART; part = part + 1) begin
          if (part_mem[buffer] == part[PART_W-1:0]) begin
            wr_work_next[part] = 1'b1;
          end
        end
        wr_waiting_next = wr_waiting_next + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_work_reg    <= {NUM_PART{1'b0}};
      wr_waiting_reg <= {(BUF_W + 1) {1'b0}};
    end else begin
      wr_work_reg    <= wr_work_next;
      wr_waiting_reg <= wr_waiting_next;
    end
  end

  assign fq_wr_work    = wr_work_reg;
  assign fq_wr_waiting = wr_waiting_reg;
  assign fq_wr_room    = fwd_room && (!fwr_valid_reg || fwr_ready);

  gk_rr_arb #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_fwr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (fwr_ready_vec),
      .advance  (fwr_load),
      .grant    (fwr_grant),
      .grant_idx(fwr_pick)
  );

  assign fwr_load = |fwr_grant;

  wire [SLOT_W-1:0] fwr_slot = slot_mem[fwr_pick];
  wire [ SUB_W-1:0] fwr_sub = ssaddr_mem[fwr_pick][SUB_W-1:0];
  wire              fwr_sub_poison = slot_poison[fwr_slot*`GK_SUBS+fwr_sub];

  always @(posedge clk) begin
    if (!rst_n) begin
      fwr_valid_reg  <= 1'b0;
      fwr_buf_reg    <= {BUF_W{1'b0}};
      fwr_ssaddr_reg <= {SSADDR_W{1'b0}};
      fwr_part_reg   <= {PART_W{1'b0}};
      fwr_poison_reg <= {BEATS{1'b0}};
    end else if (fwr_load) begin
      fwr_valid_reg  <= 1'b1;
      fwr_buf_reg    <= fwr_pick;
      fwr_ssaddr_reg <= {slot_sector[fwr_slot*SECTOR_W+:SECTOR_W], fwr_sub};
      fwr_part_reg   <= slot_part[fwr_slot*PART_W+:PART_W];
      fwr_poison_reg <= poison_reg[fwr_pick] | {BEATS{fwr_sub_poison}};
    end else if (fwr_ready) begin
      fwr_valid_reg <= 1'b0;
    end
  end

  assign fwr_valid  = fwr_valid_reg;
  assign fwr_buf    = fwr_buf_reg;
  assign fwr_ssaddr = fwr_ssaddr_reg;
  assign fwr_part   = fwr_part_reg;

  // ==========================================================================
  // Data store and its readers
  // ==========================================================================
  // The store is addressed by data slot, the rest of the engine by entry.
  wire                    data_idle;
  reg  [NUM_NP*BUF_W-1:0] nrr_dslot;

  always @(*) begin
    for (port = 0; port < NUM_NP; port = port + 1) begin
      nrr_dslot[port*BUF_W+:BUF_W] = dslot_mem[nrr_buf[port*BUF_W+:BUF_W]];
    end
  end

  gk_fill_data #(
      .NUM_NP(NUM_NP),
      .JOBS  (JOBS),
      .JOB_W (JOB_W)
  ) u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .far_req_valid  (far_req_valid),
      .far_req_beat   (far_req_beat),
      .far_req_buf    (dslot_mem[far_req_buf]),
      .far_req_word   (far_req_word),
      .far_grant      (far_grant),
      .copy_req_valid (copy_req_valid),
      .copy_req_beat  (copy_req_beat),
      .copy_req_buf   (dslot_mem[copy_req_buf]),
      .copy_req_word  (copy_req_word),
      .copy_grant     (copy_grant),
      .nrr_valid      (nrr_valid),
      .nrr_ready      (nrr_ready),
      .nrr_buf        (nrr_dslot),
      .nrr_beat       (nrr_beat),
      .nrr_data       (nrr_data),
      .nw_push        (nw_accept),
      .nw_push_port   (nw_port_reg),
      .nw_push_buf    (dslot_mem[nw_buf_reg]),
      .nw_push_first  (nw_first_reg),
      .nw_push_last   (nw_last_reg),
      .nwd_jobs       (nwd_jobs),
      .fwr_push       (fwr_accept),
      .fwr_push_buf   (dslot_mem[fwr_buf_reg]),
      .fwr_push_poison(fwr_poison_reg),
      .fwd_jobs       (fwd_jobs),
      .nwd_valid      (nwd_valid),
      .nwd_ready      (nwd_ready),
      .nwd_data       (nwd_data),
      .nwd_strb       (nwd_strb),
      .nwd_last       (nwd_last),
      .fwd_valid      (fwd_valid),
      .fwd_ready      (fwd_ready),
      .fwd_data       (fwd_data),
      .fwd_poison     (fwd_poison),
      .fwd_last       (fwd_last),
      .idle           (data_idle)
  );

  // ==========================================================================
  // Data slot release
  // ==========================================================================
  // A slot is released once its last beat has left for near or far memory.
  // The entry stays until the write is acknowledged.
  wire [NUM_NP-1:0] near_sent;
  wire [NUM_NP*BUF_W-1:0] near_sent_buf;
  wire far_sent;
  wire [BUF_W-1:0] far_sent_buf;
  reg [BUFS-1:0] data_done;

  genvar gport;
  generate
    for (gport = 0; gport < NUM_NP; gport = gport + 1) begin : g_near_sent
      wire near_sent_valid;
      // The readers take at most JOBS writes, so these never fill
      /* verilator lint_off UNUSEDSIGNAL */
      wire near_sent_room;
      wire [JOB_W+1:0] near_sent_count;
      /* verilator lint_on UNUSEDSIGNAL */
      gk_fifo #(
          .WIDTH(BUF_W),
          .DEPTH(JOBS + 4),
          .CNT_W(JOB_W + 2)
      ) u_near_sent (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (nw_accept && (nw_port_reg == gport)),
          .in_ready (near_sent_room),
          .in_data  (nw_buf_reg),
          .out_valid(near_sent_valid),
          .out_ready(nwd_valid[gport] && nwd_ready[gport] && nwd_last[gport]),
          .out_data (near_sent_buf[gport*BUF_W+:BUF_W]),
          .count    (near_sent_count)
      );
      assign near_sent[gport] = near_sent_valid && nwd_valid[gport] && nwd_ready[gport] &&
          nwd_last[gport];
    end
  endgenerate

  wire far_sent_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire far_sent_room;
  wire [JOB_W+1:0] far_sent_count;
  /* verilator lint_on UNUSEDSIGNAL */
  gk_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(JOBS + 4),
      .CNT_W(JOB_W + 2)
  ) u_far_sent (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fwr_accept),
      .in_ready (far_sent_room),
      .in_data  (fwr_buf_reg),
      .out_valid(far_sent_valid),
      .out_ready(fwd_valid && fwd_ready && fwd_last),
      .out_data (far_sent_buf),
      .count    (far_sent_count)
  );
  assign far_sent = far_sent_valid && fwd_valid && fwd_ready && fwd_last;

  reg [DSLOTS-1:0] dslot_busy_next;
  always @(*) begin
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      data_done[buffer] = data_reg[buffer] && far_sent && (far_sent_buf == buffer[BUF_W-1:0]);
      for (port = 0; port < NUM_NP; port = port + 1) begin
        if (near_sent[port] && (near_sent_buf[port*BUF_W+:BUF_W] == buffer[BUF_W-1:0])) begin
          data_done[buffer] = data_reg[buffer];
        end
      end
    end
    dslot_busy_next = dslot_busy_reg;
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      if (data_done[buffer] || (freeing[buffer] && data_reg[buffer])) begin
        dslot_busy_next[dslot_mem[buffer]] = 1'b0;
      end
    end
    if (pop_buffer || issue_now) begin
      dslot_busy_next[dfree_low] = 1'b1;
    end
    if (rdo_take) begin
      dslot_busy_next[rdo_dslot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dslot_busy_reg <= {DSLOTS{1'b0}};
    end else begin
      dslot_busy_reg <= dslot_busy_next;
    end
  end

  // ==========================================================================
  // Read-out completion
  // ==========================================================================
  reg [BEATS-1:0] nrr_beat_bit;
  reg [BUF_W-1:0] nrr_buf_port;
  always @(*) begin
    for (port = 0; port < NUM_NP; port = port + 1) begin
      nrr_buf_port = nrr_buf[port*BUF_W+:BUF_W];
      nrr_beat_bit = {{(BEATS - 1) {1'b0}}, 1'b1} << nrr_beat[port*BEAT_W+:BEAT_W];
      rdo_done_valid[port] = nrr_valid[port] && nrr_ready[port] &&
          ((stored_reg[nrr_buf_port] | nrr_beat_bit) == ALL_BEATS);
      rdo_done_slot[port*SLOT_W+:SLOT_W] = slot_mem[nrr_buf_port];
      rdo_done_sub[port*SUB_W+:SUB_W] = ssaddr_mem[nrr_buf_port][SUB_W-1:0];
    end
  end

  // ==========================================================================
  // Completion reports
  // ==========================================================================
  wire [BUFS-1:0] done_sent;
  wire [BUFS-1:0] wdone_sent;
  wire [BUFS-1:0] rel_sent;
  wire            report_idle;

  gk_fill_report #(
      .NUM_SP (NUM_SP),
      .SET_W  (SET_W),
      .ENTRY_W(ENTRY_W),
      .BUFS   (BUFS),
      .BUF_W  (BUF_W),
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W)
  ) u_report (
      .clk           (clk),
      .rst_n         (rst_n),
      .done_pend     (done_pend_reg),
      .wdone_pend    (wdone_pend_reg),
      .rel_pend      (rel_pend_reg),
      .buf_err       (err_reg),
      .buf_entry     (entry_flat),
      .buf_port      (port_flat),
      .buf_tag       (tag_flat),
      .buf_set       (set_flat),
      .done_sent     (done_sent),
      .wdone_sent    (wdone_sent),
      .rel_sent      (rel_sent),
      .slot_rel_pend (slot_rel_pend),
      .slot_sector   (slot_sector),
      .slot_rel_clear(slot_rel_clear),
      .none_load     (pop_none),
      .none_entry    (pop_entry),
      .none_busy     (none_busy),
      .poison_load   (pz_finish),
      .poison_entry  (pz_finish_entry),
      .poison_busy   (poison_busy),
      .done_valid    (done_valid),
      .done_entry    (done_entry),
      .wdone_valid   (wdone_valid),
      .wdone_tag     (wdone_tag),
      .wdone_resp    (wdone_resp),
      .rel_valid     (rel_valid),
      .rel_set       (rel_set),
      .idle          (report_idle)
  );

  // ==========================================================================
  // Buffer table update
  // ==========================================================================
  reg [ BUFS-1:0] nb_hit;
  reg [ BUFS-1:0] nb_err;
  reg [BEATS-1:0] stored_next[0:BUFS-1];
  reg [BEATS-1:0] poison_next[0:BUFS-1];
  always @(*) begin
    nb_hit = {BUFS{1'b0}};
    nb_err = {BUFS{1'b0}};
    for (port = 0; port < NUM_NP; port = port + 1) begin
      if (nb_valid[port]) begin
        nb_hit[nb_buf[port*BUF_W+:BUF_W]] = 1'b1;
        if (nb_resp[port*2+:2] != `GK_RESP_OKAY) begin
          nb_err[nb_buf[port*BUF_W+:BUF_W]] = 1'b1;
        end
      end
    end

    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      freeing[buffer] = busy_reg[buffer] && acked_reg[buffer] && !wdone_pend_reg[buffer] &&
          !done_pend_reg[buffer] && !rel_pend_reg[buffer];
      stored_next[buffer] = stored_reg[buffer];
      poison_next[buffer] = poison_reg[buffer];
      if (far_req_valid && far_grant && (far_req_buf == buffer[BUF_W-1:0])) begin
        stored_next[buffer][far_req_beat] = 1'b1;
      end
      if (copy_req_valid && copy_grant && (copy_req_buf == buffer[BUF_W-1:0])) begin
        stored_next[buffer][copy_req_beat] = 1'b1;
      end
      for (port = 0; port < NUM_NP; port = port + 1) begin
        if (nrr_valid[port] && nrr_ready[port] && (nrr_buf[port*BUF_W+:BUF_W] == buffer[BUF_W-1:0])) begin
          stored_next[buffer][nrr_beat[port*BEAT_W+:BEAT_W]] = 1'b1;
          if (nrr_resp[port*2+:2] != `GK_RESP_OKAY) begin
            poison_next[buffer][nrr_beat[port*BEAT_W+:BEAT_W]] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= {BUFS{1'b0}};
      data_reg       <= {BUFS{1'b0}};
      wb_reg         <= {BUFS{1'b0}};
      link_reg       <= {BUFS{1'b0}};
      frd_pend_reg   <= {BUFS{1'b0}};
      copy_pend_reg  <= {BUFS{1'b0}};
      nw_sent_reg    <= {BUFS{1'b0}};
      fwr_sent_reg   <= {BUFS{1'b0}};
      acked_reg      <= {BUFS{1'b0}};
      err_reg        <= {BUFS{1'b0}};
      wdone_pend_reg <= {BUFS{1'b0}};
      done_pend_reg  <= {BUFS{1'b0}};
      rel_pend_reg   <= {BUFS{1'b0}};
      for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
        stored_reg[buffer] <= {BEATS{1'b0}};
        poison_reg[buffer] <= {BEATS{1'b0}};
      end
    end else begin
      for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
        stored_reg[buffer] <= stored_next[buffer];
        poison_reg[buffer] <= poison_next[buffer];

        // Progress
        if (link_reg[buffer] && !slot_rdo_busy[slot_mem[buffer]]) begin
          link_reg[buffer] <= 1'b0;
        end
        if (frd_load && (frd_pick == buffer[BUF_W-1:0])) begin
          frd_pend_reg[buffer] <= 1'b0;
        end
        if (copy_load && (copy_pick == buffer[BUF_W-1:0])) begin
          copy_pend_reg[buffer] <= 1'b0;
        end
        if (nw_load && (nw_pick == buffer[BUF_W-1:0])) begin
          nw_sent_reg[buffer] <= 1'b1;
        end
        if (fwr_load && (fwr_pick == buffer[BUF_W-1:0])) begin
          fwr_sent_reg[buffer] <= 1'b1;
        end
        if (far_take && (frr_buf == buffer[BUF_W-1:0]) && (frr_resp != `GK_RESP_OKAY)) begin
          err_reg[buffer] <= 1'b1;
        end

        // Completion
        if (nb_hit[buffer] && busy_reg[buffer] && !wb_reg[buffer]) begin
          acked_reg[buffer]    <= 1'b1;
          rel_pend_reg[buffer] <= 1'b1;
          if (is_write(op_mem[buffer])) begin
            wdone_pend_reg[buffer] <= 1'b1;
          end else begin
            done_pend_reg[buffer] <= 1'b1;
          end
          if (nb_err[buffer]) begin
            err_reg[buffer] <= 1'b1;
          end
        end
        if (fb_valid && (fb_buf == buffer[BUF_W-1:0]) && busy_reg[buffer] && wb_reg[buffer]) begin
          acked_reg[buffer] <= 1'b1;
        end
        if (wdone_sent[buffer]) begin
          wdone_pend_reg[buffer] <= 1'b0;
          done_pend_reg[buffer]  <= 1'b1;
        end
        if (done_sent[buffer]) begin
          done_pend_reg[buffer] <= 1'b0;
        end
        if (rel_sent[buffer]) begin
          rel_pend_reg[buffer] <= 1'b0;
        end
        if (freeing[buffer]) begin
          busy_reg[buffer] <= 1'b0;
        end
        if (data_done[buffer] || freeing[buffer]) begin
          data_reg[buffer] <= 1'b0;
        end
        if (((pop_buffer || issue_now) && (free_low == buffer[BUF_W-1:0])) ||
            (rdo_take && (rdo_buf == buffer[BUF_W-1:0]))) begin
          data_reg[buffer] <= 1'b1;
        end

        // Allocation by a dispatch or a far issue
        if ((pop_buffer || issue_now) && (free_low == buffer[BUF_W-1:0])) begin
          busy_reg[buffer]      <= 1'b1;
          wb_reg[buffer]        <= 1'b0;
          link_reg[buffer]      <= issue_now ? pend_link : pop_wb;
          frd_pend_reg[buffer]  <= issue_now;
          copy_pend_reg[buffer] <= !issue_now;
          nw_sent_reg[buffer]   <= 1'b0;
          fwr_sent_reg[buffer]  <= 1'b0;
          acked_reg[buffer]     <= 1'b0;
          err_reg[buffer]       <= 1'b0;
          stored_reg[buffer]    <= {BEATS{1'b0}};
          poison_reg[buffer]    <= {BEATS{1'b0}};
        end

        // Allocation by a read-out
        if (rdo_take && (rdo_buf == buffer[BUF_W-1:0])) begin
          busy_reg[buffer]      <= 1'b1;
          wb_reg[buffer]        <= 1'b1;
          link_reg[buffer]      <= 1'b0;
          frd_pend_reg[buffer]  <= 1'b0;
          copy_pend_reg[buffer] <= 1'b0;
          nw_sent_reg[buffer]   <= 1'b0;
          fwr_sent_reg[buffer]  <= 1'b0;
          acked_reg[buffer]     <= 1'b0;
          err_reg[buffer]       <= 1'b0;
          stored_reg[buffer]    <= {BEATS{1'b0}};
          poison_reg[buffer]    <= {BEATS{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue_now) begin
      op_mem[free_low]     <= pend_write_fill ? `GK_FE_WRITE_FILL : `GK_FE_READ_FILL;
      entry_mem[free_low]  <= pend_entry;
      port_mem[free_low]   <= pend_port;
      tag_mem[free_low]    <= pend_tag;
      first_mem[free_low]  <= pend_first;
      last_mem[free_low]   <= pend_last;
      ssaddr_mem[free_low] <= pend_ssaddr;
      way_mem[free_low]    <= pend_way;
      part_mem[free_low]   <= pend_part;
      slot_mem[free_low]   <= pend_slot;
      need_mem[free_low]   <= ALL_BEATS;
      dslot_mem[free_low]  <= dfree_low;
    end
    if (pop_buffer) begin
      dslot_mem[free_low]  <= dfree_low;
      op_mem[free_low]     <= pop_op;
      entry_mem[free_low]  <= pop_entry;
      port_mem[free_low]   <= pop_port;
      tag_mem[free_low]    <= pop_tag;
      first_mem[free_low]  <= pop_first;
      last_mem[free_low]   <= pop_last;
      ssaddr_mem[free_low] <= pop_ssaddr;
      way_mem[free_low]    <= head_way[pop_idx*WAY_W+:WAY_W];
      part_mem[free_low]   <= head_part[pop_idx*PART_W+:PART_W];
      slot_mem[free_low]   <= slot_alloc_idx;
      need_mem[free_low]   <= needs_far(pop_op) ? ALL_BEATS : beat_range(pop_first, pop_last);
    end
    if (rdo_take) begin
      op_mem[rdo_buf]     <= `GK_FE_NONE;
      ssaddr_mem[rdo_buf] <= {{(SSADDR_W - SUB_W) {1'b0}}, rdo_sub};
      slot_mem[rdo_buf]   <= rdo_slot;
      need_mem[rdo_buf]   <= ALL_BEATS;
      port_mem[rdo_buf]   <= 2'd0;
      part_mem[rdo_buf]   <= slot_part[rdo_slot*PART_W+:PART_W];
      dslot_mem[rdo_buf]  <= rdo_dslot;
    end
  end

  // ==========================================================================
  // Record search
  // ==========================================================================
  reg [BANKS*WAYS-1:0] buf_busy_ways;
  reg [BANKS*WAYS-1:0] buf_busy_sub;
  reg [      WAYS-1:0] buf_way_bit;
  reg [BANKS*WAYS-1:0] busy_ways_reg;
  reg [BANKS*WAYS-1:0] busy_sub_reg;
  always @(*) begin
    buf_busy_ways = {BANKS * WAYS{1'b0}};
    buf_busy_sub  = {BANKS * WAYS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
        buf_way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << way_mem[buffer];
        if (busy_reg[buffer] && !wb_reg[buffer] && !acked_reg[buffer] &&
            (ssaddr_mem[buffer][SUB_W+:SET_W] == fsrch_set[bank*SET_W+:SET_W])) begin
          buf_busy_ways[bank*WAYS+:WAYS] = buf_busy_ways[bank*WAYS+:WAYS] | buf_way_bit;
          if (ssaddr_mem[buffer][SUB_W-1:0] == fsrch_sub[bank*SUB_W+:SUB_W]) begin
            buf_busy_sub[bank*WAYS+:WAYS] = buf_busy_sub[bank*WAYS+:WAYS] | buf_way_bit;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_ways_reg <= {BANKS * WAYS{1'b0}};
      busy_sub_reg  <= {BANKS * WAYS{1'b0}};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (fsrch_valid[bank]) begin
          busy_ways_reg[bank*WAYS+:WAYS] <= buf_busy_ways[bank*WAYS+:WAYS] |
              slot_busy_ways[bank*WAYS+:WAYS] | queue_busy_ways[bank*WAYS+:WAYS] |
              pend_busy_ways[bank*WAYS+:WAYS];
          busy_sub_reg[bank*WAYS+:WAYS] <= buf_busy_sub[bank*WAYS+:WAYS] |
              slot_busy_sub[bank*WAYS+:WAYS] | queue_busy_sub[bank*WAYS+:WAYS] |
              pend_busy_sub[bank*WAYS+:WAYS];
        end
      end
    end
  end

  assign fsrch_busy_ways = busy_ways_reg;
  assign fsrch_busy_sub  = busy_sub_reg;

  // ==========================================================================
  // Status
  // ==========================================================================
  // A far write error has no path back to the requester; the far scheduler
  // logs it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] far_write_resp = fb_resp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Forced write batch: the read-out slots are all held, or a fill waits
  // behind a write-back record.
  reg force_reg;
  reg raw_wait;
  always @(*) begin
    raw_wait = 1'b0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (head_valid[bank] && check_reg[bank] && raw_reg[bank] && needs_far(
              head_op[bank*OP_W+:OP_W]
          )) begin
        raw_wait = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      force_reg <= 1'b0;
    end else begin
      force_reg <= raw_wait || (wb_held >= DSLOTS - FILL_LIMIT);
    end
  end

  assign fq_force = force_reg;

  assign idle = (&queue_empty) && !(|busy_reg) && slots_idle && !frd_valid_reg && pend_idle &&
      !issue_now &&
      !nw_valid_reg && !fwr_valid_reg && forward_idle && report_idle && data_idle;

endmodule
