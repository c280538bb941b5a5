"""Error log under a burst of timeouts, and drain answers that are dropped."""

import os

import cocotb

from atl_defs import DestState, ErrCode
from atl_env import window_dest
from atl_fault_cases import exhaust_vc0
from atl_fault_env import FaultEnv
from atl_link_model import Message
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

LOG_DEPTH = 8
BURST_EPOCH_TICKS = 420
SWEEP_PASS = 64
BURST_IDS = list(range(10, 20))
SILENT_WINDOWS = (5, 9)
BUSY_WINDOWS = (0, 1, 2, 3)
BUSY_IDS = list(range(64, 96))
DROPPED_NOTE = "dropped drain answer"


def burst_address(index):
    window = SILENT_WINDOWS[index % len(SILENT_WINDOWS)]
    return (window << 30) + 0x1000 * index + 0x40 * (index % 8)


async def timeout_burst(env, kinds):
    """Ten requests, one per ID, to silent destinations while reads stream to the others.

    The burst goes out back to back, so every request is allocated within a
    few cycles. With a long class 0 epoch they nearly always share it, fall
    due in the same sweep pass and abort one per cycle on each lane, while
    the stream keeps a response beat on VC 1 in nearly every cycle.
    """
    await env.bring_up(windows=10)
    await env.set_thresholds(15, 15)
    await env.set_timeouts(1, [BURST_EPOCH_TICKS, 105, 105, 105])
    await env.write_reg("INT_ENABLE", env.reg("INT_ALL"))
    for window in SILENT_WINDOWS:
        env.remote.behavior[window_dest(window)] = Behavior(silent=True)
    for window in BUSY_WINDOWS:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(30, 60))

    first = env.model.serial
    for index, kind in enumerate(kinds):
        if kind == "W":
            env.axi.write(BURST_IDS[index], burst_address(index), 0)
        else:
            env.axi.read(BURST_IDS[index], burst_address(index), 0)
    issued = env.cycle
    await env.wait_for(lambda: env.model.serial - first == len(kinds), 200)
    accepted = [request for queue in env.model.order.values() for request in queue if request.serial > first]
    span = max(request.accept_cycle for request in accepted) - min(request.accept_cycle for request in accepted)
    env.log.info("burst of %d accepted within %d cycles", len(kinds), span)

    # Responses flow on VC 1 from shortly before the first abort until the last
    timeout = env.model.cfg.timeout_cycles(0)
    await env.until(issued + timeout - 200)
    burst_done = {"value": False}
    streaming = cocotb.start_soon(env.stream(BUSY_IDS, list(BUSY_WINDOWS), lambda: burst_done["value"],
                                             write_share=0.1))
    responses_before = env.link.rx_beats[1]
    stream_start = env.cycle
    await env.wait_for(lambda: all(request.completed for request in accepted), 2 * timeout)
    burst_done["value"] = True
    await streaming
    rate = (env.link.rx_beats[1] - responses_before) / max(1, env.cycle - stream_start)
    env.log.info("VC 1 beats per cycle while the burst timed out: %.2f", rate)
    await env.wait_quiet()

    requests = sorted(accepted, key=lambda request: request.serial)
    ends = [request.complete_cycle for request in requests]
    env.log.info("burst completed over %d cycles: %s", max(ends) - min(ends),
                 ", ".join(f"tag {request.tag} {request.accept_cycle}->{request.complete_cycle}" for request in requests))
    env.expect(max(ends) - min(ends) <= SWEEP_PASS + len(requests),
               f"the burst spread over {max(ends) - min(ends)} cycles, so it crossed an epoch boundary")
    for request in requests:
        wanted = ErrCode.WRITE_UNKNOWN if request.write else ErrCode.READ_TIMEOUT
        env.expect(request.code == wanted,
                   f"request id {request.axi_id} completed {ErrCode(request.code).name}, expected {wanted.name}")
    env.expect(rate >= 0.8, f"only {rate:.2f} response beats per cycle while the burst timed out")
    return requests


