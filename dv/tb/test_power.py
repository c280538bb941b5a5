"""Low-power handshake at the top level of either build."""

import os
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_defs import NUM_TAGS, Header, MsgType
from atl_env import window_dest
from atl_link_model import Message
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

# IDLE_CYCLES out of reset, from the register map
RESET_IDLE_CYCLES = 64

# A link request keeps the block busy for this many cycles after its R or B
# handshake, until its tag is free again
LINK_HOLD = 2

# Port events that wake the block once lp_req is high
WAKE_KINDS = frozenset({"AXI request", "RX beat"})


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


@dataclass
class Handshake:
    rise: int
    awake_from: int
    ack: int = None
    left: int = None
    fall: int = None
    end: int = None
    wake: int = None
    due: int = None
    late: bool = False
    last_busy: int = None
    kinds: frozenset = frozenset()
    expected: int = None
    exact: bool = False
    checked: bool = False


class PortTrace:
    """lp_req, lp_ack and the port events of every cycle, sampled at the falling edge.

    The block counts as busy in the cycle of any event at its ports, and for
    two more cycles after the R or B handshake of a link request. lp_req must
    rise exactly IDLE_CYCLES + 1 cycles after the last busy cycle. Once it is
    high, it must fall in the cycle after the first AXI request or RX beat,
    but no earlier than the cycle after the first with lp_ack high, or in the
    cycle after the link layer drops lp_ack on its own.
    """

    def __init__(self, env, idle_cycles=RESET_IDLE_CYCLES):
        self.env = env
        self.first = env.cycle
        self.levels = {}
        self.events = {}
        self.quarantined = {}
        self.history_seen = 0
        self.idle_cycles = idle_cycles
        self.idle_from = env.cycle
        self.awake_from = env.cycle
        self.handshakes = []
        self.current = None
        self.previous = 0
        self.to_check = deque()
        self.hooks = []
        cocotb.start_soon(self.run())

    def set_idle(self, idle_cycles):
        """IDLE_CYCLES as just written; a rise counted from an event before the write is not judged."""
        self.idle_cycles = idle_cycles
        self.idle_from = self.env.cycle

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if self.env.in_reset:
                continue
            self.sample(self.env.cycle)

    def add(self, cycle, kind):
        self.events.setdefault(cycle, set()).add(kind)

    def sample(self, cycle):
        env, dut = self.env, self.env.dut

        def high(name):
            return bool(int(getattr(dut, name).value))

        if high("s_axi_arvalid") or high("s_axi_awvalid") or high("s_axi_wvalid"):
            self.add(cycle, "AXI request")
        if high("lk_rx_d_valid") or high("lk_rx_h_valid"):
            self.add(cycle, "RX beat")
        if high("tl_tx_d_valid") or high("tl_tx_h_valid"):
            self.add(cycle, "TX beat")
        if int(dut.tl_rx_credit_vc0.value) or int(dut.tl_rx_credit_vc1.value):
            self.add(cycle, "RX credit return")

        # R and B handshakes, from the model, which knows whether the request took a tag
        history = env.model.history
        if len(history) < self.history_seen:
            self.history_seen = 0
        for request in history[self.history_seen:]:
            self.add(request.complete_cycle, "link completion" if request.link else "local completion")
        self.history_seen = len(history)
        self.quarantined[cycle] = env.model.quarantined_count()

        request, ack = int(dut.lp_req.value), int(dut.lp_ack.value)
        self.levels[cycle] = (request, ack)
        self.follow(cycle, request, ack)

        # Completions are read from the model a cycle late, so a rise is judged two cycles on
        while self.to_check and self.to_check[0].rise + 2 <= cycle:
            self.check_rise(self.to_check.popleft())
        for hook in list(self.hooks):
            hook(cycle)

    # Handshakes

    def follow(self, cycle, request, ack):
        handshake = self.current
        if request and not self.previous:
            handshake = Handshake(cycle, self.awake_from)
            self.current = handshake
            self.handshakes.append(handshake)
            self.to_check.append(handshake)
        self.previous = request
        if handshake is None:
            return
        if ack and handshake.ack is None:
            handshake.ack = cycle
        if request and handshake.ack is not None and not ack and handshake.left is None:
            handshake.left = cycle
        if handshake.wake is None and self.events.get(cycle, set()) & WAKE_KINDS:
            handshake.wake = cycle
        candidates = []
        if handshake.wake is not None and handshake.ack is not None:
            candidates.append(max(handshake.wake, handshake.ack) + 1)
        if handshake.left is not None:
            candidates.append(handshake.left + 1)
        handshake.due = min(candidates) if candidates else None

        if request and handshake.fall is None:
            if handshake.due is not None and cycle >= handshake.due and not handshake.late:
                handshake.late = True
                self.env.fail(f"lp_req still high in cycle {cycle}, due low from cycle {handshake.due} "
                              f"(rise {handshake.rise}, lp_ack high from {handshake.ack}, first wake event "
                              f"{handshake.wake}, lp_ack dropped by the link in {handshake.left})")
        if not request and handshake.fall is None:
            handshake.fall = cycle
            if handshake.due is None:
                self.env.fail(f"lp_req fell in cycle {cycle} with no wake event since its rise in "
                              f"{handshake.rise} (lp_ack high from {handshake.ack})")
            elif cycle < handshake.due:
                self.env.fail(f"lp_req fell in cycle {cycle}, due low from cycle {handshake.due} "
                              f"(rise {handshake.rise}, lp_ack high from {handshake.ack}, first wake event "
                              f"{handshake.wake})")
        if handshake.fall is not None and not ack:
            handshake.end = cycle
            self.awake_from = cycle
            self.current = None

    def last_busy(self, before):
        """The last busy cycle that the events before cycle before give, and the kinds of event that set it."""
        best, kinds = None, set()
        cycle = before - 1
        while cycle >= self.first and (best is None or cycle + LINK_HOLD >= best):
            for kind in self.events.get(cycle, ()):
                end = cycle + LINK_HOLD if kind == "link completion" else cycle
                if best is None or end > best:
                    best, kinds = end, {kind}
                elif end == best:
                    kinds.add(kind)
            cycle -= 1
        return best, frozenset(kinds)

    def predicted_rise(self, before):
        busy, _ = self.last_busy(before)
        return None if busy is None else busy + self.idle_cycles + 1

    def check_rise(self, handshake):
        env = self.env
        rise = handshake.rise
        handshake.checked = True

        # Nothing in flight across the rise
        model = env.model
        open_requests = [request for request in model.outstanding() if request.accept_cycle < rise]
        for request in reversed(model.history):
            if request.complete_cycle < rise:
                break
            if request.accept_cycle < rise:
                open_requests.append(request)
        if open_requests:
            first = open_requests[0]
            env.fail(f"lp_req rose in cycle {rise} with {len(open_requests)} AXI requests open, first taken in "
                     f"cycle {first.accept_cycle} and completed in {first.complete_cycle}")
        if self.quarantined.get(rise - 1):
            env.fail(f"lp_req rose in cycle {rise} with {self.quarantined[rise - 1]} tags quarantined")
        far = env.far
        arrived = [item for item in far.open.values() if item.arrival_cycle is not None and item.arrival_cycle < rise]
        for item in reversed(far.answered):
            if item.answered_cycle < rise:
                break
            if item.arrival_cycle is not None and item.arrival_cycle < rise:
                arrived.append(item)
        if arrived:
            env.fail(f"lp_req rose in cycle {rise} with {len(arrived)} inbound requests unanswered, first "
                     f"arrived in cycle {arrived[0].arrival_cycle}")

        # The idle count from the last busy cycle
        busy, kinds = self.last_busy(rise)
        handshake.last_busy, handshake.kinds = busy, kinds
        if busy is None or busy < self.idle_from:
            return
        expected = busy + self.idle_cycles + 1
        handshake.expected = expected
        # With no port event since the link left low power on its own, no
        # count is given, so only an early rise fails then
        handshake.exact = busy >= handshake.awake_from
        if rise < expected or (handshake.exact and rise > expected):
            env.fail(f"lp_req rose in cycle {rise}, expected {expected}: last busy cycle {busy} "
                     f"({', '.join(sorted(kinds))}), IDLE_CYCLES {self.idle_cycles}")

    def rises_between(self, first, last):
        return [handshake for handshake in self.handshakes if first < handshake.rise <= last]

    def summary(self):
        checked = [handshake for handshake in self.handshakes if handshake.checked]
        exact = sum(handshake.exact for handshake in checked)
        falls = sum(handshake.fall is not None and handshake.due is not None for handshake in self.handshakes)
        self.env.log.info("%d rises of lp_req judged, %d of them to the cycle, and %d falls", len(checked), exact,
                          falls)


