"""Return order at AXI with aborts among answered requests on clustered IDs, under heavy R and B backpressure."""

import heapq
import os
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from atl_backpressure import Backpressure
from atl_bridge_env import FAR_SOURCES, BridgeEnv
from atl_defs import BEAT_BYTES, ErrCode, MsgType
from atl_env import window_dest
from atl_fault_env import TIMEOUT_CODES, WALK_CODES, FaultEnv, FaultModel
from atl_remote_node import Behavior

SEED = int(os.environ.get("ATL_SEED", "1"))

# Allocation to the first cycle on the TX port with nothing stalled, and the
# bound on the returns of a failed destination (interface specification,
# sections When a request is judged and Destination health)
ALLOCATION_TO_TX = 6
FAIL_RETURN_LIMIT = 1500

ABORT_CODES = TIMEOUT_CODES | WALK_CODES | {ErrCode.NOT_SENT}

# IDs in and around one group of 16, the last group next to the first, and the middle
ID_SETS = {
    "group 1": tuple(range(16, 32)),
    "top of group 0": (12, 13, 14, 15),
    "group 15": tuple(range(240, 256)),
    "bottom of group 0": (0, 1),
    "bottom of group 2": (32, 33),
    "groups 7 and 8": (126, 127, 128, 129),
}

# T of 3,360 and 3,840 cycles
EPOCH_TICKS = (105, 120, 105, 120)

WINDOWS = tuple(range(8))
FAIL_WINDOW = 6
INVALID_WINDOW = 100
DUE_WINDOWS = (4, 5)
DUE_READS = 48
LATENCY = {0: (15, 60), 1: (15, 60), 2: (100, 400), 3: (100, 400), 4: (500, 1500), 5: (500, 1500),
           6: (40, 200), 7: (1200, 2600)}
LINES_PER_PAGE = 4096 // BEAT_BYTES

# Responses held back to make timeouts, some of them released near T
HOLD_SHARE = 0.04
HOLDS_OPEN = 40
HOLDS_PER_DEST = 6

# RREADY and BREADY are low about two cycles in three
HEAVY_BACKPRESSURE = {"busy": 0.1, "short": (1, 20), "long": (100, 400), "long_share": 0.04}


class ReturnModel(FaultModel):
    """The fault model, with requests taken while a FORCE_FAIL is on its way free to go either way."""

    def __init__(self, config):
        super().__init__(config)
        self.accept_hooks = []
        self.landing = {}

    def accept(self, *args, **kwargs):
        request = super().accept(*args, **kwargs)
        request.sop = None
        start = self.landing.get(request.dest)
        if start is not None and not request.link and request.local_codes == frozenset({ErrCode.DEST_FAILED}):
            request.link = True
            request.either_local = True
            request.dest_failed_cycle = start
            self.counters["local_dest_failed"].low -= 1
            self.unsent.append(request)
        for hook in self.accept_hooks:
            hook(request)
        return request


class ReturnEnv(BridgeEnv, FaultEnv):
    def __init__(self, dut, seed):
        super().__init__(dut, seed=seed)
        self.model = ReturnModel(self.model.cfg)
        self.model.completion_hooks.append(self.watch_completion)
        self.model.response_hooks.append(self.watch_response)


class ReadyLog:
    """Running count of the cycles with RREADY or BREADY low."""

    def __init__(self, env):
        self.env = env
        self.low = {False: [0], True: [0]}
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = self.env.cycle
            for write, signal in ((False, dut.s_axi_rready), (True, dut.s_axi_bready)):
                series = self.low[write]
                while len(series) < cycle:
                    series.append(series[-1])
                if len(series) == cycle:
                    series.append(series[-1] + (not int(signal.value)))

    def between(self, write, first, last):
        series = self.low[write]
        last = min(last, len(series) - 1)
        first = max(first, 1)
        return series[last] - series[first - 1] if last >= first else 0

    def share(self, write, first, last):
        return self.between(write, first, last) / max(1, last - first + 1)


