"""Bridge build: the block and local memory reset together with requests outstanding to local memory."""

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_bridge_env import BRIDGE, FAR_SOURCES, BridgeEnv
from atl_env import window_dest
from atl_port_monitor import PortMonitor
from atl_remote_node import Behavior
from test_reset_ports import check_span, drive_reset, setup, traffic

SEED = int(os.environ.get("ATL_SEED", "1"))


@cocotb.test(skip=not BRIDGE)
async def test_reset_with_local_memory(dut):
    """Reads and writes outstanding at local memory on every far source's ID; new requests on the same IDs
    afterwards get their own answers."""
    env = BridgeEnv(dut, seed=SEED + 450, memory="hand", read_latency=(60, 120), write_latency=(60, 120))
    monitor = PortMonitor(env)
    await env.bring_up(session=6, windows=4)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(30, 60))

    # Inbound reads and writes on every source, so every master ID has answers due
    for _ in range(6):
        for src in FAR_SOURCES:
            env.far.random_request(src=src, write_share=0.5)
    await traffic(env, 60)
    for _ in range(400):
        await FallingEdge(dut.clk)
        if len(env.local.reads) >= 4 and len(env.local.writes) >= 4:
            break
    reads, writes = len(env.local.reads), len(env.local.writes)
    ids = {item[2] for item in env.local.reads + env.local.writes}
    answered = len(env.far.answered)

    n = env.cycle + 2
    await drive_reset(env, n, 2)
    await setup(env, session=10)

    # The same IDs again, with answers due where the old ones would have been
    env.local.read_latency = (5, 30)
    env.local.write_latency = (5, 30)
    after = []
    for _ in range(8):
        for src in FAR_SOURCES:
            request = env.far.random_request(src=src, write_share=0.5)
            if request is not None:
                after.append(request)
        await env.cycles(4)
    await traffic(env, 80)
    await env.finish_bridge()
    check_span(monitor, n, 2)
    unanswered = [request for request in after if request.answered_cycle is None]
    env.log.info("reset with %d reads and %d writes at local memory on IDs %s; %d answered before it",
                 reads, writes, sorted(ids), answered)
    assert reads >= 4 and writes >= 4, f"only {reads} reads and {writes} writes outstanding at local memory"
    assert ids >= {src & 0xFF for src in FAR_SOURCES}, f"local memory held IDs {sorted(ids)} at the reset"
    assert not unanswered, f"{len(unanswered)} inbound requests after the reset never answered"
    assert env.local.accepted >= len(after), "requests after the reset did not all reach local memory"
    assert not monitor.errors, f"{len(monitor.errors)} port errors, first: {monitor.errors[0]}"
