"""Destination health, strikes and drains of the requester build."""

import os

import cocotb

from atl_defs import DestState, ErrCode, MsgType
from atl_env import window_dest
from atl_fault_cases import exhaust_vc0
from atl_fault_env import FaultEnv
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))


async def thresholds(env):
    value = await env.read_reg("HEALTH_THRESH")
    suspect = (value & env.reg("HEALTH_THRESH_SUSPECT_MASK")) >> env.reg("HEALTH_THRESH_SUSPECT_SHIFT")
    fail = (value & env.reg("HEALTH_THRESH_FAIL_MASK")) >> env.reg("HEALTH_THRESH_FAIL_SHIFT")
    return suspect, fail


async def fail_with_quarantine(env, window, count=12):
    """Sends reads and writes to a silent destination, forces it FAILED and waits for the walk."""
    dest = window_dest(window)
    env.remote.behavior[dest] = Behavior(silent=True)
    first = env.model.serial
    for index in range(count):
        addr = (window << 30) + 0x1000 * index
        if index % 3 == 2:
            env.axi.write(20 + index % 4, addr, index % 4)
        else:
            env.axi.read(20 + index % 4, addr, index % 4)
    await env.wait_for(lambda: len(env.remote.held.get(dest, [])) == count, 1000)
    await env.force_fail(dest)
    await env.wait_for(lambda: env.quiet(), 2000)
    await env.wait_walk(dest)
    aborted = env.history_of(dest=dest, since=first)
    return dest, aborted


