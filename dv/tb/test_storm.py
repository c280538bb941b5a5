"""Long random storms of failures, drains, re-admissions, timeouts and late responses, judged against the model."""

import heapq
import math
import os
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

from atl_backpressure import Backpressure
from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_defs import BEAT_BYTES, DestState, ErrCode, Header, MsgType
from atl_env import SRC_NODE, window_dest
from atl_fault_env import TIMEOUT_CODES, WALK_CODES, FaultEnv, FaultModel
from atl_link_model import Message
from atl_remote_node import Behavior
from test_fail_sweep import CycleApb

SEED = int(os.environ.get("ATL_SEED", "1"))

# Cycles at the ports from the interface specification, section When a
# request is judged. They are counted with nothing stalled, so under load
# they are the least a request can take.
ALLOCATION_AFTER_ARRIVAL = 6
SEND_AFTER_ALLOCATION = 5
TX_AFTER_SEND = 1
STATE_AFTER_PREADY = 1

STORMS = (1, 2, 3)
REQUESTS = int(os.environ.get("ATL_STORM_REQUESTS", "3000"))

WINDOWS = tuple(range(8))
INVALID_WINDOW = 100
IDS = tuple(range(48))
LINES_PER_PAGE = 4096 // BEAT_BYTES

# The smallest legal epoch and three longer ones, so T runs from 3,360 to 5,120 cycles
EPOCH_TICKS = (105, 120, 140, 160)
SUSPECT_STRIKES = 2
FAIL_STRIKES = 15
DRAIN_TIMEOUT = 4000
LOCAL_EPOCH = 105

# At most this many destinations are out of service at once, so traffic goes on
MAX_CLOSED = 3
MAX_DRAINS = 3

# Held responses. Few enough per destination that strikes never reach
# FAIL_STRIKES between two claims, so every failure is one we force.
HOLD_SHARE = 0.03
HOLDS_PER_DEST = 4
HOLDS_TOTAL = 32

# A copy of a response is dropped unsent once its tag has gone out this many
# times since. The specification forbids a copy after 16 reuses, and a tag
# can also be taken by requests that never reach the link.
REUSE_LIMIT = 8

# The model learns of a failure before its command lands, and a request taken
# on AXI this soon after may still be allocated ahead of it
RECENT_FAILURE = 32

# Requests this close to a change of their destination count as at its edge
EDGE = 64


@dataclass
class Drain:
    dest: int
    start: int
    mode: str = "answer"
    marker: int = None
    marker_cycle: int = None
    answer: int = None
    last_draining: int = None
    healthy: int = None
    timed_out: int = None
    readings: list = field(default_factory=list)


@dataclass
class DestTrack:
    state: str = "open"
    closes: list = field(default_factory=list)
    opens: list = field(default_factory=list)
    walk_done: bool = False
    drain: Drain = None
    blocked_until: int = 0


class StormModel(FaultModel):
    """The fault model, with every request to a mapped destination free to end as DEST_FAILED or on the link.

    Which of the two a request gets follows from its allocation cycle, which
    the ports show only within bounds under load. The judge at the end of a
    storm decides it from the cycles seen at the ports.
    """

    def accept(self, *args, **kwargs):
        request = super().accept(*args, **kwargs)
        request.eligible = request.dest is not None and request.local_codes in (
            frozenset(), frozenset({ErrCode.DEST_FAILED}))
        request.sop = None
        if not request.eligible:
            return request
        if not request.link:
            request.link = True
            request.either_local = True
            self.counters["local_dest_failed"].low -= 1
            self.unsent.append(request)
            # Allocated before the failure lands, it can still be discarded at the head
            entry = self.dests[request.dest]
            if entry.state == DestState.FAILED and request.accept_cycle - entry.changed_cycle <= RECENT_FAILURE:
                request.dest_failed_cycle = entry.changed_cycle
        else:
            self.allow_local(request)
        return request


