"""Low-power handshake, resets and destination failures against read slots and local tokens on their way back."""

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from atl_bridge_env import LOCAL_BASE, BridgeEnv
from atl_defs import NUM_LOCAL_TOKENS, DestState, ErrCode
from atl_env import window_dest
from atl_port_monitor import PortMonitor
from atl_remote_node import Behavior
from test_credits import FAST_WINDOWS, INVALID_WINDOW, LONG_TIMEBASE, READ_SLOTS, SLOW_WINDOW, Credits
from test_power import power_handshakes
from test_reset_ports import restart_models

SEED = int(os.environ.get("ATL_SEED", "1"))

# A fill holds every read slot with a 64 B head read, 127 reads of 256 B and
# three of 64 B, and every local token with 63 local requests behind a held
# read and a held write and one more once the 64th has been shown to be free
LONG_READS = (READ_SLOTS - 4) // 4
SHORT_READS = 3
HELD_WINDOW = 0
READ_HEAD_ID = 0x20
WRITE_HEAD_ID = 0x28
FREE_LOCAL_IDS = (0x21, 0x22)
SLOT_PROBE_ID = 9

# Each failure takes a held destination of its own, so no drain is needed
# between cases
FAIL_WINDOWS = range(20, 100)

# The interface specification, section When a request is judged: an AR is
# allocated 6 cycles after its handshake at the earliest, and a request
# reaches the TX port 6 cycles after its allocation when nothing stalls it,
# and never sooner
ALLOCATION_AFTER_AR = 6
PORT_AFTER_ALLOCATION = 6

# IDLE_CYCLES 0 keeps the block out of low power, so 1 and 2 are the smallest
# settings that let it in
SMALLEST_IDLE = (1, 2)

# Cycles from the first with lp_req high to the first with lp_ack high. The
# link model drives lp_ack from a flop, so 1 is the earliest.
ACK_DELAYS = (1, 2, 3, 4)
WAKE_DELAYS = (0, 1, 3, 8)

# Each lp_ack delay is run at one of the two smallest IDLE_CYCLES, so both
# settings meet fast and slow links without running every pair
IDLE_FOR_DELAY = {1: 1, 2: 2, 3: 1, 4: 2}
RESET_ACK_DELAYS = (1, 2)
FAIL_ACK_DELAYS = (1, 2, 4)

# lp_req may lag the idle count by this much, as in the other power tests
RISE_SLACK = 40
QUIET = 60
LEAVE_LIMIT = 16
RELEASE_LIMIT = 8000

# The DEST_CMD write is set up in the cycle it is started and its PREADY comes
# two cycles later at the earliest, so the new state is seen three cycles on
COMMAND_TO_STATE = 3

# A response that reached the block this many cycles before a failure may
# still be waiting for the matcher when the walk reaches its tag
CLAIM_RACE = 16


PHASES = {(0, 0): "awake", (1, 0): "lp_req", (1, 1): "lp_req and lp_ack", (0, 1): "lp_ack"}


class PowerTrace:
    """lp_req and lp_ack in every cycle out of reset, sampled at the falling edge."""

    def __init__(self, env):
        self.env = env
        self.levels = {}
        self.closed = []
        self.after_reset = False
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if self.env.in_reset or self.env.cycle == 0:
                continue
            self.levels[self.env.cycle] = (int(dut.lp_req.value), int(dut.lp_ack.value))

    def cut(self):
        """A reset ends every span at its first edge."""
        cycle = self.env.cycle
        self.closed += [(start, cycle if end is None else end)
                        for start, end in power_handshakes(self.levels, self.after_reset)]
        self.levels = {}
        self.after_reset = True

    def handshakes(self):
        return self.closed + power_handshakes(self.levels, self.after_reset)

    def phase(self, cycle):
        return PHASES.get(self.levels.get(cycle), "in reset")


