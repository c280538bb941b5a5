"""Top-level tests of the requester build."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from atl_defs import BURST_FIXED, BURST_INCR, BURST_WRAP, NUM_TAGS, ErrCode, Header, MsgType, RspStatus
from atl_env import Env, window_dest
from atl_link_model import Message
from atl_model import ALLOCATION_AFTER_HANDSHAKE, timeout_window
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

# Allocation to the first cycle on the TX port with nothing stalled
ALLOCATION_TO_PORT = 6


def randomize_latency(env, windows, low=10, high=300):
    for window in windows:
        first = env.rng.randint(low, high)
        env.remote.behavior[window_dest(window)] = Behavior(latency=(first, first + env.rng.randint(0, 60)))


async def random_traffic(env, count, ids, windows, rate=0.5, write_share=0.4, max_beats=4, queue_limit=6,
                         max_cycles=None):
    issued = 0
    start = env.cycle
    while issued < count and not env.errors:
        if max_cycles is not None and env.cycle - start >= max_cycles:
            break
        if env.rng.random() < rate and env.axi.ar.count() < queue_limit and env.axi.aw.count() < queue_limit:
            env.random_request(ids, windows, write_share, max_beats)
            issued += 1
        await RisingEdge(env.dut.clk)


@cocotb.test()
async def test_random_traffic(dut):
    """Reads and writes of 1 to 4 beats on many IDs and destinations with R and B backpressure."""
    env = Env(dut, seed=SEED)
    await env.bring_up()
    windows = list(range(16))
    randomize_latency(env, windows)
    env.axi.set_ready(0.7, env.rng)
    await random_traffic(env, 1500, list(range(24)), windows)
    await env.finish()


@cocotb.test()
async def test_same_id_streams(dut):
    """Few IDs, many requests each, so per-ID order is stressed across destinations with different latency."""
    env = Env(dut, seed=SEED + 11)
    await env.bring_up()
    windows = list(range(8))
    randomize_latency(env, windows, 5, 400)
    env.axi.set_ready(0.5, env.rng)
    await random_traffic(env, 800, [3, 200], windows, rate=0.8)
    await env.finish()


@cocotb.test()
async def test_local_completions(dut):
    """Unsupported, decode and exclusive requests complete locally and keep their place in ID order."""
    env = Env(dut, seed=SEED + 2)
    await env.bring_up(after_reset=check_reset_values)
    env.axi.set_ready(0.8, env.rng)
    axi = env.axi
    base = 1 << 30

    cases = [
        ("read size 32 B", lambda i: axi.read(i, base, 0, size=5)),
        ("write size 128 B", lambda i: axi.write(i, base, 0, size=7)),
        ("read FIXED", lambda i: axi.read(i, base, 1, burst=BURST_FIXED)),
        ("write WRAP", lambda i: axi.write(i, base, 3, burst=BURST_WRAP)),
        ("read unaligned", lambda i: axi.read(i, base + 0x20, 0)),
        ("write unaligned", lambda i: axi.write(i, base + 0x40 + 8, 0)),
        ("read 4 KB crossing", lambda i: axi.read(i, base + 0xFC0, 1)),
        ("write 4 KB crossing", lambda i: axi.write(i, base + 0xF80, 3)),
        ("read ARLEN 4", lambda i: axi.read(i, base, 4)),
        ("write AWLEN 4", lambda i: axi.write(i, base, 4)),
        ("write AWLEN 63", lambda i: axi.write(i, base, 63)),
        ("read ARLEN 63", lambda i: axi.read(i, base, 63)),
        ("read outside aperture", lambda i: axi.read(i, 1 << 40, 0)),
        ("write outside aperture", lambda i: axi.write(i, (1 << 40) + 0x1000, 1)),
        ("read invalid map entry", lambda i: axi.read(i, 100 << 30, 0)),
        ("write invalid map entry", lambda i: axi.write(i, (101 << 30) + 0x80, 0)),
        ("exclusive read", lambda i: axi.read(i, base + 0x100, 0, lock=1)),
        ("exclusive write", lambda i: axi.write(i, base + 0x140, 1, lock=1)),
    ]
    for index, (name, issue) in enumerate(cases):
        env.log.info("case %s", name)
        axi_id = 40 + (index % 3)
        axi.read(axi_id, base + 0x1000 * index, 0)
        issue(axi_id)
        axi.write(axi_id, base + 0x1000 * index + 0x200, 0)
        for _ in range(env.rng.randint(0, 30)):
            await RisingEdge(dut.clk)
    await env.finish()


@cocotb.test()
async def test_bad_responses(dut):
    """Stale, duplicate and malformed responses are dropped and counted, and the genuine ones still complete."""
    env = Env(dut, seed=SEED + 3)
    await env.bring_up()
    windows = list(range(8))
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(20, 120), duplicate=0.2, stale=0.2,
                                                              malformed=0.2)
    env.axi.set_ready(0.8, env.rng)
    await random_traffic(env, 500, list(range(8)), windows)

    # Responses under an old session and to tags never used
    await env.wait_quiet()
    for tag in (0, 5, 511):
        header = Header(mtype=MsgType.RD_RSP, tag=tag, gen=env.rng.randrange(16), session=env.session ^ 1,
                        src=window_dest(0), dst=0x15)
        env.remote.inject(Message(header, [(0, 0)], 1), env.cycle + 1)
    # An inbound request, which the requester build drops and counts
    inbound = Header(mtype=MsgType.RD_REQ, tag=3, gen=1, session=env.session, src=window_dest(1), dst=0x15)
    env.remote.inject(Message(inbound, [], 0), env.cycle + 1)
    await env.cycles(50)
    await env.finish()


@cocotb.test()
async def test_remote_errors(dut):
    """Remote SLVERR, DECERR and completer timeout statuses map to their codes and responses."""
    env = Env(dut, seed=SEED + 4)
    await env.bring_up()
    statuses = [RspStatus.SLVERR, RspStatus.DECERR, RspStatus.TIMEOUT]
    for window, status in enumerate(statuses):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(10, 40), status=status)
    env.axi.set_ready(0.9, env.rng)
    await random_traffic(env, 200, list(range(6)), [0, 1, 2, 3, 4])
    await env.finish()


@cocotb.test()
async def test_credit_starvation(dut):
    """No TX credit for a while with requests queued, then recovery; nothing is sent without credit."""
    env = Env(dut, seed=SEED + 5)
    await env.bring_up()
    windows = list(range(8))
    randomize_latency(env, windows, 10, 60)
    await random_traffic(env, 100, list(range(8)), windows, rate=0.3)

    # Writes stall once the W buffer is full, so stimulus stops after a fixed time
    env.link.starve = [True, True]
    await random_traffic(env, 150, list(range(8)), windows, rate=0.6, max_cycles=400)
    await env.cycles(1200)
    env.link.starve = [False, False]
    await random_traffic(env, 100, list(range(8)), windows, rate=0.3)

    # Slow credit return at the smallest depths the interface specification allows
    env.link.tx_depth = [6, 4]
    await env.reset()
    await env.wait_ready()
    await env.program_map()
    await env.set_session((env.session + 3) % 16)
    env.axi.set_ready(0.6, env.rng)
    await random_traffic(env, 300, list(range(8)), windows, rate=0.7)
    await env.finish()


@cocotb.test()
async def test_write_data_withheld(dut):
    """A 256 B write waits for its W data without holding back reads behind it."""
    env = Env(dut, seed=SEED + 6)
    await env.bring_up()
    env.remote.default = Behavior(latency=(30, 30))
    axi = env.axi

    axi.w.pause = True
    axi.write(7, (2 << 30) + 0x400, 3)
    await env.cycles(20)

    reads = 300
    start_beats = axi.r_beats
    injected = []
    env.link.rx_listeners.append(lambda message, cycle: injected.append(cycle))
    first = None
    for index in range(reads):
        axi.read(8 + index % 16, (3 << 30) + 0x40 * (index % 64), 0)
    while axi.r_beats - start_beats < reads and not env.errors:
        if first is None and axi.r_beats > start_beats:
            first = env.cycle
        if env.cycle > 20000:
            break
        await RisingEdge(dut.clk)
    span = env.cycle - (first or env.cycle)
    rate = (reads - 1) / span if span else 0.0
    accepted = axi.read_accept_cycles[-reads:]
    env.log.info("reads behind a withheld write: %d beats in %d cycles (%.3f per cycle), AR accepted over %d "
                 "cycles, responses sent over %d cycles", reads, span, rate, accepted[-1] - accepted[0] + 1,
                 injected[-1] - injected[0] + 1 if injected else 0)
    env.check_errors()
    assert axi.r_beats - start_beats == reads, "reads did not complete while W data was withheld"
    assert rate >= 0.95, f"reads ran at {rate:.3f} beats per cycle behind a withheld write"

    axi.w.pause = False
    await env.finish()


async def check_reset_values(env, counters=True):
    for name, value in env.regs.items():
        if not name.endswith("_RESET"):
            continue
        register = name[: -len("_RESET")]
        for candidate in [register] + [f"{register}{index}" for index in range(4)]:
            if candidate in env.regs:
                seen = await env.read_reg(candidate)
                if seen != value:
                    env.fail(f"{candidate} reads {seen:#x} after reset, expected {value:#x}")
    for name in env.regs if counters else []:
        if name.startswith("CNT_") and name not in ("CNT_CLEAR", "CNT_BASE", "CNT_NUM"):
            seen = await env.read_reg(name)
            if seen:
                env.fail(f"{name} reads {seen} after reset")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with responses in flight, accesses in the first cycle after reset, old responses dropped as stale."""
    env = Env(dut, seed=SEED + 7)
    await env.bring_up(session=5)
    windows = [0, 1]
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(150, 250))
    await random_traffic(env, 120, list(range(4)), windows, rate=0.6)
    await env.cycles(60)
    in_flight = len(env.remote.schedule)
    env.log.info("reset with %d responses scheduled", in_flight)

    await env.enter_reset()
    await env.cycles(3)
    env.model.reset(env.cycle)
    env.model.cfg.session_valid = False
    env.axi.reset_state()
    env.model.reset_counters()
    # First cycle after reset: the map is invalid again, so this read completes with DECODE
    env.axi.read(2, 0x2000, 0)
    await env.release_reset()
    await RisingEdge(dut.clk)
    identity = await env.read_reg("ID")
    assert identity == env.regs["ID_VALUE"], f"ID reads {identity:#x} in the first access after reset"
    await check_reset_values(env, counters=False)
    await env.wait_ready()

    # Same destinations and tags again; these wait for the session while old responses arrive
    await env.program_map()
    for index in range(8):
        env.axi.read(index % 4, 0x2000 + 0x40 * index, 0)
    await env.cycles(300)
    await env.set_session(9)
    await random_traffic(env, 100, list(range(4)), windows, rate=0.4)
    await env.finish()
    assert in_flight > 0, "no response was in flight at the reset"
    assert env.model.counters["rsp_stale"].low > 0, "no response from before the reset reached the block"