class StormEnv(BridgeEnv, FaultEnv):
    """The bridge environment with the fault model, the fault remote and the quarantine watch."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed=seed, memory="hand", read_latency=(5, 60), write_latency=(5, 60))
        self.model = StormModel(self.model.cfg)
        self.model.completion_hooks.append(self.watch_completion)
        self.model.response_hooks.append(self.watch_response)
        self.answer_listeners = []

    def on_link_receive(self, message, cycle):
        # Drain answers are judged by the storm, which knows the drains in flight
        if message.vc == 1 and message.header.mtype == MsgType.DRAIN_ANSWER:
            for listener in self.answer_listeners:
                listener(message.header, cycle)
            return
        super().on_link_receive(message, cycle)


class Intervals:
    """Cycles in which a destination can be in service (open) or out of it (closed)."""

    def __init__(self, track):
        self.open = []
        self.closed = []
        events = [(cycle, "close", cycle) for cycle in track.closes]
        events += [(low, "open", high) for low, high in track.opens]
        open_start, closed_start = -math.inf, None
        for low, kind, high in sorted(events):
            if kind == "close":
                self.open.append((open_start, low - 1))
                closed_start = low
            else:
                self.closed.append((closed_start, high - 1))
                open_start = low
        if closed_start is not None and (not self.closed or self.closed[-1][0] != closed_start):
            self.closed.append((closed_start, math.inf))
        else:
            self.open.append((open_start, math.inf))
        self.edges = sorted([cycle for cycle in track.closes] + [edge for pair in track.opens for edge in pair])

    @staticmethod
    def meets(spans, low, high):
        return any(start <= high and low <= end for start, end in spans)

    @staticmethod
    def first(spans, cycle, limit=math.inf):
        for start, end in spans:
            if end >= cycle and start <= limit:
                return max(start, cycle)
        return None

    def open_span_of(self, cycle):
        for start, end in self.open:
            if start <= cycle <= end:
                return start, end
        return None

    def near_edge(self, low, high):
        return any(low - EDGE <= edge <= high + EDGE for edge in self.edges)


class Traffic:
    """Random reads and writes on many IDs, with bursts aimed at one destination around a change."""

    def __init__(self, bench):
        self.env = bench.env
        self.rng = bench.env.rng
        self.issued = 0
        self.lines = {window: 0 for window in WINDOWS}
        self.recent = []
        self.open_keys = set()
        self.focus_window = None
        self.focus_start = 0
        self.focus_end = 0
        self.rate = 0.3
        self.phase_end = 0

    def focus(self, window, start, length):
        self.focus_window, self.focus_start, self.focus_end = window, start, start + length

    def fresh_address(self, window, beats):
        line = self.lines[window]
        if line % LINES_PER_PAGE + beats > LINES_PER_PAGE:
            line += LINES_PER_PAGE - line % LINES_PER_PAGE
        self.lines[window] = line + beats
        return (window << 30) + (line + 0x40) * BEAT_BYTES

    def address(self, window, beats, write):
        # A completed request's address now and then, so that reads meet earlier writes
        if self.recent and self.rng.random() < 0.2:
            addr, old_beats = self.rng.choice(self.recent)
            if old_beats >= beats and addr >> 30 == window and (write, addr, beats - 1) not in self.open_keys:
                return addr
        return self.fresh_address(window, beats)

    def completed(self, request):
        self.open_keys.discard((request.write, request.addr, request.axlen))
        if request.dest is not None and len(self.recent) < 4096:
            self.recent.append((request.addr, request.beats))

    def issue(self, window):
        env, rng = self.env, self.rng
        axi_id = rng.choice(IDS)
        beats = rng.randint(1, 4)
        write = rng.random() < 0.4
        prot = rng.randrange(8)
        lock = int(rng.random() < 0.03)
        if window == INVALID_WINDOW:
            addr = (window << 30) + rng.randrange(1 << 16) * BEAT_BYTES
            addr -= addr % (LINES_PER_PAGE * BEAT_BYTES)
        else:
            addr = self.address(window, beats, write)
        self.open_keys.add((write, addr, beats - 1))
        if write:
            strobes = [(1 << 64) - 1 if rng.random() < 0.7 else rng.getrandbits(64) for _ in range(beats)]
            env.axi.write(axi_id, addr, beats - 1, strobes=strobes, lock=lock, prot=prot)
        else:
            env.axi.read(axi_id, addr, beats - 1, lock=lock, prot=prot)
        self.issued += 1

    async def run(self):
        env, rng = self.env, self.rng
        while self.issued < REQUESTS and not env.errors:
            cycle = env.cycle
            if cycle >= self.phase_end:
                self.rate = rng.choice((0.05, 0.2, 0.4, 0.7, 1.0))
                self.phase_end = cycle + rng.randint(200, 1200)
            focused = self.focus_start <= cycle < self.focus_end
            if env.axi.ar.count() < 3 and env.axi.aw.count() < 3:
                if focused and rng.random() < 0.8:
                    self.issue(self.focus_window)
                elif rng.random() < self.rate:
                    self.issue(INVALID_WINDOW if rng.random() < 0.01 else rng.choice(WINDOWS))
            await RisingEdge(env.dut.clk)


class StormBench:
    def __init__(self, dut, storm):
        self.storm = storm
        self.env = StormEnv(dut, seed=SEED * 1000 + storm)
        env = self.env
        self.rng = env.rng
        self.apb = CycleApb(env)
        self.traffic = Traffic(self)
        self.tracks = {window_dest(window): DestTrack() for window in WINDOWS}
        self.window_of = {window_dest(window): window for window in WINDOWS}
        self.drains = []
        self.releases = []
        self.release_serial = 0
        self.tx_count = {}
        self.holds = {}
        self.markers = []
        self.answers_dropped = 0
        self.forced = 0
        self.commands = {"FORCE_FAIL": 0, "START_DRAIN": 0, "CLEAR": 0, "refused": 0}
        self.starving = False
        self.stopping = False
        self.selected = None
        self.far_late = []
        self.apb_log = []
        env.link.tx_listeners.append(self.on_transmit)
        env.answer_listeners.append(self.on_answer)
        env.remote.hooks.append(self.on_remote_request)
        env.remote.hold_filter = self.hold_decision

    def problem(self, message):
        self.env.fail(f"storm {self.storm}: {message}")

    # Bring-up

    async def bring_up(self):
        env = self.env
        classes = {axi_id: self.rng.randrange(4) for axi_id in IDS}
        await env.bring_up(windows=len(WINDOWS), classes=lambda axi_id: classes.get(axi_id, 0),
                           local_epoch=LOCAL_EPOCH)
        env.model.completion_hooks.append(self.on_completion)
        await env.set_timeouts(1, EPOCH_TICKS)
        await env.set_thresholds(SUSPECT_STRIKES, FAIL_STRIKES)
        await env.write_reg("DRAIN_TIMEOUT", DRAIN_TIMEOUT)
        await env.write_reg("IDLE_CYCLES", 0)
        await env.write_reg("INT_ENABLE", env.reg("INT_ALL"))
        for window in WINDOWS:
            dest = window_dest(window)
            low = self.rng.randint(10, 250)
            env.remote.behavior[dest] = Behavior(
                latency=(low, low + self.rng.randint(0, 60)),
                stale=self.rng.choice((0.0, 0.03)), duplicate=self.rng.choice((0.0, 0.03)),
                malformed=self.rng.choice((0.0, 0.0, 0.02)))
        if env.bridge:
            self.plan_local_memory()
        await env.wait_for(lambda: env.link.tx_credits[0] >= 16, 400)
        Backpressure(SEED * 1000 + self.storm, busy=0.08, short=(1, 12), long=(40, 200),
                     long_share=0.03).attach(env.axi)

    def plan_local_memory(self):
        env = self.env
        # Twice the local timeout, so that the answer with status 3 always leaves first
        env.local.late_delay = 2 * 32 * LOCAL_EPOCH
        for source in FAR_SOURCES[:3]:
            base = env.far.region(source)
            for line in range(0, 256, 17):
                env.far.plan[base + line * BEAT_BYTES] = ("slverr",) if line % 2 else ("decerr",)
        slow = FAR_SOURCES[3]
        base = env.far.region(slow)
        for line in range(0, 256, 4):
            env.far.plan[base + line * BEAT_BYTES] = ("late",)

    # Monitors

    def on_transmit(self, message, cycle):
        header = message.header
        if header.mtype == MsgType.DRAIN_MARKER:
            self.markers.append((message.sop_cycle, header))
            return
        if header.mtype not in (MsgType.RD_REQ, MsgType.WR_REQ):
            return
        self.tx_count[header.tag] = self.tx_count.get(header.tag, 0) + 1
        request = self.env.model.tags[header.tag].request
        if request is not None and request.tag == header.tag and request.gen == header.gen:
            request.sop = message.sop_cycle

    def on_completion(self, request, cycle):
        self.traffic.completed(request)
        hold = self.holds.get((request.tag, request.gen)) if request.tag is not None else None
        if hold is not None and hold["plan"] == "late":
            self.schedule_release(request.dest, request.tag, request.gen, cycle + self.rng.randint(10, 600))
        elif hold is not None and hold["plan"] == "drain":
            # Unless a drain of its destination comes first
            self.schedule_release(request.dest, request.tag, request.gen, cycle + self.rng.randint(1500, 4000))

    def hold_decision(self, header):
        if header.mtype not in (MsgType.RD_REQ, MsgType.WR_REQ) or self.stopping:
            return False
        dest = header.dst
        track = self.tracks.get(dest)
        if track is None or track.state != "open" or self.rng.random() >= HOLD_SHARE:
            return False
        if len(self.holds) >= HOLDS_TOTAL:
            return False
        if sum(hold["dest"] == dest for hold in self.holds.values()) >= HOLDS_PER_DEST:
            return False
        period = self.env.model.cfg.timeout_cycles(header.tclass)
        plan = self.rng.choices(("slow", "race", "late", "drain"), (25, 25, 35, 15))[0]
        self.holds[(header.tag, header.gen)] = {"dest": dest, "plan": plan, "count": self.tx_count.get(header.tag, 0)}
        cycle = self.env.cycle
        if plan == "slow":
            self.schedule_release(dest, header.tag, header.gen, cycle + self.rng.randint(period // 3, 4 * period // 5))
        elif plan == "race":
            self.schedule_release(dest, header.tag, header.gen, cycle + period + self.rng.randint(-60, 300))
        return True

    def schedule_release(self, dest, tag, gen, due):
        self.release_serial += 1
        heapq.heappush(self.releases, (due, self.release_serial, dest, tag, gen))

    def release(self, dest, tag, gen, cycle):
        """Puts a held response on the link, unless its tag has been reused too often since."""
        hold = self.holds.pop((tag, gen), None)
        held = self.env.remote.held.get(dest, [])
        for response in held:
            if response.header.tag == tag and response.header.gen == gen:
                held.remove(response)
                if hold is None or self.tx_count.get(tag, 0) - hold["count"] <= REUSE_LIMIT:
                    self.env.remote.inject(response, cycle)
                return True
        return False

    def release_dest(self, dest, cycle, spacing=2):
        held = list(self.env.remote.held.get(dest, []))
        for index, response in enumerate(held):
            self.release(dest, response.header.tag, response.header.gen, cycle + index * spacing)
        return cycle + len(held) * spacing

    async def releaser(self):
        env = self.env
        while True:
            while self.releases and self.releases[0][0] <= env.cycle:
                _, _, dest, tag, gen = heapq.heappop(self.releases)
                if (tag, gen) in self.holds:
                    self.release(dest, tag, gen, env.cycle)
            await RisingEdge(env.dut.clk)

    def on_remote_request(self, header, cycle):
        if header.mtype != MsgType.DRAIN_MARKER:
            return
        dest = header.dst
        track = self.tracks.get(dest)
        drain = track.drain if track is not None else None
        remote = self.env.remote
        if drain is None:
            self.problem(f"drain marker to {dest:#x} with no drain in flight")
            remote.marker_latency[dest] = None
            return
        drain.marker = header.marker
        drain.marker_cycle = cycle
        if drain.mode == "dead":
            remote.marker_latency[dest] = None
            return
        # Held responses come back first, so that late responses meet the drain
        last = cycle
        if drain.mode == "answer":
            last = self.release_dest(dest, cycle + self.rng.randint(2, 40), spacing=self.rng.randint(1, 4))
        latency = last - cycle + self.rng.randint(5, 250)
        remote.marker_latency[dest] = latency
        window = self.window_of[dest]
        self.traffic.focus(window, cycle + latency - 30, 250)
        if self.rng.random() < 0.3:
            copy = Header(mtype=MsgType.DRAIN_ANSWER, tag=header.tag, gen=header.gen, session=header.session,
                          src=header.dst, dst=header.src, marker=header.marker)
            remote.inject(Message(copy, [(0, 0)], 1, note="answer copy"), cycle + latency + self.rng.randint(2, 40))

    def on_answer(self, header, cycle):
        dest = header.src
        track = self.tracks.get(dest)
        drain = track.drain if track is not None else None
        if (drain is not None and drain.answer is None and drain.timed_out is None and drain.mode != "dead"
                and header.marker == drain.marker and header.session == self.env.session
                and header.dst == SRC_NODE):
            drain.answer = cycle
            self.env.model.drain_answered(dest)
            return
        self.answers_dropped += 1

    # Software

    async def access(self, name, write=False, data=0):
        return await self.apb.access(self.env.reg(name), write, data)

    async def select(self, dest):
        if self.selected != dest:
            await self.access("DEST_SEL", True, dest)
            self.selected = dest

    async def status(self, dest):
        """State and strikes of a destination, and the cycle whose state the read shows."""
        await self.select(dest)
        access = await self.access("DEST_STATUS")
        value = access.value
        return DestState(value & 3), (value >> 4) & 0xF, bool((value >> 8) & 1), access.ready - 1

    async def idle_command(self):
        for _ in range(400):
            value = (await self.access("DEST_CMD")).value
            if not value >> 31:
                return bool((value >> 30) & 1)
        self.problem("DEST_CMD stays busy")
        return None

    async def command(self, dest, kind):
        """Writes DEST_CMD; returns the first cycle in the new state and whether it was refused."""
        env = self.env
        await self.idle_command()
        code = 3 if kind == "NONE" else env.reg(f"HCMD_{kind}")
        access = await self.access("DEST_CMD", True, (code << env.reg("DEST_CMD_KIND_SHIFT")) | dest)
        if access.error:
            self.problem(f"{kind} of {dest:#x} answered with PSLVERR")
        self.apb_log.append((kind, dest, access.setup, access.ready))
        refused = await self.idle_command()
        return access.ready + STATE_AFTER_PREADY, refused

    def open_dests(self):
        return [dest for dest, track in self.tracks.items() if track.state == "open"]

    def closed_count(self):
        return sum(track.state != "open" for track in self.tracks.values())

    def drains_in_flight(self):
        return sum(track.state == "draining" for track in self.tracks.values())

    async def force_fail(self, dest):
        env = self.env
        track = self.tracks[dest]
        lead = self.rng.randint(8, 40)
        self.traffic.focus(self.window_of[dest], env.cycle, lead + self.rng.randint(30, 90))
        await env.cycles(lead)
        # The model learns of the failure before the command lands, so that a
        # response that meets the walk may be claimed or late
        env.model.force_fail(dest, env.cycle)
        first, refused = await self.command(dest, "FORCE_FAIL")
        if refused:
            self.problem(f"FORCE_FAIL of open destination {dest:#x} refused")
            return
        track.state = "failed"
        track.walk_done = False
        track.closes.append(first)
        self.forced += 1
        self.commands["FORCE_FAIL"] += 1

    async def start_drain(self, dest):
        env = self.env
        track = self.tracks[dest]
        previous = env.model.dests[dest].state
        if self.stopping:
            mode = "answer"
        else:
            mode = self.rng.choices(("answer", "after", "dead"), (45, 35, 20))[0]
        drain = Drain(dest, 0, mode)
        track.drain = drain
        track.state = "draining"
        env.model.set_dest_state(dest, DestState.DRAINING, env.cycle)
        first, refused = await self.command(dest, "START_DRAIN")
        if refused:
            self.problem(f"START_DRAIN of failed destination {dest:#x} refused")
            env.model.set_dest_state(dest, previous, env.cycle)
            track.state = "failed"
            track.drain = None
            return
        drain.start = first
        self.drains.append(drain)
        self.commands["START_DRAIN"] += 1

    async def refused_command(self):
        failed = [dest for dest, track in self.tracks.items() if track.state == "failed" and track.walk_done]
        choices = [("START_DRAIN", dest) for dest in self.open_dests()] + [("NONE", dest) for dest in self.tracks]
        choices += [("FORCE_FAIL", dest) for dest in failed] + [("CLEAR", dest) for dest in failed]
        kind, dest = self.rng.choice(choices)
        _, refused = await self.command(dest, kind)
        if not refused:
            self.problem(f"{kind} of {dest:#x} ({self.tracks[dest].state}) was not refused")
        self.commands["refused"] += 1

    async def poll(self):
        """Reads the state of every destination out of service, and follows walks and drains."""
        env = self.env
        for dest, track in self.tracks.items():
            if track.state == "failed" and not track.walk_done:
                state, _, walking, seen = await self.status(dest)
                if state != DestState.FAILED:
                    self.problem(f"destination {dest:#x} reads {state.name} during its abort walk")
                track.walk_done = not walking
            elif track.state == "draining":
                await self.follow_drain(dest, track)

    async def follow_drain(self, dest, track):
        env = self.env
        drain = track.drain
        state, strikes, _, seen = await self.status(dest)
        drain.readings.append((seen, state))
        if state == DestState.DRAINING:
            if drain.answer is not None and seen >= drain.answer:
                drain.last_draining = seen
            return
        if state == DestState.HEALTHY:
            if drain.answer is None or seen < drain.answer:
                self.problem(f"destination {dest:#x} HEALTHY in cycle {seen} before its drain answer "
                             f"(answer {drain.answer})")
            if strikes:
                self.problem(f"destination {dest:#x} re-admitted with {strikes} strikes")
            low = seen if drain.answer is None else drain.answer
            if drain.last_draining is not None:
                low = max(low, drain.last_draining + 1)
            drain.healthy = seen
            track.opens.append((low, seen))
            track.state = "open"
            track.drain = None
            env.drain_done(dest)
            if drain.mode == "after":
                self.release_dest(dest, env.cycle + self.rng.randint(1, 200), spacing=self.rng.randint(1, 20))
            return
        if state == DestState.FAILED:
            if drain.mode != "dead" or drain.answer is not None:
                self.problem(f"drain of {dest:#x} timed out in cycle {seen} although its answer "
                             f"{'arrived in cycle ' + str(drain.answer) if drain.answer else 'was due'}")
            if seen - drain.start < DRAIN_TIMEOUT - 2:
                self.problem(f"drain of {dest:#x} timed out {seen - drain.start} cycles after it started, "
                             f"DRAIN_TIMEOUT is {DRAIN_TIMEOUT}")
            drain.timed_out = seen
            track.state = "failed"
            track.walk_done = False
            track.drain = None
            env.model.set_dest_state(dest, DestState.FAILED, env.cycle)
            # The answer that never came arrives now, and is dropped
            answers = env.remote.held_answers.pop(dest, [])
            if answers and self.rng.random() < 0.7:
                env.remote.inject(answers[0], env.cycle + self.rng.randint(5, 60))
            track.blocked_until = env.cycle + 300
            return
        self.problem(f"destination {dest:#x} reads {state.name} while draining")

    async def act(self):
        env = self.env
        rng = self.rng
        cycle = env.cycle
        ready = [dest for dest, track in self.tracks.items()
                 if track.state == "failed" and track.walk_done and track.blocked_until <= cycle]
        actions = []
        if self.closed_count() < MAX_CLOSED and self.open_dests():
            actions += ["fail"] * 4
        if ready and self.drains_in_flight() < MAX_DRAINS and not self.starving:
            actions += ["drain"] * 5
        actions += ["clear", "refused", "far_marker", "starve"]
        action = rng.choice(actions)
        if action == "fail":
            await self.force_fail(rng.choice(self.open_dests()))
        elif action == "drain":
            await self.start_drain(rng.choice(ready))
        elif action == "clear":
            dest = rng.choice(self.open_dests() or list(self.tracks))
            if self.tracks[dest].state == "open":
                _, refused = await self.command(dest, "CLEAR")
                if refused:
                    self.problem(f"CLEAR of open destination {dest:#x} refused")
                self.commands["CLEAR"] += 1
        elif action == "refused":
            await self.refused_command()
        elif action == "far_marker":
            source = rng.choice(FAR_SOURCES[:3])
            env.far.marker(source, rng.randrange(4))
        elif action == "starve" and not self.drains_in_flight():
            cocotb.start_soon(self.starve(rng.randint(100, 900)))

    async def starve(self, length):
        link = self.env.link
        vc = self.rng.choice((0, 0, 1))
        self.starving = True
        link.starve[vc] = True
        await self.env.cycles(length)
        link.starve[vc] = False
        self.starving = False

    async def software(self):
        env = self.env
        next_action = env.cycle + self.rng.randint(200, 600)
        while not self.stopping and not env.errors:
            await self.poll()
            if env.cycle >= next_action:
                await self.act()
                next_action = env.cycle + self.rng.randint(150, 900)
            else:
                await env.cycles(self.rng.randint(2, 12))

    async def link_noise(self):
        link = self.env.link
        while not self.stopping:
            link.rx_pause = self.rng.choice((0.0, 0.0, 0.1, 0.3))
            await self.env.cycles(self.rng.randint(200, 1000))
        link.rx_pause = 0.0

    async def far_traffic(self):
        env = self.env
        slow = FAR_SOURCES[3]
        while not self.stopping and not env.errors:
            if self.rng.random() < 0.15 and len(env.far.open) < 48:
                env.far.random_request(self.rng.choice(FAR_SOURCES[:3]), lines=256)
            # One request at a time from the slow source, whose local answers come after the local timeout
            slow_open = any(request.src == slow for request in env.far.open.values())
            if env.bridge and self.rng.random() < 0.002 and not slow_open:
                base = env.far.region(slow)
                addr = base + self.rng.randrange(0, 256, 4) * BEAT_BYTES
                post = env.far.write if self.rng.random() < 0.5 else env.far.read
                self.far_late.append(post(slow, addr, 1))
            await RisingEdge(env.dut.clk)

    # The storm

    async def run(self):
        env = self.env
        env.log.info("storm %d: %d requests", self.storm, REQUESTS)
        self.start = env.cycle
        tasks = [cocotb.start_soon(self.releaser()), cocotb.start_soon(self.software()),
                 cocotb.start_soon(self.link_noise()), cocotb.start_soon(self.far_traffic())]
        await self.traffic.run()
        self.stopping = True
        for task in tasks[1:]:
            await task
        await self.wind_down()
        tasks[0].cancel()

    async def wind_down(self):
        """Every held response back, every destination drained, every request completed."""
        env = self.env
        env.axi.set_ready(1.0, self.rng)
        env.link.starve = [False, False]
        env.link.rx_pause = 0.0
        for dest, track in self.tracks.items():
            if track.state == "open":
                self.release_dest(dest, env.cycle + 4)
        limit = env.cycle + 40000
        while env.cycle < limit and not env.errors:
            await self.poll()
            closed = [dest for dest, track in self.tracks.items() if track.state != "open"]
            if not closed:
                break
            for dest in closed:
                track = self.tracks[dest]
                if track.state == "failed" and track.walk_done and track.blocked_until <= env.cycle \
                        and self.drains_in_flight() < MAX_DRAINS:
                    await self.start_drain(dest)
            await env.cycles(8)
        if any(track.state != "open" for track in self.tracks.values()):
            self.problem("destinations still out of service at the end: "
                         + ", ".join(f"{dest:#x} {track.state}" for dest, track in self.tracks.items()
                                     if track.state != "open"))
        for dest in self.tracks:
            self.release_dest(dest, env.cycle + 4)
        await env.wait_quiet(limit=40000)
        if env.bridge:
            await env.wait_far_quiet(limit=20000)
            await env.wait_for(env.local.idle, 20000)
        await env.wait_for(lambda: env.remote.idle() and env.link.rx_idle(), 20000)
        await env.cycles(200)

    # Judgement by the cycles seen at the ports

    def dump(self):
        import json
        rows = [(r.serial, int(r.write), getattr(r, "aw_cycle", None), r.accept_cycle, r.sop, r.code, r.dest,
                 r.axi_id, r.beats) for r in self.env.model.history]
        extra = {"tracks": {dest: (track.closes, track.opens) for dest, track in self.tracks.items()},
                 "drains": [(d.dest, d.start, d.mode, d.marker_cycle, d.answer, d.healthy, d.timed_out, d.readings)
                            for d in self.drains],
                 "markers": [(sop, header.dst, header.marker) for sop, header in self.markers],
                 "apb": self.apb_log}
        Path(os.environ["ATL_STORM_DUMP"] + f".{self.storm}.json").write_text(
            json.dumps({"rows": rows, **extra}, default=str))

    @staticmethod
    def latest_allocation(request):
        if request.sop is None:
            return math.inf
        return request.sop - TX_AFTER_SEND - SEND_AFTER_ALLOCATION

    def bounds(self, requests):
        """Least and greatest allocation cycle of each request, one at a time in arrival order."""
        low, high, bound = {}, {}, -math.inf
        for request in requests:
            bound = max(request.accept_cycle + ALLOCATION_AFTER_ARRIVAL, bound)
            low[request.serial] = bound
            bound += 1
        bound = math.inf
        for request in reversed(requests):
            bound = min(self.latest_allocation(request), bound)
            high[request.serial] = bound
            bound -= 1
        return low, high

    @staticmethod
    def fits(request, spans, cycle):
        """First allocation cycle from `cycle` on that fits the request's fate, or None."""
        span = spans.get(request.dest) if getattr(request, "eligible", False) else None
        if span is None:
            return cycle
        if request.code == ErrCode.DEST_FAILED:
            return Intervals.first(span.closed, cycle)
        if request.sop is not None:
            own = span.open_span_of(request.sop - TX_AFTER_SEND)
            return Intervals.first([own], cycle) if own else None
        return Intervals.first(span.open, cycle)

    def judge(self):
        """Checks each request's fate against its destination's state at its allocation cycle.

        A request is allocated no earlier than ALLOCATION_AFTER_ARRIVAL cycles
        after it arrives, no later than SEND_AFTER_ALLOCATION + TX_AFTER_SEND
        cycles before it shows on the TX lanes, and after every request of its
        own channel that arrived before it. The destination's state changes at the cycles that
        the APB accesses fix, except a re-admission, which falls between the
        drain answer and the first DEST_STATUS read that shows HEALTHY.

        Reads keep their AR order and writes their AW order, but the order
        between a read and a write is free, so each channel is held to its own
        order only. Requests that fit no single order across both channels are
        counted for the log and fail nothing.
        """
        model = self.env.model
        if os.environ.get("ATL_STORM_DUMP"):
            self.dump()
        spans = {dest: Intervals(track) for dest, track in self.tracks.items()}
        requests = sorted(model.history, key=lambda request: (request.accept_cycle, request.serial))
        low, high = {}, {}
        for write in (False, True):
            channel_low, channel_high = self.bounds([request for request in requests if request.write == write])
            low.update(channel_low)
            high.update(channel_high)

        stats = {"closed": 0, "open": 0, "ranged": 0, "order": 0}
        for request in requests:
            if not getattr(request, "eligible", False):
                continue
            span = spans.get(request.dest)
            if span is None:
                continue
            first, last = low[request.serial], high[request.serial]
            where = (f"request {request.serial} ({'write' if request.write else 'read'} id {request.axi_id} to "
                     f"{request.dest:#x}, arrived {request.accept_cycle}, allocated {first} to {last}, "
                     f"TX {request.sop})")
            if first > last:
                self.problem(f"{where}: no allocation cycle fits the ports")
                continue
            local = request.code == ErrCode.DEST_FAILED
            if request.sop is not None:
                send = request.sop - TX_AFTER_SEND
                if local:
                    self.problem(f"{where}: completed DEST_FAILED although it was sent")
                if span.open_span_of(send) is None:
                    self.problem(f"{where}: sent in cycle {send} while its destination was out of service")
            can_open = Intervals.meets(span.open, first, last)
            can_close = Intervals.meets(span.closed, first, last)
            if can_open and can_close:
                stats["ranged"] += 1
            elif span.near_edge(first, last):
                stats["closed" if can_close else "open"] += 1
            if local and not can_close:
                self.problem(f"{where}: completed DEST_FAILED, but its destination was in service in every "
                             f"cycle it can have been allocated")
            if not local and not can_open:
                self.problem(f"{where}: completed {ErrCode(request.code).name}, but its destination was out of "
                             f"service in every cycle it can have been allocated")

        # One allocation cycle per request that fits every fate of its channel
        for write in (False, True):
            bound = -math.inf
            for request in requests:
                if request.write != write:
                    continue
                base = max(request.accept_cycle + ALLOCATION_AFTER_ARRIVAL, bound)
                cycle = self.fits(request, spans, base)
                if cycle is None or cycle > high[request.serial]:
                    self.problem(f"request {request.serial} ({'write' if write else 'read'} to {request.dest:#x}) "
                                 f"arrived {request.accept_cycle} and completed {ErrCode(request.code).name}: no "
                                 f"allocation cycle from {base} to {high[request.serial]} fits its fate and the "
                                 f"order of its channel")
                    cycle = base
                bound = cycle + 1

        # Across both channels, for the log only
        groups = []
        for request in requests:
            if groups and groups[-1][0] == request.accept_cycle:
                groups[-1][1].append(request)
            else:
                groups.append((request.accept_cycle, [request]))
        bound, cases = -math.inf, []
        for arrival, members in groups:
            best = None
            for order in (members, members[::-1]):
                cycle, placed = max(arrival + ALLOCATION_AFTER_ARRIVAL, bound), True
                for request in order:
                    cycle = self.fits(request, spans, cycle)
                    if cycle is None or cycle > self.latest_allocation(request):
                        placed = False
                        break
                    cycle += 1
                if placed and (best is None or cycle < best):
                    best = cycle
            if best is None:
                stats["order"] += 1
                if len(cases) < 3:
                    cases.append(", ".join(
                        f"{'write' if request.write else 'read'} {request.serial} to {request.dest or 0:#x} arrived "
                        f"{arrival} completed {ErrCode(request.code).name} TX {request.sop}" for request in members))
                # Start the order again here, so that one case is counted once
                best = arrival + ALLOCATION_AFTER_ARRIVAL + len(members)
            bound = best
        if stats["order"]:
            self.env.log.info("storm %d: %d arrival groups fit no single order across reads and writes, "
                              "the first: %s", self.storm, stats["order"], "; ".join(cases))
        self.check_markers(high)
        return stats

    def check_markers(self, high):
        """Each drain marker leaves behind every request sent that was allocated before its drain started."""
        model = self.env.model
        for drain in self.drains:
            markers = [(sop, header) for sop, header in self.markers if header.dst == drain.dest and sop >= drain.start]
            if not markers:
                self.problem(f"no drain marker to {drain.dest:#x} after START_DRAIN in cycle {drain.start}")
                continue
            marker, header = min(markers, key=lambda item: item[0])
            if (header.src, header.session) != (SRC_NODE, self.env.session):
                self.problem(f"drain marker to {drain.dest:#x} in cycle {marker}: {header}")
            for request in model.history:
                if request.sop is not None and high.get(request.serial, math.inf) < drain.start \
                        and request.sop > marker:
                    self.problem(f"request {request.serial} allocated before the drain start of {drain.dest:#x} "
                                 f"in cycle {drain.start} left in cycle {request.sop}, after the marker in {marker}")

    async def final_checks(self, stats):
        env = self.env
        history = env.model.history
        codes = {}
        for request in history:
            codes[request.code] = codes.get(request.code, 0) + 1
        env.log.info("storm %d codes %s", self.storm,
                     {ErrCode(code).name: count for code, count in sorted(codes.items())})
        if len(history) != self.traffic.issued:
            self.problem(f"{len(history)} of {self.traffic.issued} requests completed")
        settled = await env.settle_tags(limit=4000)
        if settled is None:
            free, held = await env.tag_count()
            self.problem(f"TAG_COUNT {free} free and {held} quarantined after every drain and late response")
        timeouts = sum(codes.get(code, 0) for code in TIMEOUT_CODES)
        walks = sum(codes.get(code, 0) for code in WALK_CODES)
        unsent = codes.get(ErrCode.NOT_SENT, 0)
        answered = sum(drain.healthy is not None for drain in self.drains)
        timed_out = sum(drain.timed_out is not None for drain in self.drains)
        expected = {
            "CNT_DEST_FAILED": (self.forced, self.forced),
            "CNT_LOCAL_DEST_FAILED": (codes.get(ErrCode.DEST_FAILED, 0),) * 2,
            "CNT_NOT_SENT": (unsent, unsent),
            "CNT_TIMEOUT_ABORT": (timeouts, timeouts + unsent),
            "CNT_DEST_ABORT": (walks, walks + unsent),
            "CNT_DRAIN_DONE": (answered, answered),
            "CNT_DRAIN_TIMEOUT": (timed_out, timed_out),
            "CNT_DRAIN_DROPPED": (self.answers_dropped, self.answers_dropped),
        }
        if env.bridge:
            late = len(self.far_late)
            expected["CNT_CPL_LOCAL_TIMEOUT"] = (late, late)
            expected["CNT_CPL_LATE_DROPPED"] = (late, late)
        for name, (least, most) in expected.items():
            value = await env.read_reg(name)
            if not least <= value <= most:
                self.problem(f"{name} reads {value}, expected {least}" + (f" to {most}" if most != least else ""))
        print(f"storm {self.storm} (seed {SEED * 1000 + self.storm}): {len(history)} requests in "
              f"{self.end - self.start} cycles, {self.commands['FORCE_FAIL']} FORCE_FAIL, "
              f"{self.commands['START_DRAIN']} START_DRAIN ({answered} answered, {timed_out} timed out), "
              f"{self.commands['CLEAR']} CLEAR, {self.commands['refused']} refused, "
              f"{timeouts} timeouts, {walks} destination aborts, {unsent} NOT_SENT, "
              f"{codes.get(ErrCode.DEST_FAILED, 0)} DEST_FAILED, {self.answers_dropped} drain answers dropped, "
              f"{len(env.far.answered)} inbound answered; at a destination's edge {stats['closed']} decided "
              f"DEST_FAILED and {stats['open']} decided in service by the ports, {stats['ranged']} left to the "
              f"order of allocation, {stats['order']} arrival groups in no single order across reads and writes")
        await env.finish()


@cocotb.test()
@cocotb.parametrize(storm=STORMS)
async def test_storm(dut, storm):
    """Failures, drains, re-admissions, timeouts and late, stale and duplicate responses at random under load."""
    bench = StormBench(dut, storm)
    env = bench.env
    await bench.bring_up()
    await bench.run()
    bench.end = env.cycle
    stats = bench.judge()
    await bench.final_checks(stats)
    env.expect(stats["closed"] and stats["open"],
               f"storm {storm}: no request at a destination's edge was decided by the ports on "
               f"{'the DEST_FAILED side' if not stats['closed'] else 'the in-service side'}")
    env.check_errors()
    env.check_findings()
