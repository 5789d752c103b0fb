// ============================================================================
// gk_fill_report.v : tracker completion, write completion and record release
// ============================================================================
`include "gk_defs.vh"

module gk_fill_report #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter SET_W   = `GK_SET_W,
    parameter ENTRY_W = `GK_TRK_W,
    parameter BUFS    = `GK_FILL_BUFS,
    parameter BUF_W   = `GK_FILL_BUF_W,
    parameter SLOTS   = `GK_WB_RECORDS,
    parameter SLOT_W  = `GK_WB_RECORD_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Buffer state
    // ------------------------------------------------------------------------
    input  wire [               BUFS-1:0] done_pend,
    input  wire [               BUFS-1:0] wdone_pend,
    input  wire [               BUFS-1:0] rel_pend,
    input  wire [               BUFS-1:0] buf_err,
    input  wire [             BUFS*2-1:0] buf_port,
    input  wire [BUFS*`GK_PORT_TAG_W-1:0] buf_tag,
    input  wire [         BUFS*SET_W-1:0] buf_set,
    input  wire                           alloc_valid,
    input  wire [              BUF_W-1:0] alloc_buf,
    input  wire [            ENTRY_W-1:0] alloc_entry,
    output wire [               BUFS-1:0] done_sent,
    output reg  [               BUFS-1:0] wdone_sent,
    output wire [               BUFS-1:0] rel_sent,

    // ------------------------------------------------------------------------
    // Write-back slots
    // ------------------------------------------------------------------------
    input  wire [             SLOTS-1:0] slot_rel_pend,
    input  wire [SLOTS*`GK_SECTOR_W-1:0] slot_sector,
    output wire [             SLOTS-1:0] slot_rel_clear,

    // ------------------------------------------------------------------------
    // Entries finished without a buffer
    // ------------------------------------------------------------------------
    input  wire               none_load,
    input  wire [ENTRY_W-1:0] none_entry,
    output wire               none_busy,
    input  wire               poison_load,
    input  wire [ENTRY_W-1:0] poison_entry,
    output wire               poison_busy,

    // ------------------------------------------------------------------------
    // Reports
    // ------------------------------------------------------------------------
    output wire                             done_valid,
    output wire [              ENTRY_W-1:0] done_entry,
    output wire [               NUM_SP-1:0] wdone_valid,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] wdone_tag,
    output wire [             NUM_SP*2-1:0] wdone_resp,
    output wire                             rel_valid,
    output wire [                SET_W-1:0] rel_set,

    output wire idle
);

  localparam TAG_W = `GK_PORT_TAG_W;
  localparam DONE_SRCS = BUFS + 2;
  localparam DONE_NONE = BUFS;
  localparam DONE_POIS = BUFS + 1;
  localparam REL_SRCS = BUFS + SLOTS;
  localparam SRC_W = BUF_W + 1;

  integer                 buffer;
  integer                 port;

  // ==========================================================================
  // Entries without a buffer
  // ==========================================================================
  reg                     none_pend_reg;
  reg     [  ENTRY_W-1:0] none_entry_reg;
  reg                     poison_pend_reg;
  reg     [  ENTRY_W-1:0] poison_entry_reg;
  wire    [DONE_SRCS-1:0] done_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      none_pend_reg    <= 1'b0;
      none_entry_reg   <= {ENTRY_W{1'b0}};
      poison_pend_reg  <= 1'b0;
      poison_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      if (none_load) begin
        none_pend_reg  <= 1'b1;
        none_entry_reg <= none_entry;
      end else if (done_grant[DONE_NONE]) begin
        none_pend_reg <= 1'b0;
      end
      if (poison_load) begin
        poison_pend_reg  <= 1'b1;
        poison_entry_reg <= poison_entry;
      end else if (done_grant[DONE_POIS]) begin
        poison_pend_reg <= 1'b0;
      end
    end
  end

  assign none_busy   = none_pend_reg;
  assign poison_busy = poison_pend_reg;

  // ==========================================================================
  // Tracker completion
  // ==========================================================================
  reg                  done_valid_reg;
  reg                  done_buf_reg;
  reg  [  ENTRY_W-1:0] done_other_reg;
  wire [  ENTRY_W-1:0] done_buf_entry;
  wire [DONE_SRCS-1:0] done_req = {poison_pend_reg, none_pend_reg, done_pend};
  wire [    SRC_W-1:0] done_pick;
  wire                 done_pick_buf = (|done_req) && !done_pick[BUF_W];

  gk_rr_arb #(
      .N    (DONE_SRCS),
      .IDX_W(SRC_W)
  ) u_done_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (done_req),
      .advance  (1'b1),
      .grant    (done_grant),
      .grant_idx(done_pick)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      done_buf_reg   <= 1'b0;
      done_other_reg <= {ENTRY_W{1'b0}};
    end else begin
      done_valid_reg <= |done_req;
      done_buf_reg   <= done_pick_buf;
      if (done_grant[DONE_POIS]) begin
        done_other_reg <= poison_entry_reg;
      end else if (done_grant[DONE_NONE]) begin
        done_other_reg <= none_entry_reg;
      end
    end
  end

  // The tracker entry of a buffer is written at allocation and read by the
  // done pick. A buffer is picked only after its allocation edge. Buffers
  // are the sources below BUFS, a power of two.
  gk_ram_1r1w #(
      .WIDTH    (ENTRY_W),
      .DEPTH    (BUFS),
      .ADDR_W   (BUF_W),
      .FLOP_BITS(256)
  ) u_entries (
      .clk  (clk),
      .re   (done_pick_buf),
      .raddr(done_pick[BUF_W-1:0]),
      .rdata(done_buf_entry),
      .we   (alloc_valid),
      .waddr(alloc_buf),
      .wdata(alloc_entry)
  );

  assign done_sent  = done_grant[BUFS-1:0];
  assign done_valid = done_valid_reg;
  assign done_entry = done_buf_reg ? done_buf_entry : done_other_reg;

  // ==========================================================================
  // Write completion, one picker per slave port
  // ==========================================================================
  reg  [      NUM_SP-1:0] wdone_valid_reg;
  reg  [NUM_SP*TAG_W-1:0] wdone_tag_reg;
  reg  [    NUM_SP*2-1:0] wdone_resp_reg;
  wire [ NUM_SP*BUFS-1:0] wdone_grant;

  genvar gport;
  generate
    for (gport = 0; gport < NUM_SP; gport = gport + 1) begin : g_wdone
      reg  [ BUFS-1:0] port_req;
      wire [BUF_W-1:0] port_pick;

      always @(*) begin
        for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
          port_req[buffer] = wdone_pend[buffer] && (buf_port[buffer*2+:2] == gport);
        end
      end

      gk_rr_arb #(
          .N    (BUFS),
          .IDX_W(BUF_W)
      ) u_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (port_req),
          .advance  (1'b1),
          .grant    (wdone_grant[gport*BUFS+:BUFS]),
          .grant_idx(port_pick)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          wdone_valid_reg[gport]            <= 1'b0;
          wdone_tag_reg[gport*TAG_W+:TAG_W] <= {TAG_W{1'b0}};
          wdone_resp_reg[gport*2+:2]        <= `GK_RESP_OKAY;
        end else begin
          wdone_valid_reg[gport]            <= |port_req;
          wdone_tag_reg[gport*TAG_W+:TAG_W] <= buf_tag[port_pick*TAG_W+:TAG_W];
          wdone_resp_reg[gport*2+:2]        <= buf_err[port_pick] ? `GK_RESP_SLVERR : `GK_RESP_OKAY;
        end
      end
    end
  endgenerate

  always @(*) begin
    wdone_sent = {BUFS{1'b0}};
    for (port = 0; port < NUM_SP; port = port + 1) begin
      wdone_sent = wdone_sent | wdone_grant[port*BUFS+:BUFS];
    end
  end

  assign wdone_valid = wdone_valid_reg;
  assign wdone_tag   = wdone_tag_reg;
  assign wdone_resp  = wdone_resp_reg;

  // ==========================================================================
  // Record release
  // ==========================================================================
  reg                 rel_valid_reg;
  reg  [   SET_W-1:0] rel_set_reg;
  wire [REL_SRCS-1:0] rel_req = {slot_rel_pend, rel_pend};
  wire [REL_SRCS-1:0] rel_grant;
  wire [   SRC_W-1:0] rel_pick;

  gk_rr_arb #(
      .N    (REL_SRCS),
      .IDX_W(SRC_W)
  ) u_rel_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rel_req),
      .advance  (1'b1),
      .grant    (rel_grant),
      .grant_idx(rel_pick)
  );

  // Slot k is source BUFS + k, and BUFS is a multiple of SLOTS
  wire [SLOT_W-1:0] rel_slot = rel_pick[SLOT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_reg <= 1'b0;
      rel_set_reg   <= {SET_W{1'b0}};
    end else begin
      rel_valid_reg <= |rel_req;
      if (|rel_grant[BUFS+:SLOTS]) begin
        rel_set_reg <= slot_sector[rel_slot*`GK_SECTOR_W+:SET_W];
      end else begin
        rel_set_reg <= buf_set[rel_pick*SET_W+:SET_W];
      end
    end
  end

  assign rel_sent = rel_grant[BUFS-1:0];
  assign slot_rel_clear = rel_grant[BUFS+:SLOTS];
  assign rel_valid = rel_valid_reg;
  assign rel_set = rel_set_reg;

  assign idle = !none_pend_reg && !poison_pend_reg && !done_valid_reg && !rel_valid_reg &&
      !(|wdone_valid_reg);

endmodule
