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

// Far-bandwidth shares drive the token buckets, which are not built yet (README known issues)
lint_off -rule UNUSEDSIGNAL -file "*/gk_far_sched.v" -match "*cfg_share*"

// Library outputs a unit does not need (FIFO occupancy, one-hot grants) are left open
lint_off -rule PINCONNECTEMPTY

// Reorder tags are six bits inside the seven-bit port tag field; the top bit is always zero
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_rd.v" -match "*rsp_tag*"

// Only the 64-byte beat field of a piece's last address is needed
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_rd_intake.v" -match "*piece_last_off*"

// Write tags are five bits inside the seven-bit port tag field; the top bits are always zero
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_wr_data.v" -match "*wdb_rd_tag*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_wr.v" -match "*wdone_tag*"

// The maintenance engine is not built yet (README known issues), so its command is not consumed
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*mt_op*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*mt_addr*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_slc.v" -match "*mt_part*"

// Only the error bit of a response matters: EXOKAY never arrives, and DECERR is returned as SLVERR
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_rd_bursts.v" -match "*rsp_resp*"
lint_off -rule UNUSEDSIGNAL -file "*/gk_port_wr.v" -match "*wdone_resp*"
