"""Cases from the design reviews, each in its own test."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from atl_defs import NUM_TAGS, ErrCode, MsgType
from atl_env import window_dest
from atl_fault_cases import exhaust_vc0, print_figures, quarantine_all, race_scan, timeout_pass
from atl_fault_env import TIMEOUT_CODES, FaultEnv
from atl_link_model import Message
from atl_model import ALLOCATION_AFTER_HANDSHAKE
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))


async def window_case(env, walk, long_reads, classes=None, ticks=(105, 105, 105, 105)):
    await env.bring_up(windows=40, classes=classes)
    await env.set_thresholds(15, 15)
    figures, problems = await timeout_pass(env, 1, list(ticks), [16, 17, 18, 19],
                                           walk_window=36 if walk else None, long_reads=long_reads)
    print_figures(figures, name="review window")
    for problem in problems[:20]:
        env.log.error(problem)
    await env.finish()
    env.check_findings()
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    return figures


@cocotb.test()
async def test_r2_late_response_after_abort(dut):
    """R2: a write's response arrives in the cycle of its timeout abort and one to three cycles after; a late one releases the tag."""
    env = FaultEnv(dut, seed=SEED + 70)
    await race_scan(env, write=True, beats=2, label="write 128 B")
    env.check_errors()


@cocotb.test()
async def test_r3_timeout_while_waiting_for_credit(dut):
    """R3: writes time out while they wait for VC 0 credit, and credit returns among their aborts; none is sent after NOT_SENT."""
    env = FaultEnv(dut, seed=SEED + 71)
    await env.bring_up(windows=8)
    await env.set_thresholds(15, 15)
    env.remote.default = Behavior(latency=(10, 20))
    await exhaust_vc0(env, 0)

    first = env.model.serial
    start = env.cycle
    for index in range(12):
        env.axi.write(110 + index % 4, (3 << 30) + 0x1000 * index, index % 4)
        await env.cycles(40)
    period = env.model.cfg.timeout_cycles(0)
    await env.until(start + period + 220)
    env.link.starve = [False, False]
    await env.wait_for(env.quiet, 4000)
    writes = env.history_of(dest=window_dest(3), since=first)
    codes = [ErrCode(request.code).name for request in writes]
    env.log.info("codes in issue order: %s", codes)
    env.expect(len(writes) == 12, f"{len(writes)} of 12 writes completed")
    env.expect("NOT_SENT" in codes, "no write timed out before its credit")
    env.expect(any(request.send_cycle is not None for request in writes), "no write was sent once credit returned")
    for request in writes:
        if request.send_cycle is not None:
            env.expect(request.code in (ErrCode.NONE, ErrCode.WRITE_UNKNOWN),
                       f"sent write completed {ErrCode(request.code).name}")
    env.expect(await env.settle_tags() is not None, "tags not all free")
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_r4_same_cycle_exactly_once(dut):
    """R4: a 256 B read's response and its timeout meet on one tag in one cycle; the token completes exactly once."""
    env = FaultEnv(dut, seed=SEED + 72)
    await race_scan(env, write=False, beats=4, label="read 256 B")
    env.check_errors()


@cocotb.test()
async def test_r5_window_with_full_rate_traffic(dut):
    """R5: timeouts to silent destinations stay inside T to 1.25T while other destinations answer reads and writes at full rate."""
    env = FaultEnv(dut, seed=SEED + 73)
    await window_case(env, walk=False, long_reads=False)


@cocotb.test()
async def test_r6_window_with_walk_and_long_reads(dut):
    """R6: 256 B reads time out inside the window while a failure walk of 64 256 B reads runs in the same pass."""
    env = FaultEnv(dut, seed=SEED + 74)
    await window_case(env, walk=True, long_reads=True)


