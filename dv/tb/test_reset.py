"""Reset alone, in mid-traffic and with an access in the first cycle after it, on either top."""

import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from atl_bridge_env import BridgeEnv
from atl_defs import RX_DEPTH
from atl_env import SRC_NODE, WINDOW_SHIFT, window_dest
from atl_model import Config
from atl_remote_node import FULL_STROBE, Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

READY_PORTS = ("s_axi_arready", "s_axi_awready", "s_axi_wready", "apb_pready", "tl_ready")


def drive_requests_in_reset(dut, on):
    """Valid on every slave channel while reset is held, to show that nothing is taken."""
    value = int(on)
    dut.s_axi_arvalid.value = value
    dut.s_axi_awvalid.value = value
    dut.s_axi_wvalid.value = value
    dut.s_axi_wlast.value = value
    dut.apb_psel.value = value
    dut.apb_penable.value = value
    if on:
        dut.s_axi_arid.value = 1
        dut.s_axi_araddr.value = 0x40
        dut.s_axi_arlen.value = 0
        dut.s_axi_arsize.value = 6
        dut.s_axi_arburst.value = 1
        dut.s_axi_awid.value = 2
        dut.s_axi_awaddr.value = 0x80
        dut.s_axi_awlen.value = 0
        dut.s_axi_awsize.value = 6
        dut.s_axi_awburst.value = 1
        dut.s_axi_wstrb.value = FULL_STROBE
        dut.apb_paddr.value = 0
        dut.apb_pwrite.value = 0


async def hold_reset(env, cycles, with_valids):
    """Assert reset for a number of cycles; the environment checks the ready ports every cycle."""
    dut = env.dut
    # The reset is synchronous, so the ports are checked from the first edge that samples it
    dut.rst_n.value = 0
    env.axi.clear_sources()
    await RisingEdge(dut.clk)
    env.in_reset = True
    if with_valids:
        drive_requests_in_reset(dut, True)
    taken = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        taken += sum(int(getattr(dut, name).value) for name in READY_PORTS)
        await RisingEdge(dut.clk)
    if with_valids:
        drive_requests_in_reset(dut, False)
    return taken


async def full_credit_check(env, limit=200):
    """After tl_ready rises with nothing to receive, exactly the full receive depth comes back."""
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
    if env.link.rx_credits != [RX_DEPTH[0], RX_DEPTH[1]]:
        env.fail(f"RX credits after tl_ready: {env.link.rx_credits}, expected {RX_DEPTH[0]} and {RX_DEPTH[1]}")


@cocotb.test()
async def test_reset_alone(dut):
    """A long reset with requests waiting on every port, then tl_ready, full credits and reset values."""
    env = BridgeEnv(dut, seed=SEED + 300, memory="hand")
    taken = await hold_reset(env, 40, with_valids=True)
    assert taken == 0, "a ready port was high in reset"
    await env.reset(cycles=2)
    await env.wait_ready()
    await full_credit_check(env)
    await check_register_reset(env)
    await env.finish_bridge()


async def check_register_reset(env):
    for name, value in env.regs.items():
        if not name.endswith("_RESET"):
            continue
        register = name[: -len("_RESET")]
        candidates = [register] if register in env.regs else [f"{register}{index}" for index in range(4)]
        for candidate in candidates:
            if candidate not in env.regs:
                continue
            seen = await env.read_reg(candidate)
            if seen != value:
                env.fail(f"{candidate} reads {seen:#x} after reset, expected {value:#x}")