@cocotb.test()
async def test_strikes_suspect_then_failed(dut):
    """A destination that keeps timing out turns SUSPECT and then FAILED by itself while another streams at full rate (R8)."""
    env = FaultEnv(dut, seed=SEED + 60)
    await env.bring_up(windows=4)
    suspect, fail = await thresholds(env)
    env.model.cfg.suspect_threshold, env.model.cfg.fail_threshold = suspect, fail
    await env.write_reg("INT_ENABLE", env.reg("INT_ALL"))
    failing = window_dest(2)
    streaming = window_dest(0)
    env.remote.behavior[failing] = Behavior(silent=True)
    env.remote.behavior[streaming] = Behavior(latency=(30, 30))

    running = {"on": True}
    cocotb.start_soon(env.stream(list(range(32, 48)), [0], lambda: not running["on"], write_share=0.2))
    for index in range(fail + 2):
        env.axi.read(8, (2 << 30) + 0x1000 * index, 0)
        await env.cycles(150)

    # Follow the state through DEST_STATUS
    timeline = []
    start = env.cycle
    while env.cycle - start < 6000 and not env.errors:
        state, strikes, _ = await env.dest_status(failing)
        if not timeline or timeline[-1][1:] != (state, strikes):
            timeline.append((env.cycle, state, strikes))
        if state == DestState.FAILED:
            break
        await env.cycles(10)
    running["on"] = False
    await env.wait_for(env.quiet, 3000)
    env.log.info("timeline %s", [(cycle, state.name, strikes) for cycle, state, strikes in timeline])

    states = [state for _, state, _ in timeline]
    env.expect(DestState.SUSPECT in states, "never SUSPECT")
    env.expect(states and states[-1] == DestState.FAILED, "never FAILED")
    for _, state, strikes in timeline:
        if state == DestState.SUSPECT:
            env.expect(suspect <= strikes < fail, f"SUSPECT with {strikes} strikes")
        if state == DestState.HEALTHY:
            env.expect(strikes < suspect, f"HEALTHY with {strikes} strikes")
    codes = [request.code for request in env.history_of(dest=failing)]
    env.expect(codes.count(ErrCode.READ_TIMEOUT) == fail, f"codes {[ErrCode(code).name for code in codes]}")
    env.expect(all(code in (ErrCode.READ_TIMEOUT, ErrCode.DEST_ABORT_READ) for code in codes), "codes")
    stream_codes = {request.code for request in env.history_of(dest=streaming)}
    env.expect(stream_codes == {ErrCode.NONE}, f"streaming destination codes {stream_codes}")
    env.expect(len(env.history_of(dest=streaming)) > 2000, "streaming destination did not stream")

    for name, expected in (("CNT_DEST_SUSPECT", 1), ("CNT_DEST_FAILED", 1), ("CNT_TIMEOUT_ABORT", fail)):
        value = await env.counter(name)
        env.expect(value == expected, f"{name} reads {value}, expected {expected}")
    status = await env.int_status()
    for name in ("INT_DEST_SUSPECT", "INT_DEST_FAILED"):
        env.expect(status & env.reg(name), f"INT_STATUS {status:#x} without {name}")
    records = await env.read_log()
    overflow = await env.read_reg("LOG_OVERFLOW")
    env.expect(len(records) + overflow == fail + 1 and all(record["dest"] == failing for record in records),
               f"log after {fail} timeouts and one failure (LOG_OVERFLOW {overflow}): {records}")

    env.remote.release_held(failing, env.cycle + 4, spacing=3)
    await env.cycles(100)
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_claim_clears_strikes(dut):
    """A claimed response clears its destination's strikes, so timeouts must start over to reach SUSPECT."""
    env = FaultEnv(dut, seed=SEED + 61)
    await env.bring_up(windows=4)
    suspect, _ = await thresholds(env)
    dest = window_dest(1)
    env.remote.behavior[dest] = Behavior(latency=(20, 20))
    held = set()
    env.remote.hold_filter = lambda header: header.dst == dest and (header.addr >> 12) in held

    async def timeout_one(page):
        held.add(page)
        env.axi.read(3, (1 << 30) + (page << 12), 0)
        await env.cycles(4)
        await env.wait_for(env.quiet, 6000)

    for page in range(suspect - 1):
        await timeout_one(page)
    _, strikes, _ = await env.dest_status(dest)
    env.expect(strikes == suspect - 1, f"{strikes} strikes after {suspect - 1} timeouts")

    env.axi.read(3, (1 << 30) + 0x40000, 0)
    await env.cycles(4)
    await env.wait_for(env.quiet, 1000)
    state, strikes, _ = await env.dest_status(dest)
    env.expect(strikes == 0 and state == DestState.HEALTHY, f"{state.name} with {strikes} strikes after a claim")

    await timeout_one(0x41)
    state, strikes, _ = await env.dest_status(dest)
    env.expect(strikes == 1 and (state == DestState.HEALTHY or suspect <= 1),
               f"{state.name} with {strikes} strikes after one more timeout")
    env.remote.release_held(dest, env.cycle + 2, spacing=4)
    await env.cycles(40)
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_drain_after_walk(dut):
    """Drain of a FAILED destination: refused during the walk, marker behind earlier requests, release, HEALTHY."""
    env = FaultEnv(dut, seed=SEED + 62)
    await env.bring_up(windows=8)
    await env.set_thresholds(15, 15)
    await env.write_reg("INT_ENABLE", env.reg("INT_ALL"))
    env.remote.default = Behavior(latency=(20, 40))

    # Commands that must be refused
    dest = window_dest(3)
    env.expect(not await env.dest_command(dest, env.reg("HCMD_START_DRAIN")), "drain of a HEALTHY destination accepted")
    env.remote.behavior[dest] = Behavior(silent=True)
    first = env.model.serial
    for index in range(24):
        addr = (3 << 30) + 0x1000 * index
        if index % 2:
            env.axi.write(20 + index % 4, addr, index % 4)
        else:
            env.axi.read(20 + index % 4, addr, index % 4)
    await env.wait_for(lambda: len(env.remote.held.get(dest, [])) == 24, 1000)
    await env.force_fail(dest)
    state, _, walking = await env.dest_status(dest)
    if walking:
        env.expect(not await env.dest_command(dest, env.reg("HCMD_START_DRAIN")), "drain accepted during the walk")
    env.expect(not await env.dest_command(dest, env.reg("HCMD_CLEAR")), "CLEAR of a FAILED destination accepted")
    env.expect(not await env.dest_command(dest, env.reg("HCMD_FORCE_FAIL")), "FORCE_FAIL of a FAILED destination accepted")
    await env.wait_for(env.quiet, 2000)
    state, _ = await env.wait_walk(dest)
    env.expect(state == DestState.FAILED, f"{state.name} after the walk")
    aborted = env.history_of(dest=dest, since=first)
    _, held = await env.tag_count()
    env.expect(held == len(aborted) == 24, f"{held} quarantined after {len(aborted)} aborts")

    # Requests queued behind VC 0 credit when the drain starts must go out ahead of the marker
    await exhaust_vc0(env, 0)
    for index in range(6):
        env.axi.read(40 + index, (1 << 30) + 0x40 * index, 0)
        env.axi.write(46 + index, (2 << 30) + 0x40 * index, 0)
    await env.wait_for(lambda: env.axi.idle() and not env.axi.aw_accepted, 200)
    await env.cycles(40)
    earlier = [request for request in env.model.unsent]
    env.remote.marker_latency[dest] = 50
    env.remote.held.pop(dest, None)
    drain_cycle = env.cycle
    env.expect(await env.start_drain(dest), "START_DRAIN refused after the walk")
    state, _, _ = await env.dest_status(dest)
    env.expect(state == DestState.DRAINING, f"{state.name} after START_DRAIN")
    drains = (await env.read_reg("STATUS") & env.reg("STATUS_DRAINS_BUSY_MASK")) >> env.reg("STATUS_DRAINS_BUSY_SHIFT")
    env.expect(bin(drains).count("1") == 1, f"STATUS.DRAINS_BUSY {drains:#x} with one drain")
    await env.cycles(20)
    env.link.starve = [False, False]

    # New requests to a DRAINING destination fail at once
    env.axi.read(60, (3 << 30) + 0x100, 0)
    healthy = await env.wait_drained(dest)
    env.expect(healthy is not None and healthy - drain_cycle < 3000, "drain took too long")

    markers = [(position, header) for position, (cycle, header) in enumerate(env.remote.sent)
               if header.mtype == MsgType.DRAIN_MARKER]
    env.expect(len(markers) == 1 and markers[0][1].dst == dest and markers[0][1].src == 0x15,
               f"drain markers {markers}")
    if markers:
        position = markers[0][0]
        before = {(header.tag, header.gen) for _, header in env.remote.sent[:position]}
        late = [request for request in earlier if (request.tag, request.gen) not in before]
        env.expect(not late, f"{len(late)} requests accepted before START_DRAIN were sent after the marker")
        env.expect(markers[0][1].session == env.session, "marker session")

    _, strikes, _ = await env.dest_status(dest)
    env.expect(strikes == 0, f"{strikes} strikes after the drain")
    free, held = await env.tag_count()
    env.expect(held == 0, f"{held} tags still quarantined after the drain")
    env.expect(await env.counter("CNT_DRAIN_DONE") == 1, "CNT_DRAIN_DONE")
    env.expect((await env.int_status()) & env.reg("INT_DRAIN_DONE"), "INT_STATUS.DRAIN_DONE not set")

    # Back in service
    env.remote.behavior[dest] = Behavior(latency=(20, 40))
    for index in range(16):
        env.axi.read(61, (3 << 30) + 0x40 * index, 0)
    await env.wait_quiet()
    env.expect(await env.settle_tags() is not None, "tags not all free after the drain")
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_drain_timeout(dut):
    """A drain marker that is never answered returns the destination to FAILED after DRAIN_TIMEOUT ticks, logged and counted."""
    env = FaultEnv(dut, seed=SEED + 63)
    await env.bring_up(windows=4)
    await env.set_thresholds(15, 15)
    await env.write_reg("DRAIN_TIMEOUT", 600)
    dest, aborted = await fail_with_quarantine(env, 2)
    await env.read_log()
    env.remote.marker_latency[dest] = None

    start = env.cycle
    env.expect(await env.start_drain(dest), "START_DRAIN refused")
    seen = await env.wait_state(dest, DestState.FAILED, 3000)
    env.model.set_dest_state(dest, DestState.FAILED, env.cycle)
    env.expect(seen is not None, "drain never timed out")
    if seen is not None:
        env.expect(600 <= seen - start <= 1200, f"drain timed out {seen - start} cycles after START_DRAIN")
    env.expect(await env.counter("CNT_DRAIN_TIMEOUT") == 1, "CNT_DRAIN_TIMEOUT")
    env.expect((await env.int_status()) & env.reg("INT_DRAIN_TIMEOUT"), "INT_STATUS.DRAIN_TIMEOUT not set")
    records = await env.read_log()
    env.expect(len(records) == 1 and records[0]["dest"] == dest, f"log after the drain timeout: {records}")
    _, held = await env.tag_count()
    env.expect(held == len(aborted), f"{held} quarantined after a drain that timed out")

    # A second drain that is answered still works
    env.remote.marker_latency[dest] = 20
    env.remote.held.pop(dest, None)
    env.expect(await env.start_drain(dest), "second START_DRAIN refused")
    await env.wait_drained(dest)
    env.expect(await env.settle_tags() is not None, "tags not all free after the second drain")
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_drain_with_late_responses(dut):
    """A destination is drained while its late responses are still arriving; every tag is released exactly once."""
    env = FaultEnv(dut, seed=SEED + 64)
    await env.bring_up(windows=4)
    await env.set_thresholds(15, 15)
    dest, aborted = await fail_with_quarantine(env, 2, count=48)
    env.expect(len(aborted) == 48, f"{len(aborted)} of 48 requests aborted")
    env.remote.marker_latency[dest] = 60

    # Late responses start just before the drain and go on past its answer
    env.remote.release_held(dest, env.cycle + 10, spacing=5)
    await env.cycles(40)
    env.expect(await env.start_drain(dest), "START_DRAIN refused")
    await env.wait_drained(dest)
    await env.cycles(300)
    late = await env.counter("CNT_RSP_LATE")
    duplicate = await env.counter("CNT_RSP_DUPLICATE")
    env.log.info("%d late, %d duplicate", late, duplicate)
    env.expect(late + duplicate == 48, f"{late} late and {duplicate} duplicate responses for 48 tags")
    env.expect(0 < late < 48, f"{late} late responses, the drain did not overlap them")
    env.expect(await env.settle_tags() is not None, "tags not all free after the drain")
    env.remote.behavior[dest] = Behavior(latency=(20, 40))
    for index in range(8):
        env.axi.read(index, (2 << 30) + 0x40 * index, 0)
    await env.finish()
    env.check_findings()
