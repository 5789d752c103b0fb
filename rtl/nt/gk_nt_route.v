// ============================================================================
// gk_nt_route.v : fill engine near channels split to the NT store
// ============================================================================
`include "gk_defs.vh"

module gk_nt_route #(
    parameter NUM_NP  = `GK_NUM_NP,
    parameter NEAR_AW = `GK_NEAR_AW,
    parameter SLOT_W  = `GK_NT_W,
    parameter WAY_W   = `GK_WAY_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Fill engine side
    // ------------------------------------------------------------------------
    input  wire                             f_nw_valid,
    output wire                             f_nw_ready,
    input  wire [              NEAR_AW-1:0] f_nw_addr,
    input  wire [       `GK_FILL_BUF_W-1:0] f_nw_buf,
    input  wire [           `GK_BEAT_W-1:0] f_nw_first,
    input  wire [           `GK_BEAT_W-1:0] f_nw_last,
    input  wire                             f_nw_nt,
    input  wire [               SLOT_W-1:0] f_nw_slot,
    input  wire [               NUM_NP-1:0] f_nwd_valid,
    output wire [               NUM_NP-1:0] f_nwd_ready,
    input  wire [ NUM_NP*`GK_MP_DATA_W-1:0] f_nwd_data,
    input  wire [ NUM_NP*`GK_MP_STRB_W-1:0] f_nwd_strb,
    input  wire [               NUM_NP-1:0] f_nwd_last,
    input  wire                             f_nrd_valid,
    output wire                             f_nrd_ready,
    input  wire [              NEAR_AW-1:0] f_nrd_addr,
    input  wire [       `GK_FILL_BUF_W-1:0] f_nrd_buf,
    input  wire                             f_nrd_nt,
    input  wire [               SLOT_W-1:0] f_nrd_slot,
    output wire [               NUM_NP-1:0] f_nrr_valid,
    input  wire [               NUM_NP-1:0] f_nrr_ready,
    output wire [NUM_NP*`GK_FILL_BUF_W-1:0] f_nrr_buf,
    output wire [    NUM_NP*`GK_BEAT_W-1:0] f_nrr_beat,
    output wire [ NUM_NP*`GK_MP_DATA_W-1:0] f_nrr_data,
    output wire [             NUM_NP*2-1:0] f_nrr_resp,

    // ------------------------------------------------------------------------
    // Near scheduler side
    // ------------------------------------------------------------------------
    output wire                             n_nw_valid,
    input  wire                             n_nw_ready,
    output wire [              NEAR_AW-1:0] n_nw_addr,
    output wire [       `GK_FILL_BUF_W-1:0] n_nw_buf,
    output wire [           `GK_BEAT_W-1:0] n_nw_first,
    output wire [           `GK_BEAT_W-1:0] n_nw_last,
    output wire [               NUM_NP-1:0] n_nwd_valid,
    input  wire [               NUM_NP-1:0] n_nwd_ready,
    output wire [ NUM_NP*`GK_MP_DATA_W-1:0] n_nwd_data,
    output wire [ NUM_NP*`GK_MP_STRB_W-1:0] n_nwd_strb,
    output wire [               NUM_NP-1:0] n_nwd_last,
    output wire                             n_nrd_valid,
    input  wire                             n_nrd_ready,
    output wire [              NEAR_AW-1:0] n_nrd_addr,
    output wire [       `GK_FILL_BUF_W-1:0] n_nrd_buf,
    input  wire [               NUM_NP-1:0] n_nrr_valid,
    output wire [               NUM_NP-1:0] n_nrr_ready,
    input  wire [NUM_NP*`GK_FILL_BUF_W-1:0] n_nrr_buf,
    input  wire [    NUM_NP*`GK_BEAT_W-1:0] n_nrr_beat,
    input  wire [ NUM_NP*`GK_MP_DATA_W-1:0] n_nrr_data,
    input  wire [             NUM_NP*2-1:0] n_nrr_resp,

    // ------------------------------------------------------------------------
    // NT store side
    // ------------------------------------------------------------------------
    output wire                      s_wc_valid,
    input  wire                      s_wc_ready,
    output wire [`GK_FILL_BUF_W-1:0] s_wc_buf,
    output wire [        SLOT_W-1:0] s_wc_slot,
    output wire [    `GK_BEAT_W-1:0] s_wc_first,
    output wire [    `GK_BEAT_W-1:0] s_wc_last,
    output wire                      s_wd_valid,
    input  wire                      s_wd_ready,
    output wire [ `GK_MP_DATA_W-1:0] s_wd_data,
    output wire [ `GK_MP_STRB_W-1:0] s_wd_strb,
    output wire                      s_rc_valid,
    input  wire                      s_rc_ready,
    output wire [`GK_FILL_BUF_W-1:0] s_rc_buf,
    output wire [        SLOT_W-1:0] s_rc_slot,
    input  wire                      s_ro_valid,
    output wire                      s_ro_ready,
    input  wire [`GK_FILL_BUF_W-1:0] s_ro_buf,
    input  wire [    `GK_BEAT_W-1:0] s_ro_beat,
    input  wire [ `GK_MP_DATA_W-1:0] s_ro_data
);

  localparam DATA_W = `GK_MP_DATA_W;
  localparam STRB_W = `GK_MP_STRB_W;
  localparam BUF_W = `GK_FILL_BUF_W;
  localparam BEAT_W = `GK_BEAT_W;
  localparam ORDER = 8;

  // ==========================================================================
  // Write commands
  // ==========================================================================
  wire order_ok;
  wire port0_write = f_nw_nt || (NUM_NP == 1) || !f_nw_addr[12+WAY_W];

  assign n_nw_valid = f_nw_valid && !f_nw_nt && order_ok;
  assign n_nw_addr  = f_nw_addr;
  assign n_nw_buf   = f_nw_buf;
  assign n_nw_first = f_nw_first;
  assign n_nw_last  = f_nw_last;
  assign s_wc_valid = f_nw_valid && f_nw_nt && order_ok;
  assign s_wc_buf   = f_nw_buf;
  assign s_wc_slot  = f_nw_slot;
  assign s_wc_first = f_nw_first;
  assign s_wc_last  = f_nw_last;

  // ==========================================================================
  // Write data of near port 0
  // ==========================================================================
  // NT writes put their data on near port 0's stream. The order of accepted
  // port 0 writes tells whose data leads that stream.
  wire nw_fire = f_nw_valid && f_nw_ready;
  wire order_valid;
  wire order_nt;
  wire order_ready;
  wire order_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  gk_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER),
      .CNT_W(4)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nw_fire && port0_write),
      .in_ready (order_ready),
      .in_data  (f_nw_nt),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_nt),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign order_ok   = !port0_write || order_ready;
  assign f_nw_ready = order_ok && (f_nw_nt ? s_wc_ready : n_nw_ready);

  wire to_store = order_valid && order_nt;
  wire to_near = order_valid && !order_nt;
  wire beat0_fire = f_nwd_valid[0] && f_nwd_ready[0];

  assign order_pop = beat0_fire && f_nwd_last[0];

  assign s_wd_valid = f_nwd_valid[0] && to_store;
  assign s_wd_data = f_nwd_data[0+:DATA_W];
  assign s_wd_strb = f_nwd_strb[0+:STRB_W];

  assign n_nwd_valid[0] = f_nwd_valid[0] && to_near;
  assign f_nwd_ready[0] = (to_store && s_wd_ready) || (to_near && n_nwd_ready[0]);
  assign n_nwd_data = f_nwd_data;
  assign n_nwd_strb = f_nwd_strb;
  assign n_nwd_last = f_nwd_last;

  generate
    if (NUM_NP > 1) begin : g_other_ports
      assign n_nwd_valid[NUM_NP-1:1] = f_nwd_valid[NUM_NP-1:1];
      assign f_nwd_ready[NUM_NP-1:1] = n_nwd_ready[NUM_NP-1:1];
    end
  endgenerate

  // ==========================================================================
  // Read-outs
  // ==========================================================================
  assign n_nrd_valid = f_nrd_valid && !f_nrd_nt;
  assign n_nrd_addr  = f_nrd_addr;
  assign n_nrd_buf   = f_nrd_buf;
  assign s_rc_valid  = f_nrd_valid && f_nrd_nt;
  assign s_rc_buf    = f_nrd_buf;
  assign s_rc_slot   = f_nrd_slot;
  assign f_nrd_ready = f_nrd_nt ? s_rc_ready : n_nrd_ready;

  // NT read-out beats share near port 0's return path, near data first
  wire near0 = n_nrr_valid[0];

  assign f_nrr_valid[0] = near0 || s_ro_valid;
  assign f_nrr_buf[0+:BUF_W] = near0 ? n_nrr_buf[0+:BUF_W] : s_ro_buf;
  assign f_nrr_beat[0+:BEAT_W] = near0 ? n_nrr_beat[0+:BEAT_W] : s_ro_beat;
  assign f_nrr_data[0+:DATA_W] = near0 ? n_nrr_data[0+:DATA_W] : s_ro_data;
  assign f_nrr_resp[0+:2] = near0 ? n_nrr_resp[0+:2] : `GK_RESP_OKAY;
  assign n_nrr_ready[0] = f_nrr_ready[0];
  assign s_ro_ready = !near0 && f_nrr_ready[0];

  generate
    if (NUM_NP > 1) begin : g_other_returns
      assign f_nrr_valid[NUM_NP-1:1] = n_nrr_valid[NUM_NP-1:1];
      assign f_nrr_buf[NUM_NP*BUF_W-1:BUF_W] = n_nrr_buf[NUM_NP*BUF_W-1:BUF_W];
      assign f_nrr_beat[NUM_NP*BEAT_W-1:BEAT_W] = n_nrr_beat[NUM_NP*BEAT_W-1:BEAT_W];
      assign f_nrr_data[NUM_NP*DATA_W-1:DATA_W] = n_nrr_data[NUM_NP*DATA_W-1:DATA_W];
      assign f_nrr_resp[NUM_NP*2-1:2] = n_nrr_resp[NUM_NP*2-1:2];
      assign n_nrr_ready[NUM_NP-1:1] = f_nrr_ready[NUM_NP-1:1];
    end
  endgenerate

endmodule
