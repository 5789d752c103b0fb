// ============================================================================
// lib_reg_slice_test.sv : gk_reg_slice against a queue model
// ============================================================================
module lib_reg_slice_test #(
    parameter int WIDTH  = 8,
    parameter int CYCLES = 20000,
    parameter int SEED   = 1
) (
    input  logic clk,
    output logic done
);

  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic             second_valid;
  logic [WIDTH-1:0] second_data;

  gk_reg_slice #(
      .WIDTH(WIDTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_data     (in_data),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_data    (out_data),
      .second_valid(second_valid),
      .second_data (second_data)
  );

  // ==========================================================================
  // Stimulus and model
  // ==========================================================================
  // The source follows AXI: a valid beat is held, unchanged, until it is
  // taken, whatever ready does.
  logic        [WIDTH-1:0] model          [$];
  int unsigned             push_percent;
  int unsigned             pop_percent;
  int unsigned             pushes;
  int unsigned             max_count;
  int                      stream_cycles;
  int                      stream_beats;
  bit                      in_reset_exit;
  bit                      stream;
  bit                      in_ready_taken;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) ^ WIDTH'($urandom);
    end
    return word;
  endfunction

  task automatic drive();
    if (!in_valid || in_ready_taken) begin
      in_valid = ($urandom_range(99) < push_percent);
      in_data  = random_word();
    end
    out_ready = ($urandom_range(99) < pop_percent);
  endtask

  // Inputs change at the falling edge and the handshake of the next rising
  // edge is checked and applied to the model 1 ns later
  task automatic check_and_update();
    #1;
    in_ready_taken = 1'b0;
    if (out_valid !== (model.size() > 0))
      $error("%m: out_valid %b with %0d held", out_valid, model.size());
    if (second_valid !== (model.size() > 1))
      $error("%m: second_valid %b with %0d held", second_valid, model.size());
    if (second_valid && second_data !== model[1])
      $error("%m: second_data %h, expected %h", second_data, model[1]);
    if (in_ready && model.size() > 1) $error("%m: in_ready with %0d held", model.size());
    if (!in_reset_exit && !in_ready && model.size() == 0) $error("%m: empty and not ready");
    if (out_valid && out_ready) begin
      if (out_data !== model[0]) $error("%m: out_data %h, expected %h", out_data, model[0]);
      void'(model.pop_front());
    end
    if (in_valid && in_ready) begin
      model.push_back(in_data);
      in_ready_taken = 1'b1;
      pushes++;
      if (stream) stream_beats++;
    end
    if (stream) stream_cycles++;
    in_reset_exit = 1'b0;
    if (model.size() > max_count) max_count = model.size();
  endtask

  initial begin
    done = 1'b0;
    void'($urandom(SEED));
    rst_n          = 1'b0;
    in_valid       = 1'b0;
    in_data        = '0;
    out_ready      = 1'b0;
    in_ready_taken = 1'b0;
    pushes         = 0;
    max_count      = 0;
    stream         = 1'b0;
    stream_cycles  = 0;
    stream_beats   = 0;
    push_percent   = 50;
    pop_percent    = 50;
    repeat (3) @(negedge clk);
    if (in_ready !== 1'b0) $error("%m: in_ready %b in reset", in_ready);
    rst_n         = 1'b1;
    in_reset_exit = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Phases: fill, drain, balanced, and full-rate streaming
      if (cycle % 500 == 0) begin
        stream = 1'b0;
        case ($urandom_range(
            3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 50;
            pop_percent  = 50;
          end
          default: begin
            push_percent = 100;
            pop_percent  = 100;
          end
        endcase
      end

      // Streaming is measured from the tenth cycle of its phase
      if (cycle % 500 == 10 && push_percent == 100) stream = 1'b1;

      // Reset in mid-traffic, then a beat offered in the first cycle after it
      if (cycle == CYCLES / 2) begin
        rst_n          = 1'b0;
        in_valid       = 1'b0;
        out_ready      = 1'b0;
        in_ready_taken = 1'b0;
        @(negedge clk);
        if (in_ready !== 1'b0) $error("%m: in_ready %b in reset", in_ready);
        model.delete();
        rst_n         = 1'b1;
        in_reset_exit = 1'b1;
        in_valid      = 1'b1;
        in_data       = random_word();
        push_percent  = 100;
        pop_percent   = 100;
      end

      drive();
      check_and_update();
      @(negedge clk);
    end

    if (max_count != 2) $error("%m: slice never held two beats (max %0d)", max_count);
    if (stream_cycles == 0) $error("%m: no streaming phase ran");
    else if (stream_beats != stream_cycles)
      $error("%m: %0d beats in %0d streaming cycles", stream_beats, stream_cycles);
    $display("lib_reg_slice_test WIDTH=%0d: %0d beats, %0d of %0d streaming cycles carried a beat",
             WIDTH, pushes, stream_beats, stream_cycles);
    done = 1'b1;
  end

endmodule