def check_records(env, records, requests):
    """The log holds the oldest records in order of abort.

    The specification does not order aborts that fall due together, so the
    order comes from the completions. With every request alone on its ID and
    R and B always ready, each error completes in the order of its abort on
    its own channel. R and B may return in either order, so the records must
    be a merge of the oldest reads in R order and the oldest writes in B order.
    """
    lanes = {
        write: sorted([request for request in requests if request.write == write],
                      key=lambda request: request.complete_cycle)
        for write in (False, True)
    }
    taken = {False: 0, True: 0}
    for position, record in enumerate(records):
        match = None
        for write in (False, True):
            if taken[write] < len(lanes[write]):
                request = lanes[write][taken[write]]
                if record["tag"] == request.tag and record["gen"] == request.gen:
                    match = request
        if match is None:
            heads = [lanes[write][taken[write]] for write in (False, True) if taken[write] < len(lanes[write])]
            env.expect(False, f"record {position} is tag {record['tag']} gen {record['gen']}, expected one of "
                              + ", ".join(f"tag {request.tag} gen {request.gen}" for request in heads))
            return
        taken[match.write] += 1
        code = ErrCode.WRITE_UNKNOWN if match.write else ErrCode.READ_TIMEOUT
        env.expect(record["code"] == code,
                   f"record {position} (tag {match.tag}) has code {record['code']}, expected {int(code)}")
        env.expect(record["dest"] == match.dest,
                   f"record {position} (tag {match.tag}) has destination {record['dest']:#x}, expected {match.dest:#x}")
        env.expect(record["addr"] == match.offset,
                   f"record {position} (tag {match.tag}) has address {record['addr']:#x}, expected {match.offset:#x}")
        env.expect(record["id"] == match.axi_id,
                   f"record {position} (tag {match.tag}) has ID {record['id']}, expected {match.axi_id}")


async def check_burst_log(env, requests):
    await env.cycles(20)
    count = (await env.read_reg("LOG_STATUS")) & env.reg("LOG_STATUS_COUNT_MASK")
    overflow = await env.read_reg("LOG_OVERFLOW")
    expected_overflow = len(requests) - LOG_DEPTH
    env.expect(count == LOG_DEPTH, f"LOG_STATUS {count} after {len(requests)} timeouts, expected {LOG_DEPTH}")
    env.expect(overflow == expected_overflow, f"LOG_OVERFLOW {overflow}, expected {expected_overflow}")
    aborts = await env.counter("CNT_TIMEOUT_ABORT")
    env.expect(aborts == len(requests), f"CNT_TIMEOUT_ABORT {aborts} after {len(requests)} timeouts")
    status = await env.int_status()
    env.expect(status & env.reg("INT_LOG_OVERFLOW"), f"INT_STATUS {status:#x} without LOG_OVERFLOW")
    env.expect(status & env.reg("INT_LOG_NOT_EMPTY"), f"INT_STATUS {status:#x} without LOG_NOT_EMPTY")

    records = await env.read_log()
    check_records(env, records, requests)

    # Empty log reads zero and a pop changes nothing
    await env.write_reg("LOG_POP", 1)
    for name in ("LOG_STATUS", "LOG_INFO", "LOG_DEST", "LOG_ADDR_LO", "LOG_ADDR_HI"):
        value = await env.read_reg(name)
        env.expect(value == 0, f"{name} reads {value:#x} with the log empty")
    status = await env.int_status()
    env.expect(not status & env.reg("INT_LOG_NOT_EMPTY"), f"INT_STATUS {status:#x} keeps LOG_NOT_EMPTY")
    after = await env.read_reg("LOG_OVERFLOW")
    env.expect(after == overflow, f"LOG_OVERFLOW went from {overflow} to {after} over the pops")


async def release_burst(env):
    for window in SILENT_WINDOWS:
        env.remote.release_held(window_dest(window), env.cycle + 4, spacing=2)
    await env.cycles(100)
    await env.finish(check_counters=False)


