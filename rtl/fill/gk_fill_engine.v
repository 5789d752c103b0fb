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
    parameter ENTRY_W  = `GK_TRK_W,
    parameter NEAR_AW  = `GK_NEAR_AW,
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
    input  wire [      BANKS*`GK_NT_W-1:0] fe_nt_slot,
    output wire [               BANKS-1:0] fe_credit,
    input  wire [               BANKS-1:0] fe_wait,
    output wire [               BANKS-1:0] fe_wait_credit,

    // ------------------------------------------------------------------------
    // Record search from the tag banks (issued T3, answered T4)
    // ------------------------------------------------------------------------
    input  wire [             BANKS-1:0] fsrch_valid,
    input  wire [       BANKS*SET_W-1:0] fsrch_set,
    input  wire [   BANKS*`GK_SUB_W-1:0] fsrch_sub,
    input  wire [BANKS*`GK_SECTOR_W-1:0] fsrch_sector,
    output wire [        BANKS*WAYS-1:0] fsrch_busy_ways,
    output wire [        BANKS*WAYS-1:0] fsrch_busy_sub,
    output wire [        BANKS*WAYS-1:0] fsrch_wait_ways,
    output wire [             BANKS-1:0] fsrch_sector_held,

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
    output wire                             nw_nt,
    output wire [             `GK_NT_W-1:0] nw_slot,
    output wire [               NUM_NP-1:0] nwd_valid,
    input  wire [               NUM_NP-1:0] nwd_ready,
    output wire [ NUM_NP*`GK_MP_DATA_W-1:0] nwd_data,
    output wire [ NUM_NP*`GK_MP_STRB_W-1:0] nwd_strb,
    output wire [               NUM_NP-1:0] nwd_last,
    input  wire [               NUM_NP-1:0] nb_valid,
    input  wire [NUM_NP*`GK_FILL_BUF_W-1:0] nb_buf,
    input  wire [             NUM_NP*2-1:0] nb_resp,
    input  wire                             ntb_valid,
    input  wire [       `GK_FILL_BUF_W-1:0] ntb_buf,
    output wire                             nrd_valid,
    input  wire                             nrd_ready,
    output wire [              NEAR_AW-1:0] nrd_addr,
    output wire [       `GK_FILL_BUF_W-1:0] nrd_buf,
    output wire                             nrd_nt,
    output wire [             `GK_NT_W-1:0] nrd_slot,
    input  wire [               NUM_NP-1:0] nrr_valid,
    output wire [               NUM_NP-1:0] nrr_ready,
    input  wire [NUM_NP*`GK_FILL_BUF_W-1:0] nrr_buf,
    input  wire [    NUM_NP*`GK_BEAT_W-1:0] nrr_beat,
    input  wire [ NUM_NP*`GK_MP_DATA_W-1:0] nrr_data,
    input  wire [             NUM_NP*2-1:0] nrr_resp,

    // ------------------------------------------------------------------------
    // NT buffer read hits
    // ------------------------------------------------------------------------
    output wire                      ntr_valid,
    input  wire                      ntr_ready,
    output wire [      `GK_NT_W-1:0] ntr_slot,
    output wire [               1:0] ntr_port,
    output wire [`GK_PORT_TAG_W-1:0] ntr_tag,
    output wire [    `GK_BEAT_W-1:0] ntr_beat_first,
    output wire [    `GK_BEAT_W-1:0] ntr_beat_last,
    output wire [       ENTRY_W-1:0] ntr_entry,
    output wire                      nt_poison_valid,
    output wire [      `GK_NT_W-1:0] nt_poison_slot,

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
    output wire [    `GK_BEAT_W-1:0] fwr_beat_first,
    output wire [    `GK_BEAT_W-1:0] fwr_beat_last,
    output wire                      fwd_valid,
    input  wire                      fwd_ready,
    output wire [ `GK_MP_DATA_W-1:0] fwd_data,
    output wire [ `GK_MP_STRB_W-1:0] fwd_strb,
    output wire                      fwd_poison,
    output wire                      fwd_last,
    input  wire                      fb_valid,
    input  wire [`GK_FILL_BUF_W-1:0] fb_buf,
    input  wire [               1:0] fb_resp,

    // ------------------------------------------------------------------------
    // Tag fix-up of subsectors filled with lost data
    // ------------------------------------------------------------------------
    output wire                    fix_valid,
    input  wire                    fix_ready,
    output wire [`GK_SSADDR_W-1:0] fix_ssaddr,
    output wire [       WAY_W-1:0] fix_way,
    input  wire                    fix_done,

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
  localparam PLACES = BANKS * `GK_FE_CREDITS;
  localparam PLACE_SS_W = PLACES * SSADDR_W;

  // ==========================================================================
  // Dispatch queues
  // ==========================================================================
  wire [         BANKS-1:0] head_valid;
  wire [ BANKS*ENTRY_W-1:0] head_entry;
  wire [    BANKS*OP_W-1:0] head_op;
  wire [BANKS*SSADDR_W-1:0] head_ssaddr;
  wire [  BANKS*PART_W-1:0] head_part;
  wire [       BANKS*2-1:0] head_port;
  wire [   BANKS*TAG_W-1:0] head_tag;
  wire [  BANKS*BEAT_W-1:0] head_first;
  wire [  BANKS*BEAT_W-1:0] head_last;
  wire [   BANKS*WAY_W-1:0] head_way;
  wire [         BANKS-1:0] head_wb_valid;
  wire [BANKS*SECTOR_W-1:0] head_wb_sector;
  wire [BANKS*`GK_SUBS-1:0] head_wb_mask;
  wire [BANKS*`GK_SUBS-1:0] head_wb_poison;
  wire [  BANKS*PART_W-1:0] head_wb_part;
  wire [BANKS*`GK_NT_W-1:0] head_nt_slot;
  wire [         BANKS-1:0] queue_empty;
  wire [         BANKS-1:0] queue_sector_held;
  reg  [         BANKS-1:0] sector_held_reg;
  wire [    BANKS*WAYS-1:0] queue_busy_ways;
  wire [    BANKS*WAYS-1:0] queue_busy_sub;
  wire [    BANKS*WAYS-1:0] queue_wait_ways;
  wire [         BANKS-1:0] pop_bank;
  wire [         BANKS-1:0] head_raw;
  wire [         BANKS-1:0] raw_wait;
  wire                      hold_limit;
  wire                      hold_record;
  wire [    PLACE_SS_W-1:0] entry_ssaddr;
  wire [        PLACES-1:0] entry_raw;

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
          .in_nt_slot     (fe_nt_slot[gbank*`GK_NT_W+:`GK_NT_W]),
          .in_wait        (fe_wait[gbank]),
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
          .head_nt_slot   (head_nt_slot[gbank*`GK_NT_W+:`GK_NT_W]),
          .head_raw       (head_raw[gbank]),
          .pop            (pop_bank[gbank]),
          .credit         (fe_credit[gbank]),
          .wait_credit    (fe_wait_credit[gbank]),
          .hold_limit     (hold_limit),
          .hold_record    (hold_record),
          .entry_ssaddr   (entry_ssaddr[gbank*`GK_FE_CREDITS*SSADDR_W+:`GK_FE_CREDITS*SSADDR_W]),
          .entry_raw      (entry_raw[gbank*`GK_FE_CREDITS+:`GK_FE_CREDITS]),
          .raw_wait       (raw_wait[gbank]),
          .srch_set       (fsrch_set[gbank*SET_W+:SET_W]),
          .srch_sub       (fsrch_sub[gbank*SUB_W+:SUB_W]),
          .busy_ways      (queue_busy_ways[gbank*WAYS+:WAYS]),
          .busy_sub       (queue_busy_sub[gbank*WAYS+:WAYS]),
          .wait_ways      (queue_wait_ways[gbank*WAYS+:WAYS]),
          .srch_sector    (fsrch_sector[gbank*SECTOR_W+:SECTOR_W]),
          .sector_held    (queue_sector_held[gbank]),
          .empty          (queue_empty[gbank])
      );
    end
  endgenerate

  // Sector search, answered a cycle later like the record search
  always @(posedge clk) begin
    if (!rst_n) begin
      sector_held_reg <= {BANKS{1'b0}};
    end else begin
      sector_held_reg <= queue_sector_held;
    end
  end

  assign fsrch_sector_held = sector_held_reg;

  // ==========================================================================
  // Buffer table
  // ==========================================================================
  wire [          BUFS-1:0] buf_busy;
  wire [          BUFS-1:0] buf_wb;
  wire [          BUFS-1:0] buf_link;
  wire [          BUFS-1:0] buf_limit;
  wire [          BUFS-1:0] buf_frd_pend;
  wire [          BUFS-1:0] buf_copy_pend;
  wire [          BUFS-1:0] buf_nw_sent;
  wire [          BUFS-1:0] buf_fwr_sent;
  wire [          BUFS-1:0] buf_acked;
  wire [          BUFS-1:0] buf_err;
  wire [          BUFS-1:0] buf_wdone_pend;
  wire [          BUFS-1:0] buf_done_pend;
  wire [          BUFS-1:0] buf_rel_pend;
  wire [          BUFS-1:0] buf_fix_pend;
  wire [          BUFS-1:0] buf_data;
  wire [    BUFS*BUF_W-1:0] buf_dslot;
  wire [          BUFS-1:0] data_done;
  wire                      fix_clear;
  wire [         BUF_W-1:0] fix_clear_buf;
  wire [          BUFS-1:0] freeing;
  wire [     BUFS*OP_W-1:0] buf_op;
  wire [          BUFS-1:0] buf_nt;
  wire [        BUFS*2-1:0] buf_port;
  wire [    BUFS*TAG_W-1:0] buf_tag;
  wire [   BUFS*BEAT_W-1:0] buf_first;
  wire [   BUFS*BEAT_W-1:0] buf_last;
  wire [ BUFS*SSADDR_W-1:0] buf_ssaddr;
  wire [    BUFS*SET_W-1:0] buf_set;
  wire [    BUFS*WAY_W-1:0] buf_way;
  wire [          BUFS-1:0] buf_near_port;
  wire [   BUFS*PART_W-1:0] buf_part;
  wire [   BUFS*SLOT_W-1:0] buf_slot;
  wire [    BUFS*BEATS-1:0] buf_need;
  wire [    BUFS*BEATS-1:0] buf_stored;
  wire [    BUFS*BEATS-1:0] buf_poison;
  wire [        NUM_NP-1:0] rdo_done_valid;
  wire [ NUM_NP*SLOT_W-1:0] rdo_done_slot;
  wire [  NUM_NP*SUB_W-1:0] rdo_done_sub;
  wire [        SLOT_W-1:0] fb_slot;
  wire [         SUB_W-1:0] fb_sub;

  // ==========================================================================
  // Write-back records
  // ==========================================================================
  wire                      slot_free_valid;
  wire [        SLOT_W-1:0] slot_alloc_idx;
  wire                      slot_alloc;
  wire                      rdo_buf_valid;
  wire [         BUF_W-1:0] rdo_buf;
  wire                      rdo_take;
  wire [        SLOT_W-1:0] rdo_slot;
  wire [         SUB_W-1:0] rdo_sub;
  wire [      SECTOR_W-1:0] rdo_sector;
  wire [        PART_W-1:0] rdo_part;
  wire                      rdo_poison;
  wire [         SLOTS-1:0] slot_dep_clear;
  wire [         SLOTS-1:0] slot_rdo_busy;
  wire [SLOTS*SECTOR_W-1:0] slot_sector;
  wire [         SLOTS-1:0] slot_rel_pend;
  wire [         SLOTS-1:0] slot_rel_clear;
  wire [    BANKS*WAYS-1:0] slot_busy_ways;
  wire [    BANKS*WAYS-1:0] slot_busy_sub;
  wire                      slots_idle;

  // ==========================================================================
  // Dispatch pop
  // ==========================================================================
  wire [    `GK_BANK_W-1:0] pop_idx;
  wire                      pop_any;
  wire [          OP_W-1:0] pop_op;
  wire [       ENTRY_W-1:0] pop_entry;
  wire [        BEAT_W-1:0] pop_first;
  wire [        BEAT_W-1:0] pop_last;
  wire [               1:0] pop_port;
  wire [         TAG_W-1:0] pop_tag;
  wire                      pop_nt;
  wire [      `GK_NT_W-1:0] pop_nt_slot;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      pop_buffer;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         BUF_W-1:0] free_low;
  wire                      none_busy;
  wire                      poison_busy;
  wire                      pz_active;
  wire                      pz_finish;
  wire                      issue_now;
  wire                      alloc_valid;
  wire [          OP_W-1:0] alloc_op;
  wire [       ENTRY_W-1:0] alloc_entry;
  wire [               1:0] alloc_port;
  wire [         TAG_W-1:0] alloc_tag;
  wire [        BEAT_W-1:0] alloc_first;
  wire [        BEAT_W-1:0] alloc_last;
  wire [      SSADDR_W-1:0] alloc_ssaddr;
  wire [         WAY_W-1:0] alloc_way;
  wire [        PART_W-1:0] alloc_part;
  wire [        SLOT_W-1:0] alloc_slot;
  wire                      alloc_link;
  wire [      `GK_NT_W-1:0] alloc_nt_slot;
  wire [    BANKS*WAYS-1:0] pend_busy_ways;
  wire [    BANKS*WAYS-1:0] pend_busy_sub;
  wire                      pend_idle;
  wire                      dfree_low_valid;
  wire [         BUF_W-1:0] dfree_low;
  wire                      dfree_high_valid;
  wire [         BUF_W-1:0] rdo_dslot;
  wire [           BUF_W:0] dfree_count;

  gk_fill_pop #(
      .NUM_PART(NUM_PART),
      .ENTRIES (ENTRIES),
      .BANKS   (BANKS),
      .SET_W   (SET_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .ENTRY_W (ENTRY_W),
      .BUFS    (BUFS),
      .BUF_W   (BUF_W),
      .DSLOTS  (DSLOTS),
      .SLOT_W  (SLOT_W)
  ) u_pop (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head_entry      (head_entry),
      .head_op         (head_op),
      .head_ssaddr     (head_ssaddr),
      .head_part       (head_part),
      .head_port       (head_port),
      .head_tag        (head_tag),
      .head_first      (head_first),
      .head_last       (head_last),
      .head_way        (head_way),
      .head_wb_valid   (head_wb_valid),
      .head_nt_slot    (head_nt_slot),
      .head_raw        (head_raw),
      .raw_wait        (raw_wait),
      .hold_limit      (hold_limit),
      .hold_record     (hold_record),
      .busy            (buf_busy),
      .wb              (buf_wb),
      .data            (buf_data),
      .link            (buf_link),
      .limit           (buf_limit),
      .dfree_low_valid (dfree_low_valid),
      .dfree_low       (dfree_low),
      .dfree_high_valid(dfree_high_valid),
      .rdo_dslot       (rdo_dslot),
      .dfree_count     (dfree_count),
      .slot_free_valid (slot_free_valid),
      .slot_alloc_idx  (slot_alloc_idx),
      .rdo_take        (rdo_take),
      .pz_active       (pz_active),
      .pz_finish       (pz_finish),
      .poison_busy     (poison_busy),
      .none_busy       (none_busy),
      .ntr_ready       (ntr_ready),
      .fq_rd_work      (fq_rd_work),
      .fq_rd_room      (fq_rd_room),
      .fq_force        (fq_force),
      .fq_grant_valid  (fq_grant_valid),
      .fq_grant_write  (fq_grant_write),
      .fq_grant_part   (fq_grant_part),
      .pop_bank        (pop_bank),
      .pop_idx         (pop_idx),
      .pop_any         (pop_any),
      .pop_op          (pop_op),
      .pop_entry       (pop_entry),
      .pop_first       (pop_first),
      .pop_last        (pop_last),
      .pop_port        (pop_port),
      .pop_tag         (pop_tag),
      .pop_nt          (pop_nt),
      .pop_nt_slot     (pop_nt_slot),
      .pop_buffer      (pop_buffer),
      .slot_alloc      (slot_alloc),
      .free_low        (free_low),
      .rdo_buf_valid   (rdo_buf_valid),
      .rdo_buf         (rdo_buf),
      .issue_now       (issue_now),
      .alloc_valid     (alloc_valid),
      .alloc_op        (alloc_op),
      .alloc_entry     (alloc_entry),
      .alloc_port      (alloc_port),
      .alloc_tag       (alloc_tag),
      .alloc_first     (alloc_first),
      .alloc_last      (alloc_last),
      .alloc_ssaddr    (alloc_ssaddr),
      .alloc_way       (alloc_way),
      .alloc_part      (alloc_part),
      .alloc_slot      (alloc_slot),
      .alloc_link      (alloc_link),
      .alloc_nt_slot   (alloc_nt_slot),
      .srch_set        (fsrch_set),
      .srch_sub        (fsrch_sub),
      .pend_busy_ways  (pend_busy_ways),
      .pend_busy_sub   (pend_busy_sub),
      .pend_idle       (pend_idle)
  );

  // NT read hits are read out of the NT store, which reports them done
  assign ntr_valid      = pop_any && (pop_op == `GK_FE_NT_READ_HIT);
  assign ntr_slot       = pop_nt_slot;
  assign ntr_port       = pop_port;
  assign ntr_tag        = pop_tag;
  assign ntr_beat_first = pop_first;
  assign ntr_beat_last  = pop_last;
  assign ntr_entry      = pop_entry;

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
      .NEAR_AW(NEAR_AW),
      .DEPTH  (`GK_FE_CREDITS)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry_ssaddr  (entry_ssaddr),
      .entry_raw     (entry_raw),
      .free_valid    (slot_free_valid),
      .alloc_valid   (slot_alloc),
      .alloc_sector  (head_wb_sector[pop_idx*SECTOR_W+:SECTOR_W]),
      .alloc_way     (head_way[pop_idx*WAY_W+:WAY_W]),
      .alloc_mask    (head_wb_mask[pop_idx*`GK_SUBS+:`GK_SUBS]),
      .alloc_poison  (head_wb_poison[pop_idx*`GK_SUBS+:`GK_SUBS]),
      .alloc_part    (head_wb_part[pop_idx*PART_W+:PART_W]),
      .alloc_nt      (pop_nt),
      .alloc_nt_slot (pop_nt_slot),
      .alloc_idx     (slot_alloc_idx),
      .rdo_buf_valid (rdo_buf_valid),
      .rdo_buf       (rdo_buf),
      .rdo_take      (rdo_take),
      .rdo_slot      (rdo_slot),
      .rdo_sub       (rdo_sub),
      .rdo_sector    (rdo_sector),
      .rdo_part      (rdo_part),
      .rdo_poison    (rdo_poison),
      .nrd_valid     (nrd_valid),
      .nrd_ready     (nrd_ready),
      .nrd_addr      (nrd_addr),
      .nrd_buf       (nrd_buf),
      .nrd_nt        (nrd_nt),
      .nrd_nt_slot   (nrd_slot),
      .rdo_done_valid(rdo_done_valid),
      .rdo_done_slot (rdo_done_slot),
      .rdo_done_sub  (rdo_done_sub),
      .far_done_valid(fb_valid && buf_wb[fb_buf]),
      .far_done_slot (fb_slot),
      .far_done_sub  (fb_sub),
      .slot_dep_clear(slot_dep_clear),
      .slot_rdo_busy (slot_rdo_busy),
      .slot_sector   (slot_sector),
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
  // Buffer issue
  // ==========================================================================
  wire                        frd_load;
  wire [           BUF_W-1:0] frd_pick;
  wire                        nw_port;
  wire                        nw_accept;
  wire                        nw_load;
  wire [           BUF_W-1:0] nw_pick;
  wire [NUM_NP*(JOB_W+1)-1:0] nwd_jobs;
  wire [           BEATS-1:0] fwr_poison;
  wire                        fwr_accept;
  wire                        fwr_load;
  wire [           BUF_W-1:0] fwr_pick;
  wire [             JOB_W:0] fwd_jobs;

  gk_fill_issue #(
      .NUM_NP  (NUM_NP),
      .NUM_PART(NUM_PART),
      .SET_W  (SET_W),
      .WAY_W  (WAY_W),
      .NEAR_AW(NEAR_AW),
      .BUFS   (BUFS),
      .BUF_W  (BUF_W),
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .JOBS   (JOBS),
      .JOB_W  (JOB_W)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (buf_busy),
      .wb            (buf_wb),
      .link          (buf_link),
      .frd_pend      (buf_frd_pend),
      .copy_pend     (buf_copy_pend),
      .nw_sent       (buf_nw_sent),
      .fwr_sent      (buf_fwr_sent),
      .buf_op        (buf_op),
      .buf_nt        (buf_nt),
      .buf_near_port (buf_near_port),
      .buf_part      (buf_part),
      .buf_slot      (buf_slot),
      .buf_need      (buf_need),
      .buf_stored    (buf_stored),
      .buf_poison    (buf_poison),
      .alloc_valid   (alloc_valid),
      .alloc_buf     (free_low),
      .alloc_op      (alloc_op),
      .alloc_ssaddr  (alloc_ssaddr),
      .alloc_first   (alloc_first),
      .alloc_last    (alloc_last),
      .alloc_way     (alloc_way),
      .alloc_part    (alloc_part),
      .alloc_nt_slot (alloc_nt_slot),
      .rdo_take      (rdo_take),
      .rdo_buf       (rdo_buf),
      .rdo_ssaddr    ({rdo_sector, rdo_sub}),
      .slot_dep_clear(slot_dep_clear),
      .nwd_jobs      (nwd_jobs),
      .fwd_jobs      (fwd_jobs),
      .frd_valid     (frd_valid),
      .frd_ready     (frd_ready),
      .frd_buf       (frd_buf),
      .frd_ssaddr    (frd_ssaddr),
      .frd_beat      (frd_beat),
      .frd_part      (frd_part),
      .frd_load      (frd_load),
      .frd_pick      (frd_pick),
      .nw_valid      (nw_valid),
      .nw_ready      (nw_ready),
      .nw_addr       (nw_addr),
      .nw_buf        (nw_buf),
      .nw_beat_first (nw_beat_first),
      .nw_beat_last  (nw_beat_last),
      .nw_nt         (nw_nt),
      .nw_slot       (nw_slot),
      .nw_port       (nw_port),
      .nw_accept     (nw_accept),
      .nw_load       (nw_load),
      .nw_pick       (nw_pick),
      .fwr_valid     (fwr_valid),
      .fwr_ready     (fwr_ready),
      .fwr_buf       (fwr_buf),
      .fwr_ssaddr    (fwr_ssaddr),
      .fwr_part      (fwr_part),
      .fwr_first     (fwr_beat_first),
      .fwr_last      (fwr_beat_last),
      .fwr_poison    (fwr_poison),
      .fwr_accept    (fwr_accept),
      .fwr_load      (fwr_load),
      .fwr_pick      (fwr_pick),
      .fq_wr_work    (fq_wr_work),
      .fq_wr_room    (fq_wr_room),
      .fq_wr_waiting (fq_wr_waiting),
      .fq_grant_valid(fq_grant_valid),
      .fq_grant_write(fq_grant_write),
      .fq_grant_part (fq_grant_part)
  );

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
  // A write-back by maintenance, from near memory or from the NT buffer
  wire               pop_none = pop_any && ((pop_op == `GK_FE_NONE) || (pop_op == `GK_FE_NT_CLEAN));

  gk_fill_forward #(
      .NUM_SP (NUM_SP),
      .ENTRY_W(ENTRY_W),
      .BUFS   (BUFS),
      .BUF_W  (BUF_W)
  ) u_forward (
      .clk            (clk),
      .rst_n          (rst_n),
      .buf_op         (buf_op),
      .buf_port       (buf_port),
      .buf_tag        (buf_tag),
      .buf_first      (buf_first),
      .buf_last       (buf_last),
      .copy_pend      (buf_copy_pend),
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
  // Data store and its readers
  // ==========================================================================
  // The store is addressed by data slot, the rest of the engine by entry
  wire                       data_idle;
  reg     [NUM_NP*BUF_W-1:0] nrr_dslot;
  integer                    port;

  always @(*) begin
    for (port = 0; port < NUM_NP; port = port + 1) begin
      nrr_dslot[port*BUF_W+:BUF_W] = buf_dslot[nrr_buf[port*BUF_W+:BUF_W]*BUF_W+:BUF_W];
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
      .far_req_buf    (buf_dslot[far_req_buf*BUF_W+:BUF_W]),
      .far_req_word   (far_req_word),
      .far_grant      (far_grant),
      .copy_req_valid (copy_req_valid),
      .copy_req_beat  (copy_req_beat),
      .copy_req_buf   (buf_dslot[copy_req_buf*BUF_W+:BUF_W]),
      .copy_req_word  (copy_req_word),
      .copy_grant     (copy_grant),
      .nrr_valid      (nrr_valid),
      .nrr_ready      (nrr_ready),
      .nrr_buf        (nrr_dslot),
      .nrr_beat       (nrr_beat),
      .nrr_data       (nrr_data),
      .nw_push        (nw_accept),
      .nw_push_port   (nw_port),
      .nw_push_buf    (buf_dslot[nw_buf*BUF_W+:BUF_W]),
      .nw_push_first  (nw_beat_first),
      .nw_push_last   (nw_beat_last),
      .nwd_jobs       (nwd_jobs),
      .fwr_push       (fwr_accept),
      .fwr_push_buf   (buf_dslot[fwr_buf*BUF_W+:BUF_W]),
      .fwr_push_poison(fwr_poison),
      .fwr_push_first (fwr_beat_first),
      .fwr_push_last  (fwr_beat_last),
      .fwd_jobs       (fwd_jobs),
      .nwd_valid      (nwd_valid),
      .nwd_ready      (nwd_ready),
      .nwd_data       (nwd_data),
      .nwd_strb       (nwd_strb),
      .nwd_last       (nwd_last),
      .fwd_valid      (fwd_valid),
      .fwd_ready      (fwd_ready),
      .fwd_data       (fwd_data),
      .fwd_strb       (fwd_strb),
      .fwd_poison     (fwd_poison),
      .fwd_last       (fwd_last),
      .idle           (data_idle)
  );

  // ==========================================================================
  // Data slots
  // ==========================================================================
  gk_fill_dslot #(
      .NUM_NP(NUM_NP),
      .BUFS  (BUFS),
      .BUF_W (BUF_W),
      .DSLOTS(DSLOTS),
      .JOBS  (JOBS),
      .JOB_W (JOB_W)
  ) u_dslot (
      .clk             (clk),
      .rst_n           (rst_n),
      .data            (buf_data),
      .buf_dslot       (buf_dslot),
      .freeing         (freeing),
      .alloc_valid     (alloc_valid),
      .rdo_take        (rdo_take),
      .nw_accept       (nw_accept),
      .nw_port         (nw_port),
      .nw_buf          (nw_buf),
      .nwd_valid       (nwd_valid),
      .nwd_ready       (nwd_ready),
      .nwd_last        (nwd_last),
      .fwr_accept      (fwr_accept),
      .fwr_buf         (fwr_buf),
      .fwd_valid       (fwd_valid),
      .fwd_ready       (fwd_ready),
      .fwd_last        (fwd_last),
      .dfree_low_valid (dfree_low_valid),
      .dfree_low       (dfree_low),
      .dfree_high_valid(dfree_high_valid),
      .rdo_dslot       (rdo_dslot),
      .dfree_count     (dfree_count),
      .data_done       (data_done)
  );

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
      .done_pend     (buf_done_pend & ~buf_fix_pend),
      .wdone_pend    (buf_wdone_pend & ~buf_fix_pend),
      .rel_pend      (buf_rel_pend),
      .buf_err       (buf_err),
      .buf_port      (buf_port),
      .buf_tag       (buf_tag),
      .buf_set       (buf_set),
      .alloc_valid   (alloc_valid),
      .alloc_buf     (free_low),
      .alloc_entry   (alloc_entry),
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
  // Buffer table
  // ==========================================================================
  gk_fill_table #(
      .NUM_NP(NUM_NP),
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .BUFS  (BUFS),
      .BUF_W (BUF_W),
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (alloc_valid),
      .free_low       (free_low),
      .dfree_low      (dfree_low),
      .alloc_op       (alloc_op),
      .alloc_port     (alloc_port),
      .alloc_tag      (alloc_tag),
      .alloc_first    (alloc_first),
      .alloc_last     (alloc_last),
      .alloc_ssaddr   (alloc_ssaddr),
      .alloc_way      (alloc_way),
      .alloc_part     (alloc_part),
      .alloc_slot     (alloc_slot),
      .alloc_nt_slot  (alloc_nt_slot),
      .alloc_link     (alloc_link),
      .rdo_take       (rdo_take),
      .rdo_buf        (rdo_buf),
      .rdo_dslot      (rdo_dslot),
      .rdo_slot       (rdo_slot),
      .rdo_sub        (rdo_sub),
      .rdo_sector     (rdo_sector),
      .rdo_part       (rdo_part),
      .rdo_poison     (rdo_poison),
      .data_done      (data_done),
      .far_req_valid  (far_req_valid),
      .far_grant      (far_grant),
      .far_req_buf    (far_req_buf),
      .far_req_beat   (far_req_beat),
      .copy_req_valid (copy_req_valid),
      .copy_grant     (copy_grant),
      .copy_req_buf   (copy_req_buf),
      .copy_req_beat  (copy_req_beat),
      .nrr_valid      (nrr_valid),
      .nrr_ready      (nrr_ready),
      .nrr_buf        (nrr_buf),
      .nrr_beat       (nrr_beat),
      .nrr_resp       (nrr_resp),
      .far_take       (far_take),
      .frr_buf        (frr_buf),
      .frr_resp       (frr_resp),
      .frr_poison     (frr_poison),
      .frd_load       (frd_load),
      .frd_pick       (frd_pick),
      .copy_load      (copy_load),
      .copy_pick      (copy_pick),
      .nw_load        (nw_load),
      .nw_pick        (nw_pick),
      .fwr_load       (fwr_load),
      .fwr_pick       (fwr_pick),
      .slot_rdo_busy  (slot_rdo_busy),
      .nb_valid       (nb_valid),
      .nb_buf         (nb_buf),
      .nb_resp        (nb_resp),
      .ntb_valid      (ntb_valid),
      .ntb_buf        (ntb_buf),
      .fb_valid       (fb_valid),
      .fb_buf         (fb_buf),
      .fb_resp        (fb_resp),
      .fix_clear      (fix_clear),
      .fix_clear_buf  (fix_clear_buf),
      .wdone_sent     (wdone_sent),
      .done_sent      (done_sent),
      .rel_sent       (rel_sent),
      .busy           (buf_busy),
      .wb             (buf_wb),
      .link           (buf_link),
      .limit          (buf_limit),
      .frd_pend       (buf_frd_pend),
      .copy_pend      (buf_copy_pend),
      .nw_sent        (buf_nw_sent),
      .fwr_sent       (buf_fwr_sent),
      .acked          (buf_acked),
      .err            (buf_err),
      .wdone_pend     (buf_wdone_pend),
      .done_pend      (buf_done_pend),
      .rel_pend       (buf_rel_pend),
      .fix_pend       (buf_fix_pend),
      .data           (buf_data),
      .freeing        (freeing),
      .buf_op         (buf_op),
      .buf_nt         (buf_nt),
      .buf_port       (buf_port),
      .buf_tag        (buf_tag),
      .buf_first      (buf_first),
      .buf_last       (buf_last),
      .buf_ssaddr     (buf_ssaddr),
      .buf_set        (buf_set),
      .buf_way        (buf_way),
      .buf_near_port  (buf_near_port),
      .buf_part       (buf_part),
      .buf_slot       (buf_slot),
      .buf_need       (buf_need),
      .buf_stored     (buf_stored),
      .buf_poison     (buf_poison),
      .buf_dslot      (buf_dslot),
      .rdo_done_valid (rdo_done_valid),
      .rdo_done_slot  (rdo_done_slot),
      .rdo_done_sub   (rdo_done_sub),
      .fb_slot        (fb_slot),
      .fb_sub         (fb_sub),
      .nt_poison_valid(nt_poison_valid),
      .nt_poison_slot (nt_poison_slot)
  );

  // ==========================================================================
  // Record search
  // ==========================================================================
  gk_fill_search #(
      .BANKS(BANKS),
      .SET_W(SET_W),
      .WAYS (WAYS),
      .WAY_W(WAY_W),
      .BUFS (BUFS)
  ) u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .busy           (buf_busy),
      .wb             (buf_wb),
      .acked          (buf_acked),
      .fix_pend       (buf_fix_pend),
      .buf_op         (buf_op),
      .buf_nt         (buf_nt),
      .buf_way        (buf_way),
      .buf_ssaddr     (buf_ssaddr),
      .fsrch_valid    (fsrch_valid),
      .fsrch_set      (fsrch_set),
      .fsrch_sub      (fsrch_sub),
      .slot_busy_ways (slot_busy_ways),
      .slot_busy_sub  (slot_busy_sub),
      .queue_busy_ways(queue_busy_ways),
      .queue_busy_sub (queue_busy_sub),
      .queue_wait_ways(queue_wait_ways),
      .pend_busy_ways (pend_busy_ways),
      .pend_busy_sub  (pend_busy_sub),
      .fsrch_busy_ways(fsrch_busy_ways),
      .fsrch_busy_sub (fsrch_busy_sub),
      .fsrch_wait_ways(fsrch_wait_ways)
  );

  // ==========================================================================
  // Tag fix-up
  // ==========================================================================
  wire fixup_idle;

  gk_fill_fixup #(
      .WAY_W(WAY_W),
      .BUFS (BUFS),
      .BUF_W(BUF_W)
  ) u_fixup (
      .clk          (clk),
      .rst_n        (rst_n),
      .fix_pend     (buf_fix_pend),
      .alloc_valid  (alloc_valid),
      .alloc_buf    (free_low),
      .alloc_ssaddr (alloc_ssaddr),
      .alloc_way    (alloc_way),
      .fix_clear    (fix_clear),
      .fix_clear_buf(fix_clear_buf),
      .fix_valid    (fix_valid),
      .fix_ready    (fix_ready),
      .fix_ssaddr   (fix_ssaddr),
      .fix_way      (fix_way),
      .fix_done     (fix_done),
      .idle         (fixup_idle)
  );

  // ==========================================================================
  // Status
  // ==========================================================================
  assign idle = (&queue_empty) && !(|buf_busy) && slots_idle && !frd_valid && pend_idle &&
      !issue_now &&
      !nw_valid && !fwr_valid && forward_idle && report_idle && data_idle && fixup_idle;

endmodule