@cocotb.test()
async def test_r13_timer_write_meets_sweep(dut):
    """R13: tags whose old timer entries are long overdue are allocated while the sweep runs; no new request is aborted early."""
    env = FaultEnv(dut, seed=SEED + 75)
    windows = list(range(48))
    await env.bring_up(windows=50)
    await env.set_thresholds(15, 15)
    _, timed_out = await quarantine_all(env, windows)
    env.expect(len(timed_out) == NUM_TAGS, f"{len(timed_out)} reads timed out")

    # Free the tags one a cycle and reuse each at once
    fast = window_dest(48)
    env.remote.behavior[fast] = Behavior(latency=(30, 30))
    for index, window in enumerate(windows):
        env.remote.release_held(window_dest(window), env.cycle + 5 + index * 11, spacing=1)
    await env.cycles(80)
    first = env.model.serial
    count = 0
    while count < 2 * NUM_TAGS and not env.errors:
        while env.axi.ar.count() < 4:
            env.axi.read(80 + count % 32, (48 << 30) + 0x40 * (count % 1024), 0)
            count += 1
        await RisingEdge(dut.clk)
    await env.wait_for(env.quiet, 4000)
    fresh = env.history_of(dest=fast, since=first)
    early = [request for request in fresh if request.code != ErrCode.NONE]
    env.expect(len(fresh) == count and not early,
               f"{len(early)} of {len(fresh)} reads on reused tags aborted, first "
               + (f"{ErrCode(early[0].code).name} after {early[0].complete_cycle - early[0].accept_cycle} cycles"
                  if early else ""))
    reused = {request.tag for request in fresh} & {request.tag for request in timed_out}
    env.expect(len(reused) == NUM_TAGS, f"only {len(reused)} formerly quarantined tags were reused")
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_r14_class_per_id(dut):
    """R14: a short-timeout ID is not held back by a long-timeout ID, and each completes inside its own window."""
    env = FaultEnv(dut, seed=SEED + 76)
    await env.bring_up(windows=4, classes=lambda axi_id: {10: 3, 11: 0, 12: 1}.get(axi_id, 0))
    await env.set_thresholds(15, 15)
    await env.set_timeouts(1, [105, 140, 105, 210])
    silent = window_dest(2)
    env.remote.behavior[silent] = Behavior(silent=True)
    env.axi.read(10, (2 << 30) + 0x000, 3)
    env.axi.write(10, (2 << 30) + 0x100, 0)
    await env.cycles(20)
    env.axi.read(12, (2 << 30) + 0x200, 1)
    env.axi.read(11, (2 << 30) + 0x300, 0)
    env.axi.write(11, (2 << 30) + 0x400, 3)
    await env.wait_for(env.quiet, 12000)
    cfg = env.model.cfg
    for request in env.history_of(dest=silent):
        period = cfg.timeout_cycles(request.tclass)
        earliest = (request.complete_cycle - request.accept_cycle) / period
        latest = (request.complete_cycle - request.aw_cycle) / period
        # At least 6 cycles from the handshake to allocation, where the window starts
        soonest = request.complete_cycle - request.accept_cycle - ALLOCATION_AFTER_HANDSHAKE
        env.expect(request.code in TIMEOUT_CODES and soonest >= period and latest <= 1.25,
                   f"id {request.axi_id} class {request.tclass} completed {ErrCode(request.code).name} "
                   f"{earliest:.3f}T to {latest:.3f}T after issue "
                   f"({request.complete_cycle - request.accept_cycle} cycles after the handshake, T = {period})")
    order = [request.axi_id for request in sorted(env.history_of(dest=silent), key=lambda r: r.complete_cycle)]
    env.expect(order.index(11) < order.index(10), f"completion order by ID {order}")
    env.remote.release_held(silent, env.cycle + 4, spacing=4)
    await env.cycles(60)
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_r15_drain_answer_then_new_requests(dut):
    """R15: requests to a destination right after its drain answer, then their timeouts; the old release walk frees none of them."""
    env = FaultEnv(dut, seed=SEED + 77)
    await env.bring_up(windows=4)
    await env.set_thresholds(15, 15)
    dest = window_dest(2)
    env.remote.behavior[dest] = Behavior(silent=True)
    for index in range(8):
        env.axi.read(20, (2 << 30) + 0x1000 * index, 0)
    await env.wait_for(lambda: len(env.remote.held.get(dest, [])) == 8, 500)
    await env.force_fail(dest)
    await env.wait_for(env.quiet, 2000)
    await env.wait_walk(dest)
    env.remote.held.pop(dest, None)

    env.remote.marker_latency[dest] = 30
    env.expect(await env.start_drain(dest), "START_DRAIN refused")
    await env.wait_for(lambda: dest in env.model.settling, 500)
    first = env.model.serial
    before = len(env.remote.requests_to(dest))
    issued = 0
    while issued < 80 and len(env.remote.requests_to(dest)) - before < 4 and not env.errors:
        env.axi.read(30 + issued % 2, (2 << 30) + 0x40 * issued, 0)
        issued += 1
        await env.cycles(12)
    await env.wait_drained(dest)

    # The new requests that went out time out and stay quarantined
    await env.wait_for(env.quiet, 8000)
    fresh = env.history_of(dest=dest, since=first)
    sent = [request for request in fresh if request.send_cycle is not None]
    local = [request for request in fresh if request.code == ErrCode.DEST_FAILED]
    env.log.info("%d new requests: %d sent, %d DEST_FAILED", len(fresh), len(sent), len(local))
    env.expect(len(fresh) == issued, f"{len(fresh)} of {issued} new requests completed")
    env.expect(sent and local, "the new requests did not straddle the end of the drain")
    env.expect(all(request.code == ErrCode.READ_TIMEOUT for request in sent), "sent requests did not time out")
    await env.cycles(200)
    _, held = await env.tag_count()
    env.expect(held == len(sent), f"{held} tags quarantined, {len(sent)} new requests timed out")
    env.remote.release_held(dest, env.cycle + 4, spacing=4)
    await env.cycles(100)
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_case1_pending_requests_of_failed_destination(dut):
    """Second review case 1: PENDING requests of a failed destination complete NOT_SENT, are never sent, and free their tags."""
    env = FaultEnv(dut, seed=SEED + 78)
    await env.bring_up(windows=8)
    await env.set_thresholds(15, 15)
    env.remote.default = Behavior(latency=(10, 20))
    dest = window_dest(3)
    await exhaust_vc0(env, 0)
    first = env.model.serial
    for index in range(16):
        window = 3 if index % 2 == 0 else 4
        if index % 4 < 2:
            env.axi.read(90 + index % 4, (window << 30) + 0x1000 * index, index % 4)
        else:
            env.axi.write(90 + index % 4, (window << 30) + 0x1000 * index, index % 4)
    await env.cycles(100)
    start = await env.force_fail(dest)
    victims = [request for queue in env.model.order.values() for request in queue
               if request.serial > first and request.dest == dest]
    await env.wait_for(lambda: all(request.completed for request in victims), 1500)
    env.expect(all(request.completed and request.code == ErrCode.NOT_SENT for request in victims),
               f"codes {[ErrCode(request.code).name if request.completed else 'open' for request in victims]} "
               f"while VC 0 had no credit")
    env.expect(max((request.complete_cycle or env.cycle) - start for request in victims) <= 1500, "aborts too slow")
    env.link.starve = [False, False]
    await env.wait_for(env.quiet, 2000)
    sent_to_dest = env.remote.requests_to(dest)
    env.expect(not sent_to_dest, f"{len(sent_to_dest)} requests sent to the failed destination")
    value = await env.counter("CNT_NOT_SENT")
    env.expect(value == len(victims), f"CNT_NOT_SENT reads {value}, {len(victims)} NOT_SENT completions")
    env.expect(await env.settle_tags() is not None, "NOT_SENT tags not freed")
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_case3_marks_cleared_before_reuse(dut):
    """Second review case 3: responses that beat a walk or a timeout free their tags, and requests that reuse them at once are never aborted."""
    env = FaultEnv(dut, seed=SEED + 79)
    await env.bring_up(windows=8, classes=lambda axi_id: 3 if axi_id < 64 else 0)
    await env.set_thresholds(15, 15)
    await env.set_timeouts(1, [105, 105, 105, 420])
    period = env.model.cfg.timeout_cycles(0)
    holder, walked, timed, churn = (window_dest(window) for window in (1, 2, 3, 4))
    env.remote.behavior[holder] = Behavior(latency=(6000, 6000))
    env.remote.behavior[churn] = Behavior(latency=(30, 40))

    # Nearly every tag held by a long-timeout class
    for index in range(470):
        env.axi.read(index % 64, (1 << 30) + 0x40 * index, 0)
    await env.wait_for(lambda: len(env.model.unsent) == 0 and env.axi.ar.empty(), 2000)
    start = env.cycle

    # Responses timed around a failure walk and around timeouts
    env.remote.behavior[walked] = Behavior(latency=(170, 230))
    for index in range(24):
        env.axi.read(100 + index % 8, (2 << 30) + 0x40 * index, 0)
    env.remote.behavior[timed] = Behavior(latency=(period - 40, period + 60))
    for index in range(16):
        env.axi.read(110 + index % 4, (3 << 30) + 0x40 * index, 0)

    running = {"on": True}
    cocotb.start_soon(env.stream(list(range(120, 136)), [4], lambda: not running["on"], write_share=0.2, depth=2))
    await env.until(start + 200)
    await env.force_fail(walked)
    await env.until(start + period + 400)
    running["on"] = False
    await env.wait_for(lambda: all(request.dest == holder for request in env.model.outstanding()), 3000)

    churned = env.history_of(dest=churn)
    wrong = [request for request in churned if request.code != ErrCode.NONE]
    env.expect(not wrong, f"{len(wrong)} requests on reused tags aborted, first {ErrCode(wrong[0].code).name}"
               if wrong else "")
    owners = {}
    reused = 0
    for cycle, header in env.remote.sent:
        if header.mtype not in (MsgType.RD_REQ, MsgType.WR_REQ):
            continue
        if header.dst == churn and owners.get(header.tag) in (walked, timed):
            reused += 1
        owners[header.tag] = header.dst
    env.log.info("%d churn requests, %d on tags just left by the walked or timed destinations", len(churned), reused)
    env.expect(reused > 0, "no tag was reused straight after a walk or timeout race")
    await env.wait_for(env.quiet, 8000)
    for dest in (walked, timed):
        env.remote.release_held(dest, env.cycle + 4, spacing=2)
    await env.cycles(200)
    await env.wait_quiet()
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_case4_session_checked_in_quarantine(dut):
    """Second review case 4: a late response under another session is stale and leaves its tag quarantined."""
    env = FaultEnv(dut, seed=SEED + 80)
    await env.bring_up(windows=4, session=6)
    silent = window_dest(2)
    env.remote.behavior[silent] = Behavior(silent=True)
    env.axi.read(5, (2 << 30) + 0x40, 0)
    env.axi.write(6, (2 << 30) + 0x80, 0)
    await env.wait_for(env.quiet, 6000)
    _, held = await env.tag_count()
    env.expect(held == 2, f"{held} tags quarantined after two timeouts")

    for response in list(env.remote.held.get(silent, [])):
        for session in (5, 7, 14):
            copy = response.header.with_fields(session=session)
            env.remote.inject(Message(copy, env.remote.poison(1), 1, note="stale"), env.cycle + 2)
            await env.cycles(3)
    await env.cycles(40)
    _, held = await env.tag_count()
    env.expect(held == 2, f"{held} tags quarantined after responses under other sessions")
    stale = await env.counter("CNT_RSP_STALE")
    env.expect(stale == 6, f"CNT_RSP_STALE reads {stale} after six wrong-session responses")
    env.remote.release_held(silent, env.cycle + 4, spacing=4)
    await env.cycles(60)
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_case5_health_rechecked_at_allocation(dut):
    """Second review case 5: a request waiting for a tag when its destination fails completes with DEST_FAILED."""
    env = FaultEnv(dut, seed=SEED + 81)
    await env.bring_up(windows=4)
    holder = window_dest(1)
    dest = window_dest(3)
    env.remote.behavior[holder] = Behavior(latency=(1500, 1500))
    for index in range(NUM_TAGS):
        env.axi.read(index % 64, (1 << 30) + 0x40 * index, 0)
    await env.wait_for(lambda: not env.model.unsent and env.axi.ar.empty(), 3000)
    free, _ = await env.tag_count()
    env.expect(free == 0, f"{free} tags free")

    first = env.model.serial
    env.axi.read(90, (3 << 30) + 0x40, 0)
    env.axi.write(91, (3 << 30) + 0x80, 0)
    await env.wait_for(lambda: env.model.serial >= first + 2, 200)
    await env.cycles(100)
    waiting = [request for request in env.model.unsent if request.serial > first]
    env.expect(len(waiting) == 2, f"{len(waiting)} requests waiting for a tag")
    await env.force_fail(dest)
    for request in waiting:
        env.model.unsent.remove(request)
        request.link = False
        request.local_codes = frozenset({ErrCode.DEST_FAILED})
        env.model.counters["local_dest_failed"].add(True)
    await env.wait_for(env.quiet, 4000)
    codes = [ErrCode(request.code).name for request in waiting]
    env.expect(codes == ["DEST_FAILED", "DEST_FAILED"], f"waiting requests completed {codes}")
    env.expect(not env.remote.requests_to(dest), "a request reached the failed destination")
    await env.finish()
    env.check_findings()


