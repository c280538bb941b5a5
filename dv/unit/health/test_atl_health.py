"""Unit tests of atl_health against a reference model of destination health."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

NUM_DEST = 1024
NUM_DRAINS = 4
NUM_LOOKUPS = 4
STRIKE_MAX = 15

HEALTHY, SUSPECT, FAILED, DRAINING = 0, 1, 2, 3
FORCE_FAIL, START_DRAIN, CLEAR = 0, 1, 2
WALK_ABORT, WALK_RELEASE = 0, 1
ERR_DEST_FAILED = 3


class HealthModel:
    """Destination states and strikes as the specification gives them.

    Strikes and clears take effect one cycle after their input and commands in
    their own cycle. Where several hit one destination in the same update, a
    command wins over a clear and a clear over strikes. Two strikes on one
    destination add two. In a cycle without a command, a drain slot can return
    its destination to HEALTHY (release walk done, strikes cleared) or to FAILED
    (drain timed out), and it then takes the command's place.
    """

    def __init__(self, suspect_threshold, fail_threshold):
        self.suspect_threshold = suspect_threshold
        self.fail_threshold = fail_threshold
        self.state = [HEALTHY] * NUM_DEST
        self.strikes = [0] * NUM_DEST
        self.failures = []
        self.suspects = 0
        self.refusals = 0
        self.delayed = ([], None)

    def command(self, kind, dest, walk_busy=False, slot_free=True):
        state = self.state[dest]
        if kind in (FORCE_FAIL, CLEAR):
            return state in (HEALTHY, SUSPECT)
        return state == FAILED and not walk_busy and slot_free

    def update(self, strikes, clear, cmd, slot_event=None):
        """strikes and clear arrived a cycle ago, cmd is of this cycle, and
        slot_event is a drain slot's (dest, new state) in a cycle without cmd."""
        ctrl_dest = None
        refused = None
        if slot_event is not None:
            assert cmd is None
            ctrl_dest, state = slot_event
            self.state[ctrl_dest] = state
            if state == HEALTHY:
                self.strikes[ctrl_dest] = 0
        if cmd is not None:
            kind, dest = cmd
            if self.command(kind, dest):
                ctrl_dest = dest
                refused = False
                if kind == FORCE_FAIL:
                    self.state[dest] = FAILED
                    self.failures.append(dest)
                elif kind == CLEAR:
                    self.state[dest] = HEALTHY
                    self.strikes[dest] = 0
                else:
                    self.state[dest] = DRAINING
            else:
                refused = True
                self.refusals += 1

        if clear is not None and clear != ctrl_dest:
            self.strikes[clear] = 0
            if self.state[clear] == SUSPECT:
                self.state[clear] = HEALTHY

        counts = {}
        for dest in strikes:
            counts[dest] = counts.get(dest, 0) + 1
        for dest, count in counts.items():
            if dest == clear or dest == ctrl_dest:
                continue
            total = min(STRIKE_MAX, self.strikes[dest] + count)
            self.strikes[dest] = total
            if self.state[dest] in (HEALTHY, SUSPECT):
                if self.fail_threshold and total >= self.fail_threshold:
                    self.state[dest] = FAILED
                    self.failures.append(dest)
                elif self.suspect_threshold and total >= self.suspect_threshold:
                    if self.state[dest] == HEALTHY:
                        self.suspects += 1
                    self.state[dest] = SUSPECT
        return refused


