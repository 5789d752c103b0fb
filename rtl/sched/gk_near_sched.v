// ============================================================================
// gk_near_sched.v : near-memory AXI issue, ordering and response routing
// ============================================================================
`include "gk_defs.vh"

module gk_near_sched #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter NUM_NP  = `GK_NUM_NP,
    parameter BANKS   = `GK_BANKS,
    parameter SET_W   = `GK_SET_W,
    parameter WAY_W   = `GK_WAY_W,
    parameter NEAR_AW = `GK_NEAR_AW
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Read hits from the tag banks (T6)
    // ------------------------------------------------------------------------
    input  wire [               BANKS-1:0] nr_valid,
    input  wire [         BANKS*SET_W-1:0] nr_set,
    input  wire [         BANKS*WAY_W-1:0] nr_way,
    input  wire [     BANKS*`GK_SUB_W-1:0] nr_sub,
    input  wire [    BANKS*`GK_BEAT_W-1:0] nr_beat_first,
    input  wire [    BANKS*`GK_BEAT_W-1:0] nr_beat_last,
    input  wire [             BANKS*2-1:0] nr_port,
    input  wire [BANKS*`GK_PORT_TAG_W-1:0] nr_tag,
    output wire [               BANKS-1:0] nr_credit,

    // ------------------------------------------------------------------------
    // Read data to the slave ports
    // ------------------------------------------------------------------------
    output wire [               NUM_SP-1:0] rd_valid,
    input  wire [               NUM_SP-1:0] rd_ready,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] rd_tag,
    output wire [    NUM_SP*`GK_BEAT_W-1:0] rd_beat,
    output wire [ NUM_SP*`GK_MP_DATA_W-1:0] rd_data,
    output wire [               NUM_SP-1:0] rd_poison,
    output wire [             NUM_SP*2-1:0] rd_resp,

    // ------------------------------------------------------------------------
    // Fill engine writes, read-outs and their responses
    // ------------------------------------------------------------------------
    input  wire                             nw_valid,
    output wire                             nw_ready,
    input  wire [              NEAR_AW-1:0] nw_addr,
    input  wire [       `GK_FILL_BUF_W-1:0] nw_buf,
    input  wire [           `GK_BEAT_W-1:0] nw_beat_first,
    input  wire [           `GK_BEAT_W-1:0] nw_beat_last,
    input  wire [               NUM_NP-1:0] nwd_valid,
    output wire [               NUM_NP-1:0] nwd_ready,
    input  wire [ NUM_NP*`GK_MP_DATA_W-1:0] nwd_data,
    input  wire [ NUM_NP*`GK_MP_STRB_W-1:0] nwd_strb,
    input  wire [               NUM_NP-1:0] nwd_last,
    output wire [               NUM_NP-1:0] nb_valid,
    output wire [NUM_NP*`GK_FILL_BUF_W-1:0] nb_buf,
    output wire [             NUM_NP*2-1:0] nb_resp,
    input  wire                             nrd_valid,
    output wire                             nrd_ready,
    input  wire [              NEAR_AW-1:0] nrd_addr,
    input  wire [       `GK_FILL_BUF_W-1:0] nrd_buf,
    output wire [               NUM_NP-1:0] nrr_valid,
    input  wire [               NUM_NP-1:0] nrr_ready,
    output wire [NUM_NP*`GK_FILL_BUF_W-1:0] nrr_buf,
    output wire [    NUM_NP*`GK_BEAT_W-1:0] nrr_beat,
    output wire [ NUM_NP*`GK_MP_DATA_W-1:0] nrr_data,
    output wire [             NUM_NP*2-1:0] nrr_resp,

    // ------------------------------------------------------------------------
    // Near-memory AXI4 masters
    // ------------------------------------------------------------------------
    output wire [              NUM_NP-1:0] m_near_awvalid,
    input  wire [              NUM_NP-1:0] m_near_awready,
    output wire [NUM_NP*`GK_NEAR_ID_W-1:0] m_near_awid,
    output wire [      NUM_NP*NEAR_AW-1:0] m_near_awaddr,
    output wire [            NUM_NP*8-1:0] m_near_awlen,
    output wire [            NUM_NP*3-1:0] m_near_awsize,
    output wire [            NUM_NP*2-1:0] m_near_awburst,
    output wire [              NUM_NP-1:0] m_near_wvalid,
    input  wire [              NUM_NP-1:0] m_near_wready,
    output wire [NUM_NP*`GK_MP_DATA_W-1:0] m_near_wdata,
    output wire [NUM_NP*`GK_MP_STRB_W-1:0] m_near_wstrb,
    output wire [              NUM_NP-1:0] m_near_wlast,
    input  wire [              NUM_NP-1:0] m_near_bvalid,
    output wire [              NUM_NP-1:0] m_near_bready,
    input  wire [NUM_NP*`GK_NEAR_ID_W-1:0] m_near_bid,
    input  wire [            NUM_NP*2-1:0] m_near_bresp,
    output wire [              NUM_NP-1:0] m_near_arvalid,
    input  wire [              NUM_NP-1:0] m_near_arready,
    output wire [NUM_NP*`GK_NEAR_ID_W-1:0] m_near_arid,
    output wire [      NUM_NP*NEAR_AW-1:0] m_near_araddr,
    output wire [            NUM_NP*8-1:0] m_near_arlen,
    output wire [            NUM_NP*3-1:0] m_near_arsize,
    output wire [            NUM_NP*2-1:0] m_near_arburst,
    input  wire [              NUM_NP-1:0] m_near_rvalid,
    output wire [              NUM_NP-1:0] m_near_rready,
    input  wire [NUM_NP*`GK_NEAR_ID_W-1:0] m_near_rid,
    input  wire [NUM_NP*`GK_MP_DATA_W-1:0] m_near_rdata,
    input  wire [            NUM_NP*2-1:0] m_near_rresp,
    input  wire [              NUM_NP-1:0] m_near_rlast,

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    output wire idle
);

  // ========================================================================
  // Port mapping
  // ========================================================================
  // With two near ports, set[0] (the low bit of the bank number) selects the
  // port; with one, every bank uses port 0.
  localparam IN_BANKS = BANKS / NUM_NP;
  localparam NP_BIT = 12 + WAY_W;

  // A port needs four return buffer entries to take a beat every cycle
  // while another waits for its route and a third for a busy slave port
  localparam R_DEPTH = 4;
  localparam R_PTR_W = 2;

  genvar np;
  genvar slot;
  integer                             index;

  wire    [               NUM_NP-1:0] r_valid;
  wire    [               NUM_NP-1:0] r_ready;
  wire    [               NUM_NP-1:0] r_readout;
  wire    [             NUM_NP*2-1:0] r_port;
  wire    [NUM_NP*`GK_PORT_TAG_W-1:0] r_tag;
  wire    [NUM_NP*`GK_FILL_BUF_W-1:0] r_buf;
  wire    [    NUM_NP*`GK_BEAT_W-1:0] r_beat;
  wire    [ NUM_NP*`GK_MP_DATA_W-1:0] r_data;
  wire    [             NUM_NP*2-1:0] r_resp;
  wire    [               NUM_NP-1:0] ro_ready_np;
  wire    [               NUM_NP-1:0] wr_ready_np;
  wire    [               NUM_NP-1:0] port_idle;
  wire    [               NUM_NP-1:0] ro_sel;
  wire    [               NUM_NP-1:0] wr_sel;
  reg     [             NUM_NP*3-1:0] r_want;
  wire    [             NUM_NP*5-1:0] r_held;
  wire    [             NUM_NP*3-1:0] r_oldest;

  generate
    for (np = 0; np < NUM_NP; np = np + 1) begin : g_np
      wire [               IN_BANKS-1:0] hit_valid;
      wire [         IN_BANKS*SET_W-1:0] hit_set;
      wire [         IN_BANKS*WAY_W-1:0] hit_way;
      wire [     IN_BANKS*`GK_SUB_W-1:0] hit_sub;
      wire [    IN_BANKS*`GK_BEAT_W-1:0] hit_beat_first;
      wire [    IN_BANKS*`GK_BEAT_W-1:0] hit_beat_last;
      wire [             IN_BANKS*2-1:0] hit_port;
      wire [IN_BANKS*`GK_PORT_TAG_W-1:0] hit_tag;
      wire [               IN_BANKS-1:0] hit_credit;

      // Banks np, np + NUM_NP, ... feed this port
      for (slot = 0; slot < IN_BANKS; slot = slot + 1) begin : g_slot
        localparam B = slot * NUM_NP + np;
        assign hit_valid[slot] = nr_valid[B];
        assign hit_set[slot*SET_W+:SET_W] = nr_set[B*SET_W+:SET_W];
        assign hit_way[slot*WAY_W+:WAY_W] = nr_way[B*WAY_W+:WAY_W];
        assign hit_sub[slot*`GK_SUB_W+:`GK_SUB_W] = nr_sub[B*`GK_SUB_W+:`GK_SUB_W];
        assign hit_beat_first[slot*`GK_BEAT_W +: `GK_BEAT_W]       = nr_beat_first[B*`GK_BEAT_W +: `GK_BEAT_W];
        assign hit_beat_last[slot*`GK_BEAT_W+:`GK_BEAT_W] = nr_beat_last[B*`GK_BEAT_W+:`GK_BEAT_W];
        assign hit_port[slot*2+:2] = nr_port[B*2+:2];
        assign hit_tag[slot*`GK_PORT_TAG_W +: `GK_PORT_TAG_W]      = nr_tag[B*`GK_PORT_TAG_W +: `GK_PORT_TAG_W];
        assign nr_credit[B] = hit_credit[slot];
      end

      if (NUM_NP == 1) begin : g_one
        assign ro_sel[np] = 1'b1;
        assign wr_sel[np] = 1'b1;
      end else begin : g_two
        assign ro_sel[np] = (nrd_addr[NP_BIT] == np);
        assign wr_sel[np] = (nw_addr[NP_BIT] == np);
      end

      gk_near_port #(
          .IN_BANKS(IN_BANKS),
          .SET_W   (SET_W),
          .WAY_W   (WAY_W),
          .NEAR_AW (NEAR_AW),
          .R_DEPTH (R_DEPTH),
          .R_PTR_W (R_PTR_W)
      ) u_port (
          .clk           (clk),
          .rst_n         (rst_n),
          .hit_valid     (hit_valid),
          .hit_set       (hit_set),
          .hit_way       (hit_way),
          .hit_sub       (hit_sub),
          .hit_beat_first(hit_beat_first),
          .hit_beat_last (hit_beat_last),
          .hit_port      (hit_port),
          .hit_tag       (hit_tag),
          .hit_credit    (hit_credit),
          .ro_valid      (nrd_valid && ro_sel[np]),
          .ro_ready      (ro_ready_np[np]),
          .ro_addr       (nrd_addr),
          .ro_buf        (nrd_buf),
          .wr_valid      (nw_valid && wr_sel[np]),
          .wr_ready      (wr_ready_np[np]),
          .wr_addr       (nw_addr),
          .wr_buf        (nw_buf),
          .wr_beat_first (nw_beat_first),
          .wr_beat_last  (nw_beat_last),
          .wd_valid      (nwd_valid[np]),
          .wd_ready      (nwd_ready[np]),
          .wd_data       (nwd_data[np*`GK_MP_DATA_W+:`GK_MP_DATA_W]),
          .wd_strb       (nwd_strb[np*`GK_MP_STRB_W+:`GK_MP_STRB_W]),
          .wd_last       (nwd_last[np]),
          .wb_valid      (nb_valid[np]),
          .wb_buf        (nb_buf[np*`GK_FILL_BUF_W+:`GK_FILL_BUF_W]),
          .wb_resp       (nb_resp[np*2+:2]),
          .r_valid       (r_valid[np]),
          .r_ready       (r_ready[np]),
          .r_readout     (r_readout[np]),
          .r_port        (r_port[np*2+:2]),
          .r_tag         (r_tag[np*`GK_PORT_TAG_W+:`GK_PORT_TAG_W]),
          .r_buf         (r_buf[np*`GK_FILL_BUF_W+:`GK_FILL_BUF_W]),
          .r_beat        (r_beat[np*`GK_BEAT_W+:`GK_BEAT_W]),
          .r_data        (r_data[np*`GK_MP_DATA_W+:`GK_MP_DATA_W]),
          .r_resp        (r_resp[np*2+:2]),
          .r_want        (r_want[np*3+:3]),
          .r_held        (r_held[np*5+:5]),
          .r_oldest      (r_oldest[np*3+:3]),
          .m_awvalid     (m_near_awvalid[np]),
          .m_awready     (m_near_awready[np]),
          .m_awid        (m_near_awid[np*`GK_NEAR_ID_W+:`GK_NEAR_ID_W]),
          .m_awaddr      (m_near_awaddr[np*NEAR_AW+:NEAR_AW]),
          .m_awlen       (m_near_awlen[np*8+:8]),
          .m_awsize      (m_near_awsize[np*3+:3]),
          .m_awburst     (m_near_awburst[np*2+:2]),
          .m_wvalid      (m_near_wvalid[np]),
          .m_wready      (m_near_wready[np]),
          .m_wdata       (m_near_wdata[np*`GK_MP_DATA_W+:`GK_MP_DATA_W]),
          .m_wstrb       (m_near_wstrb[np*`GK_MP_STRB_W+:`GK_MP_STRB_W]),
          .m_wlast       (m_near_wlast[np]),
          .m_bvalid      (m_near_bvalid[np]),
          .m_bready      (m_near_bready[np]),
          .m_bid         (m_near_bid[np*`GK_NEAR_ID_W+:`GK_NEAR_ID_W]),
          .m_bresp       (m_near_bresp[np*2+:2]),
          .m_arvalid     (m_near_arvalid[np]),
          .m_arready     (m_near_arready[np]),
          .m_arid        (m_near_arid[np*`GK_NEAR_ID_W+:`GK_NEAR_ID_W]),
          .m_araddr      (m_near_araddr[np*NEAR_AW+:NEAR_AW]),
          .m_arlen       (m_near_arlen[np*8+:8]),
          .m_arsize      (m_near_arsize[np*3+:3]),
          .m_arburst     (m_near_arburst[np*2+:2]),
          .m_rvalid      (m_near_rvalid[np]),
          .m_rready      (m_near_rready[np]),
          .m_rid         (m_near_rid[np*`GK_NEAR_ID_W+:`GK_NEAR_ID_W]),
          .m_rdata       (m_near_rdata[np*`GK_MP_DATA_W+:`GK_MP_DATA_W]),
          .m_rresp       (m_near_rresp[np*2+:2]),
          .m_rlast       (m_near_rlast[np]),
          .idle          (port_idle[np])
      );

      // Read-out data goes straight back to the fill engine
      assign nrr_valid[np]                              = r_valid[np] && r_readout[np];
      assign nrr_buf[np*`GK_FILL_BUF_W+:`GK_FILL_BUF_W] = r_buf[np*`GK_FILL_BUF_W+:`GK_FILL_BUF_W];
      assign nrr_beat[np*`GK_BEAT_W+:`GK_BEAT_W]        = r_beat[np*`GK_BEAT_W+:`GK_BEAT_W];
      assign nrr_data[np*`GK_MP_DATA_W+:`GK_MP_DATA_W]  = r_data[np*`GK_MP_DATA_W+:`GK_MP_DATA_W];
      assign nrr_resp[np*2+:2]                          = r_resp[np*2+:2];
    end
  endgenerate

  assign nrd_ready = |(ro_ready_np & ro_sel);
  assign nw_ready  = |(wr_ready_np & wr_sel);

  // ========================================================================
  // Return destinations
  // ========================================================================
  // Destination codes are the slave port number, or 4 for a read-out. The
  // port chosen first alternates each cycle. It serves the destination of
  // its oldest beat unless the other port holds beats for that slave port
  // only. The second port then avoids the first one's slave port when it
  // holds a beat for any other destination.
  localparam [2:0] READOUT_DEST = 3'd4;

  function automatic [4:0] dest_bit;
    input [2:0] code;
    begin
      dest_bit = 5'd1 << code;
    end
  endfunction

  function automatic [2:0] lowest_dest;
    input [4:0] held;
    integer bit_index;
    begin
      lowest_dest = READOUT_DEST;
      for (bit_index = 3; bit_index >= 0; bit_index = bit_index - 1) begin
        if (held[bit_index]) begin
          lowest_dest = bit_index[2:0];
        end
      end
    end
  endfunction

  generate
    if (NUM_NP == 1) begin : g_want_one
      always @(*) begin
        r_want = r_oldest;
      end
    end else begin : g_want_two
      reg        first_reg;
      wire       second;
      wire [4:0] held_first;
      wire [4:0] held_second;
      wire [2:0] oldest_first;
      wire [2:0] oldest_second;
      wire [4:0] others_first;
      wire [4:0] others_second;
      wire [2:0] want_first;
      wire [2:0] want_second;

      always @(posedge clk) begin
        if (!rst_n) begin
          first_reg <= 1'b0;
        end else begin
          first_reg <= ~first_reg;
        end
      end

      assign second = ~first_reg;
      assign held_first = r_held[first_reg*5+:5];
      assign held_second = r_held[second*5+:5];
      assign oldest_first = r_oldest[first_reg*3+:3];
      assign oldest_second = r_oldest[second*3+:3];
      assign others_first = held_first & ~dest_bit(oldest_first);
      assign want_first = (oldest_first != READOUT_DEST && held_second == dest_bit(
          oldest_first
      ) && others_first != 5'd0) ? lowest_dest(
          others_first
      ) : oldest_first;
      assign others_second = held_second & ~dest_bit(want_first);
      assign want_second   = (held_first != 5'd0 && want_first != READOUT_DEST
                                    && oldest_second == want_first && others_second != 5'd0)
                                   ? lowest_dest(
          others_second
      ) : oldest_second;

      always @(*) begin
        r_want                 = {NUM_NP * 3{1'b0}};
        r_want[first_reg*3+:3] = want_first;
        r_want[second*3+:3]    = want_second;
      end
    end
  endgenerate

  // ========================================================================
  // Hit data to the slave ports
  // ========================================================================
  // Each slave port takes one beat per cycle from its own output register;
  // the near ports that target it share it round robin.
  genvar port;
  wire [NUM_SP*NUM_NP-1:0] port_grant;
  wire [       NUM_SP-1:0] out_busy;

  generate
    for (port = 0; port < NUM_SP; port = port + 1) begin : g_sp
      wire [        NUM_NP-1:0] want;
      wire [        NUM_NP-1:0] grant;
      wire                      grant_idx;
      wire                      load;
      reg                       out_valid_reg;
      reg  [`GK_PORT_TAG_W-1:0] out_tag_reg;
      reg  [    `GK_BEAT_W-1:0] out_beat_reg;
      reg  [ `GK_MP_DATA_W-1:0] out_data_reg;
      reg  [               1:0] out_resp_reg;

      for (slot = 0; slot < NUM_NP; slot = slot + 1) begin : g_want
        assign want[slot] = r_valid[slot] && !r_readout[slot] && (r_port[slot*2+:2] == port);
      end

      assign load = !out_valid_reg || rd_ready[port];

      if (NUM_NP == 1) begin : g_one
        assign grant     = want;
        assign grant_idx = 1'b0;
      end else begin : g_two
        wire [0:0] arb_idx;
        gk_rr_arb #(
            .N    (NUM_NP),
            .IDX_W(1)
        ) u_arb (
            .clk      (clk),
            .rst_n    (rst_n),
            .req      (want),
            .advance  (load),
            .grant    (grant),
            .grant_idx(arb_idx)
        );
        assign grant_idx = arb_idx[0];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          out_valid_reg <= 1'b0;
        end else if (load) begin
          out_valid_reg <= |want;
        end
      end

      always @(posedge clk) begin
        if (load && |want) begin
          out_tag_reg  <= r_tag[grant_idx*`GK_PORT_TAG_W+:`GK_PORT_TAG_W];
          out_beat_reg <= r_beat[grant_idx*`GK_BEAT_W+:`GK_BEAT_W];
          out_data_reg <= r_data[grant_idx*`GK_MP_DATA_W+:`GK_MP_DATA_W];
          out_resp_reg <= r_resp[grant_idx*2+:2];
        end
      end

      assign rd_valid[port]                              = out_valid_reg;
      assign rd_tag[port*`GK_PORT_TAG_W+:`GK_PORT_TAG_W] = out_tag_reg;
      assign rd_beat[port*`GK_BEAT_W+:`GK_BEAT_W]        = out_beat_reg;
      assign rd_data[port*`GK_MP_DATA_W+:`GK_MP_DATA_W]  = out_data_reg;
      assign rd_poison[port]                             = out_resp_reg[1];
      assign rd_resp[port*2+:2]                          = out_resp_reg;
      assign port_grant[port*NUM_NP+:NUM_NP]             = grant & {NUM_NP{load}};
      assign out_busy[port]                              = out_valid_reg;
    end
  endgenerate

  generate
    for (np = 0; np < NUM_NP; np = np + 1) begin : g_ready
      reg taken;
      always @(*) begin
        taken = 1'b0;
        for (index = 0; index < NUM_SP; index = index + 1) begin
          taken = taken | port_grant[index*NUM_NP+np];
        end
      end
      assign r_ready[np] = r_readout[np] ? nrr_ready[np] : taken;
    end
  endgenerate

  assign idle = (&port_idle) && !(|out_busy);

endmodule
