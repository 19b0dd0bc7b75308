# ============================================================================
# pnr_report.tcl : slack, area, power and unrouted nets after routing
# ============================================================================
# Runs as the flow's hook after the final report, with parasitics of the
# final routes loaded. The flow sources hooks inside a procedure, so the
# report file is a global.

set ::report_file $::env(REPORTS_DIR)/lv_signoff.rpt
file delete -force $::report_file

proc report_line {text} {
    set fh [open $::report_file a]
    puts $fh $text
    close $fh
}

# ----------------------------------------------------------------------------
# Setup and hold slack at each corner
# ----------------------------------------------------------------------------
foreach corner {WC BC} {
    report_line "corner $corner"
    report_checks -path_delay max -scenes $corner -format slack_only -digits 1 >> $::report_file
    report_checks -path_delay min -scenes $corner -format slack_only -digits 1 >> $::report_file
}

# ----------------------------------------------------------------------------
# Nets without wires
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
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
report_line "unrouted nets $unrouted"

# ----------------------------------------------------------------------------
# Area and utilization
# ----------------------------------------------------------------------------
# Fill and tap cells count as cells, macros apart. Utilization is the share
# of the core taken by cells and macros.
set dbu [$block getDefUnits]
set cell_area 0.0
set macro_area 0.0
set cells 0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    if {[$master isBlock]} {
        set macro_area [expr {$macro_area + $area}]
    } elseif {![$master isFiller]} {
        set cell_area [expr {$cell_area + $area}]
        incr cells
    }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
report_line [format "cells %d" $cells]
report_line [format "cell area %.1f" $cell_area]
report_line [format "macro area %.1f" $macro_area]
report_line [format "core area %.1f" $core_area]
report_line [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ----------------------------------------------------------------------------
# Power at each corner, at the default activity
# ----------------------------------------------------------------------------
foreach corner {WC BC} {
    report_line "power $corner"
    report_power -corner $corner >> $::report_file
}
