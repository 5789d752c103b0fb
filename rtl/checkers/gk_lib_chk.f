rtl/checkers/gk_lib_prio_enc_chk.sv
rtl/checkers/gk_lib_rr_arb_chk.sv
rtl/checkers/gk_lib_wrr_arb_chk.sv
rtl/checkers/gk_lib_secded_chk.sv
rtl/checkers/gk_lib_ram_1rw_chk.sv
rtl/checkers/gk_lib_ram_1r1w_chk.sv
rtl/checkers/gk_lib_fifo_chk.sv
rtl/checkers/gk_lib_reg_slice_chk.sv
