# fdm_skid: beat scoreboard, TREADY from state, hold while stalled.
[options]
mode prove
timeout 300
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS fdm_skid.sv fdm_skid_fv.sv --top fdm_skid_fv
prep -top fdm_skid_fv

[files]
../../rtl/fdm_skid.sv
fdm_skid_fv.sv
