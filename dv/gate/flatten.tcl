# Flat copy of a mapped netlist for simulation, in a Yosys run of its own.
# Flattening the top takes several times the memory of its synthesis, and
# this way the hierarchical netlist is kept if the step fails.
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

foreach lib [regexp -all -inline {\S+} "$::env(SYNTH_SEQ_LIB) $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)"] {
    yosys read_liberty -lib -ignore_miss_func $lib
}
yosys read_verilog $out.hier.v
yosys hierarchy -check -top $top
yosys flatten -noscopeinfo
yosys select -assert-none t:$*
yosys write_verilog -noattr -noexpr -nohex -nodec $out.v
