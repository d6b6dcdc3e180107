# Worst slack per corner after routing

set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach scene {WC BC} {
  puts $corner_report "setup_wns $scene [format %.1f [sta::worst_slack -scene $scene -max]]"
  puts $corner_report "setup_tns $scene [format %.1f [sta::total_negative_slack -scene $scene -max]]"
  puts $corner_report "hold_wns $scene [format %.1f [sta::worst_slack -scene $scene -min]]"
}
close $corner_report
