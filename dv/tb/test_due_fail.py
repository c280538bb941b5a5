"""A request already due for timeout when its destination is forced FAILED."""

import os

import cocotb

from atl_defs import NUM_TAGS, DestState, ErrCode
from atl_env import window_dest
from atl_fault_env import FaultEnv
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

MEET_WINDOW = 1
MEET_ID = 5
MEET_OFFSET = 0x2000
MEET_START = 400
EARLY_FORCE = 600
AFTER_GAP = 100
BRACKET = 64
NEIGHBOURS = 4
LOG_SETTLE = 200

COUNTERS = ("CNT_RSP_CLAIMED", "CNT_RSP_LATE", "CNT_RSP_STALE", "CNT_RSP_DUPLICATE", "CNT_TIMEOUT_ABORT",
            "CNT_DEST_ABORT", "CNT_NOT_SENT", "CNT_LOCAL_DEST_FAILED", "CNT_DEST_SUSPECT", "CNT_DEST_FAILED")


def codes_of(write):
    if write:
        return ErrCode.WRITE_UNKNOWN, ErrCode.DEST_ABORT_WRITE_UNKNOWN
    return ErrCode.READ_TIMEOUT, ErrCode.DEST_ABORT_READ


async def read_counters(env):
    return {name: await env.counter(name) for name in COUNTERS}


async def meet_once(env, write, beats, force_at, session):
    """One request to a silent destination, forced FAILED `force_at` cycles after issue.

    With force_at None the force comes once the timeout has completed the
    request on AXI. Every run starts from reset and issues at the same cycle,
    so the timeout abort falls on the same cycle each time and only the force
    moves. Returns the code, the completion and force cycles relative to issue
    and the problems found.
    """
    timeout_code, walk_code = codes_of(write)
    await env.reset()
    reset_cycle = env.cycle
    await env.wait_ready()
    dest = window_dest(MEET_WINDOW)
    await env.set_map(MEET_WINDOW, True, dest)
    await env.set_session(session)
    env.remote.behavior[dest] = Behavior(silent=True)
    if env.cycle >= reset_cycle + MEET_START:
        env.fail("bring-up took longer than the fixed issue point")
    await env.until(reset_cycle + MEET_START)

    completed_before = env.axi.completed
    addr = (MEET_WINDOW << 30) + MEET_OFFSET
    if write:
        env.axi.write(MEET_ID, addr, beats - 1)
    else:
        env.axi.read(MEET_ID, addr, beats - 1)
    if not await env.wait_for(lambda: env.remote.held.get(dest), 400):
        env.fail("request to the silent destination was not sent")
        return None, None, None, []
    request = env.model.order[(write, MEET_ID)][-1]
    issue = request.accept_cycle

    if force_at is None:
        await env.wait_for(lambda: request.completed, 6000)
        await env.cycles(AFTER_GAP)
    else:
        await env.until(issue + force_at)
    force_cycle = await env.force_fail(dest)
    await env.wait_for(lambda: request.completed, 6000)
    if not request.completed:
        env.fail("request never completed")
        return None, None, force_cycle - issue, []
    await env.wait_walk(dest)
    await env.cycles(LOG_SETTLE)

    problems = []

    def check(holds, message):
        if not holds:
            problems.append(message)

    code = ErrCode(request.code)
    timed_out = code == timeout_code
    check(code in (timeout_code, walk_code), f"completed {code.name}, allowed {timeout_code.name} or {walk_code.name}")
    check(env.axi.completed - completed_before == 1,
          f"{env.axi.completed - completed_before} completions on AXI for one request")

    # Counters, health and log agree with the code returned
    counts = await read_counters(env)
    expected = {name: 0 for name in COUNTERS}
    expected["CNT_TIMEOUT_ABORT"] = int(timed_out)
    expected["CNT_DEST_ABORT"] = int(code == walk_code)
    expected["CNT_DEST_FAILED"] = 1
    wrong = {name: (counts[name], expected[name]) for name in COUNTERS if counts[name] != expected[name]}
    check(not wrong, f"counters (read, expected) {wrong}")

    state, strikes, walking = await env.dest_status(dest)
    check(state == DestState.FAILED and not walking, f"destination {state.name}, walk busy {walking}")
    check(strikes == int(timed_out), f"{strikes} strikes, expected {int(timed_out)}")

    records = await env.read_log()
    overflow = await env.read_reg("LOG_OVERFLOW")
    check(overflow == 0, f"LOG_OVERFLOW {overflow}")
    table = [record for record in records if record["code"] == timeout_code and record["tag"] == request.tag]
    others = [record for record in records if record not in table]
    check(len(table) == int(timed_out), f"{len(table)} timeout records for a request completed {code.name}: {records}")
    for record in table:
        check((record["gen"], record["id"], record["dest"], record["addr"])
              == (request.gen, MEET_ID, dest, request.offset), f"timeout record {record}")
    check(len(others) == 1 and others[0]["dest"] == dest, f"failure records {others}, expected one for {dest:#x}")

    # The late response releases the quarantined tag
    free, held = await env.tag_count()
    check((free, held) == (NUM_TAGS - 1, 1), f"TAG_COUNT {free} free, {held} quarantined before the late response")
    env.remote.release_held(dest, env.cycle + 4)
    await env.cycles(60)
    late = await env.counter("CNT_RSP_LATE")
    duplicate = await env.counter("CNT_RSP_DUPLICATE")
    check((late, duplicate) == (1, 0), f"late response counted as {late} late and {duplicate} duplicate")
    check(await env.settle_tags() is not None, "tag not freed by its late response")
    check(env.axi.completed - completed_before == 1, "a further completion after the late response")
    return code, request.complete_cycle - issue, force_cycle - issue, problems


