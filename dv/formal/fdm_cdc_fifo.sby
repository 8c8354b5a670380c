# fdm_cdc_fifo: occupancy, safe flags, gray steps and order on two unrelated clocks;
# without clears, and with fdm_pktfifo's flush requested from either side.
[tasks]
no_flush
flush_core_read
flush_core_write

[options]
mode prove
timeout 300
multiclock on

[engines]
abc pdr

[script]
no_flush: read_slang -D SYNTHESIS fdm_pkg.sv fdm_sync.sv fdm_cdc_fifo.sv fdm_cdc_fifo_fv.sv --top fdm_cdc_fifo_fv
flush_core_read: read_slang -D SYNTHESIS fdm_pkg.sv fdm_sync.sv fdm_cdc_fifo.sv fdm_cdc_fifo_fv.sv --top fdm_cdc_fifo_fv -G Flush=1 -G CoreIsRead=1
flush_core_write: read_slang -D SYNTHESIS fdm_pkg.sv fdm_sync.sv fdm_cdc_fifo.sv fdm_cdc_fifo_fv.sv --top fdm_cdc_fifo_fv -G Flush=1 -G CoreIsRead=0
prep -top fdm_cdc_fifo_fv

[files]
../../rtl/fdm_pkg.sv
../../rtl/fdm_axi_typedef.svh
../../rtl/fdm_sync.sv
../../rtl/fdm_cdc_fifo.sv
fdm_cdc_fifo_fv.sv
