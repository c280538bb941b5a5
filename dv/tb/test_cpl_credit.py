"""Completer local timeout while the link withholds VC 1 credit, on the bridge build."""

import os
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_bridge_env import FAR_SOURCES, LOCAL_BASE, BridgeEnv
from atl_defs import BEAT_BYTES, MsgType, RspStatus, message_credits
from atl_port_monitor import PortMonitor

SEED = int(os.environ.get("ATL_SEED", "1"))

# Interface specification, section Completer
TIMEBASE_DIV = 1
LOCAL_EPOCH_TICKS = 20
EPOCH = LOCAL_EPOCH_TICKS * TIMEBASE_DIV
TIMEOUT_EARLIEST = 32 * EPOCH
TIMEOUT_LATEST = 33 * EPOCH + 256
READ_ANSWERS_HELD = 16
WRITE_PLACES = 8
SEND_STAGE = 2
INPUT_REGISTER_BEATS = 2
TIMEOUTS_WAITING = 4

# Testbench allowances. PIPELINE covers the completer's path from arrival or
# from a local answer to the link, plus the 32 cycles the link takes to hand
# back 64 credits. TAKE_MARGIN lets a local answer taken just before 32E still
# lose to the timeout while it is being queued.
PIPELINE = 64
TAKE_MARGIN = 8
LOCAL_LATENCY = (2, 6)
READ_BEATS = 4
WRITE_BEATS = 1
SOURCES = FAR_SOURCES[:2]


class CompleterWatch:
    """Follows every inbound request to local memory and back to the link."""

    def __init__(self, env):
        self.env = env
        self.requests = []
        self.by_address = {}
        self.issued = {}
        self.taken = {}
        self.read_beats = {}
        self.read_beat_cycles = []
        self.answers = {}
        self.vc1_starts = []
        env.link.completer_listeners.insert(0, self.on_answer)
        cocotb.start_soon(self.run())

    def add(self, request):
        self.requests.append(request)
        self.by_address[LOCAL_BASE + request.addr] = request
        self.answers[id(request)] = []
        self.read_beats[id(request)] = 0

    def on_answer(self, message, cycle):
        # Runs ahead of the far node, which closes the request
        header = message.header
        request = self.env.far.open.get((header.dst, header.tag))
        self.vc1_starts.append((message.sop_cycle, message_credits(header)))
        if request is not None and id(request) in self.answers:
            self.answers[id(request)].append((header.status, message.sop_cycle))

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if self.env.in_reset:
                continue
            cycle = self.env.cycle

            # Requests into local memory
            for prefix, write in (("ar", False), ("aw", True)):
                if int(getattr(dut, f"m_axi_{prefix}valid").value) and int(getattr(dut, f"m_axi_{prefix}ready").value):
                    address = int(getattr(dut, f"m_axi_{prefix}addr").value)
                    request = self.by_address.get(address)
                    if request is None:
                        self.env.fail(f"m_axi {prefix.upper()} to {address:#x} at cycle {cycle} matches no request")
                        continue
                    axi_id = int(getattr(dut, f"m_axi_{prefix}id").value)
                    self.issued.setdefault((axi_id, write), deque()).append(request)

            # Local answers taken by the completer
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                request = self.head(int(dut.m_axi_rid.value), False, cycle)
                if request is not None:
                    self.read_beats[id(request)] += 1
                    self.read_beat_cycles.append(cycle)
                    if int(dut.m_axi_rlast.value):
                        self.taken[id(request)] = cycle
                        self.issued[(int(dut.m_axi_rid.value), False)].popleft()
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                request = self.head(int(dut.m_axi_bid.value), True, cycle)
                if request is not None:
                    self.taken[id(request)] = cycle
                    self.issued[(int(dut.m_axi_bid.value), True)].popleft()

    def head(self, axi_id, write, cycle):
        queue = self.issued.get((axi_id, write))
        if not queue:
            self.env.fail(f"m_axi {'B' if write else 'R'} on id {axi_id} at cycle {cycle} with nothing issued")
            return None
        return queue[0]

    def beats_between(self, first, last):
        return sum(beats for start, beats in self.vc1_starts if first <= start < last)