class Traffic:
    """Reads, writes and local requests on weighted ID sets, each to a fresh address."""

    def __init__(self, bench, weights):
        self.env = bench.env
        self.rng = bench.env.rng
        self.weights = weights
        self.lines = {window: 0 for window in WINDOWS}
        self.blocked = set()
        self.pending = {}
        self.issued = 0
        self.rate = 0.5
        self.phase_end = 0
        self.running = True
        self.paused = False
        self.write_share = 0.3
        self.max_beats = 4

    def pick_id(self):
        names = list(self.weights)
        name = self.rng.choices(names, [self.weights[name] for name in names])[0]
        return self.rng.choice(ID_SETS[name])

    def fresh_address(self, window, beats):
        line = self.lines[window]
        if line % LINES_PER_PAGE + beats > LINES_PER_PAGE:
            line += LINES_PER_PAGE - line % LINES_PER_PAGE
        self.lines[window] = line + beats
        return (window << 30) + line * BEAT_BYTES

    def accepted(self, request):
        window = request.addr >> 30
        self.pending[window] = self.pending.get(window, 0) - 1

    def issue(self):
        env, rng = self.env, self.rng
        write = rng.random() < self.write_share
        if (env.axi.aw.count() if write else env.axi.ar.count()) >= 3:
            return
        axi_id = self.pick_id()
        beats = rng.randint(1, self.max_beats)
        choice = rng.random()
        size = 6
        if choice < 0.015:
            window = INVALID_WINDOW
            addr = (window << 30) + rng.randrange(1 << 10) * 0x1000
        else:
            open_windows = [window for window in WINDOWS if window not in self.blocked]
            if not open_windows:
                return
            window = rng.choice(open_windows)
            addr = self.fresh_address(window, beats)
            if choice < 0.03:
                size = 5
        self.pending[window] = self.pending.get(window, 0) + 1
        if write:
            env.axi.write(axi_id, addr, beats - 1, size=size)
        else:
            env.axi.read(axi_id, addr, beats - 1, size=size)
        self.issued += 1

    async def run(self, count):
        env, rng = self.env, self.rng
        while self.running and self.issued < count and not env.errors:
            if env.cycle >= self.phase_end:
                self.rate = rng.choice((0.1, 0.3, 0.6, 1.0))
                self.phase_end = env.cycle + rng.randint(150, 800)
            if not self.paused and rng.random() < self.rate:
                self.issue()
            await RisingEdge(env.dut.clk)


