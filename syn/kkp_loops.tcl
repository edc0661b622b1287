# =============================================================================
# kkp_loops.tcl : worst path into each loop stage
# =============================================================================

# Stage names follow the latency tables of the numerics chapters. Each entry
# is a stage and the data pins of the registers that close it.

source [file join [file dirname [info script]] kkp_ideal.tcl]

set stages {
  itr  "interpolator sample select and multiply"  {*u_interp.prod*/D}
  itr  "interpolator sum and rounding"            {*u_interp.bd_smp*/D *u_interp.bd_era*/D}
  itr  "MM select and sum"                        {u_mm.e_mm*/D}
  itr  "gain and baseline errors"                 {u_mm.gerr*/D u_mm.berr*/D}
  itr  "loop filter and NCO, position"            {u_nco.nco_p*/D u_nco.nco_cnt*/D u_nco.nco_pos*/D}
  itr  "loop filter and NCO, integrator and step" {u_nco.integ*/D u_nco.nco_step*/D u_nco.mul*/D}
  eq   "FIR history insert and products"          {u_fir.*prod_s1*/D u_fir.hist_x*/D}
  eq   "FIR sum and reader sum"                   {u_fir.eq_smp*/D}
  eq   "LMS error and products"                   {u_lms.pg_s1*/D u_lms.th_s1*/D u_lms.sq_s1*/D}
  eq   "LMS gradient sums"                        {u_lms.grad_s2*/D u_lms.tgrad_s2*/D}
  eq   "LMS tap and target update"                {u_lms.tap_q*/D u_lms.v1_q*/D u_lms.v2_q*/D}
  ldet "branch metrics and first recursions"      {*u_lane.bm_s1*/D *u_lane.fwd_s1*/D *u_lane.bwd_s1*/D yg_s1*/D y_s1*/D ideal_s1*/D}
  ldet "second recursions"                        {*u_lane.bm_s2*/D *u_lane.fwd_s2*/D *u_lane.bwd_s2*/D yg_s2*/D y_s2*/D ideal_s2*/D}
  ldet "decision and outputs"                     {ld_dec*/D ld_ideal*/D ld_yg*/D ld_smp*/D}
}

# Names carry the unit's instance name in the full block
foreach {unit name patterns} $stages {
  set pins {}
  foreach pattern $patterns {
    lappend pins {*}[get_pins -quiet $pattern]
    lappend pins {*}[get_pins -quiet u_$unit.$pattern]
  }
  if {[llength $pins]} {
    puts "#### $unit $name"
    report_checks -to $pins -group_count 1 -format full -digits 1
  }
}