async def finish(env):
    env.trace.summary()
    await env.finish_bridge()


async def start(dut, seed, idle_cycles=None):
    env = BridgeEnv(dut, seed=seed, memory="hand", read_latency=(5, 20), write_latency=(5, 20))
    await env.bring_up(windows=4)
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(20, 40))
    if idle_cycles is not None:
        await env.write_reg("IDLE_CYCLES", idle_cycles)
    env.trace = PortTrace(env, RESET_IDLE_CYCLES if idle_cycles is None else idle_cycles)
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
    """lp_req rises IDLE_CYCLES + 1 after the last busy cycle, at the reset value and at programmed ones."""
    env = await start(dut, SEED + 200)
    trace = env.trace
    for idle_cycles, traffic in ((64, 40), (300, 40), (16, 10)):
        if idle_cycles != 64:
            await env.write_reg("IDLE_CYCLES", idle_cycles)
            trace.set_idle(idle_cycles)
        await settle(env)
        count = len(trace.handshakes)
        for _ in range(traffic):
            env.random_request(list(range(8)), list(range(4)))
            if env.bridge:
                env.far.random_request()
            await env.cycles(env.rng.randint(0, 6))
        await wait_for(env, lambda: len(trace.handshakes) > count, 20000, f"lp_req with IDLE_CYCLES {idle_cycles}")
        await env.cycles(3)
        if len(trace.handshakes) > count:
            handshake = trace.handshakes[count]
            if not handshake.exact:
                env.fail(f"IDLE_CYCLES {idle_cycles}: the rise in cycle {handshake.rise} was not judged "
                         f"against the traffic before it")
            else:
                env.log.info("IDLE_CYCLES %d: lp_req rose %d cycles after the last busy cycle (%s)", idle_cycles,
                             handshake.rise - handshake.last_busy, ", ".join(sorted(handshake.kinds)))
        await wait_for(env, lambda: int(dut.lp_ack.value), 100, "lp_ack")
        # Low-power state is held while nothing happens
        await env.cycles(idle_cycles + 200)
        if not int(dut.lp_req.value):
            env.fail(f"lp_req fell with no activity (IDLE_CYCLES {idle_cycles})")
        outbound(env)
        await settle(env)
    await finish(env)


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
    await finish(env)


