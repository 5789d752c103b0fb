rtl/lib/gk_fifo.v
rtl/lib/gk_popcount.v
rtl/lib/gk_prio_enc.v
rtl/lib/gk_ram_1r1w.v
rtl/lib/gk_ram_1r1w_tiles.v
rtl/lib/gk_ram_1rw.v
rtl/lib/gk_ram_1rw_tiles.v
rtl/lib/gk_reg_slice.v
rtl/lib/gk_rr_arb.v
rtl/lib/gk_secded_dec.v
rtl/lib/gk_secded_enc.v
rtl/lib/gk_wrr_arb.v
rtl/port/gk_port_rd.v
rtl/port/gk_port_rd_bursts.v
rtl/port/gk_port_rd_intake.v
rtl/port/gk_port_rd_order.v
rtl/port/gk_port_rd_pieces.v
rtl/port/gk_port_rd_queues.v
rtl/port/gk_port_rd_out.v
rtl/port/gk_port_rd_slots.v
rtl/port/gk_port_rd_space.v
rtl/port/gk_port_wr.v
rtl/port/gk_port_wr_data.v
rtl/port/gk_slave_port.v
rtl/tracker/gk_tracker.v
rtl/tracker/gk_tracker_link.v
rtl/tracker/gk_tracker_wake.v
rtl/tracker/gk_tracker_lookup.v
rtl/tracker/gk_tracker_entry.v
rtl/tracker/gk_tracker_entries.v
rtl/tracker/gk_tracker_pool.v
rtl/tag/gk_tag_bank.v
rtl/tag/gk_tag_decide.v
rtl/tag/gk_tag_err_drain.v
rtl/tag/gk_tag_front.v
rtl/tag/gk_tag_compare.v
rtl/tag/gk_tag_resolve.v
rtl/tag/gk_tag_nt_check.v
rtl/tag/gk_tag_fixup.v
rtl/tag/gk_tag_hint.v
rtl/tag/gk_tag_plru_pick.v
rtl/tag/gk_tag_plru_update.v
rtl/tag/gk_tag_row_decode.v
rtl/tag/gk_tag_row_encode.v
rtl/tag/gk_tag_row_patch.v
rtl/tag/gk_tag_row_queue.v
rtl/tag/gk_tag_victim.v
rtl/capacity/gk_capacity.v
rtl/fill/gk_fill_data.v
rtl/fill/gk_fill_pop.v
rtl/fill/gk_fill_table.v
rtl/fill/gk_fill_issue.v
rtl/fill/gk_fill_search.v
rtl/fill/gk_fill_fixup.v
rtl/fill/gk_fill_engine.v
rtl/fill/gk_fill_pending.v
rtl/fill/gk_fill_dslot.v
rtl/fill/gk_fill_forward.v
rtl/fill/gk_fill_queue.v
rtl/fill/gk_fill_reader.v
rtl/fill/gk_fill_report.v
rtl/fill/gk_fill_slots.v
rtl/fill/gk_fill_store.v
rtl/nt/gk_nt_lru.v
rtl/nt/gk_nt_entries.v
rtl/nt/gk_nt_match.v
rtl/nt/gk_nt_visit.v
rtl/nt/gk_nt_tags.v
rtl/nt/gk_nt_store.v
rtl/nt/gk_nt_route.v
rtl/nt/gk_nt_buffer.v
rtl/sched/gk_far_regulator.v
rtl/sched/gk_far_sched.v
rtl/sched/gk_near_port.v
rtl/sched/gk_near_sched.v
rtl/maint/gk_maint_walk.v
rtl/maint/gk_maint.v
rtl/regs/gk_regs.v
rtl/regs/gk_regs_commit.v
rtl/regs/gk_regs_counters.v
rtl/regs/gk_regs_errors.v
rtl/top/gk_rsp_mux.v
rtl/top/gk_slc.v
