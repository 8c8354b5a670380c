# fdm_hs_sync: one transfer per toggle and a stable bundle at capture, on two unrelated
# clocks, reset-free and with either side's reset asserting at any time.
[tasks]
no_reset
dst_reset
src_reset

[options]
mode prove
timeout 300
multiclock on

[engines]
abc pdr

[script]
no_reset: read_slang -D SYNTHESIS fdm_sync.sv fdm_hs_sync.sv fdm_hs_sync_fv.sv --top fdm_hs_sync_fv
dst_reset: read_slang -D SYNTHESIS fdm_sync.sv fdm_hs_sync.sv fdm_hs_sync_fv.sv --top fdm_hs_sync_fv -G DstReset=1
src_reset: read_slang -D SYNTHESIS fdm_sync.sv fdm_hs_sync.sv fdm_hs_sync_fv.sv --top fdm_hs_sync_fv -G SrcReset=1
prep -top fdm_hs_sync_fv

[files]
../../rtl/fdm_sync.sv
../../rtl/fdm_hs_sync.sv
fdm_hs_sync_fv.sv
