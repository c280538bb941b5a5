"""Timeout window and destination failure targets of the requester build."""

import os

import cocotb

from atl_defs import EPOCHS_PER_TIMEOUT, NUM_TAGS, ErrCode
from atl_env import window_dest
from atl_fault_cases import E_MIN, print_figures, timeout_pass
from atl_fault_env import WALK_CODES, FaultEnv
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

FAIL_TARGET = 1500


def silent_classes(axi_id):
    return axi_id % 4 if axi_id < 8 else 0


@cocotb.test()
async def test_timeout_window(dut):
    """Silent requests complete between T and 1.25T at the smallest T and three larger ones (R5, R6, R14)."""
    env = FaultEnv(dut, seed=SEED + 40)
    await env.bring_up(windows=40, classes=silent_classes)
    await env.set_thresholds(15, 15)

    # The smallest T on class 0, with three other classes beside it
    settings = [
        (1, [105, 120, 140, 160]),
        (2, [105] * 4),
        (4, [105] * 4),
        (8, [105] * 4),
    ]
    all_figures = {}
    all_problems = []
    for number, (divider, ticks) in enumerate(settings):
        silent_windows = [16 + 4 * number + index for index in range(4)]
        figures, problems = await timeout_pass(env, divider, ticks, silent_windows, walk_window=36 + number)
        for period, (low, high) in figures.items():
            old = all_figures.get(period, (low, high))
            all_figures[period] = (min(old[0], low), max(old[1], high))
        all_problems += problems
        env.log.info("TIMEBASE_DIV %d, EPOCH_TICKS %s: %s", divider, ticks, figures)
        if env.errors:
            break

    print_figures(all_figures)
    for problem in all_problems[:20]:
        env.log.error(problem)
    await env.finish()
    env.check_findings()
    assert not all_problems, f"{len(all_problems)} timeout window problems, first: {all_problems[0]}"
    smallest = EPOCHS_PER_TIMEOUT * E_MIN
    assert smallest in all_figures and len(all_figures) >= 4, f"periods measured: {sorted(all_figures)}"


@cocotb.test()
async def test_fail_target(dut):
    """512 64 B reads and writes outstanding to one silent destination complete within 1,500 cycles of FORCE_FAIL."""
    env = FaultEnv(dut, seed=SEED + 41)
    await env.bring_up(windows=8)
    # A long timeout keeps every request outstanding until the command
    await env.set_timeouts(1, [420] * 4)
    failing = window_dest(2)
    env.remote.behavior[failing] = Behavior(silent=True)

    for index in range(NUM_TAGS):
        addr = (2 << 30) + 0x40 * index
        if index % 2:
            env.axi.write(index % 64, addr, 0)
        else:
            env.axi.read(index % 64, addr, 0)
    sent = await env.wait_for(lambda: len(env.remote.held.get(failing, [])) == NUM_TAGS, 4000)
    assert sent, f"only {len(env.remote.held.get(failing, []))} of {NUM_TAGS} requests reached the destination"
    free, _ = await env.tag_count()
    assert free == 0, f"{free} tags free with {NUM_TAGS} requests outstanding"

    victims = [request for request in env.model.outstanding() if request.dest == failing]
    assert len(victims) == NUM_TAGS, f"{len(victims)} requests outstanding to the destination"
    start = await env.force_fail(failing)
    await env.wait_for(lambda: all(request.completed for request in victims), 4 * FAIL_TARGET)
    worst = max((request.complete_cycle or env.cycle) - start for request in victims)
    print(f"fail_target: {worst}")
    env.log.info("fail_target: %d cycles for %d requests", worst, len(victims))
    env.check_errors()
    assert all(request.completed for request in victims), "requests to the failed destination never completed"
    wrong = [request for request in victims if request.code not in WALK_CODES]
    assert not wrong, f"{len(wrong)} aborted requests completed with other codes, first {ErrCode(wrong[0].code).name}"
    assert worst <= FAIL_TARGET, f"last abort completed {worst} cycles after FORCE_FAIL"

    # One log record for the failure, one walk abort per request
    records = await env.read_log()
    env.expect(len(records) == 1 and records[0]["dest"] == failing, f"error log after the failure: {records}")
    aborts = await env.counter("CNT_DEST_ABORT")
    env.expect(aborts == NUM_TAGS, f"CNT_DEST_ABORT reads {aborts}, {NUM_TAGS} requests were walk-aborted")
    failures = await env.counter("CNT_DEST_FAILED")
    env.expect(failures == 1, f"CNT_DEST_FAILED reads {failures}")
    env.expect((await env.int_status()) & env.reg("INT_DEST_FAILED"), "INT_STATUS.DEST_FAILED not set")
    _, held = await env.tag_count()
    env.expect(held == NUM_TAGS, f"{held} tags quarantined after the walk")

    # The drain answer gives every tag back
    await env.wait_walk(failing)
    env.remote.held.pop(failing, None)
    env.remote.marker_latency[failing] = 30
    assert await env.start_drain(failing), "START_DRAIN refused after the walk"
    await env.wait_drained(failing)
    env.remote.behavior[failing] = Behavior(latency=(20, 40))
    for index in range(32):
        env.axi.read(index, (2 << 30) + 0x40 * index, 0)
    await env.wait_quiet()
    settled = await env.settle_tags()
    env.expect(settled is not None, "tags not all free 2,000 cycles after the drain")
    await env.finish()
    env.check_findings()