@cocotb.test()
async def test_reset_with_credits(dut):
    """Reset while credits are outstanding both ways; no RX overflow and full rate afterwards."""
    env = Env(dut, seed=SEED + 8)
    await env.bring_up()
    windows = list(range(4))
    randomize_latency(env, windows, 5, 20)
    env.link.starve = [True, False]
    await random_traffic(env, 60, list(range(8)), windows, rate=0.9, max_cycles=200)
    env.link.starve = [False, False]
    await env.cycles(30)
    await env.reset()
    await env.wait_ready()
    await env.program_map()
    await env.set_session((env.session + 1) % 16)

    env.remote.default = Behavior(latency=(40, 40))
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(40, 40))
    start = env.cycle
    count = 2000
    for index in range(count):
        env.axi.read(index % 32, ((index % 4) << 30) + 0x40 * (index % 512), 0)
    while env.axi.r_beats < count and env.cycle - start < 20000 and not env.errors:
        await RisingEdge(dut.clk)
    span = env.cycle - start
    env.log.info("after reset: %d reads in %d cycles", count, span)
    env.check_errors()
    assert env.axi.r_beats >= count and count / span >= 0.9, f"{env.axi.r_beats} reads in {span} cycles after reset"
    await env.finish()


@cocotb.test()
async def test_timeout_silent_destination(dut):
    """No response: error between T and 1.25T, WRITE_UNKNOWN for writes, late responses release quarantine."""
    env = Env(dut, seed=SEED + 9)
    await env.bring_up(classes=lambda axi_id: axi_id % 4)
    await env.set_timeouts(1, [105, 140, 210, 420])
    await env.set_thresholds(15, 15)
    silent = window_dest(5)
    env.remote.behavior[silent] = Behavior(silent=True)
    env.remote.default = Behavior(latency=(10, 40))
    first_beat = {}
    env.link.tx_listeners.append(
        lambda message, cycle: first_beat.setdefault((message.header.tag, message.header.gen), message.sop_cycle))

    for index in range(12):
        axi_id = index % 8
        if index % 2:
            env.axi.write(axi_id, (5 << 30) + 0x1000 * index, index % 4)
        else:
            env.axi.read(axi_id, (5 << 30) + 0x1000 * index, index % 4)
        env.random_request(list(range(8)), [0, 1, 2])
        await env.cycles(7)
    await env.wait_quiet(limit=30000)
    env.check_errors()

    late = 0
    for request in env.model.history:
        if request.dest != silent:
            continue
        low, high = timeout_window(env.model.cfg, request.tclass)
        expected = ErrCode.WRITE_UNKNOWN if request.write else ErrCode.READ_TIMEOUT
        if request.code != expected:
            env.fail(f"silent request {request.serial} completed with {request.code}")

        # The window runs from allocation, which is at least 6 cycles after the
        # handshake and at least 6 before the first beat at the TX port
        # (interface specification, section When a request is judged)
        sent = first_beat.get((request.tag, request.gen))
        earliest = request.issue_cycle + ALLOCATION_AFTER_HANDSHAKE + low
        latest = None if sent is None else sent - ALLOCATION_TO_PORT + high
        if latest is None or not earliest <= request.complete_cycle <= latest:
            env.fail(f"request {request.serial} class {request.tclass} taken in {request.issue_cycle}, "
                     f"first beat sent in {sent}, completed in {request.complete_cycle}, "
                     f"expected {earliest} to {latest}")
        else:
            env.log.info("request %d class %d completed %d cycles after the earliest and %d before the latest",
                         request.serial, request.tclass, request.complete_cycle - earliest,
                         latest - request.complete_cycle)
        late += 1
    assert late == 12, f"{late} requests to the silent destination completed"

    # The late responses release every quarantined tag
    env.remote.release_held(silent, env.cycle + 5, spacing=3)
    await env.cycles(200)
    await env.finish()


