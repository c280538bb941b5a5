"""Low-power handshake at the top level of either build."""

import os
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_env import window_dest
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

# Cycles between the last port activity and lp_req that we allow beyond IDLE_CYCLES,
# for queues to drain and credits to settle
IDLE_SLACK = 40


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(env.dut.clk)
    env.fail(f"{what} not seen within {limit} cycles")
    return False


def busy(env):
    return bool(env.model.outstanding() or env.model.quarantined_count() or env.far.open
                or not env.link.rx_idle() or not env.remote.idle())


async def watch_busy(env):
    """lp_req must not rise while any request is open on either side."""
    previous = 0
    while True:
        await RisingEdge(env.dut.clk)
        request = int(env.dut.lp_req.value)
        # A request taken at the very edge where lp_req rises could not have stopped it
        settled = env.cycle - 1
        arrived = [item for item in env.far.open.values()
                   if item.arrival_cycle is not None and item.arrival_cycle < settled]
        accepted = [item for item in env.model.outstanding() if item.accept_cycle < settled]
        if request and not previous and (accepted or env.model.quarantined_count() or arrived):
            env.fail(f"lp_req rose at cycle {env.cycle} with requests open or tags quarantined")
        previous = request


async def start(dut, seed, idle_cycles=None):
    env = BridgeEnv(dut, seed=seed, memory="hand", read_latency=(5, 20), write_latency=(5, 20))
    await env.bring_up(windows=4)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(20, 40))
    if idle_cycles is not None:
        await env.write_reg("IDLE_CYCLES", idle_cycles)
    cocotb.start_soon(watch_busy(env))
    return env


def inbound(env):
    request = env.far.read(FAR_SOURCES[0], env.far.region(FAR_SOURCES[0]) + 0x40 * env.rng.randrange(64), 1)
    return request


def outbound(env):
    env.axi.read(env.rng.randrange(8), (env.rng.randrange(4) << 30) + 0x40 * env.rng.randrange(64), 0)


async def reach_low_power(env, limit=3000):
    await wait_for(env, lambda: not busy(env), limit, "quiet ports")
    await wait_for(env, lambda: int(env.dut.lp_ack.value) and int(env.dut.lp_req.value), limit,
                   "lp_req and lp_ack both high")


async def settle(env, limit=3000):
    await wait_for(env, lambda: not busy(env) and not int(env.dut.lp_ack.value), limit, "requests answered")


@cocotb.test()
async def test_power_idle_entry(dut):
    """lp_req rises IDLE_CYCLES after the last activity, at the reset value and at a programmed one."""
    env = await start(dut, SEED + 200)
    for idle_cycles, traffic in ((64, 40), (300, 40), (16, 10)):
        if idle_cycles != 64:
            await env.write_reg("IDLE_CYCLES", idle_cycles)
        await settle(env)
        rises = len(env.power.rises)
        for _ in range(traffic):
            env.random_request(list(range(8)), list(range(4)))
            if env.bridge:
                env.far.random_request()
            await env.cycles(env.rng.randint(0, 6))
        await wait_for(env, lambda: len(env.power.rises) > rises, 20000, f"lp_req with IDLE_CYCLES {idle_cycles}")
        if len(env.power.rises) > rises:
            cycle, gap = env.power.rises[-1]
            env.log.info("IDLE_CYCLES %d: lp_req rose %d cycles after the last activity", idle_cycles, gap)
            # lp_req is a flop, so it rises a cycle after the last of the idle
            # cycles. Every port activity but a completer answer on the TX lane
            # shows the block busy in its own cycle. An answer there only shows
            # that the block was busy in the cycle before.
            least = idle_cycles if env.power.rises_after_answer[-1] else idle_cycles + 1
            if not least <= gap <= idle_cycles + IDLE_SLACK:
                env.fail(f"lp_req rose {gap} cycles after the last port activity with IDLE_CYCLES {idle_cycles}")
        await wait_for(env, lambda: int(dut.lp_ack.value), 100, "lp_ack")
        # Low-power state is held while nothing happens
        await env.cycles(idle_cycles + 200)
        if not int(dut.lp_req.value):
            env.fail(f"lp_req fell with no activity (IDLE_CYCLES {idle_cycles})")
        outbound(env)
        await settle(env)
    await env.finish_bridge()


