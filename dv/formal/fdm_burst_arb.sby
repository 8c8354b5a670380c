# fdm_burst_arb: one-hot grants to requesters, bounded wait, WEIGHT-long turns; 2 channels
# (robot-min) and 4 all properties, 8 (robot-main) all but the bounded wait.
[tasks]
ch2
ch4
ch8

[options]
mode prove
timeout 300
ch2: depth 6
ch4: depth 6
ch8: depth 3

[engines]
ch2: smtbmc bitwuzla
ch4: smtbmc bitwuzla
ch8: smtbmc yices

[script]
ch2: read_slang -D SYNTHESIS fdm_burst_arb.sv fdm_burst_arb_fv.sv --top fdm_burst_arb_fv -G NumCh=2
ch4: read_slang -D SYNTHESIS fdm_burst_arb.sv fdm_burst_arb_fv.sv --top fdm_burst_arb_fv -G NumCh=4
ch8: read_slang -D SYNTHESIS fdm_burst_arb.sv fdm_burst_arb_fv.sv --top fdm_burst_arb_fv -G NumCh=8 -G CheckWait=0
prep -top fdm_burst_arb_fv

[files]
../../rtl/fdm_burst_arb.sv
fdm_burst_arb_fv.sv
