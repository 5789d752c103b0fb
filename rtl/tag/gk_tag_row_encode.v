// ============================================================================
// gk_tag_row_encode.v : SECDED check bits for a tag row
// ============================================================================
`include "gk_defs.vh"

module gk_tag_row_encode #(
    parameter WAYS   = `GK_WAYS,
    parameter TAG_W  = 23,
    parameter ID_CHK = 7,
    parameter ST_CHK = 7
) (
    input wire [WAYS*(TAG_W+`GK_PART_W+2*`GK_SUBS+1):0] row,
    output wire [WAYS*(TAG_W+`GK_PART_W+1+ID_CHK+2*`GK_SUBS+1+`GK_PART_W+ST_CHK)+4-1:0] raw
);

  localparam ID_W = TAG_W + `GK_PART_W;
  localparam ST_W = 2 * `GK_SUBS + 1;
  localparam WAY_BITS = ID_W + ST_W;
  localparam RAW_ID_W = ID_W + 1;
  localparam RAW_ST_W = ST_W + `GK_PART_W;
  localparam CODE_BITS = RAW_ID_W + ID_CHK + RAW_ST_W + ST_CHK;
  localparam FLAG_CHK = 3;
  localparam FLAG_AT = WAYS * CODE_BITS;

  // The identity word carries the presence and the state word a copy of the
  // partition, so either word alone names the count that the way is in
  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire [    ID_W-1:0] identity = row[w*WAY_BITS+:ID_W];
      wire [    ST_W-1:0] state = row[w*WAY_BITS+ID_W+:ST_W];
      wire                present = |state[0+:2*`GK_SUBS];
      wire [RAW_ID_W-1:0] id_data = {present, identity};
      wire [RAW_ST_W-1:0] st_data = {identity[TAG_W+:`GK_PART_W], state};

      assign raw[w*CODE_BITS+:RAW_ID_W] = id_data;
      assign raw[w*CODE_BITS+RAW_ID_W+ID_CHK+:RAW_ST_W] = st_data;

      gk_secded_enc #(
          .DATA_W (RAW_ID_W),
          .CHECK_W(ID_CHK)
      ) u_id (
          .data (id_data),
          .check(raw[w*CODE_BITS+RAW_ID_W+:ID_CHK])
      );

      gk_secded_enc #(
          .DATA_W (RAW_ST_W),
          .CHECK_W(ST_CHK)
      ) u_state (
          .data (st_data),
          .check(raw[w*CODE_BITS+RAW_ID_W+ID_CHK+RAW_ST_W+:ST_CHK])
      );
    end
  endgenerate

  assign raw[FLAG_AT] = row[WAYS*WAY_BITS];

  gk_secded_enc #(
      .DATA_W (1),
      .CHECK_W(FLAG_CHK)
  ) u_flag (
      .data (row[WAYS*WAY_BITS]),
      .check(raw[FLAG_AT+1+:FLAG_CHK])
  );

endmodule
