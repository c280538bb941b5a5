"""Read throughput of the bridge build while its completer serves remote 64 B reads."""

import cocotb
from cocotb.triggers import RisingEdge

from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_env import window_dest
from atl_remote_node import Behavior

ROUND_TRIP = 400
WINDOW_CYCLES = 20000
WARM_UP = 1500
TARGET = 95.0
LOCAL_LATENCY = 20


async def measure(dut, name, id_of, seed, serve=True):
    env = BridgeEnv(dut, seed=seed, memory="hand", read_latency=(LOCAL_LATENCY, LOCAL_LATENCY),
                    write_latency=(LOCAL_LATENCY, LOCAL_LATENCY))
    await env.bring_up()
    windows = list(range(16))
    # The link model adds its delivery latency on the way out
    latency = ROUND_TRIP - env.link.deliver_latency
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(latency, latency))
    env.axi.set_ready(1.0, env.rng)

    issued = 0
    served = 0
    start = env.cycle
    start_beats = start_served = None
    while env.cycle - start < WARM_UP + WINDOW_CYCLES and not env.errors:
        while env.axi.ar.count() < 4:
            window = issued % len(windows)
            env.axi.read(id_of(issued), (window << 30) + 0x40 * ((issued // len(windows)) % 1024), 0)
            issued += 1
        # Keep the inbound header lane busy with 64 B reads from every far source
        while serve and len(env.link.rx_header_queue) < 4 and len(env.far.open) < 200:
            source = FAR_SOURCES[served % len(FAR_SOURCES)]
            env.far.read(source, env.far.region(source) + 0x40 * (served % 256), 1)
            served += 1
        if start_beats is None and env.cycle - start >= WARM_UP:
            start_beats = env.axi.r_beats
            start_served = len(env.far.answered)
        await RisingEdge(dut.clk)
    env.check_errors()
    percent = 100.0 * (env.axi.r_beats - (start_beats or 0)) / WINDOW_CYCLES
    completer = 100.0 * (len(env.far.answered) - (start_served or 0)) / WINDOW_CYCLES
    print(f"perf_bridge {name}: {percent:.2f}")
    print(f"perf_bridge {name}_completer: {completer:.2f}")
    env.log.info("perf_bridge %s: %.2f, completer %.2f", name, percent, completer)
    await env.finish_bridge()
    if serve:
        assert completer >= TARGET, f"{name}: completer served {completer:.2f}% of one read per cycle"
    assert percent >= TARGET, f"{name}: {percent:.2f}% of one beat per cycle, target {TARGET}%"


@cocotb.test()
async def test_perf_bridge_many_ids(dut):
    """64 B reads on 64 IDs."""
    await measure(dut, "many_ids", lambda index: index % 64, 31)


@cocotb.test()
async def test_perf_bridge_one_id(dut):
    """64 B reads on one ID."""
    await measure(dut, "one_id", lambda index: 9, 32)


@cocotb.test()
async def test_perf_bridge_no_inbound(dut):
    """64 B reads on 64 IDs with the completer idle, for comparison."""
    await measure(dut, "no_inbound", lambda index: index % 64, 33, serve=False)
