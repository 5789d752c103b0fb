// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// AxLOCK, AxCACHE, AxPROT and AxQOS are accepted and ignored by the specification
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*s_awlock*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*s_arlock*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*s_awcache*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*s_arcache*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*s_awprot*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*s_arprot*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*s_awqos*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*s_arqos*"

// Near AWID carries a fill buffer number in its low bits and zeros above, so BID's upper bits are unused
lint_off -rule UNUSEDSIGNAL -file "*/gk_near_port.v" -match "*m_bid*"

// With one near port there is no other port to steer around, so the held destinations go unused
lint_off -rule UNUSEDSIGNAL -file "*/gk_near_sched.v" -match "*r_held*"

// FIFO occupancy is left open where valid and ready suffice
lint_off -rule PINCONNECTEMPTY -file "*/gk_port_rd_intake.v" -match "*'count'*"
lint_off -rule PINCONNECTEMPTY -file "*/gk_port_rd_out.v" -match "*'count'*"
lint_off -rule PINCONNECTEMPTY -file "*/gk_far_sched.v" -match "*'count'*"

// Arbiter callers use either the grant index or the one-hot grant, never both
lint_off -rule PINCONNECTEMPTY -file "*/gk_port_rd_bursts.v" -match "*'grant'*"
lint_off -rule PINCONNECTEMPTY -file "*/gk_port_rd_queues.v" -match "*'grant'*"
lint_off -rule PINCONNECTEMPTY -file "*/gk_port_wr.v" -match "*'grant'*"
lint_off -rule PINCONNECTEMPTY -file "*/gk_rsp_mux.v" -match "*'grant_idx'*"

// Priority encoder callers use the index only when their own logic shows that an input bit is set
lint_off -rule PINCONNECTEMPTY -file "*/gk_port_rd_order.v" -match "*'valid'*"
lint_off -rule PINCONNECTEMPTY -file "*/gk_near_port.v" -match "*'valid'*"

// Register slices used as plain pipeline stages never look at their second entry
lint_off -rule PINCONNECTEMPTY -file "*/gk_far_sched.v" -match "*'second_*"
lint_off -rule PINCONNECTEMPTY -file "*/gk_near_port.v" -match "*'second_*"
lint_off -rule PINCONNECTEMPTY -file "*/gk_slc.v" -match "*'second_*"

// The read output queue never refuses a beat, because its three issue credits match its depth
lint_off -rule PINCONNECTEMPTY -file "*/gk_port_rd_out.v" -match "*'in_ready'*"

// The order unit's new_wait output is read only by its formal harness
lint_off -rule PINCONNECTEMPTY -file "*/gk_port_rd.v" -match "*'new_wait'*"

// Reorder tags are six bits inside the seven-bit port tag field; the top bit is always zero
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_rd.v" -match "*rsp_tag*"

// Only the 64-byte beat field of a piece's last address is needed
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_rd_intake.v" -match "*piece_last_off*"

// Write tags are five bits inside the seven-bit port tag field; the top bits are always zero
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_wr_data.v" -match "*wdb_rd_tag*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_wr.v" -match "*wdone_tag*"

// Only the error bit of a response matters: EXOKAY never arrives, and DECERR is returned as SLVERR
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_rd_bursts.v" -match "*rsp_resp*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_wr.v" -match "*wdone_resp*"
