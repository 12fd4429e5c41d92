# Hook before clock tree synthesis and before global routing, the two steps
# that repair hold.
#
# The platform leaves out every cell of less than unit drive, and with them
# its hold buffers HB1xp67 to HB4xp67. These four are let through from here
# on, so that hold repair picks the buffer of most delay per area (HB4xp67,
# 72 ps at the slow corner against 26 ps for BUFx2). Synthesis and placement
# keep the platform's list.
set dont_use {}
foreach pattern $::env(DONT_USE_CELLS) {
    if {$pattern eq {*xp*_ASAP7*}} {
        # The same cells as *xp*_ASAP7*, less the hold buffers
        lappend dont_use *xp2_ASAP7* *xp25_ASAP7* *xp33_ASAP7* *xp5_ASAP7* \
            *xp75_ASAP7* AOI31xp67_* OAI31xp67_* INVxp67_* NAND2xp67_* NOR2xp67_*
    } else {
        lappend dont_use $pattern
    }
}
set ::env(DONT_USE_CELLS) $dont_use

# Every input is timed as changing 102 ps after the ideal edge, and a block's
# own clock reaches its flops up to about 230 ps later at the slow corner, so
# each flop fed from an input needs a delay of up to that insertion delay plus
# its hold time and the uncertainty, less 102 ps. Blocks that capture wide
# input words need more hold buffers than the 20% of their instances at which
# repair_timing stops by default (RSZ-0060). The flow's helper has no setting
# for that limit, so it is raised here to BLL_HOLD_BUFFER_PERCENT.
if {[info commands bll_flow_repair_timing_helper] eq {}} {
    rename repair_timing_helper bll_flow_repair_timing_helper
    proc repair_timing_helper {args} {
        bll_flow_repair_timing_helper {*}$args \
            -max_buffer_percent $::env(BLL_HOLD_BUFFER_PERCENT)
    }
}
puts "Hold buffers HB1xp67 to HB4xp67 let through, up to $::env(BLL_HOLD_BUFFER_PERCENT)% of the instances"
