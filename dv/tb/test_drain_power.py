"""Drains started while the link sits in its low-power state, with slow wake-ups."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from atl_defs import NUM_TAGS, DestState, ErrCode, MsgType
from atl_env import window_dest
from atl_fault_env import FaultEnv
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

DRAIN_WINDOW = 3
DRAIN_TIMEOUT_TICKS = 600
ANSWER_LATENCY = 20


async def watch_power(env, edges):
    """Records the cycles at which lp_req and lp_ack fall."""
    previous = (int(env.dut.lp_req.value), int(env.dut.lp_ack.value))
    while True:
        await RisingEdge(env.dut.clk)
        now = (int(env.dut.lp_req.value), int(env.dut.lp_ack.value))
        for index, name in enumerate(("lp_req", "lp_ack")):
            if previous[index] and not now[index]:
                edges.setdefault(name, []).append(env.cycle)
        previous = now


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
    dest = window_dest(DRAIN_WINDOW)
    await env.force_fail(dest)
    await env.wait_walk(dest)
    await env.read_log()
    await env.write_reg("INT_STATUS", env.reg("INT_ALL"))
    env.remote.marker_latency[dest] = ANSWER_LATENCY

    asleep = await env.wait_for(lambda: int(dut.lp_req.value) and int(dut.lp_ack.value), 3000)
    if not env.expect(asleep, "the block did not enter low power while idle"):
        env.check_findings()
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
    env.expect(req_fall is not None and req_fall - start < 100, f"lp_req fell at {req_fall}, START_DRAIN at {start}")
    if req_fall is not None and ack_fall is not None:
        # The link model holds lp_ack for the whole wake-up, or the case tests nothing
        env.expect(ack_fall - req_fall >= wake_delay, f"lp_ack fell {ack_fall - req_fall} cycles after lp_req")
    marker = next((cycle for cycle, header in env.remote.sent
                   if header.mtype == MsgType.DRAIN_MARKER and header.dst == dest), None)
    env.log.info("START_DRAIN at %d, lp_req fell at %s, lp_ack at %s, marker at %s, drain timeout %d cycles",
                 start, req_fall, ack_fall, marker, drain_cycles)

    # The answer ends the drain, however long the wake-up took
    healthy = await env.wait_state(dest, DestState.HEALTHY, wake_delay + drain_cycles + 2000)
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
