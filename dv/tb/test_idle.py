"""Traffic on both sides, then an idle window whose length comes from ATL_IDLE_WINDOW."""

import hashlib
import json
import os

import cocotb
from cocotb.triggers import RisingEdge

from atl_bridge_env import BridgeEnv
from atl_env import window_dest
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))
IDLE_WINDOW = int(os.environ.get("ATL_IDLE_WINDOW", "50000"))
IDLE_REPORT = os.environ.get("ATL_IDLE_REPORT")


@cocotb.test()
async def test_idle_window(dut):
    """Reads, writes and inbound requests, read and write timeouts with late responses, then nothing at all."""
    env = BridgeEnv(dut, seed=SEED + 500, memory="hand")
    await env.bring_up(windows=8)
    for window in range(8):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(20, 200))
    env.axi.set_ready(0.8, env.rng)

    # One silent read and one silent write, so the timer and quarantine
    # paths have run before the window
    silent = window_dest(7)
    env.remote.behavior[silent] = Behavior(latency=(20, 40), silent=True)
    env.axi.read(1, (7 << 30) + 0x40, 0)
    env.axi.write(2, (7 << 30) + 0x80, 0)

    issued = 0
    while issued < 600 and not env.errors:
        if env.rng.random() < 0.5 and env.axi.ar.count() < 6 and env.axi.aw.count() < 6:
            env.random_request(list(range(16)), list(range(7)))
            if env.bridge and len(env.far.open) < 48:
                env.far.random_request()
            issued += 1
        await RisingEdge(dut.clk)

    # Both silent requests time out before their responses are let go
    period = env.model.cfg.timeout_cycles(0)
    for _ in range(2 * period):
        if env.model.quarantined_count() >= 2 or env.errors:
            break
        await RisingEdge(dut.clk)
    if env.model.quarantined_count() < 2:
        env.fail(f"{env.model.quarantined_count()} of 2 silent requests reached quarantine")
    env.remote.behavior[silent] = Behavior(latency=(20, 40))
    env.remote.release_held(silent, env.cycle + 5)
    await env.finish_bridge()

    # The window starts here in both runs, and only the long run goes on.
    # The random state and every completion with its tag and cycles are
    # hashed, so that the two runs can be shown to have taken the same path.
    start = env.cycle
    trace = [(request.serial, request.tag, request.gen, request.accept_cycle, request.complete_cycle,
              int(request.code)) for request in env.model.history]
    fingerprint = hashlib.sha256(repr((env.rng.getstate(), trace)).encode()).hexdigest()
    print(f"idle window starts at cycle {start}")
    idled = 0
    if IDLE_WINDOW:
        while idled < IDLE_WINDOW:
            chunk = min(10000, IDLE_WINDOW - idled)
            await env.cycles(chunk)
            idled += chunk
            env.log.info("idle for %d cycles", idled)
        if not int(dut.lp_req.value):
            env.fail("lp_req low after the idle window")
        env.check_errors()
    if IDLE_REPORT:
        with open(IDLE_REPORT, "w", encoding="ascii") as handle:
            json.dump({"start": start, "idle": idled, "path": fingerprint}, handle)
