`verilator_config
// Testbench backdoor for the wrap tests (dv/tests/top_wrap.py): values no simulation
// reaches by traffic. The counter wrap test deposits near 2^32 into the ingress counters.
public_flat_rw -module "fdm_ingress" -var "cnt_q"
// The HEAD wrap test deposits a ring index just below 2^16 into the core's indices.
public_flat_rw -module "fdm_chctl" -var "head_q"
public_flat_rw -module "fdm_chctl" -var "pkt_idx_q"
public_flat_rw -module "fdm_chctl" -var "rec_idx_q"
public_flat_rw -module "fdm_desc" -var "fetch_q"
public_flat_rw -module "fdm_desc" -var "fill_idx_q"
