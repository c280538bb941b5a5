"""Scenarios shared by the timeout, health and review tests."""

import cocotb

from atl_defs import NUM_TAGS, ErrCode
from atl_env import window_dest
from atl_fault_env import TIMEOUT_CODES
from atl_model import ALLOCATION_AFTER_HANDSHAKE
from atl_remote_node import Behavior

BACKGROUND_IDS = list(range(32, 48))
BACKGROUND_WINDOWS = list(range(8))
SILENT_IDS = list(range(8))
WALK_IDS = list(range(64, 80))


# Timeout window

def window_figures(env, requests, periods):
    """Worst ages per timeout period, as fractions of T, with the problems found."""
    figures = {}
    problems = []
    for request in requests:
        period = periods[request.tclass]
        earliest = (request.complete_cycle - request.accept_cycle) / period
        latest = (request.complete_cycle - request.aw_cycle) / period
        low, high = figures.get(period, (earliest, latest))
        figures[period] = (min(low, earliest), max(high, latest))
        expected = ErrCode.WRITE_UNKNOWN if request.write else ErrCode.READ_TIMEOUT
        if request.code != expected:
            problems.append(f"request {request.serial} ({'write' if request.write else 'read'} of "
                            f"{request.beats} beats) completed {ErrCode(request.code).name}, expected {expected.name}")
        # The window of T to 1.25T starts at allocation, at least 6 cycles
        # after the handshake. The upper end is kept from the AW handshake.
        if request.complete_cycle - request.accept_cycle < period + ALLOCATION_AFTER_HANDSHAKE or latest > 1.25:
            problems.append(f"request {request.serial} class {request.tclass} completed {earliest:.4f}T to "
                            f"{latest:.4f}T after issue ({request.complete_cycle - request.accept_cycle} cycles after the "
                            f"handshake, T = {period})")
    return figures, problems


