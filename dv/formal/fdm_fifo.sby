# fdm_fifo: count, flags and order against a reference queue, power-of-two and odd depth.
[tasks]
depth4
depth3

[options]
mode prove
timeout 300
depth 8

[engines]
smtbmc yices

[script]
depth4: read_slang -D SYNTHESIS fdm_fifo.sv fdm_fifo_fv.sv --top fdm_fifo_fv -G Depth=4
depth3: read_slang -D SYNTHESIS fdm_fifo.sv fdm_fifo_fv.sv --top fdm_fifo_fv -G Depth=3
prep -top fdm_fifo_fv

[files]
../../rtl/fdm_fifo.sv
fdm_fifo_fv.sv
