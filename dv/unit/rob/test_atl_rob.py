"""Unit tests of atl_rob against the model in rob_model.py."""

import bisect
import math
from collections import Counter, defaultdict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from rob_env import (
    MIN_DATA_DELAY,
    NUM_LOCAL,
    NUM_SLOTS,
    NUM_TAGS,
    SRC_LANE0,
    SRC_LANE1,
    SRC_LOCAL,
    SRC_MATCH,
    SRC_TX_ABORT,
    Request,
    RobEnv,
)
from rob_model import (
    ERR_DECODE,
    ERR_DEST_ABORT_READ,
    ERR_DEST_ABORT_WRITE_UNKNOWN,
    ERR_DEST_FAILED,
    ERR_NONE,
    ERR_NOT_SENT,
    ERR_READ_TIMEOUT,
    ERR_REMOTE_DECERR,
    ERR_REMOTE_SLVERR,
    ERR_REMOTE_TIMEOUT,
    ERR_TAGS_QUARANTINED,
    ERR_UNSUPPORTED,
    ERR_WRITE_UNKNOWN,
    ModelError,
)

# An aborted read's error must be out within this many cycles of its abort
PRIORITY_BOUND = 520


def check(cond, message):
    if not cond:
        raise ModelError(message)


def value_of(signal):
    try:
        return int(signal.value)
    except ValueError:
        return 0


async def random_traffic(env, requests, ids, rate=0.8, **kwargs):
    sent = 0
    while sent < requests:
        if len(env.append_q) < 4 and env.rng.random() < rate:
            env.submit(env.random_request(ids, **kwargs))
            sent += 1
        await env.step()
    await env.drain()


@cocotb.test()
async def test_order_one_id(dut):
    """Completions out of order on one ID leave in append order, reads and writes apart."""
    env = RobEnv(dut, seed=1)
    await env.start()
    a = env.submit(Request(3, False, 1, False, SRC_MATCH, ERR_NONE, 30))
    b = env.submit(Request(3, False, 4, False, SRC_MATCH, ERR_NONE, 40))
    w1 = env.submit(Request(3, True, 1, False, SRC_MATCH, ERR_NONE, 25))
    c = env.submit(Request(3, False, 2, False, SRC_MATCH, ERR_NONE, 5))
    w2 = env.submit(Request(3, True, 1, False, SRC_LANE1, ERR_WRITE_UNKNOWN, 3))
    loc = env.submit(Request(3, False, 3, True, SRC_LOCAL, ERR_DECODE, 0))
    other = env.submit(Request(4, False, 2, False, SRC_MATCH, ERR_NONE, 3))
    await env.drain()
    check(a.finish_cycle < b.finish_cycle < c.finish_cycle < loc.finish_cycle,
          "read order on ID 3 broken")
    check(w1.finish_cycle < w2.finish_cycle, "write order on ID 3 broken")
    check(other.finish_cycle < a.finish_cycle, "ID 4 waited behind ID 3")
    await env.check_local_pool()


@cocotb.test()
async def test_local_same_cycle(dut):
    """Local completions in the cycle of their append, back to back on one and many IDs."""
    env = RobEnv(dut, seed=2)
    await env.start()
    for i in range(200):
        write = i % 3 == 0
        beats = 1 if write else 1 + i % 4
        env.submit(Request(i % 2 if i < 100 else i % 37, write, beats, True, SRC_LOCAL,
                           ERR_UNSUPPORTED if i % 2 else ERR_DECODE, 0))
    await env.drain()
    await env.check_local_pool()


@cocotb.test()
async def test_random_many_ids(dut):
    """Random traffic on all IDs from every source, with R and B backpressure."""
    env = RobEnv(dut, seed=11)
    await env.start()
    env.p_rready = 0.7
    env.p_bready = 0.6
    await random_traffic(env, 3000, list(range(256)))
    await env.check_local_pool()


@cocotb.test()
async def test_random_one_id(dut):
    """Random traffic on one ID, so every token waits on the one before it."""
    env = RobEnv(dut, seed=12)
    await env.start()
    env.p_rready = 0.8
    env.p_bready = 0.8
    await random_traffic(env, 2000, [5], rate=0.9)
    await env.check_local_pool()


@cocotb.test()
async def test_random_few_ids_aborts(dut):
    """Heavy aborts and remote errors on four IDs, short delays, light backpressure."""
    env = RobEnv(dut, seed=13)
    await env.start()
    env.p_rready = 0.9
    env.p_bready = 0.5
    await random_traffic(env, 2500, [0, 1, 2, 255], rate=1.0, p_abort=0.4, p_remote=0.2,
                         p_local=0.15, max_delay=12)
    await env.check_local_pool()


@cocotb.test()
async def test_random_long_delays(dut):
    """Long and spread completion delays keep hundreds of tags and most slots in use."""
    env = RobEnv(dut, seed=14)
    await env.start()
    env.p_rready = 0.95
    await random_traffic(env, 3000, list(range(16)), rate=1.0, max_delay=600, p_write=0.2)
    await env.check_local_pool()


async def full_rate(env, ids, count):
    env.match_in_order = True
    env.match_with_last = True
    for i in range(count):
        env.submit(Request(ids[i % len(ids)], False, 1, False, SRC_MATCH, ERR_NONE, 60))
    await env.drain()
    cycles = env.r_accept_cycles
    span = cycles[-1] - cycles[0] + 1
    return len(cycles), span


@cocotb.test()
async def test_full_rate_one_id(dut):
    """64 B reads on one ID return at one per cycle."""
    env = RobEnv(dut, seed=21)
    await env.start()
    beats, span = await full_rate(env, [9], 480)
    dut._log.info("one ID: %d beats in %d cycles (%.3f per cycle)", beats, span, beats / span)
    check(beats == 480, "beat count")
    check(span == beats, f"one ID: {beats} beats took {span} cycles")


@cocotb.test()
async def test_full_rate_many_ids(dut):
    """64 B reads spread over many IDs return at one per cycle."""
    env = RobEnv(dut, seed=22)
    await env.start()
    beats, span = await full_rate(env, list(range(0, 256, 3)), 480)
    dut._log.info("many IDs: %d beats in %d cycles (%.3f per cycle)", beats, span,
                  beats / span)
    check(span == beats, f"many IDs: {beats} beats took {span} cycles")


@cocotb.test()
async def test_full_rate_rotating_ids(dut):
    """Responses one per cycle on 16 rotating IDs, two or more reads queued per ID."""
    env = RobEnv(dut, seed=23)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    reads = 600
    for i in range(reads):
        env.submit(Request(i % 16, False, 1, False, SRC_MATCH, ERR_NONE, 30))
    await env.drain()
    cycles = env.r_accept_cycles
    rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    dut._log.info("rotating IDs: %d beats, %.3f per cycle after the first", len(cycles), rate)
    check(len(cycles) == reads, "beat count")
    check(rate >= 0.95, f"rotating IDs: {rate:.3f} beats per cycle")