class Bench:
    def __init__(self, env, credits):
        self.env = env
        self.credits = credits
        self.rng = env.rng
        self.trace = PowerTrace(env)
        self.monitor = PortMonitor(env)
        self.window = HELD_WINDOW
        self.failed = None
        self.session = 5
        self.idle_cycles = 1
        self.armed = None
        self.done = None
        self.actions = {}
        self.lp_req = 0
        self.rise = None
        self.released = 0
        self.last_rx = 0
        self.tail = None

        # Our own step after every AXI sample, so that stimulus lands on an exact cycle
        axi_sample = env.axi.sample

        def sample_and_act(cycle):
            axi_sample(cycle)
            self.step(cycle)

        env.axi.sample = sample_and_act

    # Cycle-exact actions, run at the falling edge of their cycle

    def step(self, cycle):
        request = int(self.env.dut.lp_req.value)
        if request and not self.lp_req:
            self.rise = cycle
        self.lp_req = request
        dut = self.env.dut
        if int(dut.lk_rx_d_valid.value) or int(dut.lk_rx_h_valid.value):
            self.last_rx = cycle

        model = self.env.model
        if self.tail is not None:
            message, extra = self.tail
            if len(model.outstanding()) <= 1 + extra:
                self.tail = None
                self.env.remote.inject(message, cycle + 1)
        if self.armed is not None:
            kind, value, action = self.armed
            left = len(model.outstanding())
            received = (self.tail is None and self.env.remote.idle() and self.env.link.rx_idle()
                        and self.last_rx > self.released)
            if kind == "received" and received and cycle - self.last_rx >= value:
                self.armed = None
                action(cycle)
            elif kind == "after" and not left and model.history and model.history[-1].complete_cycle == cycle:
                self.armed = None
                self.done = cycle
                if action is not None:
                    self.actions[cycle + max(value, 1) - 1] = action
            elif kind == "rise" and self.rise == cycle and cycle > self.released:
                self.armed = None
                self.actions[cycle + max(value, 1) - 1] = action
        if self.done is None and self.tail is None and not model.outstanding() and model.history:
            self.done = model.history[-1].complete_cycle

        action = self.actions.pop(cycle, None)
        if action is not None:
            action(cycle)

    # Link behaviour in the handshake

    def set_ack(self, delay, wake):
        link = self.env.link
        link.lp_ack_delay = delay
        link.lp_wake_delay = wake

    # Filling to the edge

    async def fill(self, what, read_head=None):
        """Every slot and every local token taken, and one more of each shown to wait.

        Returns the held requests in the order in which their responses are to be released.
        """
        c = self.credits
        if read_head is None:
            read_head = c.read(READ_HEAD_ID, self.window, 1)
        write_head = c.write(WRITE_HEAD_ID, self.window, 1)
        await c.wait_sent(read_head, what)
        await c.wait_sent(write_head, what)

        # 63 local requests behind the two held heads
        blocked = []
        for index in range(NUM_LOCAL_TOKENS - 1):
            write = index % 2 == 1
            blocked.append(c.local(WRITE_HEAD_ID if write else READ_HEAD_ID, write=write,
                                   unsupported=index % 3 == 0))

        # Every slot
        long_reads = [c.read(index % 8, self.window, 4) for index in range(LONG_READS)]
        short_reads = [c.read(8, self.window, 1) for _ in range(SHORT_READS)]
        await c.settle(QUIET)
        c.expect_moved(long_reads + short_reads, f"{what}, 512 slots")
        c.expect_waiting(blocked, f"{what}, local requests behind the held heads")

        # One more read waits until a slot comes back, then takes it
        probe = c.read(SLOT_PROBE_ID, self.window, 1)
        await c.settle(QUIET)
        c.expect_waiting([probe], f"{what}, every slot held")
        await c.return_one(short_reads[0], what)
        await c.wait_sent(probe, what)

        # The 64th token is free, and with it held the 65th request waits
        spare = self.local_probe(FREE_LOCAL_IDS[0])
        await c.wait_done(spare, f"{what}, 64th local token")
        held = self.local_probe(WRITE_HEAD_ID, write=True)
        blocked.append(held)

        # A write is allocated after its W beat, so the 65th waits until the 64th has been allocated
        await c.wait_for(lambda: c.request(held) is not None, f"{what}: AW and W of the 64th local request")
        await self.env.cycles(ALLOCATION_AFTER_AR + 2)
        over = self.local_probe(FREE_LOCAL_IDS[1])
        await c.settle(QUIET)
        c.expect_waiting(blocked + [over], f"{what}, every local token held")

        # The local completions behind the heads run beside the last link R
        # beats, and the probe read's response is held back until only a few
        # requests are open, so the last slot return and the last token return
        # end the stream in changing orders and a few cycles apart
        order = long_reads + short_reads[1:]
        order.insert(len(order) - self.rng.randint(4, 14), write_head)
        order.insert(len(order) - self.rng.randint(10, 22), read_head)
        return order + [probe]

    def local_probe(self, axi_id, write=False):
        """A local request, or DEST_FAILED to the failed destination when there is one."""
        c = self.credits
        if self.failed is None:
            return c.local(axi_id, write=write)
        return c.write(axi_id, self.failed, 1) if write else c.read(axi_id, self.failed, 1)

    def release(self, order, kind="after", value=1, action=None):
        """Every held response at once, with an action placed against the last AXI completion.

        With kind "after" the action runs at the falling edge of cycle
        value - 1 after the last completion, so anything it drives is seen
        from cycle value on. With kind "received" it runs value cycles after
        the last response beat has reached the block, and with kind "rise" it
        runs so that what it drives is seen from cycle value after the rise
        of lp_req.
        """
        self.done = None
        self.released = self.env.cycle
        self.armed = (kind, value, action)
        last = self.credits.take_response(order[-1])
        self.tail = (last, self.rng.randint(0, 24)) if last is not None else None
        self.credits.release(order[:-1], start=2, spacing=0)

    async def wait_done(self, what):
        env = self.env
        start = env.cycle
        while self.done is None:
            if env.errors:
                return None
            if env.cycle - start > RELEASE_LIMIT:
                env.fail(f"{what}: {len(env.model.outstanding())} requests still open {RELEASE_LIMIT} cycles "
                         "after their responses were released")
                return None
            await RisingEdge(env.dut.clk)
        return self.done

    async def release_all(self, order, what):
        self.release(order)
        return await self.wait_done(what)

    # Reset placed from a step

    def reset_now(self, length, reset):
        """rst_n low from this falling edge, so the next edge is edge n."""
        env = self.env
        env.dut.rst_n.value = 0
        env.axi.clear_sources()
        reset["n"] = env.cycle + 1
        reset["phase"] = PHASES[(int(env.dut.lp_req.value), int(env.dut.lp_ack.value))]
        reset["task"] = cocotb.start_soon(self.finish_reset(reset["n"], length))

    async def finish_reset(self, n, length):
        env, dut = self.env, self.env.dut
        while env.cycle < n:
            await RisingEdge(dut.clk)
            await Timer(100, "ps")
        env.in_reset = True
        self.trace.cut()
        while env.cycle < n + length - 1:
            await RisingEdge(dut.clk)
            await Timer(100, "ps")
        await FallingEdge(dut.clk)
        restart_models(env)
        self.credits.clear()
        self.armed = None
        self.actions = {}
        self.rise = None
        self.lp_req = 0
        dut.rst_n.value = 1
        env.in_reset = False

        # Software sets the block up again, with a new session
        await env.wait_ready()
        self.session = (self.session + 5) % 16
        await env.set_session(self.session)
        await env.program_map(16)
        if env.bridge:
            await env.write_reg("LOCAL_BASE_LO", LOCAL_BASE & 0xFFFFFFFF)
            await env.write_reg("LOCAL_BASE_HI", LOCAL_BASE >> 32)
            await env.write_reg("LOCAL_EPOCH_TICKS", env.local_epoch_ticks)
        await configure(env, self.idle_cycles)

    # DEST_CMD write placed from a step

    def command_now(self, dest, kind, access, on_ready=None):
        """A DEST_CMD write whose setup cycle is this one; on_ready gets the cycle of PREADY."""
        env, dut = self.env, self.env.dut
        dut.apb_paddr.value = env.regs["DEST_CMD"]
        dut.apb_pwrite.value = 1
        dut.apb_pwdata.value = (kind << 16) | dest
        dut.apb_pstrb.value = 0xF
        dut.apb_pprot.value = 0
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        access["setup"] = env.cycle
        access["task"] = cocotb.start_soon(self.finish_command(access, on_ready))

    async def finish_command(self, access, on_ready):
        env, dut = self.env, self.env.dut
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        for _ in range(200):
            await FallingEdge(dut.clk)
            if int(dut.apb_pready.value):
                access["ready"] = env.cycle
                if on_ready is not None:
                    on_ready(env.cycle)
                break
        else:
            env.fail("no PREADY for DEST_CMD within 200 cycles")
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0

    # Checks

    def check_rise(self, done, what):
        """lp_req no earlier than the idle count allows and not much later; returns its cycle or None."""
        rise = self.rise if self.rise is not None and self.rise > done else None
        if rise is None:
            return None
        gap = rise - done
        if gap < self.idle_cycles + 1:
            self.env.fail(f"{what}: lp_req rose in cycle {rise}, {gap} cycles after the last completion, "
                          f"with IDLE_CYCLES {self.idle_cycles}")
        elif gap > self.idle_cycles + 1 + RISE_SLACK:
            self.env.fail(f"{what}: lp_req rose {gap} cycles after the last completion")
        return rise

    def returns(self, done):
        """Cycles from the last link R beat and the last local completion to the last completion."""
        c = self.credits
        beat = done - c.read_beats_back[-1] if c.read_beats_back else None
        local = done - c.local_done[-1] if c.local_done else None
        return beat, local

    def check_allocations(self):
        """No read allocated from the rise of lp_req until lp_ack has fallen.

        A read taken on AR in cycle a is allocated in cycle a + 6 or later and
        is seen at the TX port at least 6 cycles after that, so a read whose
        earliest allocation is past a rise and that is seen at the port before
        the fall + 6 was allocated inside that handshake.
        """
        c = self.credits
        handshakes = self.trace.handshakes()
        checked = 0
        for request in c.requests.values():
            sent = c.send_cycle.get(request.serial)
            if request.write or not request.link or sent is None:
                continue
            earliest = request.accept_cycle + ALLOCATION_AFTER_AR
            checked += 1
            for rise, fall in handshakes:
                if earliest >= rise and sent >= rise and (fall is None or sent < fall + PORT_AFTER_ALLOCATION):
                    self.env.fail(f"read id {request.axi_id:#x} addr {request.addr:#x} taken in cycle "
                                  f"{request.accept_cycle} was seen on the TX port in cycle {sent}, so it was "
                                  f"allocated in the handshake from cycle {rise} to {fall}")
                    break
        self.env.log.info("%d reads checked against %d handshakes", checked, len(handshakes))

    async def finish(self, quarantined=0):
        self.check_allocations()
        await self.env.finish_bridge(quarantined)
        assert not self.monitor.errors, f"{len(self.monitor.errors)} port errors, first: {self.monitor.errors[0]}"
        self.env.check_errors()