async def sweep_entry(env, event, label):
    """One event at each cycle from three before lp_req rises to well into the low-power state."""
    phases = set()
    gap = None
    for offset in [None] + list(range(-3, env.link.lp_ack_delay + 6)):
        # Wake up, go quiet, and place the event relative to the rise of lp_req
        event(env)
        await settle(env)
        rises = len(env.power.rises)
        if offset is None or offset >= 0:
            await wait_for(env, lambda: len(env.power.rises) > rises, 5000, f"lp_req before {label}")
            if len(env.power.rises) == rises:
                continue
            rise, gap = env.power.rises[-1]
            if offset is None:
                continue
            target = rise + offset
        else:
            # Before the rise we go by the idle count seen in the iteration before
            target = env.power.last_activity + gap + offset
        while env.cycle < target:
            await RisingEdge(env.dut.clk)
        phase = (int(env.dut.lp_req.value), int(env.dut.lp_ack.value))
        phases.add(phase)
        event(env)
        await settle(env)
        env.log.info("%s at offset %d landed in phase lp_req=%d lp_ack=%d", label, offset, *phase)
    missing = {(1, 0), (1, 1)} - phases
    if missing:
        env.fail(f"{label} sweep never landed in phases {sorted(missing)}")


@cocotb.test()
async def test_power_entry_inbound(dut):
    """An inbound request in every cycle of low-power entry is answered, and nothing is sent early."""
    env = await start(dut, SEED + 201, idle_cycles=24)
    await sweep_entry(env, inbound, "RX beat")
    await env.finish_bridge()


@cocotb.test()
async def test_power_entry_axi(dut):
    """An AXI request in every cycle of low-power entry completes."""
    env = await start(dut, SEED + 202, idle_cycles=24)
    await sweep_entry(env, outbound, "AXI request")
    await env.finish_bridge()


@cocotb.test()
async def test_power_exit(dut):
    """A second event in every cycle of the exit that a first one started, both ways round."""
    env = await start(dut, SEED + 203, idle_cycles=24)
    for first, second, label in ((outbound, inbound, "AXI then RX"), (inbound, outbound, "RX then AXI"),
                                 (outbound, outbound, "AXI then AXI"), (inbound, inbound, "RX then RX")):
        for delay in range(0, 8):
            await settle(env)
            await reach_low_power(env)
            first(env)
            await env.cycles(delay)
            second(env)
            await settle(env)
        env.log.info("%s swept", label)
    await env.finish_bridge()


@cocotb.test()
async def test_power_link_leaves(dut):
    """The link drops lp_ack on its own; lp_req follows and the block can enter again."""
    env = await start(dut, SEED + 204, idle_cycles=24)
    for round_index in range(3):
        await settle(env)
        await reach_low_power(env)
        falls = len(env.power.falls)
        delay = env.link.lp_ack_delay
        env.link.lp_ack_delay = 1 << 30
        env.link.lp_ack = 0
        await wait_for(env, lambda: len(env.power.falls) > falls, 16, "lp_req after the link left")
        # lp_req may rise again during the random wait, so rises count from its fall
        rises = len(env.power.rises)
        await env.cycles(env.rng.randint(0, 30))
        env.link.lp_ack_delay = delay
        if round_index == 1:
            outbound(env)
            rises = len(env.power.rises)
        await settle(env)
        await wait_for(env, lambda: len(env.power.rises) > rises, 2000, "lp_req again after the link left")
    await env.finish_bridge()


@cocotb.test()
async def test_power_quarantine_holds(dut):
    """A quarantined tag keeps lp_req low until its late response releases it."""
    env = await start(dut, SEED + 205, idle_cycles=24)
    dest = window_dest(1)
    env.remote.behavior[dest] = Behavior(latency=(20, 40), silent=True)
    env.axi.read(3, (1 << 30) + 0x80, 0)
    period = env.model.cfg.timeout_cycles(0)
    await wait_for(env, lambda: env.model.quarantined_count() == 1, period * 2, "timeout of the silent read")
    for _ in range(600):
        await RisingEdge(dut.clk)
        if int(dut.lp_req.value):
            env.fail(f"lp_req rose at cycle {env.cycle} with a tag quarantined")
            break
    env.remote.behavior[dest] = Behavior(latency=(20, 40))
    env.remote.release_held(dest, env.cycle + 5)
    await wait_for(env, lambda: env.model.quarantined_count() == 0, 500, "late release")
    rises = len(env.power.rises)
    await wait_for(env, lambda: len(env.power.rises) > rises, 2000, "lp_req after the late release")
    await env.finish_bridge()


