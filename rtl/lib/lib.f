+incdir+rtl/include
rtl/lib/gk_popcount.v
rtl/lib/gk_prio_enc.v
rtl/lib/gk_rr_arb.v
rtl/lib/gk_wrr_arb.v
rtl/lib/gk_secded_enc.v
rtl/lib/gk_secded_dec.v
rtl/lib/gk_ram_1rw.v
rtl/lib/gk_ram_1rw_tiles.v
rtl/lib/gk_ram_1r1w.v
rtl/lib/gk_ram_1r1w_tiles.v
rtl/lib/gk_fifo.v
rtl/lib/gk_reg_slice.v