async def start(dut, seed, windows=16):
    env = BridgeEnv(dut, seed=seed, memory="ram")

    # Far reads expect every line they have not written to hold its seed value
    env.preload_ram(256)
    credits = Credits(env)
    bench = Bench(env, credits)
    await env.bring_up(windows=windows, session=bench.session, invalid_windows=(INVALID_WINDOW,))
    await configure(env, bench.idle_cycles)
    return bench


async def configure(env, idle_cycles):
    """Long timeouts, the held, fast and slow destinations, R and B always ready."""
    await env.set_timeouts(LONG_TIMEBASE, [105] * 4)
    await env.set_thresholds(15, 15)
    await env.write_reg("IDLE_CYCLES", idle_cycles)
    for window in [HELD_WINDOW, *FAIL_WINDOWS]:
        env.remote.behavior[window_dest(window)] = Behavior(silent=True)
    for window in FAST_WINDOWS:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(10, 40))
    env.remote.behavior[window_dest(SLOW_WINDOW)] = Behavior(latency=(300, 900))
    env.axi.set_ready(1.0, env.rng)


async def set_idle(bench, idle_cycles):
    bench.idle_cycles = idle_cycles
    await bench.env.write_reg("IDLE_CYCLES", idle_cycles)


def sweep_offsets(idle_cycles, delay):
    """Cycles after the last completion, from the first through lp_req and lp_ack into low power."""
    return range(1, idle_cycles + delay + 7)


