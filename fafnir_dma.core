CAPI=2:
# Fafnir-DMA as a FuseSoC core: the RTL of rtl/fdm.f with both top levels, Verilator lint
# of each and a smoke simulation; the cocotb suite runs with make test.
name: fafnir:dma:fafnir_dma:1.0.0
description: Eight-channel AXI4-Stream to AXI4 write DMA with descriptor rings

filesets:
  # Same files and order as rtl/fdm.f (make lint checks it).
  rtl:
    file_type: systemVerilogSource
    files:
      - rtl/fdm_axi_typedef.svh: {is_include_file: true}
      - rtl/fdm_regs_pkg.sv
      - rtl/fdm_pkg.sv
      - rtl/fdm_sync.sv
      - rtl/fdm_rst_sync.sv
      - rtl/fdm_rst_taken.sv
      - rtl/fdm_rst_level.sv
      - rtl/fdm_rst_seq.sv
      - rtl/fdm_hs_sync.sv
      - rtl/fdm_skid.sv
      - rtl/fdm_fifo.sv
      - rtl/fdm_ram_1r1w.sv
      - rtl/fdm_cdc_fifo.sv
      - rtl/fdm_ingress_mon.sv
      - rtl/fdm_ingress.sv
      - rtl/fdm_pktfifo.sv
      - rtl/fdm_desc.sv
      - rtl/fdm_burst_size.sv
      - rtl/fdm_burst_arb.sv
      - rtl/fdm_burst_w.sv
      - rtl/fdm_burst.sv
      - rtl/fdm_chctl.sv
      - rtl/fdm_cpl.sv
      - rtl/fdm_wb_irq.sv
      - rtl/fdm_wb_ch.sv
      - rtl/fdm_wb.sv
      - rtl/fdm_top.sv
      - rtl/fdm_top_min.sv
  lint_waivers:
    files:
      - rtl/fdm_lint.vlt: {file_type: vlt}
  tb:
    file_type: systemVerilogSource
    files:
      - dv/tb/fdm_smoke_tb.sv

targets:
  default: &default
    filesets: [rtl]
    toplevel: fdm_top

  lint:
    <<: *default
    description: Verilator -Wall lint of robot-main (fdm_top)
    filesets: [lint_waivers, rtl]
    default_tool: verilator
    tools:
      verilator:
        mode: lint-only
        verilator_options: [-Wall]

  lint_min:
    <<: *default
    description: Verilator -Wall lint of robot-min (fdm_top_min)
    filesets: [lint_waivers, rtl]
    toplevel: fdm_top_min
    default_tool: verilator
    tools:
      verilator:
        mode: lint-only
        verilator_options: [-Wall]

  sim:
    description: Self-checking smoke test of robot-main (reset, identity, a channel register)
    filesets: [rtl, tb]
    toplevel: fdm_smoke_tb
    default_tool: verilator
    tools:
      verilator:
        mode: binary
        verilator_options: [--timing, --assert, -Wno-fatal, -Wno-lint, -Wno-style]
