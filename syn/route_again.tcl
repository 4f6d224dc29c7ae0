# The router can stop with a few violations left where buses cross the queue macros, and a further
# call goes on from its wires. Two more calls are allowed, and any violation still left fails the
# report as before.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set route_args [list -output_drc $drc_report -output_maze $::env(RESULTS_DIR)/maze.log \
  -droute_end_iter 64 -verbose 1 -drc_report_iter_step 5]

for {set call 0} {$call < 2 && [file size $drc_report] > 0} {incr call} {
  puts "detailed route again: [exec grep -c {^violation type} $drc_report] violations left"
  detailed_route {*}$route_args
}