def wake_plan(idle_cycles, delay):
    """Cycles after the last completion up to the latest rise seen, then cycles after the rise into lp_ack."""
    plan = [("after", offset) for offset in range(1, idle_cycles + 4)]
    return plan + [("rise", offset) for offset in range(1, delay + 3)]


@cocotb.test()
async def test_returns_meet_low_power(dut):
    """Every slot and token freed by responses, lp_req at IDLE_CYCLES 1 and 2, lp_ack 1 to 4 cycles after
    lp_req, and the next read at every cycle from the last completion into low power. Each fill checks
    both limits exactly."""
    bench = await start(dut, SEED + 700)
    env, c = bench.env, bench.credits
    order = await bench.fill("first fill")
    for delay in ACK_DELAYS:
        idle_cycles = IDLE_FOR_DELAY[delay]
        await set_idle(bench, idle_cycles)
        what = f"IDLE_CYCLES {idle_cycles}, lp_ack delay {delay}"
        places = set()
        for kind, offset in wake_plan(idle_cycles, delay):
            wake = WAKE_DELAYS[(offset + delay) % len(WAKE_DELAYS)]
            event = "the last completion" if kind == "after" else "the rise of lp_req"
            label = f"{what}, wake-up {wake}, AR {offset} cycles after {event}"
            bench.set_ack(delay, wake)
            bench.rise = None
            head = {}

            def wake_up(cycle):
                head["key"] = c.read(READ_HEAD_ID, bench.window, 1)
                head["valid"] = cycle + 1

            bench.release(order, kind, offset, wake_up)
            done = await bench.wait_done(label)
            if done is None:
                env.check_errors()
            await c.wait_for(lambda: "key" in head, f"{label}: the AR placed", RISE_SLACK + 20)
            env.check_errors()
            await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            rise = bench.check_rise(done, label)
            valid = head["valid"]
            place = bench.trace.phase(valid)
            places.add(place)
            beat, local = bench.returns(done)
            env.log.info("%s: last link R beat %s and last local completion %s cycles before the last "
                         "completion, lp_req %s, AR valid in cycle %d (%s)", label, beat, local,
                         f"rose {rise - done} cycles after it" if rise is not None else "did not rise",
                         valid, place)
            order = await bench.fill(label, read_head=head["key"])

        # With lp_ack one cycle on, lp_req is high alone only in the cycle it rises
        missing = {"awake", "lp_req", "lp_req and lp_ack"} - places
        if delay == 1:
            missing.discard("lp_req")
        if missing:
            env.fail(f"{what}: no AR landed in {sorted(missing)}")
    await bench.release_all(order, "last release")
    await bench.finish()


@cocotb.test()
async def test_returns_meet_link_leaving(dut):
    """The same with the link leaving low power on its own 0 to 6 cycles after lp_ack, and the next fill
    placed 0 to 4 cycles after lp_req has followed it down."""
    bench = await start(dut, SEED + 710)
    env, c = bench.env, bench.credits
    for idle_cycles in SMALLEST_IDLE:
        await set_idle(bench, idle_cycles)
        what = f"IDLE_CYCLES {idle_cycles}"
        order = await bench.fill(f"{what}, first fill")
        for index, (stay, after) in enumerate(((0, 0), (1, 2), (2, 4), (6, 1), (3, 0), (0, 3), (4, 2), (1, 1))):
            delay = ACK_DELAYS[index % len(ACK_DELAYS)]
            label = f"{what}, lp_ack delay {delay}, link leaves {stay} cycles after lp_ack, fill {after} later"
            bench.set_ack(delay, WAKE_DELAYS[index % len(WAKE_DELAYS)])
            bench.rise = None
            done = await bench.release_all(order, label)
            if done is None:
                env.check_errors()
            await c.wait_for(lambda: bench.rise is not None and bench.rise > done, f"{label}: lp_req",
                             idle_cycles + RISE_SLACK + 4)
            rise = bench.check_rise(done, label)
            await c.wait_for(lambda: int(dut.lp_ack.value), f"{label}: lp_ack", 40)
            await env.cycles(stay)

            # The link leaves while lp_req is high, and lp_req must follow it down
            falls = len(env.power.falls)
            env.link.lp_ack_delay = 1 << 30
            env.link.lp_ack = 0
            await c.wait_for(lambda: len(env.power.falls) > falls, f"{label}: lp_req after the link left",
                             LEAVE_LIMIT)
            bench.set_ack(delay, 0)
            await env.cycles(after)
            beat, local = bench.returns(done)
            env.log.info("%s: lp_req rose %s cycles after the last completion (last link R beat %s and last "
                         "local completion %s cycles before it)", label,
                         rise - done if rise is not None else None, beat, local)
            order = await bench.fill(label)
        await bench.release_all(order, f"{what}, last release")
    await bench.finish()


