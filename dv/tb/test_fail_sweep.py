"""Destination failure, drain start and re-admission swept across every cycle of a request's path."""

import os
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_defs import NUM_TAGS, DestState, ErrCode, LinkState, MsgType
from atl_env import SRC_NODE, window_dest
from atl_fault_env import FaultEnv, FaultModel
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

# Cycles at the ports with nothing stalled, from the interface specification,
# section Destination health (When a request is judged). The reference cycle
# is the AR handshake of a read and the last W beat of a write, and a
# command's cycle is the one in which PREADY is high.
ALLOCATION_AFTER_REFERENCE = {False: 6, True: 6}
SEND_AFTER_ALLOCATION = 5
TX_AFTER_SEND = 1
STATE_AFTER_PREADY = 1

FAIL_WINDOW = 1
OTHER_WINDOW = 2
READ_ID = 5
WRITE_ID = 6
OTHER_ID = 9
WRITE_BEATS = 2

# Offsets k of the command's PREADY cycle from the reference handshake
SWEEP_FIRST = -6
SWEEP_LAST = 20
SWEEP_MARGIN = 4
CALIBRATION_OFFSET = 60

# Cycles from the end of bring-up to the planned request, enough for the
# command to come first at the lowest offset
LEAD = 16

# Drain start and re-admission
NEIGHBOUR_READS = 6
DRAIN_ANSWER_LATENCY = 40
STREAM_ID = 12
QUARANTINED_READS = 4
READMISSION_ANSWER_LATENCY = 60
READMISSION_TAIL = 40
STATUS_PERIOD = 4
RUN_LIMIT = 3000


def walk_code(write):
    return ErrCode.DEST_ABORT_WRITE_UNKNOWN if write else ErrCode.DEST_ABORT_READ


def expected_outcome(write, reference, pready):
    """Code, TX cycle (or None) and allocation cycle that the rule of section Destination health gives."""
    allocation = reference + ALLOCATION_AFTER_REFERENCE[write]
    send = allocation + SEND_AFTER_ALLOCATION
    failed = pready + STATE_AFTER_PREADY
    if allocation >= failed:
        return ErrCode.DEST_FAILED, None, allocation
    if send < failed:
        return walk_code(write), send + TX_AFTER_SEND, allocation
    return ErrCode.NOT_SENT, None, allocation


def boundaries(write):
    """Last offset that gives DEST_FAILED and last that gives NOT_SENT."""
    allocation = ALLOCATION_AFTER_REFERENCE[write]
    send = allocation + SEND_AFTER_ALLOCATION
    return allocation - STATE_AFTER_PREADY, send - STATE_AFTER_PREADY


def sweep_offsets(write):
    last_local, last_unsent = boundaries(write)
    first = min(SWEEP_FIRST, last_local - SWEEP_MARGIN)
    last = max(SWEEP_LAST, last_unsent + SWEEP_MARGIN)
    return list(range(first, last + 1))


class SweepModel(FaultModel):
    """The fault model, judging a request by its destination's state in its allocation cycle.

    The test tells the model in advance in which cycle each state change
    takes effect, so a request accepted on AXI before a command is judged
    by the state it will meet when it allocates.
    """

    def __init__(self, config):
        super().__init__(config)
        self.timeline = {}

    def reset(self, cycle):
        super().reset(cycle)
        self.timeline = {}

    def schedule(self, dest, cycle, state):
        self.timeline.setdefault(dest, []).append((cycle, DestState(state)))
        self.timeline[dest].sort()
        if state != DestState.FAILED:
            return
        live = [entry.request for entry in self.tags
                if entry.state == LinkState.OUTSTANDING and entry.request is not None]
        for request in live + list(self.unsent):
            if request.dest == dest and request.allocation_cycle < cycle and request.dest_failed_cycle is None:
                request.dest_failed_cycle = cycle

    def state_at(self, dest, cycle):
        state = DestState.HEALTHY
        for start, new_state in self.timeline.get(dest, ()):
            if start <= cycle:
                state = new_state
        return state

    def failure_after(self, dest, cycle):
        for start, new_state in self.timeline.get(dest, ()):
            if start > cycle and new_state == DestState.FAILED:
                return start
        return None

    def accept(self, write, axi_id, addr, axlen, size=6, burst=1, lock=0, prot=0, cycle=0, wdata=None, wstrb=None):
        allocation = cycle + ALLOCATION_AFTER_REFERENCE[bool(write)]
        target = self.decode(addr)
        if target is not None:
            self.dests[target[0]].state = self.state_at(target[0], allocation)
        request = super().accept(write, axi_id, addr, axlen, size, burst, lock, prot, cycle, wdata, wstrb)
        request.allocation_cycle = allocation
        if request.link:
            request.dest_failed_cycle = self.failure_after(request.dest, allocation)
        return request

    def drain_done(self, dest, cycle):
        super().drain_done(dest, cycle)
        self.schedule(dest, cycle, DestState.HEALTHY)


