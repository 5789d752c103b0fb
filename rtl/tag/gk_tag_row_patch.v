// ============================================================================
// gk_tag_row_patch.v : one-way update applied to a decoded tag row
// ============================================================================
module gk_tag_row_patch #(
    parameter WAYS     = 16,
    parameter WAY_W    = 4,
    parameter WAY_BITS = 60
) (
    input  wire [WAYS*WAY_BITS:0] row,
    input  wire                   apply,
    input  wire                   way_write,
    input  wire [      WAY_W-1:0] way,
    input  wire [   WAY_BITS-1:0] bits,
    input  wire                   flag_clear,
    output reg  [WAYS*WAY_BITS:0] row_out
);

  localparam FLAG_AT = WAYS * WAY_BITS;

  integer w;
  always @(*) begin
    row_out = row;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (apply && way_write && (way == w[WAY_W-1:0])) begin
        row_out[w*WAY_BITS+:WAY_BITS] = bits;
      end
    end
    if (apply && flag_clear) begin
      row_out[FLAG_AT] = 1'b0;
    end
  end

endmodule
