// ============================================================================
// gk_fill_data.v : fill buffer store with its ordered readers
// ============================================================================
`include "gk_defs.vh"

module gk_fill_data #(
    parameter NUM_NP = `GK_NUM_NP,
    parameter JOBS   = 4,
    parameter JOB_W  = 2
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Writes from far data, copies and read-outs
    // ------------------------------------------------------------------------
    input  wire                                   far_req_valid,
    input  wire [                 `GK_BEAT_W-1:0] far_req_beat,
    input  wire [             `GK_FILL_BUF_W-1:0] far_req_buf,
    input  wire [`GK_MP_DATA_W+`GK_MP_STRB_W-1:0] far_req_word,
    output wire                                   far_grant,
    input  wire                                   copy_req_valid,
    input  wire [                 `GK_BEAT_W-1:0] copy_req_beat,
    input  wire [             `GK_FILL_BUF_W-1:0] copy_req_buf,
    input  wire [`GK_MP_DATA_W+`GK_MP_STRB_W-1:0] copy_req_word,
    output wire                                   copy_grant,
    input  wire [                     NUM_NP-1:0] nrr_valid,
    output wire [                     NUM_NP-1:0] nrr_ready,
    input  wire [      NUM_NP*`GK_FILL_BUF_W-1:0] nrr_buf,
    input  wire [          NUM_NP*`GK_BEAT_W-1:0] nrr_beat,
    input  wire [       NUM_NP*`GK_MP_DATA_W-1:0] nrr_data,

    // ------------------------------------------------------------------------
    // Accepted near and far writes
    // ------------------------------------------------------------------------
    input  wire                        nw_push,
    input  wire                        nw_push_port,
    input  wire [  `GK_FILL_BUF_W-1:0] nw_push_buf,
    input  wire [      `GK_BEAT_W-1:0] nw_push_first,
    input  wire [      `GK_BEAT_W-1:0] nw_push_last,
    output wire [NUM_NP*(JOB_W+1)-1:0] nwd_jobs,
    input  wire                        fwr_push,
    input  wire [  `GK_FILL_BUF_W-1:0] fwr_push_buf,
    input  wire [       `GK_BEATS-1:0] fwr_push_poison,
    input  wire [      `GK_BEAT_W-1:0] fwr_push_first,
    input  wire [      `GK_BEAT_W-1:0] fwr_push_last,
    output wire [             JOB_W:0] fwd_jobs,

    // ------------------------------------------------------------------------
    // Write data streams
    // ------------------------------------------------------------------------
    output wire [              NUM_NP-1:0] nwd_valid,
    input  wire [              NUM_NP-1:0] nwd_ready,
    output wire [NUM_NP*`GK_MP_DATA_W-1:0] nwd_data,
    output wire [NUM_NP*`GK_MP_STRB_W-1:0] nwd_strb,
    output wire [              NUM_NP-1:0] nwd_last,
    output wire                            fwd_valid,
    input  wire                            fwd_ready,
    output wire [       `GK_MP_DATA_W-1:0] fwd_data,
    output wire [       `GK_MP_STRB_W-1:0] fwd_strb,
    output wire                            fwd_poison,
    output wire                            fwd_last,

    output wire idle
);

  localparam BEATS = `GK_BEATS;
  localparam BEAT_W = `GK_BEAT_W;
  localparam BUF_W = `GK_FILL_BUF_W;
  localparam DATA_W = `GK_MP_DATA_W;
  localparam STRB_W = `GK_MP_STRB_W;
  localparam WORD_W = DATA_W + STRB_W;

  // Requesters: far data, read-outs, copies, near writes, far writes
  localparam REQ_FAR = 0;
  localparam REQ_NRR = 1;
  localparam REQ_COPY = NUM_NP + 1;
  localparam REQ_NWD = NUM_NP + 2;
  localparam REQ_FWD = 2 * NUM_NP + 2;
  localparam REQS = 2 * NUM_NP + 3;
  localparam REQ_W = 3;

  integer port;
  genvar gport;

  // ==========================================================================
  // Requests
  // ==========================================================================
  reg  [         REQS-1:0] store_valid;
  reg  [         REQS-1:0] store_write;
  reg  [  REQS*BEAT_W-1:0] store_beat;
  reg  [   REQS*BUF_W-1:0] store_buf;
  reg  [  REQS*WORD_W-1:0] store_wdata;
  wire [ BEATS*WORD_W-1:0] store_rdata;
  wire [       NUM_NP-1:0] nwd_req_valid;
  wire [NUM_NP*BEAT_W-1:0] nwd_req_beat;
  wire [ NUM_NP*BUF_W-1:0] nwd_req_buf;
  wire                     fwd_req_valid;
  wire [       BEAT_W-1:0] fwd_req_beat;
  wire [        BUF_W-1:0] fwd_req_buf;
  wire [       NUM_NP-1:0] nwd_idle;
  wire [         REQS-1:0] store_grant;

  // Near writes carry no poison
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       NUM_NP-1:0] nwd_poison;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     fwd_buf_poison;
  wire                     fwd_idle;

  always @(*) begin
    store_valid                         = {REQS{1'b0}};
    store_write                         = {REQS{1'b0}};
    store_beat                          = {REQS * BEAT_W{1'b0}};
    store_buf                           = {REQS * BUF_W{1'b0}};
    store_wdata                         = {REQS * WORD_W{1'b0}};

    store_valid[REQ_FAR]                = far_req_valid;
    store_write[REQ_FAR]                = 1'b1;
    store_beat[REQ_FAR*BEAT_W+:BEAT_W]  = far_req_beat;
    store_buf[REQ_FAR*BUF_W+:BUF_W]     = far_req_buf;
    store_wdata[REQ_FAR*WORD_W+:WORD_W] = far_req_word;

    for (port = 0; port < NUM_NP; port = port + 1) begin
      store_valid[REQ_NRR+port]                  = nrr_valid[port];
      store_write[REQ_NRR+port]                  = 1'b1;
      store_beat[(REQ_NRR+port)*BEAT_W+:BEAT_W]  = nrr_beat[port*BEAT_W+:BEAT_W];
      store_buf[(REQ_NRR+port)*BUF_W+:BUF_W]     = nrr_buf[port*BUF_W+:BUF_W];
      store_wdata[(REQ_NRR+port)*WORD_W+:WORD_W] = {{STRB_W{1'b1}}, nrr_data[port*DATA_W+:DATA_W]};

      store_valid[REQ_NWD+port]                  = nwd_req_valid[port];
      store_beat[(REQ_NWD+port)*BEAT_W+:BEAT_W]  = nwd_req_beat[port*BEAT_W+:BEAT_W];
      store_buf[(REQ_NWD+port)*BUF_W+:BUF_W]     = nwd_req_buf[port*BUF_W+:BUF_W];
    end

    store_valid[REQ_COPY]                = copy_req_valid;
    store_write[REQ_COPY]                = 1'b1;
    store_beat[REQ_COPY*BEAT_W+:BEAT_W]  = copy_req_beat;
    store_buf[REQ_COPY*BUF_W+:BUF_W]     = copy_req_buf;
    store_wdata[REQ_COPY*WORD_W+:WORD_W] = copy_req_word;

    store_valid[REQ_FWD]                 = fwd_req_valid;
    store_beat[REQ_FWD*BEAT_W+:BEAT_W]   = fwd_req_beat;
    store_buf[REQ_FWD*BUF_W+:BUF_W]      = fwd_req_buf;
  end

  gk_fill_store #(
      .REQS  (REQS),
      .REQ_W (REQ_W),
      .WORD_W(WORD_W)
  ) u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(store_valid),
      .req_write(store_write),
      .req_beat (store_beat),
      .req_buf  (store_buf),
      .req_wdata(store_wdata),
      .req_grant(store_grant),
      .rdata    (store_rdata)
  );

  assign nrr_ready  = store_grant[REQ_NRR+:NUM_NP];
  assign far_grant  = store_grant[REQ_FAR];
  assign copy_grant = store_grant[REQ_COPY];

  generate
    for (gport = 0; gport < NUM_NP; gport = gport + 1) begin : g_nwd
      gk_fill_reader #(
          .JOBS  (JOBS),
          .JOB_W (JOB_W),
          .WORD_W(WORD_W)
      ) u_reader (
          .clk        (clk),
          .rst_n      (rst_n),
          .push_valid (nw_push && (nw_push_port == gport)),
          .push_buf   (nw_push_buf),
          .push_first (nw_push_first),
          .push_last  (nw_push_last),
          .push_poison({BEATS{1'b0}}),
          .job_count  (nwd_jobs[gport*(JOB_W+1)+:JOB_W+1]),
          .req_valid  (nwd_req_valid[gport]),
          .req_beat   (nwd_req_beat[gport*BEAT_W+:BEAT_W]),
          .req_buf    (nwd_req_buf[gport*BUF_W+:BUF_W]),
          .req_grant  (store_grant[REQ_NWD+gport]),
          .rdata      (store_rdata),
          .out_valid  (nwd_valid[gport]),
          .out_ready  (nwd_ready[gport]),
          .out_data   (nwd_data[gport*DATA_W+:DATA_W]),
          .out_strb   (nwd_strb[gport*STRB_W+:STRB_W]),
          .out_last   (nwd_last[gport]),
          .out_poison (nwd_poison[gport]),
          .idle       (nwd_idle[gport])
      );
    end
  endgenerate

  gk_fill_reader #(
      .JOBS  (JOBS),
      .JOB_W (JOB_W),
      .WORD_W(WORD_W)
  ) u_fwd_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (fwr_push),
      .push_buf   (fwr_push_buf),
      .push_first (fwr_push_first),
      .push_last  (fwr_push_last),
      .push_poison(fwr_push_poison),
      .job_count  (fwd_jobs),
      .req_valid  (fwd_req_valid),
      .req_beat   (fwd_req_beat),
      .req_buf    (fwd_req_buf),
      .req_grant  (store_grant[REQ_FWD]),
      .rdata      (store_rdata),
      .out_valid  (fwd_valid),
      .out_ready  (fwd_ready),
      .out_data   (fwd_data),
      .out_strb   (fwd_strb),
      .out_last   (fwd_last),
      .out_poison (fwd_buf_poison),
      .idle       (fwd_idle)
  );

  // Write-back words are stored with every strobe set, so only a
  // write-around beat can show partial strobes, and it goes out poisoned.
  assign fwd_poison = fwd_buf_poison || !(&fwd_strb);

  assign idle = (&nwd_idle) && fwd_idle;

endmodule