@cocotb.test()
async def test_log_burst_reads(dut):
    """Ten reads time out on consecutive cycles; the log keeps the eight oldest and counts two drops."""
    env = FaultEnv(dut, seed=SEED + 400)
    requests = await timeout_burst(env, "R" * 10)
    await check_burst_log(env, requests)
    await release_burst(env)
    env.check_findings()


@cocotb.test()
async def test_log_burst_mixed(dut):
    """Reads and writes time out together, so both abort lanes write records in the same cycles."""
    env = FaultEnv(dut, seed=SEED + 401)
    requests = await timeout_burst(env, "RW" * 5)
    await check_burst_log(env, requests)
    await release_burst(env)
    env.check_findings()


class DrainEnv(FaultEnv):
    """Keeps answers that the block must drop away from the model's drain state."""

    def on_link_receive(self, message, cycle):
        if message.note == DROPPED_NOTE:
            return
        super().on_link_receive(message, cycle)


async def quarantine_on(env, window, count=6):
    dest = window_dest(window)
    env.remote.behavior[dest] = Behavior(silent=True)
    for index in range(count):
        env.axi.read(30 + index, (window << 30) + 0x1000 * index, 0)
    await env.wait_for(lambda: len(env.remote.held.get(dest, [])) == count, 1000)
    await env.force_fail(dest)
    await env.wait_for(env.quiet, 2000)
    await env.wait_walk(dest)
    _, held = await env.tag_count()
    env.expect(held >= count, f"{held} tags quarantined after failing {dest:#x} with {count} outstanding")
    return dest


async def held_marker(env, dest, limit=2000):
    await env.wait_for(lambda: env.remote.held_answers.get(dest), limit)
    answers = env.remote.held_answers.get(dest)
    if not env.expect(bool(answers), f"no drain marker reached {dest:#x}"):
        return None
    return answers[0]


async def dropped_count(env):
    return await env.read_reg("CNT_DRAIN_DROPPED")


def require_dropped_counter(env):
    offset = env.regs.get("CNT_DRAIN_DROPPED")
    env.expect(offset == 0x14C, f"CNT_DRAIN_DROPPED is {offset} in the register header, expected 0x14C")
    env.check_findings()


