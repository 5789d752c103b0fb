// ============================================================================
// gk_far_regulator_chk.sv : deficit and grant checks for the far regulator
// ============================================================================
module gk_far_regulator_chk #(
    parameter int NUM_PART = 16,
    parameter int DEF_W    = 11
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NUM_PART-1:0] work,
    input logic [NUM_PART-1:0] held,
    input logic [NUM_PART-1:0] eligible,
    input logic                ignore_tokens,
    input logic                ready,
    input logic                grant_valid,
    input logic [NUM_PART-1:0] rr_grant,
    input logic                refill,
    input logic [NUM_PART-1:0] candidate,
    input logic [NUM_PART-1:0] absent_gain,
    input logic [   DEF_W-1:0] deficit_reg  [NUM_PART],
    input logic [   DEF_W-1:0] quantum      [NUM_PART]
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Port never idles while work waits
  // ==========================================================================
  // A cycle with room and work either grants or refills the deficits
  assert property (ready && (|work) && !grant_valid |-> refill)
  else $error("far regulator: work and room, but neither a grant nor a refill");

  // ==========================================================================
  // Deficits
  // ==========================================================================
  for (genvar gpart = 0; gpart < NUM_PART; gpart++) begin : g_part
    assert property (grant_valid && rr_grant[gpart] |-> deficit_reg[gpart] >= 4)
    else $error("far regulator: partition %0d granted with deficit %0d", gpart, deficit_reg[gpart]);

    assert property (refill && (candidate[gpart] || absent_gain[gpart]) |->
                     (int'(deficit_reg[gpart]) + int'(quantum[gpart])) < (1 << DEF_W))
    else $error("far regulator: deficit of partition %0d overflows", gpart);

    // Only a partition that holds tracker entries and has no work gains
    // while absent, and then to less than two quanta
    assert property (absent_gain[gpart] |-> held[gpart] && !work[gpart])
    else $error("far regulator: partition %0d gains while absent without held entries", gpart);

    // While tokens decide the candidates, only an eligible partition gains
    assert property (absent_gain[gpart] |-> ignore_tokens || eligible[gpart] ||
                                            !(|(work & eligible)))
    else $error("far regulator: ineligible partition %0d gains while tokens decide", gpart);

    logic [DEF_W:0] two_quanta;
    always_ff @(posedge clk) two_quanta <= {quantum[gpart], 1'b0};

    assert property (refill && absent_gain[gpart] |=> {1'b0, deficit_reg[gpart]} < two_quanta)
    else $error("far regulator: absent partition %0d holds two quanta or more", gpart);
  end

  cover property (refill && (|absent_gain));

endmodule

bind gk_far_regulator gk_far_regulator_chk #(
    .NUM_PART(NUM_PART),
    .DEF_W   (DEF_W)
) u_far_regulator_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .work         (work),
    .held         (held),
    .eligible     (eligible),
    .ignore_tokens(ignore_tokens),
    .ready        (ready),
    .grant_valid  (grant_valid),
    .rr_grant     (rr_grant),
    .refill       (refill),
    .candidate    (candidate),
    .absent_gain  (absent_gain),
    .deficit_reg  (deficit_reg),
    .quantum      (quantum)
);
