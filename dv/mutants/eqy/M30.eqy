# ============================================================================
# M30.eqy : partition eligibility generated for one partition too many
# ============================================================================
# Run by run_one.sh in the mutant's copy, where gold/ holds the unmutated file
[gold]
read -sv -Irtl/include gold/rtl/port/gk_port_rd_queues.v rtl/lib/gk_wrr_arb.v rtl/lib/gk_prio_enc.v
prep -top gk_port_rd_queues
memory_map
opt_clean

[gate]
read -sv -Irtl/include rtl/port/gk_port_rd_queues.v rtl/lib/gk_wrr_arb.v rtl/lib/gk_prio_enc.v
prep -top gk_port_rd_queues
memory_map
opt_clean

[strategy simple]
use sat
depth 1
