# ============================================================================
# pnr_report.tcl : slack per corner and unrouted nets after routing
# ============================================================================
# Runs as the flow's hook after the final report, with parasitics of the
# final routes loaded.

set report_file $::env(REPORTS_DIR)/lv_signoff.rpt
file delete -force $report_file

# ----------------------------------------------------------------------------
# Setup and hold slack at each corner
# ----------------------------------------------------------------------------
foreach corner {WC BC} {
    set fh [open $report_file a]
    puts $fh "corner $corner"
    close $fh
    report_checks -path_delay max -scenes $corner -format slack_only -digits 1 >> $report_file
    report_checks -path_delay min -scenes $corner -format slack_only -digits 1 >> $report_file
}

# ----------------------------------------------------------------------------
# Nets without wires
# ----------------------------------------------------------------------------
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    set type [$net getSigType]
    if {$type eq "POWER" || $type eq "GROUND"} {
        continue
    }
    if {[$net getITermCount] + [$net getBTermCount] < 2} {
        continue
    }
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
set fh [open $report_file a]
puts $fh "unrouted nets $unrouted"
close $fh
