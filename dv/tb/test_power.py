"""Low-power handshake at the top level of either build."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_env import window_dest
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

# Cycles between the last port activity and lp_req that we allow beyond IDLE_CYCLES,
# for queues to drain and credits to settle
IDLE_SLACK = 40


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(env.dut.clk)
    env.fail(f"{what} not seen within {limit} cycles")
    return False


def busy(env):
    return bool(env.model.outstanding() or env.model.quarantined_count() or env.far.open
                or not env.link.rx_idle() or not env.remote.idle())


async def watch_busy(env):
    """lp_req must not rise while any request is open on either side."""
    previous = 0
    while True:
        await RisingEdge(env.dut.clk)
        request = int(env.dut.lp_req.value)
        # A request taken at the very edge where lp_req rises could not have stopped it
        settled = env.cycle - 1
        arrived = [item for item in env.far.open.values()
                   if item.arrival_cycle is not None and item.arrival_cycle < settled]
        accepted = [item for item in env.model.outstanding() if item.accept_cycle < settled]
        if request and not previous and (accepted or env.model.quarantined_count() or arrived):
            env.fail(f"lp_req rose at cycle {env.cycle} with requests open or tags quarantined")
        previous = request


async def start(dut, seed, idle_cycles=None):
    env = BridgeEnv(dut, seed=seed, memory="hand", read_latency=(5, 20), write_latency=(5, 20))
    await env.bring_up(windows=4)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(20, 40))
    if idle_cycles is not None:
        await env.write_reg("IDLE_CYCLES", idle_cycles)
    cocotb.start_soon(watch_busy(env))
    return env


def inbound(env):
    request = env.far.read(FAR_SOURCES[0], env.far.region(FAR_SOURCES[0]) + 0x40 * env.rng.randrange(64), 1)
    return request


def outbound(env):
    env.axi.read(env.rng.randrange(8), (env.rng.randrange(4) << 30) + 0x40 * env.rng.randrange(64), 0)


async def reach_low_power(env, limit=3000):
    await wait_for(env, lambda: not busy(env), limit, "quiet ports")
    await wait_for(env, lambda: int(env.dut.lp_ack.value) and int(env.dut.lp_req.value), limit,
                   "lp_req and lp_ack both high")


async def settle(env, limit=3000):
    await wait_for(env, lambda: not busy(env) and not int(env.dut.lp_ack.value), limit, "requests answered")


@cocotb.test()
async def test_power_idle_entry(dut):
    """lp_req rises IDLE_CYCLES after the last activity, at the reset value and at a programmed one."""
    env = await start(dut, SEED + 200)
    for idle_cycles, traffic in ((64, 40), (300, 40), (16, 10)):
        if idle_cycles != 64:
            await env.write_reg("IDLE_CYCLES", idle_cycles)
        await settle(env)
        rises = len(env.power.rises)
        for _ in range(traffic):
            env.random_request(list(range(8)), list(range(4)))
            if env.bridge:
                env.far.random_request()
            await env.cycles(env.rng.randint(0, 6))
        await wait_for(env, lambda: len(env.power.rises) > rises, 20000, f"lp_req with IDLE_CYCLES {idle_cycles}")
        if len(env.power.rises) > rises:
            cycle, gap = env.power.rises[-1]
            env.log.info("IDLE_CYCLES %d: lp_req rose %d cycles after the last activity", idle_cycles, gap)
            if not idle_cycles <= gap <= idle_cycles + IDLE_SLACK:
                env.fail(f"lp_req rose {gap} cycles after the last port activity with IDLE_CYCLES {idle_cycles}")
        await wait_for(env, lambda: int(dut.lp_ack.value), 100, "lp_ack")
        # Low-power state is held while nothing happens
        await env.cycles(idle_cycles + 200)
        if not int(dut.lp_req.value):
            env.fail(f"lp_req fell with no activity (IDLE_CYCLES {idle_cycles})")
        outbound(env)
        await settle(env)
    await env.finish_bridge()


async def sweep_entry(env, event, label):
    """One event at each cycle from three before lp_req rises to well into the low-power state."""
    phases = set()
    gap = None
    for offset in [None] + list(range(-3, env.link.lp_ack_delay + 6)):
        # Wake up, go quiet, and place the event relative to the rise of lp_req
        event(env)
        await settle(env)
        rises = len(env.power.rises)
        if offset is None or offset >= 0:
            await wait_for(env, lambda: len(env.power.rises) > rises, 5000, f"lp_req before {label}")
            if len(env.power.rises) == rises:
                continue
            rise, gap = env.power.rises[-1]
            if offset is None:
                continue
            target = rise + offset
        else:
            # Before the rise we go by the idle count seen in the iteration before
            target = env.power.last_activity + gap + offset
        while env.cycle < target:
            await RisingEdge(env.dut.clk)
        phase = (int(env.dut.lp_req.value), int(env.dut.lp_ack.value))
        phases.add(phase)
        event(env)
        await settle(env)
        env.log.info("%s at offset %d landed in phase lp_req=%d lp_ack=%d", label, offset, *phase)
    missing = {(1, 0), (1, 1)} - phases
    if missing:
        env.fail(f"{label} sweep never landed in phases {sorted(missing)}")


@cocotb.test()
async def test_power_entry_inbound(dut):
    """An inbound request in every cycle of low-power entry is answered, and nothing is sent early."""
    env = await start(dut, SEED + 201, idle_cycles=24)
    await sweep_entry(env, inbound, "RX beat")
    await env.finish_bridge()


@cocotb.test()
async def test_power_entry_axi(dut):
    """An AXI request in every cycle of low-power entry completes."""
    env = await start(dut, SEED + 202, idle_cycles=24)
    await sweep_entry(env, outbound, "AXI request")
    await env.finish_bridge()


@cocotb.test()
async def test_power_exit(dut):
    """A second event in every cycle of the exit that a first one started, both ways round."""
    env = await start(dut, SEED + 203, idle_cycles=24)
    for first, second, label in ((outbound, inbound, "AXI then RX"), (inbound, outbound, "RX then AXI"),
                                 (outbound, outbound, "AXI then AXI"), (inbound, inbound, "RX then RX")):
        for delay in range(0, 8):
            await settle(env)
            await reach_low_power(env)
            first(env)
            await env.cycles(delay)
            second(env)
            await settle(env)
        env.log.info("%s swept", label)
    await env.finish_bridge()


@cocotb.test()
async def test_power_link_leaves(dut):
    """The link drops lp_ack on its own; lp_req follows and the block can enter again."""
    env = await start(dut, SEED + 204, idle_cycles=24)
    for round_index in range(3):
        await settle(env)
        await reach_low_power(env)
        falls = len(env.power.falls)
        delay = env.link.lp_ack_delay
        env.link.lp_ack_delay = 1 << 30
        env.link.lp_ack = 0
        await wait_for(env, lambda: len(env.power.falls) > falls, 16, "lp_req after the link left")
        # lp_req may rise again during the random wait, so rises count from its fall
        rises = len(env.power.rises)
        await env.cycles(env.rng.randint(0, 30))
        env.link.lp_ack_delay = delay
        if round_index == 1:
            outbound(env)
            rises = len(env.power.rises)
        await settle(env)
        await wait_for(env, lambda: len(env.power.rises) > rises, 2000, "lp_req again after the link left")
    await env.finish_bridge()


@cocotb.test()
async def test_power_quarantine_holds(dut):
    """A quarantined tag keeps lp_req low until its late response releases it."""
    env = await start(dut, SEED + 205, idle_cycles=24)
    dest = window_dest(1)
    env.remote.behavior[dest] = Behavior(latency=(20, 40), silent=True)
    env.axi.read(3, (1 << 30) + 0x80, 0)
    period = env.model.cfg.timeout_cycles(0)
    await wait_for(env, lambda: env.model.quarantined_count() == 1, period * 2, "timeout of the silent read")
    for _ in range(600):
        await RisingEdge(dut.clk)
        if int(dut.lp_req.value):
            env.fail(f"lp_req rose at cycle {env.cycle} with a tag quarantined")
            break
    env.remote.behavior[dest] = Behavior(latency=(20, 40))
    env.remote.release_held(dest, env.cycle + 5)
    await wait_for(env, lambda: env.model.quarantined_count() == 0, 500, "late release")
    rises = len(env.power.rises)
    await wait_for(env, lambda: len(env.power.rises) > rises, 2000, "lp_req after the late release")
    await env.finish_bridge()