def post_traffic(env, watch, reads, writes, timeout_allowed):
    # Reads and writes of each source use lines of their own
    for index in range(reads):
        source = SOURCES[index % len(SOURCES)]
        address = env.far.region(source) + (index // len(SOURCES)) * READ_BEATS * BEAT_BYTES
        watch.add(env.far.read(source, address, READ_BEATS))
    for index in range(writes):
        source = SOURCES[index % len(SOURCES)]
        address = env.far.region(source) + 0x10000 + (index // len(SOURCES)) * BEAT_BYTES
        watch.add(env.far.write(source, address, WRITE_BEATS))
    if timeout_allowed:
        for request in watch.requests:
            request.allowed_status = frozenset({RspStatus.OKAY, RspStatus.TIMEOUT})


async def wait_arrivals(env, watch, limit=2000):
    for _ in range(limit):
        if all(request.arrival_cycle is not None for request in watch.requests) or env.errors:
            break
        await RisingEdge(env.dut.clk)
    arrivals = [request.arrival_cycle for request in watch.requests]
    assert None not in arrivals, f"{arrivals.count(None)} inbound requests never reached the block"
    return min(arrivals), max(arrivals)


async def run_case(dut, seed, reads, writes, hold):
    """hold is None for credit throughout, or a function of the first and last arrival giving the release cycle."""
    env = BridgeEnv(dut, seed=seed, memory="hand", read_latency=LOCAL_LATENCY, write_latency=LOCAL_LATENCY)
    PortMonitor(env)

    # Starve VC 1 before tl_ready rises, so the block never holds a VC 1 credit until the release
    env.link.starve[1] = hold is not None
    await env.bring_up(local_epoch=LOCAL_EPOCH_TICKS)
    await env.write_reg("TIMEBASE_DIV", TIMEBASE_DIV)
    env.model.cfg.timebase_div = TIMEBASE_DIV

    watch = CompleterWatch(env)
    post_traffic(env, watch, reads, writes, timeout_allowed=hold is not None)
    first, last = await wait_arrivals(env, watch)

    # Withhold, then give VC 1 credit back
    release = env.cycle
    samples = []
    if hold is not None:
        release = hold(first, last)
        while (not samples or env.cycle < release) and not env.errors:
            samples.append((env.cycle, await env.read_reg("CNT_CPL_LOCAL_TIMEOUT")))
        release = env.cycle
        env.link.starve[1] = False

    # Local answers taken while credit was withheld
    held = [request for request in watch.requests if watch.taken.get(id(request), release) < release]
    hold_figures = {
        "reads": sum(1 for request in held if request.mtype == MsgType.RD_REQ),
        "read_beats": sum(1 for cycle in watch.read_beat_cycles if cycle < release),
        "writes": sum(1 for request in held if request.mtype == MsgType.WR_REQ),
        "timed_out": samples[-1][1] if samples else 0,
        "samples": samples,
        "partial": [request.tag for request in watch.requests if request.mtype == MsgType.RD_REQ
                    and id(request) not in watch.taken and watch.read_beats[id(request)]],
    }

    # Every answer out and every local answer back
    await env.wait_far_quiet(limit=4 * TIMEOUT_LATEST)
    for _ in range(4 * TIMEOUT_LATEST):
        if env.local.idle() or env.errors:
            break
        await RisingEdge(dut.clk)
    await env.cycles(50)
    for outcome, status in (("with_data", RspStatus.OKAY), ("timed_out_late", RspStatus.TIMEOUT)):
        answered = [request for request in held
                    if [status for status, _ in watch.answers[id(request)]] == [status]]
        hold_figures[f"reads_{outcome}"] = sum(1 for request in answered if request.mtype == MsgType.RD_REQ)
        hold_figures[f"writes_{outcome}"] = len(answered) - hold_figures[f"reads_{outcome}"]
    return env, watch, release, hold_figures


def judge(env, watch, release, credit_held, stalled=False):
    """Each request against the completer's rules; returns the number answered with status 3.

    stalled marks a hold that outlasts 33E + 256. An answer can then time out while it waits in an input
    register, and a request past its timeout is answered with whichever of status 3 or its local answer is
    queued first, so neither outcome is tied to the cycle its local answer was taken.
    """
    timeouts = 0
    for request in watch.requests:
        name = f"{'write' if request.mtype == MsgType.WR_REQ else 'read'} from {request.src:#x} tag {request.tag}"
        answers = watch.answers[id(request)]
        if len(answers) != 1:
            env.fail(f"{name} answered {len(answers)} times")
            continue
        status, leave = answers[0]
        arrival = request.arrival_cycle
        taken = watch.taken.get(id(request))
        if taken is None:
            env.fail(f"{name}: local memory's answer was never taken")
            continue

        if credit_held and leave < release:
            env.fail(f"{name}: answered in cycle {leave}, before VC 1 credit came back in cycle {release}")

        if status == RspStatus.TIMEOUT:
            timeouts += 1
            if leave - arrival < TIMEOUT_EARLIEST:
                env.fail(f"{name}: status 3 left {leave - arrival} cycles after arrival, before 32E = "
                         f"{TIMEOUT_EARLIEST}")
            if not stalled and taken - arrival < TIMEOUT_EARLIEST - TAKE_MARGIN:
                env.fail(f"{name}: status 3 although local memory's answer was taken {taken - arrival} cycles "
                         f"after arrival")
            ready = max(taken, release) if stalled else max(arrival + TIMEOUT_LATEST, release)
        else:
            if status != RspStatus.OKAY:
                env.fail(f"{name}: status {status}")
            if not stalled and taken - arrival > TIMEOUT_LATEST:
                env.fail(f"{name}: answered with data although its local answer was taken {taken - arrival} "
                         f"cycles after arrival, past 33E + 256 = {TIMEOUT_LATEST}")
            ready = max(taken, release) if credit_held else arrival

        # Latest departure: the pipeline plus every VC 1 beat that went ahead of it
        latest = ready + PIPELINE + watch.beats_between(ready, leave)
        if leave > latest:
            env.fail(f"{name}: left in cycle {leave}, arrival {arrival}, local answer taken {taken}, "
                     f"release {release}, latest {latest}")
    return timeouts


def check_hold_timeouts(env, watch, samples):
    """CNT_CPL_LOCAL_TIMEOUT as polled during the hold, when no answer can leave."""
    arrivals = sorted(request.arrival_cycle for request in watch.requests)
    first_seen = next((cycle for cycle, seen in samples if seen), None)
    env.log.info("CNT_CPL_LOCAL_TIMEOUT polled %d times during the hold, first above 0 in cycle %s, first "
                 "arrival in cycle %d", len(samples), first_seen, arrivals[0])
    for cycle, seen in samples:
        old_enough = sum(1 for arrival in arrivals if arrival <= cycle - TIMEOUT_EARLIEST)
        if seen > old_enough:
            env.fail(f"CNT_CPL_LOCAL_TIMEOUT reads {seen} in cycle {cycle} of the hold, but only {old_enough} "
                     f"requests are 32E = {TIMEOUT_EARLIEST} cycles old")
            return
        if seen > TIMEOUTS_WAITING + SEND_STAGE:
            env.fail(f"CNT_CPL_LOCAL_TIMEOUT reads {seen} in cycle {cycle} of the hold, at most "
                     f"{TIMEOUTS_WAITING} status 3 answers can wait in the timer's queue and {SEND_STAGE} in "
                     f"the send stage")
            return


async def check_counters(env, timeouts):
    # Read here rather than in finish_bridge, which stops at the first error before it gets to them
    for name in ("CNT_CPL_LOCAL_TIMEOUT", "CNT_CPL_LATE_DROPPED"):
        seen = await env.read_reg(name)
        env.log.info("%s reads %d", name, seen)
        if seen != timeouts:
            env.fail(f"{name} reads {seen}, expected {timeouts}")


async def held_case(dut, seed, reads, writes):
    # Release once every request behind the held answers has passed 33E + 256
    env, watch, release, held = await run_case(
        dut, seed, reads, writes, hold=lambda first, last: last + TIMEOUT_LATEST + PIPELINE)
    env.log.info("taken while VC 1 credit was withheld: %d whole reads (%d beats), %d write answers; "
                 "answered with data: %d reads, %d writes; with status 3: %d reads, %d writes; "
                 "reads partly taken: %s", held["reads"], held["read_beats"], held["writes"],
                 held["reads_with_data"], held["writes_with_data"], held["reads_timed_out_late"],
                 held["writes_timed_out_late"], held["partial"])

    # Queued answers, which no longer age. A read answer in the send stage keeps its chunk, since no more
    # than 16 read answers are held, so the send stage adds to the write answers only when reads leave it free.
    expected_reads = min(reads, READ_ANSWERS_HELD)
    if held["reads_with_data"] != expected_reads:
        env.fail(f"{held['reads_with_data']} whole reads of {READ_BEATS} beats taken from local memory while VC 1 "
                 f"credit was withheld were answered with data, expected {expected_reads}")
    fewest_writes = min(writes, WRITE_PLACES + (SEND_STAGE if reads == 0 else 0))
    most_writes = min(writes, WRITE_PLACES + SEND_STAGE + INPUT_REGISTER_BEATS)
    if not fewest_writes <= held["writes_with_data"] <= most_writes:
        env.fail(f"{held['writes_with_data']} write answers taken from local memory while VC 1 credit was "
                 f"withheld were answered OKAY, expected {fewest_writes} to {most_writes}")

    # Beyond those, only answers dropped behind a status 3 queued during the hold, and the input registers.
    # Two B responses can still wait in their register at the release and time out after it.
    dropped = held["reads_timed_out_late"] + held["writes_timed_out_late"]
    if dropped > held["timed_out"] + INPUT_REGISTER_BEATS:
        env.fail(f"{dropped} local answers taken while VC 1 credit was withheld were answered with status 3, but "
                 f"only {held['timed_out']} requests had timed out by the release")
    most_beats = READ_BEATS * held["reads"] + INPUT_REGISTER_BEATS
    if held["read_beats"] > most_beats:
        env.fail(f"{held['read_beats']} read beats taken from local memory while VC 1 credit was withheld, "
                 f"{held['reads']} whole reads and at most {INPUT_REGISTER_BEATS} beats of others")

    # Nothing leaves during the hold, so no more requests can have timed out than status 3 answers can wait
    check_hold_timeouts(env, watch, held["samples"])

    timeouts = judge(env, watch, release, credit_held=True, stalled=True)
    env.log.info("status 3 answers: %d, %d of them timed out during the hold", timeouts, held["timed_out"])

    # The counters go against the answers seen, so that a wrong count above is not reported twice. Every
    # local answer has been taken by now, so each request answered with status 3 had its answer dropped late.
    await check_counters(env, timeouts)
    await env.finish_bridge()


async def clean_case(dut, seed, reads, writes, hold):
    env, watch, release, held = await run_case(dut, seed, reads, writes, hold)
    if hold is not None:
        env.log.info("taken while VC 1 credit was withheld: %d whole reads, %d write answers",
                     held["reads"], held["writes"])
        check_hold_timeouts(env, watch, held["samples"])
    timeouts = judge(env, watch, release, credit_held=hold is not None)
    waits = [watch.answers[id(request)][0][1] - request.arrival_cycle for request in watch.requests
             if watch.answers[id(request)]]
    worst = max(waits, default=0)
    env.log.info("longest wait from arrival to answer: %d cycles", worst)
    if timeouts:
        env.fail(f"{timeouts} requests answered with status 3")
    await check_counters(env, 0)
    await env.finish_bridge()


@cocotb.test()
async def test_cpl_credit_reads_held(dut):
    """VC 1 credit withheld: 16 reads of four beats are queued, the 24 behind them may time out with status 3."""
    await held_case(dut, SEED + 300, reads=40, writes=0)


@cocotb.test()
async def test_cpl_credit_writes_held(dut):
    """VC 1 credit withheld: ten write answers are queued, the 14 writes behind them may time out with status 3."""
    await held_case(dut, SEED + 301, reads=0, writes=24)


@cocotb.test()
async def test_cpl_credit_both_held(dut):
    """Full read data does not stop write answers being taken, and the reverse."""
    await held_case(dut, SEED + 302, reads=24, writes=12)


@cocotb.test()
async def test_cpl_credit_present(dut):
    """Control: the same reads and writes with VC 1 credit throughout, no status 3 and no long wait."""
    await clean_case(dut, SEED + 303, reads=40, writes=24, hold=None)


@cocotb.test()
async def test_cpl_credit_short_hold(dut):
    """VC 1 credit withheld for 10E cycles after the first arrival, well under 32E: no status 3."""
    await clean_case(dut, SEED + 304, reads=40, writes=24, hold=lambda first, last: first + 10 * EPOCH)