class ReturnBench:
    def __init__(self, dut, seed, weights, hold_share=HOLD_SHARE):
        self.env = ReturnEnv(dut, seed)
        env = self.env
        self.rng = env.rng
        self.traffic = Traffic(self, weights)
        self.ready = ReadyLog(env)
        self.backpressure = Backpressure(seed + 1, **HEAVY_BACKPRESSURE)
        self.hold_share = hold_share
        self.holds = {}
        self.releases = []
        self.release_serial = 0
        self.failures = []
        self.silenced = set()
        self.open_by_id = {}
        self.peak_open = {name: 0 for name in ID_SETS}
        self.peak_id_open = {name: 0 for name in ID_SETS}
        self.aborts = []
        self.stopping = False
        env.link.tx_listeners.append(self.on_transmit)
        env.remote.hold_filter = self.hold_decision
        env.model.accept_hooks.append(self.on_accept)
        env.model.completion_hooks.append(self.on_completion)

    def problem(self, message):
        self.env.expect(False, message)

    # Bring-up

    async def bring_up(self):
        env = self.env
        await env.bring_up(windows=len(WINDOWS))
        for ids in ID_SETS.values():
            for axi_id in ids:
                await env.set_class(axi_id, self.rng.randrange(2))
        await env.set_timeouts(1, EPOCH_TICKS)
        # Thresholds of 0 are never reached, so no destination fails by strikes
        await env.set_thresholds(0, 0)
        await env.write_reg("IDLE_CYCLES", 0)
        for window in WINDOWS:
            env.remote.behavior[window_dest(window)] = Behavior(latency=LATENCY[window])
        if env.bridge:
            env.preload_ram(256)
        await env.wait_for(lambda: env.link.tx_credits[0] >= 16, 400)
        self.backpressure.attach(env.axi)
        self.start = env.cycle

    # Monitors

    def on_transmit(self, message, cycle):
        header = message.header
        if header.mtype not in (MsgType.RD_REQ, MsgType.WR_REQ):
            return
        request = self.env.model.tags[header.tag].request
        if request is not None and request.tag == header.tag and request.gen == header.gen:
            request.sop = message.sop_cycle

    def on_accept(self, request):
        self.traffic.accepted(request)
        key = request.axi_id
        self.open_by_id[key] = self.open_by_id.get(key, 0) + 1
        for name, ids in ID_SETS.items():
            if key in ids:
                self.peak_open[name] = max(self.peak_open[name], sum(self.open_by_id.get(i, 0) for i in ids))
                self.peak_id_open[name] = max(self.peak_id_open[name], self.open_by_id[key])

    def on_completion(self, request, cycle):
        model = self.env.model
        self.open_by_id[request.axi_id] -= 1
        if request.code in ABORT_CODES:
            behind = sum(1 for other in model.order.get((request.write, request.axi_id), ())
                         if other.response is not None)
            elsewhere = sum(1 for (write, axi_id), queue in model.order.items()
                            if write == request.write and axi_id != request.axi_id
                            for other in queue if other.response is not None)
            self.aborts.append((request, behind, elsewhere))
        hold = self.holds.get((request.tag, request.gen)) if request.tag is not None else None
        if hold is not None and hold["plan"] == "late":
            self.schedule_release(hold["dest"], request.tag, request.gen, cycle + self.rng.randint(20, 500))

    # Held responses

    def hold_decision(self, header):
        if self.stopping or header.mtype not in (MsgType.RD_REQ, MsgType.WR_REQ):
            return False
        dest = header.dst
        if dest in self.silenced or dest == window_dest(FAIL_WINDOW) or len(self.holds) >= HOLDS_OPEN:
            return False
        if self.rng.random() >= self.hold_share:
            return False
        if sum(hold["dest"] == dest for hold in self.holds.values()) >= HOLDS_PER_DEST:
            return False
        plan = "race" if self.rng.random() < 0.3 else "late"
        self.holds[(header.tag, header.gen)] = {"dest": dest, "plan": plan}
        if plan == "race":
            period = self.env.model.cfg.timeout_cycles(header.tclass)
            self.schedule_release(dest, header.tag, header.gen, self.env.cycle + period + self.rng.randint(-120, 200))
        return True

    def schedule_release(self, dest, tag, gen, due):
        self.release_serial += 1
        heapq.heappush(self.releases, (due, self.release_serial, dest, tag, gen))

    def release(self, dest, tag, gen, cycle):
        self.holds.pop((tag, gen), None)
        held = self.env.remote.held.get(dest, [])
        for response in held:
            if response.header.tag == tag and response.header.gen == gen:
                held.remove(response)
                self.env.remote.inject(response, cycle)
                return

    async def releaser(self):
        env = self.env
        while True:
            while self.releases and self.releases[0][0] <= env.cycle:
                _, _, dest, tag, gen = heapq.heappop(self.releases)
                if (tag, gen) in self.holds:
                    self.release(dest, tag, gen, env.cycle)
            await RisingEdge(env.dut.clk)

    async def far_traffic(self):
        env = self.env
        while env.bridge and not self.stopping and not env.errors:
            if self.rng.random() < 0.02 and len(env.far.open) < 24:
                env.far.random_request(self.rng.choice(FAR_SOURCES[:3]), lines=256)
            await RisingEdge(env.dut.clk)

    # Destination failure and drain

    def window_quiet(self, window):
        dest = window_dest(window)
        return not self.traffic.pending.get(window) and not any(
            request.dest == dest for request in self.env.model.outstanding())

    async def command_done(self):
        env = self.env
        for _ in range(400):
            status = await env.read_reg("DEST_CMD")
            if not status >> 31:
                return not (status >> 30) & 1
        return False

    async def fail_window(self, window):
        """FORCE_FAIL with requests to the destination outstanding and pending."""
        env = self.env
        model = env.model
        dest = window_dest(window)
        start = env.cycle
        # A request that waits for read slots can be allocated long after
        # its handshake, so any request not sent yet may end DEST_FAILED
        for request in list(model.unsent):
            if request.dest == dest:
                model.allow_local(request)
        model.force_fail(dest, start)
        model.landing[dest] = start
        held = sum(1 for request in model.outstanding() if request.dest == dest)
        sent = sum(1 for request in model.outstanding() if request.dest == dest and request.send_cycle is not None)
        kind = env.reg("HCMD_FORCE_FAIL") << env.reg("DEST_CMD_KIND_SHIFT")
        await env.write_reg("DEST_CMD", kind | dest)
        landed = env.cycle
        del model.landing[dest]
        if not await self.command_done():
            self.problem(f"FORCE_FAIL of {dest:#x} refused")
        self.failures.append({"dest": dest, "start": start, "landed": landed})
        env.log.info("FORCE_FAIL of %#x in cycle %d with %d requests open, %d of them sent", dest, landed, held, sent)

    async def failed_stretch(self, window, length):
        """Requests to the failed destination complete DEST_FAILED; then its late responses and a drain."""
        env = self.env
        dest = window_dest(window)
        await env.wait_walk(dest)
        self.traffic.blocked.discard(window)
        await env.cycles(length)
        self.traffic.blocked.add(window)
        if not await env.wait_for(lambda: self.window_quiet(window), 12000):
            self.problem(f"requests to failed window {window} still open")

        # Half the lost responses come back late, and the drain releases the rest
        held = env.remote.held.pop(dest, [])
        returned = held[::2]
        for index, response in enumerate(returned):
            env.remote.inject(response, env.cycle + 2 + 2 * index)
        if not await env.wait_for(lambda: all(response.sop_cycle for response in returned), 4000):
            self.problem(f"late responses of {dest:#x} not delivered")
        self.silenced.discard(dest)
        env.remote.behavior[dest] = Behavior(latency=LATENCY[window])
        if not await env.start_drain(dest):
            self.problem(f"START_DRAIN of {dest:#x} refused")
        await env.wait_drained(dest)
        self.traffic.blocked.discard(window)

    def silence(self, window):
        dest = window_dest(window)
        self.silenced.add(dest)
        self.env.remote.behavior[dest] = replace(self.env.remote.behavior_of(dest), silent=True)

    # End of test

    async def wind_down(self):
        env = self.env
        self.traffic.running = False
        if not await env.wait_for(env.quiet, 40000):
            self.report_open()
        self.stopping = True
        for _, _, dest, tag, gen in sorted(self.releases):
            if (tag, gen) in self.holds:
                self.release(dest, tag, gen, env.cycle + 2)
        self.releases = []
        if env.bridge:
            await env.wait_far_quiet(limit=20000)
        await env.wait_for(lambda: env.remote.idle() and env.link.rx_idle(), 20000)
        await env.cycles(100)

    def report_open(self):
        left = {}
        for request in self.env.model.outstanding():
            left.setdefault((request.write, request.axi_id), []).append(request)
        for (write, axi_id), requests in sorted(left.items())[:8]:
            head = requests[0]
            self.env.fail(f"{'B' if write else 'R'} id {axi_id}: {len(requests)} requests never returned, the oldest "
                          f"request {head.serial} to {head.dest if head.dest is None else hex(head.dest)} taken in "
                          f"{head.accept_cycle}, sent in {head.sop}, answered in {head.response_cycle}")

    def check_bounds(self):
        """Each abort within the specification's bound, stretched by the cycles its channel's READY was low."""
        cfg = self.env.model.cfg
        checked = {"timeout": 0, "failure": 0}
        margins = {"timeout": None, "failure": None}
        for request in self.env.model.history:
            if request.code in TIMEOUT_CODES and request.sop is None:
                self.problem(f"{ErrCode(request.code).name} of request {request.serial}, which was never sent")
            elif request.code in TIMEOUT_CODES:
                period = cfg.timeout_cycles(request.tclass)
                stalled = self.ready.between(request.write, request.accept_cycle, request.complete_cycle)
                latest = request.sop - ALLOCATION_TO_TX + period + period // 4 + stalled
                checked["timeout"] += 1
                margins["timeout"] = min_margin(margins["timeout"], latest - request.complete_cycle, stalled)
                if request.complete_cycle > latest:
                    self.problem(f"{ErrCode(request.code).name} of request {request.serial} (id {request.axi_id}, "
                                 f"class {request.tclass}) in cycle {request.complete_cycle}, sent in {request.sop}, "
                                 f"READY low {stalled} cycles, latest {latest}")
            failure = self.failure_of(request)
            if failure is not None and request.code in WALK_CODES | {ErrCode.NOT_SENT}:
                stalled = self.ready.between(request.write, failure["landed"], request.complete_cycle)
                latest = failure["landed"] + FAIL_RETURN_LIMIT + stalled
                checked["failure"] += 1
                margins["failure"] = min_margin(margins["failure"], latest - request.complete_cycle, stalled)
                if request.complete_cycle > latest:
                    self.problem(f"{ErrCode(request.code).name} of request {request.serial} (id {request.axi_id}) "
                                 f"in cycle {request.complete_cycle}, FORCE_FAIL in {failure['landed']}, "
                                 f"READY low {stalled} cycles, latest {latest}")
        return checked, margins

    def failure_of(self, request):
        for failure in self.failures:
            if request.dest == failure["dest"] and request.dest_failed_cycle == failure["start"]:
                return failure
        return None

    def summary(self):
        env = self.env
        codes = {}
        for request in env.model.history:
            codes[ErrCode(request.code).name] = codes.get(ErrCode(request.code).name, 0) + 1
        by_set = {name: 0 for name in ID_SETS}
        behind = elsewhere = 0
        for request, same, other in self.aborts:
            for name, ids in ID_SETS.items():
                if request.axi_id in ids:
                    by_set[name] += 1
            behind += same > 0
            elsewhere += other > 0
        span = (self.start, env.cycle)
        return {
            "codes": codes,
            "aborts by ID set": by_set,
            "aborts with answered requests behind them on their ID": behind,
            "aborts with answered requests waiting on other IDs": elsewhere,
            "peak open per ID set": dict(self.peak_open),
            "peak open on one ID per ID set": dict(self.peak_id_open),
            "RREADY low share": round(self.ready.share(False, *span), 3),
            "BREADY low share": round(self.ready.share(True, *span), 3),
        }

    def expect_stimulus(self, figures, least):
        """The run reached the cases it was written for."""
        by_set = figures["aborts by ID set"]
        for name, count in least["aborts by ID set"].items():
            if by_set[name] < count:
                self.problem(f"{by_set[name]} aborts on the IDs of {name}, expected at least {count}")
        for name, count in least["peak open per ID set"].items():
            if figures["peak open per ID set"][name] < count:
                self.problem(f"at most {figures['peak open per ID set'][name]} requests open on {name}, "
                             f"expected at least {count}")
        for name in ("aborts with answered requests behind them on their ID",
                     "aborts with answered requests waiting on other IDs"):
            if figures[name] < least[name]:
                self.problem(f"{figures[name]} {name}, expected at least {least[name]}")
        for code, count in least["codes"].items():
            if figures["codes"].get(code, 0) < count:
                self.problem(f"{figures['codes'].get(code, 0)} completions with {code}, expected at least {count}")
        for name in ("RREADY low share", "BREADY low share"):
            if figures[name] < 0.5:
                self.problem(f"{name} {figures[name]}, expected heavy backpressure")

    async def finish(self, figures, least):
        env = self.env
        checked, margins = self.check_bounds()
        self.expect_stimulus(figures, least)
        for name, value in figures.items():
            env.log.info("%s: %s", name, value)
        for kind in ("timeout", "failure"):
            env.log.info("%d %s aborts within their bound, the closest (cycles to spare, READY low) %s",
                         checked[kind], kind, margins[kind])
        if env.bridge:
            await env.finish_bridge()
        else:
            await env.finish()
        env.check_findings()