@cocotb.test()
async def test_returns_meet_reset(dut):
    """A reset of one or three cycles at every cycle from the last completion into low power, and a few
    while the last reads and local requests are still leaving, then both limits exactly again."""
    bench = await start(dut, SEED + 720)
    env = bench.env
    order = await bench.fill("first fill")
    plans = [(RESET_ACK_DELAYS[0], "received", gap) for gap in (1, 4, 7)]
    plans += [(delay, "after", offset) for delay in RESET_ACK_DELAYS
              for offset in sweep_offsets(IDLE_FOR_DELAY[delay], delay)]
    places = {delay: set() for delay in RESET_ACK_DELAYS}
    for delay, kind, value in plans:
        idle_cycles = IDLE_FOR_DELAY[delay]
        await set_idle(bench, idle_cycles)
        length = 1 if value % 2 else 3
        start_at = f"{value} cycles after the last " + ("response beat" if kind == "received" else "completion")
        label = f"IDLE_CYCLES {idle_cycles}, lp_ack delay {delay}, {length}-cycle reset {start_at}"
        bench.set_ack(delay, WAKE_DELAYS[value % len(WAKE_DELAYS)])
        bench.rise = None
        reset = {}
        bench.release(order, kind, value, lambda cycle, length=length, reset=reset: bench.reset_now(length, reset))
        done = await bench.wait_done(label)
        if done is None:
            env.check_errors()
        while "task" not in reset and not env.errors:
            await RisingEdge(dut.clk)
        rise = bench.rise if bench.rise is not None and bench.rise > done else None
        beat, local = bench.returns(done)
        await reset["task"]
        places[delay].add(reset["phase"])
        env.log.info("%s: edge n %d cycles after the last completion, in phase %s, lp_req %s, last link R "
                     "beat %s and last local completion %s cycles before the last completion", label,
                     reset["n"] - done, reset["phase"],
                     f"rose {rise - done} cycles after it" if rise is not None else "did not rise",
                     beat, local)
        order = await bench.fill(label)

    for delay, seen in places.items():
        missing = {"awake", "lp_req", "lp_req and lp_ack"} - seen
        if delay == 1:
            missing.discard("lp_req")
        if missing:
            env.fail(f"lp_ack delay {delay}: no reset started in {sorted(missing)}")
    await bench.release_all(order, "last release")
    await bench.finish()


@cocotb.test()
async def test_returns_meet_force_fail(dut):
    """FORCE_FAIL of the destination whose responses freed every slot and token, with its new state from
    a few cycles before the last completion into low power. Each failure takes a fresh destination, and
    the next fill takes its 64th and 65th local tokens with DEST_FAILED requests to the failed one."""
    bench = await start(dut, SEED + 730, windows=max(FAIL_WINDOWS) + 1)
    env = bench.env
    windows = iter(FAIL_WINDOWS)
    bench.window = next(windows)
    order = await bench.fill("first fill")
    plans = [(delay, "received", gap) for delay in (1, 3) for gap in (1, 4, 7)]
    plans += [(delay, "after", offset) for delay in FAIL_ACK_DELAYS
              for offset in range(1, IDLE_FOR_DELAY[delay] + delay + 7 - COMMAND_TO_STATE)]
    places = set()
    for delay, kind, value in plans:
        idle_cycles = IDLE_FOR_DELAY[delay]
        await set_idle(bench, idle_cycles)
        dest = window_dest(bench.window)
        start_at = f"{value} cycles after the last " + ("response beat" if kind == "received" else "completion")
        label = f"IDLE_CYCLES {idle_cycles}, lp_ack delay {delay}, FORCE_FAIL of {dest:#x} started {start_at}"
        bench.set_ack(delay, WAKE_DELAYS[value % len(WAKE_DELAYS)])
        bench.rise = None
        access = {}

        # The new state holds from the cycle after PREADY, before any abort can reach AXI
        def fail(ready, dest=dest):
            fail_in_model(env.model, dest, ready + 1)

        def command(cycle, dest=dest, access=access, fail=fail):
            bench.command_now(dest, env.regs["HCMD_FORCE_FAIL"], access, fail)

        bench.release(order, kind, value, command)
        done = await bench.wait_done(label)
        if done is None:
            env.check_errors()
        while "task" not in access and not env.errors:
            await RisingEdge(dut.clk)
        await access["task"]
        if "ready" not in access:
            env.check_errors()
        failed_from = access["ready"] + 1
        bench.failed = bench.window
        state, _, _ = await env.dest_status(dest)
        places.add(bench.trace.phase(failed_from))
        rise = bench.rise if bench.rise is not None and bench.rise > done else None
        env.log.info("%s: FAILED from %d cycles after the last completion (%s), lp_req %s", label,
                     failed_from - done, bench.trace.phase(failed_from),
                     f"rose {rise - done} cycles after it" if rise is not None else "not yet risen")
        if state != DestState.FAILED:
            env.fail(f"{label}: destination {dest:#x} is {state.name} after FORCE_FAIL")
        bench.window = next(windows)
        order = await bench.fill(label)

    missing = {"awake", "lp_req", "lp_req and lp_ack"} - places
    if missing:
        env.fail(f"no failure took effect in {sorted(missing)}")
    await bench.release_all(order, "last release")
    await bench.finish()