@cocotb.test()
async def test_drain_answer_dropped_count(dut):
    """Answers with no matching drain, a second answer and one after its drain timed out are counted, a correct one is not."""
    env = DrainEnv(dut, seed=SEED + 402)
    require_dropped_counter(env)
    await env.bring_up(windows=4)
    await env.set_thresholds(15, 15)
    env.expect(await dropped_count(env) == 0, "CNT_DRAIN_DROPPED not 0 after reset")

    # An answer whose marker matches no drain in flight
    dest = await quarantine_on(env, 1)
    _, held_before = await env.tag_count()
    env.remote.marker_latency[dest] = None
    env.expect(await env.start_drain(dest), "START_DRAIN refused")
    answer = await held_marker(env, dest)
    if answer is None:
        env.check_findings()
    wrong = answer.header.with_fields(marker=(answer.header.marker + 1) % 4)
    env.remote.inject(Message(wrong, [(0, 0)], 1, note=DROPPED_NOTE), env.cycle + 2)
    await env.cycles(60)
    env.expect(await dropped_count(env) == 1, "answer with a wrong marker number not counted")
    state, _, _ = await env.dest_status(dest)
    env.expect(state == DestState.DRAINING, f"{state.name} after an answer with a wrong marker number")
    _, held = await env.tag_count()
    env.expect(held == held_before, f"{held} quarantined after a wrong answer, {held_before} before")

    # The right answer finishes the drain and is not counted, and a copy of it is
    env.remote.release_answers(dest, env.cycle + 2)
    copy = Message(answer.header, [(0, 0)], 1, note=DROPPED_NOTE)
    env.remote.inject(copy, env.cycle + 6)
    await env.wait_drained(dest)
    env.expect(await env.settle_tags() is not None, "tags not all free after the drain")
    env.expect(await env.counter("CNT_DRAIN_DONE") == 1, "CNT_DRAIN_DONE after the answered drain")
    env.expect(await dropped_count(env) == 2, "the correct answer and its copy were not counted as 0 and 1")

    # An answer that comes after its drain timed out
    await env.write_reg("DRAIN_TIMEOUT", 600)
    dest = await quarantine_on(env, 2)
    _, held_before = await env.tag_count()
    env.remote.marker_latency[dest] = None
    env.expect(await env.start_drain(dest), "second START_DRAIN refused")
    answer = await held_marker(env, dest)
    seen = await env.wait_state(dest, DestState.FAILED, 3000)
    env.model.set_dest_state(dest, DestState.FAILED, env.cycle)
    env.expect(seen is not None, "drain never timed out")
    env.expect(await env.counter("CNT_DRAIN_TIMEOUT") == 1, "CNT_DRAIN_TIMEOUT after the timeout")
    if answer is not None:
        env.remote.held_answers.pop(dest, None)
        answer.note = DROPPED_NOTE
        env.remote.inject(answer, env.cycle + 2)
    await env.cycles(60)
    env.expect(await dropped_count(env) == 3, "answer to a timed-out drain not counted")
    state, _, _ = await env.dest_status(dest)
    env.expect(state == DestState.FAILED, f"{state.name} after the answer to a timed-out drain")
    _, held = await env.tag_count()
    env.expect(held == held_before, f"{held} quarantined after a late drain answer, {held_before} before")

    # CNT_CLEAR clears it
    await env.write_reg("CNT_CLEAR", 1)
    env.expect(await dropped_count(env) == 0, "CNT_DRAIN_DROPPED not cleared by CNT_CLEAR")

    # A drain that is answered in time leaves the count at zero
    env.remote.marker_latency[dest] = 20
    env.expect(await env.start_drain(dest), "third START_DRAIN refused")
    await env.wait_drained(dest)
    env.expect(await env.settle_tags() is not None, "tags not all free after the last drain")
    env.expect(await dropped_count(env) == 0, "an answered drain was counted as dropped")
    await env.finish(check_counters=False)
    env.check_findings()


@cocotb.test()
async def test_drain_answer_wrong_source_or_session(dut):
    """Answers from another node or with another session are dropped, counted, and leave the drain waiting."""
    env = DrainEnv(dut, seed=SEED + 403)
    require_dropped_counter(env)
    await env.bring_up(windows=4, session=3)
    await env.set_thresholds(15, 15)
    dest = await quarantine_on(env, 1)
    _, held_before = await env.tag_count()
    env.remote.marker_latency[dest] = None
    env.expect(await env.start_drain(dest), "START_DRAIN refused")
    answer = await held_marker(env, dest)
    if answer is None:
        env.check_findings()
    wrong = (answer.header.with_fields(src=window_dest(2)),
             answer.header.with_fields(session=(answer.header.session + 1) % 16))
    for count, changed in enumerate(wrong, 1):
        env.remote.inject(Message(changed, [(0, 0)], 1, note=DROPPED_NOTE), env.cycle + 2)
        await env.cycles(60)
        env.expect(await dropped_count(env) == count, f"{count} wrong answers, CNT_DRAIN_DROPPED reads otherwise")
        state, _, _ = await env.dest_status(dest)
        env.expect(state == DestState.DRAINING, f"{state.name} after a drain answer from {changed.src:#x} "
                                                f"with session {changed.session}")
        _, held = await env.tag_count()
        env.expect(held == held_before, f"{held} quarantined after a wrong answer, {held_before} before")
    env.remote.release_answers(dest, env.cycle + 2)
    await env.wait_drained(dest)
    env.expect(await env.settle_tags() is not None, "tags not all free after the drain")
    env.expect(await dropped_count(env) == len(wrong), "the right answer was counted as dropped")
    await env.finish(check_counters=False)
    env.check_findings()


