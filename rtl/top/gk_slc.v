// ============================================================================
// gk_slc.v : sectored memory-side system cache, top level
// ============================================================================
`include "gk_defs.vh"

module gk_slc (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Slave ports, AW channel
    // ------------------------------------------------------------------------
    input  wire [           `GK_NUM_SP-1:0] s_awvalid,
    output wire [           `GK_NUM_SP-1:0] s_awready,
    input  wire [  `GK_NUM_SP*`GK_ID_W-1:0] s_awid,
    input  wire [`GK_NUM_SP*`GK_ADDR_W-1:0] s_awaddr,
    input  wire [         `GK_NUM_SP*8-1:0] s_awlen,
    input  wire [         `GK_NUM_SP*3-1:0] s_awsize,
    input  wire [         `GK_NUM_SP*2-1:0] s_awburst,
    input  wire [           `GK_NUM_SP-1:0] s_awlock,
    input  wire [         `GK_NUM_SP*4-1:0] s_awcache,
    input  wire [         `GK_NUM_SP*3-1:0] s_awprot,
    input  wire [         `GK_NUM_SP*4-1:0] s_awqos,
    input  wire [`GK_NUM_SP*`GK_PART_W-1:0] s_awuser,

    // ------------------------------------------------------------------------
    // Slave ports, W channel
    // ------------------------------------------------------------------------
    input  wire [              `GK_NUM_SP-1:0] s_wvalid,
    output wire [              `GK_NUM_SP-1:0] s_wready,
    input  wire [`GK_NUM_SP*`GK_SP_DATA_W-1:0] s_wdata,
    input  wire [`GK_NUM_SP*`GK_SP_STRB_W-1:0] s_wstrb,
    input  wire [              `GK_NUM_SP-1:0] s_wlast,

    // ------------------------------------------------------------------------
    // Slave ports, B channel
    // ------------------------------------------------------------------------
    output wire [         `GK_NUM_SP-1:0] s_bvalid,
    input  wire [         `GK_NUM_SP-1:0] s_bready,
    output wire [`GK_NUM_SP*`GK_ID_W-1:0] s_bid,
    output wire [       `GK_NUM_SP*2-1:0] s_bresp,

    // ------------------------------------------------------------------------
    // Slave ports, AR channel
    // ------------------------------------------------------------------------
    input  wire [           `GK_NUM_SP-1:0] s_arvalid,
    output wire [           `GK_NUM_SP-1:0] s_arready,
    input  wire [  `GK_NUM_SP*`GK_ID_W-1:0] s_arid,
    input  wire [`GK_NUM_SP*`GK_ADDR_W-1:0] s_araddr,
    input  wire [         `GK_NUM_SP*8-1:0] s_arlen,
    input  wire [         `GK_NUM_SP*3-1:0] s_arsize,
    input  wire [         `GK_NUM_SP*2-1:0] s_arburst,
    input  wire [           `GK_NUM_SP-1:0] s_arlock,
    input  wire [         `GK_NUM_SP*4-1:0] s_arcache,
    input  wire [         `GK_NUM_SP*3-1:0] s_arprot,
    input  wire [         `GK_NUM_SP*4-1:0] s_arqos,
    input  wire [`GK_NUM_SP*`GK_PART_W-1:0] s_aruser,

    // ------------------------------------------------------------------------
    // Slave ports, R channel
    // ------------------------------------------------------------------------
    output wire [              `GK_NUM_SP-1:0] s_rvalid,
    input  wire [              `GK_NUM_SP-1:0] s_rready,
    output wire [     `GK_NUM_SP*`GK_ID_W-1:0] s_rid,
    output wire [`GK_NUM_SP*`GK_SP_DATA_W-1:0] s_rdata,
    output wire [            `GK_NUM_SP*2-1:0] s_rresp,
    output wire [              `GK_NUM_SP-1:0] s_rlast,
    output wire [              `GK_NUM_SP-1:0] s_ruser,

    // ------------------------------------------------------------------------
    // Near-memory master ports
    // ------------------------------------------------------------------------
    output wire [              `GK_NUM_NP-1:0] m_near_awvalid,
    input  wire [              `GK_NUM_NP-1:0] m_near_awready,
    output wire [`GK_NUM_NP*`GK_NEAR_ID_W-1:0] m_near_awid,
    output wire [  `GK_NUM_NP*`GK_NEAR_AW-1:0] m_near_awaddr,
    output wire [            `GK_NUM_NP*8-1:0] m_near_awlen,
    output wire [            `GK_NUM_NP*3-1:0] m_near_awsize,
    output wire [            `GK_NUM_NP*2-1:0] m_near_awburst,
    output wire [              `GK_NUM_NP-1:0] m_near_wvalid,
    input  wire [              `GK_NUM_NP-1:0] m_near_wready,
    output wire [`GK_NUM_NP*`GK_MP_DATA_W-1:0] m_near_wdata,
    output wire [`GK_NUM_NP*`GK_MP_STRB_W-1:0] m_near_wstrb,
    output wire [              `GK_NUM_NP-1:0] m_near_wlast,
    input  wire [              `GK_NUM_NP-1:0] m_near_bvalid,
    output wire [              `GK_NUM_NP-1:0] m_near_bready,
    input  wire [`GK_NUM_NP*`GK_NEAR_ID_W-1:0] m_near_bid,
    input  wire [            `GK_NUM_NP*2-1:0] m_near_bresp,
    output wire [              `GK_NUM_NP-1:0] m_near_arvalid,
    input  wire [              `GK_NUM_NP-1:0] m_near_arready,
    output wire [`GK_NUM_NP*`GK_NEAR_ID_W-1:0] m_near_arid,
    output wire [  `GK_NUM_NP*`GK_NEAR_AW-1:0] m_near_araddr,
    output wire [            `GK_NUM_NP*8-1:0] m_near_arlen,
    output wire [            `GK_NUM_NP*3-1:0] m_near_arsize,
    output wire [            `GK_NUM_NP*2-1:0] m_near_arburst,
    input  wire [              `GK_NUM_NP-1:0] m_near_rvalid,
    output wire [              `GK_NUM_NP-1:0] m_near_rready,
    input  wire [`GK_NUM_NP*`GK_NEAR_ID_W-1:0] m_near_rid,
    input  wire [`GK_NUM_NP*`GK_MP_DATA_W-1:0] m_near_rdata,
    input  wire [            `GK_NUM_NP*2-1:0] m_near_rresp,
    input  wire [              `GK_NUM_NP-1:0] m_near_rlast,

    // ------------------------------------------------------------------------
    // Far-memory master port
    // ------------------------------------------------------------------------
    output wire                     m_far_awvalid,
    input  wire                     m_far_awready,
    output wire [ `GK_FAR_ID_W-1:0] m_far_awid,
    output wire [   `GK_ADDR_W-1:0] m_far_awaddr,
    output wire [              7:0] m_far_awlen,
    output wire [              2:0] m_far_awsize,
    output wire [              1:0] m_far_awburst,
    output wire                     m_far_wvalid,
    input  wire                     m_far_wready,
    output wire [`GK_MP_DATA_W-1:0] m_far_wdata,
    output wire [`GK_MP_STRB_W-1:0] m_far_wstrb,
    output wire                     m_far_wlast,
    output wire                     m_far_wuser,
    input  wire                     m_far_bvalid,
    output wire                     m_far_bready,
    input  wire [ `GK_FAR_ID_W-1:0] m_far_bid,
    input  wire [              1:0] m_far_bresp,
    output wire                     m_far_arvalid,
    input  wire                     m_far_arready,
    output wire [ `GK_FAR_ID_W-1:0] m_far_arid,
    output wire [   `GK_ADDR_W-1:0] m_far_araddr,
    output wire [              7:0] m_far_arlen,
    output wire [              2:0] m_far_arsize,
    output wire [              1:0] m_far_arburst,
    input  wire                     m_far_rvalid,
    output wire                     m_far_rready,
    input  wire [ `GK_FAR_ID_W-1:0] m_far_rid,
    input  wire [`GK_MP_DATA_W-1:0] m_far_rdata,
    input  wire [              1:0] m_far_rresp,
    input  wire                     m_far_rlast,
    input  wire                     m_far_ruser,

    // ------------------------------------------------------------------------
    // APB4 register port
    // ------------------------------------------------------------------------
    input  wire                  s_apb_psel,
    input  wire                  s_apb_penable,
    input  wire                  s_apb_pwrite,
    input  wire [`GK_APB_AW-1:0] s_apb_paddr,
    input  wire [`GK_APB_DW-1:0] s_apb_pwdata,
    input  wire [           3:0] s_apb_pstrb,
    input  wire [           2:0] s_apb_pprot,
    output wire                  s_apb_pready,
    output wire [`GK_APB_DW-1:0] s_apb_prdata,
    output wire                  s_apb_pslverr,

    // ------------------------------------------------------------------------
    // Interrupt
    // ------------------------------------------------------------------------
    output wire irq
);

  // ------------------------------------------------------------------------
  // Build geometry
  // ------------------------------------------------------------------------
  localparam NUM_SP = `GK_NUM_SP;
  localparam NUM_NP = `GK_NUM_NP;
  localparam NUM_PART = `GK_NUM_PART;
  localparam BANKS = `GK_BANKS;
  localparam WAYS = `GK_WAYS;
  localparam WAY_W = `GK_WAY_W;
  localparam SET_W = `GK_SET_W;
  localparam ENTRY_W = `GK_TRK_W;
  // The two top entry numbers belong to the maintenance engine
  localparam TRACKED = `GK_TRK - 2;
  localparam OCC_W = `GK_OCC_W;
  localparam CAP_ROOM_W = 3;
  localparam TAG_W = `GK_PORT_TAG_W;
  localparam DATA_W = `GK_MP_DATA_W;
  localparam STRB_W = `GK_MP_STRB_W;

  // ------------------------------------------------------------------------
  // Configuration and status
  // ------------------------------------------------------------------------
  wire [        NUM_PART*OCC_W-1:0] cfg_min;
  wire [        NUM_PART*OCC_W-1:0] cfg_max;
  wire [         NUM_PART*WAYS-1:0] cfg_waymask;
  wire [NUM_PART*`GK_RESERVE_W-1:0] cfg_reserve;
  wire [ NUM_PART*`GK_WEIGHT_W-1:0] cfg_weight;
  wire [  NUM_PART*`GK_SHARE_W-1:0] cfg_share;
  wire [                 BANKS-1:0] bank_init_busy;
  wire                              init_busy;
  wire [                NUM_SP-1:0] port_idle;
  wire                              tracker_idle;
  wire                              fill_idle;
  wire                              nt_idle;
  wire                              near_idle;
  wire                              far_idle;
  wire                              block_idle;
  wire                              mt_start;
  wire [              `GK_OP_W-1:0] mt_op;
  wire [                       1:0] mt_scope;
  wire [            `GK_ADDR_W-1:0] mt_addr_lo;
  wire [            `GK_ADDR_W-1:0] mt_addr_hi;
  wire [            `GK_PART_W-1:0] mt_part;
  wire                              spclr_valid;
  wire [                 SET_W-1:0] spclr_set;

  assign init_busy = |bank_init_busy;

  // ------------------------------------------------------------------------
  // Error events seen at the memory ports and slave ports
  // ------------------------------------------------------------------------
  localparam [`GK_PART_W:0] NUM_PART_V = NUM_PART;

  wire              far_rd_err;
  wire              far_wr_err;
  wire [NUM_NP-1:0] near_rd_err;
  wire [NUM_NP-1:0] near_wr_err;
  wire [NUM_SP-1:0] part_err;
  wire [ BANKS-1:0] spclr_done;

  genvar sp_index;
  generate
    for (sp_index = 0; sp_index < NUM_SP; sp_index = sp_index + 1) begin : g_part_err
      assign part_err[sp_index] =
                (s_arvalid[sp_index] && s_arready[sp_index]
                 && {1'b0, s_aruser[sp_index*`GK_PART_W +: `GK_PART_W]} >= NUM_PART_V)
                || (s_awvalid[sp_index] && s_awready[sp_index]
                    && {1'b0, s_awuser[sp_index*`GK_PART_W +: `GK_PART_W]} >= NUM_PART_V);
    end
  endgenerate

  // ------------------------------------------------------------------------
  // Maintenance engine to tag banks and fill engine
  // ------------------------------------------------------------------------
  wire                      mt_busy;
  wire                      mt_done;
  wire [         BANKS-1:0] mreq_valid;
  wire [         BANKS-1:0] mreq_ready;
  wire [   BANKS*SET_W-1:0] mreq_set;
  wire [   BANKS*WAY_W-1:0] mreq_way;
  wire [      `GK_OP_W-1:0] mreq_op;
  wire [               1:0] mreq_scope;
  wire [    `GK_PART_W-1:0] mreq_part;
  wire [  `GK_SECTOR_W-1:0] mreq_lo;
  wire [  `GK_SECTOR_W-1:0] mreq_hi;
  wire [         BANKS-1:0] mrsp_valid;
  wire [         BANKS-1:0] mrsp_retry;
  wire [   BANKS*SET_W-1:0] mrsp_set;
  wire [   BANKS*WAY_W-1:0] mrsp_way;
  wire [`GK_WB_RECORDS-1:0] wb_live;
  assign block_idle = (&port_idle) & tracker_idle & fill_idle & near_idle & far_idle & nt_idle;

  // ------------------------------------------------------------------------
  // Slave port to tracker
  // ------------------------------------------------------------------------
  wire [      NUM_SP*NUM_PART-1:0] sp_want;
  wire [               NUM_SP-1:0] sp_load_valid;
  wire [    NUM_SP*`GK_PART_W-1:0] sp_load_part;
  wire [      NUM_SP*NUM_PART-1:0] sp_port_ok;
  wire [               NUM_SP-1:0] sp_req_valid;
  wire [               NUM_SP-1:0] sp_req_ready;
  wire [               NUM_SP-1:0] sp_req_write;
  wire [  NUM_SP*`GK_SSADDR_W-1:0] sp_req_ssaddr;
  wire [    NUM_SP*`GK_PART_W-1:0] sp_req_part;
  wire [         NUM_SP*TAG_W-1:0] sp_req_tag;
  wire [    NUM_SP*`GK_BEAT_W-1:0] sp_req_beat_first;
  wire [    NUM_SP*`GK_BEAT_W-1:0] sp_req_beat_last;
  wire [               NUM_SP-1:0] sp_req_full;

  // ------------------------------------------------------------------------
  // Port data paths
  // ------------------------------------------------------------------------
  wire [               NUM_SP-1:0] rsp_valid;
  wire [               NUM_SP-1:0] rsp_ready;
  wire [         NUM_SP*TAG_W-1:0] rsp_tag;
  wire [    NUM_SP*`GK_BEAT_W-1:0] rsp_beat;
  wire [        NUM_SP*DATA_W-1:0] rsp_data;
  wire [               NUM_SP-1:0] rsp_poison;
  wire [             NUM_SP*2-1:0] rsp_resp;
  wire [               NUM_SP-1:0] wdb_rd_valid;
  wire [         NUM_SP*TAG_W-1:0] wdb_rd_tag;
  wire [    NUM_SP*`GK_BEAT_W-1:0] wdb_rd_beat;
  wire [        NUM_SP*DATA_W-1:0] wdb_rd_data;
  wire [        NUM_SP*STRB_W-1:0] wdb_rd_strb;
  wire [               NUM_SP-1:0] wdone_valid;
  wire [         NUM_SP*TAG_W-1:0] wdone_tag;
  wire [             NUM_SP*2-1:0] wdone_resp;
  wire [               NUM_SP-1:0] nrd_port_valid;
  wire [               NUM_SP-1:0] nrd_port_ready;
  wire [         NUM_SP*TAG_W-1:0] nrd_port_tag;
  wire [    NUM_SP*`GK_BEAT_W-1:0] nrd_port_beat;
  wire [        NUM_SP*DATA_W-1:0] nrd_port_data;
  wire [               NUM_SP-1:0] nrd_port_poison;
  wire [             NUM_SP*2-1:0] nrd_port_resp;
  wire [               NUM_SP-1:0] frd_port_valid;
  wire [               NUM_SP-1:0] frd_port_ready;
  wire [         NUM_SP*TAG_W-1:0] frd_port_tag;
  wire [    NUM_SP*`GK_BEAT_W-1:0] frd_port_beat;
  wire [        NUM_SP*DATA_W-1:0] frd_port_data;
  wire [               NUM_SP-1:0] frd_port_poison;
  wire [             NUM_SP*2-1:0] frd_port_resp;

  // ------------------------------------------------------------------------
  // Tracker to tag banks
  // ------------------------------------------------------------------------
  wire [                BANKS-1:0] lk_valid;
  wire [                BANKS-1:0] lk_ready;
  wire [        BANKS*ENTRY_W-1:0] lk_entry;
  wire [       BANKS*`GK_OP_W-1:0] lk_op;
  wire [                BANKS-1:0] lk_head;
  wire [   BANKS*`GK_SSADDR_W-1:0] lk_ssaddr;
  wire [     BANKS*`GK_PART_W-1:0] lk_part;
  wire [              BANKS*2-1:0] lk_port;
  wire [          BANKS*TAG_W-1:0] lk_tag;
  wire [     BANKS*`GK_BEAT_W-1:0] lk_beat_first;
  wire [     BANKS*`GK_BEAT_W-1:0] lk_beat_last;
  wire [                BANKS-1:0] lk_full;
  wire [                BANKS-1:0] srch_valid;
  wire [        BANKS*ENTRY_W-1:0] srch_entry;
  wire [   BANKS*`GK_SECTOR_W-1:0] srch_sector;
  wire [                BANKS-1:0] srch_chain;
  wire [                BANKS-1:0] dec_valid;
  wire [        BANKS*ENTRY_W-1:0] dec_entry;
  wire [      BANKS*`GK_DEC_W-1:0] dec_kind;
  wire [      BANKS*`GK_RPL_W-1:0] dec_reason;

  // ------------------------------------------------------------------------
  // Tag banks to fill engine, near scheduler and capacity unit
  // ------------------------------------------------------------------------
  wire [                BANKS-1:0] fsrch_valid;
  wire [          BANKS*SET_W-1:0] fsrch_set;
  wire [      BANKS*`GK_SUB_W-1:0] fsrch_sub;
  wire [           BANKS*WAYS-1:0] fsrch_busy_ways;
  wire [           BANKS*WAYS-1:0] fsrch_wait_ways;
  wire [           BANKS*WAYS-1:0] fsrch_busy_sub;
  wire [   BANKS*`GK_SECTOR_W-1:0] fsrch_sector;
  wire [                BANKS-1:0] fsrch_sector_held;
  wire [                BANKS-1:0] fe_wait;
  wire [                BANKS-1:0] fe_wait_credit;
  wire [                BANKS-1:0] fe_valid;
  wire [        BANKS*ENTRY_W-1:0] fe_entry;
  wire [    BANKS*`GK_FE_OP_W-1:0] fe_op;
  wire [   BANKS*`GK_SSADDR_W-1:0] fe_ssaddr;
  wire [     BANKS*`GK_PART_W-1:0] fe_part;
  wire [              BANKS*2-1:0] fe_port;
  wire [          BANKS*TAG_W-1:0] fe_tag;
  wire [     BANKS*`GK_BEAT_W-1:0] fe_beat_first;
  wire [     BANKS*`GK_BEAT_W-1:0] fe_beat_last;
  wire [          BANKS*WAY_W-1:0] fe_way;
  wire [                BANKS-1:0] fe_wb_valid;
  wire [   BANKS*`GK_SECTOR_W-1:0] fe_wb_sector;
  wire [       BANKS*`GK_SUBS-1:0] fe_wb_mask;
  wire [       BANKS*`GK_SUBS-1:0] fe_wb_poison;
  wire [     BANKS*`GK_PART_W-1:0] fe_wb_part;
  wire [                BANKS-1:0] fe_credit;
  wire [                BANKS-1:0] nr_valid;
  wire [          BANKS*SET_W-1:0] nr_set;
  wire [          BANKS*WAY_W-1:0] nr_way;
  wire [      BANKS*`GK_SUB_W-1:0] nr_sub;
  wire [     BANKS*`GK_BEAT_W-1:0] nr_beat_first;
  wire [     BANKS*`GK_BEAT_W-1:0] nr_beat_last;
  wire [              BANKS*2-1:0] nr_port;
  wire [          BANKS*TAG_W-1:0] nr_tag;
  wire [                BANKS-1:0] nr_credit;
  wire [  NUM_PART*CAP_ROOM_W-1:0] cap_room_min;
  wire [  NUM_PART*CAP_ROOM_W-1:0] cap_room_max;
  wire [                BANKS-1:0] cap_charge_valid;
  wire [     BANKS*`GK_PART_W-1:0] cap_charge_part;
  wire [                BANKS-1:0] cap_charge_victim_valid;
  wire [     BANKS*`GK_PART_W-1:0] cap_charge_victim_part;
  wire [                BANKS-1:0] cap_req_valid;
  wire [     BANKS*`GK_PART_W-1:0] cap_req_part;
  wire [                BANKS-1:0] cap_req_victim_valid;
  wire [     BANKS*`GK_PART_W-1:0] cap_req_victim_part;
  wire [                BANKS-1:0] cap_grant;
  wire [                BANKS-1:0] cap_drop_valid;
  wire [     BANKS*`GK_PART_W-1:0] cap_drop_part;
  wire [                BANKS-1:0] cap_announce_valid;
  wire [     BANKS*`GK_PART_W-1:0] cap_announce_part;
  wire [                BANKS-1:0] cap_announce_any;
  wire [       NUM_PART*OCC_W-1:0] occupancy;

  // ------------------------------------------------------------------------
  // Monitors and errors
  // ------------------------------------------------------------------------
  wire [                BANKS-1:0] mon_valid;
  wire [     BANKS*`GK_PART_W-1:0] mon_part;
  wire [                BANKS-1:0] mon_hit;
  wire [                BANKS-1:0] mon_miss;
  wire [                BANKS-1:0] mon_vsub_inc;
  wire [     BANKS*`GK_PART_W-1:0] mon_vsub_inc_part;
  wire [                BANKS-1:0] mon_vsub_dec;
  wire [     BANKS*`GK_PART_W-1:0] mon_vsub_dec_part;
  wire [  BANKS*(`GK_SUB_W+1)-1:0] mon_vsub_dec_count;
  wire [                BANKS-1:0] mon_ecc_dec;
  wire [     BANKS*`GK_PART_W-1:0] mon_ecc_dec_part;
  wire [  BANKS*(`GK_SUB_W+1)-1:0] mon_ecc_dec_count;

  // ------------------------------------------------------------------------
  // Tag fix-ups from the fill engine
  // ------------------------------------------------------------------------
  wire                             fix_valid;
  wire [                BANKS-1:0] fix_ready;
  wire [         `GK_SSADDR_W-1:0] fix_ssaddr;
  wire [                WAY_W-1:0] fix_way;
  wire [                BANKS-1:0] fix_done;
  wire                             mon_far_rd_valid;
  wire [           `GK_PART_W-1:0] mon_far_rd_part;
  wire                             mon_far_wr_valid;
  wire [           `GK_PART_W-1:0] mon_far_wr_part;
  wire [                BANKS-1:0] err_valid;
  wire [ BANKS*`GK_ERR_KIND_W-1:0] err_kind;
  wire [          BANKS*SET_W-1:0] err_set;
  wire [          BANKS*WAY_W-1:0] err_way;

  // ------------------------------------------------------------------------
  // Fill engine to tracker and schedulers
  // ------------------------------------------------------------------------
  wire                             done_valid;
  wire [              ENTRY_W-1:0] done_entry;
  wire                             rel_valid;
  wire [                SET_W-1:0] rel_set;
  wire                             nw_valid;
  wire                             nw_ready;
  wire [          `GK_NEAR_AW-1:0] nw_addr;
  wire [       `GK_FILL_BUF_W-1:0] nw_buf;
  wire [           `GK_BEAT_W-1:0] nw_beat_first;
  wire [           `GK_BEAT_W-1:0] nw_beat_last;
  wire [               NUM_NP-1:0] nwd_valid;
  wire [               NUM_NP-1:0] nwd_ready;
  wire [        NUM_NP*DATA_W-1:0] nwd_data;
  wire [        NUM_NP*STRB_W-1:0] nwd_strb;
  wire [               NUM_NP-1:0] nwd_last;
  wire [               NUM_NP-1:0] nb_valid;
  wire [NUM_NP*`GK_FILL_BUF_W-1:0] nb_buf;
  wire [             NUM_NP*2-1:0] nb_resp;
  wire                             nrd_valid;
  wire                             nrd_ready;
  wire [          `GK_NEAR_AW-1:0] nrd_addr;
  wire [       `GK_FILL_BUF_W-1:0] nrd_buf;
  wire [               NUM_NP-1:0] nrr_valid;
  wire [               NUM_NP-1:0] nrr_ready;
  wire [NUM_NP*`GK_FILL_BUF_W-1:0] nrr_buf;
  wire [    NUM_NP*`GK_BEAT_W-1:0] nrr_beat;
  wire [        NUM_NP*DATA_W-1:0] nrr_data;
  wire [             NUM_NP*2-1:0] nrr_resp;
  wire [               NUM_NP-1:0] near_nrr_valid;
  wire [               NUM_NP-1:0] near_nrr_ready;
  wire [NUM_NP*`GK_FILL_BUF_W-1:0] near_nrr_buf;
  wire [    NUM_NP*`GK_BEAT_W-1:0] near_nrr_beat;
  wire [        NUM_NP*DATA_W-1:0] near_nrr_data;
  wire [             NUM_NP*2-1:0] near_nrr_resp;
  wire                             frd_valid;
  wire                             frd_ready;
  wire [       `GK_FILL_BUF_W-1:0] frd_buf;
  wire [         `GK_SSADDR_W-1:0] frd_ssaddr;
  wire [           `GK_BEAT_W-1:0] frd_beat;
  wire [           `GK_PART_W-1:0] frd_part;
  wire                             frr_valid;
  wire                             frr_ready;
  wire [       `GK_FILL_BUF_W-1:0] frr_buf;
  wire [           `GK_BEAT_W-1:0] frr_beat;
  wire [               DATA_W-1:0] frr_data;
  wire                             frr_poison;
  wire [                      1:0] frr_resp;
  wire                             fwr_valid;
  wire                             fwr_ready;
  wire [       `GK_FILL_BUF_W-1:0] fwr_buf;
  wire [         `GK_SSADDR_W-1:0] fwr_ssaddr;
  wire [           `GK_PART_W-1:0] fwr_part;
  wire [           `GK_BEAT_W-1:0] fwr_beat_first;
  wire [           `GK_BEAT_W-1:0] fwr_beat_last;
  wire [        `GK_MP_STRB_W-1:0] fwd_strb;
  wire                             fwd_valid;
  wire                             fwd_ready;
  wire [               DATA_W-1:0] fwd_data;
  wire                             fwd_poison;
  wire                             fwd_last;
  wire                             fb_valid;
  wire [       `GK_FILL_BUF_W-1:0] fb_buf;
  wire [                      1:0] fb_resp;
  wire [             NUM_PART-1:0] fq_rd_work;
  wire [             NUM_PART-1:0] part_held;
  wire                             fq_rd_room;
  wire [             NUM_PART-1:0] fq_wr_work;
  wire                             fq_wr_room;
  wire [         `GK_FILL_BUF_W:0] fq_wr_waiting;
  wire                             fq_force;
  wire                             fq_grant_valid;
  wire                             fq_grant_write;
  wire [           `GK_PART_W-1:0] fq_grant_part;

  // Memory errors, taken behind the schedulers' boundary registers. Read
  // hits leave the near scheduler per slave port, so their errors are
  // reported on near port 0. The error log merges the near ports.
  wire [               NUM_SP-1:0] hit_rd_err;

  assign far_rd_err = frr_valid && frr_ready && frr_resp[1];
  assign far_wr_err = fb_valid && fb_resp[1];

  genvar np_index;
  generate
    for (sp_index = 0; sp_index < NUM_SP; sp_index = sp_index + 1) begin : g_hit_err
      assign hit_rd_err[sp_index] = nrd_port_valid[sp_index] && nrd_port_ready[sp_index]
                                    && nrd_port_resp[sp_index*2+1];
    end

    for (np_index = 0; np_index < NUM_NP; np_index = np_index + 1) begin : g_near_err
      assign near_rd_err[np_index] = (nrr_valid[np_index] && nrr_ready[np_index]
                                      && nrr_resp[np_index*2+1])
                                     || (np_index == 0 && |hit_rd_err);
      assign near_wr_err[np_index] = nb_valid[np_index] && nb_resp[np_index*2+1];
    end
  endgenerate

  // ------------------------------------------------------------------------
  // NT buffer
  // ------------------------------------------------------------------------
  wire                             fe_done_valid;
  wire [              ENTRY_W-1:0] fe_done_entry;
  wire [       BANKS*`GK_NT_W-1:0] fe_nt_slot;
  wire [   BANKS*`GK_SSADDR_W-1:0] ntp_ssaddr;
  wire [                BANKS-1:0] ntp_match;
  wire [       BANKS*`GK_NT_W-1:0] ntp_slot;
  wire [                BANKS-1:0] ntp_sector_match;
  wire [       BANKS*`GK_NT_W-1:0] ntp_sector_slot;
  wire [       `GK_NT_ENTRIES-1:0] nt_state_valid;
  wire [       `GK_NT_ENTRIES-1:0] nt_state_busy;
  wire [       `GK_NT_ENTRIES-1:0] nt_state_changed;
  wire [                BANKS-1:0] nt_t5_match;
  wire [       BANKS*`GK_NT_W-1:0] nt_t5_slot;
  wire [        BANKS*ENTRY_W-1:0] nt_t5_entry;
  wire [                BANKS-1:0] nt_take;
  wire [                BANKS-1:0] nt_take_write;
  wire [                BANKS-1:0] nt_take_full;
  wire [                BANKS-1:0] nt_req;
  wire [   BANKS*`GK_SSADDR_W-1:0] nt_req_ssaddr;
  wire [     BANKS*`GK_PART_W-1:0] nt_req_part;
  wire [                BANKS-1:0] nt_req_write;
  wire [                BANKS-1:0] nt_grant;
  wire [             `GK_NT_W-1:0] nt_grant_slot;
  wire                             nt_grant_wb;
  wire [         `GK_SSADDR_W-1:0] nt_grant_wb_ssaddr;
  wire                             nt_grant_wb_poison;
  wire                             nt_hint_valid;
  wire [         `GK_SECTOR_W-1:0] nt_hint_sector;
  wire [           `GK_PART_W-1:0] nt_hint_part;
  wire [                BANKS-1:0] nt_hint_ready;
  wire [       BANKS*`GK_NT_W-1:0] nt_maint_slot;
  wire [                BANKS-1:0] nt_maint_visit;
  wire [                BANKS-1:0] nt_maint_valid;
  wire [   BANKS*`GK_SSADDR_W-1:0] nt_maint_ssaddr;
  wire [     BANKS*`GK_PART_W-1:0] nt_maint_part;
  wire [                BANKS-1:0] nt_maint_dirty;
  wire [                BANKS-1:0] nt_maint_poison;
  wire [                BANKS-1:0] nt_maint_busy;
  wire [                BANKS-1:0] nt_maint_take;
  wire                             mreq_nt;
  wire [                BANKS-1:0] nt_maint_clean;
  wire [                BANKS-1:0] nt_maint_inval;
  wire                             fe_nw_valid;
  wire                             fe_nw_ready;
  wire [          `GK_NEAR_AW-1:0] fe_nw_addr;
  wire [       `GK_FILL_BUF_W-1:0] fe_nw_buf;
  wire [           `GK_BEAT_W-1:0] fe_nw_first;
  wire [           `GK_BEAT_W-1:0] fe_nw_last;
  wire                             fe_nw_nt;
  wire [             `GK_NT_W-1:0] fe_nw_slot;
  wire [               NUM_NP-1:0] fe_nwd_valid;
  wire [               NUM_NP-1:0] fe_nwd_ready;
  wire [        NUM_NP*DATA_W-1:0] fe_nwd_data;
  wire [        NUM_NP*STRB_W-1:0] fe_nwd_strb;
  wire [               NUM_NP-1:0] fe_nwd_last;
  wire                             fe_nrd_valid;
  wire                             fe_nrd_ready;
  wire [          `GK_NEAR_AW-1:0] fe_nrd_addr;
  wire [       `GK_FILL_BUF_W-1:0] fe_nrd_buf;
  wire                             fe_nrd_nt;
  wire [             `GK_NT_W-1:0] fe_nrd_slot;
  wire [               NUM_NP-1:0] fe_nrr_valid;
  wire [               NUM_NP-1:0] fe_nrr_ready;
  wire [NUM_NP*`GK_FILL_BUF_W-1:0] fe_nrr_buf;
  wire [    NUM_NP*`GK_BEAT_W-1:0] fe_nrr_beat;
  wire [        NUM_NP*DATA_W-1:0] fe_nrr_data;
  wire [             NUM_NP*2-1:0] fe_nrr_resp;
  wire                             nt_wc_valid;
  wire                             nt_wc_ready;
  wire [       `GK_FILL_BUF_W-1:0] nt_wc_buf;
  wire [             `GK_NT_W-1:0] nt_wc_slot;
  wire [           `GK_BEAT_W-1:0] nt_wc_first;
  wire [           `GK_BEAT_W-1:0] nt_wc_last;
  wire                             nt_wd_valid;
  wire                             nt_wd_ready;
  wire [               DATA_W-1:0] nt_wd_data;
  wire [               STRB_W-1:0] nt_wd_strb;
  wire                             nt_wb_valid;
  wire [       `GK_FILL_BUF_W-1:0] nt_wb_buf;
  wire                             nt_rc_valid;
  wire                             nt_rc_ready;
  wire [       `GK_FILL_BUF_W-1:0] nt_rc_buf;
  wire [             `GK_NT_W-1:0] nt_rc_slot;
  wire                             nt_ro_valid;
  wire                             nt_ro_ready;
  wire [       `GK_FILL_BUF_W-1:0] nt_ro_buf;
  wire [           `GK_BEAT_W-1:0] nt_ro_beat;
  wire [               DATA_W-1:0] nt_ro_data;
  wire                             ntr_valid;
  wire                             ntr_ready;
  wire [             `GK_NT_W-1:0] ntr_slot;
  wire [                      1:0] ntr_port;
  wire [                TAG_W-1:0] ntr_tag;
  wire [           `GK_BEAT_W-1:0] ntr_beat_first;
  wire [           `GK_BEAT_W-1:0] ntr_beat_last;
  wire [              ENTRY_W-1:0] ntr_entry;
  wire                             nt_poison_valid;
  wire [             `GK_NT_W-1:0] nt_poison_slot;
  wire [               NUM_SP-1:0] ntd_port_valid;
  wire [               NUM_SP-1:0] ntd_port_ready;
  wire [         NUM_SP*TAG_W-1:0] ntd_port_tag;
  wire [    NUM_SP*`GK_BEAT_W-1:0] ntd_port_beat;
  wire [        NUM_SP*DATA_W-1:0] ntd_port_data;
  wire [               NUM_SP-1:0] ntd_port_poison;
  wire [             NUM_SP*2-1:0] ntd_port_resp;

  // ------------------------------------------------------------------------
  // Slave ports
  // ------------------------------------------------------------------------
  genvar port;
  generate
    for (port = 0; port < NUM_SP; port = port + 1) begin : g_port
      gk_slave_port #(
          .NUM_PART(NUM_PART)
      ) u_port (
          .clk           (clk),
          .rst_n         (rst_n),
          .init_busy     (init_busy),
          .s_awvalid     (s_awvalid[port]),
          .s_awready     (s_awready[port]),
          .s_awid        (s_awid[port*`GK_ID_W+:`GK_ID_W]),
          .s_awaddr      (s_awaddr[port*`GK_ADDR_W+:`GK_ADDR_W]),
          .s_awlen       (s_awlen[port*8+:8]),
          .s_awsize      (s_awsize[port*3+:3]),
          .s_awburst     (s_awburst[port*2+:2]),
          .s_awuser      (s_awuser[port*`GK_PART_W+:`GK_PART_W]),
          .s_wvalid      (s_wvalid[port]),
          .s_wready      (s_wready[port]),
          .s_wdata       (s_wdata[port*`GK_SP_DATA_W+:`GK_SP_DATA_W]),
          .s_wstrb       (s_wstrb[port*`GK_SP_STRB_W+:`GK_SP_STRB_W]),
          .s_wlast       (s_wlast[port]),
          .s_bvalid      (s_bvalid[port]),
          .s_bready      (s_bready[port]),
          .s_bid         (s_bid[port*`GK_ID_W+:`GK_ID_W]),
          .s_bresp       (s_bresp[port*2+:2]),
          .s_arvalid     (s_arvalid[port]),
          .s_arready     (s_arready[port]),
          .s_arid        (s_arid[port*`GK_ID_W+:`GK_ID_W]),
          .s_araddr      (s_araddr[port*`GK_ADDR_W+:`GK_ADDR_W]),
          .s_arlen       (s_arlen[port*8+:8]),
          .s_arsize      (s_arsize[port*3+:3]),
          .s_arburst     (s_arburst[port*2+:2]),
          .s_aruser      (s_aruser[port*`GK_PART_W+:`GK_PART_W]),
          .s_rvalid      (s_rvalid[port]),
          .s_rready      (s_rready[port]),
          .s_rid         (s_rid[port*`GK_ID_W+:`GK_ID_W]),
          .s_rdata       (s_rdata[port*`GK_SP_DATA_W+:`GK_SP_DATA_W]),
          .s_rresp       (s_rresp[port*2+:2]),
          .s_rlast       (s_rlast[port]),
          .s_ruser       (s_ruser[port]),
          .cfg_weight    (cfg_weight),
          .port_ok       (sp_port_ok[port*NUM_PART+:NUM_PART]),
          .want          (sp_want[port*NUM_PART+:NUM_PART]),
          .load_valid    (sp_load_valid[port]),
          .load_part     (sp_load_part[port*`GK_PART_W+:`GK_PART_W]),
          .req_valid     (sp_req_valid[port]),
          .req_ready     (sp_req_ready[port]),
          .req_write     (sp_req_write[port]),
          .req_ssaddr    (sp_req_ssaddr[port*`GK_SSADDR_W+:`GK_SSADDR_W]),
          .req_part      (sp_req_part[port*`GK_PART_W+:`GK_PART_W]),
          .req_tag       (sp_req_tag[port*TAG_W+:TAG_W]),
          .req_beat_first(sp_req_beat_first[port*`GK_BEAT_W+:`GK_BEAT_W]),
          .req_beat_last (sp_req_beat_last[port*`GK_BEAT_W+:`GK_BEAT_W]),
          .req_full      (sp_req_full[port]),
          .rsp_valid     (rsp_valid[port]),
          .rsp_ready     (rsp_ready[port]),
          .rsp_tag       (rsp_tag[port*TAG_W+:TAG_W]),
          .rsp_beat      (rsp_beat[port*`GK_BEAT_W+:`GK_BEAT_W]),
          .rsp_data      (rsp_data[port*DATA_W+:DATA_W]),
          .rsp_poison    (rsp_poison[port]),
          .rsp_resp      (rsp_resp[port*2+:2]),
          .wdb_rd_valid  (wdb_rd_valid[port]),
          .wdb_rd_tag    (wdb_rd_tag[port*TAG_W+:TAG_W]),
          .wdb_rd_beat   (wdb_rd_beat[port*`GK_BEAT_W+:`GK_BEAT_W]),
          .wdb_rd_data   (wdb_rd_data[port*DATA_W+:DATA_W]),
          .wdb_rd_strb   (wdb_rd_strb[port*STRB_W+:STRB_W]),
          .wdone_valid   (wdone_valid[port]),
          .wdone_tag     (wdone_tag[port*TAG_W+:TAG_W]),
          .wdone_resp    (wdone_resp[port*2+:2]),
          .idle          (port_idle[port])
      );

      // Near hits, fill forwarding and NT buffer hits share the reorder
      // buffer's write port
      gk_rsp_mux #(
          .SOURCES(3),
          .SRC_W  (2)
      ) u_rsp_mux (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid({ntd_port_valid[port], frd_port_valid[port], nrd_port_valid[port]}),
          .in_ready({ntd_port_ready[port], frd_port_ready[port], nrd_port_ready[port]}),
          .in_tag({
            ntd_port_tag[port*TAG_W+:TAG_W],
            frd_port_tag[port*TAG_W+:TAG_W],
            nrd_port_tag[port*TAG_W+:TAG_W]
          }),
          .in_beat({
            ntd_port_beat[port*`GK_BEAT_W+:`GK_BEAT_W],
            frd_port_beat[port*`GK_BEAT_W+:`GK_BEAT_W],
            nrd_port_beat[port*`GK_BEAT_W+:`GK_BEAT_W]
          }),
          .in_data({
            ntd_port_data[port*DATA_W+:DATA_W],
            frd_port_data[port*DATA_W+:DATA_W],
            nrd_port_data[port*DATA_W+:DATA_W]
          }),
          .in_poison({ntd_port_poison[port], frd_port_poison[port], nrd_port_poison[port]}),
          .in_resp({ntd_port_resp[port*2+:2], frd_port_resp[port*2+:2], nrd_port_resp[port*2+:2]}),
          .out_valid(rsp_valid[port]),
          .out_ready(rsp_ready[port]),
          .out_tag(rsp_tag[port*TAG_W+:TAG_W]),
          .out_beat(rsp_beat[port*`GK_BEAT_W+:`GK_BEAT_W]),
          .out_data(rsp_data[port*DATA_W+:DATA_W]),
          .out_poison(rsp_poison[port]),
          .out_resp(rsp_resp[port*2+:2])
      );
    end
  endgenerate

  // ------------------------------------------------------------------------
  // Request tracker
  // ------------------------------------------------------------------------
  gk_tracker #(
      .NUM_SP  (NUM_SP),
      .NUM_PART(NUM_PART),
      .ENTRIES (TRACKED),
      .ENTRY_W (ENTRY_W),
      .SET_W   (SET_W),
      .BANKS   (BANKS)
  ) u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (init_busy),
      .cfg_reserve      (cfg_reserve),
      .sp_want          (sp_want),
      .sp_load_valid    (sp_load_valid),
      .sp_load_part     (sp_load_part),
      .sp_port_ok       (sp_port_ok),
      .sp_req_valid     (sp_req_valid),
      .sp_req_ready     (sp_req_ready),
      .sp_req_write     (sp_req_write),
      .sp_req_ssaddr    (sp_req_ssaddr),
      .sp_req_part      (sp_req_part),
      .sp_req_tag       (sp_req_tag),
      .sp_req_beat_first(sp_req_beat_first),
      .sp_req_beat_last (sp_req_beat_last),
      .sp_req_full      (sp_req_full),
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
      .lk_full          (lk_full),
      .srch_valid       (srch_valid),
      .srch_entry       (srch_entry),
      .srch_sector      (srch_sector),
      .srch_chain       (srch_chain),
      .dec_valid        (dec_valid),
      .dec_entry        (dec_entry),
      .dec_kind         (dec_kind),
      .dec_reason       (dec_reason),
      .dec_part         (fe_part),
      .dec_ssaddr       (fe_ssaddr),
      .done_valid       (done_valid),
      .done_entry       (done_entry),
      .rel_valid        (rel_valid),
      .rel_set          (rel_set),
      .part_held        (part_held),
      .idle             (tracker_idle)
  );

  // ------------------------------------------------------------------------
  // Tag banks
  // ------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      gk_tag_bank #(
          .BANK    (bank),
          .SET_W   (SET_W),
          .WAYS    (WAYS),
          .WAY_W   (WAY_W),
          .NUM_PART(NUM_PART),
          .ENTRY_W (ENTRY_W),
          .OCC_W   (OCC_W),
          .ROOM_W  (CAP_ROOM_W)
      ) u_bank (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .init_busy              (bank_init_busy[bank]),
          .cfg_waymask            (cfg_waymask),
          .lk_valid               (lk_valid[bank]),
          .lk_ready               (lk_ready[bank]),
          .lk_entry               (lk_entry[bank*ENTRY_W+:ENTRY_W]),
          .lk_op                  (lk_op[bank*`GK_OP_W+:`GK_OP_W]),
          .lk_head                (lk_head[bank]),
          .lk_ssaddr              (lk_ssaddr[bank*`GK_SSADDR_W+:`GK_SSADDR_W]),
          .lk_part                (lk_part[bank*`GK_PART_W+:`GK_PART_W]),
          .lk_port                (lk_port[bank*2+:2]),
          .lk_tag                 (lk_tag[bank*TAG_W+:TAG_W]),
          .lk_beat_first          (lk_beat_first[bank*`GK_BEAT_W+:`GK_BEAT_W]),
          .lk_beat_last           (lk_beat_last[bank*`GK_BEAT_W+:`GK_BEAT_W]),
          .lk_full                (lk_full[bank]),
          .srch_valid             (srch_valid[bank]),
          .srch_entry             (srch_entry[bank*ENTRY_W+:ENTRY_W]),
          .srch_sector            (srch_sector[bank*`GK_SECTOR_W+:`GK_SECTOR_W]),
          .srch_chain             (srch_chain[bank]),
          .fsrch_valid            (fsrch_valid[bank]),
          .fsrch_set              (fsrch_set[bank*SET_W+:SET_W]),
          .fsrch_sub              (fsrch_sub[bank*`GK_SUB_W+:`GK_SUB_W]),
          .fsrch_busy_ways        (fsrch_busy_ways[bank*WAYS+:WAYS]),
          .fsrch_wait_ways        (fsrch_wait_ways[bank*WAYS+:WAYS]),
          .fsrch_busy_sub         (fsrch_busy_sub[bank*WAYS+:WAYS]),
          .fsrch_sector           (fsrch_sector[bank*`GK_SECTOR_W+:`GK_SECTOR_W]),
          .fsrch_sector_held      (fsrch_sector_held[bank]),
          .cap_room_min           (cap_room_min),
          .cap_room_max           (cap_room_max),
          .cap_req_valid          (cap_req_valid[bank]),
          .cap_req_part           (cap_req_part[bank*`GK_PART_W+:`GK_PART_W]),
          .cap_req_victim_valid   (cap_req_victim_valid[bank]),
          .cap_req_victim_part    (cap_req_victim_part[bank*`GK_PART_W+:`GK_PART_W]),
          .cap_grant              (cap_grant[bank]),
          .cap_charge_valid       (cap_charge_valid[bank]),
          .cap_charge_part        (cap_charge_part[bank*`GK_PART_W+:`GK_PART_W]),
          .cap_charge_victim_valid(cap_charge_victim_valid[bank]),
          .cap_charge_victim_part (cap_charge_victim_part[bank*`GK_PART_W+:`GK_PART_W]),
          .cap_drop_valid         (cap_drop_valid[bank]),
          .cap_drop_part          (cap_drop_part[bank*`GK_PART_W+:`GK_PART_W]),
          .cap_announce_valid     (cap_announce_valid[bank]),
          .cap_announce_part      (cap_announce_part[bank*`GK_PART_W+:`GK_PART_W]),
          .cap_announce_any       (cap_announce_any[bank]),
          .dec_valid              (dec_valid[bank]),
          .dec_entry              (dec_entry[bank*ENTRY_W+:ENTRY_W]),
          .dec_kind               (dec_kind[bank*`GK_DEC_W+:`GK_DEC_W]),
          .dec_reason             (dec_reason[bank*`GK_RPL_W+:`GK_RPL_W]),
          .nr_valid               (nr_valid[bank]),
          .nr_set                 (nr_set[bank*SET_W+:SET_W]),
          .nr_way                 (nr_way[bank*WAY_W+:WAY_W]),
          .nr_sub                 (nr_sub[bank*`GK_SUB_W+:`GK_SUB_W]),
          .nr_beat_first          (nr_beat_first[bank*`GK_BEAT_W+:`GK_BEAT_W]),
          .nr_beat_last           (nr_beat_last[bank*`GK_BEAT_W+:`GK_BEAT_W]),
          .nr_port                (nr_port[bank*2+:2]),
          .nr_tag                 (nr_tag[bank*TAG_W+:TAG_W]),
          .nr_credit              (nr_credit[bank]),
          .fe_valid               (fe_valid[bank]),
          .fe_entry               (fe_entry[bank*ENTRY_W+:ENTRY_W]),
          .fe_op                  (fe_op[bank*`GK_FE_OP_W+:`GK_FE_OP_W]),
          .fe_ssaddr              (fe_ssaddr[bank*`GK_SSADDR_W+:`GK_SSADDR_W]),
          .fe_part                (fe_part[bank*`GK_PART_W+:`GK_PART_W]),
          .fe_port                (fe_port[bank*2+:2]),
          .fe_tag                 (fe_tag[bank*TAG_W+:TAG_W]),
          .fe_beat_first          (fe_beat_first[bank*`GK_BEAT_W+:`GK_BEAT_W]),
          .fe_beat_last           (fe_beat_last[bank*`GK_BEAT_W+:`GK_BEAT_W]),
          .fe_way                 (fe_way[bank*WAY_W+:WAY_W]),
          .fe_wb_valid            (fe_wb_valid[bank]),
          .fe_wb_sector           (fe_wb_sector[bank*`GK_SECTOR_W+:`GK_SECTOR_W]),
          .fe_wb_mask             (fe_wb_mask[bank*`GK_SUBS+:`GK_SUBS]),
          .fe_wb_poison           (fe_wb_poison[bank*`GK_SUBS+:`GK_SUBS]),
          .fe_wb_part             (fe_wb_part[bank*`GK_PART_W+:`GK_PART_W]),
          .fe_credit              (fe_credit[bank]),
          .fe_nt_slot             (fe_nt_slot[bank*`GK_NT_W+:`GK_NT_W]),
          .fe_wait                (fe_wait[bank]),
          .fe_wait_credit         (fe_wait_credit[bank]),
          .ntp_ssaddr             (ntp_ssaddr[bank*`GK_SSADDR_W+:`GK_SSADDR_W]),
          .ntp_match              (ntp_match[bank]),
          .ntp_slot               (ntp_slot[bank*`GK_NT_W+:`GK_NT_W]),
          .ntp_sector_match       (ntp_sector_match[bank]),
          .ntp_sector_slot        (ntp_sector_slot[bank*`GK_NT_W+:`GK_NT_W]),
          .nt_state_valid         (nt_state_valid),
          .nt_state_busy          (nt_state_busy),
          .nt_state_changed       (nt_state_changed),
          .nt_t5_match            (nt_t5_match[bank]),
          .nt_t5_slot             (nt_t5_slot[bank*`GK_NT_W+:`GK_NT_W]),
          .nt_t5_entry            (nt_t5_entry[bank*ENTRY_W+:ENTRY_W]),
          .nt_take                (nt_take[bank]),
          .nt_take_write          (nt_take_write[bank]),
          .nt_take_full           (nt_take_full[bank]),
          .nt_req                 (nt_req[bank]),
          .nt_req_ssaddr          (nt_req_ssaddr[bank*`GK_SSADDR_W+:`GK_SSADDR_W]),
          .nt_req_part            (nt_req_part[bank*`GK_PART_W+:`GK_PART_W]),
          .nt_req_write           (nt_req_write[bank]),
          .nt_grant               (nt_grant[bank]),
          .nt_grant_slot          (nt_grant_slot),
          .nt_grant_wb            (nt_grant_wb),
          .nt_grant_wb_ssaddr     (nt_grant_wb_ssaddr),
          .nt_grant_wb_poison     (nt_grant_wb_poison),
          .hint_displace_valid    (nt_hint_valid),
          .hint_displace_sector   (nt_hint_sector),
          .hint_displace_part     (nt_hint_part),
          .hint_displace_ready    (nt_hint_ready[bank]),
          .nt_maint_slot          (nt_maint_slot[bank*`GK_NT_W+:`GK_NT_W]),
          .nt_maint_visit         (nt_maint_visit[bank]),
          .nt_maint_valid         (nt_maint_valid[bank]),
          .nt_maint_ssaddr        (nt_maint_ssaddr[bank*`GK_SSADDR_W+:`GK_SSADDR_W]),
          .nt_maint_part          (nt_maint_part[bank*`GK_PART_W+:`GK_PART_W]),
          .nt_maint_dirty         (nt_maint_dirty[bank]),
          .nt_maint_poison        (nt_maint_poison[bank]),
          .nt_maint_busy          (nt_maint_busy[bank]),
          .nt_maint_take          (nt_maint_take[bank]),
          .nt_maint_clean         (nt_maint_clean[bank]),
          .nt_maint_inval         (nt_maint_inval[bank]),
          .mon_valid              (mon_valid[bank]),
          .mon_part               (mon_part[bank*`GK_PART_W+:`GK_PART_W]),
          .mon_hit                (mon_hit[bank]),
          .mon_miss               (mon_miss[bank]),
          .mon_vsub_inc           (mon_vsub_inc[bank]),
          .mon_vsub_inc_part      (mon_vsub_inc_part[bank*`GK_PART_W+:`GK_PART_W]),
          .mon_vsub_dec           (mon_vsub_dec[bank]),
          .mon_vsub_dec_part      (mon_vsub_dec_part[bank*`GK_PART_W+:`GK_PART_W]),
          .mon_vsub_dec_count     (mon_vsub_dec_count[bank*(`GK_SUB_W+1)+:`GK_SUB_W+1]),
          .mon_ecc_dec            (mon_ecc_dec[bank]),
          .mon_ecc_dec_part       (mon_ecc_dec_part[bank*`GK_PART_W+:`GK_PART_W]),
          .mon_ecc_dec_count      (mon_ecc_dec_count[bank*(`GK_SUB_W+1)+:`GK_SUB_W+1]),
          .err_valid              (err_valid[bank]),
          .err_kind               (err_kind[bank*`GK_ERR_KIND_W+:`GK_ERR_KIND_W]),
          .err_set                (err_set[bank*SET_W+:SET_W]),
          .err_way                (err_way[bank*WAY_W+:WAY_W]),
          .spclr_valid            (spclr_valid),
          .spclr_set              (spclr_set),
          .spclr_done             (spclr_done[bank]),
          .fix_valid              (fix_valid),
          .fix_ready              (fix_ready[bank]),
          .fix_ssaddr             (fix_ssaddr),
          .fix_way                (fix_way),
          .fix_done               (fix_done[bank]),
          .mreq_valid             (mreq_valid[bank]),
          .mreq_ready             (mreq_ready[bank]),
          .mreq_set               (mreq_set[bank*SET_W+:SET_W]),
          .mreq_way               (mreq_way[bank*WAY_W+:WAY_W]),
          .mreq_op                (mreq_op),
          .mreq_scope             (mreq_scope),
          .mreq_part              (mreq_part),
          .mreq_lo                (mreq_lo),
          .mreq_hi                (mreq_hi),
          .mreq_nt                (mreq_nt),
          .mrsp_valid             (mrsp_valid[bank]),
          .mrsp_retry             (mrsp_retry[bank]),
          .mrsp_set               (mrsp_set[bank*SET_W+:SET_W]),
          .mrsp_way               (mrsp_way[bank*WAY_W+:WAY_W])
      );
    end
  endgenerate

  // ------------------------------------------------------------------------
  // Capacity unit
  // ------------------------------------------------------------------------
  gk_capacity #(
      .NUM_PART(NUM_PART),
      .BANKS   (BANKS),
      .OCC_W   (OCC_W),
      .ROOM_W  (CAP_ROOM_W)
  ) u_capacity (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_min            (cfg_min),
      .cfg_max            (cfg_max),
      .room_min           (cap_room_min),
      .room_max           (cap_room_max),
      .req_valid          (cap_req_valid),
      .req_part           (cap_req_part),
      .req_victim_valid   (cap_req_victim_valid),
      .req_victim_part    (cap_req_victim_part),
      .grant              (cap_grant),
      .charge_valid       (cap_charge_valid),
      .charge_part        (cap_charge_part),
      .charge_victim_valid(cap_charge_victim_valid),
      .charge_victim_part (cap_charge_victim_part),
      .drop_valid         (cap_drop_valid),
      .drop_part          (cap_drop_part),
      .announce_valid     (cap_announce_valid),
      .announce_part      (cap_announce_part),
      .announce_any       (cap_announce_any),
      .occupancy          (occupancy)
  );

  // ------------------------------------------------------------------------
  // Fill and eviction engine
  // ------------------------------------------------------------------------
  gk_fill_engine #(
      .NUM_SP (NUM_SP),
      .NUM_NP (NUM_NP),
      .BANKS  (BANKS),
      .SET_W  (SET_W),
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .ENTRY_W(ENTRY_W),
      .NEAR_AW(`GK_NEAR_AW),
      .NUM_PART(NUM_PART),
      .ENTRIES(`GK_TRK)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_valid         (fe_valid),
      .fe_entry         (fe_entry),
      .fe_op            (fe_op),
      .fe_ssaddr        (fe_ssaddr),
      .fe_part          (fe_part),
      .fe_port          (fe_port),
      .fe_tag           (fe_tag),
      .fe_beat_first    (fe_beat_first),
      .fe_beat_last     (fe_beat_last),
      .fe_way           (fe_way),
      .fe_wb_valid      (fe_wb_valid),
      .fe_wb_sector     (fe_wb_sector),
      .fe_wb_mask       (fe_wb_mask),
      .fe_wb_poison     (fe_wb_poison),
      .fe_wb_part       (fe_wb_part),
      .fe_nt_slot       (fe_nt_slot),
      .fe_credit        (fe_credit),
      .fe_wait          (fe_wait),
      .fe_wait_credit   (fe_wait_credit),
      .fsrch_valid      (fsrch_valid),
      .fsrch_set        (fsrch_set),
      .fsrch_sub        (fsrch_sub),
      .fsrch_sector     (fsrch_sector),
      .fsrch_busy_ways  (fsrch_busy_ways),
      .fsrch_wait_ways  (fsrch_wait_ways),
      .fsrch_busy_sub   (fsrch_busy_sub),
      .fsrch_sector_held(fsrch_sector_held),
      .done_valid       (fe_done_valid),
      .done_entry       (fe_done_entry),
      .rel_valid        (rel_valid),
      .rel_set          (rel_set),
      .wdb_rd_valid     (wdb_rd_valid),
      .wdb_rd_tag       (wdb_rd_tag),
      .wdb_rd_beat      (wdb_rd_beat),
      .wdb_rd_data      (wdb_rd_data),
      .wdb_rd_strb      (wdb_rd_strb),
      .wdone_valid      (wdone_valid),
      .wdone_tag        (wdone_tag),
      .wdone_resp       (wdone_resp),
      .rd_valid         (frd_port_valid),
      .rd_ready         (frd_port_ready),
      .rd_tag           (frd_port_tag),
      .rd_beat          (frd_port_beat),
      .rd_data          (frd_port_data),
      .rd_poison        (frd_port_poison),
      .rd_resp          (frd_port_resp),
      .nw_valid         (fe_nw_valid),
      .nw_ready         (fe_nw_ready),
      .nw_addr          (fe_nw_addr),
      .nw_buf           (fe_nw_buf),
      .nw_beat_first    (fe_nw_first),
      .nw_beat_last     (fe_nw_last),
      .nw_nt            (fe_nw_nt),
      .nw_slot          (fe_nw_slot),
      .nwd_valid        (fe_nwd_valid),
      .nwd_ready        (fe_nwd_ready),
      .nwd_data         (fe_nwd_data),
      .nwd_strb         (fe_nwd_strb),
      .nwd_last         (fe_nwd_last),
      .nb_valid         (nb_valid),
      .nb_buf           (nb_buf),
      .nb_resp          (nb_resp),
      .ntb_valid        (nt_wb_valid),
      .ntb_buf          (nt_wb_buf),
      .nrd_valid        (fe_nrd_valid),
      .nrd_ready        (fe_nrd_ready),
      .nrd_addr         (fe_nrd_addr),
      .nrd_buf          (fe_nrd_buf),
      .nrd_nt           (fe_nrd_nt),
      .nrd_slot         (fe_nrd_slot),
      .nrr_valid        (fe_nrr_valid),
      .nrr_ready        (fe_nrr_ready),
      .nrr_buf          (fe_nrr_buf),
      .nrr_beat         (fe_nrr_beat),
      .nrr_data         (fe_nrr_data),
      .nrr_resp         (fe_nrr_resp),
      .ntr_valid        (ntr_valid),
      .ntr_ready        (ntr_ready),
      .ntr_slot         (ntr_slot),
      .ntr_port         (ntr_port),
      .ntr_tag          (ntr_tag),
      .ntr_beat_first   (ntr_beat_first),
      .ntr_beat_last    (ntr_beat_last),
      .ntr_entry        (ntr_entry),
      .nt_poison_valid  (nt_poison_valid),
      .nt_poison_slot   (nt_poison_slot),
      .frd_valid        (frd_valid),
      .frd_ready        (frd_ready),
      .frd_buf          (frd_buf),
      .frd_ssaddr       (frd_ssaddr),
      .frd_beat         (frd_beat),
      .frd_part         (frd_part),
      .frr_valid        (frr_valid),
      .frr_ready        (frr_ready),
      .frr_buf          (frr_buf),
      .frr_beat         (frr_beat),
      .frr_data         (frr_data),
      .frr_poison       (frr_poison),
      .frr_resp         (frr_resp),
      .fwr_valid        (fwr_valid),
      .fwr_ready        (fwr_ready),
      .fwr_buf          (fwr_buf),
      .fwr_ssaddr       (fwr_ssaddr),
      .fwr_part         (fwr_part),
      .fwr_beat_first   (fwr_beat_first),
      .fwr_beat_last    (fwr_beat_last),
      .fwd_valid        (fwd_valid),
      .fwd_ready        (fwd_ready),
      .fwd_data         (fwd_data),
      .fwd_strb         (fwd_strb),
      .fwd_poison       (fwd_poison),
      .fwd_last         (fwd_last),
      .fb_valid         (fb_valid),
      .fb_buf           (fb_buf),
      .fb_resp          (fb_resp),
      .fix_valid        (fix_valid),
      .fix_ready        (|fix_ready),
      .fix_ssaddr       (fix_ssaddr),
      .fix_way          (fix_way),
      .fix_done         (|fix_done),
      .fq_rd_work       (fq_rd_work),
      .fq_rd_room       (fq_rd_room),
      .fq_wr_work       (fq_wr_work),
      .fq_wr_room       (fq_wr_room),
      .fq_wr_waiting    (fq_wr_waiting),
      .fq_force         (fq_force),
      .fq_grant_valid   (fq_grant_valid),
      .fq_grant_write   (fq_grant_write),
      .fq_grant_part    (fq_grant_part),
      .wb_live          (wb_live),
      .idle             (fill_idle)
  );

  // ------------------------------------------------------------------------
  // NT buffer and the split of the fill engine's near channels
  // ------------------------------------------------------------------------
  gk_nt_route #(
      .NUM_NP (NUM_NP),
      .NEAR_AW(`GK_NEAR_AW),
      .WAY_W  (WAY_W)
  ) u_nt_route (
      .clk        (clk),
      .rst_n      (rst_n),
      .f_nw_valid (fe_nw_valid),
      .f_nw_ready (fe_nw_ready),
      .f_nw_addr  (fe_nw_addr),
      .f_nw_buf   (fe_nw_buf),
      .f_nw_first (fe_nw_first),
      .f_nw_last  (fe_nw_last),
      .f_nw_nt    (fe_nw_nt),
      .f_nw_slot  (fe_nw_slot),
      .f_nwd_valid(fe_nwd_valid),
      .f_nwd_ready(fe_nwd_ready),
      .f_nwd_data (fe_nwd_data),
      .f_nwd_strb (fe_nwd_strb),
      .f_nwd_last (fe_nwd_last),
      .f_nrd_valid(fe_nrd_valid),
      .f_nrd_ready(fe_nrd_ready),
      .f_nrd_addr (fe_nrd_addr),
      .f_nrd_buf  (fe_nrd_buf),
      .f_nrd_nt   (fe_nrd_nt),
      .f_nrd_slot (fe_nrd_slot),
      .f_nrr_valid(fe_nrr_valid),
      .f_nrr_ready(fe_nrr_ready),
      .f_nrr_buf  (fe_nrr_buf),
      .f_nrr_beat (fe_nrr_beat),
      .f_nrr_data (fe_nrr_data),
      .f_nrr_resp (fe_nrr_resp),
      .n_nw_valid (nw_valid),
      .n_nw_ready (nw_ready),
      .n_nw_addr  (nw_addr),
      .n_nw_buf   (nw_buf),
      .n_nw_first (nw_beat_first),
      .n_nw_last  (nw_beat_last),
      .n_nwd_valid(nwd_valid),
      .n_nwd_ready(nwd_ready),
      .n_nwd_data (nwd_data),
      .n_nwd_strb (nwd_strb),
      .n_nwd_last (nwd_last),
      .n_nrd_valid(nrd_valid),
      .n_nrd_ready(nrd_ready),
      .n_nrd_addr (nrd_addr),
      .n_nrd_buf  (nrd_buf),
      .n_nrr_valid(nrr_valid),
      .n_nrr_ready(nrr_ready),
      .n_nrr_buf  (nrr_buf),
      .n_nrr_beat (nrr_beat),
      .n_nrr_data (nrr_data),
      .n_nrr_resp (nrr_resp),
      .s_wc_valid (nt_wc_valid),
      .s_wc_ready (nt_wc_ready),
      .s_wc_buf   (nt_wc_buf),
      .s_wc_slot  (nt_wc_slot),
      .s_wc_first (nt_wc_first),
      .s_wc_last  (nt_wc_last),
      .s_wd_valid (nt_wd_valid),
      .s_wd_ready (nt_wd_ready),
      .s_wd_data  (nt_wd_data),
      .s_wd_strb  (nt_wd_strb),
      .s_rc_valid (nt_rc_valid),
      .s_rc_ready (nt_rc_ready),
      .s_rc_buf   (nt_rc_buf),
      .s_rc_slot  (nt_rc_slot),
      .s_ro_valid (nt_ro_valid),
      .s_ro_ready (nt_ro_ready),
      .s_ro_buf   (nt_ro_buf),
      .s_ro_beat  (nt_ro_beat),
      .s_ro_data  (nt_ro_data)
  );

  gk_nt_buffer #(
      .NUM_SP (NUM_SP),
      .BANKS  (BANKS),
      .ENTRY_W(ENTRY_W)
  ) u_nt (
      .clk               (clk),
      .rst_n             (rst_n),
      .probe_ssaddr      (ntp_ssaddr),
      .probe_match       (ntp_match),
      .probe_slot        (ntp_slot),
      .probe_sector_match(ntp_sector_match),
      .probe_sector_slot (ntp_sector_slot),
      .state_valid       (nt_state_valid),
      .state_busy        (nt_state_busy),
      .state_changed     (nt_state_changed),
      .t5_match          (nt_t5_match),
      .t5_slot           (nt_t5_slot),
      .t5_entry          (nt_t5_entry),
      .take_valid        (nt_take),
      .take_write        (nt_take_write),
      .take_full         (nt_take_full),
      .fill_req          (nt_req),
      .fill_ssaddr       (nt_req_ssaddr),
      .fill_part         (nt_req_part),
      .fill_write        (nt_req_write),
      .fill_grant        (nt_grant),
      .grant_slot        (nt_grant_slot),
      .grant_wb          (nt_grant_wb),
      .grant_wb_ssaddr   (nt_grant_wb_ssaddr),
      .grant_wb_poison   (nt_grant_wb_poison),
      .hint_valid        (nt_hint_valid),
      .hint_sector       (nt_hint_sector),
      .hint_part         (nt_hint_part),
      .hint_ready        (nt_hint_ready),
      .maint_slot        (nt_maint_slot),
      .maint_visit       (nt_maint_visit),
      .maint_valid       (nt_maint_valid),
      .maint_ssaddr      (nt_maint_ssaddr),
      .maint_part        (nt_maint_part),
      .maint_dirty       (nt_maint_dirty),
      .maint_poison      (nt_maint_poison),
      .maint_busy        (nt_maint_busy),
      .maint_take        (nt_maint_take),
      .maint_clean       (nt_maint_clean),
      .maint_inval       (nt_maint_inval),
      .wc_valid          (nt_wc_valid),
      .wc_ready          (nt_wc_ready),
      .wc_buf            (nt_wc_buf),
      .wc_slot           (nt_wc_slot),
      .wc_first          (nt_wc_first),
      .wc_last           (nt_wc_last),
      .wd_valid          (nt_wd_valid),
      .wd_ready          (nt_wd_ready),
      .wd_data           (nt_wd_data),
      .wd_strb           (nt_wd_strb),
      .wb_valid          (nt_wb_valid),
      .wb_buf            (nt_wb_buf),
      .rc_valid          (nt_rc_valid),
      .rc_ready          (nt_rc_ready),
      .rc_buf            (nt_rc_buf),
      .rc_slot           (nt_rc_slot),
      .ro_valid          (nt_ro_valid),
      .ro_ready          (nt_ro_ready),
      .ro_buf            (nt_ro_buf),
      .ro_beat           (nt_ro_beat),
      .ro_data           (nt_ro_data),
      .hc_valid          (ntr_valid),
      .hc_ready          (ntr_ready),
      .hc_slot           (ntr_slot),
      .hc_port           (ntr_port),
      .hc_tag            (ntr_tag),
      .hc_first          (ntr_beat_first),
      .hc_last           (ntr_beat_last),
      .hc_entry          (ntr_entry),
      .hr_valid          (ntd_port_valid),
      .hr_ready          (ntd_port_ready),
      .hr_tag            (ntd_port_tag),
      .hr_beat           (ntd_port_beat),
      .hr_data           (ntd_port_data),
      .hr_poison         (ntd_port_poison),
      .hr_resp           (ntd_port_resp),
      .fe_done_valid     (fe_done_valid),
      .poison_valid      (nt_poison_valid),
      .poison_slot       (nt_poison_slot),
      .fe_done_entry     (fe_done_entry),
      .done_valid        (done_valid),
      .done_entry        (done_entry),
      .idle              (nt_idle)
  );

  // ------------------------------------------------------------------------
  // Maintenance engine
  // ------------------------------------------------------------------------
  gk_maint #(
      .BANKS(BANKS),
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_maint (
      .clk       (clk),
      .rst_n     (rst_n),
      .mt_start  (mt_start),
      .mt_op     (mt_op),
      .mt_scope  (mt_scope),
      .mt_addr_lo(mt_addr_lo),
      .mt_addr_hi(mt_addr_hi),
      .mt_part   (mt_part),
      .mt_busy   (mt_busy),
      .mt_done   (mt_done),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq_set  (mreq_set),
      .mreq_way  (mreq_way),
      .mreq_nt   (mreq_nt),
      .mreq_op   (mreq_op),
      .mreq_scope(mreq_scope),
      .mreq_part (mreq_part),
      .mreq_lo   (mreq_lo),
      .mreq_hi   (mreq_hi),
      .mrsp_valid(mrsp_valid),
      .mrsp_retry(mrsp_retry),
      .mrsp_set  (mrsp_set),
      .mrsp_way  (mrsp_way),
      .fe_valid  (fe_valid),
      .fe_credit (fe_credit),
      .wb_live   (wb_live)
  );

  // ------------------------------------------------------------------------
  // Near-memory scheduler
  // ------------------------------------------------------------------------
  gk_near_sched #(
      .NUM_SP (NUM_SP),
      .NUM_NP (NUM_NP),
      .BANKS  (BANKS),
      .SET_W  (SET_W),
      .WAY_W  (WAY_W),
      .NEAR_AW(`GK_NEAR_AW)
  ) u_near (
      .clk           (clk),
      .rst_n         (rst_n),
      .nr_valid      (nr_valid),
      .nr_set        (nr_set),
      .nr_way        (nr_way),
      .nr_sub        (nr_sub),
      .nr_beat_first (nr_beat_first),
      .nr_beat_last  (nr_beat_last),
      .nr_port       (nr_port),
      .nr_tag        (nr_tag),
      .nr_credit     (nr_credit),
      .rd_valid      (nrd_port_valid),
      .rd_ready      (nrd_port_ready),
      .rd_tag        (nrd_port_tag),
      .rd_beat       (nrd_port_beat),
      .rd_data       (nrd_port_data),
      .rd_poison     (nrd_port_poison),
      .rd_resp       (nrd_port_resp),
      .nw_valid      (nw_valid),
      .nw_ready      (nw_ready),
      .nw_addr       (nw_addr),
      .nw_buf        (nw_buf),
      .nw_beat_first (nw_beat_first),
      .nw_beat_last  (nw_beat_last),
      .nwd_valid     (nwd_valid),
      .nwd_ready     (nwd_ready),
      .nwd_data      (nwd_data),
      .nwd_strb      (nwd_strb),
      .nwd_last      (nwd_last),
      .nb_valid      (nb_valid),
      .nb_buf        (nb_buf),
      .nb_resp       (nb_resp),
      .nrd_valid     (nrd_valid),
      .nrd_ready     (nrd_ready),
      .nrd_addr      (nrd_addr),
      .nrd_buf       (nrd_buf),
      .nrr_valid     (near_nrr_valid),
      .nrr_ready     (near_nrr_ready),
      .nrr_buf       (near_nrr_buf),
      .nrr_beat      (near_nrr_beat),
      .nrr_data      (near_nrr_data),
      .nrr_resp      (near_nrr_resp),
      .m_near_awvalid(m_near_awvalid),
      .m_near_awready(m_near_awready),
      .m_near_awid   (m_near_awid),
      .m_near_awaddr (m_near_awaddr),
      .m_near_awlen  (m_near_awlen),
      .m_near_awsize (m_near_awsize),
      .m_near_awburst(m_near_awburst),
      .m_near_wvalid (m_near_wvalid),
      .m_near_wready (m_near_wready),
      .m_near_wdata  (m_near_wdata),
      .m_near_wstrb  (m_near_wstrb),
      .m_near_wlast  (m_near_wlast),
      .m_near_bvalid (m_near_bvalid),
      .m_near_bready (m_near_bready),
      .m_near_bid    (m_near_bid),
      .m_near_bresp  (m_near_bresp),
      .m_near_arvalid(m_near_arvalid),
      .m_near_arready(m_near_arready),
      .m_near_arid   (m_near_arid),
      .m_near_araddr (m_near_araddr),
      .m_near_arlen  (m_near_arlen),
      .m_near_arsize (m_near_arsize),
      .m_near_arburst(m_near_arburst),
      .m_near_rvalid (m_near_rvalid),
      .m_near_rready (m_near_rready),
      .m_near_rid    (m_near_rid),
      .m_near_rdata  (m_near_rdata),
      .m_near_rresp  (m_near_rresp),
      .m_near_rlast  (m_near_rlast),
      .idle          (near_idle)
  );

  // ------------------------------------------------------------------------
  // Read-out return register
  // ------------------------------------------------------------------------
  // Read-out beats pass the near return buffers' release choice and then the
  // fill store's write choice. The two together do not fit one cycle, so a
  // slice splits them, at one cycle more per read-out beat.
  localparam NRR_W = `GK_FILL_BUF_W + `GK_BEAT_W + DATA_W + 2;

  generate
    for (np_index = 0; np_index < NUM_NP; np_index = np_index + 1) begin : g_nrr_slice
      wire [NRR_W-1:0] near_beat;
      wire [NRR_W-1:0] fill_beat;

      assign near_beat = {
        near_nrr_buf[np_index*`GK_FILL_BUF_W+:`GK_FILL_BUF_W],
        near_nrr_beat[np_index*`GK_BEAT_W+:`GK_BEAT_W],
        near_nrr_data[np_index*DATA_W+:DATA_W],
        near_nrr_resp[np_index*2+:2]
      };

      assign {nrr_buf[np_index*`GK_FILL_BUF_W+:`GK_FILL_BUF_W], nrr_beat[np_index*`GK_BEAT_W+:`GK_BEAT_W],
              nrr_data[np_index*DATA_W+:DATA_W], nrr_resp[np_index*2+:2]} = fill_beat;

      gk_reg_slice #(
          .WIDTH(NRR_W)
      ) u_slice (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (near_nrr_valid[np_index]),
          .in_ready    (near_nrr_ready[np_index]),
          .in_data     (near_beat),
          .out_valid   (nrr_valid[np_index]),
          .out_ready   (nrr_ready[np_index]),
          .out_data    (fill_beat),
          .second_valid(),
          .second_data ()
      );
    end
  endgenerate

  // ------------------------------------------------------------------------
  // Far-memory scheduler
  // ------------------------------------------------------------------------
  gk_far_sched #(
      .NUM_PART(NUM_PART)
  ) u_far (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_share     (cfg_share),
      .frd_valid     (frd_valid),
      .frd_ready     (frd_ready),
      .frd_buf       (frd_buf),
      .frd_ssaddr    (frd_ssaddr),
      .frd_beat      (frd_beat),
      .frd_part      (frd_part),
      .frr_valid     (frr_valid),
      .frr_ready     (frr_ready),
      .frr_buf       (frr_buf),
      .frr_beat      (frr_beat),
      .frr_data      (frr_data),
      .frr_poison    (frr_poison),
      .frr_resp      (frr_resp),
      .fwr_valid     (fwr_valid),
      .fwr_ready     (fwr_ready),
      .fwr_buf       (fwr_buf),
      .fwr_ssaddr    (fwr_ssaddr),
      .fwr_part      (fwr_part),
      .fwr_beat_first(fwr_beat_first),
      .fwr_beat_last (fwr_beat_last),
      .fwd_valid     (fwd_valid),
      .fwd_ready     (fwd_ready),
      .fwd_data      (fwd_data),
      .fwd_strb      (fwd_strb),
      .fwd_poison    (fwd_poison),
      .fwd_last      (fwd_last),
      .fb_valid      (fb_valid),
      .fb_buf        (fb_buf),
      .fb_resp       (fb_resp),
      .fq_rd_work    (fq_rd_work),
      .fq_rd_held    (part_held),
      .fq_rd_room    (fq_rd_room),
      .fq_wr_work    (fq_wr_work),
      .fq_wr_room    (fq_wr_room),
      .fq_wr_waiting (fq_wr_waiting),
      .fq_force      (fq_force),
      .fq_grant_valid(fq_grant_valid),
      .fq_grant_write(fq_grant_write),
      .fq_grant_part (fq_grant_part),
      .mon_rd_valid  (mon_far_rd_valid),
      .mon_rd_part   (mon_far_rd_part),
      .mon_wr_valid  (mon_far_wr_valid),
      .mon_wr_part   (mon_far_wr_part),
      .m_far_awvalid (m_far_awvalid),
      .m_far_awready (m_far_awready),
      .m_far_awid    (m_far_awid),
      .m_far_awaddr  (m_far_awaddr),
      .m_far_awlen   (m_far_awlen),
      .m_far_awsize  (m_far_awsize),
      .m_far_awburst (m_far_awburst),
      .m_far_wvalid  (m_far_wvalid),
      .m_far_wready  (m_far_wready),
      .m_far_wdata   (m_far_wdata),
      .m_far_wstrb   (m_far_wstrb),
      .m_far_wlast   (m_far_wlast),
      .m_far_wuser   (m_far_wuser),
      .m_far_bvalid  (m_far_bvalid),
      .m_far_bready  (m_far_bready),
      .m_far_bid     (m_far_bid),
      .m_far_bresp   (m_far_bresp),
      .m_far_arvalid (m_far_arvalid),
      .m_far_arready (m_far_arready),
      .m_far_arid    (m_far_arid),
      .m_far_araddr  (m_far_araddr),
      .m_far_arlen   (m_far_arlen),
      .m_far_arsize  (m_far_arsize),
      .m_far_arburst (m_far_arburst),
      .m_far_rvalid  (m_far_rvalid),
      .m_far_rready  (m_far_rready),
      .m_far_rid     (m_far_rid),
      .m_far_rdata   (m_far_rdata),
      .m_far_rresp   (m_far_rresp),
      .m_far_rlast   (m_far_rlast),
      .m_far_ruser   (m_far_ruser),
      .idle          (far_idle)
  );

  // ------------------------------------------------------------------------
  // Registers, counters and errors
  // ------------------------------------------------------------------------
  gk_regs #(
      .NUM_SP  (NUM_SP),
      .NUM_NP  (NUM_NP),
      .NUM_PART(NUM_PART),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .ENTRIES (`GK_TRK),
      .BANKS   (BANKS),
      .OCC_W   (OCC_W)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .cfg_min           (cfg_min),
      .cfg_max           (cfg_max),
      .cfg_waymask       (cfg_waymask),
      .cfg_reserve       (cfg_reserve),
      .cfg_weight        (cfg_weight),
      .cfg_share         (cfg_share),
      .mt_start          (mt_start),
      .mt_op             (mt_op),
      .mt_scope          (mt_scope),
      .mt_addr_lo        (mt_addr_lo),
      .mt_addr_hi        (mt_addr_hi),
      .mt_part           (mt_part),
      .mt_busy           (mt_busy),
      .mt_done           (mt_done),
      .init_busy         (init_busy),
      .idle              (block_idle),
      .mon_valid         (mon_valid),
      .mon_part          (mon_part),
      .mon_hit           (mon_hit),
      .mon_miss          (mon_miss),
      .mon_vsub_inc      (mon_vsub_inc),
      .mon_vsub_inc_part (mon_vsub_inc_part),
      .mon_vsub_dec      (mon_vsub_dec),
      .mon_vsub_dec_part (mon_vsub_dec_part),
      .mon_vsub_dec_count(mon_vsub_dec_count),
      .mon_ecc_dec       (mon_ecc_dec),
      .mon_ecc_dec_part  (mon_ecc_dec_part),
      .mon_ecc_dec_count (mon_ecc_dec_count),
      .mon_far_rd_valid  (mon_far_rd_valid),
      .mon_far_rd_part   (mon_far_rd_part),
      .mon_far_wr_valid  (mon_far_wr_valid),
      .mon_far_wr_part   (mon_far_wr_part),
      .occupancy         (occupancy),
      .err_valid         (err_valid),
      .err_kind          (err_kind),
      .err_set           (err_set),
      .err_way           (err_way),
      .spclr_valid       (spclr_valid),
      .spclr_set         (spclr_set),
      .spclr_done        (spclr_done),
      .far_rd_err        (far_rd_err),
      .far_wr_err        (far_wr_err),
      .near_rd_err       (near_rd_err),
      .near_wr_err       (near_wr_err),
      .part_err          (part_err),
      .irq               (irq)
  );

endmodule