@cocotb.test()
async def test_full_rate_hot_id(dut):
    """A walk down one busy ID interleaves with single reads on other IDs at full rate."""
    env = RobEnv(dut, seed=24)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    parked = []
    env.monitors.append(lambda: parked.append(value_of(dut.u_dut.g_list[0].u_list.load_park)))
    reads = 600
    for i in range(reads):
        env.submit(Request(9 if i % 4 else 16 + (i // 4) % 200, False, 1, False, SRC_MATCH,
                           ERR_NONE, 30))
    await env.drain()
    cycles = env.r_accept_cycles
    rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    dut._log.info("hot ID: %d beats, %.3f per cycle after the first, %d parked loads",
                  len(cycles), rate, sum(parked))
    check(len(cycles) == reads, "beat count")
    check(sum(parked) > 0, "no parked token was loaded")
    check(rate >= 0.95, f"hot ID: {rate:.3f} beats per cycle")


@cocotb.test()
async def test_priority_ahead_of_abort(dut):
    """An aborted read and the ready read ahead of it overtake a full ready set."""
    env = RobEnv(dut, seed=31)
    await env.start()
    env.p_rready = 0.0
    for i in range(120):
        env.submit(Request(1 + i, False, 4, False, SRC_MATCH, ERR_NONE, 5))
    for i in range(60):
        env.submit(Request(1 + i, False, 8, True, SRC_LOCAL, ERR_UNSUPPORTED, 0, axi_len=7))
    ahead = env.submit(Request(200, False, 1, False, SRC_MATCH, ERR_NONE, 5))
    aborted = env.submit(Request(200, False, 4, False, SRC_LANE0, ERR_READ_TIMEOUT, None))
    behind = env.submit(Request(200, False, 2, False, SRC_MATCH, ERR_NONE, 5))
    while env.append_q or env.match_msgs or env.match_cur is not None:
        await env.step()
    await env.run(20)
    env.release(aborted)
    while aborted.complete_cycle is None:
        await env.step()
    env.p_rready = 1.0
    await env.drain()
    latency = aborted.finish_cycle - aborted.complete_cycle
    dut._log.info("aborted read out %d cycles after its abort, %d beats were waiting",
                  latency, 120 * 4 + 60 * 8 + 1 + 4 + 2)
    check(ahead.finish_cycle < aborted.finish_cycle, "read ahead of the abort came later")
    check(latency <= PRIORITY_BOUND, f"aborted read took {latency} cycles")


@cocotb.test()
async def test_priority_preempts_walk(dut):
    """A walk down a long done list on one ID gives way to an aborted read on another."""
    env = RobEnv(dut, seed=32)
    await env.start()
    env.p_rready = 0.0
    for i in range(300):
        env.submit(Request(7, False, 1, False, SRC_MATCH, ERR_NONE, 5))
        if i % 5 == 0:
            env.submit(Request(7, False, 8, True, SRC_LOCAL, ERR_UNSUPPORTED, 0, axi_len=7))
    aborted = env.submit(Request(9, False, 4, False, SRC_LANE0, ERR_DEST_ABORT_READ, None))
    while env.append_q or env.match_msgs or env.match_cur is not None:
        await env.step()
    env.p_rready = 1.0
    await env.run(40)
    env.release(aborted)
    while aborted.complete_cycle is None:
        await env.step()
    await env.drain()
    latency = aborted.finish_cycle - aborted.complete_cycle
    dut._log.info("aborted read out %d cycles after its abort during a walk", latency)
    check(latency <= PRIORITY_BOUND, f"walk held the aborted read for {latency} cycles")


async def priority_behind_backlog(dut, seed, write, source, code):
    # ID 0 sits behind every other ready ID in the round-robin order, so only the
    # priority return brings its abort out within the bound.
    env = RobEnv(dut, seed=seed)
    await env.start()
    env.p_rready = 0.0
    env.p_bready = 0.0
    if write:
        for i in range(500):
            env.submit(Request(1 + i % 200, True, 1, False, SRC_MATCH, ERR_NONE, 5))
        for i in range(63):
            env.submit(Request(1 + i, True, 1, True, SRC_LOCAL, ERR_DECODE, 0))
    else:
        for i in range(120):
            env.submit(Request(1 + i, False, 4, False, SRC_MATCH, ERR_NONE, 5))
        for i in range(63):
            env.submit(Request(121 + i, False, 16, True, SRC_LOCAL, ERR_UNSUPPORTED, 0,
                               axi_len=15))
    ahead = env.submit(Request(0, write, 1, False, SRC_MATCH, ERR_NONE, 5))
    aborted = env.submit(Request(0, write, 1 if write else 4, False, source, code, None))
    while env.append_q or env.match_msgs or env.match_cur is not None:
        await env.step()
    await env.run(20)
    env.release(aborted)
    while aborted.complete_cycle is None:
        await env.step()
    env.p_rready = 1.0
    env.p_bready = 1.0
    await env.drain()
    latency = aborted.finish_cycle - aborted.complete_cycle
    dut._log.info("aborted %s out %d cycles after its abort, %d responses in all",
                  "write" if write else "read", latency, len(env.model.finished))
    check(ahead.finish_cycle < aborted.finish_cycle, "response ahead of the abort came later")
    check(latency <= PRIORITY_BOUND, f"aborted {'write' if write else 'read'} took {latency} cycles")


@cocotb.test()
async def test_priority_behind_backlog_read(dut):
    """A read aborted by its lane leaves ahead of a backlog of 1,500 beats on other IDs."""
    await priority_behind_backlog(dut, 34, False, SRC_LANE0, ERR_READ_TIMEOUT)


@cocotb.test()
async def test_priority_behind_backlog_tx_abort(dut):
    """A read aborted at the TX head leaves ahead of the same backlog."""
    await priority_behind_backlog(dut, 35, False, SRC_TX_ABORT, ERR_NOT_SENT)


@cocotb.test()
async def test_priority_behind_backlog_write(dut):
    """A write aborted by its lane leaves ahead of a backlog of 563 B responses."""
    await priority_behind_backlog(dut, 36, True, SRC_LANE1, ERR_WRITE_UNKNOWN)


@cocotb.test()
async def test_abort_sources(dut):
    """Every abort source, priority completions mixed with normal ones on shared IDs."""
    env = RobEnv(dut, seed=33)
    await env.start()
    env.p_rready = 0.5
    env.p_bready = 0.5
    for i in range(400):
        axi_id = i % 6
        kind = i % 5
        if kind == 0:
            env.submit(Request(axi_id, False, 1 + i % 4, False, SRC_LANE0, ERR_READ_TIMEOUT,
                               1 + i % 17))
        elif kind == 1:
            env.submit(Request(axi_id, True, 1, False, SRC_LANE1, ERR_WRITE_UNKNOWN, 1 + i % 13))
        elif kind == 2:
            env.submit(Request(axi_id, i % 2 == 0, 1, False, SRC_TX_ABORT, ERR_NOT_SENT,
                               1 + i % 7))
        elif kind == 3:
            env.submit(Request(axi_id, False, 2, False, SRC_MATCH, ERR_REMOTE_SLVERR, 3 + i % 11))
        else:
            env.submit(Request(axi_id, False, 4, False, SRC_MATCH, ERR_NONE, 3 + i % 23))
    await env.drain()
    await env.check_local_pool()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with traffic in flight, then an append in the first cycle after it."""
    env = RobEnv(dut, seed=41)
    await env.start()
    env.p_rready = 0.7
    env.p_bready = 0.7
    for _ in range(400):
        if len(env.append_q) < 4:
            env.submit(env.random_request(list(range(8))))
        await env.step()
    await env.reset(5)
    first = env.submit(Request(2, False, 4, False, SRC_MATCH, ERR_NONE, 3))
    local = env.submit(Request(2, True, 1, True, SRC_LOCAL, ERR_DECODE, 0))
    await env.step()
    check(first.append_cycle == env.cycle, "append refused in the first cycle after reset")
    check(first.token == 0, f"first tag after reset {first.token}")
    await env.step()
    check(local.token == NUM_TAGS, f"first local token after reset {local.token}")
    await random_traffic(env, 800, list(range(8)))
    await env.check_local_pool()


# Credits returned to ingress. The env allocates only from the credits that the
# buffer has returned, as ingress does, and checks every return against the
# model's released beats and finished local tokens.
async def step_until(env, cond, limit, what):
    for _ in range(limit):
        if cond():
            return
        await env.step()
    raise ModelError(f"{what} not seen within {limit} cycles")


def ready_pulse(env, r_ready, b_ready):
    """R and B ready for the next cycle only."""
    cycle = env.cycle + 1
    env.ready_fn = lambda now: (r_ready and now == cycle, b_ready and now == cycle)


def backlog_in(env):
    return not env.append_q and not env.match_msgs and env.match_cur is None


@cocotb.test()
async def test_credit_return_at_zero(dut):
    """Credits run out in the cycle one comes back, and a request waiting at zero goes next cycle."""
    env = RobEnv(dut, seed=71)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    env.ready_fn = lambda now: (False, False)

    # Read slots: 127 reads of 4 beats leave 4 credits
    for i in range(127):
        env.submit(Request(i % 16, False, 4, False, SRC_MATCH, ERR_NONE, 5))
    await step_until(env, lambda: backlog_in(env) and value_of(dut.rvalid), 3000, "read backlog")
    check(env.rsv_credits == 4, f"{env.rsv_credits} credits after 508 reserved beats")
    env.append_gate = lambda: value_of(dut.rsv_return) == 1
    last = env.submit(Request(20, False, 4, False, SRC_MATCH, ERR_NONE, 5))
    ready_pulse(env, True, False)
    await step_until(env, lambda: last.token is not None, 20, "append in the return cycle")
    check(env.rsv_return_cycles == [last.append_cycle], "the last four credits did not go in "
          "the cycle of the return")
    await env.step()
    check(env.rsv_credits == 1, f"{env.rsv_credits} credits after taking four and one back")
    env.append_gate = None

    # Down to zero, then a 2-beat read waits for two returns
    single = env.submit(Request(21, False, 1, False, SRC_MATCH, ERR_NONE, 5))
    waiting = env.submit(Request(22, False, 2, False, SRC_MATCH, ERR_NONE, 5))
    await env.run(12)
    check(single.token is not None and env.rsv_credits == 0, "the last credit was not taken")
    check(waiting.token is None, "a read was appended without credits")
    for returns in (2, 3):
        ready_pulse(env, True, False)
        await step_until(env, lambda: len(env.rsv_return_cycles) == returns, 10, "read slot return")
    await env.step()
    check(waiting.append_cycle == env.rsv_return_cycles[-1] + 1,
          "the waiting read did not go in the cycle after its credit came back")
    env.ready_fn = None
    await env.drain()

    # Local tokens: hold all but one behind a stalled B channel
    env.ready_fn = lambda now: (False, False)
    for i in range(NUM_LOCAL - 1):
        env.submit(Request(i, True, 1, True, SRC_LOCAL, ERR_DECODE, 0))
    await step_until(env, lambda: backlog_in(env) and value_of(dut.bvalid), 200, "local backlog")
    check(env.local_free == 1 << (NUM_LOCAL - 1), f"local tokens free {env.local_free:#x}")
    env.append_gate = lambda: value_of(dut.local_return_valid) != 0
    last = env.submit(Request(100, False, 1, True, SRC_LOCAL, ERR_DECODE, 0))
    ready_pulse(env, False, True)
    await step_until(env, lambda: last.token is not None, 20, "local append in the return cycle")
    returned = env.local_return_cycles[0][2]
    check(len(env.local_return_cycles) == 1 and env.local_return_cycles[0][0] == last.append_cycle,
          "the last local token did not go in the cycle of a return")
    check(last.token == NUM_TAGS + NUM_LOCAL - 1, f"last free local token was {last.token}")
    await env.step()
    check(env.local_free == 1 << (returned[0] - NUM_TAGS), "returned token not free again")
    env.append_gate = None

    # Down to zero, then a local request waits for the next return
    taker = env.submit(Request(101, True, 1, True, SRC_LOCAL, ERR_UNSUPPORTED, 0))
    waiting = env.submit(Request(102, True, 1, True, SRC_LOCAL, ERR_DECODE, 0))
    await env.run(12)
    check(taker.token == returned[0] and env.local_free == 0, "returned token not reused")
    check(waiting.token is None, "a local token was handed out with none free")
    ready_pulse(env, False, True)
    await step_until(env, lambda: len(env.local_return_cycles) == 2, 10, "local return")
    await env.step()
    check(waiting.append_cycle == env.local_return_cycles[-1][0] + 1,
          "the waiting local request did not go in the cycle after the return")
    env.ready_fn = None
    await env.drain()
    await env.check_local_pool()


@cocotb.test()
async def test_two_local_returns(dut):
    """A local read and a local write finish in one cycle and both tokens come back together."""
    env = RobEnv(dut, seed=72)
    await env.start()
    env.ready_fn = lambda now: (False, False)
    for rnd in range(16):
        read = env.submit(Request(10 + rnd, False, 1 + rnd % 4, True, SRC_LOCAL, ERR_DECODE, 0))
        write = env.submit(Request(40 + rnd, True, 1, True, SRC_LOCAL, ERR_UNSUPPORTED, 0))
        if rnd % 2:
            # The write takes the lower token
            env.append_q.rotate(1)
        await step_until(env, lambda: backlog_in(env) and value_of(dut.rvalid)
                         and value_of(dut.bvalid), 50, "R and B shown")
        for beat in range(read.beats):
            last = beat == read.beats - 1
            ready_pulse(env, True, last)
            await env.run(2)
        await env.run(2)
        check(read.finish_cycle == write.finish_cycle, f"round {rnd}: not finished together")
        check(env.local_return_cycles[-1][:2] == (read.finish_cycle + 1, 3),
              f"round {rnd}: both tokens not returned in one cycle")
    env.ready_fn = None
    await env.drain()
    await env.check_local_pool()


@cocotb.test()
async def test_slots_exhausted(dut):
    """256 B reads take all 512 read slots, one more waits, and every slot comes back once."""
    env = RobEnv(dut, seed=73)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    env.p_rready = 0.0
    reads = NUM_SLOTS // 4
    for i in range(reads):
        env.submit(Request(i % 32, False, 4, False, SRC_MATCH, ERR_NONE, 20))
    extra = env.submit(Request(7, False, 4, False, SRC_MATCH, ERR_NONE, 20))
    await step_until(env, lambda: not env.match_msgs and env.match_cur is None
                     and len(env.append_q) == 1, 4000, "all reserved beats written")
    await env.run(50)
    check(env.rsv_credits == 0, f"{env.rsv_credits} credits with every slot reserved")
    check(extra.token is None, "a read was appended with no slot free")
    check(value_of(dut.u_dut.slot_avail) == 0, "the slot free list was not empty")
    env.p_rready = 1.0
    await env.drain()
    check(len(env.rsv_return_cycles) == (reads + 1) * 4,
          f"{len(env.rsv_return_cycles)} slots returned for {(reads + 1) * 4} beats")
    check(extra.append_cycle == env.rsv_return_cycles[3] + 1,
          "the waiting read did not go when its fourth slot came back")


@cocotb.test()
async def test_reset_returns_in_flight(dut):
    """Reset with returns on their way: credits are full after it and nothing stale comes back."""
    env = RobEnv(dut, seed=74)
    await env.start()
    env.p_rready = 0.8
    env.p_bready = 0.8
    stages = [
        ("slot release in the delay line", lambda: value_of(dut.u_dut.release_q) == 1),
        ("slot return", lambda: value_of(dut.rsv_return) == 1),
        ("local token return", lambda: value_of(dut.local_return_valid) != 0),
        ("two local token returns", lambda: value_of(dut.local_return_valid) == 3),
    ]
    for name, cond in stages:
        for _ in range(20000):
            if len(env.append_q) < 4:
                env.submit(env.random_request(list(range(8)), p_local=0.4, p_write=0.4,
                                              max_delay=10))
            await env.step()
            if cond():
                break
        else:
            raise ModelError(f"no {name} seen")
        await env.reset(2)
        check(env.rsv_credits == NUM_SLOTS and env.local_free == (1 << NUM_LOCAL) - 1,
              "credits not full after reset")
        # A stale return would find no released beat or finished token in the env
        await env.run(10)
        # Every credit can be spent in the first cycles after the reset
        first = [env.submit(Request(i % 8, False, 4, False, SRC_MATCH, ERR_NONE, 30))
                 for i in range(NUM_SLOTS // 4)]
        first.append(env.submit(Request(9, True, 1, True, SRC_LOCAL, ERR_DECODE, 0)))
        await env.step()
        check(first[0].append_cycle == env.cycle, "append refused in the first cycle after reset")
        await env.drain()
    await env.check_local_pool()


class HandshakeMonitor:
    """A stalled R or B beat must stay shown, unchanged, until it is taken."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.r_last_seen = None
        self.b_last_seen = None
        self.r_stalls = 0
        self.b_stalls = 0

    def sample(self):
        # Runs before the readies of this cycle are driven, so rready and bready
        # still hold the values seen at the edge just passed.
        d = self.dut
        r_payload = None
        b_payload = None
        if int(d.rvalid.value):
            r_payload = (int(d.rid.value), int(d.rdata.value), int(d.rresp.value),
                         int(d.ruser.value), int(d.rlast.value))
        if int(d.bvalid.value):
            b_payload = (int(d.bid.value), int(d.bresp.value), int(d.buser.value))
        if self.r_last_seen is not None and not int(d.rready.value):
            self.r_stalls += 1
            if r_payload != self.r_last_seen:
                self.env.errors.append(f"R beat changed or dropped while stalled at cycle "
                                       f"{self.env.cycle}")
        if self.b_last_seen is not None and not int(d.bready.value):
            self.b_stalls += 1
            if b_payload != self.b_last_seen:
                self.env.errors.append(f"B changed or dropped while stalled at cycle "
                                       f"{self.env.cycle}")
        self.r_last_seen = r_payload
        self.b_last_seen = b_payload


def ready_patterns(rng):
    """Per-cycle R and B readies: random, alternating, long stalls and single gaps."""
    def pick(cycle):
        phase = (cycle // 500) % 4
        if phase == 0:
            return rng.random() < 0.3, rng.random() < 0.4
        if phase == 1:
            return cycle % 2 == 0, cycle % 3 != 0
        if phase == 2:
            return (cycle // 17) % 3 == 0, (cycle // 11) % 2 == 0
        return cycle % 7 != 0, rng.random() < 0.8
    return pick


@cocotb.test()
async def test_backpressure_output_stage(dut):
    """Random and patterned R and B ready: every beat and B once, in order, held while stalled."""
    env = RobEnv(dut, seed=61)
    await env.start()
    env.ready_fn = ready_patterns(env.rng)
    monitor = HandshakeMonitor(env)
    env.monitors.append(monitor.sample)
    sent = []
    while len(sent) < 2500:
        if len(env.append_q) < 4 and env.rng.random() < 0.9:
            sent.append(env.submit(env.random_request(list(range(6)), p_write=0.35,
                                                      max_delay=20)))
        await env.step()
    await env.drain()
    r_beats = sum(req.beats for req in sent if not req.write)
    writes = sum(1 for req in sent if req.write)
    dut._log.info("%d R beats and %d B taken, %d R and %d B stalls", len(env.r_accept_cycles),
                  len(env.b_accept_cycles), monitor.r_stalls, monitor.b_stalls)
    check(all(req.finish_cycle is not None for req in sent), "a request was never returned")
    check(len(env.r_accept_cycles) == r_beats, f"{len(env.r_accept_cycles)} R beats taken, "
          f"{r_beats} sent")
    check(len(env.b_accept_cycles) == writes, f"{len(env.b_accept_cycles)} B taken, {writes} sent")
    check(monitor.r_stalls > 100 and monitor.b_stalls > 100, "too few stalls to test the stage")


@cocotb.test()
async def test_port_en_drop(dut):
    """Valids drop at the edge after port_en falls and stay low through the unit reset."""
    env = RobEnv(dut, seed=62)
    await env.start()
    env.p_rready = 0.3
    env.p_bready = 0.3
    shown = 0
    for length in (1, 2, 5):
        for early in (1, 2):
            # Traffic until both channels show a response
            for _ in range(3000):
                if len(env.append_q) < 4:
                    env.submit(env.random_request(list(range(8)), p_write=0.4, max_delay=10))
                await env.step()
                if int(dut.rvalid.value) and int(dut.bvalid.value):
                    shown += 1
                    break
            await env.reset(length, early=early)
            first = env.submit(Request(2, False, 4, False, SRC_MATCH, ERR_NONE, 3))
            await env.step()
            check(first.append_cycle == env.cycle, "append refused in the first cycle after reset")
            check(first.token == 0, f"first tag after reset {first.token}")
            await env.drain()
    check(shown == 6, f"R and B were both shown before only {shown} of 6 drops")
    env.p_rready = 1.0
    env.p_bready = 1.0
    await random_traffic(env, 400, list(range(8)))
    await env.check_local_pool()


# Pipeline cases from the protocol models (P3, P4, P5), on both channels. Each
# sweeps the gap between two requests on one ID so that one gap lines up the
# coincidence inside the list, and a probe on the list counts that it happened.
class ListProbe:
    def __init__(self, dut, channel):
        self.list = dut.u_dut.g_list[channel].u_list
        self.stop_ready = dut.u_dut.stop_ready
        self.channel = channel
        self.hits = {"start_append": 0, "take_after_start": 0, "pop_append": 0,
                     "walk_take": 0, "stop_ready": 0}
        self.started = None

    def sample(self):
        lst = self.list
        take = value_of(lst.take)
        load_pop = value_of(lst.load_pop)
        write_next = value_of(lst.next_wr_en)
        cand_token = value_of(lst.cand_token)
        if self.started is not None and take and cand_token == self.started:
            self.hits["take_after_start"] += 1
        self.started = None
        if load_pop and write_next and value_of(lst.next_wr_addr) == value_of(lst.queue_token):
            self.hits["start_append"] += 1
            self.started = value_of(lst.queue_token)
        if (take and value_of(lst.cand_tail) and value_of(lst.append_valid)
                and value_of(lst.cand_id) == value_of(lst.append_id)):
            self.hits["pop_append"] += 1
        if take and not value_of(lst.cand_popped):
            self.hits["walk_take"] += 1
        if (value_of(self.stop_ready) >> self.channel) & 1:
            self.hits["stop_ready"] += 1


async def start_with_probe(dut, seed, write):
    env = RobEnv(dut, seed=seed)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    probe = ListProbe(dut, int(write))
    env.monitors.append(probe.sample)
    return env, probe


def beats_of(write, beats):
    return 1 if write else beats


async def case_p3(dut, write):
    env, probe = await start_with_probe(dut, 51 + int(write), write)
    for gap in range(12):
        for late in (False, True):
            first = env.submit(Request(0, write, 1, True, SRC_LOCAL, ERR_UNSUPPORTED, 0))
            await env.run(gap)
            if late:
                second = env.submit(Request(0, write, beats_of(write, 3), False, SRC_MATCH,
                                            ERR_NONE, 6))
            else:
                second = env.submit(Request(0, write, 1, True, SRC_LOCAL, ERR_DECODE, 0))
            third = env.submit(Request(0, write, beats_of(write, 2), False, SRC_MATCH,
                                       ERR_NONE, 4))
            await env.drain()
            check(first.finish_cycle < second.finish_cycle < third.finish_cycle,
                  f"gap {gap}: order on ID 0 broken")
    dut._log.info("P3 probe: %s", probe.hits)
    check(probe.hits["start_append"] > 0, "no append behind a token as the engine started it")
    check(probe.hits["take_after_start"] > 0, "no take right after such a start")


async def case_p4(dut, write):
    env, probe = await start_with_probe(dut, 53 + int(write), write)
    for gap in range(12):
        for local in (False, True):
            first = env.submit(Request(0, write, 1, True, SRC_LOCAL, ERR_DECODE, 0))
            await env.run(gap)
            if local:
                second = env.submit(Request(0, write, 1, True, SRC_LOCAL, ERR_UNSUPPORTED, 0))
            else:
                second = env.submit(Request(0, write, beats_of(write, 2), False, SRC_MATCH,
                                            ERR_NONE, 5))
            await env.drain()
            check(first.finish_cycle < second.finish_cycle, f"gap {gap}: order on ID 0 broken")
    dut._log.info("P4 probe: %s", probe.hits)
    check(probe.hits["pop_append"] > 0, "no append in the cycle the last token was taken")


async def case_p5(dut, write):
    env, probe = await start_with_probe(dut, 55 + int(write), write)
    abort_src = SRC_LANE1 if write else SRC_LANE0
    abort_code = ERR_WRITE_UNKNOWN if write else ERR_READ_TIMEOUT
    for delay in range(14):
        for abort_gap in (None, 6, 8, 10, 12):
            first = env.submit(Request(0, write, beats_of(write, 2), False, SRC_MATCH,
                                       ERR_NONE, 8))
            second = env.submit(Request(0, write, 1, True, SRC_LOCAL, ERR_DECODE, delay))
            if abort_gap is not None:
                env.submit(Request(1, write, beats_of(write, 1), False, abort_src, abort_code,
                                   abort_gap))
            third = env.submit(Request(0, write, 1, False, SRC_MATCH, ERR_NONE, 20))
            await env.drain()
            check(first.finish_cycle < second.finish_cycle < third.finish_cycle,
                  f"delay {delay}: order on ID 0 broken")
    dut._log.info("P5 probe: %s", probe.hits)
    check(probe.hits["walk_take"] > 0, "the walk never took a done token")
    check(probe.hits["stop_ready"] > 0, "no done token was pushed by the stop")


@cocotb.test()
async def test_p3_append_at_start_read(dut):
    """A read is appended behind the token that the R walk starts in the same cycle."""
    await case_p3(dut, False)


@cocotb.test()
async def test_p3_append_at_start_write(dut):
    """A write is appended behind the token that the B walk starts in the same cycle."""
    await case_p3(dut, True)


@cocotb.test()
async def test_p4_append_at_last_take_read(dut):
    """A read is appended in the cycle that the last read of its ID is taken."""
    await case_p4(dut, False)


@cocotb.test()
async def test_p4_append_at_last_take_write(dut):
    """A write is appended in the cycle that the last write of its ID is taken."""
    await case_p4(dut, True)


@cocotb.test()
async def test_p5_done_behind_head_read(dut):
    """A read already done behind the head is returned once, with and without aborts."""
    await case_p5(dut, False)


@cocotb.test()
async def test_p5_done_behind_head_write(dut):
    """A write already done behind the head is returned once, with and without aborts."""
    await case_p5(dut, True)


# Late changes of an ID's state by the walk: a stop next to a completion in the same
# group of 16 IDs, the last aborted token of an ID, an abort at the take of the one
# before it, and both channels on shared IDs. A probe reads the ports of both lists
# in every cycle, and each test counts from it that its coincidence happened.
GROUP_SIZE = 16
PRIO_SOURCES = (SRC_LANE0, SRC_LANE1, SRC_TX_ABORT)


def group_of(axi_id):
    return axi_id // GROUP_SIZE


def bits_of(value):
    found = []
    while value:
        low = value & -value
        found.append(low.bit_length() - 1)
        value ^= low
    return found


def prio_source(write):
    return SRC_LANE1 if write else SRC_LANE0


def prio_code(write, index=0):
    if write:
        return (ERR_WRITE_UNKNOWN, ERR_DEST_ABORT_WRITE_UNKNOWN)[index % 2]
    return (ERR_READ_TIMEOUT, ERR_DEST_ABORT_READ)[index % 2]


class ListSample:
    __slots__ = ("take", "taken", "popped", "taken_prio", "push", "stop", "stopped",
                 "stop_ready", "parked", "ready_ids", "prio_ids")


class ListPorts:
    """The ports of both lists in every cycle, read once the cycle's inputs have settled.

    These are the values that the next rising edge loads. Tokens are resolved to the
    env's requests at once, because a token number is reused by later requests.
    """

    def __init__(self, env):
        self.env = env
        self.lists = [env.dut.u_dut.g_list[channel].u_list for channel in (0, 1)]
        self.samples = ({}, {})
        self.taken = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        clk = self.env.dut.clk
        while True:
            await FallingEdge(clk)
            await ReadOnly()
            for channel in (0, 1):
                sample = self._sample(self.lists[channel])
                if sample is None:
                    continue
                self.samples[channel][self.env.cycle] = sample
                if sample.take:
                    self.taken[sample.taken] = self.env.cycle

    def _sample(self, lst):
        take = value_of(lst.take)
        push = value_of(lst.ready_push)
        stop = value_of(lst.stop)
        ready = value_of(lst.ready_set)
        prio_valid = value_of(lst.prio_valid)
        if not (take or push or stop or ready or prio_valid):
            return None
        live = self.env.live
        sample = ListSample()
        sample.take = bool(take)
        sample.taken = live.get(value_of(lst.cand_token)) if take else None
        sample.popped = bool(value_of(lst.cand_popped))
        sample.taken_prio = bool(value_of(lst.cand_prio))
        sample.push = bool(push)
        sample.stop = bool(stop)
        sample.stopped = live.get(value_of(lst.stop_token)) if stop else None
        sample.stop_ready = bool(value_of(lst.stop_ready))
        sample.parked = live.get(value_of(lst.park_token)) if value_of(lst.park_valid) else None
        sample.ready_ids = bits_of(ready)
        # The ID of an idle source may be unknown, so each field is read alone
        prio_id = str(lst.prio_id.value)[::-1]
        sample.prio_ids = [int(prio_id[8 * src:8 * src + 8][::-1], 2)
                           for src in bits_of(prio_valid)]
        return sample

    def window(self, channel, first, last):
        samples = self.samples[channel]
        return [(cycle, samples[cycle]) for cycle in range(first, last + 1) if cycle in samples]

    def clear(self):
        for samples in self.samples:
            samples.clear()
        self.taken.clear()


class ReturnWatch:
    """A response whose turn has come on its ID must leave within a bound.

    Only cycles with the channel's ready high count, so a stalled channel does not
    run the bound down.
    """

    def __init__(self, env, bound):
        self.env = env
        self.bound = bound
        self.waiting = {}
        self.longest = 0
        env.monitors.append(self.sample)

    def sample(self):
        dut = self.env.dut
        ready = (value_of(dut.rready), value_of(dut.bready))
        waiting = {}
        for key, queue in self.env.model.lists.items():
            if not queue or queue[0].code is None:
                continue
            head = queue[0]
            token, waited = self.waiting.get(key, (None, 0))
            if token is not head:
                waited = 0
            waited += ready[int(key[0])]
            if waited == self.bound + 1:
                self.env.errors.append(f"cycle {self.env.cycle}: token {head.token} on "
                                       f"{'write' if key[0] else 'read'} ID {key[1]} waited "
                                       f"{self.bound} ready cycles for its turn")
            self.longest = max(self.longest, waited)
            waiting[key] = (head, waited)
        self.waiting = waiting


class PickOrder:
    """How one channel's ready queue was filled in a round, from the list's ports.

    A round starts and ends with the queue empty, so the n-th push is the n-th token
    popped. A token joins the pick when its ID shows in the ready set while it is the
    oldest untaken token of the ID, or when the walk stops on it with stop_ready. An
    ID is priority while an aborted token at or behind the token has been seen on
    prio_valid and not yet taken. A normal token pushed while a priority token of
    another ID waits at the pick breaks the rule that aborts are served first.
    """

    # A push follows the inputs that decide it by at most this many cycles
    LEAD = 3

    def __init__(self, ports, channel, requests, first, last):
        self.channel = channel
        samples = ports.window(channel, first, last)
        mine = sorted((req for req in requests if int(req.write) == channel),
                      key=lambda req: req.append_cycle)

        # Takes, and the token of every push
        self.takes = {}
        pushes = []
        pops = []
        for cycle, sample in samples:
            if sample.push:
                pushes.append(cycle)
            if sample.take:
                req = sample.taken
                check(req is not None, f"cycle {cycle}: a token not in flight was taken")
                check(req not in self.takes, f"cycle {cycle}: token {req.token} taken twice")
                self.takes[req] = cycle
                if sample.popped:
                    pops.append(req)
        for req in mine:
            check(req in self.takes, f"token {req.token} on ID {req.axi_id} was never taken")
        check(len(pushes) == len(pops),
              f"{len(pushes)} pushes and {len(pops)} pops of the ready queue in one round")
        self.push = dict(zip(pops, pushes))

        # Aborts as the list saw them
        self.lists = {}
        for req in mine:
            self.lists.setdefault(req.axi_id, []).append(req)
        self.seen = {}
        for cycle, sample in samples:
            for axi_id in sample.prio_ids:
                for req in self.lists.get(axi_id, []):
                    if (req.source in PRIO_SOURCES and req not in self.seen
                            and req.complete_cycle <= cycle):
                        self.seen[req] = cycle
        for req in mine:
            if req.source in PRIO_SOURCES:
                check(req in self.seen, f"aborted token {req.token} never reached the list")

        # Joins, which must come before the push
        self.join = {}
        for cycle, sample in samples:
            for axi_id in sample.ready_ids:
                head = self.head(axi_id, cycle)
                if head is not None:
                    self.join.setdefault(head, cycle)
            if sample.stop and sample.stop_ready and sample.stopped is not None:
                self.join.setdefault(sample.stopped, cycle)
        for req, push in self.push.items():
            join = self.join.get(req)
            check(join is not None and join <= push < self.takes[req],
                  f"token {req.token} pushed at {push} and taken at {self.takes[req]} "
                  f"but joined the pick at {join}")

        # Every pick that had to choose between a normal and a priority token
        self.contested = Counter()
        self.broken = []
        popped = list(self.push)
        for normal in popped:
            for other in popped:
                if other.axi_id == normal.axi_id:
                    continue
                first_push = min(self.push[normal], self.push[other])
                decide = first_push - self.LEAD
                if (self.join[normal] > decide or self.join[other] > decide
                        or not self.priority_throughout(other, decide, first_push)
                        or self.priority_within(normal, decide, first_push)):
                    continue
                self.contested[(normal, other)] += 1
                if self.push[normal] < self.push[other]:
                    self.broken.append((normal, other))

    def head(self, axi_id, cycle):
        for req in self.lists.get(axi_id, []):
            if self.takes[req] >= cycle:
                return req
        return None

    def _aborts_from(self, req):
        queue = self.lists[req.axi_id]
        return [later for later in queue[queue.index(req):] if later.source in PRIO_SOURCES]

    def priority_within(self, req, first, last):
        return any(self.seen[abort] <= last and self.takes[abort] >= first
                   for abort in self._aborts_from(req))

    def priority_throughout(self, req, first, last):
        return any(self.seen[abort] <= first and self.takes[abort] >= last
                   for abort in self._aborts_from(req))

    def check_priority(self):
        for normal, other in self.broken:
            raise ModelError(
                f"{'B' if self.channel else 'R'} pick: normal token {normal.token} on ID "
                f"{normal.axi_id} pushed at {self.push[normal]} while token {other.token} on "
                f"ID {other.axi_id}, priority and at the pick since {self.join[other]}, "
                f"waited until {self.push[other]}")


class Round:
    """Requests appended back to back, each completed at a cycle counted from the first append."""

    def __init__(self, env):
        self.env = env
        self.requests = []
        self.first = None
        self.last = None

    def add(self, axi_id, write, beats, local, source, code, at, axi_len=None):
        index = len(self.requests)
        req = Request(axi_id, write, beats, local, source, code, None, axi_len)
        if at is not None:
            floor = {SRC_MATCH: MIN_DATA_DELAY, SRC_LOCAL: 0}.get(source, 1)
            req.delay = max(floor, at - index)
        self.requests.append(req)
        return req

    def submit(self):
        self.first = self.env.cycle + 1
        for req in self.requests:
            self.env.submit(req)

    async def finish(self, limit):
        await self.env.drain(limit)
        self.last = self.env.cycle

    def check_picks(self, ports):
        orders = [PickOrder(ports, channel, self.requests, self.first, self.last)
                  for channel in (0, 1)]
        for order in orders:
            order.check_priority()
        return orders


BACKLOG_IDS = [0x02, 0x17, 0x3A, 0x40, 0x4E, 0x5C, 0x71, 0x88, 0x9D, 0xB3, 0xC4, 0xE9]
ABORT_IDS = [0x45, 0x4C, 0x12, 0xA7]
LATE_ABORT_IDS = [0x4A, 0x6E, 0x13, 0xB8, 0x47, 0x29]


def add_backlog(rnd, write, depth):
    """Normal responses on twelve IDs, done at once. Reads are 16-beat local reads."""
    backlog = []
    for axi_id in BACKLOG_IDS:
        for _ in range(depth):
            if write:
                backlog.append(rnd.add(axi_id, True, 1, True, SRC_LOCAL, ERR_DECODE, 0))
                backlog.append(rnd.add(axi_id, True, 1, False, SRC_MATCH, ERR_NONE, 3))
            else:
                backlog.append(rnd.add(axi_id, False, 16, True, SRC_LOCAL, ERR_UNSUPPORTED, 0,
                                       axi_len=15))
    return backlog


def backlog_bound(depth):
    """Twice the beats of a read backlog, as cycles that a turn may take."""
    return 2 * len(BACKLOG_IDS) * depth * 16


def stall(env):
    env.ready_fn = lambda now: (False, False)


def open_slow_b(env, write):
    # B leaves one per cycle, so on writes it is slowed to keep the ready queue full
    env.ready_fn = lambda now: (True, not write or now % 4 == 0)


async def settle(env):
    await step_until(env, lambda: backlog_in(env) and not any(env.pending), 2000, "setup")
    await env.run(10)


# Stop next to a completion in the group
WALKER = 0x23


async def walk_stop_round(env, ports, write, stop_at, other_id, other_at, other_prio, stream_at):
    """A walk down WALKER that stops on a token that is not done.

    Six done tokens lead, then the stop token, then one done token behind it. Another
    ID of the group completes its only token at other_at. With stream_at set, twelve
    more IDs of the group complete a local token each, one per cycle from there on,
    so the ready queue holds a token when the walk reaches the stop token and the
    stop comes from the park register.
    """
    rnd = Round(env)
    for i in range(6):
        rnd.add(WALKER, write, 1, False, SRC_MATCH, ERR_NONE, i + 3)
    stop_req = rnd.add(WALKER, write, 1, False, SRC_MATCH,
                       ERR_REMOTE_SLVERR if write else ERR_NONE, stop_at)
    rnd.add(WALKER, write, 1, False, SRC_MATCH, ERR_NONE, 9)
    other = None
    if other_at is not None:
        if other_prio:
            other = rnd.add(other_id, write, 1, False, prio_source(write), prio_code(write),
                            other_at)
        else:
            other = rnd.add(other_id, write, 1, True, SRC_LOCAL, ERR_UNSUPPORTED, other_at)
    if stream_at is not None:
        stream_ids = [axi_id for axi_id in range(0x20, 0x30) if axi_id not in (WALKER, other_id)]
        for i, axi_id in enumerate(stream_ids[:12]):
            rnd.add(axi_id, write, 1, True, SRC_LOCAL, ERR_DECODE, stream_at + i)
    ports.clear()
    rnd.submit()
    await rnd.finish(400)
    rnd.check_picks(ports)

    stops = []
    for cycle, sample in ports.window(int(write), rnd.first, rnd.last):
        if not sample.stop or sample.stopped is not stop_req:
            continue
        kind = "park" if sample.parked is stop_req else "walk"
        ready = [axi_id for axi_id in sample.ready_ids
                 if group_of(axi_id) == group_of(WALKER) and axi_id != WALKER]
        prio = [axi_id for axi_id in sample.prio_ids
                if group_of(axi_id) == group_of(WALKER) and axi_id != WALKER]
        own = other is not None and other_id in ready + prio
        stops.append((cycle - rnd.first, kind, bool(ready), bool(prio), sample.stop_ready,
                      other.complete_cycle - cycle if own else None))
    return stops


async def walk_stop_case(dut, write, seed):
    env = RobEnv(dut, seed=seed)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    ports = ListPorts(env)
    watch = ReturnWatch(env, 64)
    members = [0x20 + i for i in range(GROUP_SIZE) if 0x20 + i != WALKER]
    hits = Counter()
    gaps = Counter()
    rounds = 0

    # Stop cycle without other traffic, then with the stream started ahead of it
    plain = await walk_stop_round(env, ports, write, 60, None, None, False, None)
    check(len(plain) == 1 and plain[0][1] == "walk", f"no plain walk stop: {plain}")
    natural = plain[0][0]
    for stream_at in (None, natural - 7, natural - 6):
        base = await walk_stop_round(env, ports, write, 60, None, None, False, stream_at)
        check(len(base) == 1, f"stream at {stream_at}: {len(base)} stops on the stop token")
        stop = base[0][0]

        # Stop token done late or around the stop, other ID swept around it
        for stop_shift in (None, -3, -2, -1, 0):
            stop_at = 60 if stop_shift is None else stop + stop_shift
            others = [(None, False)] if stream_at is not None else []
            for other_shift in range(-4, 1):
                others.append((stop + other_shift, True))
                if stream_at is None:
                    others.append((stop + other_shift, False))
            for other_at, other_prio in others:
                other_id = members[rounds % len(members)]
                rounds += 1
                stops = await walk_stop_round(env, ports, write, stop_at, other_id, other_at,
                                              other_prio, stream_at)
                for _, kind, ready, prio, stop_ready, gap in stops:
                    if ready:
                        hits[(kind, "priority" if prio else "normal",
                              "done" if stop_ready else "not done")] += 1
                    if gap is not None:
                        gaps[gap] += 1

    dut._log.info("%d rounds, stops in the cycle that another ID of the group is set: %s",
                  rounds, dict(sorted(hits.items())))
    dut._log.info("that ID's completion cycle at the ports minus the stop cycle: %s",
                  dict(sorted(gaps.items())))
    dut._log.info("longest wait for a turn: %d cycles", watch.longest)
    for kind in ("walk", "park"):
        for prio in ("normal", "priority"):
            for done in ("not done", "done"):
                check(hits[(kind, prio, done)] > 0,
                      f"no {kind} stop with the stop token {done} in the cycle that a {prio} "
                      f"completion set another ID of its group")


@cocotb.test()
async def test_walk_stop_group_completion_read(dut):
    """The R walk stops on an ID in the cycle that another ID of its group becomes ready."""
    await walk_stop_case(dut, False, 81)


@cocotb.test()
async def test_walk_stop_group_completion_write(dut):
    """The B walk stops on an ID in the cycle that another ID of its group becomes ready."""
    await walk_stop_case(dut, True, 82)


# Last aborted token of an ID
async def last_abort_round(env, ports, write, shape, ahead):
    """ID 0x41 holds aborted tokens among normal ones and four other IDs hold one each.

    Twelve IDs of normal responses are done before any of them, and the channel is
    stalled until every completion is in. When it opens, two more IDs abort, and four
    more as soon as the token ahead of the last abort of 0x41 has been taken. Later
    four more normal tokens of 0x41 complete one by one, each together with an abort
    on an ID of its own.
    """
    channel = int(write)
    walker = 0x41
    beats = 1 if write else 4
    rnd = Round(env)
    add_backlog(rnd, write, 3)
    at = len(rnd.requests) + 8
    kinds = ("nPnPnn", "nPnn", "Pnnn", "PPnn")[shape]
    walker_reqs = []
    for kind in kinds:
        if kind == "P":
            walker_reqs.append(rnd.add(walker, write, beats, False, prio_source(write),
                                       prio_code(write, at), at))
        else:
            walker_reqs.append(rnd.add(walker, write, 1, False, SRC_MATCH, ERR_NONE, at))
        at += 1
    last_abort = kinds.rindex("P")
    behind = walker_reqs[last_abort + 1:]
    prio_reqs = []
    for n, axi_id in enumerate(ABORT_IDS):
        for _ in range(ahead + n % 2):
            prio_reqs.append(rnd.add(axi_id, write, 1, False, SRC_MATCH, ERR_NONE, at))
            at += 1
        prio_reqs.append(rnd.add(axi_id, write, beats, False, prio_source(write),
                                 prio_code(write, n), at))
        rnd.add(axi_id, write, 1, False, SRC_MATCH, ERR_NONE, at)
        at += 1
    late = []
    for n, axi_id in enumerate(LATE_ABORT_IDS):
        if n % 2:
            late.append(rnd.add(axi_id, write, beats, False, SRC_TX_ABORT, ERR_NOT_SENT, None))
        else:
            late.append(rnd.add(axi_id, write, beats, False, prio_source(write),
                                prio_code(write, n), None))
    prio_reqs += late
    later = []
    for i in range(4):
        later.append((rnd.add(walker, write, 1, False, SRC_MATCH,
                              ERR_REMOTE_SLVERR if i % 2 else ERR_NONE, None),
                      rnd.add(0xD0 + i, write, beats, False, prio_source(write),
                              prio_code(write, i), None)))

    # Setup behind the stall, then the aborts that come later
    ports.clear()
    stall(env)
    rnd.submit()
    await settle(env)
    open_slow_b(env, write)
    for req in late[:2]:
        env.release(req)
    await env.step()
    if last_abort:
        ahead_of_last = walker_reqs[last_abort - 1]
        await step_until(env, lambda: ahead_of_last in ports.taken, 2000,
                         "the token ahead of the last abort taken")
    for req in late[2:]:
        env.release(req)

    # A later token completes once it is the oldest of 0x41, so it joins the pick
    for req, abort in later:
        await step_until(env, lambda: env.model.lists[(write, walker)][0].token == req.token,
                         2000, "the later token at the head")
        await env.run(4)
        env.release(req)
        env.release(abort)
    await rnd.finish(3000)
    env.ready_fn = None

    order = rnd.check_picks(ports)[channel]
    taken = order.takes[walker_reqs[last_abort]]
    waiting_prio = [req for req in prio_reqs if order.takes[req] > taken]
    waiting_behind = [req for req in behind
                      if order.takes[req] > taken and req.complete_cycle < taken]
    later_normal = [req for req, _ in later]
    counts = Counter()
    for (normal, _), count in order.contested.items():
        if normal in behind:
            counts["behind"] += count
        elif normal in later_normal:
            counts["later"] += count
    join = order.join.get(behind[0])
    if join is not None and join <= taken + 2:
        counts["prompt"] += 1
    return bool(waiting_prio and waiting_behind), counts


async def last_abort_case(dut, write, seed):
    env = RobEnv(dut, seed=seed)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    ports = ListPorts(env)
    watch = ReturnWatch(env, backlog_bound(3))
    hits = Counter()
    counts = Counter()
    for shape in range(4):
        for ahead in range(4):
            hit, round_counts = await last_abort_round(env, ports, write, shape, ahead)
            hits[shape] += hit
            counts.update(round_counts)
    dut._log.info("rounds by shape with the last abort taken while tokens behind it were "
                  "done and other IDs held aborts: %s", dict(hits))
    dut._log.info("picks of 0x41 against a waiting priority ID after its last abort, and "
                  "rounds with the next token at the pick right after it: %s", dict(counts))
    dut._log.info("longest wait for a turn: %d cycles", watch.longest)
    for shape in range(4):
        check(hits[shape] == 4, f"shape {shape}: the last abort met the case in "
              f"{hits[shape]} of 4 rounds")
    check(counts["behind"] > 0 and counts["later"] > 0,
          f"0x41 met too few priority IDs at the pick: {dict(counts)}")
    check(counts["prompt"] > 0, "no token joined the pick right after the last abort")


@cocotb.test()
async def test_last_abort_taken_read(dut):
    """The last aborted read of an ID is taken with reads done behind it and aborts elsewhere."""
    await last_abort_case(dut, False, 83)


@cocotb.test()
async def test_last_abort_taken_write(dut):
    """The last aborted write of an ID is taken with writes done behind it and aborts elsewhere."""
    await last_abort_case(dut, True, 84)


# Abort in the cycle that the one before it is taken
async def abort_at_take_round(env, ports, write, between, source, release_at):
    """ID 0x63 holds an abort, `between` normal tokens, a second abort and two normal
    tokens, behind a stalled channel and a backlog on twelve IDs.

    The second abort completes release_at cycles after the channel opens, or a few
    cycles after the first one has been taken when release_at is None. Four more IDs
    abort once the second one has been taken, so the tokens behind it meet them at
    the pick.
    """
    channel = int(write)
    walker = 0x63
    beats = 1 if write else 3
    rnd = Round(env)
    add_backlog(rnd, write, 2)
    at = len(rnd.requests) + 8
    first = rnd.add(walker, write, beats, False, prio_source(write), prio_code(write), at)
    for i in range(between):
        rnd.add(walker, write, 1, False, SRC_MATCH, ERR_NONE, at + 1 + i)
    code = ERR_NOT_SENT if source == SRC_TX_ABORT else prio_code(write, 1)
    second = rnd.add(walker, write, beats, False, source, code, None)
    behind = [rnd.add(walker, write, 1, False, SRC_MATCH, ERR_NONE, at + 8 + i)
              for i in range(2)]
    late = [rnd.add(axi_id, write, beats, False, prio_source(write), prio_code(write, n), None)
            for n, axi_id in enumerate(LATE_ABORT_IDS[:4])]

    ports.clear()
    stall(env)
    rnd.submit()
    await settle(env)
    opened = env.cycle + 1
    open_slow_b(env, write)
    if release_at is None:
        await step_until(env, lambda: first in ports.taken, 2000, "the first abort taken")
        await env.run(4)
    else:
        await env.run(release_at)
    env.release(second)
    await step_until(env, lambda: second in ports.taken, 2000, "the second abort taken")
    for req in late:
        env.release(req)
        await env.step()
    await rnd.finish(3000)
    env.ready_fn = None

    order = rnd.check_picks(ports)[channel]
    taken = order.takes[first]
    counts = Counter()
    for (normal, other), count in order.contested.items():
        if other.axi_id == walker:
            counts["ahead"] += count
        elif normal in behind:
            counts["behind"] += count
    prio_take = ports.samples[channel][taken].taken_prio
    return taken - opened, order.seen[second] - taken, prio_take, counts


async def abort_at_take_case(dut, write, seed):
    env = RobEnv(dut, seed=seed)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    ports = ListPorts(env)
    watch = ReturnWatch(env, backlog_bound(2))
    gaps = Counter()
    exact = Counter()
    counts = Counter()
    sources = (SRC_TX_ABORT, prio_source(write))
    for between in (0, 1, 2):
        for source in sources:
            # Where the first abort is taken, then the second swept around it. The
            # list sees a completion two cycles after the ports.
            taken, _, _, round_counts = await abort_at_take_round(env, ports, write, between,
                                                                  source, None)
            counts.update(round_counts)
            for shift in range(-2, 3):
                release_at = max(0, taken - 3 + shift)
                _, gap, prio_take, round_counts = await abort_at_take_round(
                    env, ports, write, between, source, release_at)
                gaps[gap] += 1
                if gap == 0 and prio_take:
                    exact[(between, source)] += 1
                counts.update(round_counts)
    dut._log.info("second abort seen on prio_valid, cycles after the take of the first: %s",
                  dict(sorted(gaps.items())))
    dut._log.info("rounds with the two in one cycle, by tokens between and source: %s",
                  dict(exact))
    dut._log.info("normal picks against 0x63 while it held an abort, and its tokens behind "
                  "the second abort against other aborts: %s", dict(counts))
    dut._log.info("longest wait for a turn: %d cycles", watch.longest)
    for between in (0, 1, 2):
        for source in sources:
            check(exact[(between, source)] > 0,
                  f"{between} tokens between, source {source}: the second abort never reached "
                  f"the list in the cycle that the first was taken")
    check(counts["ahead"] > 0 and counts["behind"] > 0,
          f"too few picks against the aborts: {dict(counts)}")


@cocotb.test()
async def test_abort_at_take_read(dut):
    """An aborted read completes in the cycle that the aborted read ahead of it is taken."""
    await abort_at_take_case(dut, False, 85)


@cocotb.test()
async def test_abort_at_take_write(dut):
    """An aborted write completes in the cycle that the aborted write ahead of it is taken."""
    await abort_at_take_case(dut, True, 86)


# Both channels on shared IDs
SHARED_IDS = [0x50, 0x53, 0x5A, 0x5F, 0x05, 0xA5]
PLAIN_IDS = [0x51, 0x52, 0x5B, 0x15, 0x95, 0xE5]


def both_channels_round(env, rng):
    """Reads and writes on six shared IDs, each with a read and a write abort in one
    cycle, TX aborts on both channels and local completions around them. Six more IDs
    carry normal reads and writes only, so the pick has to choose."""
    rnd = Round(env)
    for axi_id in PLAIN_IDS:
        for _ in range(2):
            rnd.add(axi_id, False, rng.choice((1, 2)), True, SRC_LOCAL, ERR_DECODE, 0)
            rnd.add(axi_id, True, 1, True, SRC_LOCAL, ERR_DECODE, 0)
    base = len(rnd.requests) + 8 * len(SHARED_IDS) + 6
    pairs = []
    for n, axi_id in enumerate(SHARED_IDS):
        at = base + 3 * n + rng.randrange(3)
        rnd.add(axi_id, False, rng.choice((1, 2, 4)), False, SRC_MATCH, ERR_NONE,
                at - rng.randrange(12))
        rnd.add(axi_id, True, 1, False, SRC_MATCH, rng.choice((ERR_NONE, ERR_REMOTE_SLVERR)),
                at - rng.randrange(12))
        read = rnd.add(axi_id, False, rng.choice((1, 4)), False, SRC_LANE0,
                       prio_code(False, n), at)
        write = rnd.add(axi_id, True, 1, False, SRC_LANE1, prio_code(True, n), at)
        pairs.append((read, write))
        rnd.add(axi_id, False, 1, False, SRC_MATCH, ERR_NONE, at + rng.randrange(-2, 6))
        rnd.add(axi_id, True, 1, True, SRC_LOCAL, ERR_DEST_FAILED, at + rng.randrange(-2, 6))
        tx_write = bool(n % 2)
        rnd.add(axi_id, tx_write, 1 if tx_write else 2, False, SRC_TX_ABORT, ERR_NOT_SENT,
                at + rng.randrange(1, 8))
        rnd.add(axi_id, not tx_write, 1, True, SRC_LOCAL, ERR_UNSUPPORTED,
                at + rng.randrange(0, 8))
    return rnd, pairs


BOTH_CHANNEL_CASES = ("aborts on both channels in one cycle", "both lists see an abort on one ID",
                      "both take on one ID", "both take an aborted token on one ID",
                      "a stop on one channel meets the ID on the other")


def both_channel_hits(ports, rnd, pairs, hits):
    for read, write in pairs:
        if read.complete_cycle == write.complete_cycle:
            hits[BOTH_CHANNEL_CASES[0]] += 1
    reads, writes = ports.samples
    for cycle in range(rnd.first, rnd.last + 1):
        r = reads.get(cycle)
        w = writes.get(cycle)
        if r is None or w is None:
            continue
        if set(r.prio_ids) & set(w.prio_ids):
            hits[BOTH_CHANNEL_CASES[1]] += 1
        if r.take and w.take and r.taken.axi_id == w.taken.axi_id:
            hits[BOTH_CHANNEL_CASES[2]] += 1
            if r.taken_prio and w.taken_prio:
                hits[BOTH_CHANNEL_CASES[3]] += 1
        for stopper, other in ((r, w), (w, r)):
            if stopper.stop and stopper.stopped is not None:
                axi_id = stopper.stopped.axi_id
                if (axi_id in other.ready_ids or axi_id in other.prio_ids
                        or (other.take and other.taken.axi_id == axi_id)):
                    hits[BOTH_CHANNEL_CASES[4]] += 1


@cocotb.test()
async def test_both_channels_shared_ids(dut):
    """Reads and writes on the same IDs at once, with aborts on both channels."""
    env = RobEnv(dut, seed=87)
    await env.start()
    env.match_in_order = True
    env.match_with_last = True
    ports = ListPorts(env)
    watch = ReturnWatch(env, 400)
    hits = Counter()
    contests = Counter()

    # Free flow, random ready, and both channels stalled until every completion is in
    for index in range(24):
        phase = index % 3
        env.ready_fn = None
        env.p_rready, env.p_bready = (1.0, 1.0) if phase == 0 else (0.6, 0.5)
        rnd, pairs = both_channels_round(env, env.rng)
        ports.clear()
        if phase == 2:
            stall(env)
        rnd.submit()
        if phase == 2:
            await settle(env)
            opened = env.cycle
            env.ready_fn = lambda now: (True, now > opened + 3)
        await rnd.finish(2000)
        for order in rnd.check_picks(ports):
            contests["RB"[order.channel]] += sum(order.contested.values())
        both_channel_hits(ports, rnd, pairs, hits)
    env.ready_fn = None
    env.p_rready, env.p_bready = 1.0, 1.0

    dut._log.info("coincidences: %s", dict(hits))
    dut._log.info("picks between a normal and a priority token on R and B: %s", dict(contests))
    dut._log.info("longest wait for a turn: %d cycles", watch.longest)
    for name in BOTH_CHANNEL_CASES:
        check(hits[name] > 0, f"never reached: {name}")
    check(contests["R"] > 0 and contests["B"] > 0, f"too few contested picks: {dict(contests)}")
    await env.check_local_pool()


# Random rounds on chosen sets of IDs. Each round appends several tokens per ID,
# completes them from all five sources in random order and drains. The pick
# order is then checked from the list ports, and the priority bound from the
# completion and finish cycles at the ports.
CHANNEL_WATCHDOG = 64
# Normal responses that may still leave on a channel once a token served with
# priority has its turn: four IDs in the ready queue, the engine's token with its
# walk and park registers, the three R queue entries and the output register,
# and three for the cycles before the pick sees the token, after its completion
# or after the token ahead of it has left.
PRIORITY_AHEAD = 4 + 1 + 2 + 3 + 1 + 3
ROUND_DRAIN_LIMIT = 6000
LONG_STALL = 100
# Held reads must fit in the slots, or their own appends would wait for good
ROUND_SLOTS = NUM_SLOTS - 64
ROUND_LOCAL = NUM_LOCAL - 16
LOCAL_CODES = (ERR_UNSUPPORTED, ERR_DECODE, ERR_DEST_FAILED, ERR_TAGS_QUARANTINED)
REMOTE_CODES = (ERR_REMOTE_SLVERR, ERR_REMOTE_DECERR, ERR_REMOTE_TIMEOUT)


class BurstyReady:
    """One channel's ready in runs: random, open, long stalls and single-cycle pulses."""

    MODES = ("random", "pulse", "open", "stall")
    WEIGHTS = (35, 30, 20, 15)

    def __init__(self, rng):
        self.rng = rng
        self.mode = None
        self.left = 0
        self.gap = 0
        self.chance = 0.5

    def next(self):
        rng = self.rng
        if self.left <= 0:
            self.mode = rng.choices(self.MODES, self.WEIGHTS)[0]
            self.left = {"random": rng.randint(20, 120), "pulse": rng.randint(30, 120),
                         "open": rng.randint(10, 60),
                         "stall": rng.randint(LONG_STALL, 3 * LONG_STALL)}[self.mode]
            self.chance = rng.uniform(0.2, 0.9)
            self.gap = rng.randint(1, 10)
        self.left -= 1
        if self.mode == "random":
            return rng.random() < self.chance
        if self.mode == "pulse":
            if self.gap:
                self.gap -= 1
                return False
            self.gap = rng.randint(1, 10)
            return True
        return self.mode == "open"


class Backpressure:
    """R and B ready for the env, with a watchdog on each channel.

    A channel that keeps its ready high for CHANNEL_WATCHDOG cycles without taking
    anything, while the model holds a done token at the head of one of its IDs,
    is hung. Ready and the accepted beats are recorded for the coverage counts.
    """

    def __init__(self, env):
        self.env = env
        self.channels = (BurstyReady(env.rng), BurstyReady(env.rng))
        self.held = False
        self.first = None
        self.ready = ([], [])
        self.idle_run = [0, 0]
        self.low_run = [0, 0]
        self.long_stalls = [0, 0]

    def __call__(self, cycle):
        env = self.env
        if self.first is None:
            self.first = cycle
        accepted = (env.r_accept_cycles, env.b_accept_cycles)
        valid = (value_of(env.dut.rvalid), value_of(env.dut.bvalid))
        values = []
        for channel in (0, 1):
            record = self.ready[channel]
            if record and record[-1]:
                taken = accepted[channel] and accepted[channel][-1] == cycle - 1
                head = None if taken else self.done_head(channel)
                self.idle_run[channel] = 0 if head is None else self.idle_run[channel] + 1
                if self.idle_run[channel] > CHANNEL_WATCHDOG:
                    raise ModelError(
                        f"{'RB'[channel]} hung: token {head.token} on ID {head.axi_id} is done "
                        f"at the head and {CHANNEL_WATCHDOG} ready cycles took nothing")
            value = False if self.held else self.channels[channel].next()
            if value and self.low_run[channel] >= LONG_STALL and valid[channel]:
                self.long_stalls[channel] += 1
            self.low_run[channel] = 0 if value else self.low_run[channel] + 1
            record.append(value)
            values.append(value)
        return values[0], values[1]

    def done_head(self, channel):
        write = bool(channel)
        for (list_write, _), queue in self.env.model.lists.items():
            if list_write == write and queue and queue[0].code is not None:
                return queue[0]
        return None

    def pulses_taken(self, channel):
        """Beats taken on a ready that was high for that one cycle alone."""
        record = self.ready[channel]
        accepted = (self.env.r_accept_cycles, self.env.b_accept_cycles)[channel]
        count = 0
        for cycle in accepted:
            index = cycle - self.first
            if (0 < index < len(record) - 1 and not record[index - 1]
                    and not record[index + 1]):
                count += 1
        return count


def normal_request(rng, axi_id, write, room):
    if room["local"] and rng.random() < 0.25:
        room["local"] -= 1
        code = rng.choice(LOCAL_CODES)
        beats = 1 if write else rng.randint(1, 4)
        if code == ERR_UNSUPPORTED and not write and rng.random() < 0.3:
            beats = rng.randint(5, 16)
        return Request(axi_id, write, beats, True, SRC_LOCAL, code, None, beats - 1)
    code = ERR_NONE if rng.random() < 0.8 else rng.choice(REMOTE_CODES)
    beats = 1 if write else rng.choice((1, 1, 2, 4))
    return Request(axi_id, write, beats, False, SRC_MATCH, code, None)


def abort_request(rng, axi_id, write):
    beats = 1 if write else rng.choice((1, 2, 4))
    if rng.random() < 0.35:
        return Request(axi_id, write, beats, False, SRC_TX_ABORT, ERR_NOT_SENT, None)
    if write:
        code = rng.choice((ERR_WRITE_UNKNOWN, ERR_DEST_ABORT_WRITE_UNKNOWN, ERR_NOT_SENT))
        return Request(axi_id, True, 1, False, SRC_LANE1, code, None)
    code = rng.choice((ERR_READ_TIMEOUT, ERR_DEST_ABORT_READ, ERR_NOT_SENT))
    return Request(axi_id, False, beats, False, SRC_LANE0, code, None)


class RandomRound:
    """Busy IDs with long lists of normal tokens, and mixed IDs with aborts among theirs.

    A token either completes a few cycles after its append or is held and released
    at a tick after the last append. With a spread of zero every held token is
    released in one cycle, so each source completes one per cycle from then on.
    """

    def __init__(self, env, ids, id_count):
        rng = env.rng
        chosen = rng.sample(ids, id_count)
        busy = chosen[:rng.randint(1, min(3, len(chosen)))]
        room = {"local": ROUND_LOCAL}
        slots = ROUND_SLOTS
        per_id = []
        for axi_id in chosen:
            tokens = []
            count = rng.randint(8, 24) if axi_id in busy else rng.randint(2, 6)
            for _ in range(count):
                write = rng.random() < 0.4
                if axi_id not in busy and rng.random() < 0.35:
                    req = abort_request(rng, axi_id, write)
                else:
                    req = normal_request(rng, axi_id, write, room)
                if req.reserve:
                    if req.beats > slots:
                        continue
                    slots -= req.beats
                tokens.append(req)
            if tokens:
                per_id.append(tokens)

        # Appends interleave the IDs, each ID keeping its own order
        self.requests = []
        while per_id:
            tokens = rng.choice(per_id)
            self.requests.append(tokens.pop(0))
            if not tokens:
                per_id.remove(tokens)

        self.spread = rng.choice((0, 0, 3, 12, 40))
        early = rng.choice((0.0, 0.3, 0.7))
        self.ticks = defaultdict(list)
        for req in self.requests:
            if rng.random() < early:
                floor = {SRC_MATCH: MIN_DATA_DELAY, SRC_LOCAL: 0}.get(req.source, 1)
                req.delay = rng.randint(floor, 30)
            else:
                last = self.spread // 3 if req.axi_id in busy else self.spread
                self.ticks[rng.randint(0, last)].append(req)
        self.stall = rng.random() < 0.35

    async def run(self, env, pressure):
        pressure.held = self.stall
        for req in self.requests:
            env.submit(req)
        await step_until(env, lambda: not env.append_q, 2000, "appends of the round")
        for tick in range(self.spread + 1):
            for req in self.ticks.get(tick, []):
                env.release(req)
            await env.step()
        if self.stall:
            await env.run(env.rng.randint(0, 12))
            pressure.held = False
        await env.drain(ROUND_DRAIN_LIMIT)


class PriorityCheck:
    """The priority rule of the reorder buffer, from completion and finish cycles.

    An aborted token and every token ahead of it on its ID are served with
    priority. Such a token has its turn once it and the tokens ahead of it are
    done, the one ahead of it has left and an aborted token at or behind it has
    completed. From then until it leaves, at most PRIORITY_AHEAD normal tokens
    may leave on its channel. The ready queue is served before the walk, so each
    token of a priority ID takes its turn on its own. A token counts as normal
    only if no aborted token at or behind it had completed before it left.
    """

    def __init__(self):
        self.ahead = Counter()
        self.places = Counter()
        self.passed = Counter()
        self.together = Counter()

    def add_round(self, requests):
        lists = defaultdict(list)
        for req in requests:
            check(req.finish_cycle is not None, f"token {req.token} never returned")
            lists[(req.write, req.axi_id)].append(req)
        turn = {}
        boost = {}
        for queue in lists.values():
            queue.sort(key=lambda req: req.append_cycle)
            first_abort = math.inf
            for req in reversed(queue):
                if req.source in PRIO_SOURCES:
                    first_abort = min(first_abort, req.complete_cycle)
                boost[req] = first_abort
            latest = 0
            previous = None
            for req in queue:
                latest = max(latest, req.complete_cycle)
                turn[req] = max(latest, previous.finish_cycle if previous is not None else 0)
                previous = req

        # Completions in one cycle
        sources = defaultdict(set)
        for req in requests:
            sources[req.complete_cycle].add(req.source)
        for found in sources.values():
            prio = len(found & set(PRIO_SOURCES))
            if prio and len(found) - prio:
                self.together["priority with normal"] += 1
            if prio >= 2:
                self.together["two or more priority"] += 1
            if len(found) >= 4:
                self.together["four or more sources"] += 1

        violations = []
        for write in (False, True):
            mine = [req for req in requests if req.write == write]
            normal = [req for req in mine if boost[req] >= req.finish_cycle]
            finishes = sorted(req.finish_cycle for req in normal)
            for served in mine:
                if boost[served] >= served.finish_cycle:
                    continue
                start = max(turn[served], boost[served])
                ahead = (bisect.bisect_left(finishes, served.finish_cycle)
                         - bisect.bisect_right(finishes, start))
                self.ahead[ahead] += 1
                if ahead > PRIORITY_AHEAD:
                    violations.append(self.describe(ahead, served, start, normal))
                for other in normal:
                    if (other.axi_id != served.axi_id and turn[other] <= start
                            and other.finish_cycle > served.finish_cycle):
                        self.passed[(group_of(served.axi_id), group_of(other.axi_id))] += 1

                if served.source not in PRIO_SOURCES:
                    continue
                queue = lists[(write, served.axi_id)]
                waiting = [req for req in queue[:queue.index(served)]
                           if req.finish_cycle > served.complete_cycle]
                if not waiting:
                    place = "at the head"
                elif all(req.complete_cycle < served.complete_cycle for req in waiting):
                    place = "behind done tokens"
                else:
                    place = "behind pending tokens"
                self.places[("RB"[write], place)] += 1
        return violations

    @staticmethod
    def describe(ahead, served, start, normal):
        others = sorted((req for req in normal
                         if start < req.finish_cycle < served.finish_cycle),
                        key=lambda req: req.finish_cycle)
        listed = ", ".join(f"ID {req.axi_id} token {req.token} out at {req.finish_cycle}"
                           for req in others)
        kind = "aborted token" if served.source in PRIO_SOURCES else "token ahead of an abort"
        return (f"{'B' if served.write else 'R'}: {kind} {served.token} on ID {served.axi_id} "
                f"(source {served.source}) had its turn at cycle {start} and left at "
                f"{served.finish_cycle}, after {ahead} normal responses, above "
                f"{PRIORITY_AHEAD}: {listed}")


WALK_EVENTS = ("walk take", "walk take of the last abort", "stop on a done token",
               "stop on a token not done")


def walk_hits(ports, requests, first, last, hits):
    """Walk takes and stops of one round, from the list ports."""
    lists = defaultdict(list)
    for req in sorted(requests, key=lambda req: req.append_cycle):
        lists[(req.write, req.axi_id)].append(req)
    for channel in (0, 1):
        name = "RB"[channel]
        for cycle, sample in ports.window(channel, first, last):
            if sample.take and not sample.popped:
                hits[(name, "walk take")] += 1
                taken = sample.taken
                if taken is not None and taken.source in PRIO_SOURCES:
                    queue = lists[(taken.write, taken.axi_id)]
                    behind = queue[queue.index(taken) + 1:]
                    if not any(req.source in PRIO_SOURCES and req.complete_cycle <= cycle
                               for req in behind):
                        hits[(name, "walk take of the last abort")] += 1
            if sample.stop:
                hits[(name, "stop on a done token" if sample.stop_ready
                      else "stop on a token not done")] += 1


async def random_groups(dut, seed, ids, id_counts, cycles):
    env = RobEnv(dut, seed=seed)
    await env.start()
    pressure = Backpressure(env)
    env.ready_fn = pressure
    ports = ListPorts(env)
    rule = PriorityCheck()
    picks = Counter()
    walks = Counter()
    start = env.cycle
    rounds = 0
    tokens = 0
    failures = []
    while env.cycle - start < cycles:
        rnd = RandomRound(env, ids, env.rng.randint(*id_counts))
        ports.clear()
        first = env.cycle + 1
        await rnd.run(env, pressure)
        for channel in (0, 1):
            order = PickOrder(ports, channel, rnd.requests, first, env.cycle)
            picks["RB"[channel]] += sum(order.contested.values())
            order.check_priority()
        rounds += 1
        tokens += len(rnd.requests)
        failures += rule.add_round(rnd.requests)
        walk_hits(ports, rnd.requests, first, env.cycle, walks)
    env.ready_fn = None

    ahead = sorted(rule.ahead.items())
    dut._log.info("%d rounds, %d tokens in %d cycles", rounds, tokens, env.cycle - start)
    dut._log.info("normal responses out while a priority token had its turn: %s", dict(ahead))
    dut._log.info("aborted tokens by place at completion: %s", dict(rule.places))
    dut._log.info("picks between a normal and a priority token: %s", dict(picks))
    dut._log.info("walk events: %s", dict(sorted(walks.items())))
    dut._log.info("cycles of completions together: %s", dict(rule.together))
    passed = Counter()
    for (prio, other), count in rule.passed.items():
        passed["same group" if prio == other else "other group"] += count
    dut._log.info("ready normal tokens passed over by a priority token: %s", dict(passed))
    pulses = [pressure.pulses_taken(channel) for channel in (0, 1)]
    dut._log.info("beats taken on a single-cycle ready: R %d, B %d; long stalls with a "
                  "response shown: R %d, B %d", pulses[0], pulses[1],
                  pressure.long_stalls[0], pressure.long_stalls[1])
    for failure in failures[:4]:
        dut._log.error("%s", failure)
    if failures:
        raise ModelError(f"{len(failures)} priority tokens waited behind too many normal "
                         f"ones. {failures[0]}")

    for channel in "RB":
        for place in ("at the head", "behind done tokens"):
            check(rule.places[(channel, place)] > 0, f"no aborted token on {channel} {place}")
    for name in ("priority with normal", "two or more priority", "four or more sources"):
        check(rule.together[name] > 0, f"no cycle with {name} completions")
    for channel in "RB":
        for event in WALK_EVENTS:
            check(walks[(channel, event)] > 0, f"{channel}: no {event}")
    for channel in (0, 1):
        check(pulses[channel] > 0, f"no beat taken on a single-cycle {'RB'[channel]} ready")
        check(pressure.long_stalls[channel] > 0, f"no long {'RB'[channel]} stall with a "
              f"response shown")
    await env.check_local_pool()
    return rule


@cocotb.test()
async def test_random_group_one(dut):
    """Random rounds on IDs 0 to 15, all in one group of the pick."""
    rule = await random_groups(dut, 91, list(range(16)), (8, 16), 9000)
    check(rule.passed[(0, 0)] > 0, "no normal token of the group passed over")


@cocotb.test()
async def test_random_group_border(dut):
    """Random rounds on IDs 14 to 17, two in each of two neighbouring groups."""
    rule = await random_groups(dut, 92, [14, 15, 16, 17], (3, 4), 9000)
    check(rule.passed[(0, 1)] > 0 and rule.passed[(1, 0)] > 0,
          f"aborts did not pass over normal tokens of the other group both ways: "
          f"{dict(rule.passed)}")


@cocotb.test()
async def test_random_group_wrap(dut):
    """Random rounds on IDs 250 to 255 and 0, where the pick wraps from the top group."""
    rule = await random_groups(dut, 93, [250, 251, 252, 253, 254, 255, 0], (6, 7), 9000)
    check(rule.passed[(15, 0)] > 0 and rule.passed[(0, 15)] > 0,
          f"aborts did not pass over normal tokens across the wrap both ways: "
          f"{dict(rule.passed)}")


@cocotb.test()
async def test_random_group_all(dut):
    """Random rounds on IDs drawn from all 256."""
    rule = await random_groups(dut, 94, list(range(256)), (16, 40), 9000)
    groups = {prio for prio, other in rule.passed if prio != other}
    check(len(groups) >= 8, f"aborts passed over other groups from {len(groups)} groups only")
