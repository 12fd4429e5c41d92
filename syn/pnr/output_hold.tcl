# Hold slack of the outputs of a routed block per corner, or of its clock
# tree stage with BLL_STAGE cts
source $::env(SCRIPTS_DIR)/load.tcl
if {[info exists ::env(BLL_STAGE)] && $::env(BLL_STAGE) eq "cts"} {
    load_design 4_cts.odb 4_cts.sdc
    set_propagated_clock [all_clocks]
    estimate_parasitics -placement
} else {
    load_design 6_final.odb 6_final.sdc
    set_propagated_clock [all_clocks]
    read_spef $::env(RESULTS_DIR)/6_final.spef
}

set outputs [all_outputs]
if {[llength $outputs] == 0} {
    error "no output ports"
}
set named {}
if {[info exists ::env(PNR_PORTS)]} {
    set named $::env(PNR_PORTS)
}

proc picoseconds {seconds} {
    return [format %.1f [expr {$seconds * 1e12}]]
}

foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_delay min -corner $corner -to $outputs \
                   -group_path_count 1000000 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
        error "$corner: no hold path to the outputs"
    }
    set worst [lindex $paths 0]
    set below 0
    foreach path $paths {
        if {[$path slack] < 0} {
            incr below
        }
    }
    puts "out_hold $corner worst [picoseconds [$worst slack]] [get_full_name [$worst pin]]\
        from [get_full_name [get_property $worst startpoint]] below_0 $below of [llength $paths]"

    # Named ports, each with its worst bit
    foreach name $named {
        set ports [get_ports $name]
        if {[llength $ports] == 0} {
            error "port $name not found"
        }
        set port_paths [find_timing_paths -path_delay min -corner $corner -to $ports \
                            -group_path_count 1]
        if {[llength $port_paths] == 0} {
            error "$corner: no hold path to $name"
        }
        set path [lindex $port_paths 0]
        puts "out_hold_port $corner $name [picoseconds [$path slack]]\
            from [get_full_name [get_property $path startpoint]]"
    }
}