async def release_with_first_cycle_access(env):
    """Release reset with AR, AW and W valid and an APB access phase in the first cycle after it."""
    dut = env.dut
    model = env.model

    # Setup phase of the APB read in the last reset cycle
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = env.regs["ID"]
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    model.reset(env.cycle)
    model.reset_counters()
    model.cfg = Config(aperture_base=0, window_shift=WINDOW_SHIFT, src_node=SRC_NODE)
    model.address_map = {}
    model.class_of_id = [0] * len(model.class_of_id)
    env.axi.reset_state()
    env.link.reset_state()
    env.far.reset()
    if env.master is not None:
        env.master.reset()
    env.power.reset()
    env.in_reset = False
    # The drivers restart as reset ends and raise VALID right after the first edge out of reset
    env.axi.read(4, (1 << 30) + 0x100, 0)
    env.axi.write(5, (1 << 30) + 0x200, 0)
    await RisingEdge(dut.clk)

    # First cycle out of reset: the APB access phase
    dut.apb_penable.value = 1

    pending = {"ar", "aw", "w", "apb"}
    apb_value = None
    apb_waits = 0
    accepted = {}
    for wait in range(2000):
        await FallingEdge(dut.clk)
        handshakes = {
            "ar": int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value),
            "aw": int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value),
            "w": int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value),
            "apb": int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value),
        }
        if "apb" in pending and not handshakes["apb"]:
            apb_waits += 1
        if handshakes["apb"] and "apb" in pending:
            apb_value = (int(dut.apb_prdata.value), int(dut.apb_pslverr.value))
        await RisingEdge(dut.clk)
        for name, done in handshakes.items():
            if done and name in pending:
                pending.discard(name)
                accepted[name] = wait
                if name == "apb":
                    dut.apb_psel.value = 0
                    dut.apb_penable.value = 0
        if not pending:
            break
    if pending:
        env.fail(f"first-cycle accesses never accepted: {sorted(pending)}")
    if apb_value != (env.regs["ID_VALUE"], 0):
        env.fail(f"APB read of ID in the first cycle after reset returned {apb_value}")
    env.log.info("first-cycle accesses accepted after %s cycles, APB with %d wait states", accepted, apb_waits)