async def timeout_pass(env, timebase_div, epoch_ticks, silent_windows, walk_window=None, silent_count=32,
                       background=True, long_reads=True):
    """Requests to silent destinations next to full-rate traffic, optionally with a failure walk.

    Returns the worst ages per period and the problems. The silent destinations'
    late responses are returned at the end, so every tag is free again.
    """
    cfg = env.model.cfg
    await env.set_timeouts(timebase_div, epoch_ticks)
    periods = [cfg.timeout_cycles(tclass) for tclass in range(4)]
    used_classes = {env.model.class_of_id[axi_id] for axi_id in SILENT_IDS}
    shortest = min(periods[tclass] for tclass in used_classes)
    longest = max(periods[tclass] for tclass in used_classes)
    silent_dests = [window_dest(window) for window in silent_windows]
    for dest in silent_dests:
        env.remote.behavior[dest] = Behavior(silent=True)
    for window in BACKGROUND_WINDOWS:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(40, 90))

    first_serial = env.model.serial
    start = env.cycle
    running = {"on": True}
    if background:
        cocotb.start_soon(env.stream(BACKGROUND_IDS, BACKGROUND_WINDOWS, lambda: not running["on"],
                                     write_share=0.3))

    # Silent requests of every length, a quarter of them 256 B reads
    for index in range(silent_count):
        axi_id = SILENT_IDS[index % len(SILENT_IDS)]
        window = silent_windows[index % len(silent_windows)]
        beats = 4 if (long_reads and index % 4 == 0) else 1 + (index * 7) % 4
        addr = env.address(window, beats)
        if index % 3 == 1:
            env.axi.write(axi_id, addr, beats - 1)
        else:
            env.axi.read(axi_id, addr, beats - 1)
        await env.cycles(4)

    # Failure walk over 256 B reads, timed to land on the first timeouts
    walk_dest = None
    if walk_window is not None:
        walk_dest = window_dest(walk_window)
        env.remote.behavior[walk_dest] = Behavior(silent=True)
        await env.until(start + shortest - 700)
        for index in range(64):
            env.axi.read(WALK_IDS[index % len(WALK_IDS)], env.address(walk_window, 4), 3)
        await env.until(start + shortest + 30)
        await env.force_fail(walk_dest)

    def silent_open():
        return any(request.dest in silent_dests or request.dest == walk_dest
                   for request in env.model.outstanding() if request.serial > first_serial)

    await env.wait_for(lambda: not silent_open(), longest + longest // 4 + 3000)
    running["on"] = False
    if silent_open():
        env.fail("requests to the silent or failed destinations never completed")

    silent = [request for request in env.model.history
              if request.serial > first_serial and request.dest in silent_dests]
    figures, problems = window_figures(env, silent, periods)
    if len(silent) != silent_count:
        problems.append(f"{len(silent)} of {silent_count} silent requests completed")

    # Late responses free the quarantined tags
    for index, dest in enumerate(silent_dests + ([walk_dest] if walk_dest is not None else [])):
        env.remote.release_held(dest, env.cycle + 5 + 40 * index, spacing=2)
    await env.cycles(10)
    await env.wait_for(lambda: env.remote.idle() and env.link.rx_idle(), 4000)
    await env.cycles(100)
    await env.wait_quiet(limit=5000)
    return figures, problems


def print_figures(figures, name="timeout_window"):
    lines = []
    for period in sorted(figures):
        low, high = figures[period]
        line = f"{name} T={period}: min {low:.4f}T max {high:.4f}T"
        print(line)
        lines.append(line)
    return lines


# Response against timeout on one tag

RACE_WINDOW = 1
RACE_ID = 5
RACE_START = 400
E_MIN = 105


async def race_once(env, write, beats, offset, session):
    """One request whose held response reaches the block `offset` cycles after its issue.

    Every run starts from reset at the same cycle, so the abort falls on the
    same cycle each time and only the response moves.
    """
    await env.reset()
    reset_cycle = env.cycle
    await env.wait_ready()
    dest = window_dest(RACE_WINDOW)
    await env.set_map(RACE_WINDOW, True, dest)
    await env.set_session(session)
    env.remote.behavior[dest] = Behavior(silent=True)
    if env.cycle >= reset_cycle + RACE_START:
        env.fail("bring-up took longer than the fixed issue point")
    await env.until(reset_cycle + RACE_START)

    addr = (RACE_WINDOW << 30) + 0x2000
    if write:
        env.axi.write(RACE_ID, addr, beats - 1)
    else:
        env.axi.read(RACE_ID, addr, beats - 1)
    if not await env.wait_for(lambda: env.remote.held.get(dest), 400):
        env.fail("race request was not sent")
        return None
    request = env.model.order[(write, RACE_ID)][-1]
    issue = request.accept_cycle
    env.remote.release_held(dest, issue + offset)
    await env.wait_for(lambda: request.completed and env.cycle > issue + offset + 40, 8000)
    await env.cycles(20)
    if not request.completed:
        env.fail(f"race request at offset {offset} never completed")
        return None

    claimed = await env.counter("CNT_RSP_CLAIMED")
    late = await env.counter("CNT_RSP_LATE")
    aborts = await env.counter("CNT_TIMEOUT_ABORT")
    dropped = [await env.counter(name) for name in ("CNT_RSP_STALE", "CNT_RSP_DUPLICATE", "CNT_RSP_MALFORMED")]
    free, held = await env.tag_count()
    log = await env.read_log()
    timed_out = request.code != ErrCode.NONE
    expected = {"claimed": 0 if timed_out else 1, "late": 1 if timed_out else 0, "aborts": 1 if timed_out else 0,
                "records": 1 if timed_out else 0}
    seen = {"claimed": claimed, "late": late, "aborts": aborts, "records": len(log)}
    where = f"{'write' if write else 'read'} of {beats} beats, response at issue + {offset}"
    env.expect(seen == expected, f"{where}: completed {ErrCode(request.code).name}, counters {seen}, "
               f"expected {expected}")
    env.expect(not any(dropped), f"{where}: stale, duplicate, malformed counters {dropped}")
    env.expect((free, held) == (NUM_TAGS, 0), f"{where}: TAG_COUNT {free} free, {held} quarantined after the "
               "late response")
    env.expect(not timed_out or request.code in TIMEOUT_CODES, f"{where}: completed {ErrCode(request.code).name}")
    env.check_errors()
    return "abort" if timed_out else "response"


async def race_scan(env, write, beats, label):
    """Bisects the response cycle to the point where the abort starts to win, then runs its neighbours."""
    period = 32 * E_MIN
    outcomes = {}
    sessions = iter(list(range(1, 16)) * 8)

    async def run(offset):
        if offset not in outcomes:
            outcomes[offset] = await race_once(env, write, beats, offset, next(sessions))
            env.log.info("%s: response at issue + %d -> %s", label, offset, outcomes[offset])
        return outcomes[offset]

    low, high = period - 10, 33 * E_MIN + 64 + 60
    assert await run(low) == "response", f"{label}: response {low} cycles after issue lost to the timeout"
    assert await run(high) == "abort", f"{label}: response {high} cycles after issue still claimed"
    while high - low > 1:
        middle = (low + high) // 2
        if await run(middle) == "response":
            low = middle
        else:
            high = middle
    for offset in range(high - 4, high + 4):
        await run(offset)

    near = {offset: outcomes[offset] for offset in range(high - 4, high + 4)}
    switched = [offset for offset in range(high - 3, high + 4) if near[offset] != near[offset - 1]]
    print(f"race {label}: last claim at issue + {low}, first abort at issue + {high}, "
          f"neighbourhood {near}")
    assert len(switched) == 1, f"{label}: outcome not monotonic around the timeout: {near}"
    env.check_findings()
    return low, high


# Tags and credit

async def quarantine_all(env, windows, ids=64):
    """Times out one read per tag on silent destinations, so every tag ends up quarantined."""
    for window in windows:
        env.remote.behavior[window_dest(window)] = Behavior(silent=True)
    first = env.model.serial
    for index in range(NUM_TAGS):
        window = windows[index % len(windows)]
        env.axi.read(index % ids, (window << 30) + 0x40 * (index // len(windows)), 0)
    period = env.model.cfg.timeout_cycles(0)
    await env.wait_for(env.quiet, 2 * period + 2000)
    timed_out = [request for request in env.model.history
                 if request.serial > first and request.code == ErrCode.READ_TIMEOUT]
    return first, timed_out


async def exhaust_vc0(env, window, axi_id=200, count=64):
    """Stops VC 0 credit returns and spends the block's credits on one-beat reads."""
    link = env.link
    full = await env.wait_for(lambda: link.tx_credits[0] == link.tx_depth[0] and not link.credit_pipe
                              and not link.tx_to_return[0], 2000)
    if not full:
        env.fail(f"VC 0 credits did not come back ({link.tx_credits[0]} held)")
    env.link.starve = [True, False]
    for index in range(min(count, link.tx_credits[0])):
        env.axi.read(axi_id, (window << 30) + 0x40 * index, 0)
    spent = await env.wait_for(lambda: env.link.tx_credits[0] == 0 and env.axi.ar.empty(), 2000)
    if not spent:
        env.fail(f"VC 0 credits not spent ({env.link.tx_credits[0]} left)")
    await env.cycles(10)
