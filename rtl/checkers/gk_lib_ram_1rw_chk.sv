// ============================================================================
// gk_lib_ram_1rw_chk.sv : access and read-data checks for gk_ram_1rw
// ============================================================================
module gk_lib_ram_1rw_chk #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6,
    parameter int HOLD   = 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] rdata
);

  initial begin
    if (DEPTH < 1) $fatal(1, "gk_ram_1rw: DEPTH %0d is below 1", DEPTH);
    if (ADDR_W < $clog2(DEPTH)) $fatal(1, "gk_ram_1rw: ADDR_W %0d cannot index %0d", ADDR_W, DEPTH);
  end

  // ==========================================================================
  // Shadow of written words
  // ==========================================================================
  // Words never written since time 0 hold random start data and are not
  // compared. The first clock edge is ignored, because the control state
  // that drives the enables is still random until reset has been sampled.
  logic [WIDTH-1:0] shadow       [int unsigned];
  logic             expect_reg;
  logic [WIDTH-1:0] expected_reg;
  logic             read_reg;
  logic             started_reg;

  initial begin
    expect_reg  = 1'b0;
    read_reg    = 1'b0;
    started_reg = 1'b0;
  end

  always @(posedge clk) begin
    started_reg <= 1'b1;
    read_reg <= en && !we;
    expect_reg <= 1'b0;
    if (en && !we && shadow.exists(int'(addr))) begin
      expect_reg   <= 1'b1;
      expected_reg <= shadow[int'(addr)];
    end
    // Associative arrays take no nonblocking assignment, so the shadow is
    // written last with a blocking one.
    /* verilator lint_off BLKSEQ */
    if (started_reg && en && we) shadow[int'(addr)] = wdata;
    /* verilator lint_on BLKSEQ */
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_control_known :
  assert property (@(posedge clk) started_reg |-> !$isunknown(en));

  a_access_known :
  assert property (@(posedge clk) started_reg && en |-> !$isunknown({we, addr}));

  a_address_range :
  assert property (@(posedge clk) started_reg && en |-> int'(addr) < DEPTH);

  a_read_data :
  assert property (@(posedge clk) expect_reg |-> rdata == expected_reg);

  // Without the hold register rdata is valid only in the cycle after a read
  a_read_held :
  assert property (@(posedge clk) started_reg && !read_reg && (HOLD != 0) |-> $stable(rdata));

endmodule

bind gk_ram_1rw gk_lib_ram_1rw_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .HOLD  (HOLD)
) u_lib_ram_1rw_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
