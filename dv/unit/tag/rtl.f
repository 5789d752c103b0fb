+incdir+rtl/include
rtl/lib/gk_prio_enc.v
rtl/lib/gk_ram_1rw.v
rtl/lib/gk_ram_1rw_tiles.v
rtl/lib/gk_ram_1r1w.v
rtl/lib/gk_ram_1r1w_tiles.v
rtl/lib/gk_secded_enc.v
rtl/lib/gk_secded_dec.v
rtl/tag/gk_tag_plru_pick.v
rtl/tag/gk_tag_plru_update.v
rtl/tag/gk_tag_victim.v
rtl/tag/gk_tag_row_decode.v
rtl/tag/gk_tag_row_encode.v
rtl/tag/gk_tag_row_patch.v
rtl/tag/gk_tag_row_queue.v
rtl/tag/gk_tag_err_drain.v
rtl/tag/gk_tag_hint.v
rtl/tag/gk_tag_decide.v
rtl/tag/gk_tag_front.v
rtl/tag/gk_tag_compare.v
rtl/tag/gk_tag_resolve.v
rtl/tag/gk_tag_nt_check.v
rtl/tag/gk_tag_fixup.v
rtl/tag/gk_tag_bank.v
rtl/capacity/gk_capacity.v
