# synthesis of a top at the ASAP7 slow corner with the platform memory macros
# usage: gatesyn tools/synth.tcl OUTDIR FILELIST [TOP] [SDC]
set out_dir [lindex $argv 0]
set file_list [lindex $argv 1]
set top [expr {[llength $argv] > 2 ? [lindex $argv 2] : "mpc_top"}]
set sdc [expr {[llength $argv] > 3 ? [lindex $argv 3] : "syn/mpc_top.sdc"}]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out_dir

foreach lib {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
             SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$lib
}
read_liberty $lib_dir/fakeregfile_128x64.lib
read_liberty $lib_dir/fakeram7_2048x39.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set sources {}
set options [list -top $top -define MPC_RAM_MACRO=1 -blackbox fakeregfile_128x64 -blackbox fakeram7_2048x39]
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq ""} { continue }
  if {[string match +incdir+* $line]} {
    lappend options -include [string range $line 8 end]
  } elseif {[string match +define+* $line]} {
    lappend options -define [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $handle
read_rtl {*}$options {*}$sources
set_design_rules -same_polarity
read_sdc $sdc
set_thread_count 4
# The sequencer is small enough for the high effort, which its deepest paths need at the slow
# corner. Monywa-PCC stays at the medium effort that its layout was closed with.
set effort [expr {$top eq "mpc_fbs_top" ? 3 : 2}]
synthesize -effort $effort -stages $out_dir/stages

report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_worst_slack -max > $out_dir/wns.rpt
report_worst_slack -min >> $out_dir/wns.rpt
report_checks -path_count 40 -group_path_count 5 > $out_dir/paths.rpt
write_netlist $out_dir/$top.v
write_register_record $out_dir/registers.tsv

# registers of each unit
# The netlist is flat, so the unit is taken from the source name in the record. A merged or removed
# bit has no flip-flop of its own, and each flip-flop is counted once.
set counts [dict create]
set seen [dict create]
set handle [open $out_dir/registers.tsv]
while {[gets $handle line] >= 0} {
  if {[string match #* $line]} { continue }
  lassign [split $line "\t"] source fate instance
  if {$instance eq "-" || $fate in {merged removed} || [dict exists $seen $instance]} { continue }
  dict set seen $instance 1
  set unit $top
  foreach level [split $source .] {
    if {[string match u_* $level]} { set unit $level; break }
  }
  dict incr counts $unit
}
close $handle
set handle [open $out_dir/units.rpt w]
foreach unit [lsort [dict keys $counts]] {
  puts $handle [format "%-16s %6d" $unit [dict get $counts $unit]]
}
puts $handle [format "%-16s %6d" total [dict size $seen]]
close $handle
