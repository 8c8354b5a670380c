+incdir+rtl
rtl/fdm_regs_pkg.sv
rtl/fdm_pkg.sv
rtl/fdm_sync.sv
rtl/fdm_rst_sync.sv
rtl/fdm_rst_taken.sv
rtl/fdm_rst_level.sv
rtl/fdm_rst_seq.sv
rtl/fdm_hs_sync.sv
rtl/fdm_skid.sv
rtl/fdm_fifo.sv
rtl/fdm_ram_1r1w.sv
rtl/fdm_cdc_fifo.sv
rtl/fdm_ingress_mon.sv
rtl/fdm_ingress.sv
rtl/fdm_pktfifo.sv
rtl/fdm_desc.sv
rtl/fdm_burst_size.sv
rtl/fdm_burst_arb.sv
rtl/fdm_burst_w.sv
rtl/fdm_burst.sv
rtl/fdm_chctl.sv
rtl/fdm_cpl.sv
rtl/fdm_wb_irq.sv
rtl/fdm_wb_ch.sv
rtl/fdm_wb.sv
rtl/fdm_top.sv
rtl/fdm_top_min.sv
