"""Top-level tests of link messages whose beats do not fit their header, and of beats with idle cycles between them."""

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_bridge_env import BRIDGE, BridgeEnv
from atl_defs import RX_DEPTH, ErrCode, Header, MsgType, RspStatus
from atl_env import window_dest
from atl_link_model import Message
from atl_model import ALLOCATION_AFTER_HANDSHAKE
from atl_remote_node import FULL_STROBE, Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

# Class 1 has the smallest timeout the specification allows (T = 32 x 105
# cycles), and the other classes one so long that nothing times out
SHORT_CLASS = 1
EPOCH_TICKS = [4200, 105, 4200, 4200]
SILENT_WINDOWS = (1, 2, 3)

# Long enough for a message that the block should drop to show up at AXI if
# it were taken
WAIT_CYCLES = 300

MALFORMED_NOTE = "malformed"
INBOUND_NOTE = "malformed inbound"

# Inside the lines that each test preloads into local memory, so a partial write reads back against known data
PRELOADED_LINES = 256
INBOUND_OFFSET = 0x1000


class BeatEnv(BridgeEnv):
    """The shared environment with silent destinations and checks that let a test run on."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed=seed)
        self.findings = []
        # Inbound writes that the completer must drop are kept away from the far node and the model
        self.link.rx_listeners = [lambda message, cycle: None if message.note == INBOUND_NOTE
                                  else self.on_link_receive(message, cycle)]

    def expect(self, holds, message):
        if not holds:
            self.log.error("cycle %d: %s", self.cycle, message)
            self.findings.append(message)
        return holds

    async def start(self):
        await self.bring_up(windows=8)
        await self.set_timeouts(1, EPOCH_TICKS)
        await self.set_thresholds(15, 15)
        for window in SILENT_WINDOWS:
            self.remote.behavior[window_dest(window)] = Behavior(silent=True)

    async def wait_for(self, condition, limit):
        for _ in range(limit):
            if condition():
                break
            await RisingEdge(self.dut.clk)
        return condition()

    async def issue(self, write, axi_id, window, beats):
        """One request to a silent destination; returns its model request and the response the remote holds."""
        dest = window_dest(window)
        held = self.remote.held.setdefault(dest, [])
        before = len(held)
        addr = self.address(window, beats)
        if write:
            self.axi.write(axi_id, addr, beats - 1)
        else:
            self.axi.read(axi_id, addr, beats - 1)
        sent = await self.wait_for(lambda: len(held) > before, 1000)
        if not self.expect(sent, f"{'write' if write else 'read'} on id {axi_id} to {dest:#x} never reached the link"):
            return None, None
        response = held.pop()
        request = self.model.order[(write, axi_id)][-1]
        return request, response

    def deliver(self, message, delay=2):
        self.remote.inject(message, self.cycle + delay)
        return message

    def misfit(self, response, count, **changes):
        """A copy of a genuine response with fields changed and `count` beats of data the block must never return."""
        header = response.header.with_fields(**changes)
        return Message(header, self.remote.poison(count), 1, note=MALFORMED_NOTE)

    async def delivered(self, extra=WAIT_CYCLES):
        await self.wait_for(lambda: self.remote.idle() and self.link.rx_idle(), 2000)
        await self.cycles(extra)

    async def counts(self, what):
        for name, register in (("rsp_claimed", "CNT_RSP_CLAIMED"), ("rsp_malformed", "CNT_RSP_MALFORMED"),
                               ("rsp_late", "CNT_RSP_LATE"), ("rsp_stale", "CNT_RSP_STALE"),
                               ("rsp_duplicate", "CNT_RSP_DUPLICATE")):
            value = await self.read_reg(register)
            expected = self.model.counters[name]
            self.expect(expected.holds(value), f"{what}: {register} reads {value}, expected {expected}")

    def waiting(self, request, what):
        self.expect(not request.completed, f"{what}: request id {request.axi_id} completed "
                                           f"{error_text(request.code)} at cycle {request.complete_cycle}")

    async def done(self, request, code, what, limit=2000):
        await self.wait_for(lambda: request.completed, limit)
        if self.expect(request.completed, f"{what}: request id {request.axi_id} tag {request.tag} not completed"):
            self.expect(request.code == code, f"{what}: completed {error_text(request.code)}, expected {code.name}")

    async def end(self, quarantined=0):
        await self.finish_bridge(quarantined)
        # Every beat, dropped messages included, has its credit back
        self.expect(self.link.rx_credits == [RX_DEPTH[0], RX_DEPTH[1]],
                    f"link holds {self.link.rx_credits} RX credits when idle, expected {[RX_DEPTH[0], RX_DEPTH[1]]}")
        assert not self.findings, f"{len(self.findings)} checks failed, first: {self.findings[0]}"


def error_text(code):
    try:
        return ErrCode(code).name
    except (ValueError, TypeError):
        return str(code)


async def misfit_then_valid(env, request, response, misfits, what):
    """Each message of `misfits` is dropped as malformed and leaves the request waiting; the genuine one then claims it."""
    for message in misfits:
        malformed = env.model.counters["rsp_malformed"].low
        env.deliver(message)
        await env.delivered()
        env.expect(env.model.counters["rsp_malformed"].low == malformed + 1,
                   f"{what}: the model does not judge the message malformed")
        env.waiting(request, f"{what}, {len(message.beats)}-beat message with len {message.header.len} "
                             f"and status {message.header.status}")
        await env.counts(f"{what}, after {len(message.beats)} beats")
    env.deliver(response)
    await env.done(request, ErrCode.NONE, f"{what}, genuine response")
    if request.completed and not request.write:
        env.expect(request.response_data == [data for data, _ in response.beats],
                   f"{what}: the model took other data than the genuine response")


@cocotb.test()
async def test_read_okay_with_extra_beats(dut):
    """A 64 B read answered OKAY with len 0 in three beats: dropped as malformed, then claimed by its own answer,
    and a second such read with no valid answer times out."""
    env = BeatEnv(dut, SEED + 700)
    await env.start()

    request, response = await env.issue(False, 1, 1, 1)
    if request is not None:
        await misfit_then_valid(env, request, response, [env.misfit(response, 3)], "64 B read, three beats")
        status = await env.read_reg("INT_STATUS")
        env.expect((status >> 7) & 1, f"INT_STATUS {status:#x} without MALFORMED after a malformed response")
        await env.write_reg("INT_STATUS", 1 << 7)

    # Without a valid answer the read times out between T and 1.25T after allocation
    await env.set_class(9, SHORT_CLASS)
    request, response = await env.issue(False, 9, 2, 1)
    if request is not None:
        env.deliver(env.misfit(response, 3))
        period = env.model.cfg.timeout_cycles(SHORT_CLASS)
        await env.wait_for(lambda: request.completed, 2 * period)
        if env.expect(request.completed, "read with only a malformed answer never completed"):
            age = request.complete_cycle - request.accept_cycle
            env.expect(request.code == ErrCode.READ_TIMEOUT,
                       f"read with only a malformed answer completed {error_text(request.code)}")
            earliest = period + ALLOCATION_AFTER_HANDSHAKE
            latest = period * 5 // 4 + ALLOCATION_AFTER_HANDSHAKE
            env.expect(earliest <= age <= latest,
                       f"read timed out {age} cycles after its AR, expected {earliest} to {latest}")
            # Its own answer now comes late and releases the quarantined tag
            env.deliver(response)
            await env.delivered()
            await env.counts("late answer after the timeout")
    await env.end()


@cocotb.test()
async def test_read_error_with_four_beats(dut):
    """A 64 B read answered first by SLVERR, DECERR or status 3 in four beats, each dropped as malformed, and then
    completed OKAY by a one-beat answer."""
    env = BeatEnv(dut, SEED + 701)
    await env.start()
    for status in (RspStatus.SLVERR, RspStatus.DECERR, RspStatus.TIMEOUT):
        request, response = await env.issue(False, 1, 1, 1)
        if request is None:
            break
        await misfit_then_valid(env, request, response, [env.misfit(response, 4, status=status)],
                                f"64 B read, status {status.name} in four beats")
    await env.end()


@cocotb.test()
async def test_write_response_with_four_beats(dut):
    """A 64 B write answered by a write response in four beats: dropped as malformed, then B OKAY from a one-beat answer."""
    env = BeatEnv(dut, SEED + 702)
    await env.start()
    request, response = await env.issue(True, 1, 1, 1)
    if request is not None:
        await misfit_then_valid(env, request, response, [env.misfit(response, 4)], "64 B write, four beats")
    # A four-beat write, too, takes a one-beat answer only
    request, response = await env.issue(True, 2, 2, 4)
    if request is not None:
        await misfit_then_valid(env, request, response, [env.misfit(response, 4), env.misfit(response, 2)],
                                "256 B write")
    await env.end()


@cocotb.test()
async def test_read_okay_with_wrong_beats(dut):
    """A 256 B read answered OKAY with len 3 in two and in five beats, and a 128 B read answered with len 1 in four
    beats, are all dropped as malformed; their own answers then return the right data."""
    env = BeatEnv(dut, SEED + 703)
    await env.start()
    request, response = await env.issue(False, 3, 1, 4)
    if request is not None:
        await misfit_then_valid(env, request, response, [env.misfit(response, 2), env.misfit(response, 5)],
                                "256 B read")
    request, response = await env.issue(False, 4, 2, 2)
    if request is not None:
        await misfit_then_valid(env, request, response, [env.misfit(response, 4)], "128 B read, four beats")
    # Right beats under another len, and the right len with the beats of another read
    request, response = await env.issue(False, 5, 3, 4)
    if request is not None:
        await misfit_then_valid(env, request, response, [env.misfit(response, 2, len=1), env.misfit(response, 1, len=0)],
                                "256 B read, len of a shorter read")

    # Misfits with idle cycles between their beats
    request, response = await env.issue(False, 6, 1, 4)
    if request is not None:
        misfits = [env.misfit(response, 5), env.misfit(response, 3), env.misfit(response, 2, status=RspStatus.SLVERR)]
        for message, gaps in zip(misfits, ([1, 0, 3, 0], [2, 5], [4])):
            message.gaps = gaps
        await misfit_then_valid(env, request, response, misfits, "256 B read, idle cycles inside misfits")

    # A misfit and the genuine answer back to back, so dropping the one must not take beats of the other
    for beats, count in ((4, 2), (4, 5), (1, 3), (2, 1)):
        request, response = await env.issue(False, 7, 2, beats)
        if request is None:
            break
        what = f"{64 * beats} B read, {count}-beat misfit right before its answer"
        env.deliver(env.misfit(response, count))
        env.deliver(response)
        await env.done(request, ErrCode.NONE, what)
        if request.completed:
            env.expect(request.response_data == [data for data, _ in response.beats],
                       f"{what}: the model took other data than the genuine response")
        await env.delivered()
        await env.counts(what)
    await env.end()


class BeatRecorder:
    """Cycles of every VC 1 beat driven on the RX data lane and of every R handshake."""

    def __init__(self, env):
        self.env = env
        self.rx = []
        self.r = []
        self.idle_inside = 0
        self.open = False
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if self.env.in_reset:
                continue
            if int(dut.lk_rx_d_valid.value) and int(dut.lk_rx_d_vc.value) == 1:
                self.rx.append(self.env.cycle)
                self.open = not int(dut.lk_rx_d_eop.value)
            elif self.open:
                self.idle_inside += 1
            if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
                self.r.append(self.env.cycle)


def with_gaps(response, gaps):
    return Message(response.header, response.beats, 1, note="genuine", gaps=list(gaps))


@cocotb.test()
async def test_beats_with_idle_cycles(dut):
    """Valid responses whose beats have idle cycles between them, and messages back to back, are claimed in per-ID
    order with the right data and none counted malformed."""
    env = BeatEnv(dut, SEED + 704)
    await env.start()
    rng = env.rng
    recorder = BeatRecorder(env)

    # Directed: three reads on one ID answered last first, two on another, and a write
    plan = [(False, 2, 1, 4), (False, 2, 2, 2), (False, 2, 3, 3), (False, 3, 1, 4), (False, 3, 2, 1), (True, 4, 3, 1)]
    issued = []
    for write, axi_id, window, beats in plan:
        request, response = await env.issue(write, axi_id, window, beats)
        issued.append((request, response))
    if all(request is not None for request, _ in issued):
        answers = [with_gaps(issued[2][1], [1, 1]), with_gaps(issued[0][1], [3, 0, 7]), issued[1][1],
                   issued[4][1], with_gaps(issued[3][1], [2, 2, 2]), issued[5][1]]
        for message in answers:
            env.deliver(message)
        await env.delivered()
        for request, _ in issued:
            env.expect(request.completed and request.code == ErrCode.NONE,
                       f"request id {request.axi_id} of {request.beats} beats completed {error_text(request.code)}")
        await env.counts("directed answers with idle cycles")
        env.expect(recorder.idle_inside == 18, f"{recorder.idle_inside} idle cycles inside the directed answers, "
                                               f"the test gave 18")

    # Random: answers in any order, idle cycles of 0 to 9 between beats and 0 to 3 between messages
    issued = []
    for index in range(32):
        write = rng.random() < 0.2
        request, response = await env.issue(write, 8 + index % 5, SILENT_WINDOWS[index % 3], rng.randint(1, 4))
        if request is None:
            break
        issued.append((request, response))
    rng.shuffle(issued)
    start = env.cycle + 2
    idle_before, idle_given = recorder.idle_inside, 0
    for request, response in issued:
        gaps = [rng.choice((0, 0, 1, 2, 3, 9)) for _ in range(len(response.beats) - 1)]
        idle_given += sum(gaps)
        env.remote.inject(with_gaps(response, gaps), start)
        start += rng.choice((0, 0, 1, 3))
    await env.delivered()
    for request, _ in issued:
        env.expect(request.completed and request.code == ErrCode.NONE,
                   f"request id {request.axi_id} of {request.beats} beats completed {error_text(request.code)}")
    await env.counts("random answers with idle cycles")
    env.expect(recorder.idle_inside - idle_before == idle_given,
               f"{recorder.idle_inside - idle_before} idle cycles inside the random answers, the test gave {idle_given}")
    env.expect(env.model.counters["rsp_malformed"].high == 0, "the model judged a valid answer malformed")
    await env.end()


# The requirements' read throughput target, 95% of the port rate
RATE_TARGET = 0.95
STREAM_READS = 64


@cocotb.test()
async def test_four_beat_stream(dut):
    """Valid 256 B read answers back to back: the link never waits for RX credit and R keeps the port rate."""
    env = BeatEnv(dut, SEED + 705)
    await env.start()
    dest = window_dest(SILENT_WINDOWS[0])
    held = env.remote.held.setdefault(dest, [])
    for index in range(STREAM_READS):
        env.axi.read(index % 16, env.address(SILENT_WINDOWS[0], 4), 3)
    await env.wait_for(lambda: len(held) == STREAM_READS, 4000)
    env.expect(len(held) == STREAM_READS, f"{len(held)} of {STREAM_READS} reads reached the link")
    await env.cycles(50)

    recorder = BeatRecorder(env)
    env.remote.release_held(dest, env.cycle + 2, spacing=0)
    await env.delivered(extra=100)
    beats = 4 * STREAM_READS
    if env.expect(len(recorder.rx) == beats and len(recorder.r) == beats,
                  f"{len(recorder.rx)} RX beats and {len(recorder.r)} R beats, expected {beats} of each"):
        rx_span = recorder.rx[-1] - recorder.rx[0] + 1
        r_span = recorder.r[-1] - recorder.r[0] + 1
        env.log.info("%d answer beats over %d cycles at RX and %d cycles at R", beats, rx_span, r_span)
        env.expect(rx_span == beats, f"the link took {rx_span} cycles to deliver {beats} beats, so it waited for credit")
        env.expect(beats / r_span >= RATE_TARGET, f"R took {r_span} cycles for {beats} beats, "
                                                  f"{beats / r_span:.3f} of the port rate")
    await env.end()


def inbound_write(env, src, beats, length):
    tag, gen = env.far.allocate(src)
    header = Header(mtype=MsgType.WR_REQ, tag=tag, gen=gen, session=env.far.session[src], src=src, dst=env.src_node,
                    len=length, addr=env.far.region(src) + INBOUND_OFFSET)
    data = [(env.rng.getrandbits(512), FULL_STROBE) for _ in range(beats)]
    return Message(header, data, 0, note=INBOUND_NOTE)


@cocotb.test(skip=not BRIDGE)
async def test_inbound_write_with_wrong_beats(dut):
    """Inbound writes whose beats do not number len+1 reach neither local memory nor the link, and a valid write from
    the same source that follows each is served."""
    env = BeatEnv(dut, SEED + 706)
    await env.start()
    env.preload_ram(PRELOADED_LINES)
    src = 0x132
    master_writes = []

    async def watch_master():
        while True:
            await FallingEdge(dut.clk)
            if not env.in_reset and int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                master_writes.append(env.cycle)

    cocotb.start_soon(watch_master())
    answers = []
    env.link.completer_listeners.insert(0, lambda message, cycle: answers.append((cycle, message.header)))

    for beats, length in ((3, 0), (2, 3), (1, 1), (4, 2), (5, 3)):
        what = f"inbound write with len {length} in {beats} beats"
        aw_before, answered = env.master.aw_count, len(answers)
        env.link.send(inbound_write(env, src, beats, length))
        await env.delivered()
        env.expect(env.master.aw_count == aw_before, f"{what}: AW at m_axi")
        env.expect(not master_writes, f"{what}: W at m_axi in cycle {master_writes[:1]}")
        env.expect(len(answers) == answered, f"{what}: answered with {answers[answered:][:1]}")
        master_writes.clear()

        # A valid write and its read-back from the same source are served as usual
        addr = env.far.region(src) + INBOUND_OFFSET
        write = env.far.write(src, addr, 4)
        await env.wait_for(lambda: write.answered_cycle is not None, 3000)
        env.expect(write.answered_cycle is not None, f"{what}: the valid write behind it was not answered")
        env.expect(env.master.aw_count == aw_before + 1,
                   f"{what}: {env.master.aw_count - aw_before} AW at m_axi for one valid write")
        master_writes.clear()
        read = env.far.read(src, addr, 4)
        await env.wait_for(lambda: read.answered_cycle is not None, 3000)
        env.expect(read.answered_cycle is not None, f"{what}: the read-back behind it was not answered")

    # A misfit and a valid write back to back, so dropping the one must not take beats of the other
    for beats, length in ((2, 3), (3, 0), (4, 1)):
        what = f"inbound write with len {length} in {beats} beats right before a valid one"
        aw_before = env.master.aw_count
        env.link.send(inbound_write(env, src, beats, length))
        write = env.far.write(src, env.far.region(src) + INBOUND_OFFSET, 2)
        await env.wait_for(lambda: write.answered_cycle is not None, 3000)
        env.expect(write.answered_cycle is not None, f"{what}: the valid write was not answered")
        await env.delivered()
        env.expect(env.master.aw_count == aw_before + 1,
                   f"{what}: {env.master.aw_count - aw_before} AW at m_axi for one valid write")
    read = env.far.read(src, env.far.region(src) + INBOUND_OFFSET, 4)
    await env.wait_for(lambda: read.answered_cycle is not None, 3000)
    env.expect(read.answered_cycle is not None, "the last read-back was not answered")
    await env.end()
