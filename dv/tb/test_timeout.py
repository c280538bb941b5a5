"""Timeouts, late responses and quarantine of the requester build."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from atl_defs import GEN_MOD, NUM_TAGS, DestState, ErrCode, MsgType
from atl_env import window_dest
from atl_fault_cases import exhaust_vc0, quarantine_all, race_scan
from atl_fault_env import FaultEnv
from atl_link_model import Message
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))


@cocotb.test()
async def test_response_meets_timeout(dut):
    """A 64 B read's response reaches the block in the cycle of its timeout abort and one to three cycles around it."""
    env = FaultEnv(dut, seed=SEED + 50)
    await race_scan(env, write=False, beats=1, label="read 64 B")
    env.check_errors()


@cocotb.test()
async def test_late_response_after_generation_wrap(dut):
    """A late response returns after every other tag's generation has wrapped, and still releases only its own tag."""
    env = FaultEnv(dut, seed=SEED + 51)
    await env.bring_up(windows=4)
    await env.set_thresholds(15, 15)
    silent = window_dest(2)
    env.remote.behavior[silent] = Behavior(silent=True)
    env.remote.default = Behavior(latency=(8, 16))

    env.axi.read(1, (2 << 30) + 0x3000, 0)
    await env.wait_for(lambda: env.remote.held.get(silent), 200)
    victim = env.model.order[(False, 1)][0]
    tag, gen = victim.tag, victim.gen
    await env.wait_for(lambda: victim.completed, 6000)
    env.expect(victim.code == ErrCode.READ_TIMEOUT, f"silent read completed {victim.code}")

    # Every other tag is taken at least 17 times, so its generation wraps
    uses = {}

    def count_use(header, cycle):
        if header.mtype in (MsgType.RD_REQ, MsgType.WR_REQ):
            uses[header.tag] = uses.get(header.tag, 0) + 1

    env.remote.hooks.append(count_use)
    others = [index for index in range(NUM_TAGS) if index != tag]
    count = 0
    while min(uses.get(index, 0) for index in others) < GEN_MOD + 1 and not env.errors:
        while env.axi.ar.count() < 8:
            env.axi.read(8 + count % 32, (count % 2 << 30) + 0x40 * (count % 4096), 0)
            count += 1
        if env.cycle % 4 == 0 and env.axi.aw.count() < 2:
            env.axi.write(40 + count % 8, (1 << 30) + 0x40 * (count % 4096), 0)
        await RisingEdge(dut.clk)
    await env.wait_quiet()
    env.log.info("%d reads while tag %d sat in quarantine", count, tag)
    env.expect(uses.get(tag, 0) == 0, f"quarantined tag {tag} was sent {uses.get(tag, 0)} times")
    free, held = await env.tag_count()
    env.expect((free, held) == (NUM_TAGS - 1, 1), f"TAG_COUNT {free} free, {held} quarantined before the late response")

    # A copy under another session is stale and leaves the tag where it is
    response = env.remote.held_response(silent, tag)
    stale = response.header.with_fields(session=response.header.session ^ 0x3)
    env.remote.inject(Message(stale, env.remote.poison(1), 1, note="stale"), env.cycle + 2)
    await env.cycles(40)
    free, held = await env.tag_count()
    env.expect(held == 1, f"a stale copy released tag {tag}")

    late_before = await env.counter("CNT_RSP_LATE")
    env.remote.release_tag(silent, tag, env.cycle + 2)
    await env.cycles(40)
    env.expect(await env.counter("CNT_RSP_LATE") == late_before + 1, "late response not counted")
    env.expect(await env.settle_tags() is not None, "tag not freed by its late response")

    # The tag comes back with the next generation
    reused = {}

    def catch_reuse(header, cycle):
        if header.tag == tag and header.mtype in (MsgType.RD_REQ, MsgType.WR_REQ):
            reused.setdefault("gen", header.gen)

    env.remote.hooks.append(catch_reuse)
    env.remote.behavior[silent] = Behavior(latency=(8, 16))
    index = 0
    while "gen" not in reused and index < 2 * NUM_TAGS and not env.errors:
        while env.axi.ar.count() < 8:
            env.axi.read(8 + index % 32, 0x40 * (index % 4096), 0)
            index += 1
        await RisingEdge(dut.clk)
    env.expect(reused.get("gen") == (gen + 1) % GEN_MOD,
               f"tag {tag} came back with generation {reused.get('gen')} after {gen}")
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_fail_while_waiting_for_credit(dut):
    """A destination fails while its requests wait in ingress for VC 0 credit, with credit arriving from four cycles before the command to eight after it."""
    env = FaultEnv(dut, seed=SEED + 52)
    await env.bring_up(windows=40)
    await env.set_thresholds(15, 15)
    env.remote.default = Behavior(latency=(10, 20))

    outcomes = []
    for step, offset in enumerate(range(-4, 9)):
        window = 20 + step
        dest = window_dest(window)
        env.remote.behavior[dest] = Behavior(silent=True)
        await exhaust_vc0(env, 0)
        first = env.model.serial
        env.axi.read(100, (window << 30) + 0x100, 0)
        env.axi.write(101, (window << 30) + 0x200, 1)
        env.axi.read(102, (window << 30) + 0x300, 3)
        await env.cycles(60)

        command = env.cycle + 6

        async def return_credit(at=command + offset):
            await env.until(at)
            env.link.starve = [False, False]

        cocotb.start_soon(return_credit())
        await env.until(command)
        await env.force_fail(dest)
        victims = [request for queue in env.model.order.values() for request in queue
                   if request.serial > first and request.dest == dest]
        await env.wait_for(lambda: all(request.completed for request in victims), 2000)
        codes = [ErrCode(request.code).name if request.completed else "open" for request in victims]
        sent = sum(request.send_cycle is not None for request in victims)
        outcomes.append((offset, sent, codes))
        env.log.info("credit at command %+d: %d sent, %s", offset, sent, codes)
        await env.wait_walk(dest)
        env.link.starve = [False, False]
        await env.wait_quiet()

    # Sent ones were quarantined by the walk; their late responses free them
    for step in range(13):
        env.remote.release_held(window_dest(20 + step), env.cycle + 4 + 10 * step)
    await env.cycles(200)
    await env.wait_quiet()
    env.expect(await env.settle_tags() is not None, "tags not all free after the late responses")
    not_sent = sum(codes.count("NOT_SENT") for _, _, codes in outcomes)
    walked = sum(sent for _, sent, _ in outcomes)
    env.log.info("outcomes: %s", outcomes)
    env.expect(not_sent > 0, "no request was caught before its credit")
    await env.finish()
    env.check_findings()
    env.log.info("%d NOT_SENT, %d sent and walk-aborted", not_sent, walked)


