# ============================================================================
# M21.eqy : fill data port loop run one near port too far
# ============================================================================
# Run by run_one.sh in the mutant's copy, where gold/ holds the unmutated file.
# The store and the near readers hold no mutated line and are kept as black
# boxes. The loop variable is left unmatched because only its final value
# differs, and the whole module is proved as one partition. Undefined bits of
# the gate are made free inputs, so the proof holds for every value they take.
[gold]
read_verilog -sv -lib -Irtl/include rtl/fill/gk_fill_store.v rtl/fill/gk_fill_reader.v
read -sv -Irtl/include gold/rtl/fill/gk_fill_data.v
prep -top gk_fill_data
memory_map
opt_clean

[gate]
read_verilog -sv -lib -Irtl/include rtl/fill/gk_fill_store.v rtl/fill/gk_fill_reader.v
read -sv -Irtl/include rtl/fill/gk_fill_data.v
hierarchy -top gk_fill_data
proc
setundef -anyseq
prep -top gk_fill_data
memory_map
opt_clean

[match gk_fill_data]
gold-nomatch port
gate-nomatch port

[collect *]
group *

[strategy simple]
use sat
depth 1
