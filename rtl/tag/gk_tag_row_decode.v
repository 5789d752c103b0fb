// ============================================================================
// gk_tag_row_decode.v : SECDED check and repair of a tag row
// ============================================================================
`include "gk_defs.vh"

module gk_tag_row_decode #(
    parameter WAYS   = `GK_WAYS,
    parameter TAG_W  = 23,
    parameter ID_CHK = 7,
    parameter ST_CHK = 7
) (
    input  wire [WAYS*(TAG_W+`GK_PART_W+1+ID_CHK+2*`GK_SUBS+1+`GK_PART_W+ST_CHK)+4-1:0] raw,
    output reg  [                               WAYS*(TAG_W+`GK_PART_W+2*`GK_SUBS+1):0] row,
    output wire [                                                          15*WAYS+1:0] errors
);

  // ==========================================================================
  // Layout
  // ==========================================================================
  localparam ID_W = TAG_W + `GK_PART_W;
  localparam ST_W = 2 * `GK_SUBS + 1;
  localparam WAY_BITS = ID_W + ST_W;
  localparam RAW_ID_W = ID_W + 1;
  localparam RAW_ST_W = ST_W + `GK_PART_W;
  localparam CODE_BITS = RAW_ID_W + ID_CHK + RAW_ST_W + ST_CHK;
  localparam FLAG_CHK = 3;
  localparam FLAG_AT = WAYS * CODE_BITS;

  // ==========================================================================
  // Codeword checks
  // ==========================================================================
  wire [WAYS*RAW_ID_W-1:0] id_data;
  wire [WAYS*RAW_ST_W-1:0] st_data;
  wire [         WAYS-1:0] id_single;
  wire [         WAYS-1:0] id_double;
  wire [         WAYS-1:0] st_single;
  wire [         WAYS-1:0] st_double;
  wire                     flag_data;
  wire                     flag_single;
  wire                     flag_double;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      // Syndromes are not logged
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ID_CHK-1:0] id_syndrome;
      wire [ST_CHK-1:0] st_syndrome;
      /* verilator lint_on UNUSEDSIGNAL */

      gk_secded_dec #(
          .DATA_W (RAW_ID_W),
          .CHECK_W(ID_CHK)
      ) u_id (
          .data      (raw[w*CODE_BITS+:RAW_ID_W]),
          .check     (raw[w*CODE_BITS+RAW_ID_W+:ID_CHK]),
          .data_out  (id_data[w*RAW_ID_W+:RAW_ID_W]),
          .single_err(id_single[w]),
          .double_err(id_double[w]),
          .syndrome  (id_syndrome)
      );

      gk_secded_dec #(
          .DATA_W (RAW_ST_W),
          .CHECK_W(ST_CHK)
      ) u_state (
          .data      (raw[w*CODE_BITS+RAW_ID_W+ID_CHK+:RAW_ST_W]),
          .check     (raw[w*CODE_BITS+RAW_ID_W+ID_CHK+RAW_ST_W+:ST_CHK]),
          .data_out  (st_data[w*RAW_ST_W+:RAW_ST_W]),
          .single_err(st_single[w]),
          .double_err(st_double[w]),
          .syndrome  (st_syndrome)
      );
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [FLAG_CHK-1:0] flag_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  gk_secded_dec #(
      .DATA_W (1),
      .CHECK_W(FLAG_CHK)
  ) u_flag (
      .data      (raw[FLAG_AT]),
      .check     (raw[FLAG_AT+1+:FLAG_CHK]),
      .data_out  (flag_data),
      .single_err(flag_single),
      .double_err(flag_double),
      .syndrome  (flag_syndrome)
  );

  // ==========================================================================
  // Repair
  // ==========================================================================
  // A lost identity invalidates the way, and poisons the set when the way
  // held dirty data or its state is lost too. A lost state word with a good
  // identity poisons every subsector (valid 0, dirty 1) of a present way and
  // leaves an empty way empty.
  reg [WAYS-1:0] id_present;
  reg [WAYS-1:0] st_present;
  reg [WAYS-1:0] dirty_any;
  reg [WAYS-1:0] lost_dirty;
  reg [`GK_PART_W-1:0] id_part;
  reg [`GK_PART_W-1:0] st_part;

  integer i;
  always @(*) begin
    for (i = 0; i < WAYS; i = i + 1) begin
      id_present[i] = id_data[i*RAW_ID_W+ID_W];
      st_present[i] = |st_data[i*RAW_ST_W+:2*`GK_SUBS];
      dirty_any[i] = |st_data[i*RAW_ST_W+`GK_SUBS+:`GK_SUBS];
      lost_dirty[i] = id_double[i] && (st_double[i] || dirty_any[i]);

      row[i*WAY_BITS+:ID_W] = id_data[i*RAW_ID_W+:ID_W];
      if (id_double[i]) begin
        row[i*WAY_BITS+ID_W+:ST_W] = {ST_W{1'b0}};
      end else if (st_double[i] && id_present[i]) begin
        row[i*WAY_BITS+ID_W+:ST_W] = {1'b0, {`GK_SUBS{1'b1}}, {`GK_SUBS{1'b0}}};
      end else if (st_double[i]) begin
        row[i*WAY_BITS+ID_W+:ST_W] = {ST_W{1'b0}};
      end else begin
        row[i*WAY_BITS+ID_W+:ST_W] = st_data[i*RAW_ST_W+:ST_W];
      end
    end
    row[WAYS*WAY_BITS] = flag_data || flag_double || (|lost_dirty);
  end

  // ==========================================================================
  // Error record
  // ==========================================================================
  // counted and owner say whether and for which partition the way was in
  // the occupancy before the error, from whichever word survived. With both
  // words lost they are trusted only when the two damaged words agree. The
  // valid count is taken from the state word as read, because nothing else
  // holds it.
  reg     [              WAYS-1:0] counted;
  reg     [   WAYS*`GK_PART_W-1:0] owner;
  reg     [WAYS*(`GK_SUB_W+1)-1:0] valid_count;
  integer                          sub;

  always @(*) begin
    for (i = 0; i < WAYS; i = i + 1) begin
      id_part = id_data[i*RAW_ID_W+TAG_W+:`GK_PART_W];
      st_part = st_data[i*RAW_ST_W+ST_W+:`GK_PART_W];
      if (id_double[i] && st_double[i]) begin
        counted[i] = id_present[i] && (id_part == st_part);
      end else if (st_double[i]) begin
        counted[i] = id_present[i];
      end else begin
        counted[i] = st_present[i];
      end
      owner[i*`GK_PART_W+:`GK_PART_W] = (id_double[i] && !st_double[i]) ? st_part : id_part;
      valid_count[i*(`GK_SUB_W+1)+:`GK_SUB_W+1] = {(`GK_SUB_W + 1) {1'b0}};
      for (sub = 0; sub < `GK_SUBS; sub = sub + 1) begin
        valid_count[i*(`GK_SUB_W+1)+:`GK_SUB_W+1] = valid_count[i*(`GK_SUB_W+1)+:`GK_SUB_W+1] +
            {{`GK_SUB_W{1'b0}}, st_data[i*RAW_ST_W+sub] && counted[i]};
      end
    end
  end

  assign errors = {
    valid_count,
    owner,
    counted,
    dirty_any,
    flag_double,
    flag_single,
    st_double,
    id_double,
    st_single,
    id_single
  };

endmodule
