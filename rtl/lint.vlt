// ============================================================================
// lint.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config

// The write path and servo demodulator are not built yet. Their inputs at the
// top and the control unit's outputs toward them are left unread.
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*s_wdata_*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*m_nrz_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*m_servo_tready*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*ctl_wr_*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*ctl_wd_*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*wr_stat_rdy*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*ctl_sv_*"
