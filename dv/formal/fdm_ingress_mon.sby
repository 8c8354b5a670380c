# fdm_ingress_mon: PROTO and KEEP exactly as the specification's ingress flags.
[options]
mode prove
timeout 300
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS fdm_ingress_mon.sv fdm_ingress_mon_fv.sv --top fdm_ingress_mon_fv
prep -top fdm_ingress_mon_fv

[files]
../../rtl/fdm_ingress_mon.sv
fdm_ingress_mon_fv.sv
