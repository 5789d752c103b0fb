# ============================================================================
# M53.eqy : reserve left at a count equal to the reserve
# ============================================================================
# Run by run_one.sh in the mutant's copy, where gold/ holds the unmutated file
[gold]
read -sv -Irtl/include gold/rtl/port/gk_port_rd_space.v
prep -top gk_port_rd_space
memory_map
opt_clean

[gate]
read -sv -Irtl/include rtl/port/gk_port_rd_space.v
prep -top gk_port_rd_space
memory_map
opt_clean

[strategy simple]
use sat
depth 1
