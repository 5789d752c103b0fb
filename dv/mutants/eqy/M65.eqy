# ============================================================================
# M65.eqy : streamed entry left with its successor flag set
# ============================================================================
# Run by run_one.sh in the mutant's copy, where gold/ holds the unmutated file.
# The mutant differs only in has_next of a free entry, so the entry is
# compared through gk_tracker_entry_view, which forces one reset cycle and
# shows has_next only while the entry is valid. The tracker reads has_next
# through a search hit, which needs a chained entry, or for the entry of a
# registered decision, which a bank names only while the entry is in lookup
# (a_dec_in_lookup in the tracker checker, and an assumption of the tracker
# proofs). The proof therefore covers the tracker only under that rule.
# The sector, partition and port registers have no reset and are matched.
# The rest of the entry is one partition, proved unbounded by PDR from the
# forced reset at the large build's widths.
[gold]
read -sv -Irtl/include gold/rtl/tracker/gk_tracker_entry.v dv/mutants/eqy/gk_tracker_entry_view.v
prep -top gk_tracker_entry_view
flatten
opt_clean

[gate]
read -sv -Irtl/include rtl/tracker/gk_tracker_entry.v dv/mutants/eqy/gk_tracker_entry_view.v
prep -top gk_tracker_entry_view
flatten
opt_clean

[match gk_tracker_entry_view]
final-gold-match u_entry.sector_reg
final-gold-match u_entry.part_reg
final-gold-match u_entry.port_reg
gold-nomatch u_entry.*
gold-nomatch entry_*
gold-nomatch started

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
timeout 500
