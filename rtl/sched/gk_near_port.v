// ============================================================================
// gk_near_port.v : one near-memory AXI port with read/write ordering
// ============================================================================
`include "gk_defs.vh"

module gk_near_port #(
    parameter IN_BANKS = 2,
    parameter SET_W    = `GK_SET_W,
    parameter WAY_W    = `GK_WAY_W,
    parameter NEAR_AW  = `GK_NEAR_AW,
    parameter R_DEPTH  = 2,
    parameter R_PTR_W  = 1
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Read hits from the banks served by this port
    // ------------------------------------------------------------------------
    input  wire [               IN_BANKS-1:0] hit_valid,
    input  wire [         IN_BANKS*SET_W-1:0] hit_set,
    input  wire [         IN_BANKS*WAY_W-1:0] hit_way,
    input  wire [     IN_BANKS*`GK_SUB_W-1:0] hit_sub,
    input  wire [    IN_BANKS*`GK_BEAT_W-1:0] hit_beat_first,
    input  wire [    IN_BANKS*`GK_BEAT_W-1:0] hit_beat_last,
    input  wire [             IN_BANKS*2-1:0] hit_port,
    input  wire [IN_BANKS*`GK_PORT_TAG_W-1:0] hit_tag,
    output wire [               IN_BANKS-1:0] hit_credit,

    // ------------------------------------------------------------------------
    // Fill engine read-outs and writes
    // ------------------------------------------------------------------------
    input  wire                      ro_valid,
    output wire                      ro_ready,
    input  wire [       NEAR_AW-1:0] ro_addr,
    input  wire [`GK_FILL_BUF_W-1:0] ro_buf,
    input  wire                      wr_valid,
    output wire                      wr_ready,
    input  wire [       NEAR_AW-1:0] wr_addr,
    input  wire [`GK_FILL_BUF_W-1:0] wr_buf,
    input  wire [    `GK_BEAT_W-1:0] wr_beat_first,
    input  wire [    `GK_BEAT_W-1:0] wr_beat_last,
    input  wire                      wd_valid,
    output wire                      wd_ready,
    input  wire [ `GK_MP_DATA_W-1:0] wd_data,
    input  wire [ `GK_MP_STRB_W-1:0] wd_strb,
    input  wire                      wd_last,
    output wire                      wb_valid,
    output wire [`GK_FILL_BUF_W-1:0] wb_buf,
    output wire [               1:0] wb_resp,

    // ------------------------------------------------------------------------
    // Decoded read data
    // ------------------------------------------------------------------------
    output wire                      r_valid,
    input  wire                      r_ready,
    output wire                      r_readout,
    output wire [               1:0] r_port,
    output wire [`GK_PORT_TAG_W-1:0] r_tag,
    output wire [`GK_FILL_BUF_W-1:0] r_buf,
    output wire [    `GK_BEAT_W-1:0] r_beat,
    output wire [ `GK_MP_DATA_W-1:0] r_data,
    output wire [               1:0] r_resp,
    input  wire [               2:0] r_want,
    output wire [               4:0] r_held,
    output wire [               2:0] r_oldest,

    // ------------------------------------------------------------------------
    // AXI4 master
    // ------------------------------------------------------------------------
    output wire                     m_awvalid,
    input  wire                     m_awready,
    output wire [`GK_NEAR_ID_W-1:0] m_awid,
    output wire [      NEAR_AW-1:0] m_awaddr,
    output wire [              7:0] m_awlen,
    output wire [              2:0] m_awsize,
    output wire [              1:0] m_awburst,
    output wire                     m_wvalid,
    input  wire                     m_wready,
    output wire [`GK_MP_DATA_W-1:0] m_wdata,
    output wire [`GK_MP_STRB_W-1:0] m_wstrb,
    output wire                     m_wlast,
    input  wire                     m_bvalid,
    output wire                     m_bready,
    input  wire [`GK_NEAR_ID_W-1:0] m_bid,
    input  wire [              1:0] m_bresp,
    output wire                     m_arvalid,
    input  wire                     m_arready,
    output wire [`GK_NEAR_ID_W-1:0] m_arid,
    output wire [      NEAR_AW-1:0] m_araddr,
    output wire [              7:0] m_arlen,
    output wire [              2:0] m_arsize,
    output wire [              1:0] m_arburst,
    input  wire                     m_rvalid,
    output wire                     m_rready,
    input  wire [`GK_NEAR_ID_W-1:0] m_rid,
    input  wire [`GK_MP_DATA_W-1:0] m_rdata,
    input  wire [              1:0] m_rresp,
    input  wire                     m_rlast,

    output wire idle
);

  // ========================================================================
  // Constants
  // ========================================================================
  localparam SEQ_W = `GK_NEAR_ID_W;
  localparam SEQS = 1 << SEQ_W;
  localparam SEQ_LIMIT = SEQS - 64;
  localparam HIT_DEPTH = `GK_NR_CREDITS;
  localparam HIT_PTR_W = 3;
  localparam RO_DEPTH = 4;
  localparam RO_PTR_W = 2;
  localparam WR_DEPTH = 4;
  localparam WR_PTR_W = 2;
  localparam SOURCES = IN_BANKS + 1;
  localparam SRC_W = (SOURCES > 4) ? 3 : 2;
  localparam HIT_W = SET_W + WAY_W + `GK_SUB_W + 2 * `GK_BEAT_W + 2 + `GK_PORT_TAG_W;
  localparam HITQ_W = HIT_W + `GK_NEAR_ID_W;
  localparam AXSIZE_64 = 3'd6;
  localparam INFO_W = 1 + 2 + `GK_PORT_TAG_W + `GK_FILL_BUF_W + `GK_BEAT_W;
  localparam DEST_W = 3;
  localparam DEST_CODES = 5;
  localparam [DEST_W-1:0] READOUT_DEST = 3'd4;

  genvar source;
  integer index;

  // ========================================================================
  // Boundary registers on R and B
  // ========================================================================
  // Each R and B input bit loads one flop, to keep hold repair at layout
  // small. The slices refuse responses while the port is in reset.
  localparam RS_W = `GK_NEAR_ID_W + `GK_MP_DATA_W + 2 + 1;
  localparam BS_W = `GK_FILL_BUF_W + 2;

  wire                      in_rvalid;
  wire                      in_rready;
  wire [ `GK_NEAR_ID_W-1:0] in_rid;
  wire [ `GK_MP_DATA_W-1:0] in_rdata;
  wire [               1:0] in_rresp;
  wire                      in_rlast;
  wire                      in_bvalid;
  wire [`GK_FILL_BUF_W-1:0] in_bid;
  wire [               1:0] in_bresp;

  gk_reg_slice #(
      .WIDTH(RS_W)
  ) u_r_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (m_rvalid),
      .in_ready    (m_rready),
      .in_data     ({m_rid, m_rdata, m_rresp, m_rlast}),
      .out_valid   (in_rvalid),
      .out_ready   (in_rready),
      .out_data    ({in_rid, in_rdata, in_rresp, in_rlast}),
      .second_valid(),
      .second_data ()
  );

  gk_reg_slice #(
      .WIDTH(BS_W)
  ) u_b_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (m_bvalid),
      .in_ready    (m_bready),
      .in_data     ({m_bid[`GK_FILL_BUF_W-1:0], m_bresp}),
      .out_valid   (in_bvalid),
      .out_ready   (1'b1),
      .out_data    ({in_bid, in_bresp}),
      .second_valid(),
      .second_data ()
  );

  // ========================================================================
  // Sequence numbers
  // ========================================================================
  // Reads are numbered in the order they enter; same-cycle arrivals take
  // consecutive numbers, hits first in bank order, then the read-out.
  reg  [SEQ_W-1:0] seq_in_reg;
  reg  [SEQ_W-1:0] seq_head_reg;
  reg  [ SEQS-1:0] seq_done_reg;
  reg  [SEQ_W-1:0] hit_seq      [0:IN_BANKS-1];
  reg  [SEQ_W-1:0] ro_seq;
  reg  [SEQ_W-1:0] seq_in_next;
  wire             ro_push;
  wire [SEQ_W-1:0] seq_pending;

  assign seq_pending = seq_in_reg - seq_head_reg;

  always @(*) begin
    seq_in_next = seq_in_reg;
    for (index = 0; index < IN_BANKS; index = index + 1) begin
      hit_seq[index] = seq_in_next;
      if (hit_valid[index]) begin
        seq_in_next = seq_in_next + 1'b1;
      end
    end
    ro_seq = seq_in_next;
    if (ro_push) begin
      seq_in_next = seq_in_next + 1'b1;
    end
  end

  // ========================================================================
  // Read hit queues, one per bank, with fall-through
  // ========================================================================
  wire [      IN_BANKS-1:0] hq_valid;
  wire [IN_BANKS*HIT_W-1:0] hq_data;
  wire [IN_BANKS*SEQ_W-1:0] hq_seq;
  wire [      IN_BANKS-1:0] hq_pop;

  generate
    for (source = 0; source < IN_BANKS; source = source + 1) begin : g_hitq
      reg  [   HITQ_W-1:0] mem_reg    [0:HIT_DEPTH-1];
      reg  [HIT_PTR_W-1:0] rd_ptr_reg;
      reg  [HIT_PTR_W-1:0] wr_ptr_reg;
      reg  [  HIT_PTR_W:0] count_reg;
      wire [   HITQ_W-1:0] in_word;
      wire                 empty;
      wire                 push;

      assign in_word = {
        hit_seq[source],
        hit_set[source*SET_W+:SET_W],
        hit_way[source*WAY_W+:WAY_W],
        hit_sub[source*`GK_SUB_W+:`GK_SUB_W],
        hit_beat_first[source*`GK_BEAT_W+:`GK_BEAT_W],
        hit_beat_last[source*`GK_BEAT_W+:`GK_BEAT_W],
        hit_port[source*2+:2],
        hit_tag[source*`GK_PORT_TAG_W+:`GK_PORT_TAG_W]
      };
      assign empty = (count_reg == 0);

      // An arriving request bypasses an empty queue, so a hit reaches AR in one cycle
      assign push = hit_valid[source] && !(empty && hq_pop[source]);

      assign hq_valid[source] = !empty || hit_valid[source];
      assign {hq_seq[source*SEQ_W +: SEQ_W],
                    hq_data[source*HIT_W +: HIT_W]}   = empty ? in_word : mem_reg[rd_ptr_reg];
      assign hit_credit[source] = hq_pop[source];

      always @(posedge clk) begin
        if (push) begin
          mem_reg[wr_ptr_reg] <= in_word;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          rd_ptr_reg <= {HIT_PTR_W{1'b0}};
          wr_ptr_reg <= {HIT_PTR_W{1'b0}};
          count_reg  <= {(HIT_PTR_W + 1) {1'b0}};
        end else begin
          if (push) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (hq_pop[source] && !empty) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          count_reg <= count_reg + {{HIT_PTR_W{1'b0}}, push}
                                 - {{HIT_PTR_W{1'b0}}, hq_pop[source] && !empty};
        end
      end
    end
  endgenerate

  // ========================================================================
  // Read-out queue
  // ========================================================================
  reg  [       NEAR_AW-1:0] ro_addr_mem  [0:RO_DEPTH-1];
  reg  [`GK_FILL_BUF_W-1:0] ro_buf_mem   [0:RO_DEPTH-1];
  reg  [         SEQ_W-1:0] ro_seq_mem   [0:RO_DEPTH-1];
  reg  [      RO_PTR_W-1:0] ro_rd_reg;
  reg  [      RO_PTR_W-1:0] ro_wr_reg;
  reg  [        RO_PTR_W:0] ro_count_reg;
  wire                      roq_valid;
  wire                      roq_pop;

  assign ro_ready  = (ro_count_reg < RO_DEPTH);
  assign ro_push   = ro_valid && ro_ready;
  assign roq_valid = (ro_count_reg != 0);

  always @(posedge clk) begin
    if (ro_push) begin
      ro_addr_mem[ro_wr_reg] <= ro_addr;
      ro_buf_mem[ro_wr_reg]  <= ro_buf;
      ro_seq_mem[ro_wr_reg]  <= ro_seq;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ro_rd_reg    <= {RO_PTR_W{1'b0}};
      ro_wr_reg    <= {RO_PTR_W{1'b0}};
      ro_count_reg <= {(RO_PTR_W+1){1'b0}};
    end else begin
      if (ro_push) begin
        ro_wr_reg <= ro_wr_reg + 1'b1;
      end
      if (roq_pop) begin
        ro_rd_reg <= ro_rd_reg + 1'b1;
      end
      ro_count_reg <= ro_count_reg + {{RO_PTR_W{1'b0}}, ro_push} - {{RO_PTR_W{1'b0}}, roq_pop};
    end
  end

  // ========================================================================
  // AR arbitration and register
  // ========================================================================
  reg                ar_valid_reg;
  reg  [  SEQ_W-1:0] ar_id_reg;
  reg  [NEAR_AW-1:0] ar_addr_reg;
  reg  [        7:0] ar_len_reg;
  wire               ar_load;
  wire [SOURCES-1:0] ar_req;
  wire [SOURCES-1:0] ar_grant;
  wire [  SRC_W-1:0] ar_grant_idx;
  reg  [NEAR_AW-1:0] src_addr     [0:SOURCES-1];
  reg  [        7:0] src_len      [0:SOURCES-1];
  reg  [  SEQ_W-1:0] src_seq      [0:SOURCES-1];
  reg  [ INFO_W-1:0] src_info     [0:SOURCES-1];

  // Reads stop entering the port before the sequence window wraps
  assign ar_load = !ar_valid_reg || m_arready;
  assign ar_req  = {roq_valid, hq_valid} & {SOURCES{ar_load && (seq_pending < SEQ_LIMIT)}};

  always @(*) begin
    for (index = 0; index < IN_BANKS; index = index + 1) begin
      src_addr[index] = {hq_data[index*HIT_W+HIT_W-1-:SET_W+WAY_W+`GK_SUB_W+`GK_BEAT_W], 6'd0};
      src_len[index] = {
        6'd0,
        hq_data[index*HIT_W + 2 + `GK_PORT_TAG_W +: `GK_BEAT_W]
                                     - hq_data[index*HIT_W + 2 + `GK_PORT_TAG_W + `GK_BEAT_W +: `GK_BEAT_W]
      };
      src_seq[index] = hq_seq[index*SEQ_W+:SEQ_W];
      src_info[index] = {
        1'b0,
        hq_data[index*HIT_W+`GK_PORT_TAG_W+:2],
        hq_data[index*HIT_W+:`GK_PORT_TAG_W],
        {`GK_FILL_BUF_W{1'b0}},
        hq_data[index*HIT_W+2+`GK_PORT_TAG_W+`GK_BEAT_W+:`GK_BEAT_W]
      };
    end
    src_addr[IN_BANKS] = ro_addr_mem[ro_rd_reg];
    src_len[IN_BANKS]  = 8'd3;
    src_seq[IN_BANKS]  = ro_seq_mem[ro_rd_reg];
    src_info[IN_BANKS] = {1'b1, 2'd0, {`GK_PORT_TAG_W{1'b0}}, ro_buf_mem[ro_rd_reg], 2'd0};
  end

  gk_rr_arb #(
      .N    (SOURCES),
      .IDX_W(SRC_W)
  ) u_ar_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ar_req),
      .advance  (|ar_req),
      .grant    (ar_grant),
      .grant_idx(ar_grant_idx)
  );

  assign hq_pop  = ar_grant[IN_BANKS-1:0];
  assign roq_pop = ar_grant[IN_BANKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= |ar_req;
    end
  end

  always @(posedge clk) begin
    if (ar_load && |ar_req) begin
      ar_id_reg   <= src_seq[ar_grant_idx];
      ar_addr_reg <= src_addr[ar_grant_idx];
      ar_len_reg  <= src_len[ar_grant_idx];
    end
  end

  assign m_arvalid = ar_valid_reg;
  assign m_arid    = ar_id_reg;
  assign m_araddr  = ar_addr_reg;
  assign m_arlen   = ar_len_reg;
  assign m_arsize  = AXSIZE_64;
  assign m_arburst = `GK_BURST_INCR;

  // ========================================================================
  // Read routing table, indexed by sequence number
  // ========================================================================
  // An entry is written when its read enters the AR register and read when
  // a beat of the read is taken, so it is settled before any beat returns.
  wire                  route_write;
  wire                  r_take;
  wire [    INFO_W-1:0] rinfo;
  reg  [`GK_BEAT_W-1:0] beat_mem    [0:SEQS-1];

  assign route_write = ar_load && |ar_req;

  gk_ram_1r1w #(
      .WIDTH (INFO_W),
      .DEPTH (SEQS),
      .ADDR_W(SEQ_W)
  ) u_route (
      .clk  (clk),
      .re   (r_take),
      .raddr(in_rid),
      .rdata(rinfo),
      .we   (route_write),
      .waddr(src_seq[ar_grant_idx]),
      .wdata(src_info[ar_grant_idx])
  );

  // ========================================================================
  // R intake
  // ========================================================================
  // A taken beat's data goes straight into a free return buffer entry. The
  // entry becomes valid a cycle later with its routing entry, so a beat is
  // taken only while the buffer has room for it and for the beat still
  // waiting for its route.
  wire [   R_PTR_W-1:0] rb_free_idx;
  reg                   rs_valid_reg;
  reg  [   R_PTR_W-1:0] rs_index_reg;
  reg  [           1:0] rs_resp_reg;
  reg  [`GK_BEAT_W-1:0] rs_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_valid_reg <= 1'b0;
    end else begin
      rs_valid_reg <= r_take;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      rs_index_reg <= rb_free_idx;
      rs_resp_reg  <= in_rresp;
      rs_count_reg <= beat_mem[in_rid];
    end
  end

  // ========================================================================
  // Return buffer
  // ========================================================================
  // Beats leave out of order across destinations and oldest first within
  // one, so a beat whose slave port is taken by the other near port does
  // not hold up the beats behind it. The scheduler names the destination.
  localparam SIDE_W = `GK_PORT_TAG_W + `GK_FILL_BUF_W + `GK_BEAT_W + 2;

  reg  [      R_DEPTH-1:0] rb_valid_reg;
  reg  [      R_DEPTH-1:0] rb_readout_reg;
  reg  [              1:0] rb_port_reg    [0:R_DEPTH-1];
  reg  [      R_DEPTH-1:0] rb_older_reg   [0:R_DEPTH-1];
  reg  [`GK_MP_DATA_W-1:0] rb_data_mem    [0:R_DEPTH-1];
  reg  [       SIDE_W-1:0] rb_side_mem    [0:R_DEPTH-1];
  wire                     r_push;
  wire                     r_pop;
  wire [   `GK_BEAT_W-1:0] rbeat;
  wire [      R_DEPTH-1:0] rb_waiting;
  wire [      R_PTR_W-1:0] rb_pick_idx;
  reg  [        R_PTR_W:0] rb_free_count;
  reg  [      R_DEPTH-1:0] rb_match;
  reg  [      R_DEPTH-1:0] rb_pick;
  reg  [      R_DEPTH-1:0] rb_oldest;
  reg  [   DEST_CODES-1:0] held_mask;
  reg  [       DEST_W-1:0] oldest_dest;

  function automatic [DEST_W-1:0] dest_code;
    input readout;
    input [1:0] port;
    begin
      dest_code = readout ? READOUT_DEST : {1'b0, port};
    end
  endfunction

  always @(*) begin
    rb_free_count = {(R_PTR_W + 1) {1'b0}};
    for (index = 0; index < R_DEPTH; index = index + 1) begin
      rb_free_count = rb_free_count + {{R_PTR_W{1'b0}}, !rb_valid_reg[index]};
    end
  end

  assign in_rready = (rb_free_count > {{R_PTR_W{1'b0}}, rs_valid_reg});
  assign r_take    = in_rvalid && in_rready;
  assign r_push   = rs_valid_reg;
  assign rbeat    = rinfo[`GK_BEAT_W-1:0] + rs_count_reg;

  assign rb_waiting = {{(R_DEPTH - 1) {1'b0}}, rs_valid_reg} << rs_index_reg;

  gk_prio_enc #(
      .N    (R_DEPTH),
      .IDX_W(R_PTR_W)
  ) u_rb_free (
      .in   (~rb_valid_reg & ~rb_waiting),
      .valid(),
      .idx  (rb_free_idx)
  );

  // Held destinations and the oldest entry's, from registers only. The pick
  // below is kept apart because the wanted destination is made from these.
  always @(*) begin
    held_mask   = {DEST_CODES{1'b0}};
    oldest_dest = {DEST_W{1'b0}};
    for (index = 0; index < R_DEPTH; index = index + 1) begin
      rb_oldest[index] = rb_valid_reg[index] && !(|(rb_valid_reg & rb_older_reg[index]));
      if (rb_valid_reg[index]) begin
        held_mask = held_mask | ({{(DEST_CODES - 1) {1'b0}}, 1'b1} <<
                                 dest_code(rb_readout_reg[index], rb_port_reg[index]));
      end
      if (rb_oldest[index]) begin
        oldest_dest = dest_code(rb_readout_reg[index], rb_port_reg[index]);
      end
    end
  end

  // Oldest entry for the wanted destination
  always @(*) begin
    for (index = 0; index < R_DEPTH; index = index + 1) begin
      rb_match[index] = rb_valid_reg[index] &&
          (dest_code(rb_readout_reg[index], rb_port_reg[index]) == r_want);
    end
    for (index = 0; index < R_DEPTH; index = index + 1) begin
      rb_pick[index] = rb_match[index] && !(|(rb_match & rb_older_reg[index]));
    end
  end

  gk_prio_enc #(
      .N    (R_DEPTH),
      .IDX_W(R_PTR_W)
  ) u_rb_pick (
      .in   (rb_pick),
      .valid(),
      .idx  (rb_pick_idx)
  );

  assign r_held   = held_mask;
  assign r_oldest = oldest_dest;

  always @(posedge clk) begin
    if (r_take) begin
      rb_data_mem[rb_free_idx] <= in_rdata;
    end
  end

  always @(posedge clk) begin
    if (r_push) begin
      rb_side_mem[rs_index_reg]    <= {rinfo[INFO_W-4:`GK_BEAT_W], rbeat, rs_resp_reg};
      rb_port_reg[rs_index_reg]    <= rinfo[INFO_W-2:INFO_W-3];
      rb_readout_reg[rs_index_reg] <= rinfo[INFO_W-1];
    end
  end

  // Row k of the age matrix marks the entries older than entry k
  always @(posedge clk) begin
    if (!rst_n) begin
      rb_valid_reg <= {R_DEPTH{1'b0}};
      for (index = 0; index < R_DEPTH; index = index + 1) begin
        rb_older_reg[index] <= {R_DEPTH{1'b0}};
      end
    end else begin
      if (r_pop) begin
        rb_valid_reg[rb_pick_idx] <= 1'b0;
      end
      if (r_push) begin
        rb_valid_reg[rs_index_reg] <= 1'b1;
        for (index = 0; index < R_DEPTH; index = index + 1) begin
          rb_older_reg[index][rs_index_reg] <= 1'b0;
        end
        rb_older_reg[rs_index_reg] <= rb_valid_reg;
      end
    end
  end

  // The pick is one-hot, so the data leaves through an AND-OR of the
  // entries rather than a mux tree on the encoded index
  reg [`GK_MP_DATA_W-1:0] rb_data_pick;

  always @(*) begin
    rb_data_pick = {`GK_MP_DATA_W{1'b0}};
    for (index = 0; index < R_DEPTH; index = index + 1) begin
      rb_data_pick = rb_data_pick | ({`GK_MP_DATA_W{rb_pick[index]}} & rb_data_mem[index]);
    end
  end

  assign r_data                         = rb_data_pick;
  assign r_valid                        = |rb_pick;
  assign r_pop                          = r_valid && r_ready;
  assign r_readout                      = rb_readout_reg[rb_pick_idx];
  assign r_port                         = rb_port_reg[rb_pick_idx];
  assign {r_tag, r_buf, r_beat, r_resp} = rb_side_mem[rb_pick_idx];

  // Beat counters per read, and the returned-read bitmap behind the head pointer
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < SEQS; index = index + 1) begin
        beat_mem[index] <= {`GK_BEAT_W{1'b0}};
      end
    end else if (r_take) begin
      beat_mem[in_rid] <= in_rlast ? {`GK_BEAT_W{1'b0}} : beat_mem[in_rid] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_in_reg   <= {SEQ_W{1'b0}};
      seq_head_reg <= {SEQ_W{1'b0}};
      seq_done_reg <= {SEQS{1'b0}};
    end else begin
      seq_in_reg <= seq_in_next;
      if (r_take && in_rlast) begin
        seq_done_reg[in_rid] <= 1'b1;
      end
      if (seq_pending != 0 && seq_done_reg[seq_head_reg]) begin
        seq_done_reg[seq_head_reg] <= 1'b0;
        seq_head_reg               <= seq_head_reg + 1'b1;
      end
    end
  end

  // ========================================================================
  // Write queue with per-entry read ordering
  // ========================================================================
  // A write may issue once the head pointer has reached the sequence number
  // taken at its entry, meaning every earlier read has returned all its data.
  reg  [       NEAR_AW-1:0] wq_addr_mem  [0:WR_DEPTH-1];
  reg  [`GK_FILL_BUF_W-1:0] wq_buf_mem   [0:WR_DEPTH-1];
  reg  [               7:0] wq_len_mem   [0:WR_DEPTH-1];
  reg  [         SEQ_W-1:0] wq_seq_mem   [0:WR_DEPTH-1];
  reg  [      WR_DEPTH-1:0] wq_clear_reg;
  reg  [      WR_DEPTH-1:0] wq_used_reg;
  reg  [      WR_PTR_W-1:0] wq_rd_reg;
  reg  [      WR_PTR_W-1:0] wq_wr_reg;
  wire                      wq_push;
  wire                      wq_pop;
  wire [         SEQ_W-1:0] wr_seq;

  assign wr_seq   = seq_in_next;
  assign wr_ready = !wq_used_reg[wq_wr_reg];
  assign wq_push  = wr_valid && wr_ready;

  always @(posedge clk) begin
    if (wq_push) begin
      wq_addr_mem[wq_wr_reg] <= wr_addr;
      wq_buf_mem[wq_wr_reg]  <= wr_buf;
      wq_len_mem[wq_wr_reg]  <= {6'd0, wr_beat_last - wr_beat_first};
      wq_seq_mem[wq_wr_reg]  <= wr_seq;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_used_reg  <= {WR_DEPTH{1'b0}};
      wq_clear_reg <= {WR_DEPTH{1'b0}};
      wq_rd_reg    <= {WR_PTR_W{1'b0}};
      wq_wr_reg    <= {WR_PTR_W{1'b0}};
    end else begin
      for (index = 0; index < WR_DEPTH; index = index + 1) begin
        if (wq_used_reg[index] && seq_head_reg == wq_seq_mem[index]) begin
          wq_clear_reg[index] <= 1'b1;
        end
      end
      if (wq_push) begin
        wq_used_reg[wq_wr_reg]  <= 1'b1;
        wq_clear_reg[wq_wr_reg] <= (seq_head_reg == wr_seq) && (seq_in_reg == wr_seq);
        wq_wr_reg               <= wq_wr_reg + 1'b1;
      end
      if (wq_pop) begin
        wq_used_reg[wq_rd_reg]  <= 1'b0;
        wq_clear_reg[wq_rd_reg] <= 1'b0;
        wq_rd_reg               <= wq_rd_reg + 1'b1;
      end
    end
  end

  // ========================================================================
  // AW register and W gating
  // ========================================================================
  reg                       aw_valid_reg;
  reg  [`GK_FILL_BUF_W-1:0] aw_id_reg;
  reg  [       NEAR_AW-1:0] aw_addr_reg;
  reg  [               7:0] aw_len_reg;
  reg  [      WR_PTR_W+1:0] w_credit_reg;
  reg  [      WR_PTR_W+1:0] b_pending_reg;
  wire                      aw_load;
  wire                      aw_fire;
  wire                      w_burst_done;

  assign aw_load = !aw_valid_reg || m_awready;
  assign wq_pop  = aw_load && wq_used_reg[wq_rd_reg] && wq_clear_reg[wq_rd_reg];
  assign aw_fire = m_awvalid && m_awready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_load) begin
      aw_valid_reg <= wq_pop;
    end
  end

  always @(posedge clk) begin
    if (wq_pop) begin
      aw_id_reg   <= wq_buf_mem[wq_rd_reg];
      aw_addr_reg <= wq_addr_mem[wq_rd_reg];
      aw_len_reg  <= wq_len_mem[wq_rd_reg];
    end
  end

  assign m_awvalid    = aw_valid_reg;
  assign m_awid       = {{(`GK_NEAR_ID_W - `GK_FILL_BUF_W) {1'b0}}, aw_id_reg};
  assign m_awaddr     = aw_addr_reg;
  assign m_awlen      = aw_len_reg;
  assign m_awsize     = AXSIZE_64;
  assign m_awburst    = `GK_BURST_INCR;

  // W beats follow their AW, so a burst's data never leads its address
  assign m_wvalid     = wd_valid && (w_credit_reg != 0);
  assign wd_ready     = m_wready && (w_credit_reg != 0);
  assign m_wdata      = wd_data;
  assign m_wstrb      = wd_strb;
  assign m_wlast      = wd_last;
  assign w_burst_done = m_wvalid && m_wready && wd_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_credit_reg  <= {(WR_PTR_W + 2) {1'b0}};
      b_pending_reg <= {(WR_PTR_W + 2) {1'b0}};
    end else begin
      w_credit_reg  <= w_credit_reg + {{(WR_PTR_W+1){1'b0}}, aw_fire}
                             - {{(WR_PTR_W+1){1'b0}}, w_burst_done};
      b_pending_reg <= b_pending_reg + {{(WR_PTR_W+1){1'b0}}, wq_pop}
                             - {{(WR_PTR_W+1){1'b0}}, in_bvalid};
    end
  end

  // ========================================================================
  // B
  // ========================================================================
  assign wb_valid = in_bvalid;
  assign wb_buf = in_bid;
  assign wb_resp = in_bresp;

  assign idle = (seq_pending == 0) && !(|hq_valid) && !roq_valid && !(|wq_used_reg)
                  && !aw_valid_reg && (b_pending_reg == 0) && !ar_valid_reg && !rs_valid_reg && !(|rb_valid_reg);

endmodule