@cocotb.test()
async def test_power_entry_axi(dut):
    """An AXI request in every cycle of low-power entry completes."""
    env = await start(dut, SEED + 202, idle_cycles=24)
    await sweep_entry(env, outbound, "AXI request")
    await finish(env)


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
    await finish(env)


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
        handshake = env.trace.handshakes[-1] if env.trace.handshakes else None
        if handshake is None or handshake.left is None:
            env.fail("lp_req fell, but the link did not drop lp_ack first")
        elif handshake.fall != handshake.left + 1:
            env.fail(f"lp_req fell in cycle {handshake.fall}, the link dropped lp_ack in {handshake.left}")
        # lp_req may rise again during the random wait, so rises count from its fall
        rises = len(env.power.rises)
        await env.cycles(env.rng.randint(0, 30))
        env.link.lp_ack_delay = delay
        if round_index == 1:
            outbound(env)
            rises = len(env.power.rises)
        await settle(env)
        await wait_for(env, lambda: len(env.power.rises) > rises, 2000, "lp_req again after the link left")
    await finish(env)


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
    rises = len(env.trace.handshakes)
    await wait_for(env, lambda: len(env.trace.handshakes) > rises, 2000, "lp_req after the late release")
    await env.cycles(3)
    if len(env.trace.handshakes) > rises:
        handshake = env.trace.handshakes[rises]
        if not handshake.exact:
            env.fail(f"the rise in cycle {handshake.rise} after the late release was not judged")
        else:
            env.log.info("lp_req rose %d cycles after the last busy cycle (%s) after the late release",
                         handshake.rise - handshake.last_busy, ", ".join(sorted(handshake.kinds)))
    await finish(env)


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


