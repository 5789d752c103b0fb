// ============================================================================
// gk_regs_chk.sv : APB and control checks for gk_regs
// ============================================================================
module gk_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic        mt_start,
    input logic        spclr_valid,
    input logic        commit_busy,
    input logic        maint_busy,
    input logic        irq,
    input logic        irq_next,
    input logic        spclr_busy,
    input logic        log_valid,
    input logic        log_overflow
);

  // ==========================================================================
  // APB
  // ==========================================================================
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0);

  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |=> pready);

  a_error_in_access :
  assert property (@(posedge clk) rst_n && pslverr |-> psel && penable && pready);

  a_read_data_idle :
  assert property (@(posedge clk) rst_n && !(psel && penable && pready && !pwrite) |-> prdata == '0);

  a_setup_then_access :
  assert property (@(posedge clk) rst_n && psel && !penable ##1 rst_n
                   |-> psel && penable && paddr == $past(
      paddr
  ) && pwrite == $past(
      pwrite
  ) && pwdata == $past(
      pwdata
  ));

  a_wait_held :
  assert property (@(posedge clk) rst_n && psel && penable && !pready ##1 rst_n
                   |-> psel && penable && $stable(
      {paddr, pwrite, pwdata}
  ));

  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {pready, pslverr, irq, mt_start, spclr_valid}
  ));

  // ==========================================================================
  // Control
  // ==========================================================================
  a_one_operation :
  assert property (@(posedge clk) rst_n |-> !(commit_busy && maint_busy));

  a_start_pulse :
  assert property (@(posedge clk) rst_n && mt_start ##1 rst_n |-> !mt_start);

  a_poison_clear_pulse :
  assert property (@(posedge clk) rst_n && spclr_valid ##1 rst_n |-> !spclr_valid);

  a_irq_registered :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> irq == $past(irq_next));

  // ==========================================================================
  // Error log and poison clear
  // ==========================================================================
  a_poison_clear_busy :
  assert property (@(posedge clk) rst_n && spclr_valid |-> spclr_busy);

  a_overflow_needs_entry :
  assert property (@(posedge clk) rst_n && log_overflow |-> log_valid);

endmodule

bind gk_regs gk_regs_chk u_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (s_apb_psel),
    .penable     (s_apb_penable),
    .pwrite      (s_apb_pwrite),
    .paddr       (s_apb_paddr),
    .pwdata      (s_apb_pwdata),
    .pready      (s_apb_pready),
    .prdata      (s_apb_prdata),
    .pslverr     (s_apb_pslverr),
    .mt_start    (mt_start),
    .spclr_valid (spclr_valid),
    .commit_busy (commit_busy),
    .maint_busy  (maint_busy_reg),
    .irq         (irq),
    .irq_next    (|(int_status & int_enable)),
    .spclr_busy  (spclr_busy),
    .log_valid   (log_valid),
    .log_overflow(log_overflow)
);
