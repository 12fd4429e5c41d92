# Elaboration check: no latch, loop, undriven or multiply driven net
set top $::env(ELAB_TOP)
set files [split $::env(ELAB_FILES)]
set params {}
foreach param [split $::env(ELAB_PARAMS)] {
    if {$param ne ""} {
        lappend params -G $param
    }
}

yosys read_slang -D BLL_USE_MACROS +incdir+rtl/include syn/bll_macros_bb.v {*}$files --top $top {*}$params
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Any latch cell left after proc is a coding fault
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
