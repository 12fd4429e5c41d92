# 384 MHz, times in ps
set period 2604
set uncertainty 50

create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty $uncertainty [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# Minimum delays
# Every port hands over 102 ps after the ideal edge, because the blocks are
# laid out and timed apart and each side must back what the other assumes. An
# output's hold check adds the clock uncertainty to its 52 ps (2%), so every
# output holds until the hand-over, and every input is timed as changing no
# earlier.
set output_hold [expr {$period * 0.02}]
set_input_delay -min [expr {$output_hold + $uncertainty}] -clock clk $inputs
set_output_delay -min [expr {-$output_hold}] -clock clk $outputs

# AXI, APB and interrupt ports leave 70% of the cycle to the block
set_input_delay -max [expr {$period * 0.3}] -clock clk $inputs
set_output_delay -max [expr {$period * 0.3}] -clock clk $outputs

# A slice, bll_regs and bll_pctl are timed apart. Their shared ports get half
# a cycle on each side, so a path through two of them still fits one cycle at
# the top. Every port of bll_pctl but the clock and reset faces bll_regs or
# the slices' monitor read-out, which is why its names are listed as well. The
# ring ports join neighbouring slices.
set shared {slice_id cfg_* slice_* err_* init_done partid_err
    pctl_* epoch_* inst_count* part_weight* umon_* upd_* commit_*
    mt_* scrub_interval ring_in_* ring_out_*}
set_input_delay -max [expr {$period * 0.5}] -clock clk \
    [get_ports -quiet -filter "direction == input" $shared]
set_output_delay -max [expr {$period * 0.5}] -clock clk \
    [get_ports -quiet -filter "direction == output" $shared]

# Synthesis timing leaves rst_n out, because it fans out to every control flop
# and gets its buffer tree only at placement. The layout flow times it like
# any other input.
if {[info exists ::env(SYNTH_OUT)]} {
    set_false_path -from [get_ports rst_n]
}
