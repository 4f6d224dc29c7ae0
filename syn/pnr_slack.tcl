# setup at the slow corner and hold at the fast one, read by pnr_report.py
set options {-format end -no_line_splits}
report_checks -path_delay max -corner WC {*}$options -group_path_count 1 \
  > $::env(REPORTS_DIR)/6_setup_wc_worst.rpt
report_checks -path_delay max -corner WC {*}$options -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1 > $::env(REPORTS_DIR)/6_setup_wc_failing.rpt
report_checks -path_delay min -corner BC {*}$options -group_path_count 1 \
  > $::env(REPORTS_DIR)/6_hold_bc_worst.rpt