def fail_in_model(model, dest, cycle):
    """The failure in the model, with the responses that the block may not have claimed before it.

    A response that reached the block shortly before the failure may still
    wait for the matcher, so the walk can abort its request first. The
    request then completes with the destination-abort code and its response
    counts as late.
    """
    model.force_fail(dest, cycle)
    for queue in model.order.values():
        for request in queue:
            if (request.link and request.dest == dest and request.response is not None and not request.racing
                    and request.response_cycle >= cycle - CLAIM_RACE):
                request.racing = True
                request.dest_failed_cycle = cycle
                model.counters["rsp_claimed"].low -= 1
                model.counters["rsp_late"].high += 1


# Failure of a destination whose reads wait for slots

# Two 64 B reads and a 256 B read to the failing destination, in this AR
# order, and a local request behind them. One answered 256 B read frees four
# slots, so the 64 B reads can go and the 256 B read always waits.
WAITING_IDS = (0x40, 0x41, 0x42)
WAITING_BEATS = (1, 1, 4)
WAITING_LOCAL_ID = 0x43
WAITING_QUIET = 30

# The failure takes effect from this many cycles before the freeing response
# is injected up to past the send of the last waiting read
FAILURE_LEAD = 8
FAILURE_TAIL = 2
CALIBRATION_DELAY = 150
STARVED_LIMIT = 400

OUTCOME_RANK = {ErrCode.DEST_ABORT_READ: 0, ErrCode.NOT_SENT: 1, ErrCode.DEST_FAILED: 2}


def judge_at_allocation(model, judged_late):
    """The model judges a request at its AR, the block at its allocation.

    A read still waiting for slots when its destination fails is allocated
    after the failure and completes with DEST_FAILED. The model is told so
    for every read in judged_late that was never sent.
    """
    complete = model.on_completion

    def on_completion(write, axi_id, code, resp, data_beats, cycle):
        queue = model.order.get((write, axi_id))
        head = queue[0] if queue else None
        if (head is not None and head.serial in judged_late and code == ErrCode.DEST_FAILED
                and head.send_cycle is None):
            head.link = False
            head.local_codes = frozenset({ErrCode.DEST_FAILED})
            if head in model.unsent:
                model.unsent.remove(head)
            model.counters["local_dest_failed"].low += 1
        return complete(write, axi_id, code, resp, data_beats, cycle)

    model.on_completion = on_completion


def fail_waiting_in_model(model, dest, cycle, judged_late):
    model.force_fail(dest, cycle)
    for request in model.unsent:
        if request.dest == dest:
            judged_late.add(request.serial)
            model.counters["local_dest_failed"].high += 1


