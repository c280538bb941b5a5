"""Drains started while the link sits in its low-power state, with slow wake-ups."""

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_defs import NUM_TAGS, DestState, ErrCode, MsgType
from atl_env import window_dest
from atl_fault_env import FaultEnv
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

DRAIN_WINDOW = 3
DRAIN_TIMEOUT_TICKS = 600
ANSWER_LATENCY = 20


async def watch_power(env, edges):
    """Records the first cycles with lp_req and lp_ack low after being high, and the PREADY of START_DRAIN.

    Everything is sampled at the falling edge, so a cycle is the one in which
    the level is seen at the ports.
    """
    dut = env.dut
    previous = (int(dut.lp_req.value), int(dut.lp_ack.value))
    while True:
        await FallingEdge(dut.clk)
        now = (int(dut.lp_req.value), int(dut.lp_ack.value))
        for index, name in enumerate(("lp_req", "lp_ack")):
            if previous[index] and not now[index]:
                edges.setdefault(name, []).append(env.cycle)
        previous = now
        if (int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value)
                and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) == env.regs["DEST_CMD"]
                and (int(dut.apb_pwdata.value) >> 16) & 3 == env.reg("HCMD_START_DRAIN")):
            edges.setdefault("start_drain", []).append(env.cycle)


async def failed_and_asleep(env):
    """Fail the drain window's destination while it is idle and wait for the low-power handshake."""
    dut = env.dut
    dest = window_dest(DRAIN_WINDOW)
    await env.force_fail(dest)
    await env.wait_walk(dest)
    await env.read_log()
    await env.write_reg("INT_STATUS", env.reg("INT_ALL"))
    env.remote.marker_latency[dest] = ANSWER_LATENCY
    asleep = await env.wait_for(lambda: int(dut.lp_req.value) and int(dut.lp_ack.value), 3000)
    if not env.expect(asleep, "the block did not enter low power while idle"):
        env.check_findings()
    return dest


async def drain_in_low_power(env, wake_share):
    """START_DRAIN on a FAILED destination while lp_req and lp_ack are high; the link takes wake_share drain timeouts to wake.

    The block enters low power only with no tag quarantined, so the failed
    destination holds none here. We fail it while it is idle and then wait
    for the handshake.
    """
    dut = env.dut
    await env.bring_up(windows=4)
    await env.write_reg("DRAIN_TIMEOUT", DRAIN_TIMEOUT_TICKS)
    drain_cycles = DRAIN_TIMEOUT_TICKS * env.model.cfg.timebase_div
    wake_delay = int(wake_share * drain_cycles)
    dest = await failed_and_asleep(env)
    free, held = await env.tag_count()
    env.expect((free, held) == (NUM_TAGS, 0), f"TAG_COUNT {free} free, {held} quarantined in low power")

    edges = {}
    cocotb.start_soon(watch_power(env, edges))
    env.link.lp_wake_delay = wake_delay
    start = env.cycle
    env.expect(await env.start_drain(dest), "START_DRAIN refused")

    def marker_sent():
        return any(header.mtype == MsgType.DRAIN_MARKER and header.dst == dest for _, header in env.remote.sent)

    sent = await env.wait_for(marker_sent, wake_delay + 1000)
    env.expect(sent, f"no drain marker within {wake_delay + 1000} cycles of START_DRAIN "
                     f"(lp_req {int(dut.lp_req.value)}, lp_ack {int(dut.lp_ack.value)})")
    req_fall = edges.get("lp_req", [None])[0]
    ack_fall = edges.get("lp_ack", [None])[0]
    ready = edges.get("start_drain", [None])[0]

    # The drain holds off lp_req from the cycle after its PREADY, and with
    # lp_ack already high lp_req is low in the cycle after that
    env.expect(ready is not None, "no PREADY seen for START_DRAIN")
    if ready is not None:
        env.expect(req_fall == ready + 2, f"lp_req fell in cycle {req_fall}, PREADY of START_DRAIN in {ready}")
    if req_fall is not None and ack_fall is not None:
        # The link model holds lp_ack for the whole wake-up, or the case tests nothing
        env.expect(ack_fall - req_fall >= wake_delay, f"lp_ack fell {ack_fall - req_fall} cycles after lp_req")
    marker = next((cycle for cycle, header in env.remote.sent
                   if header.mtype == MsgType.DRAIN_MARKER and header.dst == dest), None)
    env.log.info("START_DRAIN at %d with PREADY in %s, lp_req fell at %s, lp_ack at %s, marker at %s, "
                 "drain timeout %d cycles", start, ready, req_fall, ack_fall, marker, drain_cycles)

    await drain_ends(env, dest, start, marker, wake_delay + drain_cycles + 2000)


