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

# Output paths sorted by arrival, each as {arrival clock_latency}
proc arrivals {check corner ports} {
    set times {}
    foreach path [find_timing_paths -path_delay $check -corner $corner -to $ports \
                      -group_path_count 100000 -endpoint_path_count 1] {
        lappend times [list [$path data_arrival_time] [$path source_clk_latency]]
    }
    if {[llength $times] != [llength $ports]} {
        error "$corner: [llength $times] of [llength $ports] ring outputs have a $check path"
    }
    return [lsort -real -index 0 $times]
}

# Worst path from the ring inputs as {slack startpoint endpoint}. A path end
# is freed by the next search, so its figures are taken at once.
proc worst_from {check corner ports} {
    set paths [find_timing_paths -path_delay $check -corner $corner -from $ports \
                   -group_path_count 1]
    if {[llength $paths] == 0} {
        error "$corner: no $check path from the ring inputs"
    }
    set path [lindex $paths 0]
    return [list [$path slack] [get_full_name [get_property $path startpoint]] \
                [get_full_name [$path pin]]]
}

set missed 0
foreach corner $::env(CORNERS) {
    lassign [lindex [arrivals min $corner $ring_outputs] 0] earliest clock_latency
    set latest [lindex [arrivals max $corner $ring_outputs] end 0]

    # The next stop is this same block, so its ring_in_* ports see our
    # ring_out_* arrivals. Both stops' clk pins are taken to get the top's
    # clock within the clock uncertainty. SDC times are in ps.
    set_input_delay -min [picoseconds $earliest] -clock clk $ring_inputs
    set_input_delay -max [picoseconds $latest] -clock clk $ring_inputs

    set hold [worst_from min $corner $ring_inputs]
    set setup [worst_from max $corner $ring_inputs]
    puts "ring $corner earliest [picoseconds $earliest] clock [picoseconds $clock_latency]\
        latest [picoseconds $latest] hold [picoseconds [lindex $hold 0]]\
        setup [picoseconds [lindex $setup 0]]"
    foreach {kind figures} [list hold $hold setup $setup] {
        lassign $figures slack from to
        puts "ring_path $corner $kind $from $to"
        if {$slack < 0} {
            incr missed
        }
    }
    report_checks -path_delay min -corner $corner -from $ring_inputs -format full_clock
}

if {$missed} {
    error "ring path misses on $missed checks"
}
