# Figures of a block after global routing, or after clock tree synthesis
# with BLL_STAGE cts, for a run stopped before the end
source $::env(SCRIPTS_DIR)/load.tcl
if {[info exists ::env(BLL_STAGE)] && $::env(BLL_STAGE) eq "cts"} {
    set stage cts
    load_design 4_cts.odb 4_cts.sdc
    estimate_parasitics -placement
} else {
    set stage grt
    load_design 5_1_grt.odb 5_1_grt.sdc
    estimate_parasitics -global_routing
}

# Cells, leaving out fill, tap and decap cells
set block [ord::get_db_block]
set physical [find_physical_only_masters]
set cells 0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock] && [lsearch -exact $physical [$master getName]] < 0} {
        incr cells
    }
}
puts "$stage cells $cells"
puts "$stage area [format %.1f [expr {[rsz::design_area] * 1e12}]]"

# Worst setup and hold slack per corner
foreach corner $::env(CORNERS) {
    foreach {check kind} {max setup min hold} {
        set paths [find_timing_paths -path_delay $check -corner $corner -group_path_count 1]
        if {[llength $paths] == 0} {
            error "no $kind path at corner $corner"
        }
        puts "$stage $kind $corner [format %.1f [expr {[[lindex $paths 0] slack] * 1e12}]]"
    }
}