# Single requests against a small IDLE_CYCLES

SINGLE_ID = 5
SINGLE_GAPS = range(21)

# Fixed, so that the response side of every request takes the same time
SINGLE_LATENCY = (24, 24)

# AxVALID to the request's first cycle on the TX port when nothing stalls: 6 to
# allocation, 5 to the head of the request queue and 1 to the port. The W beat
# of a write presented with its AW is taken a cycle after the AW, so a write
# takes one more.
UNSTALLED_SEND = {False: 12, True: 13}
ALLOCATION_TO_PORT = 6
SLOW_WAKE = 10


class SingleRequest:
    def __init__(self, write, issue):
        self.write = write
        self.issue = issue
        self.valid = None
        self.taken = None
        self.last_w = None
        self.sent = None
        self.response = None
        self.done = None

    def describe(self):
        kind = "write" if self.write else "read"
        return (f"{kind} with AxVALID in {self.valid}, taken in {self.taken}, sent in {self.sent}, "
                f"response in {self.response}, completed in {self.done}")


class SingleRequestTrace:
    """Port events of one request at a time, sampled at the falling edge.

    The next request of the plan is queued at the falling edge a gap after the
    previous completion, so its AxVALID rises exactly gap + 1 cycles after that
    completion. Doing both in one coroutine keeps the gap exact.
    """

    def __init__(self, env):
        self.env = env
        self.requests = []
        self.power = {}
        self.plan = deque()
        self.next_issue = None
        self.next_write = False

    def open_request(self):
        if self.requests and self.requests[-1].done is None:
            return self.requests[-1]
        return None

    def busy(self):
        return bool(self.plan) or self.next_issue is not None or self.open_request() is not None

    def start(self, write, cycle):
        self.next_write = write
        self.next_issue = cycle

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if self.env.in_reset or self.env.cycle == 0:
                continue
            cycle = self.env.cycle
            self.power[cycle] = (int(dut.lp_req.value), int(dut.lp_ack.value))
            self.sample(cycle)
            if self.next_issue == cycle:
                self.issue(cycle)

    def issue(self, cycle):
        self.next_issue = None
        request = SingleRequest(self.next_write, cycle)
        self.requests.append(request)
        addr = 0x40 * (len(self.requests) % 64)
        if request.write:
            self.env.axi.write(SINGLE_ID, addr, 0)
        else:
            self.env.axi.read(SINGLE_ID, addr, 0)

    def sample(self, cycle):
        dut = self.env.dut
        fail = self.env.fail

        def high(name):
            return bool(int(getattr(dut, name).value))

        request = self.open_request()
        valid = "s_axi_awvalid" if request is not None and request.write else "s_axi_arvalid"
        if request is not None and request.valid is None and high(valid):
            request.valid = cycle
            if cycle != request.issue + 1:
                fail(f"AxVALID of a single request rose in cycle {cycle}, queued in {request.issue}")

        for channel, write in (("ar", False), ("aw", True)):
            if high(f"s_axi_{channel}valid") and high(f"s_axi_{channel}ready"):
                if request is None or request.write != write or request.taken is not None:
                    fail(f"{channel.upper()} handshake in cycle {cycle} that no single request expects")
                else:
                    request.taken = cycle
        if high("s_axi_wvalid") and high("s_axi_wready") and high("s_axi_wlast") and request is not None:
            request.last_w = cycle

        # Request on either TX lane
        if high("tl_tx_h_valid") or (high("tl_tx_d_valid") and high("tl_tx_d_sop") and not high("tl_tx_d_vc")):
            if request is None or request.sent is not None:
                fail(f"request message in cycle {cycle} that no single request expects")
            else:
                request.sent = cycle

        # First beat of the response on RX
        if high("lk_rx_d_valid") and high("lk_rx_d_sop") and high("lk_rx_d_vc"):
            if request is None or request.response is not None:
                fail(f"response in cycle {cycle} that no single request expects")
            else:
                request.response = cycle

        done = ((high("s_axi_rvalid") and high("s_axi_rready") and high("s_axi_rlast"))
                or (high("s_axi_bvalid") and high("s_axi_bready")))
        if done:
            if request is None:
                fail(f"AXI completion in cycle {cycle} with no single request open")
                return
            request.done = cycle
            if self.plan:
                self.next_write, gap = self.plan.popleft()
                self.next_issue = cycle + gap


