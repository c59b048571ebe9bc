# Units keep their ports only and take the plain unit name, so each one links to the timing
# model of its own synthesis run.
foreach unit {ilm_regs ilm_sched ilm_qr ilm_order ilm_prec ilm_wstore ilm_sfa ilm_chase ilm_llr ilm_io} {
  set modules [split [string trim [tee -q -s result.string select -list-mod "${unit}\$*"]] "\n"]
  foreach module $modules {
    blackbox $module
    chtype -map $module $unit
  }
  yosys rename [lindex $modules 0] $unit
  foreach module [lrange $modules 1 end] {
    delete =$module
  }
}
hierarchy -top $::env(DESIGN_NAME)
