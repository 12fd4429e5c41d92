# Synthesis to ASAP7 RVT cells. Hierarchy is kept so that every unit gets its own
# numbers, and read_slang would otherwise flatten the design.
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set params {}
foreach param [regexp -all -inline {\S+} $::env(SYNTH_PARAMS)] {
    lappend params -G $param
}
set seq_lib $::env(SYNTH_SEQ_LIB)
set libs [regexp -all -inline {\S+} $::env(SYNTH_LIBS)]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set lib_args {}
set dont_use_args {}
foreach lib $libs {
    lappend lib_args -liberty $lib
}
foreach cell $dont_use {
    lappend dont_use_args -dont_use $cell
}

# Read
yosys read_slang --keep-hierarchy -D BLL_USE_MACROS +incdir+rtl/include syn/bll_macros_bb.v -f rtl/bll_rtl.f --top $top {*}$params
foreach lib [concat $seq_lib $libs] {
    yosys read_liberty -lib -ignore_miss_func $lib
}
yosys hierarchy -check -top $top

# Generic synthesis
# Carries map to Kogge-Stone trees. The default Brent-Kung chains left the
# 64-entry round-robin arbiters about 850 ps slower.
yosys synth -top $top -noabc -run :check -extra-map +/choices/kogge-stone.v
yosys opt -full -purge

# opt_share in opt -full can put a word-level $mux back in front of the fine
# cells, which neither ABC nor dfflibmap maps, so we lower everything again
yosys techmap
yosys opt -fast -purge

# Cell mapping
# ABC stops on the sequential library, so only dfflibmap gets it
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args
yosys opt -fast
yosys abc -script syn/abc.script -constr syn/abc.constr {*}$lib_args {*}$dont_use_args -D $::env(SYNTH_PERIOD_PS)
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge

# Results
# Any internal cell left here would reach OpenSTA as an unknown cell
yosys check
yosys select -assert-none t:$*
set stat_args [concat -liberty $seq_lib $lib_args]
foreach lib [regexp -all -inline {\S+} $::env(SYNTH_MACRO_LIBS)] {
    lappend stat_args -liberty $lib
}
yosys tee -q -o $out.stat.txt stat -top $top {*}$stat_args
yosys tee -q -o $out.stat.json stat -json -top $top {*}$stat_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out.v