RACE_WINDOW = 3
RACE_DRAIN_TIMEOUT = 600
RACE_START = 400


async def drain_race_once(env, offset, session):
    """One drain whose answer reaches the block `offset` cycles after its marker left.

    Every run starts from reset and sends START_DRAIN at the same cycle, so the
    drain times out on the same cycle each time and only the answer moves.
    """
    await env.reset()
    reset_cycle = env.cycle
    await env.wait_ready()
    dest = window_dest(RACE_WINDOW)
    await env.set_map(RACE_WINDOW, True, dest)
    await env.set_session(session)
    await env.write_reg("DRAIN_TIMEOUT", RACE_DRAIN_TIMEOUT)
    await env.write_reg("IDLE_CYCLES", 0)
    await env.force_fail(dest)
    await env.wait_walk(dest)
    env.remote.marker_latency[dest] = None
    if env.cycle >= reset_cycle + RACE_START:
        env.fail("bring-up took longer than the fixed drain start")
    await env.until(reset_cycle + RACE_START)
    env.expect(await env.start_drain(dest), "START_DRAIN refused")
    answer = await held_marker(env, dest)
    if answer is None:
        return None
    sent = max(cycle for cycle, header in env.remote.sent if header.dst == dest)
    env.remote.held_answers.pop(dest, None)
    env.remote.inject(answer, sent + offset)
    await env.until(max(sent + offset, reset_cycle + RACE_START + 2 * RACE_DRAIN_TIMEOUT) + 100)

    counts = {name: await env.counter(name) for name in ("CNT_DRAIN_DONE", "CNT_DRAIN_TIMEOUT", "CNT_DRAIN_DROPPED")}
    state, _, _ = await env.dest_status(dest)
    if counts == {"CNT_DRAIN_DONE": 1, "CNT_DRAIN_TIMEOUT": 0, "CNT_DRAIN_DROPPED": 0} and state == DestState.HEALTHY:
        env.drain_done(dest)
        return "answered"
    if counts == {"CNT_DRAIN_DONE": 0, "CNT_DRAIN_TIMEOUT": 1, "CNT_DRAIN_DROPPED": 1} and state == DestState.FAILED:
        env.model.set_dest_state(dest, DestState.FAILED, env.cycle)
        return "timed out"
    env.expect(False, f"answer at marker + {offset}: {state.name} with {counts}")
    return "both or neither"


@cocotb.test()
async def test_drain_answer_meets_timeout(dut):
    """A drain answer reaches the block in the cycle its drain times out and in the cycles around it."""
    env = DrainEnv(dut, seed=SEED + 404)
    require_dropped_counter(env)
    outcomes = {}
    sessions = iter(list(range(1, 16)) * 4)

    async def run(offset):
        if offset not in outcomes:
            outcomes[offset] = await drain_race_once(env, offset, next(sessions))
            env.log.info("drain answer at marker + %d -> %s", offset, outcomes[offset])
        return outcomes[offset]

    low, high = 100, 2 * RACE_DRAIN_TIMEOUT + 100
    assert await run(low) == "answered", f"answer {low} cycles after the marker lost to the drain timeout"
    assert await run(high) == "timed out", f"answer {high} cycles after the marker still ended the drain"
    while high - low > 1:
        middle = (low + high) // 2
        if await run(middle) == "answered":
            low = middle
        else:
            high = middle
    for offset in range(high - 4, high + 4):
        await run(offset)
    near = {offset: outcomes[offset] for offset in range(high - 4, high + 4)}
    env.log.info("drain race: last answer at marker + %d, first drop at marker + %d, %s", low, high, near)
    switched = [offset for offset in range(high - 3, high + 4) if near[offset] != near[offset - 1]]
    env.expect(len(switched) == 1, f"outcome not monotonic around the drain timeout: {near}")
    env.check_findings()
    env.check_errors()


