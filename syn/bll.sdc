# 384 MHz, times in ps
set period 2604

create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# AXI, APB and interrupt ports leave 70% of the cycle to the block
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay [expr {$period * 0.3}] -clock clk $inputs
set_output_delay [expr {$period * 0.3}] -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# A slice, bll_regs and bll_pctl are timed apart. Their shared ports get half
# a cycle on each side, so a path through two of them still fits one cycle at
# the top. Every port of bll_pctl but the clock and reset faces bll_regs or
# the slices' monitor read-out, which is why its names are listed as well.
set shared {slice_id cfg_* slice_* err_* init_done partid_err
    pctl_* epoch_* inst_count* part_weight* umon_* upd_* commit_*}
set_input_delay [expr {$period * 0.5}] -clock clk \
    [get_ports -quiet -filter "direction == input" $shared]
set_output_delay [expr {$period * 0.5}] -clock clk \
    [get_ports -quiet -filter "direction == output" $shared]

# rst_n fans out to every control flop and gets its buffer tree only at
# placement, so we leave it out until then. The flow times it.
set_false_path -from [get_ports rst_n]
