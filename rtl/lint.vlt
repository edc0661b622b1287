// ============================================================================
// lint.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config

// The servo demodulator times each wedge from its command handshake, which
// the control unit raises with the passed gate, and reads the raw gate level
// for the RRO field, so the passed gate itself is unread.
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*ctl_sv_gate*"


// Both readers' front ends carry the same gate markers, so the top takes
// reader 0's. The valid of the front-end stream follows adc_vld, which timing
// recovery does not need because the ADC never pauses.
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*fe_*_r*"

// Events that no unit consumes yet: the preamble-found pulse, the command-start
// marker after the gearbox, the estimator's ready pulse and the decoder's local
// iteration count (the status word reports global iterations).
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*sm_pre*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*pk_sof_cmd*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*itr_acq_rdy*"
lint_off -rule UNUSEDSIGNAL -file "*/kkp_top.v" -match "*dj_iters_used*"
