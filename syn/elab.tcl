# Structural elaboration check of one configuration (top module from FDM_TOP): no latch,
# no combinational loop, no undriven or multiply driven net. Any finding fails the run.
set top $::env(FDM_TOP)
yosys read_slang -D SYNTHESIS -f rtl/fdm.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
# check -assert turns every finding (multiple drivers, used-but-undriven wire, logic loop)
# into an error.
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys tee -o build/elab_$top.txt stat