async def traffic(env, count, windows, far=True, rate=0.6):
    issued = 0
    while issued < count and not env.errors:
        if env.rng.random() < rate and env.axi.ar.count() < 6 and env.axi.aw.count() < 6:
            env.random_request(list(range(8)), windows)
            if far and env.bridge and len(env.far.open) < 48:
                env.far.random_request()
            issued += 1
        await RisingEdge(env.dut.clk)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with responses, inbound requests, local memory answers and credits in flight, then full traffic."""
    env = BridgeEnv(dut, seed=SEED + 301, memory="hand", read_latency=(100, 200), write_latency=(100, 200))
    await env.bring_up(session=5, windows=4)
    windows = [0, 1]
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(150, 250))
    await traffic(env, 150, windows)

    # Credits in flight both ways: TX credits withheld on VC 0 while requests queue
    env.link.starve = [True, False]
    await traffic(env, 40, windows)
    await env.cycles(20)
    in_flight = len(env.remote.schedule)
    open_inbound = len(env.far.open)
    local_open = len(env.local.reads) + len(env.local.writes) if env.local else 0
    env.log.info("reset with %d responses scheduled, %d inbound open, %d local answers due",
                 in_flight, open_inbound, local_open)

    taken = await hold_reset(env, 4, with_valids=False)
    assert taken == 0, "a ready port was high in reset"
    env.link.starve = [False, False]
    await release_with_first_cycle_access(env)
    await check_register_reset(env)
    await env.wait_ready()
    await env.cycles(300)
    await env.set_session(9)
    if env.bridge:
        await env.write_reg("LOCAL_BASE_HI", 2)
    for window in range(4):
        await env.set_map(window, True, window_dest(window))

    # Full rate afterwards: 64 B reads with a short fixed round trip
    count = 1500
    span = await env.full_rate_reads(count)
    env.log.info("after reset: %d reads in %d cycles", count, span)
    await env.finish_bridge()
    assert in_flight > 0, "no response was in flight at the reset"
    assert env.model.counters["rsp_stale"].low > 0, "no response from before the reset reached the block"
    assert count / span >= 0.9, f"{count} reads took {span} cycles after reset"
    if env.bridge:
        assert open_inbound > 0 and local_open > 0, "no inbound request was open at the reset"


@cocotb.test()
async def test_reset_twice_quickly(dut):
    """Two resets a few cycles apart while tl_ready is still rising, then normal traffic."""
    env = BridgeEnv(dut, seed=SEED + 302, memory="ram")
    env.preload_ram(256)
    await env.bring_up(windows=4)
    await traffic(env, 60, [0, 1, 2, 3])
    for gap in (1, 3, 7):
        await hold_reset(env, 2, with_valids=True)
        await env.reset(cycles=1)
        await env.cycles(gap)
    await env.wait_ready()
    await env.set_session(env.session ^ 0x6)
    for window in range(4):
        await env.set_map(window, True, window_dest(window))
    if env.bridge:
        await env.write_reg("LOCAL_BASE_HI", 2)
    await traffic(env, 200, [0, 1, 2, 3])
    await env.finish_bridge()


@cocotb.test()
async def test_reset_write_first_cycle(dut):
    """AR, AW and W held valid through reset are taken together once the readies rise after edge m + 2."""
    env = BridgeEnv(dut, seed=SEED + 303, memory="hand")
    await env.bring_up(session=4, windows=2)
    await traffic(env, 40, [0, 1])
    await env.wait_quiet()

    dut.rst_n.value = 0
    env.axi.clear_sources()
    await RisingEdge(dut.clk)
    env.in_reset = True
    drive_requests_in_reset(dut, True)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.s_axi_wdata.value = env.rng.getrandbits(512)
    await env.cycles(6)

    # Release with the valids still high; the environment checked every ready low until now
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env.model.reset(env.cycle)
    env.model.reset_counters()
    env.model.cfg = Config(aperture_base=0, window_shift=WINDOW_SHIFT, src_node=SRC_NODE)
    env.model.address_map = {}
    env.model.class_of_id = [0] * len(env.model.class_of_id)
    env.axi.reset_state()
    env.link.reset_state()
    env.far.reset()
    if env.master is not None:
        env.master.reset()
    env.power.reset()
    await ReadOnly()
    taken_at = {channel: 0 for channel in ("ar", "aw", "w") if int(getattr(dut, f"s_axi_{channel}ready").value)}
    env.axi.sample(env.cycle)
    env.in_reset = False
    await RisingEdge(dut.clk)

    # Each channel stays valid until it is taken, counted in edges after edge m
    waiting = [channel for channel in ("ar", "aw", "w") if channel not in taken_at]
    for channel in taken_at:
        getattr(dut, f"s_axi_{channel}valid").value = 0
    for edge in range(1, 200):
        if not waiting:
            break
        await FallingEdge(dut.clk)
        taken = [channel for channel in waiting if int(getattr(dut, f"s_axi_{channel}ready").value)]
        await RisingEdge(dut.clk)
        for channel in taken:
            getattr(dut, f"s_axi_{channel}valid").value = 0
            waiting.remove(channel)
            taken_at[channel] = edge
    dut.s_axi_wlast.value = 0
    env.log.info("held valids taken at these edges after edge m: %s", taken_at)
    assert not waiting, f"never accepted after reset: {waiting}"

    # Both complete with DECODE, then the block works normally
    await env.wait_quiet()
    await env.wait_ready()
    await env.set_session(11)
    for window in range(2):
        await env.set_map(window, True, window_dest(window))
    if env.bridge:
        await env.write_reg("LOCAL_BASE_HI", 2)
    await traffic(env, 60, [0, 1])
    await env.finish_bridge()
    wrong = {channel.upper(): f"m + {edge}" for channel, edge in taken_at.items() if edge != 3}
    assert not wrong, f"held valids taken at edges {wrong}, expected m + 3 as the readies rise after edge m + 2"
