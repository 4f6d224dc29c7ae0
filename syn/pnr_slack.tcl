# setup and hold at both corners, read by pnr_report.py
set options {-format end -no_line_splits}
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set prefix $::env(REPORTS_DIR)/6_${check}_[string tolower $corner]
    report_checks -path_delay $delay -corner $corner {*}$options -group_path_count 1 \
      > ${prefix}_worst.rpt
    report_checks -path_delay $delay -corner $corner {*}$options -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 > ${prefix}_failing.rpt
  }
}
