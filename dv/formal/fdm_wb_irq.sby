# fdm_wb_irq: count and time coalescing against the specification's reference.
[options]
mode prove
timeout 300
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS fdm_pkg.sv fdm_wb_irq.sv fdm_wb_irq_fv.sv --top fdm_wb_irq_fv
prep -top fdm_wb_irq_fv

[files]
../../rtl/fdm_pkg.sv
../../rtl/fdm_axi_typedef.svh
../../rtl/fdm_wb_irq.sv
fdm_wb_irq_fv.sv
