# Ring path between two routed bll_occring stops, per corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set ring_outputs [get_ports ring_out_*]
set ring_inputs [get_ports ring_in_*]
if {[llength $ring_outputs] == 0 || [llength $ring_outputs] != [llength $ring_inputs]} {
    error "ring ports not found or unmatched"
}

proc picoseconds {seconds} {
    return [format %.1f [expr {$seconds * 1e12}]]
}

proc arrivals {check corner ports} {
    set times {}
    foreach path [find_timing_paths -path_delay $check -corner $corner -to $ports \
                      -group_path_count 100000 -endpoint_path_count 1] {
        lappend times [$path data_arrival_time]
    }
    if {[llength $times] != [llength $ports]} {
        error "$corner: [llength $times] of [llength $ports] ring outputs have a $check path"
    }
    return [lsort -real $times]
}

proc worst_from {check corner ports} {
    set paths [find_timing_paths -path_delay $check -corner $corner -from $ports \
                   -group_path_count 1]
    if {[llength $paths] == 0} {
        error "$corner: no $check path from the ring inputs"
    }
    return [lindex $paths 0]
}

set missed 0
foreach corner $::env(CORNERS) {
    set earliest [lindex [arrivals min $corner $ring_outputs] 0]
    set latest [lindex [arrivals max $corner $ring_outputs] end]

    # The next stop is this same block, so its ring_in_* ports see our
    # ring_out_* arrivals. Both stops' clk pins are taken to get the top's
    # clock within the clock uncertainty. SDC times are in ps.
    set_input_delay -min [picoseconds $earliest] -clock clk $ring_inputs
    set_input_delay -max [picoseconds $latest] -clock clk $ring_inputs

    set hold [worst_from min $corner $ring_inputs]
    set setup [worst_from max $corner $ring_inputs]
    puts "ring $corner earliest [picoseconds $earliest] latest [picoseconds $latest]\
        hold [picoseconds [$hold slack]] setup [picoseconds [$setup slack]]"
    foreach {kind path} [list hold $hold setup $setup] {
        puts "ring_path $corner $kind [get_full_name [get_property $path startpoint]]\
            [get_full_name [$path pin]]"
        if {[$path slack] < 0} {
            incr missed
        }
    }
    report_checks -path_delay min -corner $corner -from $ring_inputs -format full_clock
}

if {$missed} {
    error "ring path misses on $missed checks"
}
