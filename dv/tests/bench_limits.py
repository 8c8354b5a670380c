"""One point of the limit sweeps of `make bench`: a full-rate run with the parameters in
FDM_BENCH_POINT (JSON), its figures written to FDM_BENCH_OUT. Not part of `make test`."""
import json
import os

import cocotb

from fdm_bench import full_rate_run, losses, w_steady
from fdm_env import S_CLK_NS


@cocotb.test()
async def point(dut):
    """Stall policy, so the model stays exact and every stall cycle shows a loss; the
    memory image and records must still match the model."""
    args = json.loads(os.environ["FDM_BENCH_POINT"])
    length, packets = args["length"], args["packets"]
    env = await full_rate_run(dut, args.get("seed", 7801), length, packets,
                              b_latency=args.get("b_latency", 100),
                              max_burst=args.get("max_burst"), stall=True,
                              s_clk_ns=args.get("s_clk_ns", S_CLK_NS),
                              buffer_bytes=args.get("buffer_bytes"),
                              aw_backlog=args.get("aw_backlog"))
    cfg = env.cfg
    stalls, dropped, truncated = await losses(env, packets)
    lat, lat_errors = env.log.record_errors(env, 1, 1 << 30)
    rings = [env.record_region(ch) for ch in range(cfg.num_ch)]
    data_bursts = sum(1 for aw in env.mem.aw_log
                      if not any(lo <= aw["addr"] < hi for lo, hi in rings))
    result = {
        "args": args,
        "stall_cycles": sum(stalls.values()),
        "dropped": dropped,
        "truncated": truncated,
        "w_util": w_steady(env),
        "latencies": sorted(lat),
        "data_bursts": data_bursts,
        "packets": cfg.num_ch * packets,
        "max_in_flight": env.log.max_in_flight(),
        "max_aw_backlog": env.mem.max_aw_backlog,
        # cycles AWVALID waited for AWREADY: AWs held back behind the memory's W backlog
        "aw_wait_cycles": sum(aw["cycle"] - aw["cycle_valid"] for aw in env.mem.aw_log),
    }
    with open(os.environ["FDM_BENCH_OUT"], "w") as out:
        json.dump(result, out)
    cocotb.log.info("bench point %s: stall_cycles=%d dropped=%d w_util=%.3f in_flight_max=%d",
                    args, result["stall_cycles"], dropped, result["w_util"],
                    result["max_in_flight"])
    assert not lat_errors, f"{len(lat_errors)} record problems, first: {lat_errors[0]}"
    await env.check()