async def drain_ends(env, dest, start, marker, limit):
    """The answer ends the drain, the destination is back in service, and the test finishes."""
    drain_cycles = DRAIN_TIMEOUT_TICKS * env.model.cfg.timebase_div
    healthy = await env.wait_state(dest, DestState.HEALTHY, limit)
    state, strikes, _ = await env.dest_status(dest)
    env.expect(healthy is not None, f"destination {state.name} after its drain was answered "
                                    f"(marker {None if marker is None else marker - start} cycles after START_DRAIN, "
                                    f"drain timeout {drain_cycles} cycles)")
    if healthy is not None:
        env.drain_done(dest)
    else:
        env.model.set_dest_state(dest, state, env.cycle)
    await env.cycles(100)

    counts = {name: await env.counter(name) for name in ("CNT_DRAIN_DONE", "CNT_DRAIN_TIMEOUT", "CNT_DRAIN_DROPPED")}
    env.expect(counts == {"CNT_DRAIN_DONE": 1, "CNT_DRAIN_TIMEOUT": 0, "CNT_DRAIN_DROPPED": 0}, f"counters {counts}")
    status = await env.int_status()
    env.expect(status & env.reg("INT_DRAIN_DONE") and not status & env.reg("INT_DRAIN_TIMEOUT"),
               f"INT_STATUS {status:#x}")
    records = await env.read_log()
    env.expect(not records, f"log records after an answered drain: {records}")
    env.expect(strikes == 0, f"{strikes} strikes after the drain")
    free, held = await env.tag_count()
    env.expect((free, held) == (NUM_TAGS, 0), f"TAG_COUNT {free} free, {held} quarantined after the drain")

    # Back in service
    if healthy is not None:
        env.remote.behavior[dest] = Behavior(latency=(20, 40))
        first = env.model.serial
        for index in range(4):
            env.axi.read(60 + index, (DRAIN_WINDOW << 30) + 0x40 * index, 0)
        await env.wait_quiet()
        codes = {ErrCode(request.code).name for request in env.history_of(dest=dest, since=first)}
        env.expect(codes == {"NONE"}, f"reads after the drain completed {codes}")
    await env.finish(check_counters=False)
    env.check_findings()


@cocotb.test()
async def test_drain_low_power_slow_wake(dut):
    """The link takes twice the drain timeout to wake; the marker still goes out and its answer ends the drain."""
    env = FaultEnv(dut, seed=SEED + 710)
    await drain_in_low_power(env, wake_share=2)


@cocotb.test()
async def test_drain_low_power_wake_within_timeout(dut):
    """The link takes half the drain timeout to wake; the drain is answered and finishes."""
    env = FaultEnv(dut, seed=SEED + 711)
    await drain_in_low_power(env, wake_share=0.5)


# A drain started against the rise of lp_req that a local read leads to

AT_RISE_IDLE = 16
INVALID_WINDOW = 100


async def trace_ports(env, trace):
    """lp_req and lp_ack of every cycle and the last cycle with an event at the ports, at the falling edge."""
    dut = env.dut
    names = ("s_axi_arvalid", "s_axi_awvalid", "s_axi_wvalid", "lk_rx_d_valid", "lk_rx_h_valid",
             "tl_tx_d_valid", "tl_tx_h_valid")
    while True:
        await FallingEdge(dut.clk)
        cycle = env.cycle
        trace["levels"][cycle] = (int(dut.lp_req.value), int(dut.lp_ack.value))
        handshake = ((int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value))
                     or (int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value)))
        credit = int(dut.tl_rx_credit_vc0.value) or int(dut.tl_rx_credit_vc1.value)
        if handshake or credit or any(int(getattr(dut, name).value) for name in names):
            trace["last_event"] = cycle
        action = trace["actions"].pop(cycle, None)
        if action is not None:
            action(cycle)


async def finish_command(env, access):
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(50):
        await FallingEdge(dut.clk)
        if int(dut.apb_pready.value):
            access["ready"] = env.cycle
            break
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0