async def failure_meets_waiting(bench, held, window, offset, judged_late):
    """One case. offset places the first FAILED cycle against the injection of the freeing response,
    and None fails the destination with no slot coming back. Returns the reads' codes and TX cycles."""
    env, c = bench.env, bench.credits
    dest = window_dest(window)
    label = (f"FORCE_FAIL of {dest:#x} with no slot coming back" if offset is None
             else f"FORCE_FAIL of {dest:#x} from {offset:+d} cycles on the freeing response")

    waiting = [c.read(axi_id, window, beats) for axi_id, beats in zip(WAITING_IDS, WAITING_BEATS)]
    local = c.local(WAITING_LOCAL_ID)
    await c.settle(WAITING_QUIET)
    c.expect_waiting(waiting + [local], f"{label}, every slot held")

    access = {}

    def fail(ready):
        fail_waiting_in_model(env.model, dest, ready + 1, judged_late)

    def command(cycle):
        bench.command_now(dest, env.regs["HCMD_FORCE_FAIL"], access, fail)

    freed = held.pop(0)
    lead = FAILURE_LEAD + COMMAND_TO_STATE + 2
    answer = env.cycle + lead
    if offset is None:
        command(env.cycle)
        await access["task"]
        await c.wait_for(lambda: all(c.done(key) for key in waiting + [local]),
                         f"{label}: the waiting reads completed while every slot stays held", STARVED_LIMIT)
        c.release([freed])
    else:
        bench.actions[answer + offset - COMMAND_TO_STATE] = command
        c.release([freed], start=lead)
        while "task" not in access and not env.errors:
            await RisingEdge(env.dut.clk)
        await access["task"]
    for key in waiting + [local]:
        await c.wait_done(key, label)
    await c.wait_done(freed, label)
    if env.errors or "ready" not in access:
        env.check_errors()

    failed_from = access["ready"] + 1
    codes = []
    sends = []
    for key in waiting:
        request = c.request(key)
        codes.append(request.code)
        sent = c.send_cycle.get(request.serial)
        sends.append(sent)
        if sent is not None and sent > failed_from:
            env.fail(f"{label}: {c.describe(key)} seen on the TX port in cycle {sent}, but its destination "
                     f"was FAILED from cycle {failed_from}")
    ranks = [OUTCOME_RANK.get(code, -1) for code in codes]
    if -1 in ranks or ranks != sorted(ranks):
        env.fail(f"{label}: the waiting reads completed with {[safe_name(code) for code in codes]} in AR order")
    if codes[-1] != ErrCode.DEST_FAILED:
        env.fail(f"{label}: the 256 B read, which needs more slots than come back before the failure, "
                 f"completed with {safe_name(codes[-1])}")
    if offset is None and codes != [ErrCode.DEST_FAILED] * len(codes):
        env.fail(f"{label}: the waiting reads completed with {[safe_name(code) for code in codes]}")
    env.log.info("%s: FAILED from cycle %d, response injected for cycle %d, reads %s, TX %s", label, failed_from,
                 answer, [safe_name(code) for code in codes], sends)

    # The four freed slots are free again once every waiting read is done
    refill = c.read(held_id(len(held)), HELD_WINDOW, 4)
    await c.wait_sent(refill, f"{label}, the four freed slots")
    held.append(refill)
    return codes, [None if sent is None else sent - answer for sent in sends], failed_from - answer


def judged_code(transmit, failed):
    """Code of a waiting read seen on TX in cycle transmit when nothing fails, with its destination FAILED
    from cycle failed on."""
    if transmit is None:
        return ErrCode.DEST_FAILED
    allocation = transmit - PORT_AFTER_ALLOCATION
    if failed <= allocation:
        return ErrCode.DEST_FAILED
    if failed < transmit:
        return ErrCode.NOT_SENT
    return ErrCode.DEST_ABORT_READ


def held_id(index):
    return index % 8


def safe_name(code):
    try:
        return ErrCode(code).name
    except ValueError:
        return str(code)


