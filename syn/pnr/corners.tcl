# Worst slack per corner after routing

set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $corner_report "setup_wns WC [format %.1f [sta::worst_slack -scene WC -max]]"
puts $corner_report "setup_tns WC [format %.1f [sta::total_negative_slack -scene WC -max]]"
puts $corner_report "hold_wns BC [format %.1f [sta::worst_slack -scene BC -min]]"
close $corner_report
