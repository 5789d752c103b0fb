// ============================================================================
// gk_far_sched.v : far-memory regulation, batching and AXI issue
// ============================================================================
`include "gk_defs.vh"

module gk_far_sched #(
    parameter NUM_PART = `GK_NUM_PART
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [NUM_PART*`GK_SHARE_W-1:0] cfg_share,

    // ------------------------------------------------------------------------
    // Fill engine requests and responses
    // ------------------------------------------------------------------------
    input  wire                      frd_valid,
    output wire                      frd_ready,
    input  wire [`GK_FILL_BUF_W-1:0] frd_buf,
    input  wire [  `GK_SSADDR_W-1:0] frd_ssaddr,
    input  wire [    `GK_BEAT_W-1:0] frd_beat,
    input  wire [    `GK_PART_W-1:0] frd_part,
    output wire                      frr_valid,
    input  wire                      frr_ready,
    output wire [`GK_FILL_BUF_W-1:0] frr_buf,
    output wire [    `GK_BEAT_W-1:0] frr_beat,
    output wire [ `GK_MP_DATA_W-1:0] frr_data,
    output wire                      frr_poison,
    output wire [               1:0] frr_resp,
    input  wire                      fwr_valid,
    output wire                      fwr_ready,
    input  wire [`GK_FILL_BUF_W-1:0] fwr_buf,
    input  wire [  `GK_SSADDR_W-1:0] fwr_ssaddr,
    input  wire [    `GK_PART_W-1:0] fwr_part,
    input  wire [    `GK_BEAT_W-1:0] fwr_beat_first,
    input  wire [    `GK_BEAT_W-1:0] fwr_beat_last,
    input  wire                      fwd_valid,
    output wire                      fwd_ready,
    input  wire [ `GK_MP_DATA_W-1:0] fwd_data,
    input  wire [ `GK_MP_STRB_W-1:0] fwd_strb,
    input  wire                      fwd_poison,
    input  wire                      fwd_last,
    output wire                      fb_valid,
    output wire [`GK_FILL_BUF_W-1:0] fb_buf,
    output wire [               1:0] fb_resp,

    // ------------------------------------------------------------------------
    // Fill engine work and grants
    // ------------------------------------------------------------------------
    input  wire [    NUM_PART-1:0] fq_rd_work,
    input  wire [    NUM_PART-1:0] fq_rd_held,
    input  wire                    fq_rd_room,
    input  wire [    NUM_PART-1:0] fq_wr_work,
    input  wire                    fq_wr_room,
    input  wire [`GK_FILL_BUF_W:0] fq_wr_waiting,
    input  wire                    fq_force,
    output wire                    fq_grant_valid,
    output wire                    fq_grant_write,
    output wire [  `GK_PART_W-1:0] fq_grant_part,

    // ------------------------------------------------------------------------
    // Far-memory bytes per partition, one 64-byte beat per event
    // ------------------------------------------------------------------------
    output wire                  mon_rd_valid,
    output wire [`GK_PART_W-1:0] mon_rd_part,
    output wire                  mon_wr_valid,
    output wire [`GK_PART_W-1:0] mon_wr_part,

    // ------------------------------------------------------------------------
    // Far-memory AXI4 master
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
    // Status
    // ------------------------------------------------------------------------
    output wire idle
);

  // ========================================================================
  // Constants
  // ========================================================================
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_CNT_W = 4;
  localparam WR_HIGH = 8;
  localparam WR_LOW = 2;
  localparam AGE_W = 9;
  localparam IDS = 1 << `GK_FAR_ID_W;
  localparam RD_W = `GK_FILL_BUF_W + `GK_SSADDR_W + `GK_BEAT_W + `GK_PART_W;
  localparam WR_W = `GK_FILL_BUF_W + `GK_SSADDR_W + `GK_PART_W + 2 * `GK_BEAT_W;
  localparam AXSIZE_64 = 3'd6;
  localparam LEN_4 = 8'd3;

  integer index;

  // ========================================================================
  // Grants wait until the scheduler is out of reset
  // ========================================================================
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
    end
  end

  // ========================================================================
  // Request queues
  // ========================================================================
  wire                   rq_valid;
  wire                   rq_pop;
  wire [       RD_W-1:0] rq_data;
  wire                   wq_valid;
  wire                   wq_pop;
  wire [       WR_W-1:0] wq_data;
  wire [QUEUE_CNT_W-1:0] wq_count;

  gk_fifo #(
      .WIDTH(RD_W),
      .DEPTH(QUEUE_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frd_valid),
      .in_ready (frd_ready),
      .in_data  ({frd_buf, frd_ssaddr, frd_beat, frd_part}),
      .out_valid(rq_valid),
      .out_ready(rq_pop),
      .out_data (rq_data),
      .count    ()
  );

  gk_fifo #(
      .WIDTH(WR_W),
      .DEPTH(QUEUE_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fwr_valid),
      .in_ready (fwr_ready),
      .in_data  ({fwr_buf, fwr_ssaddr, fwr_part, fwr_beat_first, fwr_beat_last}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_data),
      .count    (wq_count)
  );

  // ========================================================================
  // Read/write batching
  // ========================================================================
  // Writes start at the high watermark, when no read waits, when a forced
  // condition holds or when a write has waited 511 cycles, and run down to
  // the low watermark. The age limit keeps maintenance completion live
  // under a steady read stream.
  reg                       write_mode_reg;
  reg                       forced_reg;
  reg  [         AGE_W-1:0] write_age_reg;
  wire                      write_aged;
  wire [`GK_FILL_BUF_W+1:0] writes_waiting;
  wire                      write_waits;
  wire                      read_waits;
  wire                      read_eligible;
  wire [      NUM_PART-1:0] eligible;

  assign write_aged = &write_age_reg;
  assign writes_waiting = {1'b0, fq_wr_waiting} + {{(`GK_FILL_BUF_W+2-QUEUE_CNT_W){1'b0}}, wq_count};
  assign write_waits = (writes_waiting != 0);
  assign read_waits = (|fq_rd_work) || rq_valid;
  assign read_eligible = |(fq_rd_work & eligible);

  always @(posedge clk) begin
    if (!rst_n) begin
      write_mode_reg <= 1'b0;
      forced_reg     <= 1'b0;
      write_age_reg  <= {AGE_W{1'b0}};
    end else begin
      forced_reg <= fq_force;
      if (!write_mode_reg) begin
        if (write_waits && (fq_force || writes_waiting >= WR_HIGH || !read_waits
                                    || write_aged)) begin
          write_mode_reg <= 1'b1;
        end
      end else if (!fq_force && (!write_waits
                         || (read_eligible && writes_waiting < WR_LOW && !write_aged))) begin
        write_mode_reg <= 1'b0;
      end

      if (!write_waits || wq_pop) begin
        write_age_reg <= {AGE_W{1'b0}};
      end else if (!write_aged) begin
        write_age_reg <= write_age_reg + 1'b1;
      end
    end
  end

  // ========================================================================
  // Regulation
  // ========================================================================
  // One grant per cycle in the direction of the batch. A forced batch
  // ignores tokens until its condition clears.
  wire                  reg_grant;
  wire [`GK_PART_W-1:0] reg_part;

  gk_far_regulator #(
      .NUM_PART(NUM_PART)
  ) u_regulator (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_share    (cfg_share),
      .work         (write_mode_reg ? fq_wr_work : fq_rd_work),
      .held         (write_mode_reg ? {NUM_PART{1'b0}} : fq_rd_held),
      .ignore_tokens(write_mode_reg && forced_reg),
      .ready        (active_reg && (write_mode_reg ? fq_wr_room : fq_rd_room)),
      .grant_valid  (reg_grant),
      .grant_part   (reg_part),
      .eligible     (eligible)
  );

  assign fq_grant_valid = reg_grant;
  assign fq_grant_write = write_mode_reg;
  assign fq_grant_part  = reg_part;

  // ========================================================================
  // AR
  // ========================================================================
  reg                       ar_valid_reg;
  reg  [`GK_FILL_BUF_W-1:0] ar_id_reg;
  reg  [    `GK_ADDR_W-1:0] ar_addr_reg;
  wire                      ar_load;
  wire [`GK_FILL_BUF_W-1:0] rq_buf;
  wire [  `GK_SSADDR_W-1:0] rq_ssaddr;
  wire [    `GK_BEAT_W-1:0] rq_beat;
  wire [    `GK_PART_W-1:0] rq_part;

  assign {rq_buf, rq_ssaddr, rq_beat, rq_part} = rq_data;
  assign ar_load = !ar_valid_reg || m_far_arready;
  assign rq_pop = ar_load && rq_valid && !write_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= rq_pop;
    end
  end

  always @(posedge clk) begin
    if (rq_pop) begin
      ar_id_reg   <= rq_buf;
      ar_addr_reg <= {rq_ssaddr, rq_beat, 6'd0};
    end
  end

  assign m_far_arvalid = ar_valid_reg;
  assign m_far_arid    = ar_id_reg;
  assign m_far_araddr  = ar_addr_reg;
  assign m_far_arlen   = LEN_4;
  assign m_far_arsize  = AXSIZE_64;
  assign m_far_arburst = `GK_BURST_WRAP;

  // ========================================================================
  // Boundary registers on R and B
  // ========================================================================
  // Each R and B input bit loads one flop, to keep hold repair at layout
  // small. The slices refuse responses while the scheduler is in reset.
  localparam RS_W = `GK_FAR_ID_W + `GK_MP_DATA_W + 2 + 1 + 1;
  localparam BS_W = `GK_FAR_ID_W + 2;

  wire                     in_rvalid;
  wire [ `GK_FAR_ID_W-1:0] in_rid;
  wire [`GK_MP_DATA_W-1:0] in_rdata;
  wire [              1:0] in_rresp;
  wire                     in_rlast;
  wire                     in_ruser;
  wire                     in_bvalid;
  wire [ `GK_FAR_ID_W-1:0] in_bid;
  wire [              1:0] in_bresp;

  gk_reg_slice #(
      .WIDTH(RS_W)
  ) u_r_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (m_far_rvalid),
      .in_ready    (m_far_rready),
      .in_data     ({m_far_rid, m_far_rdata, m_far_rresp, m_far_rlast, m_far_ruser}),
      .out_valid   (in_rvalid),
      .out_ready   (frr_ready),
      .out_data    ({in_rid, in_rdata, in_rresp, in_rlast, in_ruser}),
      .second_valid(),
      .second_data ()
  );

  gk_reg_slice #(
      .WIDTH(BS_W)
  ) u_b_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (m_far_bvalid),
      .in_ready    (m_far_bready),
      .in_data     ({m_far_bid, m_far_bresp}),
      .out_valid   (in_bvalid),
      .out_ready   (1'b1),
      .out_data    ({in_bid, in_bresp}),
      .second_valid(),
      .second_data ()
  );

  // ========================================================================
  // R, with beat numbers rebuilt from the wrap start
  // ========================================================================
  reg  [`GK_BEAT_W-1:0] rd_start_mem[0:IDS-1];
  reg  [`GK_PART_W-1:0] rd_part_mem [0:IDS-1];
  reg  [`GK_BEAT_W-1:0] rd_count_mem[0:IDS-1];
  wire                  r_fire;

  always @(posedge clk) begin
    if (rq_pop) begin
      rd_start_mem[rq_buf] <= rq_beat;
      rd_part_mem[rq_buf]  <= rq_part;
    end
  end

  assign r_fire = in_rvalid && frr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < IDS; index = index + 1) begin
        rd_count_mem[index] <= {`GK_BEAT_W{1'b0}};
      end
    end else if (r_fire) begin
      rd_count_mem[in_rid] <= in_rlast ? {`GK_BEAT_W{1'b0}} : rd_count_mem[in_rid] + 1'b1;
    end
  end

  assign frr_valid    = in_rvalid;
  assign frr_buf      = in_rid;
  assign frr_beat     = rd_start_mem[in_rid] + rd_count_mem[in_rid];
  assign frr_data     = in_rdata;
  assign frr_poison   = in_ruser;
  assign frr_resp     = in_rresp;
  // Far read bytes are counted at the R handshake itself, because the
  // counter snapshot rule is stated at the port. This is the one path on
  // which the R inputs pass the slice, and it ends in the counters.
  assign mon_rd_valid = m_far_rvalid && m_far_rready;
  assign mon_rd_part  = rd_part_mem[m_far_rid];

  // ========================================================================
  // AW and W
  // ========================================================================
  reg                       aw_valid_reg;
  reg  [`GK_FILL_BUF_W-1:0] aw_id_reg;
  reg  [    `GK_ADDR_W-1:0] aw_addr_reg;
  reg  [               2:0] w_credit_reg;
  wire                      aw_load;
  wire                      aw_fire;
  wire                      w_fire;
  wire                      w_done;
  wire [`GK_FILL_BUF_W-1:0] wq_buf;
  wire [  `GK_SSADDR_W-1:0] wq_ssaddr;
  wire [    `GK_PART_W-1:0] wq_part;
  wire [    `GK_BEAT_W-1:0] wq_first;
  wire [    `GK_BEAT_W-1:0] wq_last;
  reg  [               7:0] aw_len_reg;
  wire                      wpart_valid;
  wire [    `GK_PART_W-1:0] wpart;
  wire                      wpart_ready;

  assign {wq_buf, wq_ssaddr, wq_part, wq_first, wq_last} = wq_data;
  assign aw_load = !aw_valid_reg || m_far_awready;
  assign wq_pop = aw_load && wq_valid && write_mode_reg && wpart_ready;
  assign aw_fire = m_far_awvalid && m_far_awready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_load) begin
      aw_valid_reg <= wq_pop;
    end
  end

  always @(posedge clk) begin
    if (wq_pop) begin
      aw_id_reg   <= wq_buf;
      aw_addr_reg <= {wq_ssaddr, wq_first, 6'd0};
      aw_len_reg  <= {{(8 - `GK_BEAT_W) {1'b0}}, wq_last - wq_first};
    end
  end

  assign m_far_awvalid = aw_valid_reg;
  assign m_far_awid    = aw_id_reg;
  assign m_far_awaddr  = aw_addr_reg;
  assign m_far_awlen   = aw_len_reg;
  assign m_far_awsize  = AXSIZE_64;
  assign m_far_awburst = `GK_BURST_INCR;

  // Partitions of issued write bursts, for the byte counters
  gk_fifo #(
      .WIDTH(`GK_PART_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_write_part (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_pop),
      .in_ready (wpart_ready),
      .in_data  (wq_part),
      .out_valid(wpart_valid),
      .out_ready(w_done),
      .out_data (wpart),
      .count    ()
  );

  // W beats follow their AW
  assign m_far_wvalid = fwd_valid && (w_credit_reg != 3'd0);
  assign fwd_ready    = m_far_wready && (w_credit_reg != 3'd0);
  assign m_far_wdata  = fwd_data;
  assign m_far_wstrb  = fwd_strb;
  assign m_far_wlast  = fwd_last;
  assign m_far_wuser  = fwd_poison;
  assign w_fire       = m_far_wvalid && m_far_wready;
  assign w_done       = w_fire && fwd_last;
  assign mon_wr_valid = w_fire && wpart_valid;
  assign mon_wr_part  = wpart;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_credit_reg <= 3'd0;
    end else begin
      w_credit_reg <= w_credit_reg + {2'd0, aw_fire} - {2'd0, w_done};
    end
  end

  // ========================================================================
  // B
  // ========================================================================
  reg [QUEUE_CNT_W+1:0] b_pending_reg;

  assign fb_valid = in_bvalid;
  assign fb_buf   = in_bid;
  assign fb_resp  = in_bresp;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_pending_reg <= {(QUEUE_CNT_W + 2) {1'b0}};
    end else begin
      b_pending_reg <= b_pending_reg + {{(QUEUE_CNT_W+1){1'b0}}, wq_pop}
                             - {{(QUEUE_CNT_W+1){1'b0}}, in_bvalid};
    end
  end

  // ========================================================================
  // Status
  // ========================================================================
  reg [QUEUE_CNT_W+3:0] r_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_pending_reg <= {(QUEUE_CNT_W + 4) {1'b0}};
    end else begin
      r_pending_reg <= r_pending_reg + {{(QUEUE_CNT_W+3){1'b0}}, rq_pop}
                             - {{(QUEUE_CNT_W+3){1'b0}}, r_fire && in_rlast};
    end
  end

  assign idle = !rq_valid && !wq_valid && !ar_valid_reg && !aw_valid_reg
                  && (b_pending_reg == 0) && (r_pending_reg == 0);

endmodule