class Bench:
    def __init__(self, dut, suspect_threshold=3, fail_threshold=5, timeout_ticks=40, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = HealthModel(suspect_threshold, fail_threshold)
        self.suspect_threshold = suspect_threshold
        self.fail_threshold = fail_threshold
        self.timeout_ticks = timeout_ticks
        self.cycle = 0
        self.walk_requests = []
        self.walk_done_queue = []
        self.auto_walk_delay = None
        self.logs = []
        self.markers = []
        self.events = {"suspect": 0, "failed": 0, "drain_timeout": 0, "drain_done": 0}
        self.event_cycles = {"drain_timeout": [], "drain_done": []}
        self.refused = []
        self.answers = []
        self.drops = []
        self.inputs = {}
        self.tick_period = 4
        self.marker_ready = 1
        self.lp_block = 0

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.suspect_threshold.value = self.suspect_threshold
        dut.fail_threshold.value = self.fail_threshold
        dut.drain_timeout_ticks.value = self.timeout_ticks
        dut.session_valid.value = 1
        dut.session.value = 6
        for name in ("tick", "lp_block", "strike_valid", "strike_dest0", "strike_dest1", "clear_valid",
                     "clear_dest", "cmd_valid", "cmd_kind", "cmd_dest", "rd_dest",
                     "lookup_dest0", "lookup_dest1", "lookup_dest2", "lookup_dest3",
                     "walk_done_valid", "walk_done_dest", "walk_done_kind", "marker_ready",
                     "answer_valid", "answer_src", "answer_num", "answer_session"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive(self, **values):
        self.inputs.update(values)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        values = dict(tick=int(self.cycle % self.tick_period == 0), strike_valid=0, clear_valid=0,
                      cmd_valid=0, walk_done_valid=0, answer_valid=0,
                      marker_ready=self.marker_ready, lp_block=self.lp_block)
        if self.walk_done_queue and self.walk_done_queue[0][0] <= self.cycle:
            _, dest, kind = self.walk_done_queue.pop(0)
            values.update(walk_done_valid=1, walk_done_dest=dest, walk_done_kind=kind)
        values.update(self.inputs)
        self.inputs = {}
        for name, value in values.items():
            getattr(dut, name).value = value
        await Timer(1, unit="ns")

        # Outputs of this cycle
        if int(dut.walk_req_valid.value):
            request = (self.cycle, int(dut.walk_req_dest.value), int(dut.walk_req_kind.value))
            self.walk_requests.append(request)
            if self.auto_walk_delay is not None:
                self.walk_done_queue.append(
                    (self.cycle + self.auto_walk_delay, request[1], request[2]))
                self.walk_done_queue.sort()
        if int(dut.log_valid.value):
            assert int(dut.log_code.value) == ERR_DEST_FAILED
            assert int(dut.log_other_zero.value) == 1
            self.logs.append((self.cycle, int(dut.log_dest.value)))
        if int(dut.marker_valid.value) and values["marker_ready"]:
            self.markers.append((self.cycle, int(dut.marker_dest.value),
                                 int(dut.marker_num.value)))
        if int(dut.cmd_done.value):
            self.refused.append(int(dut.cmd_refused.value))
        for key, name in (("suspect", "evt_dest_suspect"), ("failed", "evt_dest_failed"),
                          ("drain_timeout", "evt_drain_timeout"),
                          ("drain_done", "evt_drain_done")):
            if int(getattr(dut, name).value):
                self.events[key] += 1
                if key in self.event_cycles:
                    self.event_cycles[key].append(self.cycle)
        assert int(dut.evt_other_zero.value) == 1
        if values["answer_valid"]:
            self.answers.append(self.cycle)
        if int(dut.drain_dropped.value):
            self.drops.append(self.cycle)
        assert int(dut.drain_busy.value) == int(int(dut.drains_busy.value) != 0)
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def read(self, dest):
        """State, strikes and walk flag of one destination, read back combinationally."""
        self.dut.rd_dest.value = dest
        await Timer(1, unit="ns")
        return (int(self.dut.rd_state.value), int(self.dut.rd_strikes.value),
                int(self.dut.rd_walk_busy.value))

    async def command(self, kind, dest):
        self.drive(cmd_valid=1, cmd_kind=kind, cmd_dest=dest)
        before = len(self.refused)
        await self.step()
        await self.step()
        assert len(self.refused) == before + 1
        return not self.refused[-1]

    async def strike(self, dest0, dest1=None, clear=None):
        values = dict(strike_valid=1 if dest1 is None else 3, strike_dest0=dest0,
                      strike_dest1=dest0 if dest1 is None else dest1)
        if clear is not None:
            values.update(clear_valid=1, clear_dest=clear)
        self.drive(**values)
        await self.step()


async def expect(bench, dest, state, strikes=None):
    await bench.step()
    await bench.step()
    got_state, got_strikes, _ = await bench.read(dest)
    assert got_state == state, f"dest {dest}: state {got_state}, expected {state}"
    if strikes is not None:
        assert got_strikes == strikes, f"dest {dest}: {got_strikes} strikes, expected {strikes}"


class Lockstep:
    """Runs the bench and the model cycle by cycle and checks every lookup answer.

    A destination presented on a lookup port in cycle t must be answered in
    cycle t+1 with its state in cycle t+1, that is with the model's state after
    the update of cycle t. The drain events of the update of cycle t are seen
    in cycle t+1, so each update is made in the model a cycle late, once its
    answers are due. Answers that differ from the state the destination had
    when it was presented are kept in forwarded as (cycle, port, dest, state).
    """

    def __init__(self, bench, fresh=False):
        self.bench = bench
        self.model = bench.model
        self.history = []
        self.drain_dest = None
        self.checked = 0
        self.forwarded = []
        self.commands = 0
        # Right after start() every answer is for dest 0, which is HEALTHY
        self.expected = [HEALTHY] * NUM_LOOKUPS if fresh else None

    async def cycle(self, lookups, strikes=(None, None), clear=None, cmd=None):
        bench = self.bench
        dut = bench.dut
        values = {f"lookup_dest{port}": dest for port, dest in enumerate(lookups)}
        mask = sum(1 << port for port, dest in enumerate(strikes) if dest is not None)
        values["strike_valid"] = mask
        for port, dest in enumerate(strikes):
            if dest is not None:
                values[f"strike_dest{port}"] = dest
        if clear is not None:
            values.update(clear_valid=1, clear_dest=clear)
        if cmd is not None:
            values.update(cmd_valid=1, cmd_kind=cmd[0], cmd_dest=cmd[1])
        bench.drive(**values)
        refusals = len(bench.refused)
        await bench.step()
        got = answers(dut)
        slot_event = None
        if int(dut.evt_drain_done.value):
            slot_event = (self.drain_dest, HEALTHY)
        elif int(dut.evt_drain_timeout.value):
            slot_event = (self.drain_dest, FAILED)

        # Update of the cycle before, then its answers
        if self.history:
            last = self.history[-1]
            registered = self.history[-2] if len(self.history) > 1 else dict(strikes=[], clear=None)
            before = [self.model.state[dest] for dest in last["lookups"]]
            refused = self.model.update(registered["strikes"], registered["clear"], last["cmd"],
                                        slot_event)
            if last["cmd"] is not None:
                assert len(bench.refused) == refusals + 1
                assert bool(bench.refused[-1]) == refused, f"cycle {bench.cycle}: command {last['cmd']}"
                self.commands += 1
            self.expected = [self.model.state[dest] for dest in last["lookups"]]
            for port, dest in enumerate(last["lookups"]):
                if self.expected[port] != before[port]:
                    self.forwarded.append((bench.cycle - 2, port, dest, self.expected[port]))
        else:
            assert slot_event is None
        if self.expected is not None:
            for port in range(NUM_LOOKUPS):
                assert got[port] == self.expected[port], (
                    f"cycle {bench.cycle - 1} port {port}: answer {got[port]}, "
                    f"expected {self.expected[port]}")
            self.checked += NUM_LOOKUPS
        self.history.append(dict(lookups=list(lookups), cmd=cmd, clear=clear,
                                 strikes=[dest for dest in strikes if dest is not None]))
        self.history = self.history[-2:]

    async def run(self, cycles, pattern):
        for _ in range(cycles):
            await self.cycle(pattern(self.bench.cycle))


@cocotb.test()
async def test_thresholds(dut):
    """SUSPECT and FAILED at their thresholds, one report per failure, saturation."""
    bench = Bench(dut, suspect_threshold=3, fail_threshold=5)
    await bench.start()
    dest = 77
    for count in range(1, 5):
        await bench.strike(dest)
        await expect(bench, dest, SUSPECT if count >= 3 else HEALTHY, count)
    assert bench.events["suspect"] == 1
    await bench.strike(dest)
    await expect(bench, dest, FAILED, 5)
    await bench.run(10)
    assert [request[1:] for request in bench.walk_requests] == [(dest, WALK_ABORT)]
    assert [log[1] for log in bench.logs] == [dest]
    assert bench.events["failed"] == 1
    _, _, busy = await bench.read(dest)
    assert busy == 1

    # Strikes keep counting on a failed destination and saturate
    for _ in range(14):
        await bench.strike(dest)
    await expect(bench, dest, FAILED, STRIKE_MAX)
    assert len(bench.walk_requests) == 1 and len(bench.logs) == 1

    # A zero threshold never fires
    bench2 = Bench(dut, suspect_threshold=0, fail_threshold=0)
    await bench2.start(clock=False)
    for _ in range(20):
        await bench2.strike(9)
    await expect(bench2, 9, HEALTHY, STRIKE_MAX)
    assert bench2.events["suspect"] == 0 and not bench2.walk_requests


@cocotb.test()
async def test_same_cycle(dut):
    """Two strikes on one destination add two, and a clear beats a strike."""
    bench = Bench(dut, suspect_threshold=2, fail_threshold=4)
    await bench.start()
    await bench.strike(10, 10)
    await expect(bench, 10, SUSPECT, 2)
    await bench.strike(10, 11, clear=10)
    await expect(bench, 10, HEALTHY, 0)
    _, strikes, _ = await bench.read(11)
    assert strikes == 1

    # Two destinations fail in one cycle: two walks, logs and events
    await bench.strike(20, 21)
    await bench.strike(20, 21)
    await bench.strike(20, 21)
    await bench.strike(20, 21)
    await bench.run(10)
    assert sorted(request[1] for request in bench.walk_requests) == [20, 21]
    assert sorted(log[1] for log in bench.logs) == [20, 21]
    assert bench.events["failed"] == 2
    assert bench.events["suspect"] == 3

    # A command and a strike on one destination in the same update: the command wins
    await bench.strike(30)
    await bench.strike(30)
    bench.drive(strike_valid=1, strike_dest0=30, strike_dest1=30)
    await bench.step()
    bench.drive(cmd_valid=1, cmd_kind=CLEAR, cmd_dest=30)
    await bench.step()
    await expect(bench, 30, HEALTHY, 0)


@cocotb.test()
async def test_random_against_model(dut):
    """Random strikes, clears and commands on a few destinations follow the model, and
    four lookups on random destinations get each destination's state as of their answer."""
    bench = Bench(dut, suspect_threshold=4, fail_threshold=9, seed=17)
    await bench.start()
    bench.auto_walk_delay = 30
    lockstep = Lockstep(bench, fresh=True)
    model = bench.model
    rng = bench.rng
    dests = [0, 1, 2, 31, 32, 33, 500, 1023]
    for _ in range(4000):
        strikes = [rng.choice(dests) if rng.random() < 0.35 else None for _ in range(2)]
        clear = rng.choice(dests) if rng.random() < 0.08 else None
        cmd = None
        if rng.random() < 0.03:
            cmd = (rng.choice((FORCE_FAIL, CLEAR)), rng.choice(dests))
        lookups = [rng.choice(dests) for _ in range(NUM_LOOKUPS)]
        await lockstep.cycle(lookups, strikes, clear, cmd)
    await lockstep.run(3, lambda cycle: [dests[cycle % len(dests)]] * NUM_LOOKUPS)
    await bench.run(100)

    for dest in range(NUM_DEST):
        state, strikes, _ = await bench.read(dest)
        assert (state, strikes) == (model.state[dest], model.strikes[dest]), f"dest {dest}"
    assert sorted(request[1] for request in bench.walk_requests) == sorted(model.failures)
    assert all(request[2] == WALK_ABORT for request in bench.walk_requests)
    assert sorted(log[1] for log in bench.logs) == sorted(model.failures)
    assert bench.events["failed"] == len(model.failures)
    assert bench.events["suspect"] == model.suspects
    assert sum(bench.refused) == model.refusals
    assert lockstep.forwarded, "no lookup met a change in the cycle it was presented"
    dut._log.info("%d failures, %d suspects, %d refusals, %d answers, %d forwarded",
                  len(model.failures), model.suspects, model.refusals, lockstep.checked,
                  len(lockstep.forwarded))


async def fail_and_walk(bench, dest):
    assert await bench.command(FORCE_FAIL, dest)
    await bench.run(6)
    request = [request for request in bench.walk_requests if request[1] == dest]
    assert request and request[-1][2] == WALK_ABORT
    bench.walk_done_queue.append((bench.cycle, dest, WALK_ABORT))
    await bench.run(3)


@cocotb.test()
async def test_force_fail_and_drain(dut):
    """Force fail, drain refusals, marker, answer, release walk and return to HEALTHY."""
    bench = Bench(dut, timeout_ticks=500)
    await bench.start()
    dest = 300

    # Drain refused while HEALTHY, force fail accepted once
    assert not await bench.command(START_DRAIN, dest)
    assert await bench.command(FORCE_FAIL, dest)
    assert not await bench.command(FORCE_FAIL, dest)
    assert not await bench.command(CLEAR, dest)
    await bench.run(6)
    assert [request[1:] for request in bench.walk_requests] == [(dest, WALK_ABORT)]
    assert [log[1] for log in bench.logs] == [dest]
    assert bench.events["failed"] == 1

    # Refused until the abort walk is done
    assert not await bench.command(START_DRAIN, dest)
    _, _, busy = await bench.read(dest)
    assert busy == 1
    bench.walk_done_queue.append((bench.cycle, dest, WALK_ABORT))
    await bench.run(3)
    _, _, busy = await bench.read(dest)
    assert busy == 0

    # Marker waits for ingress
    bench.marker_ready = 0
    assert await bench.command(START_DRAIN, dest)
    await expect(bench, dest, DRAINING)
    assert int(dut.drains_busy.value) == 1 and int(dut.drain_busy.value) == 1
    assert int(dut.marker_valid.value) == 1
    await bench.run(5)
    bench.marker_ready = 1
    await bench.run(3)
    assert [marker[1:] for marker in bench.markers] == [(dest, 0)]

    # Wrong session, wrong marker number and wrong source are ignored
    for src, num, session in ((dest, 0, 5), (dest, 1, 6), (dest + 1, 0, 6)):
        bench.drive(answer_valid=1, answer_src=src, answer_num=num, answer_session=session)
        await bench.run(4)
    assert len(bench.walk_requests) == 1
    assert bench.drops == [cycle + 1 for cycle in bench.answers], "three answers dropped"

    # The answer starts a release walk and the destination stays DRAINING until it ends
    bench.drive(answer_valid=1, answer_src=dest, answer_num=0, answer_session=6)
    await bench.run(4)
    assert bench.walk_requests[-1][1:] == (dest, WALK_RELEASE)
    for _ in range(200):
        await bench.step()
        state, _, busy = await bench.read(dest)
        assert state == DRAINING and busy == 1
    assert bench.events["drain_done"] == 0
    bench.walk_done_queue.append((bench.cycle, dest, WALK_RELEASE))
    await bench.run(4)
    assert await bench.read(dest) == (HEALTHY, 0, 0)
    assert bench.events["drain_done"] == 1
    assert len(bench.drops) == 3, "the drain's own answer was counted as dropped"
    assert int(dut.drains_busy.value) == 0 and int(dut.drain_busy.value) == 0
    assert bench.events["drain_timeout"] == 0


@cocotb.test()
async def test_drain_timeout(dut):
    """An unanswered drain returns to FAILED after its ticks and ignores a late answer."""
    ticks = 25
    bench = Bench(dut, timeout_ticks=ticks)
    await bench.start()
    bench.tick_period = 3
    dest = 513
    await fail_and_walk(bench, dest)
    assert await bench.command(START_DRAIN, dest)
    start = bench.cycle
    await bench.run(ticks * bench.tick_period + 20)
    assert bench.events["drain_timeout"] == 1
    elapsed = bench.event_cycles["drain_timeout"][0] - start
    assert ticks * bench.tick_period - 4 <= elapsed <= (ticks + 1) * bench.tick_period + 6
    assert await bench.read(dest) == (FAILED, 0, 0)
    assert [log[1] for log in bench.logs] == [dest, dest]
    assert int(dut.drains_busy.value) == 0

    walks = len(bench.walk_requests)
    bench.drive(answer_valid=1, answer_src=dest, answer_num=0, answer_session=6)
    await bench.run(10)
    assert len(bench.walk_requests) == walks
    assert (await bench.read(dest))[0] == FAILED
    assert bench.drops == [bench.answers[-1] + 1], "answer after the timeout not dropped"

    # The drain can be started again
    assert await bench.command(START_DRAIN, dest)
    await expect(bench, dest, DRAINING)


@cocotb.test()
async def test_drain_low_power(dut):
    """A drain started in low power times only once the link is up again, so a wake-up
    longer than the drain timeout still lets the answer in."""
    ticks = 20
    bench = Bench(dut, timeout_ticks=ticks)
    await bench.start()
    bench.tick_period = 3
    limit = ticks * bench.tick_period
    answered, silent = 260, 261
    await fail_and_walk(bench, answered)
    await fail_and_walk(bench, silent)

    # Marker taken by ingress but held back for three drain timeouts
    bench.lp_block = 1
    assert await bench.command(START_DRAIN, answered)
    await bench.run(3 * limit)
    assert bench.events["drain_timeout"] == 0
    assert [marker[1:] for marker in bench.markers] == [(answered, 0)]
    assert (await bench.read(answered))[0] == DRAINING

    # Link up, the answer comes a few ticks before the timeout
    bench.lp_block = 0
    await bench.run(limit - 4 * bench.tick_period)
    bench.drive(answer_valid=1, answer_src=answered, answer_num=0, answer_session=6)
    await bench.run(4)
    assert bench.walk_requests[-1][1:] == (answered, WALK_RELEASE)
    bench.walk_done_queue.append((bench.cycle, answered, WALK_RELEASE))
    await bench.run(4)
    assert await bench.read(answered) == (HEALTHY, 0, 0)
    assert bench.events["drain_done"] == 1 and bench.events["drain_timeout"] == 0
    assert not bench.drops

    # An unanswered drain times out a full timeout after the link is up, not before
    bench.lp_block = 1
    bench.marker_ready = 0
    assert await bench.command(START_DRAIN, silent)
    await bench.run(2 * limit)
    bench.lp_block = 0
    bench.marker_ready = 1
    link_up = bench.cycle
    await bench.run(limit + 20)
    assert [marker[1:] for marker in bench.markers] == [(answered, 0), (silent, 0)]
    assert bench.events["drain_timeout"] == 1
    elapsed = bench.event_cycles["drain_timeout"][0] - link_up
    assert limit - 4 <= elapsed <= limit + bench.tick_period + 6, f"timed out after {elapsed}"
    assert await bench.read(silent) == (FAILED, 0, 0)


@cocotb.test()
async def test_four_drains(dut):
    """Four drains in flight, a fifth refused, markers numbered by slot."""
    bench = Bench(dut, timeout_ticks=2000)
    await bench.start()
    dests = [4, 40, 400, 1000, 1001]
    for dest in dests:
        await fail_and_walk(bench, dest)
    bench.marker_ready = 0
    for dest in dests[:4]:
        assert await bench.command(START_DRAIN, dest)
    assert not await bench.command(START_DRAIN, dests[4])
    assert int(dut.drains_busy.value) == 0b1111

    # Markers go out one at a time under backpressure
    for _ in range(4):
        await bench.run(3)
        bench.marker_ready = 1
        await bench.step()
        bench.marker_ready = 0
    await bench.run(2)
    assert [marker[1:] for marker in bench.markers] == [(dest, slot)
                                                        for slot, dest in enumerate(dests[:4])]

    # Answers out of order, each release walk finishes its own drain
    bench.auto_walk_delay = 20
    for slot in (2, 0, 3, 1):
        bench.drive(answer_valid=1, answer_src=dests[slot], answer_num=slot, answer_session=6)
        await bench.step()
    await bench.run(60)
    assert bench.events["drain_done"] == 4
    for dest in dests[:4]:
        assert await bench.read(dest) == (HEALTHY, 0, 0)
    assert int(dut.drains_busy.value) == 0
    assert await bench.command(START_DRAIN, dests[4])


@cocotb.test()
async def test_reset_mid_drain(dut):
    """A reset during a drain frees every slot and returns every destination to HEALTHY,
    and a strike in the first cycle after reset counts."""
    bench = Bench(dut, suspect_threshold=1, fail_threshold=3)
    await bench.start()
    await fail_and_walk(bench, 12)
    assert await bench.command(START_DRAIN, 12)
    await bench.strike(13)
    await bench.run(5)
    dut.rst_n.value = 0
    await bench.run(3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.strike_valid.value = 1
    dut.strike_dest0.value = 14
    await Timer(1, unit="ns")
    bench.cycle += 1
    await bench.run(4)
    assert int(dut.drains_busy.value) == 0
    assert await bench.read(12) == (HEALTHY, 0, 0)
    assert await bench.read(13) == (HEALTHY, 0, 0)
    assert await bench.read(14) == (SUSPECT, 1, 0)


@cocotb.test()
async def test_unknown_command(dut):
    """Command kind 3 is no command: refused on every state and changes nothing."""
    bench = Bench(dut)
    await bench.start()
    healthy, failed = 17, 18
    assert await bench.command(FORCE_FAIL, failed)
    await bench.run(4)
    walks = len(bench.walk_requests)
    logs = len(bench.logs)

    for dest, state in ((healthy, HEALTHY), (failed, FAILED)):
        assert not await bench.command(3, dest), f"kind 3 accepted on dest {dest}"
        await expect(bench, dest, state, strikes=0)
    assert len(bench.walk_requests) == walks
    assert len(bench.logs) == logs
    assert int(dut.drains_busy.value) == 0


@cocotb.test()
async def test_drain_dropped_pulse(dut):
    """Every drain answer that starts no release gives one drop pulse, a cycle after the answer."""
    bench = Bench(dut, timeout_ticks=3000)
    await bench.start()
    dests = [77, 600]
    expected = []

    async def answer(src, num, session=6, dropped=True):
        bench.drive(answer_valid=1, answer_src=src, answer_num=num, answer_session=session)
        await bench.step()
        if dropped:
            expected.append(bench.answers[-1] + 1)
        await bench.run(3)
        assert bench.drops == expected, f"drops {bench.drops}, expected {expected}"

    # No drain in flight at all
    await answer(dests[0], 0)

    # Two drains in flight in slots 0 and 1
    for dest in dests:
        await fail_and_walk(bench, dest)
        assert await bench.command(START_DRAIN, dest)
    await bench.run(4)
    assert [marker[1:] for marker in bench.markers] == [(dests[0], 0), (dests[1], 1)]

    # Marker numbers of no drain in flight, a swapped marker, and no session
    await answer(dests[0], 2)
    await answer(dests[0], 3)
    await answer(dests[1], 0)
    dut.session_valid.value = 0
    await answer(dests[1], 1)
    dut.session_valid.value = 1

    # Two answers in back-to-back cycles: slot 1's own, then a copy of it
    bench.drive(answer_valid=1, answer_src=dests[1], answer_num=1, answer_session=6)
    await bench.step()
    bench.drive(answer_valid=1, answer_src=dests[1], answer_num=1, answer_session=6)
    await bench.step()
    expected.append(bench.answers[-1] + 1)
    await bench.run(3)
    assert bench.drops == expected
    assert bench.walk_requests[-1][1:] == (dests[1], WALK_RELEASE)

    # Slot 0's own answer is taken
    await answer(dests[0], 0, dropped=False)
    assert bench.walk_requests[-1][1:] == (dests[0], WALK_RELEASE)
    assert len(bench.drops) == 6


def answers(dut):
    return [int(getattr(dut, f"lookup_state{port}").value) for port in range(NUM_LOOKUPS)]


async def check_records(bench, dests):
    for dest in dests:
        state, strikes, _ = await bench.read(dest)
        assert (state, strikes) == (bench.model.state[dest], bench.model.strikes[dest]), f"dest {dest}"


def same_dest(dest):
    return lambda cycle: [dest] * NUM_LOOKUPS


def alternating(dest, other):
    """Every port changes its destination every cycle, ports 1 and 3 a cycle behind 0 and 2."""
    return lambda cycle: [dest if (cycle + port) % 2 == 0 else other for port in range(NUM_LOOKUPS)]


async def around(lockstep, pattern, **inputs):
    """Lookups by pattern for two cycles, the cycle with the inputs and three more."""
    await lockstep.run(2, pattern)
    start = lockstep.bench.cycle
    await lockstep.cycle(pattern(start), **inputs)
    await lockstep.run(3, pattern)
    return start


def check_forwarded(lockstep, pattern, dest, state, cycle, since=0):
    """Exactly the ports that presented dest in cycle saw its change to state in their answer."""
    seen = {(at, port) for at, port, got_dest, got_state in lockstep.forwarded
            if got_dest == dest and got_state == state and at >= since}
    wanted = {(cycle, port) for port, presented in enumerate(pattern(cycle)) if presented == dest}
    assert wanted, "no port presented the destination in the cycle of its change"
    assert seen == wanted, f"dest {dest} to {state}: answers {sorted(seen)}, expected {sorted(wanted)}"
    assert lockstep.model.state[dest] == state


async def prepare_strikes(lockstep, dest, count, quiet):
    for _ in range(count):
        await lockstep.cycle([quiet] * NUM_LOOKUPS, strikes=(dest, None))
    await lockstep.run(2, same_dest(quiet))


async def fail_and_walk_lockstep(lockstep, dest, quiet):
    bench = lockstep.bench
    await lockstep.cycle([quiet] * NUM_LOOKUPS, cmd=(FORCE_FAIL, dest))
    for _ in range(10):
        if any(request[1:] == (dest, WALK_ABORT) for request in bench.walk_requests):
            break
        await lockstep.run(1, same_dest(quiet))
    else:
        assert False, f"no abort walk for dest {dest}"
    bench.walk_done_queue.append((bench.cycle, dest, WALK_ABORT))
    await lockstep.run(3, same_dest(quiet))


async def wait_event(lockstep, key, pattern, limit):
    bench = lockstep.bench
    count = len(bench.event_cycles[key])
    for _ in range(limit):
        await lockstep.run(1, pattern)
        if len(bench.event_cycles[key]) > count:
            await lockstep.run(3, pattern)
            return bench.event_cycles[key][count]
    assert False, f"no {key} event in {limit} cycles"


@cocotb.test()
async def test_lookup_every_change(dut):
    """A lookup presented in the cycle of every kind of change gets the new state, with the
    destination on all four ports and with every port changing its destination every cycle."""
    bench = Bench(dut, suspect_threshold=2, fail_threshold=4, timeout_ticks=6, seed=3)
    await bench.start()
    lockstep = Lockstep(bench, fresh=True)
    quiet = 900

    for base, shape in ((100, "same"), (200, "alternating")):
        def pattern(dest):
            return same_dest(dest) if shape == "same" else alternating(dest, quiet)

        # Force fail
        dest = base
        cycle = await around(lockstep, pattern(dest), cmd=(FORCE_FAIL, dest))
        check_forwarded(lockstep, pattern(dest), dest, FAILED, cycle)

        # Strike fail on port 0, then on port 1 beside a strike that only counts
        dest = base + 1
        await prepare_strikes(lockstep, dest, 3, quiet)
        cycle = await around(lockstep, pattern(dest), strikes=(dest, None))
        check_forwarded(lockstep, pattern(dest), dest, FAILED, cycle + 1)

        dest = base + 2
        await prepare_strikes(lockstep, dest, 3, quiet)
        cycle = await around(lockstep, pattern(dest), strikes=(base + 9, dest))
        check_forwarded(lockstep, pattern(dest), dest, FAILED, cycle + 1)
        assert lockstep.model.strikes[base + 9] == 1

        # Two strikes on one destination
        dest = base + 3
        await prepare_strikes(lockstep, dest, 2, quiet)
        assert lockstep.model.state[dest] == SUSPECT
        cycle = await around(lockstep, pattern(dest), strikes=(dest, dest))
        check_forwarded(lockstep, pattern(dest), dest, FAILED, cycle + 1)

        # Clear of a SUSPECT destination
        dest = base + 4
        await prepare_strikes(lockstep, dest, 2, quiet)
        cycle = await around(lockstep, pattern(dest), clear=dest)
        check_forwarded(lockstep, pattern(dest), dest, HEALTHY, cycle + 1)

        # Drain start, then the release walk's end
        dest = base + 5
        await fail_and_walk_lockstep(lockstep, dest, quiet)
        lockstep.drain_dest = dest
        cycle = await around(lockstep, pattern(dest), cmd=(START_DRAIN, dest))
        check_forwarded(lockstep, pattern(dest), dest, DRAINING, cycle)
        assert bench.markers[-1][1:] == (dest, 0)
        bench.drive(answer_valid=1, answer_src=dest, answer_num=0, answer_session=6)
        await lockstep.run(4, pattern(dest))
        assert bench.walk_requests[-1][1:] == (dest, WALK_RELEASE)
        walk_done = bench.cycle + 2
        bench.walk_done_queue.append((walk_done, dest, WALK_RELEASE))
        event = await wait_event(lockstep, "drain_done", pattern(dest), 20)
        assert 1 <= event - walk_done <= 4, f"HEALTHY {event - walk_done} cycles after the walk"
        check_forwarded(lockstep, pattern(dest), dest, HEALTHY, event - 1)

        # Drain timeout
        dest = base + 6
        await fail_and_walk_lockstep(lockstep, dest, quiet)
        lockstep.drain_dest = dest
        start = await around(lockstep, pattern(dest), cmd=(START_DRAIN, dest))
        event = await wait_event(lockstep, "drain_timeout", pattern(dest), 200)
        check_forwarded(lockstep, pattern(dest), dest, FAILED, event - 1, since=start)
        lockstep.drain_dest = None

    assert lockstep.commands >= 8
    await check_records(bench, [base + offset for base in (100, 200) for offset in range(10)])
    dut._log.info("%d answers checked, %d forwarded", lockstep.checked, len(lockstep.forwarded))


@cocotb.test()
async def test_lookup_one_update(dut):
    """Changes from every source in one update, each destination on its own port, and
    changes that lose to a command or a clear on the same destination."""
    bench = Bench(dut, suspect_threshold=2, fail_threshold=4, seed=5)
    await bench.start()
    lockstep = Lockstep(bench, fresh=True)
    quiet = 900

    for order, base in (((0, 1, 2, 3), 300), ((3, 2, 1, 0), 400)):
        forced, struck0, struck1, cleared = base, base + 1, base + 2, base + 3
        for dest in (struck0, struck1):
            await prepare_strikes(lockstep, dest, 3, quiet)
        await prepare_strikes(lockstep, cleared, 2, quiet)
        dests = [(forced, struck0, struck1, cleared)[index] for index in order]

        def pattern(cycle, dests=dests):
            return dests

        await lockstep.cycle(dests, strikes=(struck0, struck1), clear=cleared)
        cycle = bench.cycle
        await lockstep.cycle(dests, cmd=(FORCE_FAIL, forced))
        await lockstep.run(3, pattern)
        for dest, state in ((forced, FAILED), (struck0, FAILED), (struck1, FAILED),
                            (cleared, HEALTHY)):
            check_forwarded(lockstep, pattern, dest, state, cycle)

    # A command and a clear beat strikes that would fail the destination
    commanded, cleared = 500, 501
    for dest in (commanded, cleared):
        await prepare_strikes(lockstep, dest, 3, quiet)
    dests = [commanded, cleared, commanded, cleared]
    await lockstep.cycle(dests, strikes=(commanded, cleared), clear=cleared)
    cycle = bench.cycle
    await lockstep.cycle(dests, cmd=(CLEAR, commanded))
    await lockstep.run(3, lambda cycle: dests)
    check_forwarded(lockstep, lambda cycle: dests, commanded, HEALTHY, cycle)
    check_forwarded(lockstep, lambda cycle: dests, cleared, HEALTHY, cycle)
    assert lockstep.model.strikes[commanded] == 0 and lockstep.model.strikes[cleared] == 0
    await check_records(bench, [300, 301, 302, 303, 400, 401, 402, 403, commanded, cleared])


@cocotb.test()
async def test_lookup_reset(dut):
    """Lookups during a reset answer HEALTHY, and a change in the first cycle after the reset
    reaches a lookup presented in that cycle."""
    bench = Bench(dut)
    await bench.start()
    dest = 42
    assert await bench.command(FORCE_FAIL, dest)
    for port in range(NUM_LOOKUPS):
        getattr(dut, f"lookup_dest{port}").value = dest
    await bench.run(2)
    assert answers(dut) == [FAILED] * NUM_LOOKUPS

    # Reset with strikes and a command under way
    bench.drive(strike_valid=3, strike_dest0=dest + 1, strike_dest1=dest + 2)
    await bench.step()
    bench.drive(rst_n=0, cmd_valid=1, cmd_kind=FORCE_FAIL, cmd_dest=dest + 3)
    await bench.step()
    for _ in range(3):
        await bench.step()
        assert answers(dut) == [HEALTHY] * NUM_LOOKUPS

    # First cycle after the reset: a command on the looked-up destination
    bench.drive(rst_n=1, cmd_valid=1, cmd_kind=FORCE_FAIL, cmd_dest=dest)
    await bench.step()
    assert answers(dut) == [HEALTHY] * NUM_LOOKUPS
    await bench.step()
    assert answers(dut) == [FAILED] * NUM_LOOKUPS
    for other in (dest + 1, dest + 2, dest + 3):
        assert await bench.read(other) == (HEALTHY, 0, 0)
    assert bench.refused[-1] == 0


@cocotb.test()
async def test_lookup_drain_end_beside_command(dut):
    """The end of a drain, answered or timed out, reaches the lookups of the drained destination
    alone, while the command port still names another destination that software failed during
    the drain."""
    bench = Bench(dut, suspect_threshold=2, fail_threshold=4, timeout_ticks=6, seed=9)
    await bench.start()
    lockstep = Lockstep(bench, fresh=True)
    quiet = 900

    for drained, commanded, answered in ((600, 601, True), (610, 611, False)):
        def pattern(cycle, drained=drained, commanded=commanded):
            ports = [drained, commanded, commanded, drained]
            return ports if cycle % 2 else ports[::-1]

        await fail_and_walk_lockstep(lockstep, drained, quiet)
        lockstep.drain_dest = drained
        start = await around(lockstep, pattern, cmd=(START_DRAIN, drained))
        await lockstep.cycle(pattern(bench.cycle), cmd=(FORCE_FAIL, commanded))
        await lockstep.run(2, pattern)
        assert bench.markers[-1][1:] == (drained, 0)
        assert lockstep.model.state[commanded] == FAILED

        if answered:
            bench.drive(answer_valid=1, answer_src=drained, answer_num=0, answer_session=6)
            await lockstep.run(4, pattern)
            assert bench.walk_requests[-1][1:] == (drained, WALK_RELEASE)
            bench.walk_done_queue.append((bench.cycle + 2, drained, WALK_RELEASE))
            event = await wait_event(lockstep, "drain_done", pattern, 20)
            check_forwarded(lockstep, pattern, drained, HEALTHY, event - 1, since=start)
        else:
            event = await wait_event(lockstep, "drain_timeout", pattern, 200)
            check_forwarded(lockstep, pattern, drained, FAILED, event - 1, since=start)
        assert int(dut.cmd_dest.value) == commanded
        lockstep.drain_dest = None

    await check_records(bench, [600, 601, 610, 611])
    dut._log.info("%d answers checked, %d forwarded", lockstep.checked, len(lockstep.forwarded))
