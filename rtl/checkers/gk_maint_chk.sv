// ============================================================================
// gk_maint_chk.sv : maintenance walk and completion assertions
// ============================================================================
`include "gk_defs.vh"

module gk_maint_chk #(
    parameter BANKS = `GK_BANKS,
    parameter SET_W = `GK_SET_W,
    parameter WAY_W = `GK_WAY_W
) (
    input logic clk,
    input logic rst_n,

    input logic mt_start,
    input logic mt_busy,
    input logic mt_done,

    input logic [      BANKS-1:0] mreq_valid,
    input logic [      BANKS-1:0] mreq_ready,
    input logic [BANKS*SET_W-1:0] mreq_set,
    input logic [BANKS*WAY_W-1:0] mreq_way,
    input logic [      BANKS-1:0] mrsp_valid,
    input logic [      BANKS-1:0] mrsp_retry,
    input logic [BANKS*SET_W-1:0] mrsp_set,
    input logic [BANKS*WAY_W-1:0] mrsp_way
);

  localparam int VISITS = (1 << SET_W) << WAY_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // One operation at a time
  // ==========================================================================
  a_start_when_idle :
  assert property (mt_start |-> !mt_busy);
  a_done_when_busy :
  assert property (mt_done |-> mt_busy);
  a_busy_until_done :
  assert property (mt_busy && !mt_done |=> mt_busy);
  a_busy_from_start :
  assert property (mt_start |=> mt_busy);
  a_no_visit_when_idle :
  assert property (!mt_busy |-> mreq_valid == '0);

  // ==========================================================================
  // Requests hold until taken
  // ==========================================================================
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hold
    a_req_held :
    assert property (mreq_valid[bank] && !mreq_ready[bank] |=> mreq_valid[bank] && $stable(
        mreq_set[bank*SET_W+:SET_W]
    ) && $stable(
        mreq_way[bank*WAY_W+:WAY_W]
    ));
    a_req_bank :
    assert property (mreq_valid[bank] |-> mreq_set[bank*SET_W+:2] == 2'(bank));
  end

  // ==========================================================================
  // Every (set, way) visited exactly once, done once per start
  // ==========================================================================
  bit visited[VISITS];
  int visit_count;
  int starts;
  int dones;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visit_count <= 0;
      starts <= 0;
      dones <= 0;
    end else begin
      automatic int count_next = visit_count;
      if (mt_start && !mt_busy) begin
        foreach (visited[index]) visited[index] <= 1'b0;
        count_next = 0;
        starts <= starts + 1;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (mrsp_valid[bank] && !mrsp_retry[bank]) begin
          automatic
          int unsigned
          index = (int'(mrsp_set[bank*SET_W+:SET_W]) << WAY_W) + int'(mrsp_way[bank*WAY_W+:WAY_W]);
          assert (mt_busy)
          else
            $error(
                "maintenance: visit of set %0d way %0d while idle",
                mrsp_set[bank*SET_W+:SET_W],
                mrsp_way[bank*WAY_W+:WAY_W]
            );
          assert (!visited[index])
          else
            $error(
                "maintenance: set %0d way %0d visited twice",
                mrsp_set[bank*SET_W+:SET_W],
                mrsp_way[bank*WAY_W+:WAY_W]
            );
          visited[index] <= 1'b1;
          count_next++;
        end
      end
      if (mt_done) begin
        assert (count_next == VISITS)
        else $error("maintenance: done after %0d of %0d visits", count_next, VISITS);
        assert (dones + 1 == starts)
        else $error("maintenance: done %0d for %0d starts", dones + 1, starts);
        dones <= dones + 1;
      end
      visit_count <= count_next;
    end
  end

endmodule

bind gk_maint gk_maint_chk #(
    .BANKS(BANKS),
    .SET_W(SET_W),
    .WAY_W(WAY_W)
) u_maint_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .mt_start  (mt_start),
    .mt_busy   (mt_busy),
    .mt_done   (mt_done),
    .mreq_valid(mreq_valid),
    .mreq_ready(mreq_ready),
    .mreq_set  (mreq_set),
    .mreq_way  (mreq_way),
    .mrsp_valid(mrsp_valid),
    .mrsp_retry(mrsp_retry),
    .mrsp_set  (mrsp_set),
    .mrsp_way  (mrsp_way)
);