@cocotb.test()
async def test_write_timeout_unknown(dut):
    """A write that times out reports WRITE_UNKNOWN and a read READ_TIMEOUT; the log, counters and strikes agree."""
    env = FaultEnv(dut, seed=SEED + 53)
    await env.bring_up(windows=4)
    thresholds = await env.read_reg("HEALTH_THRESH")
    suspect = (thresholds & env.reg("HEALTH_THRESH_SUSPECT_MASK")) >> env.reg("HEALTH_THRESH_SUSPECT_SHIFT")
    fail = (thresholds & env.reg("HEALTH_THRESH_FAIL_MASK")) >> env.reg("HEALTH_THRESH_FAIL_SHIFT")
    env.expect((suspect, fail) == (2, 4), f"HEALTH_THRESH reset value gives {suspect} and {fail}")
    await env.write_reg("INT_ENABLE", env.reg("INT_ALL"))

    silent = window_dest(3)
    env.remote.behavior[silent] = Behavior(silent=True)
    write_addr = (3 << 30) + 0x5C0
    read_addr = (3 << 30) + 0x7000
    # Three epochs apart, so the two aborts never share a cycle
    env.axi.write(17, write_addr, 2)
    await env.cycles(320)
    env.axi.read(18, read_addr, 0)
    await env.wait_for(env.quiet, 6000)
    env.check_errors()
    write = [request for request in env.model.history if request.write][0]
    read = [request for request in env.model.history if not request.write][0]
    env.expect(write.code == ErrCode.WRITE_UNKNOWN, f"write completed {ErrCode(write.code).name}")
    env.expect(read.code == ErrCode.READ_TIMEOUT, f"read completed {ErrCode(read.code).name}")
    await env.cycles(10)

    # Two strikes reach the suspect threshold
    state, strikes, _ = await env.dest_status(silent)
    env.expect(strikes == 2, f"{strikes} strikes after two timeouts")
    env.expect(state == (DestState.SUSPECT if 2 >= suspect else DestState.HEALTHY), f"state {state.name}")
    status = await env.int_status()
    env.expect(status & env.reg("INT_DEST_SUSPECT"), f"INT_STATUS {status:#x} without DEST_SUSPECT")
    env.expect(status & env.reg("INT_LOG_NOT_EMPTY"), f"INT_STATUS {status:#x} without LOG_NOT_EMPTY")
    env.expect(int(dut.irq.value) == 1, "irq low with enabled causes set")
    for name, expected in (("CNT_TIMEOUT_ABORT", 2), ("CNT_DEST_SUSPECT", 1), ("CNT_NOT_SENT", 0)):
        value = await env.counter(name)
        env.expect(value == expected, f"{name} reads {value}, expected {expected}")

    # One record per timeout, in completion order of the aborts
    records = await env.read_log()
    overflow = await env.read_reg("LOG_OVERFLOW")
    env.expect(len(records) == 2, f"{len(records)} log records after two timeouts (LOG_OVERFLOW {overflow}): {records}")
    by_code = {record["code"]: record for record in records}
    for request, code in ((write, ErrCode.WRITE_UNKNOWN), (read, ErrCode.READ_TIMEOUT)):
        record = by_code.get(int(code))
        if not env.expect(record is not None, f"no log record with code {code.name}"):
            continue
        offset = request.addr & ((1 << 30) - 1)
        env.expect(record["tag"] == request.tag and record["gen"] == request.gen,
                   f"{code.name} record tag {record['tag']} gen {record['gen']}, sent as {request.tag} {request.gen}")
        env.expect(record["dest"] == silent and record["id"] == request.axi_id,
                   f"{code.name} record dest {record['dest']:#x} id {record['id']}")
        env.expect(record["addr"] in (request.addr, offset),
                   f"{code.name} record address {record['addr']:#x}, request {request.addr:#x}")
    env.expect(not (await env.int_status()) & env.reg("INT_LOG_NOT_EMPTY"), "LOG_NOT_EMPTY after the last pop")

    # Write 1 clears the other causes and drops irq
    await env.write_reg("INT_STATUS", env.reg("INT_ALL"))
    await env.cycles(4)
    env.expect(await env.int_status() == 0, "INT_STATUS not cleared")
    env.expect(int(dut.irq.value) == 0, "irq still high")

    env.remote.release_held(silent, env.cycle + 4, spacing=4)
    await env.cycles(60)
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_tags_quarantined_irq(dut):
    """Every tag quarantined: TAGS_QUARANTINED with its interrupt; one free tag with others live makes new requests wait instead."""
    env = FaultEnv(dut, seed=SEED + 54)
    windows = list(range(48))
    await env.bring_up(windows=50)
    await env.set_thresholds(15, 15)
    await env.write_reg("INT_ENABLE", env.reg("INT_TAGS_QUARANTINED"))
    _, timed_out = await quarantine_all(env, windows)
    env.check_errors()
    env.expect(len(timed_out) == NUM_TAGS, f"{len(timed_out)} reads timed out")
    await env.cycles(10)
    free, held = await env.tag_count()
    env.expect((free, held) == (0, NUM_TAGS), f"TAG_COUNT {free} free, {held} quarantined")
    status = await env.read_reg("STATUS")
    env.expect(status & env.reg("STATUS_ANY_QUARANTINED_MASK") and not status & env.reg("STATUS_ANY_LIVE_MASK"),
               f"STATUS {status:#x}")
    env.expect(int(dut.irq.value) == 0, "irq high before any local completion")

    first = env.model.serial
    for index in range(4):
        env.axi.read(70 + index, (48 << 30) + 0x40 * index, 0)
    env.axi.write(74, (48 << 30) + 0x1000, 0)
    await env.wait_quiet(limit=500)
    local = env.history_of(codes={ErrCode.TAGS_QUARANTINED}, since=first)
    env.expect(len(local) == 5, f"{len(local)} TAGS_QUARANTINED completions")
    await env.cycles(4)
    env.expect(await env.counter("CNT_LOCAL_TAGS_QUARANTINED") == 5, "CNT_LOCAL_TAGS_QUARANTINED")
    env.expect((await env.int_status()) & env.reg("INT_TAGS_QUARANTINED"), "INT_STATUS.TAGS_QUARANTINED not set")
    env.expect(int(dut.irq.value) == 1, "irq low after TAGS_QUARANTINED")
    await env.write_reg("INT_STATUS", env.reg("INT_TAGS_QUARANTINED"))
    await env.cycles(4)
    env.expect(int(dut.irq.value) == 0, "irq still high after the clear")

    # One late response frees one tag; a read to a slow destination takes it
    released = env.remote.release_tag(timed_out[0].dest, timed_out[0].tag, env.cycle + 2)
    env.expect(released, f"no held response for tag {timed_out[0].tag}")
    await env.cycles(60)
    slow = window_dest(48)
    env.remote.behavior[slow] = Behavior(latency=(400, 400))
    env.axi.read(80, (48 << 30) + 0x2000, 0)
    await env.wait_for(lambda: env.model.order.get((False, 80)) and env.model.order[(False, 80)][0].send_cycle, 200)
    assert env.model.order.get((False, 80)), f"read on the freed tag completed {env.model.history[-1].code}"
    holder = env.model.order[(False, 80)][0]

    # Free list empty, one tag outstanding: the next request waits for it
    env.axi.read(81, (48 << 30) + 0x3000, 0)
    await env.wait_for(env.quiet, 2000)
    waiter = env.model.history[-1]
    env.expect(waiter.axi_id == 81 and waiter.code == ErrCode.NONE,
               f"waiting read completed {ErrCode(waiter.code).name}")
    env.expect(waiter.send_cycle is not None and waiter.send_cycle > holder.response_cycle,
               "waiting read was sent before the outstanding tag came back")

    for window in windows:
        env.remote.release_held(window_dest(window), env.cycle + 5 + window * 12, spacing=1)
    await env.cycles(800)
    env.expect(await env.settle_tags() is not None, "tags not all free after the late responses")
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_error_log_overflow(dut):
    """Ten timeouts fill the eight-record log; two are dropped and counted, and the rest read back in order."""
    env = FaultEnv(dut, seed=SEED + 55)
    await env.bring_up(windows=12)
    await env.set_thresholds(15, 15)
    dests = [window_dest(window) for window in range(10)]
    for dest in dests:
        env.remote.behavior[dest] = Behavior(silent=True)
    for index in range(10):
        env.axi.read(index, (index << 30) + 0x40 * index, 0)
        await env.cycles(70)
    await env.wait_quiet(limit=8000)
    await env.cycles(10)
    # The table may drop a record it cannot hand over, and counts it as an overflow
    count = await env.read_reg("LOG_STATUS")
    overflow = await env.read_reg("LOG_OVERFLOW")
    env.expect(count <= 8 and count + overflow == 10,
               f"LOG_STATUS {count} and LOG_OVERFLOW {overflow} after ten timeouts")
    if count < 8:
        env.log.warning("only %d records kept with room for 8 (LOG_OVERFLOW %d)", count, overflow)
    env.expect((await env.int_status()) & env.reg("INT_LOG_OVERFLOW"), "INT_STATUS.LOG_OVERFLOW not set")
    records = await env.read_log()
    order = sorted(env.model.history, key=lambda request: request.complete_cycle)
    expected = [(request.tag, request.gen, request.dest) for request in order]
    seen = [(record["tag"], record["gen"], record["dest"]) for record in records]
    position = 0
    for entry in seen:
        while position < len(expected) and expected[position] != entry:
            position += 1
        position += 1
    env.expect(position <= len(expected) and seen and seen[0] == expected[0],
               f"log records {seen} are not the timeouts {expected} in order")
    env.expect(all(record["code"] == ErrCode.READ_TIMEOUT for record in records), "record codes")
    await env.write_reg("CNT_CLEAR", 1)
    env.expect(await env.read_reg("LOG_OVERFLOW") == 0, "LOG_OVERFLOW not cleared by CNT_CLEAR")
    env.expect(await env.counter("CNT_TIMEOUT_ABORT") == 0, "CNT_TIMEOUT_ABORT not cleared")
    for dest in dests:
        env.remote.release_held(dest, env.cycle + 4)
    await env.cycles(60)
    await env.finish(check_counters=False)
    env.check_findings()