def power_handshakes(power, after_reset=False):
    """(rise of lp_req, first cycle with lp_ack low again) of every handshake; None while it lasts.

    With after_reset, a trace that starts with lp_ack high, at the end of a
    reset, opens a handshake in its first cycle.
    """
    found = []
    rise = None
    acked = False
    previous = 0
    for cycle in sorted(power):
        request, ack = power[cycle]
        if after_reset and ack:
            rise, acked = cycle, True
        after_reset = False
        if request and not previous and rise is None:
            rise, acked = cycle, False
        if rise is not None:
            if ack:
                acked = True
            elif acked:
                found.append((rise, cycle))
                rise = None
        previous = request
    if rise is not None:
        found.append((rise, None))
    return found


def check_rises(env, trace, idle_cycles, label, first, last, handshakes):
    """Every rise of lp_req in the sweep follows IDLE_CYCLES idle cycles.

    A request occupies the block from the cycle after its AR or AW handshake
    to the cycle of its R or B handshake, both included. lp_req is a flop, so
    a rise seen in cycle k was decided in cycle k - 1, and cycles k -
    IDLE_CYCLES to k - 1 must all be idle. A request taken in cycle k - 1
    enters the block at that edge and could not have stopped it.
    """
    offsets = []
    for rise, _ in handshakes:
        if not first < rise <= last:
            continue
        occupant = None
        last_busy = None
        for request in trace.requests:
            if request.taken is None or request.taken + 1 > rise - 1:
                continue
            busy_until = rise - 1 if request.done is None else min(request.done, rise - 1)
            if last_busy is None or busy_until > last_busy:
                occupant, last_busy = request, busy_until
        if occupant is None:
            continue
        idle = rise - 1 - last_busy
        if idle == 0:
            env.fail(f"{label}: lp_req rose in cycle {rise} with a request in flight in "
                     f"cycle {rise - 1}: {occupant.describe()}")
        elif idle < idle_cycles:
            env.fail(f"{label}: lp_req rose in cycle {rise} after {idle} idle cycles; "
                     f"last request {occupant.describe()}")
        if occupant.done is not None:
            offsets.append(rise - occupant.done)
    env.log.info("%s: lp_req rose %s cycles after the R or B handshake", label,
                 sorted(set(offsets)))
    return offsets


def check_single_latency(env, requests, handshakes, label):
    """Each request reaches the TX port on time, or late by at most what was left of the handshake it met."""
    response_sides = {False: set(), True: set()}
    waits = []
    for request in requests:
        if None in (request.valid, request.taken, request.sent, request.response, request.done):
            env.fail(f"{label}: single request never finished: {request.describe()}")
            continue
        met = [(rise, fall) for rise, fall in handshakes
               if rise <= request.sent and (fall is None or fall > request.valid)]
        if any(fall is None for _, fall in met):
            env.fail(f"{label}: request sent during an unfinished power handshake: {request.describe()}")
            continue
        allowed = sum(fall - max(rise, request.valid) for rise, fall in met)
        extra = request.sent - request.valid - UNSTALLED_SEND[request.write]
        waits.append((extra, allowed))
        if extra < 0 or extra > allowed:
            env.fail(f"{label}: request waited {extra} cycles beyond its unstalled latency with power handshakes "
                     f"{met} (allowed {allowed}): {request.describe()}")

        # Nothing is allocated from the rise of lp_req until lp_ack is low again
        earliest_allocation = (request.last_w if request.write else request.taken) + 6
        for rise, fall in met:
            if earliest_allocation >= rise and request.sent < fall + ALLOCATION_TO_PORT:
                env.fail(f"{label}: request sent in cycle {request.sent}, too early to have been allocated after "
                         f"lp_ack fell in cycle {fall} (lp_req rose in {rise}): {request.describe()}")

        response_sides[request.write].add(request.done - request.response)

    for write, sides in response_sides.items():
        if len(sides) > 1:
            env.fail(f"{label}: {'B' if write else 'R'} handshakes came {sorted(sides)} cycles after the response "
                     f"arrived, though no power handshake can overlap the response side")
    env.log.info("%s: extra cycles to the TX port and the handshake left (extra, allowed) %s, "
                 "response to R %s, to B %s", label, sorted(set(waits)), sorted(response_sides[False]),
                 sorted(response_sides[True]))


