source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set report $::env(REPORTS_DIR)/olm_timing_wc.rpt

# worst setup slack at the slow corner, worst hold slack at the fast one
report_checks -path_delay max -scenes WC -format slack_only -digits 1 > $report
report_checks -path_delay min -scenes BC -format slack_only -digits 1 >> $report
report_tns -max -digits 1 >> $report

# worst endpoints, then the worst paths in full
report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1 >> $report
report_checks -path_delay max -scenes WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report
