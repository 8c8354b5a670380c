# fdm_cdc_fifo: occupancy, safe flags, gray steps and order on two unrelated clocks.
[options]
mode prove
timeout 300
depth 12
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS fdm_pkg.sv fdm_sync.sv fdm_cdc_fifo.sv fdm_cdc_fifo_fv.sv --top fdm_cdc_fifo_fv
prep -top fdm_cdc_fifo_fv

[files]
../../rtl/fdm_pkg.sv
../../rtl/fdm_axi_typedef.svh
../../rtl/fdm_sync.sv
../../rtl/fdm_cdc_fifo.sv
fdm_cdc_fifo_fv.sv