def landing(trace, request):
    """Where AxVALID landed in the power handshake."""
    return {(0, 0): "awake", (1, 0): "lp_req high, lp_ack low", (1, 1): "lp_req and lp_ack high",
            (0, 1): "lp_req low, lp_ack high"}[trace.power[request.valid]]


SINGLE_LANDINGS = {"awake", "lp_req high, lp_ack low", "lp_req and lp_ack high"}


async def sweep_single(env, trace, idle_cycles, wake_delay, limit=30000):
    label = f"IDLE_CYCLES {idle_cycles}, wake-up {wake_delay}"
    env.link.lp_wake_delay = wake_delay
    await env.write_reg("IDLE_CYCLES", idle_cycles)
    await wait_for(env, lambda: not busy(env), 3000, "quiet ports")
    first_index = len(trace.requests)
    start = env.cycle

    # An opening read, then reads and then writes, one after each gap
    trace.plan.extend((False, gap) for gap in SINGLE_GAPS)
    trace.plan.extend((True, gap) for gap in SINGLE_GAPS)
    trace.start(False, env.cycle + 1)
    while trace.busy() and env.cycle - start < limit:
        await RisingEdge(env.dut.clk)
    if trace.busy():
        env.fail(f"{label}: single-request sweep unfinished after {limit} cycles")

    # Let the block go quiet once more, so that the last rise is judged too
    await env.cycles(idle_cycles + IDLE_SLACK + env.link.lp_ack_delay + 10)
    end = env.cycle

    requests = trace.requests[first_index:]
    handshakes = power_handshakes(trace.power)
    offsets = check_rises(env, trace, idle_cycles, label, start, end, handshakes)
    check_single_latency(env, requests, handshakes, label)
    if not offsets:
        env.fail(f"{label}: lp_req never rose after a single request")
        return

    # Every cycle from two before the rise that the idle count leads to until
    # two after lp_ack rose must get a request of each kind
    rise = min(offsets)
    wanted = set(range(-2, env.link.lp_ack_delay + 3))
    for write in (False, True):
        kind = "write" if write else "read"
        landed = {}
        to_rise = set()
        for previous, request in zip(requests, requests[1:]):
            if request.write == write and request.valid is not None and previous.done is not None:
                landed.setdefault(landing(trace, request), []).append(request.valid - previous.done - 1)
                to_rise.add(request.valid - previous.done - rise)
        env.log.info("%s, %ss: gaps by where AxVALID landed %s", label, kind,
                     {place: sorted(gaps) for place, gaps in landed.items()})
        missing = SINGLE_LANDINGS - set(landed)
        if missing:
            env.fail(f"{label}: no single {kind} landed in {sorted(missing)}")
        if wanted - to_rise:
            env.fail(f"{label}: no single {kind} at {sorted(wanted - to_rise)} cycles "
                     f"from the rise of lp_req")


@cocotb.test()
async def test_power_single_requests_small_idle(dut):
    """Lone 64 B reads and writes at every gap after the last completion, with IDLE_CYCLES 1 and 2."""
    env = await start(dut, SEED + 206)
    env.remote.behavior[window_dest(0)] = Behavior(latency=SINGLE_LATENCY)
    trace = SingleRequestTrace(env)
    cocotb.start_soon(trace.run())

    # A slow wake-up makes the handshake outlast the ingress pipeline
    for idle_cycles in (1, 2):
        for wake_delay in (0, SLOW_WAKE):
            await sweep_single(env, trace, idle_cycles, wake_delay)
    env.link.lp_wake_delay = 0
    await env.finish_bridge()