async def due_fail_sweep(env, write, beats, label):
    """Force FAILED well before, across the meeting with the timeout abort, and after it."""
    timeout_code, walk_code = codes_of(write)
    outcomes = {}
    sessions = iter(list(range(1, 16)) * 8)

    async def run(force_at):
        if force_at not in outcomes:
            code, completion, forced, problems = await meet_once(env, write, beats, force_at, next(sessions))
            outcomes[force_at] = code
            # Scoreboard errors of one run are reported with its offset, and the next run starts clean
            problems = problems + env.errors
            env.errors.clear()
            where = "after the timeout" if force_at is None else f"force at issue + {forced}"
            env.log.info("%s: %s -> %s at issue + %s", label, where, code.name if code else "none", completion)
            for problem in problems:
                env.expect(False, f"{label}, {where}: {problem}")
            return code, completion, forced
        return outcomes[force_at], None, None

    # The model predicts the two ends
    code, timeout_done, _ = await run(None)
    env.expect(code == timeout_code, f"{label}: forced after the timeout, completed {code}")
    code, walk_done, forced = await run(EARLY_FORCE)
    env.expect(code == walk_code, f"{label}: forced at issue + {EARLY_FORCE}, completed {code}")
    if timeout_done is None or walk_done is None:
        env.check_findings()
        env.check_errors()
        return

    # Between them the force that meets the timeout abort, found by bisection
    centre = timeout_done - (walk_done - forced)
    low, high = centre - BRACKET, min(centre + BRACKET, timeout_done)
    while (await run(low))[0] != walk_code and low > EARLY_FORCE:
        low = max(EARLY_FORCE, low - 4 * BRACKET)
    env.expect((await run(high))[0] == timeout_code, f"{label}: forced at issue + {high}, still {walk_code.name}")
    while high - low > 1:
        middle = (low + high) // 2
        if (await run(middle))[0] == walk_code:
            low = middle
        else:
            high = middle
    for force_at in range(high - NEIGHBOURS, high + NEIGHBOURS):
        await run(force_at)

    near = {force_at: getattr(outcomes[force_at], "name", "none") for force_at in range(high - NEIGHBOURS, high + NEIGHBOURS)}
    print(f"due_fail {label}: timeout completes at issue + {timeout_done}, walk takes {walk_done - forced} "
          f"cycles, last {walk_code.name} at force + {low}, first {timeout_code.name} at + {high}, {near}")
    seen = set(near.values())
    env.expect(seen == {timeout_code.name, walk_code.name}, f"{label}: sweep saw only {seen}")
    env.check_findings()
    env.check_errors()


@cocotb.test()
async def test_due_fail_read(dut):
    """A 64 B read due for timeout meets the forced failure of its destination, before, on and after the abort."""
    env = FaultEnv(dut, seed=SEED + 700)
    await due_fail_sweep(env, write=False, beats=1, label="read 64 B")


@cocotb.test()
async def test_due_fail_write(dut):
    """A 128 B write due for timeout meets the forced failure of its destination, before, on and after the abort."""
    env = FaultEnv(dut, seed=SEED + 701)
    await due_fail_sweep(env, write=True, beats=2, label="write 128 B")