async def drain_at_rise(env, ready_offset):
    """START_DRAIN whose PREADY comes ready_offset cycles from the rise of lp_req.

    The rise follows the R handshake of a lone local read by IDLE_CYCLES + 1.
    The START_DRAIN write is driven from the falling edge of its setup cycle,
    so its PREADY comes two cycles later.
    """
    dut = env.dut
    await env.bring_up(windows=4)
    await env.write_reg("DRAIN_TIMEOUT", DRAIN_TIMEOUT_TICKS)
    await env.write_reg("IDLE_CYCLES", AT_RISE_IDLE)
    dest = await failed_and_asleep(env)

    # A local read wakes the block, and its R handshake is the last event at the ports
    trace = {"levels": {}, "last_event": None, "actions": {}}
    cocotb.start_soon(trace_ports(env, trace))
    first = env.model.serial
    env.axi.read(9, INVALID_WINDOW << 30, 0)
    done = await env.wait_for(lambda: env.model.history and env.model.history[-1].serial > first, 500)
    env.expect(done, "the local read did not complete")
    completion = env.model.history[-1].complete_cycle
    await env.cycles(2)
    env.expect(trace["last_event"] == completion, f"port event in cycle {trace['last_event']} after the R "
                                                  f"handshake in {completion}")
    rise = completion + AT_RISE_IDLE + 1
    access = {}

    def command(cycle):
        dut.apb_paddr.value = env.regs["DEST_CMD"]
        dut.apb_pwrite.value = 1
        dut.apb_pwdata.value = (env.reg("HCMD_START_DRAIN") << 16) | dest
        dut.apb_pstrb.value = 0xF
        dut.apb_pprot.value = 0
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        env.model.set_dest_state(dest, DestState.DRAINING, cycle)
        access["task"] = cocotb.start_soon(finish_command(env, access))

    setup = rise + ready_offset - 2
    env.expect(setup > env.cycle, f"setup cycle {setup} already past")
    trace["actions"][setup] = command
    await env.wait_for(lambda: "ready" in access, rise + 50 - env.cycle)
    env.expect(access.get("ready") == rise + ready_offset,
               f"PREADY of START_DRAIN in cycle {access.get('ready')}, placed for {rise + ready_offset}")
    await env.cycles(20)
    levels = trace["levels"]
    ack = next((cycle for cycle in sorted(levels) if cycle >= rise and levels[cycle][1]), None)
    fall = next((cycle for cycle in sorted(levels) if cycle > rise and not levels[cycle][0]), None)
    if ready_offset < -1:
        # The drain is in flight in the cycle before the rise, so it stops it
        env.expect(not levels.get(rise, (1, 0))[0], f"lp_req rose in cycle {rise} with a drain in flight from "
                                                    f"{access.get('ready', 0) + 1}")
    else:
        # The drain meets the rise and wakes the block once lp_ack is high
        env.expect(levels.get(rise - 1, (1, 0))[0] == 0 and levels.get(rise, (0, 0))[0] == 1,
                   f"lp_req did not rise in cycle {rise} with the PREADY of START_DRAIN in the cycle before")
        env.expect(ack is not None and fall == ack + 1, f"lp_req fell in cycle {fall}, lp_ack high from {ack}")
    env.log.info("R handshake in %d, rise due in %d, PREADY of START_DRAIN in %s, lp_ack high from %s, "
                 "lp_req low from %s", completion, rise, access.get("ready"), ack, fall)
    marker = next((cycle for cycle, header in env.remote.sent
                   if header.mtype == MsgType.DRAIN_MARKER and header.dst == dest), None)
    await drain_ends(env, dest, setup, marker, DRAIN_TIMEOUT_TICKS * env.model.cfg.timebase_div + 2000)


@cocotb.test()
async def test_drain_ready_before_rise(dut):
    """PREADY of START_DRAIN two cycles before the rise of lp_req: the drain stops the rise."""
    env = FaultEnv(dut, seed=SEED + 712)
    await drain_at_rise(env, ready_offset=-2)


@cocotb.test()
async def test_drain_ready_just_before_rise(dut):
    """PREADY of START_DRAIN in the cycle before the rise: lp_req rises, then falls once lp_ack is high."""
    env = FaultEnv(dut, seed=SEED + 713)
    await drain_at_rise(env, ready_offset=-1)
