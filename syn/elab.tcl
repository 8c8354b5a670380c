# Structural elaboration check of one configuration (top module from FDM_TOP): no latch,
# no combinational loop, no undriven or multiply driven net. Any finding fails the run.
set top $::env(FDM_TOP)
set name $top
set defines {-D SYNTHESIS}
# FDM_MACROS: the RAM macro tiles synthesis builds, the macro a black box with its model's
# ports; at least one tile must be there, or the define had no effect.
set macros [expr {[info exists ::env(FDM_MACROS)] && $::env(FDM_MACROS) ne ""}]
if {$macros} {
  yosys read_verilog -lib dv/gl/fakeregfile_128x64.v
  lappend defines -D FDM_ASAP7_MACROS
  set name ${top}_macros
}
yosys read_slang {*}$defines -f rtl/fdm.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
# check -assert turns every finding (multiple drivers, used-but-undriven wire, logic loop)
# into an error.
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
if {$macros} {
  yosys select -assert-min 1 t:fakeregfile_128x64
}
yosys tee -o build/elab_$name.txt stat
