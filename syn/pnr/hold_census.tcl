# Endpoints below a few hold slack levels per corner, on the flow's
# synthesized netlist with ideal clocks
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

foreach corner $::env(CORNERS) {
    foreach limit {0 2 20} {
        set paths [find_timing_paths -path_delay min -corner $corner \
            -group_path_count 1000000 -endpoint_path_count 1 -slack_max $limit]
        puts "hold $corner below $limit ps [llength $paths]"
    }
}
