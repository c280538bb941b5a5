"""Read throughput of the requester build at a 400-cycle remote round trip."""

import cocotb
from cocotb.triggers import RisingEdge

from atl_env import Env, window_dest
from atl_remote_node import Behavior

ROUND_TRIP = 400
WINDOW_CYCLES = 20000
WARM_UP = 1500
TARGET = 95.0


async def measure(dut, name, id_of, seed):
    env = Env(dut, seed=seed)
    await env.bring_up()
    windows = list(range(16))
    # The link model adds its delivery latency on the way out
    latency = ROUND_TRIP - env.link.deliver_latency
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(latency, latency))
    env.axi.set_ready(1.0, env.rng)

    issued = 0
    start = env.cycle
    window_start_beats = None
    while env.cycle - start < WARM_UP + WINDOW_CYCLES and not env.errors:
        while env.axi.ar.count() < 4:
            window = issued % len(windows)
            env.axi.read(id_of(issued), (window << 30) + 0x40 * ((issued // len(windows)) % 1024), 0)
            issued += 1
        if window_start_beats is None and env.cycle - start >= WARM_UP:
            window_start_beats = env.axi.r_beats
        await RisingEdge(dut.clk)
    env.check_errors()
    beats = env.axi.r_beats - (window_start_beats or 0)
    percent = 100.0 * beats / WINDOW_CYCLES
    print(f"perf {name}: {percent:.2f}")
    env.log.info("perf %s: %.2f (%d beats in %d cycles)", name, percent, beats, WINDOW_CYCLES)
    await env.finish()
    assert percent >= TARGET, f"{name}: {percent:.2f}% of one beat per cycle, target {TARGET}%"


@cocotb.test()
async def test_perf_many_ids(dut):
    """64 B reads on 64 IDs."""
    await measure(dut, "many_ids", lambda index: index % 64, 21)


@cocotb.test()
async def test_perf_one_id(dut):
    """64 B reads on one ID."""
    await measure(dut, "one_id", lambda index: 9, 22)