def min_margin(closest, spare, stalled):
    return (spare, stalled) if closest is None or spare < closest[0] else closest


@cocotb.test()
async def test_timeouts_and_failure_among_answered(dut):
    """Timeouts, late responses and a destination failure among answered requests on IDs 12 to 33, 126 to 129
    and 240 to 255 with 0 and 1, with R and B low two cycles in three."""
    bench = ReturnBench(dut, SEED * 1000 + 701, {"group 1": 45, "top of group 0": 15, "group 15": 25,
                                                 "bottom of group 0": 10, "bottom of group 2": 5,
                                                 "groups 7 and 8": 5})
    env = bench.env
    await bench.bring_up()
    tasks = [cocotb.start_soon(bench.releaser()), cocotb.start_soon(bench.far_traffic())]
    traffic = cocotb.start_soon(bench.traffic.run(2000))

    # The failing destination goes silent, then requests to it also wait for VC 0 credit
    await env.until(bench.start + 1400)
    bench.silence(FAIL_WINDOW)
    await env.until(bench.start + 2700)
    env.link.starve[0] = True
    await env.cycles(300)
    await bench.fail_window(FAIL_WINDOW)
    env.link.starve[0] = False
    await bench.failed_stretch(FAIL_WINDOW, 800)

    await traffic
    await bench.wind_down()
    figures = bench.summary()
    tasks[0].cancel()
    await bench.finish(figures, {
        "aborts by ID set": {"group 1": 20, "top of group 0": 5, "group 15": 10, "bottom of group 0": 3,
                             "groups 7 and 8": 2},
        "peak open per ID set": {"group 1": 64, "group 15": 32},
        "aborts with answered requests behind them on their ID": 10,
        "aborts with answered requests waiting on other IDs": 30,
        "codes": {"READ_TIMEOUT": 10, "WRITE_UNKNOWN": 3, "DEST_ABORT_READ": 5, "DEST_FAILED": 10},
    })


