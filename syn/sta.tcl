# Slow-corner setup timing of the synthesized netlist
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set unit_depth 3

foreach lib [regexp -all -inline {\S+} "$::env(SYNTH_SEQ_LIB) $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)"] {
    read_liberty $lib
}
read_verilog $out.v
link_design $top
read_sdc syn/bll.sdc
if {[info exists ::env(SYNTH_EXTRA_SDC)] && $::env(SYNTH_EXTRA_SDC) ne ""} {
    read_sdc $::env(SYNTH_EXTRA_SDC)
}

# Every port has its delays and every endpoint a clock. Outputs and flops that
# only rst_n reaches have no timed path once rst_n is false, so such an
# endpoint is accepted after its fan-in is checked to be rst_n alone.
sta::redirect_string_begin
set setup_ok [check_setup -verbose]
set setup_report [sta::redirect_string_end]
puts -nonewline $setup_report
if {!$setup_ok} {
    set reset_only 0
    set other 0
    set in_list 0
    foreach line [split $setup_report "\n"] {
        if {[regexp {^Warning: There (is|are) [0-9]+ unconstrained endpoints?\.} $line]} {
            set in_list 1
            continue
        }
        if {$in_list && [regexp {^  (\S+)$} $line -> name]} {
            set pins [get_pins -quiet $name]
            if {[llength $pins] == 0} {
                set pins [get_ports -quiet $name]
            }
            set starts [get_fanin -to $pins -startpoints_only -flat]
            set names [lsort -unique [lmap start $starts {get_full_name $start}]]
            if {$names eq {rst_n}} {
                incr reset_only
            } else {
                puts "unconstrained endpoint $name is reached from [lrange $names 0 4]"
                incr other
            }
            continue
        }
        set in_list 0
        if {[string trim $line] ne ""} {
            incr other
        }
    }
    if {$other > 0} {
        puts "ERROR: $top has unconstrained ports or endpoints"
        exit 1
    }
    puts "$reset_only endpoints are reached only from rst_n"
}

# Hierarchy, for the unit table
set hier [open $out.hier.txt w]
proc walk {channel parent depth} {
    if {$depth == 0} {
        return
    }
    set pattern [expr {$parent eq "" ? "*" : "$parent/*"}]
    foreach cell [get_cells -quiet -filter "is_hierarchical == 1" $pattern] {
        puts $channel "[get_full_name $cell] [get_property $cell ref_name]"
        walk $channel [string map {[ \\[ ] \\]} [get_full_name $cell]] [expr {$depth - 1}]
    }
}
walk $hier "" $unit_depth
close $hier

# Totals
set report [open $out.timing.txt w]
puts $report "== totals"
puts $report "wns [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $report "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $report "endpoints [llength [sta::endpoints]]"

# Worst path that starts and ends on a register or macro of the block, so
# that a port budget does not hide the block's own worst path
set internal [find_timing_paths -path_delay max -from [all_registers] -to [all_registers] \
    -group_path_count 1 -endpoint_path_count 1]
foreach path_end $internal {
    puts $report "internal [sta::format_time [$path_end slack] 1]\
        [get_full_name [get_property $path_end startpoint]] [get_full_name [$path_end pin]]"
}

# Worst endpoint of each unit, down to unit_depth levels of hierarchy.
# Path ends come sorted by slack, so the first one seen for a unit is its worst.
set path_ends [find_timing_paths -path_delay max -group_path_count 10000000 \
    -endpoint_path_count 1 -sort_by_slack]
set worst [dict create]
foreach path_end $path_ends {
    set endpoint [get_full_name [$path_end pin]]
    set instance [lrange [split $endpoint /] 0 end-2]
    set unit [join [lrange $instance 0 [expr {$unit_depth - 1}]] /]
    if {$unit eq ""} {
        set unit $top
    }
    if {![dict exists $worst $unit]} {
        dict set worst $unit $path_end
    }
}
puts $report "== units"
dict for {unit path_end} $worst {
    set startpoint [get_full_name [get_property $path_end startpoint]]
    set endpoint [get_full_name [$path_end pin]]
    puts $report "$unit [sta::format_time [$path_end slack] 1] $startpoint $endpoint"
}
close $report

# Worst path of each unit in full
set paths [open $out.paths.txt w]
close $paths
dict for {unit path_end} $worst {
    set paths [open $out.paths.txt a]
    puts $paths "== $unit"
    close $paths
    sta::redirect_file_append_begin $out.paths.txt
    sta::report_path_end $path_end
    sta::redirect_file_end
}