@cocotb.test()
async def test_case6_tokens_ahead_of_abort(dut):
    """Second review case 6: an answered read ahead of an aborted one on its ID is returned with priority, so the abort keeps its deadline under R backpressure."""
    env = FaultEnv(dut, seed=SEED + 82)
    await env.bring_up(windows=8)
    await env.set_thresholds(15, 15)
    period = env.model.cfg.timeout_cycles(0)
    ahead_dest, silent = window_dest(5), window_dest(6)
    env.remote.behavior[silent] = Behavior(silent=True)
    env.remote.behavior[ahead_dest] = Behavior(silent=True)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(40, 60))

    # R accepts one beat in four, so answered reads pile up in the normal queue
    env.axi.set_ready(0.25, env.rng)
    running = {"on": True}
    cocotb.start_soon(env.stream(list(range(16, 64)), [0, 1, 2, 3], lambda: not running["on"], write_share=0.0,
                                 depth=8))
    await env.cycles(400)
    env.axi.read(7, (5 << 30) + 0x40, 0)
    env.axi.read(7, (6 << 30) + 0x40, 0)
    await env.wait_for(lambda: env.remote.held.get(silent) and env.remote.held.get(ahead_dest), 400)
    ahead, aborted = list(env.model.order[(False, 7)])[:2]
    env.remote.release_held(ahead_dest, aborted.accept_cycle + period - 100)
    await env.wait_for(lambda: aborted.completed, 2 * period)
    running["on"] = False
    age = (aborted.complete_cycle - aborted.accept_cycle) / period if aborted.completed else None
    env.log.info("aborted read completed at %sT", f"{age:.3f}" if age else "never")
    env.expect(aborted.code == ErrCode.READ_TIMEOUT, f"aborted read completed {aborted.code}")
    env.expect(age is not None and age <= 1.25, f"aborted read behind an answered one completed at {age}T")
    env.expect(ahead.completed and ahead.code == ErrCode.NONE, "the read ahead did not complete OKAY")

    # Answered reads elsewhere must have waited long enough for the case to matter
    window = [request.complete_cycle - request.response_cycle for request in env.model.history
              if request.axi_id >= 16 and request.response_cycle is not None
              and abs(request.complete_cycle - aborted.complete_cycle) < period // 4]
    waited = sorted(window)[len(window) // 2] if window else 0
    env.log.info("answered reads waited %d cycles for R around the abort", waited)
    env.expect(waited > period // 4, f"answered reads waited only {waited} cycles, too few to test the priority")
    env.axi.set_ready(1.0, env.rng)
    await env.wait_for(env.quiet, 4000)
    env.remote.release_held(silent, env.cycle + 4)
    await env.cycles(60)
    await env.finish()
    env.check_findings()