@dataclass
class Access:
    setup: int
    ready: int
    value: int
    error: int


class CycleApb:
    """APB accesses placed on chosen cycles, with the cycle of PREADY recorded."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    async def access(self, addr, write=False, data=0, setup=None):
        dut, env = self.dut, self.env
        if setup is None:
            await FallingEdge(dut.clk)
            setup = env.cycle + 1
        elif not await until_falling(env, setup - 1):
            env.fail(f"APB access planned for cycle {setup} started late")
        await RisingEdge(dut.clk)
        dut.apb_paddr.value = addr
        dut.apb_pwrite.value = int(write)
        dut.apb_pwdata.value = data & 0xFFFFFFFF
        dut.apb_pstrb.value = 0xF
        dut.apb_pprot.value = 0
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        for _ in range(RUN_LIMIT):
            await FallingEdge(dut.clk)
            if int(dut.apb_pready.value):
                break
            await RisingEdge(dut.clk)
        else:
            env.fail(f"no PREADY for the APB access to {addr:#x} in {RUN_LIMIT} cycles")
        ready = env.cycle
        value, error = int(dut.apb_prdata.value), int(dut.apb_pslverr.value)
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        return Access(setup, ready, value, error)


async def until_falling(env, cycle):
    """Waits for the falling edge of a cycle; False if that edge has already passed."""
    while True:
        await FallingEdge(env.dut.clk)
        if env.cycle >= cycle:
            return env.cycle == cycle


@dataclass
class Run:
    label: str
    problems: list = field(default_factory=list)

    def check(self, holds, message):
        if not holds:
            self.problems.append(message)
        return holds


class SweepBench:
    def __init__(self, dut, seed):
        self.env = FaultEnv(dut, seed=seed)
        env = self.env
        env.model = SweepModel(env.model.cfg)
        env.model.completion_hooks.append(env.watch_completion)
        env.model.response_hooks.append(env.watch_response)
        self.apb = CycleApb(env)
        self.transmitted = []
        self.answers = []
        env.link.tx_listeners.append(lambda message, cycle: self.transmitted.append(message))
        env.link.rx_listeners.append(self.watch_answer)
        self.sessions = iter(list(range(1, 16)) * 64)
        self.dest = window_dest(FAIL_WINDOW)
        self.other = window_dest(OTHER_WINDOW)
        self.tie_off_master()

    def tie_off_master(self):
        # The bridge build's master sees no inbound request here, so local memory stays idle
        dut = self.env.dut
        if not dut._name.startswith("atl_bridge"):
            return
        for name in ("awready", "wready", "arready"):
            getattr(dut, f"m_axi_{name}").value = 1
        for name in ("bvalid", "rvalid", "bid", "bresp", "rid", "rdata", "rresp", "rlast"):
            getattr(dut, f"m_axi_{name}").value = 0

    def watch_answer(self, message, cycle):
        if message.header.mtype == MsgType.DRAIN_ANSWER:
            self.answers.append(cycle)

    def reg(self, name):
        return self.env.regs[name]

    def command_word(self, dest, kind):
        return (kind << self.reg("DEST_CMD_KIND_SHIFT")) | dest

    async def bring_up(self):
        env = self.env
        await env.reset()
        await env.wait_ready()
        await env.set_map(FAIL_WINDOW, True, self.dest)
        await env.set_map(OTHER_WINDOW, True, self.other)
        await env.set_session(next(self.sessions))
        env.remote.behavior[self.other] = Behavior(latency=(20, 20))
        await env.wait_for(lambda: env.link.tx_credits[0] >= 16, 200)
        self.transmitted = []
        self.answers = []
        self.completed_before = env.axi.completed

    def address(self, window, index=0):
        return (window << 30) + 0x1000 * (index + 1)

    def present(self, write, window, axi_id, index=0):
        axi = self.env.axi
        if write:
            axi.write(axi_id, self.address(window, index), WRITE_BEATS - 1)
        else:
            axi.read(axi_id, self.address(window, index), 0)

    def request_messages(self, dest):
        return [message for message in self.transmitted
                if message.header.dst == dest and message.header.mtype in (MsgType.RD_REQ, MsgType.WR_REQ)]

    def markers(self):
        return [message for message in self.transmitted if message.header.mtype == MsgType.DRAIN_MARKER]

    async def command(self, dest, kind, setup=None):
        return await self.apb.access(self.reg("DEST_CMD"), True, self.command_word(dest, kind), setup)

    async def dest_status(self, dest):
        await self.apb.access(self.reg("DEST_SEL"), True, dest)
        access = await self.apb.access(self.reg("DEST_STATUS"))
        return DestState(access.value & 3), bool((access.value >> 8) & 1), access

    async def wait_idle_command(self, dest, run, limit=2000):
        """Waits until the command and any walk of the destination have finished."""
        start = self.env.cycle
        while self.env.cycle - start < limit:
            busy = (await self.apb.access(self.reg("DEST_CMD"))).value >> 31
            state, walking, _ = await self.dest_status(dest)
            if not busy and not walking:
                return state
        run.check(False, f"command or walk of {dest:#x} still busy after {limit} cycles")
        return None

    async def counters(self, names):
        values = {}
        for name in names:
            values[name] = (await self.apb.access(self.reg(name))).value
        return values

    async def log_records(self):
        count = (await self.apb.access(self.reg("LOG_STATUS"))).value & self.reg("LOG_STATUS_COUNT_MASK")
        dests = []
        for _ in range(count):
            dests.append((await self.apb.access(self.reg("LOG_DEST"))).value & self.reg("LOG_DEST_DEST_MASK"))
            await self.apb.access(self.reg("LOG_POP"), True, 1)
        return dests

    async def tag_count(self):
        value = (await self.apb.access(self.reg("TAG_COUNT"))).value
        return value & 0x3FF, (value >> 16) & 0x3FF

    def take_errors(self, run):
        run.problems.extend(self.env.errors)
        self.env.errors.clear()

    def report(self, run):
        for problem in run.problems:
            self.env.expect(False, f"{run.label}: {problem}")


@dataclass
class Outcome:
    run: Run
    present: int = None
    reference: int = None
    offset: int = None
    code: ErrCode = None
    sent: int = None
    queued: int = 0


def code_name(code):
    return code.name if code is not None else "none"


async def fail_once(bench, write, offset, delay=None):
    """One request to the destination, FORCE_FAIL with PREADY `offset` cycles after its reference handshake.

    Without a delay the run takes the request's reference handshake to be in
    the cycle it is presented, and the caller learns the real delay from it.
    """
    env = bench.env
    kind = "write" if write else "read"
    outcome = Outcome(Run(f"{kind}, FORCE_FAIL at handshake {offset:+d}"))
    run = outcome.run
    await bench.bring_up()
    dest = bench.dest
    env.remote.behavior[dest] = Behavior(silent=True)
    axi_id = WRITE_ID if write else READ_ID

    outcome.present = env.cycle + LEAD
    planned = outcome.present + (delay or 0)
    pready = planned + offset
    env.model.schedule(dest, pready + STATE_AFTER_PREADY, DestState.FAILED)
    command = cocotb.start_soon(bench.command(dest, env.regs["HCMD_FORCE_FAIL"], setup=pready - 2))
    await until_falling(env, outcome.present - 1)
    bench.present(write, FAIL_WINDOW, axi_id)

    await env.wait_for(lambda: env.model.order.get((write, axi_id)), 200)
    if not run.check(env.model.order.get((write, axi_id)), "request not taken on AXI"):
        command.cancel()
        bench.take_errors(run)
        return outcome
    request = env.model.order[(write, axi_id)][-1]
    access = await command
    outcome.reference = request.accept_cycle
    outcome.offset = access.ready - outcome.reference
    run.check(not access.error, "FORCE_FAIL answered with PSLVERR")
    run.check(access.ready == pready, f"PREADY in cycle {access.ready}, planned {pready} "
              f"({access.ready - access.setup - 1} wait states)")
    if delay is not None:
        run.check(outcome.reference == planned, f"reference handshake in cycle {outcome.reference}, planned {planned}")
    await env.wait_for(lambda: request.completed, RUN_LIMIT)
    run.check(request.completed, "request never completed")
    state = await bench.wait_idle_command(dest, run)
    await env.cycles(40)

    # Outcome against the rule
    code, transmit, allocation = expected_outcome(write, outcome.reference, access.ready)
    outcome.code = ErrCode(request.code) if request.code is not None else None
    sent = bench.request_messages(dest)
    outcome.sent = sent[0].sop_cycle - outcome.reference if sent else None
    where = (f"handshake {outcome.reference}, allocation {allocation}, "
             f"first FAILED cycle {access.ready + STATE_AFTER_PREADY}, sent at handshake + {outcome.sent}")
    run.check(outcome.code == code, f"completed {code_name(outcome.code)}, expected {code.name} ({where})")
    run.check(len(sent) == int(transmit is not None),
              f"{len(sent)} request messages on the link, expected {int(transmit is not None)} ({where})")
    if transmit is not None and sent:
        run.check(sent[0].sop_cycle == transmit,
                  f"request on the TX lane in cycle {sent[0].sop_cycle}, expected {transmit} ({where})")
    completions = env.axi.completed - bench.completed_before
    run.check(completions == 1, f"{completions} completions on AXI for one request")
    run.check(state == DestState.FAILED, f"destination {code_name(state)} after the walk")

    # Counters, tags and log as the code says
    values = await bench.counters(("CNT_LOCAL_DEST_FAILED", "CNT_NOT_SENT", "CNT_DEST_ABORT", "CNT_DEST_FAILED"))
    aborted = int(code == walk_code(write))
    wanted = {"CNT_LOCAL_DEST_FAILED": int(code == ErrCode.DEST_FAILED), "CNT_NOT_SENT": int(code == ErrCode.NOT_SENT),
              "CNT_DEST_ABORT": aborted, "CNT_DEST_FAILED": 1}
    wrong = {name: (values[name], wanted[name]) for name in wanted if values[name] != wanted[name]}
    run.check(not wrong, f"counters (read, expected) {wrong}")
    free, held = await bench.tag_count()
    run.check((free, held) == (NUM_TAGS - aborted, aborted),
              f"TAG_COUNT {free} free and {held} quarantined, expected {aborted} quarantined")
    records = await bench.log_records()
    run.check(records == [dest], f"error log holds records for {records}, expected one for {dest:#x}")
    bench.take_errors(run)
    return outcome


def check_shape(env, label, outcomes, order, expected_last):
    """The codes across the offsets run through `order` once, switching after the expected offsets."""
    offsets = sorted(outcomes)
    codes = [outcomes[offset].code for offset in offsets]
    env.expect(all(code in order for code in codes),
               f"{label}: codes outside {[code.name for code in order]}: "
               f"{ {offset: code_name(outcomes[offset].code) for offset in offsets} }")
    ranks = [order.index(code) for code in codes if code in order]
    env.expect(ranks == sorted(ranks), f"{label}: codes do not change monotonically with the offset: "
               f"{[(offset, code_name(outcomes[offset].code)) for offset in offsets]}")
    last = []
    for code in order[:-1]:
        seen = [offset for offset in offsets if outcomes[offset].code == code]
        last.append(max(seen) if seen else None)
    env.expect(last == list(expected_last), f"{label}: last offsets of {[code.name for code in order[:-1]]} "
               f"are {last}, expected {list(expected_last)}")
    return last


async def fail_sweep(bench, write):
    env = bench.env
    kind = "write" if write else "read"
    calibration = await fail_once(bench, write, CALIBRATION_OFFSET)
    bench.report(calibration.run)
    if calibration.reference is None:
        env.check_findings()
        return
    delay = calibration.reference - calibration.present

    outcomes = {}
    for offset in sweep_offsets(write):
        outcome = await fail_once(bench, write, offset, delay)
        outcome.run.check(outcome.offset == offset, f"command landed at offset {outcome.offset}")
        outcomes[offset] = outcome
        env.log.info("%s: %s, sent at handshake + %s", outcome.run.label, code_name(outcome.code), outcome.sent)
        bench.report(outcome.run)

    order = [ErrCode.DEST_FAILED, ErrCode.NOT_SENT, walk_code(write)]
    last = check_shape(env, f"{kind} sweep", outcomes, order, boundaries(write))
    sent = sorted({outcome.sent for outcome in outcomes.values() if outcome.sent is not None})
    expected_sent = ALLOCATION_AFTER_REFERENCE[write] + SEND_AFTER_ALLOCATION + TX_AFTER_SEND
    env.expect(sent == [expected_sent], f"{kind} sweep: requests sent at handshake + {sent}, expected {expected_sent}")
    print(f"fail_sweep {kind}: DEST_FAILED up to offset {last[0]}, NOT_SENT up to {last[1]}, "
          f"{walk_code(write).name} after, sent at handshake + {sent}")
    env.check_findings()


async def drain_once(bench, offset, delay=None):
    """A FAILED destination gets START_DRAIN with PREADY `offset` cycles after a read to it is taken.

    Reads to another destination are taken in the cycles around it, so that
    some are still queued when the marker enters the request queue.
    """
    env = bench.env
    outcome = Outcome(Run(f"START_DRAIN at handshake {offset:+d}"))
    run = outcome.run
    await bench.bring_up()
    dest = bench.dest
    env.remote.marker_latency[dest] = DRAIN_ANSWER_LATENCY
    forced = await bench.command(dest, env.regs["HCMD_FORCE_FAIL"])
    env.model.schedule(dest, forced.ready + STATE_AFTER_PREADY, DestState.FAILED)
    state = await bench.wait_idle_command(dest, run)
    run.check(state == DestState.FAILED, f"destination {code_name(state)} after FORCE_FAIL")
    first_serial = env.model.serial
    bench.transmitted = []

    outcome.present = env.cycle + LEAD
    planned = outcome.present + (NEIGHBOUR_READS + 1 if delay is None else delay)
    pready = planned + offset
    drain_cycle = pready + STATE_AFTER_PREADY
    env.model.schedule(dest, drain_cycle, DestState.DRAINING)
    command = cocotb.start_soon(bench.command(dest, env.regs["HCMD_START_DRAIN"], setup=pready - 2))
    await until_falling(env, outcome.present - 1)
    for index in range(NEIGHBOUR_READS):
        bench.present(False, OTHER_WINDOW, OTHER_ID, index)

    # A marker can take an ingress cycle, so an idle cycle ahead of the read
    # keeps its handshake on the planned cycle
    await until_falling(env, outcome.present + NEIGHBOUR_READS)
    bench.present(False, FAIL_WINDOW, READ_ID)
    for index in range(NEIGHBOUR_READS, 2 * NEIGHBOUR_READS):
        bench.present(False, OTHER_WINDOW, OTHER_ID, index)

    access = await command
    run.check(not access.error, "START_DRAIN answered with PSLVERR")
    run.check(access.ready == pready, f"PREADY in cycle {access.ready}, planned {pready}")
    await env.wait_for(env.quiet, RUN_LIMIT)
    reached = None
    for _ in range(RUN_LIMIT // 8):
        state, walking, _ = await bench.dest_status(dest)
        if state == DestState.HEALTHY:
            reached = env.cycle
            env.drain_done(dest)
            break
    run.check(reached is not None, f"destination {code_name(state)} long after its drain answer")
    await env.cycles(40)

    requests = [request for request in env.model.history if request.serial > first_serial]
    run.check(len(requests) == 2 * NEIGHBOUR_READS + 1,
              f"{len(requests)} of {2 * NEIGHBOUR_READS + 1} requests completed")
    target = [request for request in requests if request.dest == dest]
    if run.check(len(target) == 1, f"{len(target)} completions for the read to the draining destination"):
        request = target[0]
        outcome.reference = request.accept_cycle
        outcome.offset = access.ready - outcome.reference
        outcome.code = ErrCode(request.code)
        if delay is not None:
            run.check(outcome.reference == planned, f"reference handshake in cycle {outcome.reference}, planned {planned}")
        run.check(outcome.code == ErrCode.DEST_FAILED,
                  f"read allocated in cycle {request.allocation_cycle} completed {outcome.code.name}, expected "
                  f"DEST_FAILED (FAILED until cycle {drain_cycle}, DRAINING from it)")
    run.check(not bench.request_messages(dest), "a request to the draining destination went on the link")
    others = [request for request in requests if request.dest == bench.other]
    run.check(all(request.code == ErrCode.NONE for request in others),
              f"reads to the healthy destination completed {[code_name(ErrCode(r.code)) for r in others]}")

    # The marker goes out behind every request allocated before the drain start
    markers = bench.markers()
    if run.check(len(markers) == 1, f"{len(markers)} drain markers on the link"):
        marker = markers[0]
        header = marker.header
        run.check((header.dst, header.src, header.session) == (dest, SRC_NODE, env.session),
                  f"marker header {header}")
        sent_at = {message.header.addr: message.sop_cycle for message in bench.request_messages(bench.other)}
        for request in others:
            if request.allocation_cycle < drain_cycle:
                sop = sent_at.get(request.offset)
                if sop is not None and sop >= drain_cycle:
                    outcome.queued += 1
                run.check(sop is not None and sop < marker.sop_cycle,
                          f"read allocated in cycle {request.allocation_cycle}, before the drain start in "
                          f"{drain_cycle}, sent in cycle {sop}, marker in cycle {marker.sop_cycle}")

    values = await bench.counters(("CNT_LOCAL_DEST_FAILED", "CNT_DRAIN_DONE", "CNT_DRAIN_TIMEOUT", "CNT_DEST_FAILED"))
    wanted = {"CNT_LOCAL_DEST_FAILED": 1, "CNT_DRAIN_DONE": 1, "CNT_DRAIN_TIMEOUT": 0, "CNT_DEST_FAILED": 1}
    wrong = {name: (values[name], wanted[name]) for name in wanted if values[name] != wanted[name]}
    run.check(not wrong, f"counters (read, expected) {wrong}")
    free, held = await bench.tag_count()
    run.check((free, held) == (NUM_TAGS, 0), f"TAG_COUNT {free} free and {held} quarantined after the drain")
    bench.take_errors(run)
    return outcome


async def drain_sweep(bench):
    env = bench.env
    calibration = await drain_once(bench, CALIBRATION_OFFSET)
    bench.report(calibration.run)
    if calibration.reference is None:
        env.check_findings()
        return
    delay = calibration.reference - calibration.present

    outcomes = {}
    for offset in sweep_offsets(False):
        outcome = await drain_once(bench, offset, delay)
        outcome.run.check(outcome.offset == offset, f"command landed at offset {outcome.offset}")
        outcomes[offset] = outcome
        env.log.info("%s: %s, %d earlier reads still queued", outcome.run.label, code_name(outcome.code),
                     outcome.queued)
        bench.report(outcome.run)
    check_shape(env, "drain sweep", outcomes, [ErrCode.DEST_FAILED], [])

    # Without earlier reads still queued at the drain start the marker order goes untested
    queued = [offset for offset in sorted(outcomes) if outcomes[offset].queued]
    env.expect(queued, "drain sweep: no run started the drain with an earlier read still queued")
    print(f"fail_sweep drain start: offsets {min(outcomes)} to {max(outcomes)}, codes "
          f"{sorted({code_name(outcome.code) for outcome in outcomes.values()})}, earlier reads queued at the "
          f"drain start at offsets {queued}")
    env.check_findings()


async def readmission(bench, phase):
    """One read a cycle to a draining destination across its drain answer and release walk.

    DEST_STATUS is read every few cycles beside the stream, starting `phase`
    cycles later than in the first run. Returns the cycles of the answer and
    of the switch, and the status reads, each relative to the answer.
    """
    env = bench.env
    run = Run(f"re-admission, status reads at phase {phase}")
    await bench.bring_up()
    dest = bench.dest
    env.remote.behavior[dest] = Behavior(silent=True)
    for index in range(QUARANTINED_READS):
        bench.present(False, FAIL_WINDOW, READ_ID, index)
    await env.wait_for(lambda: len(env.remote.held.get(dest, [])) == QUARANTINED_READS, 500)
    forced = await bench.command(dest, env.regs["HCMD_FORCE_FAIL"])
    env.model.schedule(dest, forced.ready + STATE_AFTER_PREADY, DestState.FAILED)
    await env.wait_for(env.quiet, RUN_LIMIT)
    await bench.wait_idle_command(dest, run)
    free, held = await bench.tag_count()
    run.check(held == QUARANTINED_READS, f"{held} tags quarantined after the failure, expected {QUARANTINED_READS}")

    # The held responses never come, so only the drain releases the tags
    env.remote.held.pop(dest, None)
    env.remote.behavior[dest] = Behavior(latency=(20, 20))
    env.remote.marker_latency[dest] = READMISSION_ANSWER_LATENCY
    await bench.apb.access(bench.reg("DEST_SEL"), True, dest)
    first_serial = env.model.serial
    started = await bench.command(dest, env.regs["HCMD_START_DRAIN"])
    drain_cycle = started.ready + STATE_AFTER_PREADY
    env.model.schedule(dest, drain_cycle, DestState.DRAINING)

    streaming = {"on": True, "count": 0}

    async def stream():
        while streaming["on"]:
            while env.axi.ar.count() < 2:
                bench.present(False, FAIL_WINDOW, STREAM_ID, QUARANTINED_READS + streaming["count"] % 512)
                streaming["count"] += 1
            await FallingEdge(env.dut.clk)

    feeder = cocotb.start_soon(stream())

    # Status reads of the state beside the stream, each taken in its first access cycle
    statuses = []
    healthy_at = None
    await env.cycles(phase)
    start = env.cycle
    while env.cycle - start < RUN_LIMIT:
        access = await bench.apb.access(bench.reg("DEST_STATUS"))
        statuses.append((access.setup + 1, DestState(access.value & 3)))
        if statuses[-1][1] == DestState.HEALTHY and healthy_at is None:
            healthy_at = env.cycle
        if healthy_at is not None and env.cycle - healthy_at >= READMISSION_TAIL:
            break
    streaming["on"] = False
    await feeder
    if run.check(healthy_at is not None, f"destination never HEALTHY within {RUN_LIMIT} cycles of START_DRAIN"):
        env.drain_done(dest)
    await env.wait_for(env.quiet, RUN_LIMIT)
    await env.cycles(40)

    # One switch from DEST_FAILED to the link, in allocation order
    stream_requests = sorted((request for request in env.model.history
                              if request.serial > first_serial and request.axi_id == STREAM_ID),
                             key=lambda request: request.allocation_cycle)
    run.check(len(stream_requests) == streaming["count"],
              f"{len(stream_requests)} of {streaming['count']} streamed reads completed")
    codes = [ErrCode(request.code) for request in stream_requests]
    local = [request for request in stream_requests if request.code == ErrCode.DEST_FAILED]
    served = [request for request in stream_requests if request.code == ErrCode.NONE]
    run.check(len(local) + len(served) == len(stream_requests),
              f"codes other than DEST_FAILED and NONE: {sorted({code.name for code in codes})}")
    run.check(local and served, f"{len(local)} reads failed and {len(served)} served, the stream missed the switch")
    switches = sum(1 for before, after in zip(codes, codes[1:]) if before != after)
    run.check(switches == 1 and codes[:1] == [ErrCode.DEST_FAILED],
              f"{switches} changes of code along the stream, starting with {code_name(codes[0]) if codes else 'none'}")
    cycles = [request.allocation_cycle for request in stream_requests]
    run.check(all(after == before + 1 for before, after in zip(cycles, cycles[1:])),
              "the stream was not taken one read a cycle")
    run.check(all(request.send_cycle is not None for request in served), "a served read was not seen on the link")
    result = None
    if local and served and switches == 1:
        switch = served[0].allocation_cycle
        answers = bench.answers
        arrival = answers[0] if answers else None
        run.check(len(answers) == 1, f"{len(answers)} drain answers reached the block")
        run.check(arrival is not None and switch >= arrival,
                  f"first read to the link allocated in cycle {switch}, drain answer arrived in cycle {arrival}")
        wrong = [(cycle, state.name) for cycle, state in statuses
                 if (state == DestState.HEALTHY) != (cycle >= switch)
                 or state not in (DestState.DRAINING, DestState.HEALTHY)]
        run.check(not wrong, f"DEST_STATUS against the switch in cycle {switch}: {wrong}")
        if arrival is not None:
            result = (switch - arrival, [(cycle - arrival, state) for cycle, state in statuses], len(local), len(served))

    values = await bench.counters(("CNT_DRAIN_DONE", "CNT_DRAIN_TIMEOUT", "CNT_LOCAL_DEST_FAILED"))
    wanted = {"CNT_DRAIN_DONE": 1, "CNT_DRAIN_TIMEOUT": 0, "CNT_LOCAL_DEST_FAILED": len(local)}
    wrong = {name: (values[name], wanted[name]) for name in wanted if values[name] != wanted[name]}
    run.check(not wrong, f"counters (read, expected) {wrong}")
    free, held = await bench.tag_count()
    run.check((free, held) == (NUM_TAGS, 0), f"TAG_COUNT {free} free and {held} quarantined after the drain")
    bench.take_errors(run)
    bench.report(run)
    return result


async def readmission_phases(bench):
    """Runs the stream once per phase of the status reads, so that together they read every cycle."""
    env = bench.env
    results = {}
    for phase in range(STATUS_PERIOD):
        results[phase] = await readmission(bench, phase)
    done = {phase: result for phase, result in results.items() if result is not None}
    if env.expect(len(done) == STATUS_PERIOD, f"re-admission: {STATUS_PERIOD - len(done)} runs without a switch"):
        switches = {result[0] for result in done.values()}
        env.expect(len(switches) == 1, f"re-admission: the switch moves between runs, at answer + {sorted(switches)}")
        readings = sorted(reading for result in done.values() for reading in result[1])
        draining = [cycle for cycle, state in readings if state == DestState.DRAINING]
        healthy = [cycle for cycle, state in readings if state == DestState.HEALTHY]
        last_draining = max(draining) if draining else None
        first_healthy = min(healthy) if healthy else None
        switch = min(switches)
        env.expect((last_draining, first_healthy) == (switch - 1, switch),
                   f"re-admission: DEST_STATUS reads DRAINING last at answer + {last_draining} and HEALTHY first at "
                   f"answer + {first_healthy}, the first read to the link is allocated at answer + {switch}")
        local, served = done[0][2], done[0][3]
        print(f"fail_sweep re-admission: first read to the link allocated {switch} cycles after the drain answer "
              f"arrived, DEST_STATUS DRAINING last at answer + {last_draining} and HEALTHY first at answer + "
              f"{first_healthy}, {local} DEST_FAILED and {served} served in the first run")
    env.check_findings()


@cocotb.test()
async def test_fail_sweep_read(dut):
    """A 64 B read meets FORCE_FAIL of its destination at every cycle from before its allocation to after its send."""
    bench = SweepBench(dut, SEED + 900)
    await fail_sweep(bench, write=False)


@cocotb.test()
async def test_fail_sweep_write(dut):
    """A 128 B write meets FORCE_FAIL of its destination at every cycle from before its allocation to after its send."""
    bench = SweepBench(dut, SEED + 901)
    await fail_sweep(bench, write=True)


@cocotb.test()
async def test_drain_start_sweep(dut):
    """START_DRAIN lands at every cycle around a read to the failed destination, amid reads to another."""
    bench = SweepBench(dut, SEED + 902)
    await drain_sweep(bench)


@cocotb.test()
async def test_readmission_stream(dut):
    """One read a cycle to a draining destination switches once from DEST_FAILED to the link, after the answer."""
    bench = SweepBench(dut, SEED + 903)
    await readmission_phases(bench)
