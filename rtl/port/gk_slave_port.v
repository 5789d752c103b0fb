// ============================================================================
// gk_slave_port.v : AXI4 slave port adapter
// ============================================================================
`include "gk_defs.vh"

module gk_slave_port #(
    parameter NUM_PART = `GK_NUM_PART
) (
    input wire clk,
    input wire rst_n,
    input wire init_busy,

    // ------------------------------------------------------------------------
    // AXI4 slave
    // ------------------------------------------------------------------------
    input  wire                     s_awvalid,
    output wire                     s_awready,
    input  wire [     `GK_ID_W-1:0] s_awid,
    input  wire [   `GK_ADDR_W-1:0] s_awaddr,
    input  wire [              7:0] s_awlen,
    input  wire [              2:0] s_awsize,
    input  wire [              1:0] s_awburst,
    input  wire [   `GK_PART_W-1:0] s_awuser,
    input  wire                     s_wvalid,
    output wire                     s_wready,
    input  wire [`GK_SP_DATA_W-1:0] s_wdata,
    input  wire [`GK_SP_STRB_W-1:0] s_wstrb,
    input  wire                     s_wlast,
    output wire                     s_bvalid,
    input  wire                     s_bready,
    output wire [     `GK_ID_W-1:0] s_bid,
    output wire [              1:0] s_bresp,
    input  wire                     s_arvalid,
    output wire                     s_arready,
    input  wire [     `GK_ID_W-1:0] s_arid,
    input  wire [   `GK_ADDR_W-1:0] s_araddr,
    input  wire [              7:0] s_arlen,
    input  wire [              2:0] s_arsize,
    input  wire [              1:0] s_arburst,
    input  wire [   `GK_PART_W-1:0] s_aruser,
    output wire                     s_rvalid,
    input  wire                     s_rready,
    output wire [     `GK_ID_W-1:0] s_rid,
    output wire [`GK_SP_DATA_W-1:0] s_rdata,
    output wire [              1:0] s_rresp,
    output wire                     s_rlast,
    output wire                     s_ruser,

    // ------------------------------------------------------------------------
    // Configuration and entry tokens
    // ------------------------------------------------------------------------
    input  wire [NUM_PART*`GK_WEIGHT_W-1:0] cfg_weight,
    input  wire [             NUM_PART-1:0] port_ok,
    output wire [             NUM_PART-1:0] want,
    output wire                             load_valid,
    output wire [           `GK_PART_W-1:0] load_part,

    // ------------------------------------------------------------------------
    // Sub-requests to the tracker
    // ------------------------------------------------------------------------
    output wire                      req_valid,
    input  wire                      req_ready,
    output wire                      req_write,
    output wire [  `GK_SSADDR_W-1:0] req_ssaddr,
    output wire [    `GK_PART_W-1:0] req_part,
    output wire [`GK_PORT_TAG_W-1:0] req_tag,
    output wire [    `GK_BEAT_W-1:0] req_beat_first,
    output wire [    `GK_BEAT_W-1:0] req_beat_last,
    output wire                      req_full,

    // ------------------------------------------------------------------------
    // Read data return into the reorder buffer
    // ------------------------------------------------------------------------
    input  wire                      rsp_valid,
    output wire                      rsp_ready,
    input  wire [`GK_PORT_TAG_W-1:0] rsp_tag,
    input  wire [    `GK_BEAT_W-1:0] rsp_beat,
    input  wire [ `GK_MP_DATA_W-1:0] rsp_data,
    input  wire                      rsp_poison,
    input  wire [               1:0] rsp_resp,

    // ------------------------------------------------------------------------
    // Write data buffer read port and write completion
    // ------------------------------------------------------------------------
    input  wire                      wdb_rd_valid,
    input  wire [`GK_PORT_TAG_W-1:0] wdb_rd_tag,
    input  wire [    `GK_BEAT_W-1:0] wdb_rd_beat,
    output wire [ `GK_MP_DATA_W-1:0] wdb_rd_data,
    output wire [ `GK_MP_STRB_W-1:0] wdb_rd_strb,
    input  wire                      wdone_valid,
    input  wire [`GK_PORT_TAG_W-1:0] wdone_tag,
    input  wire [               1:0] wdone_resp,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire idle
);

  // ========================================================================
  // Read side
  // ========================================================================
  wire                      rd_cand_valid;
  wire                      rd_cand_present;
  wire [      NUM_PART-1:0] rd_want;
  wire                      rd_cand_take;
  wire [  `GK_SSADDR_W-1:0] rd_cand_ssaddr;
  wire [    `GK_PART_W-1:0] rd_cand_part;
  wire [`GK_PORT_TAG_W-1:0] rd_cand_tag;
  wire [    `GK_BEAT_W-1:0] rd_cand_first;
  wire [    `GK_BEAT_W-1:0] rd_cand_last;
  wire                      rd_idle;

  gk_port_rd #(
      .NUM_PART(NUM_PART)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_busy      (init_busy),
      .s_arvalid      (s_arvalid),
      .s_arready      (s_arready),
      .s_arid         (s_arid),
      .s_araddr       (s_araddr),
      .s_arlen        (s_arlen),
      .s_arsize       (s_arsize),
      .s_arburst      (s_arburst),
      .s_aruser       (s_aruser),
      .s_rvalid       (s_rvalid),
      .s_rready       (s_rready),
      .s_rid          (s_rid),
      .s_rdata        (s_rdata),
      .s_rresp        (s_rresp),
      .s_rlast        (s_rlast),
      .s_ruser        (s_ruser),
      .cfg_weight     (cfg_weight),
      .port_ok        (port_ok),
      .want           (rd_want),
      .cand_valid     (rd_cand_valid),
      .cand_present   (rd_cand_present),
      .cand_take      (rd_cand_take),
      .cand_ssaddr    (rd_cand_ssaddr),
      .cand_part      (rd_cand_part),
      .cand_tag       (rd_cand_tag),
      .cand_beat_first(rd_cand_first),
      .cand_beat_last (rd_cand_last),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp_tag        (rsp_tag),
      .rsp_beat       (rsp_beat),
      .rsp_data       (rsp_data),
      .rsp_poison     (rsp_poison),
      .rsp_resp       (rsp_resp),
      .idle           (rd_idle)
  );

  // ========================================================================
  // Write side
  // ========================================================================
  wire                      wr_cand_valid;
  wire [      NUM_PART-1:0] wr_want;
  wire                      wr_cand_take;
  wire [  `GK_SSADDR_W-1:0] wr_cand_ssaddr;
  wire [    `GK_PART_W-1:0] wr_cand_part;
  wire [`GK_PORT_TAG_W-1:0] wr_cand_tag;
  wire [    `GK_BEAT_W-1:0] wr_cand_first;
  wire [    `GK_BEAT_W-1:0] wr_cand_last;
  wire                      wr_cand_full;
  wire                      wr_idle;

  gk_port_wr #(
      .NUM_PART(NUM_PART)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_busy      (init_busy),
      .s_awvalid      (s_awvalid),
      .s_awready      (s_awready),
      .s_awid         (s_awid),
      .s_awaddr       (s_awaddr),
      .s_awlen        (s_awlen),
      .s_awsize       (s_awsize),
      .s_awburst      (s_awburst),
      .s_awuser       (s_awuser),
      .s_wvalid       (s_wvalid),
      .s_wready       (s_wready),
      .s_wdata        (s_wdata),
      .s_wstrb        (s_wstrb),
      .s_wlast        (s_wlast),
      .s_bvalid       (s_bvalid),
      .s_bready       (s_bready),
      .s_bid          (s_bid),
      .s_bresp        (s_bresp),
      .cfg_weight     (cfg_weight),
      .port_ok        (port_ok),
      .want           (wr_want),
      .cand_valid     (wr_cand_valid),
      .cand_take      (wr_cand_take),
      .cand_ssaddr    (wr_cand_ssaddr),
      .cand_part      (wr_cand_part),
      .cand_tag       (wr_cand_tag),
      .cand_beat_first(wr_cand_first),
      .cand_beat_last (wr_cand_last),
      .cand_full      (wr_cand_full),
      .wdb_rd_valid   (wdb_rd_valid),
      .wdb_rd_tag     (wdb_rd_tag),
      .wdb_rd_beat    (wdb_rd_beat),
      .wdb_rd_data    (wdb_rd_data),
      .wdb_rd_strb    (wdb_rd_strb),
      .wdone_valid    (wdone_valid),
      .wdone_tag      (wdone_tag),
      .wdone_resp     (wdone_resp),
      .idle           (wr_idle)
  );

  // ========================================================================
  // Request skid
  // ========================================================================
  // The read and write choices are loaded in turn into a two-entry skid
  // that presents its head to the tracker. Loading depends only on the
  // registered fill, so the tracker's take never reaches the partition
  // arbiters, and two entries keep one piece per cycle flowing. A read that
  // waits for staged slots keeps its turn, and no write is loaded in it. The
  // read take leaves out the candidate's valid, which the read queues add
  // last, because it waits on the granted head's stage check.
  localparam REQ_W = 1 + `GK_SSADDR_W + `GK_PART_W + `GK_PORT_TAG_W + 2 * `GK_BEAT_W + 1;

  reg  [         1:0] skid_count_reg;
  reg                 skid_head_reg;
  reg                 skid_tail_reg;
  reg  [   REQ_W-1:0] skid_data_reg  [0:1];
  reg                 write_turn_reg;
  reg  [NUM_PART-1:0] want_reg;
  wire                pick_write;
  wire                load;
  wire                pop;
  wire [   REQ_W-1:0] load_data;

  assign pick_write = wr_cand_valid && (!rd_cand_present || write_turn_reg);
  assign load = (skid_count_reg != 2'd2) && (rd_cand_valid || pick_write);
  assign rd_cand_take = (skid_count_reg != 2'd2) && !pick_write;
  assign wr_cand_take = (skid_count_reg != 2'd2) && pick_write;
  assign pop = req_valid && req_ready;
  assign load_data    = pick_write
                          ? {1'b1, wr_cand_ssaddr, wr_cand_part, wr_cand_tag, wr_cand_first,
                             wr_cand_last, wr_cand_full}
                          : {1'b0, rd_cand_ssaddr, rd_cand_part, rd_cand_tag, rd_cand_first,
                             rd_cand_last, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_count_reg <= 2'd0;
      skid_head_reg  <= 1'b0;
      skid_tail_reg  <= 1'b0;
      write_turn_reg <= 1'b0;
      want_reg       <= {NUM_PART{1'b0}};
    end else begin
      skid_count_reg <= skid_count_reg + {1'b0, load} - {1'b0, pop};
      if (load) begin
        skid_tail_reg  <= !skid_tail_reg;
        write_turn_reg <= !pick_write;
      end
      if (pop) begin
        skid_head_reg <= !skid_head_reg;
      end
      want_reg <= rd_want | wr_want;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      skid_data_reg[skid_tail_reg] <= load_data;
    end
  end

  assign req_valid = (skid_count_reg != 2'd0);
  assign {req_write, req_ssaddr, req_part, req_tag, req_beat_first, req_beat_last, req_full} =
        skid_data_reg[skid_head_reg];

  assign load_valid = load;
  assign load_part = pick_write ? wr_cand_part : rd_cand_part;
  assign want = want_reg;

  assign idle = rd_idle && wr_idle && (skid_count_reg == 2'd0);


endmodule
