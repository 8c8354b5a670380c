`verilator_config
// Testbench backdoor: the counter wrap test deposits values near 2^32 into the ingress
// counters, which no simulation could reach by traffic.
public_flat_rw -module "fdm_ingress" -var "cnt_q"