@cocotb.test()
async def test_drain_started_in_low_power(dut):
    """START_DRAIN while the link sits in its low-power state wakes the block, and the marker goes out."""
    env = DrainEnv(dut, seed=SEED + 405)
    await env.bring_up(windows=4)
    dest = window_dest(3)
    await env.force_fail(dest)
    await env.wait_walk(dest)
    env.remote.marker_latency[dest] = 20
    asleep = await env.wait_for(lambda: int(dut.lp_req.value) and int(dut.lp_ack.value), 3000)
    env.expect(asleep, "the block did not enter low power while idle")
    env.expect(await env.start_drain(dest), "START_DRAIN refused")
    sent = await env.wait_for(lambda: any(header.dst == dest for _, header in env.remote.sent), 1000)
    env.expect(sent, f"no drain marker sent within 1000 cycles (lp_req {int(dut.lp_req.value)}, "
                     f"lp_ack {int(dut.lp_ack.value)})")
    if sent:
        await env.wait_drained(dest)
    await env.finish(check_counters=False)
    env.check_findings()


HELD_WINDOW = 1
VICTIM_WINDOW = 0
VICTIM_COUNT = 6
LONG_CLASS = 1
LONG_EPOCH_TICKS = 1000


async def tag_reuse_case(env, sent):
    """Victim timeouts queue their records behind a response stream while a waiting request wants their tags.

    Held reads in a long class use every tag but six. Six reads on their own
    IDs then time out, unsent when VC 0 credit is stopped and sent to a silent
    destination otherwise, and a seventh read waits for a tag. Stale responses
    keep the response path busy from just before the six time out until well
    after, so their records wait in the table while their tags come free,
    unsent ones on their AXI return and sent ones on their late responses.
    Every record must still show its own request. Window 0 starts at address
    0, so the record's message address equals the AXI address here.
    """
    await env.bring_up(windows=4)
    await env.set_thresholds(15, 15)
    await env.set_timeouts(1, [BURST_EPOCH_TICKS, LONG_EPOCH_TICKS, 105, 105])
    held_ids = list(range(64, 128)) + [200]
    for axi_id in held_ids:
        await env.set_class(axi_id, LONG_CLASS)
    held_dest = window_dest(HELD_WINDOW)
    victim_dest = window_dest(VICTIM_WINDOW)
    env.remote.behavior[held_dest] = Behavior(silent=True)
    env.remote.behavior[victim_dest] = Behavior(silent=True)

    # Every tag but six outstanding, the last of them spending the VC 0 credit when the victims stay unsent
    credits = 0 if sent else env.link.tx_depth[0]
    held_count = 512 - VICTIM_COUNT - credits
    for index in range(held_count):
        env.axi.read(held_ids[index % 64], (HELD_WINDOW << 30) + 0x40 * index, 0)
    done = await env.wait_for(lambda: len(env.remote.held.get(held_dest, [])) == held_count, 4000)
    env.expect(done, f"{len(env.remote.held.get(held_dest, []))} of {held_count} held reads sent")
    if not sent:
        await exhaust_vc0(env, HELD_WINDOW, count=credits)
    free, _ = await env.tag_count()
    env.expect(free == VICTIM_COUNT, f"{free} tags free before the victims, expected {VICTIM_COUNT}")

    first = env.model.serial
    for index in range(VICTIM_COUNT):
        env.axi.read(10 + index, 0x10000 + 0x1000 * index + 0x40 * index, 0)
    env.axi.read(10 + VICTIM_COUNT, (3 << 30) + 0x80000, 0)
    issued = env.cycle
    await env.wait_for(lambda: env.model.serial - first == VICTIM_COUNT + 1, 200)
    victims = [request for queue in env.model.order.values() for request in queue
               if first < request.serial <= first + VICTIM_COUNT]
    waiting = [request for queue in env.model.order.values() for request in queue
               if request.serial == first + VICTIM_COUNT + 1][0]
    gens = [entry.gen for entry in env.model.tags]

    # Stale copies of the held responses keep the response path busy
    stale_start = issued + env.model.cfg.timeout_cycles(0) - 200
    held = env.remote.held[held_dest]
    for index in range(600):
        env.remote.inject(env.remote.stale_copy(held[index % len(held)]), stale_start + index)
    await env.wait_for(lambda: all(request.completed for request in victims), 2 * env.model.cfg.timeout_cycles(0))
    env.expect(env.cycle < stale_start + 500, "the stale stream ended before the victims completed")
    if sent:
        for request in victims:
            env.remote.release_tag(victim_dest, request.tag, env.cycle + 4)
    await env.wait_for(lambda: env.remote.idle() and env.link.rx_idle(), 1000)
    await env.cycles(40)

    code = ErrCode.READ_TIMEOUT if sent else ErrCode.NOT_SENT
    for request in victims:
        env.expect(request.code == code,
                   f"victim id {request.axi_id} completed {ErrCode(request.code).name}, expected {code.name}")
    count = (await env.read_reg("LOG_STATUS")) & env.reg("LOG_STATUS_COUNT_MASK")
    overflow = await env.read_reg("LOG_OVERFLOW")
    env.expect(count == VICTIM_COUNT and overflow == 0,
               f"LOG_STATUS {count} and LOG_OVERFLOW {overflow} after {VICTIM_COUNT} timeouts")
    records = await env.read_log()
    order = sorted(victims, key=lambda request: request.complete_cycle)
    tags = set()
    for position, (record, request) in enumerate(zip(records, order)):
        seen = (record["id"], record["addr"], record["dest"], record["code"])
        wanted = (request.axi_id, request.addr, victim_dest, int(code))
        env.expect(seen == wanted, f"record {position} holds id, address, destination and code {seen}, "
                                   f"expected {wanted}")
        if sent:
            env.expect((record["tag"], record["gen"]) == (request.tag, request.gen),
                       f"record {position} has tag {record['tag']} gen {record['gen']}, "
                       f"sent as {request.tag} {request.gen}")
        else:
            env.expect(record["gen"] == (gens[record["tag"]] + 1) % 16,
                       f"record {position} has tag {record['tag']} gen {record['gen']}, "
                       f"the tag was last sent with gen {gens[record['tag']]}")
        tags.add(record["tag"])
    env.expect(len(tags) == len(records), f"records repeat a tag: {records}")

    # The waiting read goes out on one of the victims' tags
    env.link.starve = [False, False]
    await env.wait_for(lambda: waiting.send_cycle is not None, 2000)
    env.expect(waiting.tag in tags, f"the waiting read went out on tag {waiting.tag}, not on a victim's tag {tags}")
    env.log.info("victims completed by cycle %d, stale stream until %d, waiting read sent at %s",
                 max(request.complete_cycle for request in victims), stale_start + 600, waiting.send_cycle)
    if sent:
        late = await env.counter("CNT_RSP_LATE")
        env.expect(late == VICTIM_COUNT, f"CNT_RSP_LATE {late}, expected {VICTIM_COUNT} late releases")
    env.remote.release_held(held_dest, env.cycle + 4)
    env.remote.release_held(victim_dest, env.cycle + 4)
    await env.finish(check_counters=False)
    env.check_findings()


@cocotb.test()
async def test_log_unsent_burst_with_tag_reuse(dut):
    """Unsent timeouts keep their own records while a waiting read is allocated on their tags."""
    env = FaultEnv(dut, seed=SEED + 406)
    await tag_reuse_case(env, sent=False)


@cocotb.test()
async def test_log_late_release_with_tag_reuse(dut):
    """Sent timeouts whose late responses release their tags while the records still wait keep their own records."""
    env = FaultEnv(dut, seed=SEED + 407)
    await tag_reuse_case(env, sent=True)