@cocotb.test()
async def test_tags_quarantined(dut):
    """All 512 tags quarantined: new link requests complete at once with TAGS_QUARANTINED."""
    env = Env(dut, seed=SEED + 10)
    # Spread over 48 destinations so that none collects FAIL_THRESHOLD strikes
    windows = list(range(48))
    await env.bring_up(windows=len(windows))
    await env.set_thresholds(15, 15)
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(silent=True)
    for index in range(NUM_TAGS):
        env.axi.read(index % 64, ((index % 48) << 30) + 0x40 * (index // 48), 0)
    await env.wait_quiet(limit=20000)
    env.check_errors()
    assert env.model.quarantined_count() == NUM_TAGS, f"{env.model.quarantined_count()} tags quarantined"
    for index in range(8):
        env.axi.read(index, (1 << 30) + 0x8000, 0)
    await env.wait_quiet(limit=2000)
    for window in windows:
        env.remote.release_held(window_dest(window), env.cycle + 5 + window * 12, spacing=1)
    await env.cycles(2000)
    await env.finish()


HCMD_FORCE_FAIL = 0
HCMD_START_DRAIN = 1


@cocotb.test()
async def test_dest_fail_and_drain(dut):
    """Forced failure with requests outstanding and queued behind credit, then a drain that re-admits."""
    env = Env(dut, seed=SEED + 12)
    await env.bring_up()
    await env.set_thresholds(15, 15)
    failing = window_dest(3)
    env.remote.default = Behavior(latency=(10, 50))
    env.remote.behavior[failing] = Behavior(silent=True)

    for index in range(48):
        window = 3 if index % 2 == 0 else env.rng.choice([0, 1, 2])
        beats = 1 + index % 4
        if index % 3 == 0:
            env.axi.write(index % 8, (window << 30) + 0x1000 * index, beats - 1)
        else:
            env.axi.read(index % 8, (window << 30) + 0x1000 * index, beats - 1)
        await env.cycles(3)
    await env.cycles(200)

    # Requests that wait for credit when the failure hits
    env.link.starve = [True, False]
    for index in range(16):
        env.axi.read(16 + index % 4, (3 << 30) + 0x80000 + 0x40 * index, 0)
    await env.cycles(200)

    start = env.cycle
    assert await env.dest_command(failing, HCMD_FORCE_FAIL), "force fail refused"
    env.model.force_fail(failing, start)
    env.link.starve = [False, False]
    for _ in range(3000):
        if not [request for request in env.model.outstanding() if request.dest == failing]:
            break
        await RisingEdge(dut.clk)
    took = env.cycle - start
    env.log.info("failed destination's requests completed %d cycles after the command", took)
    env.check_errors()
    assert took <= 1500, f"aborts took {took} cycles"

    # New requests to the failed destination complete at once
    for index in range(4):
        env.axi.read(30, (3 << 30) + 0x40 * index, 0)
    await env.wait_quiet()

    for _ in range(100):
        state, _, walking = await env.dest_status(failing)
        if not walking:
            break
    assert state == 2, f"destination state {state} after force fail"

    # The destination lost its responses; the drain answer releases the quarantined tags
    env.remote.held.pop(failing, None)
    env.remote.behavior[failing] = Behavior(latency=(20, 20))
    assert await env.dest_command(failing, HCMD_START_DRAIN), "drain refused"
    env.model.set_dest_state(failing, 3, env.cycle)
    for _ in range(400):
        state, _, _ = await env.dest_status(failing)
        if state == 0:
            break
    assert state == 0, f"destination state {state} after drain"
    env.model.drain_done(failing, env.cycle)

    await random_traffic(env, 200, list(range(8)), [0, 1, 2, 3])
    await env.finish()


@cocotb.test()
async def test_response_near_timeout(dut):
    """Responses spread around their own timeout: each request completes once, either way, and no tag is lost."""
    env = Env(dut, seed=SEED + 13)
    await env.bring_up()
    await env.set_thresholds(15, 15)
    period = env.model.cfg.timeout_cycles(0)
    windows = list(range(16))
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(period - 60, period + period // 4))
    env.axi.set_ready(1.0, env.rng)
    for index in range(64):
        env.random_request(list(range(16)), windows, write_share=0.5, max_beats=2)
        await env.cycles(env.rng.randint(1, 9))
    await env.wait_quiet(limit=3 * period)
    await env.cycles(period // 2)
    await env.finish()
