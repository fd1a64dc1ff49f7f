# Synthesis of one block at the ASAP7 slow corner
# argv: top sdc output-folder rtl-files...

set top [lindex $argv 0]
set sdc [lindex $argv 1]
set out [lindex $argv 2]
set files [lrange $argv 3 end]
file mkdir $out

set flow_home /opt/orfs/flow
if {[info exists ::env(FLOW_HOME)]} {
  set flow_home $::env(FLOW_HOME)
}
set lib_dir $flow_home/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$libs

# Registers keep the polarity of the RTL so that equivalence can pair them
set_design_rules -same_polarity

# Units keep their borders so that cells and slack can be reported per unit
set_keep_hierarchy -ports fg_regs fg_sense fg_satdet fg_vloop fg_phase fg_dpwm fg_seq

# Build parameters come as NAME=VALUE words in SYNTH_PARAMS
set parameters {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach word $::env(SYNTH_PARAMS) {
    lappend parameters -parameter $word
  }
}
read_rtl -top $top {*}$parameters {*}$files
read_sdc $sdc

# Aim below the period so that the area recovery leaves a margin for the layout
set_layout_estimate -figures {aim 0.93}
synthesize -effort high -stages $out/stages

report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_delay min -path_count 5 > $out/hold.txt
report_estimate -path_count 4 > $out/estimate.txt
write_netlist $out/$top.v
