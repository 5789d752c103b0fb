# ============================================================================
# M67.eqy : output sequencer leaving reset with its fresh flag set
# ============================================================================
# Run by run_one.sh in the mutant's copy, where gold/ holds the unmutated file.
# With the mutant, o_fresh_reg is set in the first cycle after reset while
# o_busy_reg is clear, so issue is low, and o_off_reg and o_piece_left_reg
# are loaded from the sequencer RAM word. Neither has a reset, and both are
# loaded again in the cycle after every o_start, before a beat can use them.
# Until then they reach only the slot, half, poison and response of the
# beat. gk_port_rd_out loads those into its pipeline registers and reads
# the slot RAM only with issue, and gk_port_rd uses them nowhere else, so
# gk_port_rd_bursts_view shows them only with issue. The sequencer state
# and its combinational nets are left unmatched, except o_start, o_piece_end
# and o_burst_end, which hold the same value in both designs and keep the
# sequencer out of the table partitions. The two RAMs hold no mutated line
# and are kept as black boxes. The rest is proved unbounded by PDR from the
# forced reset at the large build's sizes.
[gold]
read_verilog -sv -lib -Irtl/include rtl/lib/gk_ram_1r1w.v
read -sv -Irtl/include rtl/lib/gk_prio_enc.v rtl/lib/gk_rr_arb.v gold/rtl/port/gk_port_rd_bursts.v dv/mutants/eqy/gk_port_rd_bursts_view.v
prep -top gk_port_rd_bursts_view
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -lib -Irtl/include rtl/lib/gk_ram_1r1w.v
read -sv -Irtl/include rtl/lib/gk_prio_enc.v rtl/lib/gk_rr_arb.v rtl/port/gk_port_rd_bursts.v dv/mutants/eqy/gk_port_rd_bursts_view.v
prep -top gk_port_rd_bursts_view
flatten
memory_map
opt_clean

[match gk_port_rd_bursts_view]
final-gold-match u_bursts.b_*_reg*
final-gold-match u_bursts.p_*_reg*
final-gold-match u_bursts.s_*_reg*
final-gold-match u_bursts.ord_*_reg
final-gold-match u_bursts.app_*_reg
final-gold-match u_bursts.o_burst_reg
final-gold-match u_bursts.o_piece_reg
final-gold-match u_bursts.o_burst_left_reg
final-gold-match u_bursts.o_start
final-gold-match u_bursts.o_piece_end
final-gold-match u_bursts.o_burst_end
final-gold-match u_bursts.u_out_arb.mask_reg
final-gold-match u_bursts.u_seq_ram
final-gold-match u_bursts.u_slot_ram
gold-nomatch u_bursts.*
gold-nomatch bursts_*
gold-nomatch started

[collect *]
group u_bursts.b_id_reg*
group u_bursts.b_beats_reg*
group u_bursts.b_cur_reg*
group u_bursts.p_bnext_reg*
group u_bursts.s_resp_reg*

[strategy pdr]
use sby
engine abc pdr
timeout 500
