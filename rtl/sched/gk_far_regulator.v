// ============================================================================
// gk_far_regulator.v : far-memory token buckets and deficit round robin
// ============================================================================
`include "gk_defs.vh"

module gk_far_regulator #(
    parameter NUM_PART = `GK_NUM_PART
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    input wire [NUM_PART*`GK_SHARE_W-1:0] cfg_share,

    // ------------------------------------------------------------------------
    // Candidates and grant
    // ------------------------------------------------------------------------
    input  wire [  NUM_PART-1:0] work,
    input  wire [  NUM_PART-1:0] held,
    input  wire                  ignore_tokens,
    input  wire                  ready,
    output wire                  grant_valid,
    output wire [`GK_PART_W-1:0] grant_part,
    output wire [  NUM_PART-1:0] eligible
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam SHARE_W = `GK_SHARE_W;
  localparam PART_W = `GK_PART_W;
  localparam SUM_W = SHARE_W + PART_W;
  localparam TOK_W = SUM_W + 6;
  localparam DEF_W = SHARE_W + 3;
  localparam [DEF_W-1:0] XFER_BEATS = 4;

  integer                  part;

  // ==========================================================================
  // Share arithmetic
  // ==========================================================================
  // Two register stages, so every rate of a commit takes effect in one cycle:
  // the sum first, then the cap, each bucket's gain less cost and the
  // eligibility against the cost.
  reg        [SHARE_W-1:0] stage_share_reg                                [0:NUM_PART-1];
  reg        [  SUM_W-1:0] sum_reg;
  reg        [  SUM_W-1:0] sum_next;
  reg        [SHARE_W-1:0] share_reg                                      [0:NUM_PART-1];
  reg signed [    TOK_W:0] lean_reg                                       [0:NUM_PART-1];
  reg        [  TOK_W-1:0] cap_reg;
  reg        [  TOK_W-1:0] cap_less_cost_reg;
  wire       [  TOK_W-1:0] sum_wide = {{(TOK_W - SUM_W) {1'b0}}, sum_reg};

  always @(*) begin
    sum_next = {SUM_W{1'b0}};
    for (part = 0; part < NUM_PART; part = part + 1) begin
      sum_next = sum_next + {{PART_W{1'b0}}, cfg_share[part*SHARE_W+:SHARE_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_reg           <= {SUM_W{1'b0}};
      cap_reg           <= {TOK_W{1'b0}};
      cap_less_cost_reg <= {TOK_W{1'b0}};
      for (part = 0; part < NUM_PART; part = part + 1) begin
        stage_share_reg[part] <= {SHARE_W{1'b0}};
        share_reg[part]       <= {SHARE_W{1'b0}};
        lean_reg[part]        <= {(TOK_W + 1) {1'b0}};
      end
    end else begin
      sum_reg           <= sum_next;
      cap_reg           <= sum_wide << 6;
      cap_less_cost_reg <= (sum_wide << 6) - (sum_wide << 2);
      for (part = 0; part < NUM_PART; part = part + 1) begin
        stage_share_reg[part] <= cfg_share[part*SHARE_W+:SHARE_W];
        share_reg[part] <= stage_share_reg[part];
        lean_reg[part] <= $signed(
            {{(TOK_W + 1 - SHARE_W) {1'b0}}, stage_share_reg[part]}
        ) - $signed(
            {1'b0, sum_wide << 2}
        );
      end
    end
  end

  // ==========================================================================
  // Eligibility and candidates
  // ==========================================================================
  reg [TOK_W-1:0] bucket_reg[0:NUM_PART-1];
  reg [DEF_W-1:0] deficit_reg[0:NUM_PART-1];
  reg [NUM_PART-1:0] eligible_reg;
  reg [NUM_PART-1:0] funded;
  wire [NUM_PART-1:0] eligible_work = work & eligible_reg;
  wire tokens_off = ignore_tokens || !(|eligible_work);
  wire [NUM_PART-1:0] candidate = tokens_off ? work : eligible_work;

  // A share-0 candidate is funded only when every candidate has share 0,
  // so a deficit left from such a turn cannot pass the others.
  reg zero_only;
  always @(*) begin
    zero_only = 1'b1;
    for (part = 0; part < NUM_PART; part = part + 1) begin
      if (candidate[part] && (share_reg[part] != {SHARE_W{1'b0}})) begin
        zero_only = 1'b0;
      end
    end
    for (part = 0; part < NUM_PART; part = part + 1) begin
      funded[part] = candidate[part] && (deficit_reg[part] >= XFER_BEATS) &&
          (zero_only || (share_reg[part] != {SHARE_W{1'b0}}));
    end
  end

  assign eligible = eligible_reg;

  // ==========================================================================
  // Deficit round robin
  // ==========================================================================
  wire [NUM_PART-1:0] rr_grant;
  wire [  PART_W-1:0] rr_idx;
  wire                any_funded = |funded;
  wire                refill = !any_funded && (|candidate);

  gk_rr_arb #(
      .N    (NUM_PART),
      .IDX_W(PART_W)
  ) u_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (funded),
      .advance  (grant_valid),
      .grant    (rr_grant),
      .grant_idx(rr_idx)
  );

  assign grant_valid = ready && any_funded;
  assign grant_part  = rr_idx;

  // Quanta keep the shares' ratio, scaled by a power of two so the largest
  // candidate quantum covers one transfer and a refill always funds someone.
  reg big_share;
  reg mid_share;
  reg [1:0] quantum_shift;
  reg [DEF_W-1:0] quantum[0:NUM_PART-1];

  always @(*) begin
    big_share = 1'b0;
    mid_share = 1'b0;
    for (part = 0; part < NUM_PART; part = part + 1) begin
      if (candidate[part]) begin
        big_share = big_share || (share_reg[part] >= 8'd4);
        mid_share = mid_share || (share_reg[part] >= 8'd2);
      end
    end
    quantum_shift = big_share ? 2'd0 : (mid_share ? 2'd1 : 2'd2);
    for (part = 0; part < NUM_PART; part = part + 1) begin
      quantum[part] = zero_only ? XFER_BEATS
                                : ({{(DEF_W - SHARE_W) {1'b0}}, share_reg[part]} << quantum_shift);
    end
  end

  // A partition whose work is absent at a refill while it holds tracker
  // entries still gains its quantum while it holds less than one, so it
  // never reaches two. Its next miss is on the way and would otherwise find
  // its turns given away. Eligibility counts only while tokens decide the
  // candidates, as it does for the partitions with work.
  reg [NUM_PART-1:0] absent_gain;

  always @(*) begin
    for (part = 0; part < NUM_PART; part = part + 1) begin
      absent_gain[part] = held[part] && !work[part] && (tokens_off || eligible_reg[part]) &&
          !zero_only &&
          (deficit_reg[part] < quantum[part]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (part = 0; part < NUM_PART; part = part + 1) begin
        deficit_reg[part] <= {DEF_W{1'b0}};
      end
    end else begin
      for (part = 0; part < NUM_PART; part = part + 1) begin
        if (grant_valid && rr_grant[part]) begin
          deficit_reg[part] <= deficit_reg[part] - XFER_BEATS;
        end else if (refill && (candidate[part] || absent_gain[part])) begin
          deficit_reg[part] <= deficit_reg[part] + quantum[part];
        end
      end
    end
  end

  // ==========================================================================
  // Token buckets
  // ==========================================================================
  // Gain, cap, then the cost of a transfer issued in the cycle, floored at
  // zero. Both outcomes and their eligibility against the next cost are
  // found before the grant, so the grant only steers a mux and the compare
  // stays off the grant path.
  reg        [     TOK_W:0] gained;
  reg signed [   TOK_W+1:0] spent;
  reg                       over_cap;
  reg        [   TOK_W-1:0] keep_value                [0:NUM_PART-1];
  reg        [   TOK_W-1:0] spend_value               [0:NUM_PART-1];
  reg        [NUM_PART-1:0] keep_eligible;
  reg        [NUM_PART-1:0] spend_eligible;
  wire       [   TOK_W-1:0] cost_next = sum_wide << 2;

  always @(*) begin
    for (part = 0; part < NUM_PART; part = part + 1) begin
      gained = {1'b0, bucket_reg[part]} + {{(TOK_W + 1 - SHARE_W) {1'b0}}, share_reg[part]};
      spent = $signed({2'b00, bucket_reg[part]}) + $signed({lean_reg[part][TOK_W], lean_reg[part]});
      over_cap = (gained > {1'b0, cap_reg});
      keep_value[part] = over_cap ? cap_reg : gained[TOK_W-1:0];
      if (over_cap) begin
        spend_value[part] = cap_less_cost_reg;
      end else if (spent[TOK_W+1]) begin
        spend_value[part] = {TOK_W{1'b0}};
      end else begin
        spend_value[part] = spent[TOK_W-1:0];
      end
      keep_eligible[part]  = (keep_value[part] >= cost_next);
      spend_eligible[part] = (spend_value[part] >= cost_next);
    end
  end

  // Empty buckets against a zero cost after reset are eligible
  always @(posedge clk) begin
    if (!rst_n) begin
      eligible_reg <= {NUM_PART{1'b1}};
      for (part = 0; part < NUM_PART; part = part + 1) begin
        bucket_reg[part] <= {TOK_W{1'b0}};
      end
    end else begin
      for (part = 0; part < NUM_PART; part = part + 1) begin
        if (grant_valid && rr_grant[part]) begin
          bucket_reg[part]   <= spend_value[part];
          eligible_reg[part] <= spend_eligible[part];
        end else begin
          bucket_reg[part]   <= keep_value[part];
          eligible_reg[part] <= keep_eligible[part];
        end
      end
    end
  end

endmodule
