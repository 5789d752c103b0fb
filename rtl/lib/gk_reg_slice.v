// ============================================================================
// gk_reg_slice.v : two-entry register slice with registered ready
// ============================================================================
module gk_reg_slice #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire             second_valid,
    output wire [WIDTH-1:0] second_data
);

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Every input bit loads only the front register, which samples the bus in
  // each cycle that ready is high. A beat left in the front when the next
  // one is sampled moves to the hold register, which is older and leaves
  // first. Ready is the registered state of an empty hold register.
  reg              ready_reg;
  reg              front_valid_reg;
  reg  [WIDTH-1:0] front_data_reg;
  reg              hold_valid_reg;
  reg  [WIDTH-1:0] hold_data_reg;
  wire             pop;
  wire             front_pop;
  wire             hold_pop;
  wire             hold_load;
  wire             hold_valid_next;

  assign pop             = out_valid && out_ready;
  assign front_pop       = pop && !hold_valid_reg;
  assign hold_pop        = pop && hold_valid_reg;
  assign hold_load       = ready_reg && front_valid_reg && !front_pop;
  assign hold_valid_next = hold_load || (hold_valid_reg && !hold_pop);

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg       <= 1'b0;
      front_valid_reg <= 1'b0;
      hold_valid_reg  <= 1'b0;
    end else begin
      ready_reg      <= !hold_valid_next;
      hold_valid_reg <= hold_valid_next;
      if (ready_reg) begin
        front_valid_reg <= in_valid;
      end else if (front_pop) begin
        front_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ready_reg) begin
      front_data_reg <= in_data;
    end
    if (hold_load) begin
      hold_data_reg <= front_data_reg;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign in_ready     = ready_reg;
  assign out_valid    = hold_valid_reg || front_valid_reg;
  assign out_data     = hold_valid_reg ? hold_data_reg : front_data_reg;
  assign second_valid = hold_valid_reg && front_valid_reg;
  assign second_data  = front_data_reg;

endmodule
