// ============================================================================
// tb_gk_lib.sv : common library unit tests
// ============================================================================
module tb_gk_lib;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Test instances
  // ==========================================================================
  localparam int TESTS = 55;
  logic [TESTS-1:0] done;

  lib_fifo_test #(
      .WIDTH(8),
      .DEPTH(2),
      .SEED (11)
  ) u_fifo_8x2 (
      .clk (clk),
      .done(done[0])
  );
  lib_fifo_test #(
      .WIDTH(8),
      .DEPTH(3),
      .SEED (12)
  ) u_fifo_8x3 (
      .clk (clk),
      .done(done[1])
  );
  lib_fifo_test #(
      .WIDTH(16),
      .DEPTH(5),
      .SEED (13)
  ) u_fifo_16x5 (
      .clk (clk),
      .done(done[2])
  );
  lib_fifo_test #(
      .WIDTH(64),
      .DEPTH(64),
      .SEED (14)
  ) u_fifo_64x64 (
      .clk (clk),
      .done(done[3])
  );
  lib_fifo_test #(
      .WIDTH(65),
      .DEPTH(64),
      .SEED (15)
  ) u_fifo_65x64 (
      .clk (clk),
      .done(done[4])
  );
  lib_fifo_test #(
      .WIDTH(512),
      .DEPTH(13),
      .SEED (16)
  ) u_fifo_512x13 (
      .clk (clk),
      .done(done[5])
  );
  lib_fifo_test #(
      .WIDTH(300),
      .DEPTH(48),
      .SEED (17)
  ) u_fifo_300x48 (
      .clk (clk),
      .done(done[6])
  );
  lib_fifo_test #(
      .WIDTH(1000),
      .DEPTH(5),
      .SEED (18)
  ) u_fifo_1000x5 (
      .clk (clk),
      .done(done[7])
  );
  lib_fifo_test #(
      .WIDTH(2048),
      .DEPTH(2),
      .SEED (19)
  ) u_fifo_2048x2 (
      .clk (clk),
      .done(done[8])
  );

  lib_ram_1rw_test #(
      .WIDTH(32),
      .DEPTH(64),
      .SEED (20)
  ) u_ram_1rw_32x64 (
      .clk (clk),
      .done(done[9])
  );
  lib_ram_1rw_test #(
      .WIDTH(7),
      .DEPTH(5),
      .SEED (21)
  ) u_ram_1rw_7x5 (
      .clk (clk),
      .done(done[10])
  );
  lib_ram_1rw_test #(
      .WIDTH(1184),
      .DEPTH(2048),
      .SEED (22)
  ) u_ram_1rw_1184x2048 (
      .clk (clk),
      .done(done[11])
  );
  lib_ram_1rw_test #(
      .WIDTH(100),
      .DEPTH(300),
      .SEED (23)
  ) u_ram_1rw_100x300 (
      .clk (clk),
      .done(done[12])
  );
  lib_ram_1rw_test #(
      .WIDTH(512),
      .DEPTH(16),
      .SEED (24)
  ) u_ram_1rw_512x16 (
      .clk (clk),
      .done(done[13])
  );
  lib_ram_1rw_test #(
      .WIDTH(64),
      .DEPTH(4096),
      .SEED (25)
  ) u_ram_1rw_64x4096 (
      .clk (clk),
      .done(done[14])
  );
  lib_ram_1rw_test #(
      .WIDTH(39),
      .DEPTH(2048),
      .SEED (26)
  ) u_ram_1rw_39x2048 (
      .clk (clk),
      .done(done[15])
  );

  lib_ram_1r1w_test #(
      .WIDTH(32),
      .DEPTH(64),
      .SEED (27)
  ) u_ram_1r1w_32x64 (
      .clk (clk),
      .done(done[16])
  );
  lib_ram_1r1w_test #(
      .WIDTH(46),
      .DEPTH(40),
      .SEED (28)
  ) u_ram_1r1w_46x40 (
      .clk (clk),
      .done(done[17])
  );
  lib_ram_1r1w_test #(
      .WIDTH(128),
      .DEPTH(256),
      .SEED (29)
  ) u_ram_1r1w_128x256 (
      .clk (clk),
      .done(done[18])
  );
  lib_ram_1r1w_test #(
      .WIDTH(100),
      .DEPTH(300),
      .SEED (30)
  ) u_ram_1r1w_100x300 (
      .clk (clk),
      .done(done[19])
  );
  lib_ram_1r1w_test #(
      .WIDTH(64),
      .DEPTH(129),
      .SEED (31)
  ) u_ram_1r1w_64x129 (
      .clk (clk),
      .done(done[20])
  );
  lib_ram_1r1w_test #(
      .WIDTH(512),
      .DEPTH(48),
      .SEED (32)
  ) u_ram_1r1w_512x48 (
      .clk (clk),
      .done(done[21])
  );

  lib_rr_arb_test #(
      .N(1),
      .IDX_W(1),
      .SEED(33)
  ) u_rr_arb_1_1 (
      .clk (clk),
      .done(done[22])
  );
  lib_rr_arb_test #(
      .N(3),
      .IDX_W(2),
      .SEED(34)
  ) u_rr_arb_3_2 (
      .clk (clk),
      .done(done[23])
  );
  lib_rr_arb_test #(
      .N(4),
      .IDX_W(2),
      .SEED(35)
  ) u_rr_arb_4_2 (
      .clk (clk),
      .done(done[24])
  );
  lib_rr_arb_test #(
      .N(5),
      .IDX_W(4),
      .SEED(36)
  ) u_rr_arb_5_4 (
      .clk (clk),
      .done(done[25])
  );
  lib_rr_arb_test #(
      .N(16),
      .IDX_W(4),
      .SEED(37)
  ) u_rr_arb_16_4 (
      .clk (clk),
      .done(done[26])
  );

  lib_wrr_arb_test #(
      .N(1),
      .IDX_W(1),
      .WEIGHT_W(1),
      .SEED(38)
  ) u_wrr_arb_1_1 (
      .clk (clk),
      .done(done[27])
  );
  lib_wrr_arb_test #(
      .N(4),
      .IDX_W(2),
      .WEIGHT_W(4),
      .SEED(39)
  ) u_wrr_arb_4_4 (
      .clk (clk),
      .done(done[28])
  );
  lib_wrr_arb_test #(
      .N(5),
      .IDX_W(3),
      .WEIGHT_W(2),
      .SEED(40)
  ) u_wrr_arb_5_2 (
      .clk (clk),
      .done(done[29])
  );
  lib_wrr_arb_test #(
      .N(16),
      .IDX_W(4),
      .WEIGHT_W(4),
      .SEED(41)
  ) u_wrr_arb_16_4 (
      .clk (clk),
      .done(done[30])
  );

  lib_prio_enc_test #(
      .N(1),
      .IDX_W(1),
      .SEED(42)
  ) u_prio_enc_1 (
      .done(done[31])
  );
  lib_prio_enc_test #(
      .N(2),
      .IDX_W(1),
      .SEED(43)
  ) u_prio_enc_2 (
      .done(done[32])
  );
  lib_prio_enc_test #(
      .N(3),
      .IDX_W(2),
      .SEED(44)
  ) u_prio_enc_3 (
      .done(done[33])
  );
  lib_prio_enc_test #(
      .N(5),
      .IDX_W(3),
      .SEED(45)
  ) u_prio_enc_5 (
      .done(done[34])
  );
  lib_prio_enc_test #(
      .N(8),
      .IDX_W(3),
      .SEED(46)
  ) u_prio_enc_8 (
      .done(done[35])
  );
  lib_prio_enc_test #(
      .N(12),
      .IDX_W(5),
      .SEED(47)
  ) u_prio_enc_12 (
      .done(done[36])
  );
  lib_prio_enc_test #(
      .N(16),
      .IDX_W(4),
      .SEED(48)
  ) u_prio_enc_16 (
      .done(done[37])
  );
  lib_prio_enc_test #(
      .N(64),
      .IDX_W(6),
      .SEED(49)
  ) u_prio_enc_64 (
      .done(done[38])
  );
  lib_prio_enc_test #(
      .N(128),
      .IDX_W(7),
      .SEED(50)
  ) u_prio_enc_128 (
      .done(done[39])
  );

  lib_secded_test #(
      .DATA_W(1),
      .CHECK_W(3),
      .SEED(51)
  ) u_secded_1_3 (
      .done(done[40])
  );
  lib_secded_test #(
      .DATA_W(4),
      .CHECK_W(4),
      .SEED(52)
  ) u_secded_4_4 (
      .done(done[41])
  );
  lib_secded_test #(
      .DATA_W(8),
      .CHECK_W(5),
      .SEED(53)
  ) u_secded_8_5 (
      .done(done[42])
  );
  lib_secded_test #(
      .DATA_W(11),
      .CHECK_W(5),
      .SEED(54)
  ) u_secded_11_5 (
      .done(done[43])
  );
  lib_secded_test #(
      .DATA_W(16),
      .CHECK_W(6),
      .SEED(55)
  ) u_secded_16_6 (
      .done(done[44])
  );
  lib_secded_test #(
      .DATA_W(26),
      .CHECK_W(6),
      .SEED(56)
  ) u_secded_26_6 (
      .done(done[45])
  );
  lib_secded_test #(
      .DATA_W(27),
      .CHECK_W(7),
      .SEED(57)
  ) u_secded_27_7 (
      .done(done[46])
  );
  lib_secded_test #(
      .DATA_W(29),
      .CHECK_W(7),
      .SEED(58)
  ) u_secded_29_7 (
      .done(done[47])
  );
  lib_secded_test #(
      .DATA_W(33),
      .CHECK_W(7),
      .SEED(59)
  ) u_secded_33_7 (
      .done(done[48])
  );
  lib_secded_test #(
      .DATA_W(57),
      .CHECK_W(7),
      .SEED(60)
  ) u_secded_57_7 (
      .done(done[49])
  );
  lib_secded_test #(
      .DATA_W(64),
      .CHECK_W(8),
      .SEED(61)
  ) u_secded_64_8 (
      .done(done[50])
  );

  lib_reg_slice_test #(
      .WIDTH(1),
      .SEED (62)
  ) u_reg_slice_1 (
      .clk (clk),
      .done(done[51])
  );
  lib_reg_slice_test #(
      .WIDTH(8),
      .SEED (63)
  ) u_reg_slice_8 (
      .clk (clk),
      .done(done[52])
  );
  lib_reg_slice_test #(
      .WIDTH(40),
      .SEED (64)
  ) u_reg_slice_40 (
      .clk (clk),
      .done(done[53])
  );
  lib_reg_slice_test #(
      .WIDTH(523),
      .SEED (65)
  ) u_reg_slice_523 (
      .clk (clk),
      .done(done[54])
  );

  // ==========================================================================
  // Completion
  // ==========================================================================
  initial begin
    fork
      begin
        wait (&done);
        @(posedge clk);
        $display("PASS tb_gk_lib: %0d tests", TESTS);
        $finish;
      end
      begin
        #100ms;
        $fatal(1, "tb_gk_lib: time-out with done = %b", done);
      end
    join_any
  end

endmodule
