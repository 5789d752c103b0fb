// ============================================================================
// gk_tag_fixup.v : fix-up requests entering a tag bank
// ============================================================================
`include "gk_defs.vh"

module gk_tag_fixup #(
    parameter BANK    = 0,
    parameter WAY_W   = `GK_WAY_W,
    parameter INFO_W  = 80,
    parameter I_OP    = 7,
    parameter I_SSADDR = 11,
    parameter I_TAG   = 57,
    parameter I_INTERNAL = 79
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Request from the fill engine, shared by the banks
    // ------------------------------------------------------------------------
    input  wire                    fix_valid,
    output wire                    fix_ready,
    input  wire [`GK_SSADDR_W-1:0] fix_ssaddr,
    input  wire [       WAY_W-1:0] fix_way,
    output wire                    fix_done,

    // ------------------------------------------------------------------------
    // Internal lookup, entering in place of a maintenance visit
    // ------------------------------------------------------------------------
    output wire              inject_valid,
    output reg  [INFO_W-1:0] inject_info,
    input  wire              inject_taken,
    input  wire              result_done,
    input  wire              result_retry
);

  localparam [`GK_BANK_W-1:0] BANK_ID = BANK;

  // ==========================================================================
  // Pending and in-flight request
  // ==========================================================================
  reg                     pend_reg;
  reg                     flight_reg;
  reg  [`GK_SSADDR_W-1:0] ssaddr_reg;
  reg  [       WAY_W-1:0] way_reg;

  wire                    mine = fix_valid && (fix_ssaddr[`GK_SUB_W+:`GK_BANK_W] == BANK_ID);
  wire                    take = mine && !pend_reg && !flight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg   <= 1'b0;
      flight_reg <= 1'b0;
      ssaddr_reg <= {`GK_SSADDR_W{1'b0}};
      way_reg    <= {WAY_W{1'b0}};
    end else begin
      if (take) begin
        pend_reg   <= 1'b1;
        ssaddr_reg <= fix_ssaddr;
        way_reg    <= fix_way;
      end else if (pend_reg && inject_taken) begin
        pend_reg   <= 1'b0;
        flight_reg <= 1'b1;
      end else if (flight_reg && result_retry) begin
        pend_reg   <= 1'b1;
        flight_reg <= 1'b0;
      end else if (flight_reg && result_done) begin
        flight_reg <= 1'b0;
      end
    end
  end

  // The way rides in the port tag field, as a maintenance visit's does
  always @(*) begin
    inject_info                         = {INFO_W{1'b0}};
    inject_info[I_INTERNAL]             = 1'b1;
    inject_info[I_OP+:`GK_OP_W]         = `GK_OP_FIXUP;
    inject_info[I_SSADDR+:`GK_SSADDR_W] = ssaddr_reg;
    inject_info[I_TAG+:WAY_W]           = way_reg;
  end

  assign fix_ready    = take;
  assign fix_done     = flight_reg && result_done;
  assign inject_valid = pend_reg;

endmodule
