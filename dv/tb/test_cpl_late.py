"""Late local answers that the completer drops, several in one cycle, on the bridge build."""

import os

import cocotb
from cocotb.triggers import FallingEdge

from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_defs import BEAT_BYTES, MsgType, RspStatus

SEED = int(os.environ.get("ATL_SEED", "1"))

# Interface specification, section Completer
TIMEBASE_DIV = 1
LOCAL_EPOCH_TICKS = 16
EPOCH = LOCAL_EPOCH_TICKS * TIMEBASE_DIV
TIMEOUT_EARLIEST = 32 * EPOCH
# From the last beat of a request with nothing ahead of it to its status 3
# answer at the TX port
TIMEOUT_LATEST = 33 * EPOCH + 263

READ_SOURCE = FAR_SOURCES[0]
WRITE_SOURCE = FAR_SOURCES[1]

# Local memory holds every answer until we release it, this many cycles
# after the last status 3 answer has left
RELEASE_DELAY = 200
HELD = 1 << 40


class LateWatch:
    """Status 3 answers on the link TX port and the local answers that the completer takes."""

    def __init__(self, env):
        self.env = env
        self.answers = {}
        self.r_last = []
        self.b_taken = []
        env.link.completer_listeners.insert(0, self.on_answer)
        cocotb.start_soon(self.run())

    def on_answer(self, message, cycle):
        # Runs ahead of the far node, which checks the header against the request and closes it
        header = message.header
        request = self.env.far.open.get((header.dst, header.tag))
        if request is not None:
            self.answers.setdefault(id(request), []).append((message.sop_cycle, header, len(message.beats)))

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if self.env.in_reset:
                continue
            cycle = self.env.cycle
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.r_last.append(cycle)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b_taken.append(cycle)


def release(queue, cycle):
    """Make every held answer of one channel of local memory due in CYCLE."""
    for index, item in enumerate(queue):
        queue[index] = (cycle,) + tuple(item[1:])


async def late_drops(dut, seed, count):
    """COUNT reads and COUNT writes time out, then their local answers come back in COUNT consecutive cycles,
    one R and one B in each."""
    env = BridgeEnv(dut, seed=seed, memory="hand", read_latency=(1, 1), write_latency=(1, 1))
    await env.bring_up(local_epoch=LOCAL_EPOCH_TICKS)
    await env.write_reg("TIMEBASE_DIV", TIMEBASE_DIV)
    env.model.cfg.timebase_div = TIMEBASE_DIV
    watch = LateWatch(env)

    # A late plan adds local memory's late delay to the answer and tells the far node to expect status 3
    env.local.late_delay = HELD
    requests = []
    for index in range(count):
        address = env.far.region(READ_SOURCE) + index * BEAT_BYTES
        env.far.plan[address] = ("late",)
        requests.append(env.far.read(READ_SOURCE, address, 1))
    for index in range(count):
        address = env.far.region(WRITE_SOURCE) + 0x10000 + index * BEAT_BYTES
        env.far.plan[address] = ("late",)
        requests.append(env.far.write(WRITE_SOURCE, address, 1))

    # Every request answered with status 3 within its local timeout window.
    # We allow one cycle for each other request ahead of it in the receive
    # queue and one for each other answer ahead of it on the lane.
    await env.wait_far_quiet(limit=4 * TIMEOUT_LATEST)
    env.check_errors()
    latest = TIMEOUT_LATEST + 2 * (2 * count - 1)
    last_answer = 0
    for request in requests:
        name = f"{'write' if request.mtype == MsgType.WR_REQ else 'read'} from {request.src:#x} tag {request.tag}"
        answers = watch.answers.get(id(request), [])
        if len(answers) != 1:
            env.fail(f"{name} answered {len(answers)} times")
            continue
        leave, header, beats = answers[0]
        last_answer = max(last_answer, leave)
        if header.status != RspStatus.TIMEOUT or beats != 1:
            env.fail(f"{name} answered with status {header.status} in {beats} beats, expected status 3 in one")
        waited = leave - request.arrival_cycle
        env.log.info("%s answered with status 3 in cycle %d, %d cycles after arrival", name, leave, waited)
        if not TIMEOUT_EARLIEST <= waited <= latest:
            env.fail(f"{name} answered {waited} cycles after arrival, expected {TIMEOUT_EARLIEST} to {latest}")
    if watch.r_last or watch.b_taken:
        env.fail(f"local answers taken before the release, R in cycles {watch.r_last}, B in {watch.b_taken}")
    held = (len(env.local.reads), len(env.local.writes))
    if held != (count, count):
        env.fail(f"local memory holds {held[0]} read and {held[1]} write answers, expected {count} of each")
    for name, expected in (("CNT_CPL_LOCAL_TIMEOUT", 2 * count), ("CNT_CPL_LATE_DROPPED", 0)):
        seen = await env.read_reg(name)
        if seen != expected:
            env.fail(f"{name} reads {seen} before the release, expected {expected}")
    env.check_errors()

    # Release the answers together, one R and one B a cycle
    while env.cycle < last_answer + RELEASE_DELAY:
        await FallingEdge(dut.clk)
    due = env.cycle + 2
    release(env.local.reads, due)
    release(env.local.writes, due)
    for _ in range(100):
        if env.local.idle():
            break
        await FallingEdge(dut.clk)
    await env.cycles(10)
    env.log.info("late local answers taken with R last beats in cycles %s and B in %s", watch.r_last, watch.b_taken)
    first = watch.r_last[0] if watch.r_last else None
    planned = list(range(first, first + count)) if first is not None else []
    if watch.r_last != planned or watch.b_taken != planned:
        env.fail(f"local answers taken with R last beats in cycles {watch.r_last} and B in {watch.b_taken}, "
                 f"the case needs one of each in {count} consecutive cycles")

    # Every late answer dropped and counted, and none of them forwarded
    for name, expected in (("CNT_CPL_LATE_DROPPED", 2 * count), ("CNT_CPL_LOCAL_TIMEOUT", 2 * count)):
        seen = await env.read_reg(name)
        env.log.info("%s reads %d after the release", name, seen)
        if seen != expected:
            env.fail(f"{name} reads {seen} after {2 * count} late local answers in {count} cycles, expected "
                     f"{expected}")
    await env.finish_bridge()


@cocotb.test()
async def test_cpl_late_three_cycles(dut):
    """Three R and three B late answers in three consecutive cycles: six drops."""
    await late_drops(dut, SEED + 3200, 3)


@cocotb.test()
async def test_cpl_late_one_cycle(dut):
    """One R and one B late answer in one cycle: two drops."""
    await late_drops(dut, SEED + 3201, 1)


@cocotb.test()
async def test_cpl_late_two_cycles(dut):
    """Two R and two B late answers in two consecutive cycles: four drops."""
    await late_drops(dut, SEED + 3202, 2)