@cocotb.test()
async def test_failure_meets_waiting_reads(dut):
    """Every slot held by 256 B reads and three reads to another destination waiting for slots. FORCE_FAIL
    of that destination with no slot coming back, then with its first FAILED cycle at every cycle from
    before the answer that frees four slots until the last waiting read has been sent. Both limits are
    shown exactly before and after."""
    bench = await start(dut, SEED + 750, windows=max(FAIL_WINDOWS) + 1)
    env, c = bench.env, bench.credits
    judged_late = set()
    judge_at_allocation(env.model, judged_late)
    order = await bench.fill("first fill")
    await bench.release_all(order, "first fill")

    held = [c.read(held_id(index), HELD_WINDOW, 4) for index in range(READ_SLOTS // 4)]
    await c.settle(WAITING_QUIET)
    c.expect_moved(held, "128 reads of 256 B")
    windows = iter(FAIL_WINDOWS)

    await failure_meets_waiting(bench, held, next(windows), None, judged_late)
    # With the failure long after it, the freeing response lets both 64 B reads go, and their TX cycles
    # give their allocation cycles from the pipeline figures of section When a request is judged
    _, calibration, _ = await failure_meets_waiting(bench, held, next(windows), CALIBRATION_DELAY, judged_late)
    if None in calibration[:2]:
        env.fail(f"the 64 B reads were not both sent with the failure long after the freeing response "
                 f"(TX {calibration})")
        env.check_errors()
    seen = [set() for _ in WAITING_IDS]
    for offset in range(-FAILURE_LEAD, max(calibration[:2]) + FAILURE_TAIL + 1):
        if env.errors:
            break
        codes, sends, failed = await failure_meets_waiting(bench, held, next(windows), offset, judged_late)
        for index, code in enumerate(codes):
            seen[index].add(code)
            expected = judged_code(calibration[index], failed)
            if code != expected:
                env.fail(f"FAILED from {failed:+d} cycles on the freeing response: read {index + 1} completed "
                         f"with {safe_name(code)}, expected {expected.name} as it reaches TX at "
                         f"{calibration[index]:+d} when nothing fails")
            if sends[index] is not None and sends[index] != calibration[index]:
                env.fail(f"FAILED from {failed:+d} cycles on the freeing response: read {index + 1} reached TX at "
                         f"{sends[index]:+d}, {calibration[index]:+d} when nothing fails")
    for index in range(2):
        missing = set(OUTCOME_RANK) - seen[index]
        if missing:
            env.fail(f"64 B read {index + 1} never completed with {sorted(safe_name(code) for code in missing)} "
                     "in the sweep")

    c.release(held)
    await env.wait_quiet()
    order = await bench.fill("after the sweep")
    await bench.release_all(order, "after the sweep")
    await bench.finish(quarantined=len(env.model.tags_in_use()))


# Random traffic

RANDOM_REQUESTS = 3000
EDGE_EVERY = 600


async def power_chaos(bench, stop):
    """A fresh lp_ack delay and wake-up for every handshake, and now and then the link leaving on its own."""
    env, rng, link = bench.env, bench.rng, bench.env.link
    dut = env.dut
    leave_at = None
    left = None
    previous_ack = 0
    while not stop["done"]:
        await FallingEdge(dut.clk)
        if env.in_reset:
            continue
        request, ack = int(dut.lp_req.value), int(dut.lp_ack.value)
        if ack and not previous_ack and rng.random() < 0.25:
            leave_at = env.cycle + rng.randint(0, 12)
        if leave_at is not None and env.cycle >= leave_at:
            leave_at = None
            if request and link.lp_ack:
                left = env.cycle
                link.lp_ack_delay = 1 << 30
                link.lp_ack = 0
        if left is not None and not request:
            left = None
            bench.set_ack(rng.randint(1, 5), rng.choice((0, 0, 1, 2, 5, 10)))
        elif left is not None and env.cycle - left > LEAVE_LIMIT:
            env.fail(f"lp_req still high {LEAVE_LIMIT} cycles after the link left in cycle {left}")
            left = None
            bench.set_ack(1, 0)
        if previous_ack and not ack and left is None:
            bench.set_ack(rng.randint(1, 5), rng.choice((0, 0, 1, 2, 5, 10)))
        previous_ack = ack
    bench.set_ack(1, 0)


@cocotb.test()
async def test_random_traffic_with_low_power(dut):
    """3,000 reads, writes and local requests in bursts with quiet gaps, IDLE_CYCLES 1 to 4, lp_ack and
    wake-up delays drawn per handshake, the link leaving on its own, runs to both limits and, in the
    bridge, inbound requests; then both limits exactly."""
    bench = await start(dut, SEED + 740)
    env, c, rng = bench.env, bench.credits, bench.rng
    env.axi.set_ready(0.85, rng)
    stop = {"done": False}
    cocotb.start_soon(power_chaos(bench, stop))
    ids = list(range(12))
    issued = 0
    edges = 0
    next_idle = 0
    next_edge = EDGE_EVERY
    while issued < RANDOM_REQUESTS and not env.errors:
        if issued >= next_idle:
            await env.write_reg("IDLE_CYCLES", rng.randint(1, 4))
            next_idle += 400

        # Now and then a run past both limits on the slow destination
        if issued >= next_edge:
            head_id = 0x30 + edges % 4
            c.read(head_id, SLOW_WINDOW, 1)
            for index in range(NUM_LOCAL_TOKENS + 6):
                c.local(head_id, unsupported=index % 2 == 0)
            for index in range(LONG_READS + 4):
                c.read(index % 12, SLOW_WINDOW, 4)
            issued += 1 + NUM_LOCAL_TOKENS + 6 + LONG_READS + 4
            edges += 1
            next_edge += EDGE_EVERY

        for _ in range(rng.randint(1, 40)):
            axi_id = rng.choice(ids)
            window = rng.choice(FAST_WINDOWS)
            choice = rng.random()
            if choice < 0.35:
                c.read(axi_id, window, 1)
            elif choice < 0.5:
                c.read(axi_id, window, 4)
            elif choice < 0.7:
                c.write(axi_id, window, rng.randint(1, 4))
            else:
                c.local(axi_id, write=rng.random() < 0.4, beats=rng.randint(1, 4), unsupported=rng.random() < 0.3)
            if env.bridge and rng.random() < 0.1:
                env.far.random_request()
            issued += 1
            await env.cycles(rng.choice((0, 0, 0, 1, 2)))
            while env.axi.ar.count() > 8 or env.axi.aw.count() > 8:
                await RisingEdge(dut.clk)

        # A quiet spell, long enough for a handshake or not
        await env.cycles(rng.choice((0, 2, 5, 10, 30, 60, 120, 250, 400)))
    await env.wait_quiet(limit=60000)
    stop["done"] = True
    handshakes = bench.trace.handshakes()
    env.log.info("%d requests, %d power handshakes, %d runs past the limits, slot count peaked at %d and open "
                 "local requests at %d", issued, len(handshakes), edges, c.slots_peak, c.open_locals_peak)
    if len(handshakes) < 20:
        env.fail(f"only {len(handshakes)} power handshakes in the random traffic")
    if c.slots_full < 1 or c.locals_over < 1:
        env.fail(f"the limits were not reached ({c.slots_full} full slot counts, {c.locals_over} times over "
                 "the local tokens)")

    env.axi.set_ready(1.0, rng)
    await set_idle(bench, 1)
    order = await bench.fill("after random traffic")
    await bench.release_all(order, "after random traffic")
    await bench.finish()
