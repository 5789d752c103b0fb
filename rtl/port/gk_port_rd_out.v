// ============================================================================
// gk_port_rd_out.v : reorder buffer storage and R beat pipeline
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_out #(
    parameter SLOTS  = 128,
    parameter SLOT_W = 7
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Returned data into the slots
    // ------------------------------------------------------------------------
    input wire                     rsp_valid,
    input wire [       SLOT_W-1:0] rsp_slot,
    input wire [`GK_MP_DATA_W-1:0] rsp_data,

    // ------------------------------------------------------------------------
    // Beat issue from the sequencer
    // ------------------------------------------------------------------------
    output wire                issue_room,
    input  wire                issue,
    input  wire [  SLOT_W-1:0] issue_slot,
    input  wire                issue_half,
    input  wire                issue_err,
    input  wire                issue_last,
    input  wire                issue_poison,
    input  wire [         1:0] issue_resp,
    input  wire [`GK_ID_W-1:0] issue_id,

    // ------------------------------------------------------------------------
    // AXI4 R
    // ------------------------------------------------------------------------
    output wire                     s_rvalid,
    input  wire                     s_rready,
    output wire [     `GK_ID_W-1:0] s_rid,
    output wire [`GK_SP_DATA_W-1:0] s_rdata,
    output wire [              1:0] s_rresp,
    output wire                     s_rlast,
    output wire                     s_ruser
);

  localparam OUT_W = `GK_ID_W + `GK_SP_DATA_W + 2 + 1 + 1;

  // ==========================================================================
  // Slot storage
  // ==========================================================================
  wire [`GK_MP_DATA_W-1:0] ram_rdata;

  gk_ram_1r1w #(
      .WIDTH (`GK_MP_DATA_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_rob_ram (
      .clk  (clk),
      .re   (issue && !issue_err),
      .raddr(issue_slot),
      .rdata(ram_rdata),
      .we   (rsp_valid),
      .waddr(rsp_slot),
      .wdata(rsp_data)
  );

  // ==========================================================================
  // Beat pipeline: RAM read, then a three-entry output queue
  // ==========================================================================
  reg                      pipe_valid_reg;
  reg                      pipe_half_reg;
  reg                      pipe_err_reg;
  reg                      pipe_last_reg;
  reg                      pipe_poison_reg;
  reg  [              1:0] pipe_resp_reg;
  reg  [     `GK_ID_W-1:0] pipe_id_reg;
  reg  [              1:0] inflight_reg;
  wire                     out_pop;
  wire [`GK_SP_DATA_W-1:0] pipe_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= 1'b0;
    end else begin
      pipe_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      pipe_half_reg   <= issue_half;
      pipe_err_reg    <= issue_err;
      pipe_last_reg   <= issue_last;
      pipe_poison_reg <= issue_poison;
      pipe_resp_reg   <= issue_resp;
      pipe_id_reg     <= issue_id;
    end
  end

  assign pipe_data = pipe_err_reg ? {`GK_SP_DATA_W{1'b0}}
                   : (pipe_half_reg ? ram_rdata[`GK_MP_DATA_W-1:`GK_SP_DATA_W]
                                    : ram_rdata[`GK_SP_DATA_W-1:0]);

  // A beat takes three cycles from issue to leaving the queue, so three
  // credits keep R busy every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= 2'd0;
    end else begin
      inflight_reg <= inflight_reg + {1'b0, issue} - {1'b0, out_pop};
    end
  end

  assign issue_room = (inflight_reg < 2'd3);

  gk_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(3),
      .CNT_W(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_valid_reg),
      .in_ready (),
      .in_data  ({pipe_id_reg, pipe_data, pipe_resp_reg, pipe_last_reg, pipe_poison_reg}),
      .out_valid(s_rvalid),
      .out_ready(s_rready),
      .out_data ({s_rid, s_rdata, s_rresp, s_rlast, s_ruser}),
      .count    ()
  );

  assign out_pop = s_rvalid && s_rready;

endmodule
