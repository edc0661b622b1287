// ============================================================================
// coverage.vlt : coverage counted on the RTL only
// ============================================================================
`verilator_config

coverage_off -file "*/kkp_tb_*"
coverage_off -file "*/tb_kkp_top.sv"
coverage_off -file "*/kkp_top_chk.sv"
coverage_off -file "*_chk.sv"
