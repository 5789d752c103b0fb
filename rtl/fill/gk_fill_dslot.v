// ============================================================================
// gk_fill_dslot.v : fill data slot allocation and release
// ============================================================================
`include "gk_defs.vh"

module gk_fill_dslot #(
    parameter NUM_NP = `GK_NUM_NP,
    parameter BUFS   = 1 << `GK_FILL_BUF_W,
    parameter BUF_W  = `GK_FILL_BUF_W,
    parameter DSLOTS = `GK_FILL_BUFS,
    parameter JOBS   = 4,
    parameter JOB_W  = 2
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Entries and their allocation
    // ------------------------------------------------------------------------
    input wire [      BUFS-1:0] data,
    input wire [BUFS*BUF_W-1:0] buf_dslot,
    input wire [      BUFS-1:0] freeing,
    input wire                  alloc_valid,
    input wire                  rdo_take,

    // ------------------------------------------------------------------------
    // Accepted writes and their data streams
    // ------------------------------------------------------------------------
    input wire              nw_accept,
    input wire              nw_port,
    input wire [ BUF_W-1:0] nw_buf,
    input wire [NUM_NP-1:0] nwd_valid,
    input wire [NUM_NP-1:0] nwd_ready,
    input wire [NUM_NP-1:0] nwd_last,
    input wire              fwr_accept,
    input wire [ BUF_W-1:0] fwr_buf,
    input wire              fwd_valid,
    input wire              fwd_ready,
    input wire              fwd_last,

    // ------------------------------------------------------------------------
    // Free slots and released entries
    // ------------------------------------------------------------------------
    output wire             dfree_low_valid,
    output wire [BUF_W-1:0] dfree_low,
    output wire             dfree_high_valid,
    output wire [BUF_W-1:0] rdo_dslot,
    output wire [  BUF_W:0] dfree_count,
    output reg  [ BUFS-1:0] data_done
);

  integer buffer;
  integer port;

  // ==========================================================================
  // Free slots
  // ==========================================================================
  reg [DSLOTS-1:0] dslot_busy_reg;
  reg [DSLOTS-1:0] dslot_busy_next;
  wire [DSLOTS-1:0] dfree_vec = ~dslot_busy_reg;
  wire [DSLOTS-1:0] dfree_rev;
  wire [BUF_W-1:0] dfree_high_rev;

  genvar gslot;
  generate
    for (gslot = 0; gslot < DSLOTS; gslot = gslot + 1) begin : g_dfree_rev
      assign dfree_rev[gslot] = dfree_vec[DSLOTS-1-gslot];
    end
  endgenerate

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

  localparam integer DSLOT_MAX = DSLOTS - 1;
  localparam [BUF_W-1:0] DSLOT_TOP = DSLOT_MAX[BUF_W-1:0];
  assign rdo_dslot = DSLOT_TOP - dfree_high_rev;

  gk_popcount #(
      .N    (DSLOTS),
      .CNT_W(BUF_W + 1)
  ) u_dfree_count (
      .in   (dfree_vec),
      .count(dfree_count)
  );

  // ==========================================================================
  // Writes in flight
  // ==========================================================================
  // A slot is released once its last beat has left for near or far memory.
  // The entry stays until the write is acknowledged.
  wire [      NUM_NP-1:0] near_sent;
  wire [NUM_NP*BUF_W-1:0] near_sent_buf;
  wire                    far_sent;
  wire [       BUF_W-1:0] far_sent_buf;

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
          .in_valid (nw_accept && (nw_port == gport)),
          .in_ready (near_sent_room),
          .in_data  (nw_buf),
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
      .in_data  (fwr_buf),
      .out_valid(far_sent_valid),
      .out_ready(fwd_valid && fwd_ready && fwd_last),
      .out_data (far_sent_buf),
      .count    (far_sent_count)
  );
  assign far_sent = far_sent_valid && fwd_valid && fwd_ready && fwd_last;

  // ==========================================================================
  // Slot release and allocation
  // ==========================================================================
  always @(*) begin
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      data_done[buffer] = data[buffer] && far_sent && (far_sent_buf == buffer[BUF_W-1:0]);
      for (port = 0; port < NUM_NP; port = port + 1) begin
        if (near_sent[port] && (near_sent_buf[port*BUF_W+:BUF_W] == buffer[BUF_W-1:0])) begin
          data_done[buffer] = data[buffer];
        end
      end
    end
    dslot_busy_next = dslot_busy_reg;
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      if (data_done[buffer] || (freeing[buffer] && data[buffer])) begin
        dslot_busy_next[buf_dslot[buffer*BUF_W+:BUF_W]] = 1'b0;
      end
    end
    if (alloc_valid) begin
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

endmodule