@cocotb.test()
async def test_abort_storm_in_one_group(dut):
    """VC 0 starved past T, so requests on IDs 240 to 255, 0 and 16 to 31 abort NOT_SENT in bulk while
    answers arrive for reads sent just before, R and B are held and a destination failure lands among them."""
    bench = ReturnBench(dut, SEED * 1000 + 702, {"group 15": 40, "bottom of group 0": 15, "group 1": 30,
                                                 "top of group 0": 10, "bottom of group 2": 5,
                                                 "groups 7 and 8": 5}, hold_share=0.01)
    env = bench.env
    traffic = bench.traffic
    await bench.bring_up()
    period = min(env.model.cfg.timeout_cycles(tclass) for tclass in range(4))
    traffic.blocked.update(DUE_WINDOWS)
    for window in DUE_WINDOWS:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(period - 350, period - 60))
    tasks = [cocotb.start_soon(bench.releaser()), cocotb.start_soon(bench.far_traffic())]
    running = cocotb.start_soon(traffic.run(100000))

    # Reads sent with the last VC 0 credits are answered just before the requests behind them time out
    await env.until(bench.start + 1350)
    bench.silence(FAIL_WINDOW)
    await env.until(bench.start + 1500)
    traffic.paused = True
    env.link.starve[0] = True
    for index in range(DUE_READS):
        env.axi.read(traffic.pick_id(), traffic.fresh_address(DUE_WINDOWS[index % len(DUE_WINDOWS)], 1), 0)
        await RisingEdge(dut.clk)
    await env.wait_for(lambda: env.link.tx_credits[0] == 0 or not env.model.unsent, 400)
    starved = env.cycle

    # Mostly 64 B reads while starved, so the read slots and the write data
    # buffer leave room for many pending requests
    traffic.write_share, traffic.max_beats = 0.1, 1
    traffic.paused = False

    # R and B held low as the first pending requests time out
    await env.until(starved + period - 200)
    bench.backpressure.hold = True
    await env.cycles(500)
    bench.backpressure.hold = False

    await env.until(starved + period + 60)
    await bench.fail_window(FAIL_WINDOW)
    await env.until(starved + period + 1200)
    env.link.starve[0] = False
    traffic.write_share, traffic.max_beats = 0.3, 4
    await bench.failed_stretch(FAIL_WINDOW, 600)
    await env.cycles(1500)
    traffic.running = False

    await running
    await bench.wind_down()
    figures = bench.summary()
    tasks[0].cancel()
    await bench.finish(figures, {
        "aborts by ID set": {"group 15": 30, "bottom of group 0": 5, "group 1": 20, "top of group 0": 5,
                             "groups 7 and 8": 2},
        "peak open per ID set": {"group 15": 64, "group 1": 48},
        "aborts with answered requests behind them on their ID": 10,
        "aborts with answered requests waiting on other IDs": 50,
        "codes": {"NOT_SENT": 100, "READ_TIMEOUT": 1, "DEST_FAILED": 5},
    })
