// ============================================================================
// gk_rsp_mux.v : read data source merge into one reorder buffer
// ============================================================================
`include "gk_defs.vh"

module gk_rsp_mux #(
    parameter SOURCES = 2,
    parameter SRC_W   = 1
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Sources
    // ------------------------------------------------------------------------
    input  wire [               SOURCES-1:0] in_valid,
    output wire [               SOURCES-1:0] in_ready,
    input  wire [SOURCES*`GK_PORT_TAG_W-1:0] in_tag,
    input  wire [    SOURCES*`GK_BEAT_W-1:0] in_beat,
    input  wire [ SOURCES*`GK_MP_DATA_W-1:0] in_data,
    input  wire [               SOURCES-1:0] in_poison,
    input  wire [             SOURCES*2-1:0] in_resp,

    // ------------------------------------------------------------------------
    // Reorder buffer
    // ------------------------------------------------------------------------
    output wire                      out_valid,
    input  wire                      out_ready,
    output wire [`GK_PORT_TAG_W-1:0] out_tag,
    output wire [    `GK_BEAT_W-1:0] out_beat,
    output wire [ `GK_MP_DATA_W-1:0] out_data,
    output wire                      out_poison,
    output wire [               1:0] out_resp
);

  localparam PAYLOAD_W = `GK_PORT_TAG_W + `GK_BEAT_W + `GK_MP_DATA_W + 1 + 2;

  wire [SOURCES-1:0] grant;

  gk_rr_arb #(
      .N    (SOURCES),
      .IDX_W(SRC_W)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (in_valid),
      .advance  (out_valid & out_ready),
      .grant    (grant),
      .grant_idx()
  );

  // ==========================================================================
  // Payload select
  // ==========================================================================
  // The grant is one-hot, so the payload is an AND-OR of the sources, one
  // gate level wide per bit.
  reg [PAYLOAD_W-1:0] payload;

  integer source;
  always @(*) begin
    payload = {PAYLOAD_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      payload = payload | ({PAYLOAD_W{grant[source]}} & {
        in_tag[source*`GK_PORT_TAG_W+:`GK_PORT_TAG_W],
        in_beat[source*`GK_BEAT_W+:`GK_BEAT_W],
        in_data[source*`GK_MP_DATA_W+:`GK_MP_DATA_W],
        in_poison[source],
        in_resp[source*2+:2]
      });
    end
  end

  assign in_ready = grant & {SOURCES{out_ready}};
  assign out_valid = |in_valid;
  assign {out_tag, out_beat, out_data, out_poison, out_resp} = payload;

endmodule
