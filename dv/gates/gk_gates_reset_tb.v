// ============================================================================
// gk_gates_reset_tb.v : unit netlist leaving reset from X
// ============================================================================
`timescale 1ns / 1ps

module gk_gates_reset_tb;

  localparam PERIOD = 3.0;
  localparam CHECK_CYCLES = 1200;
  localparam MAX_REPORTS = 20;

  reg     clk;
  reg     rst_n;
  reg     random_inputs;
  integer seed;
  integer cycle;
  integer errors;

  // Ports, instance, input drive and control output check of the unit
  `include "gk_gates_dut.vh"

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // ==========================================================================
  // Reset and check
  // ==========================================================================
  // Every flop and the macro outputs start at X. rst_n is low for exactly one
  // rising edge, the shortest reset that the specification allows. Inputs
  // change a tenth of a period after each edge and the outputs are sampled
  // at the falling edge.
  initial begin
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    random_inputs = $test$plusargs("random");
    rst_n         = 1'b0;
    drive_inputs(1'b0);

    @(posedge clk);
    #(PERIOD / 10);
    rst_n = 1'b1;

    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs;
      @(posedge clk);
      #(PERIOD / 10);
      drive_inputs(random_inputs);
    end

    if (errors == 0) begin
      $write("PASS %0s: control outputs known in %0d cycles after reset", UNIT_NAME, CHECK_CYCLES);
    end else begin
      $write("FAIL %0s: %0d unknown control output values after reset", UNIT_NAME, errors);
    end
    if (random_inputs) begin
      $display(", random inputs");
    end else begin
      $display(", inputs at zero");
    end
    $finish;
  end

  // ==========================================================================
  // Report of one unknown output
  // ==========================================================================
  task report_unknown;
    input [8*40-1:0] name;
    begin
      errors = errors + 1;
      if (errors <= MAX_REPORTS) begin
        $display("X or Z on %0s in cycle %0d after reset", name, cycle);
      end
    end
  endtask

endmodule
