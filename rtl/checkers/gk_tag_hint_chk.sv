// ============================================================================
// gk_tag_hint_chk.sv : held displacement hint checks
// ============================================================================
module gk_tag_hint_chk #(
    parameter int PENDING = 4,
    parameter int INDEX_W = 10
) (
    input logic               clk,
    input logic               rst_n,
    input logic               displace_valid,
    input logic [PENDING-1:0] pend_valid_reg,
    input logic [INDEX_W-1:0] pend_index_reg[PENDING],
    input logic               write_enable,
    input logic [INDEX_W-1:0] write_index
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // No hint overwritten
  // ==========================================================================
  assert property (displace_valid |-> !(&pend_valid_reg))
  else $error("hint slice: displacement arrived with every held entry in use");

  // A held displacement leaves only through a write of its table entry,
  // its own or a newer eviction update
  logic [PENDING-1:0] entry_written;

  always_comb begin
    for (int entry = 0; entry < PENDING; entry++) begin
      entry_written[entry] = write_enable && (write_index == pend_index_reg[entry]);
    end
  end

  generate
    for (genvar entry = 0; entry < PENDING; entry++) begin : g_entry
      assert property (pend_valid_reg[entry] |=> pend_valid_reg[entry] || $past(
          entry_written[entry]
      ))
      else $error("hint slice: held displacement %0d dropped without a write", entry);
    end
  endgenerate

  cover property (displace_valid && (pend_valid_reg != '0));
  cover property ($countones(pend_valid_reg) == PENDING - 1);

endmodule

bind gk_tag_hint gk_tag_hint_chk #(
    .PENDING(PENDING),
    .INDEX_W(INDEX_W)
) u_tag_hint_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .displace_valid(displace_valid),
    .pend_valid_reg(pend_valid_reg),
    .pend_index_reg(pend_index_reg),
    .write_enable  (write_enable),
    .write_index   (write_index)
);
