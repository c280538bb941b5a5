"""Unit tests of atl_rob against the model in rob_model.py."""

import cocotb

from rob_env import (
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
    ERR_NONE,
    ERR_NOT_SENT,
    ERR_READ_TIMEOUT,
    ERR_REMOTE_SLVERR,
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
