// ============================================================================
// gk_maint.v : maintenance and commit walk engine
// ============================================================================
`include "gk_defs.vh"

module gk_maint #(
    parameter BANKS = `GK_BANKS,
    parameter SET_W = `GK_SET_W,
    parameter WAY_W = `GK_WAY_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Command from the register block
    // ------------------------------------------------------------------------
    input  wire                  mt_start,
    input  wire [  `GK_OP_W-1:0] mt_op,
    input  wire [           1:0] mt_scope,
    // Sector addresses, bits [11:0] zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GK_ADDR_W-1:0] mt_addr_lo,
    input  wire [`GK_ADDR_W-1:0] mt_addr_hi,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`GK_PART_W-1:0] mt_part,
    output wire                  mt_busy,
    output wire                  mt_done,

    // ------------------------------------------------------------------------
    // Visits to the tag banks
    // ------------------------------------------------------------------------
    output wire [       BANKS-1:0] mreq_valid,
    input  wire [       BANKS-1:0] mreq_ready,
    output wire [ BANKS*SET_W-1:0] mreq_set,
    output wire [ BANKS*WAY_W-1:0] mreq_way,
    output wire                    mreq_nt,
    output wire [    `GK_OP_W-1:0] mreq_op,
    output wire [             1:0] mreq_scope,
    output wire [  `GK_PART_W-1:0] mreq_part,
    output wire [`GK_SECTOR_W-1:0] mreq_lo,
    output wire [`GK_SECTOR_W-1:0] mreq_hi,
    input  wire [       BANKS-1:0] mrsp_valid,
    input  wire [       BANKS-1:0] mrsp_retry,
    input  wire [ BANKS*SET_W-1:0] mrsp_set,
    input  wire [ BANKS*WAY_W-1:0] mrsp_way,

    // ------------------------------------------------------------------------
    // Fill engine queues and write-back records
    // ------------------------------------------------------------------------
    input wire [         BANKS-1:0] fe_valid,
    input wire [         BANKS-1:0] fe_credit,
    input wire [`GK_WB_RECORDS-1:0] wb_live
);

  // ==========================================================================
  // States
  // ==========================================================================
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_WALK = 3'd1;
  localparam [ST_W-1:0] ST_DRAIN = 3'd2;
  localparam [ST_W-1:0] ST_SNAP = 3'd3;
  localparam [ST_W-1:0] ST_WAIT = 3'd4;
  localparam [ST_W-1:0] ST_NT = 3'd5;

  localparam CREDIT_W = `GK_CREDIT_W;

  reg  [        ST_W-1:0] state_reg;

  // ==========================================================================
  // Operation registers
  // ==========================================================================
  reg  [    `GK_OP_W-1:0] op_reg;
  reg  [             1:0] scope_reg;
  reg  [  `GK_PART_W-1:0] part_reg;
  reg  [`GK_SECTOR_W-1:0] lo_reg;
  reg  [`GK_SECTOR_W-1:0] hi_reg;

  wire                    start = (state_reg == ST_IDLE) && mt_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg    <= `GK_OP_CLEAN;
      scope_reg <= 2'd0;
      part_reg  <= {`GK_PART_W{1'b0}};
      lo_reg    <= {`GK_SECTOR_W{1'b0}};
      hi_reg    <= {`GK_SECTOR_W{1'b0}};
    end else if (start) begin
      op_reg    <= mt_op;
      scope_reg <= mt_scope;
      part_reg  <= mt_part;
      lo_reg    <= mt_addr_lo[`GK_ADDR_W-1:12];
      hi_reg    <= mt_addr_hi[`GK_ADDR_W-1:12];
    end
  end

  assign mreq_op    = op_reg;
  assign mreq_scope = scope_reg;
  assign mreq_part  = part_reg;
  assign mreq_lo    = lo_reg;
  assign mreq_hi    = hi_reg;

  // ==========================================================================
  // Bank walks
  // ==========================================================================
  wire [BANKS-1:0] walk_done;
  wire [BANKS-1:0] walk_valid;
  wire [BANKS*SET_W-1:0] walk_set;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_walk
      gk_maint_walk #(
          .BANK (bank),
          .SET_W(SET_W),
          .WAY_W(WAY_W)
      ) u_walk (
          .clk      (clk),
          .rst_n    (rst_n),
          .start    (start),
          .req_valid(walk_valid[bank]),
          .req_ready(mreq_ready[bank]),
          .req_set  (walk_set[bank*SET_W+:SET_W]),
          .req_way  (mreq_way[bank*WAY_W+:WAY_W]),
          .rsp_valid(mrsp_valid[bank] && (state_reg == ST_WALK)),
          .rsp_retry(mrsp_retry[bank]),
          .rsp_set  (mrsp_set[bank*SET_W+:SET_W]),
          .rsp_way  (mrsp_way[bank*WAY_W+:WAY_W]),
          .done     (walk_done[bank])
      );
    end
  endgenerate

  // ==========================================================================
  // NT buffer walk
  // ==========================================================================
  // After the sets, bank 0 visits the 64 NT buffer entries one at a time. The
  // entry number rides in the set field above the bank bits, and a visit to
  // an entry in use is repeated until it is answered without a retry.
  reg [`GK_NT_W-1:0] nt_slot_reg;
  reg                nt_req_reg;
  reg                nt_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      nt_slot_reg <= {`GK_NT_W{1'b0}};
      nt_req_reg  <= 1'b0;
      nt_end_reg  <= 1'b0;
    end else if (state_reg != ST_NT) begin
      nt_slot_reg <= {`GK_NT_W{1'b0}};
      nt_req_reg  <= (state_reg == ST_WALK) && (&walk_done);
      nt_end_reg  <= 1'b0;
    end else begin
      if (nt_req_reg && mreq_ready[0]) begin
        nt_req_reg <= 1'b0;
      end
      if (mrsp_valid[0]) begin
        if (!mrsp_retry[0]) begin
          nt_slot_reg <= nt_slot_reg + 1'b1;
          nt_end_reg  <= &nt_slot_reg;
        end
        nt_req_reg <= mrsp_retry[0] || !(&nt_slot_reg);
      end
    end
  end

  reg [SET_W-1:0] nt_set;
  always @(*) begin
    nt_set = {SET_W{1'b0}};
    nt_set[`GK_BANK_W+:`GK_NT_W] = nt_slot_reg;
  end

  assign mreq_nt = (state_reg == ST_NT);
  assign mreq_valid = (state_reg == ST_NT) ? {{(BANKS - 1) {1'b0}}, nt_req_reg} : walk_valid;
  assign mreq_set = (state_reg == ST_NT) ? {{((BANKS - 1) * SET_W) {1'b0}}, nt_set} : walk_set;

  // ==========================================================================
  // Dispatches still queued in the fill engine
  // ==========================================================================
  // Each bank queue is first in, first out, so once as many pops as there
  // were queued dispatches at the end of the walk have been seen, every
  // write-back of the walk holds a record.
  reg     [BANKS*CREDIT_W-1:0] queued_reg;
  reg     [BANKS*CREDIT_W-1:0] drain_reg;
  reg     [BANKS*CREDIT_W-1:0] queued_next;
  reg     [BANKS*CREDIT_W-1:0] drain_next;
  reg     [         BANKS-1:0] drain_empty;

  integer                      index;
  always @(*) begin
    for (index = 0; index < BANKS; index = index + 1) begin
      queued_next[index*CREDIT_W+:CREDIT_W] = queued_reg[index*CREDIT_W+:CREDIT_W] +
          {{(CREDIT_W - 1) {1'b0}}, fe_valid[index]} - {{(CREDIT_W - 1) {1'b0}}, fe_credit[index]};
      if ((state_reg == ST_WALK) || (state_reg == ST_NT)) begin
        drain_next[index*CREDIT_W+:CREDIT_W] = queued_next[index*CREDIT_W+:CREDIT_W];
      end else if (fe_credit[index] && (drain_reg[index*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}})) begin
        drain_next[index*CREDIT_W+:CREDIT_W] = drain_reg[index*CREDIT_W+:CREDIT_W] -
            {{(CREDIT_W - 1) {1'b0}}, 1'b1};
      end else begin
        drain_next[index*CREDIT_W+:CREDIT_W] = drain_reg[index*CREDIT_W+:CREDIT_W];
      end
      drain_empty[index] = (drain_next[index*CREDIT_W+:CREDIT_W] == {CREDIT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg <= {BANKS * CREDIT_W{1'b0}};
      drain_reg  <= {BANKS * CREDIT_W{1'b0}};
    end else begin
      queued_reg <= queued_next;
      drain_reg  <= drain_next;
    end
  end

  // ==========================================================================
  // Write-back records live at the end of the walk
  // ==========================================================================
  // A record that ends is never reallocated in the same cycle, so a live bit
  // that falls once marks the end of the record the snapshot took.
  reg [`GK_WB_RECORDS-1:0] pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {`GK_WB_RECORDS{1'b0}};
    end else if (state_reg == ST_SNAP) begin
      pending_reg <= wb_live;
    end else begin
      pending_reg <= pending_reg & wb_live;
    end
  end

  // ==========================================================================
  // Operation sequence
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (mt_start) begin
            state_reg <= ST_WALK;
          end
        end
        ST_WALK: begin
          if (&walk_done) begin
            state_reg <= ST_NT;
          end
        end
        ST_NT: begin
          if (nt_end_reg) begin
            state_reg <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (&drain_empty) begin
            state_reg <= ST_SNAP;
          end
        end
        ST_SNAP: begin
          state_reg <= ST_WAIT;
        end
        ST_WAIT: begin
          if (pending_reg == {`GK_WB_RECORDS{1'b0}}) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign mt_busy = (state_reg != ST_IDLE);
  assign mt_done = (state_reg == ST_WAIT) && (pending_reg == {`GK_WB_RECORDS{1'b0}});

endmodule
