# ============================================================================
# tracker.sby : tracker proofs at four entries
# ============================================================================
[tasks]
exclusive
bound

[options]
mode prove
exclusive: depth 4
bound: depth 7
timeout 600

[engines]
smtbmc bitwuzla

# SYNTHESIS leaves out the RAM wrapper's random start state, so the
# payload RAMs start from any contents
[script]
exclusive: read_slang -D SYNTHESIS -D GK_PROVE_EXCLUSIVE -I . gk_prio_enc.v gk_rr_arb.v gk_ram_1r1w.v gk_tracker_entry.v gk_tracker_entries.v gk_tracker_pool.v gk_tracker_link.v gk_tracker_wake.v gk_tracker_lookup.v gk_tracker.v gk_tracker_formal.sv --top gk_tracker_formal
bound: read_slang -D SYNTHESIS -D GK_PROVE_BOUND -I . gk_prio_enc.v gk_rr_arb.v gk_ram_1r1w.v gk_tracker_entry.v gk_tracker_entries.v gk_tracker_pool.v gk_tracker_link.v gk_tracker_wake.v gk_tracker_lookup.v gk_tracker.v gk_tracker_formal.sv --top gk_tracker_formal
prep -top gk_tracker_formal
flatten
memory_map
opt -full
techmap
opt -full
opt_dff -sat
setundef -anyseq
opt -full

[files]
../../rtl/include/gk_defs.vh
../../rtl/lib/gk_prio_enc.v
../../rtl/lib/gk_rr_arb.v
../../rtl/lib/gk_ram_1r1w.v
../../rtl/tracker/gk_tracker_entry.v
../../rtl/tracker/gk_tracker_entries.v
../../rtl/tracker/gk_tracker_pool.v
../../rtl/tracker/gk_tracker_link.v
../../rtl/tracker/gk_tracker_wake.v
../../rtl/tracker/gk_tracker_lookup.v
../../rtl/tracker/gk_tracker.v
gk_tracker_formal.sv
