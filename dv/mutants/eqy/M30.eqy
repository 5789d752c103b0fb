# ============================================================================
# M30.eqy : partition eligibility generated for one partition too many
# ============================================================================
# Run by run_one.sh in the mutant's copy, where gold/ holds the unmutated file.
# The reorder storage and R pipeline hold no mutated line and are identical
# on both sides, so they are kept as a black box.
[gold]
read_verilog -sv -lib -Irtl/include rtl/port/gk_port_rd_out.v
read -sv -Irtl/include gold/rtl/port/gk_port_rd.v rtl/port/gk_port_rd_intake.v rtl/port/gk_port_rd_order.v rtl/port/gk_port_rd_slots.v rtl/lib/gk_fifo.v rtl/lib/gk_prio_enc.v rtl/lib/gk_rr_arb.v rtl/lib/gk_wrr_arb.v
prep -top gk_port_rd
memory_map
opt_clean

[gate]
read_verilog -sv -lib -Irtl/include rtl/port/gk_port_rd_out.v
read -sv -Irtl/include rtl/port/gk_port_rd.v rtl/port/gk_port_rd_intake.v rtl/port/gk_port_rd_order.v rtl/port/gk_port_rd_slots.v rtl/lib/gk_fifo.v rtl/lib/gk_prio_enc.v rtl/lib/gk_rr_arb.v rtl/lib/gk_wrr_arb.v
prep -top gk_port_rd
memory_map
opt_clean

[strategy simple]
use sat
depth 1
