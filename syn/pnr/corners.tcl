# Figures of the routed block for syn/pnr_report.py, run after the final report
set report [open $::env(REPORTS_DIR)/6_bll_figures.rpt w]

# Cells and macros
set block [ord::get_db_block]
# Fill, tap and decap cells are left out
set physical [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock]} {
        incr macros
    } elseif {[lsearch -exact $physical [$master getName]] < 0} {
        incr cells
    }
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area [format %.1f [expr {[rsz::design_area] * 1e12}]]"

# Worst setup and hold slack per corner
foreach corner $::env(CORNERS) {
    foreach {check kind} {max setup min hold} {
        set paths [find_timing_paths -path_delay $check -corner $corner -group_path_count 1]
        if {[llength $paths] == 0} {
            puts $report "$kind $corner none"
        } else {
            puts $report "$kind $corner [format %.1f [expr {[[lindex $paths 0] slack] * 1e12}]]"
        }
    }
}

# Signal nets with pins on two or more cells but no routed wire
set unrouted 0
foreach net [$block getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
        incr unrouted
    }
}
puts $report "unrouted $unrouted"
close $report