def check_meetings(env, requests, label):
    """Requests presented in the cycle before the rise that the events ahead of them lead to, and in that cycle.

    Returns the offset of every request's AxVALID from that rise, by kind.
    """
    ports = env.trace
    offsets = {False: set(), True: set()}
    for request in requests:
        if request.valid is None:
            continue
        rise = ports.predicted_rise(request.valid)
        if rise is None:
            continue
        offsets[request.write].add(request.valid - rise)
        if request.valid == rise - 1 and ports.levels.get(rise, (0, 0))[0]:
            env.fail(f"{label}: lp_req rose in cycle {rise} with AxVALID high in the cycle before: "
                     f"{request.describe()}")
        if request.valid == rise:
            met = [handshake for handshake in ports.handshakes if handshake.rise == rise]
            if not met:
                env.fail(f"{label}: lp_req did not rise in cycle {rise}, which a request presented then "
                         f"must meet: {request.describe()}")
            elif met[0].ack is not None and met[0].fall != met[0].ack + 1:
                env.fail(f"{label}: lp_req fell in cycle {met[0].fall}, lp_ack high from {met[0].ack}, after "
                         f"a request presented in the rise cycle: {request.describe()}")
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
    env.trace.set_idle(idle_cycles)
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
    await env.cycles(idle_cycles + LINK_HOLD + env.link.lp_ack_delay + 10)
    end = env.cycle

    requests = trace.requests[first_index:]
    handshakes = power_handshakes(trace.power)
    judged = [handshake for handshake in env.trace.rises_between(start, end) if handshake.exact]
    env.log.info("%s: lp_req rose %s cycles after the last busy cycle, set by %s", label,
                 sorted({handshake.rise - handshake.last_busy for handshake in judged}),
                 sorted({kind for handshake in judged for kind in handshake.kinds}))
    check_single_latency(env, requests, handshakes, label)
    if not judged:
        env.fail(f"{label}: lp_req never rose after a single request")
        return

    # Every cycle from two before the rise that the idle count leads to until
    # two after lp_ack rose must get a request of each kind
    offsets = check_meetings(env, requests, label)
    wanted = set(range(-2, env.link.lp_ack_delay + 3))
    for write in (False, True):
        kind = "write" if write else "read"
        landed = {}
        for previous, request in zip(requests, requests[1:]):
            if request.write == write and request.valid is not None and previous.done is not None:
                landed.setdefault(landing(trace, request), []).append(request.valid - previous.done - 1)
        env.log.info("%s, %ss: gaps by where AxVALID landed %s", label, kind,
                     {place: sorted(gaps) for place, gaps in landed.items()})
        missing = SINGLE_LANDINGS - set(landed)
        if missing:
            env.fail(f"{label}: no single {kind} landed in {sorted(missing)}")
        if wanted - offsets[write]:
            env.fail(f"{label}: no single {kind} at {sorted(wanted - offsets[write])} cycles "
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
    await finish(env)


# One last event of each kind, alone or met by an AXI request or an RX beat
# placed against the rise that it leads to

LAST_EVENT_IDLE = (8, 24)
INVALID_WINDOW = 100
PLACED_ID = 6


def stray_response(env):
    """A write response with a stale generation, which the block drops, returning its credit."""
    tag = NUM_TAGS - 1
    header = Header(mtype=MsgType.WR_RSP, tag=tag, gen=(env.model.tags[tag].gen + 1) % 16, session=env.session,
                    src=window_dest(0), dst=env.src_node)
    env.remote.inject(Message(header, [(0, 0)], 1, note="stray"), env.cycle + 1)


LAST_EVENTS = {
    "link read": lambda env: env.axi.read(1, 0x40 * env.rng.randrange(64), 0),
    "link write": lambda env: env.axi.write(2, (1 << 30) + 0x40 * env.rng.randrange(64), 0),
    "local read": lambda env: env.axi.read(3, (INVALID_WINDOW << 30) + 0x40, 0),
    "local write": lambda env: env.axi.write(4, (INVALID_WINDOW << 30) + 0x80, 0),
    "stray response": stray_response,
    "inbound read": inbound,
}

PLACED_EVENTS = {
    "AXI request": lambda env: env.axi.read(PLACED_ID, (2 << 30) + 0x40 * env.rng.randrange(64), 0),
    "RX beat": inbound,
}


def quiet(env):
    return not busy(env) and env.axi.idle()


async def place_against_rise(env, event, kind, offset):
    """Runs event, then the placed kind so that it is seen offset cycles from the rise; returns that cycle."""
    ports = env.trace
    placed = {}

    def hook(cycle):
        # What is queued at this falling edge is seen at the ports in the next cycle
        if not quiet(env):
            return
        rise = ports.predicted_rise(cycle + 1)
        if rise is None:
            return
        target = rise + offset
        if cycle == target - 1:
            PLACED_EVENTS[kind](env)
            placed["target"] = target
            ports.hooks.remove(hook)
        elif cycle >= target:
            placed["missed"] = cycle
            ports.hooks.remove(hook)

    event(env)
    await env.cycles(2)
    ports.hooks.append(hook)
    await wait_for(env, lambda: placed, 3000, f"the cycle to place {kind}")
    if "missed" in placed:
        env.fail(f"{kind} at offset {offset} could not be placed (cycle {placed['missed']})")
        return None
    return placed["target"]


async def sleep_and_wake(env):
    await reach_low_power(env)
    outbound(env)
    await settle(env)
    await wait_for(env, lambda: quiet(env) and not int(env.dut.lp_req.value), 3000, "awake and quiet")


@cocotb.test()
async def test_power_last_events(dut):
    """The exact rise after each kind of last event, and an AXI request or RX beat just before it and in it."""
    env = await start(dut, SEED + 207)
    ports = env.trace
    for window in range(4):
        env.remote.behavior[window_dest(window)] = Behavior(latency=(24, 24))
    setting_kinds = set()
    for idle_cycles in LAST_EVENT_IDLE:
        await env.write_reg("IDLE_CYCLES", idle_cycles)
        ports.set_idle(idle_cycles)
        # The block starts from a wake-up, so that the first rise counts from our own events
        await sleep_and_wake(env)
        for name, event in LAST_EVENTS.items():
            for kind, offset in ((None, None), ("AXI request", -1), ("AXI request", 0),
                                 ("RX beat", -1), ("RX beat", 0)):
                label = f"IDLE_CYCLES {idle_cycles}, {name}" + ("" if kind is None else f", {kind} at {offset}")
                await wait_for(env, lambda: quiet(env) and not int(dut.lp_req.value), 3000, "awake and quiet")
                count = len(ports.handshakes)
                if kind is None:
                    event(env)
                    await wait_for(env, lambda: len(ports.handshakes) > count, 3000, f"{label}: lp_req")
                    await env.cycles(3)
                    if len(ports.handshakes) > count:
                        handshake = ports.handshakes[count]
                        if not handshake.exact:
                            env.fail(f"{label}: the rise in cycle {handshake.rise} was not judged")
                        else:
                            setting_kinds.update(handshake.kinds)
                            env.log.info("%s: lp_req rose %d cycles after the last busy cycle, set by %s", label,
                                         handshake.rise - handshake.last_busy, ", ".join(sorted(handshake.kinds)))
                    await sleep_and_wake(env)
                    continue

                target = await place_against_rise(env, event, kind, offset)
                if target is None:
                    await settle(env)
                    continue
                await env.cycles(4)
                rise = ports.predicted_rise(target)
                if rise is None or target != rise + offset:
                    env.fail(f"{label}: the {kind} landed in cycle {target}, but the events before it lead to a "
                             f"rise in {rise}")
                if kind not in ports.events.get(target, set()) or kind in ports.events.get(target - 1, set()):
                    env.fail(f"{label}: the placed {kind} was not first seen in cycle {target}")
                if offset < 0:
                    if ports.levels.get(target + 1, (0, 0))[0]:
                        env.fail(f"{label}: lp_req rose in cycle {target + 1} with the {kind} in cycle {target}")
                    else:
                        env.log.info("%s: lp_req low in cycle %d after the %s in cycle %d", label, target + 1,
                                     kind, target)
                    # The placed request keeps the block awake, so it goes quiet again after it
                    await settle(env)
                    await sleep_and_wake(env)
                else:
                    met = [handshake for handshake in ports.handshakes if handshake.rise == target]
                    if not met:
                        env.fail(f"{label}: lp_req did not rise in cycle {target}, with the {kind} in it")
                        await settle(env)
                        continue
                    handshake = met[0]
                    await wait_for(env, lambda: handshake.fall is not None, 200, f"{label}: fall of lp_req")
                    if handshake.ack is None or handshake.fall != handshake.ack + 1:
                        env.fail(f"{label}: lp_req fell in cycle {handshake.fall}, lp_ack high from {handshake.ack}")
                    env.log.info("%s: lp_req rose in cycle %d, lp_ack in %s, lp_req fell in %s", label, target,
                                 handshake.ack, handshake.fall)
                    await settle(env)
    required = {"link completion", "local completion", "RX credit return"} | ({"TX beat"} if env.bridge else set())
    setting_kinds.update(kind for handshake in ports.handshakes if handshake.exact for kind in handshake.kinds)
    env.log.info("last events that set a rise: %s", sorted(setting_kinds))
    if required - setting_kinds:
        env.fail(f"no rise was set by {sorted(required - setting_kinds)}")
    await finish(env)
