"""Top-level tests of the read-slot and local-token limits of allocation, at their edges and across resets."""

import os
from bisect import bisect_left
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from atl_backpressure import Backpressure
from atl_bridge_env import BridgeEnv
from atl_defs import BURST_FIXED, NUM_LOCAL_TOKENS, MsgType
from atl_env import WINDOW_SHIFT, window_dest
from atl_port_monitor import PortMonitor, level
from atl_remote_node import Behavior
from test_reset_ports import restart_models

SEED = int(os.environ.get("ATL_SEED", "1"))

# The interface specification, section Requests at AXI, gives 512 read data
# slots, one per beat of every read to a remote node
READ_SLOTS = 512
LONG_READS = READ_SLOTS // 4

# TIMEBASE_DIV 64 makes T = 32 x 105 x 64 cycles, so nothing times out however
# long a test holds a response
LONG_TIMEBASE = 64

HELD_WINDOW = 0
FAST_WINDOWS = (4, 5, 6, 7)
SLOW_WINDOW = 8
INVALID_WINDOW = 100

# Our count of open local requests is kept from AXI arrivals and completions
# shown, which need not match the block's own count to the cycle, so we allow
# this many local completions beyond the tokens.
RETURN_SLACK = 2

# A quiet stretch this long means the block has taken and sent all it will
QUIET = 300

# Watchdog for waits that the remote model, the link and R and B set
PROGRESS_LIMIT = 2000

# Cycles at the ports from the interface specification, section When a request
# is judged. A read that waits only for slots is allocated SLOT_WAIT cycles after
# the R handshake that frees its last slot, a local request that waits only for
# a token TOKEN_WAIT cycles after the last R beat or B that frees one, and a
# request waiting behind it one cycle later.
SLOT_WAIT = 3
TOKEN_WAIT = 2
NEXT_ALLOCATION = 1
SEND_AFTER_ALLOCATION = 5
TX_AFTER_SEND = 1


class Credits:
    """Requests with unique addresses, held responses, and our own count of slots and local tokens.

    We count a slot as held from its read's allocation until the R beat it
    carries is shown on R, and a local token until its completion is shown on
    R or B, less RETURN_SLACK completions still on their way out. Every link
    read sent and every local completion shown must fit under the limits
    counted that way.
    """

    def __init__(self, env):
        self.env = env
        self.line = 0
        self.requests = {}
        self.send_cycle = {}
        self.sends = 0
        self.clear()

        accept = env.model.accept

        def accept_hook(*args, **kwargs):
            request = accept(*args, **kwargs)
            self.on_accept(request)
            return request

        env.model.accept = accept_hook
        sample = env.axi.sample

        def sample_hook(cycle):
            self.on_axi(cycle)
            sample(cycle)

        env.axi.sample = sample_hook
        env.link.tx_listeners.append(self.on_send)

    def clear(self):
        """The block was reset, so every slot and token is free."""
        self.read_beats_sent = 0
        self.read_beats_back = []
        self.read_beats_taken = []
        self.beats_shown = set()
        self.local_shown = []
        self.local_accepts = []
        self.aw_cycles = deque()
        self.arrival = {}
        self.local_done = []
        self.local_done_channels = {}
        self.slots_peak = 0
        self.slots_full = 0
        self.open_locals_peak = 0
        self.locals_over = 0
        self.tokens_overshoot = 0
        self.last_over = False

    # Monitors

    def on_accept(self, request):
        self.requests[(request.write, request.axi_id, request.addr)] = request
        # A write may count as arriving at its AW or at its last W beat, so we take the earlier
        self.arrival[request.serial] = self.aw_cycles.popleft() if request.write else request.accept_cycle
        if not request.link:
            self.local_accepts.append(request.accept_cycle)
            open_locals = len(self.local_accepts) - len(self.local_shown)
            self.open_locals_peak = max(self.open_locals_peak, open_locals)
            over = open_locals > NUM_LOCAL_TOKENS
            if over and not self.last_over:
                self.locals_over += 1
            self.last_over = over

    def on_send(self, message, cycle):
        header = message.header
        if header.mtype not in (MsgType.RD_REQ, MsgType.WR_REQ):
            return
        request = self.env.model.tags[header.tag].request
        if request is None:
            return
        self.send_cycle[request.serial] = message.sop_cycle
        self.sends += 1
        if header.mtype != MsgType.RD_REQ:
            return
        self.read_beats_sent += header.len + 1
        held = self.read_beats_sent - bisect_left(self.read_beats_back, message.sop_cycle)
        self.slots_peak = max(self.slots_peak, held)
        if held == READ_SLOTS:
            self.slots_full += 1
        if held > READ_SLOTS:
            self.env.fail(f"read of id {request.axi_id} addr {request.addr:#x} sent in cycle {message.sop_cycle} "
                          f"with {held} read beats sent and not yet returned on R, more than {READ_SLOTS} slots")

    def on_axi(self, cycle):
        dut = self.env.dut
        model = self.env.model
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            self.aw_cycles.append(cycle)

        if int(dut.s_axi_rvalid.value):
            axi_id = int(dut.s_axi_rid.value)
            queue = model.order.get((False, axi_id))
            head = queue[0] if queue else None
            beat = (head.serial, len(self.env.axi.r_partial.get(axi_id, []))) if head is not None else None
            if head is not None and beat not in self.beats_shown:
                self.beats_shown.add(beat)
                if head.link:
                    self.read_beats_back.append(cycle)
                elif int(dut.s_axi_rlast.value):
                    self.local_shown_first(head, cycle, "R")
            if head is not None and head.link and int(dut.s_axi_rready.value):
                self.read_beats_taken.append(cycle)
            if head is not None and not head.link and int(dut.s_axi_rready.value) and int(dut.s_axi_rlast.value):
                self.local_done.append(cycle)
                self.local_done_channels.setdefault(cycle, set()).add("R")

        if int(dut.s_axi_bvalid.value):
            queue = model.order.get((True, int(dut.s_axi_bid.value)))
            head = queue[0] if queue else None
            if head is not None and not head.link:
                if (head.serial, 0) not in self.beats_shown:
                    self.beats_shown.add((head.serial, 0))
                    self.local_shown_first(head, cycle, "B")
                if int(dut.s_axi_bready.value):
                    self.local_done.append(cycle)
                    self.local_done_channels.setdefault(cycle, set()).add("B")

    def local_shown_first(self, request, cycle, channel):
        # Every local request whole on AXI before this one arrived was allocated before it
        ahead = bisect_left(self.local_accepts, self.arrival[request.serial]) + 1
        shown = bisect_left(self.local_shown, cycle)
        self.tokens_overshoot = max(self.tokens_overshoot, ahead - shown - NUM_LOCAL_TOKENS)
        if ahead - shown > NUM_LOCAL_TOKENS + RETURN_SLACK:
            self.env.fail(f"local {channel} of id {request.axi_id} addr {request.addr:#x} shown in cycle {cycle} with "
                          f"{ahead} local requests taken and {shown} shown before it, more than "
                          f"{NUM_LOCAL_TOKENS} tokens and {RETURN_SLACK} completions on their way out")
        self.local_shown.append(cycle)

    def same_cycle_local_completions(self):
        return sum(1 for channels in self.local_done_channels.values() if len(channels) == 2)

    # Wait after slots and tokens come back

    def freed_at(self, cycles, mark, count):
        """Cycle of the count-th event after index mark in a list of handshake cycles."""
        index = mark + count - 1
        if index >= len(cycles):
            self.env.fail(f"only {len(cycles) - mark} returns seen, expected {count}")
            return None
        return cycles[index]

    def expect_sent_after(self, key, freed, wait, what):
        """The link request `key` leaves on the TX port exactly `wait` allocation cycles plus the pipeline
        after the handshake in cycle `freed`."""
        request = self.request(key)
        if freed is None or request is None or request.serial not in self.send_cycle:
            self.env.fail(f"{what}: {self.describe(key)} has no send to measure")
            return
        went = self.send_cycle[request.serial]
        expected = freed + wait + SEND_AFTER_ALLOCATION + TX_AFTER_SEND
        self.env.log.info("%s: %s at the TX port %d cycles after the handshake that freed what it waited for",
                          what, self.describe(key), went - freed)
        if went != expected:
            self.env.fail(f"{what}: {self.describe(key)} at the TX port in cycle {went}, expected {expected} "
                          f"from the handshake in cycle {freed}")

    def expect_slot_order(self, keys, mark, what):
        """64 B reads that each waited for one slot, the k-th freed by the k-th R handshake after mark. The
        first leaves with the request queue empty, so exactly on time, and none leaves early."""
        if not keys:
            return
        self.expect_sent_after(keys[0], self.freed_at(self.read_beats_taken, mark, 1), SLOT_WAIT, what)
        late = []
        for count, key in enumerate(keys[1:], start=2):
            request = self.request(key)
            freed = self.freed_at(self.read_beats_taken, mark, count)
            if freed is None or request is None or request.serial not in self.send_cycle:
                self.env.fail(f"{what}: {self.describe(key)} has no send to measure")
                return
            went = self.send_cycle[request.serial]
            earliest = freed + SLOT_WAIT + SEND_AFTER_ALLOCATION + TX_AFTER_SEND
            if went < earliest:
                self.env.fail(f"{what}: {self.describe(key)} at the TX port in cycle {went}, before cycle "
                              f"{earliest} that its slot allows")
            late.append(went - earliest)
        if late:
            self.env.log.info("%s: the reads behind the first left up to %d cycles after their slots allowed",
                              what, max(late))

    # Stimulus

    def address(self, window, beats):
        # Four lines per request keep every burst inside its page and every address unique
        line = self.line % (1 << 24)
        self.line += 4
        return (window << WINDOW_SHIFT) + line * 64

    def read(self, axi_id, window, beats):
        addr = self.address(window, beats)
        self.env.axi.read(axi_id, addr, beats - 1)
        return (False, axi_id, addr)

    def write(self, axi_id, window, beats):
        addr = self.address(window, beats)
        self.env.axi.write(axi_id, addr, beats - 1)
        return (True, axi_id, addr)

    def local(self, axi_id, write=False, beats=1, unsupported=False):
        """A request that completes in the block: an invalid map entry, or a FIXED burst."""
        window = FAST_WINDOWS[0] if unsupported else INVALID_WINDOW
        addr = self.address(window, beats)
        burst = BURST_FIXED if unsupported else 1
        if write:
            self.env.axi.write(axi_id, addr, beats - 1, burst=burst)
        else:
            self.env.axi.read(axi_id, addr, beats - 1, burst=burst)
        return (write, axi_id, addr)

    # State of one request

    def request(self, key):
        return self.requests.get(key)

    def sent(self, key):
        request = self.request(key)
        return request is not None and request.serial in self.send_cycle

    def done(self, key):
        request = self.request(key)
        return request is not None and request.completed

    def moved(self, key):
        return self.sent(key) or self.done(key)

    def describe(self, key):
        write, axi_id, addr = key
        return f"{'write' if write else 'read'} id {axi_id:#x} addr {addr:#x}"

    def expect_waiting(self, keys, what):
        for key in keys:
            if self.moved(key):
                request = self.request(key)
                when = self.send_cycle.get(request.serial, request.complete_cycle)
                self.env.fail(f"{what}: {self.describe(key)} went in cycle {when}, it must wait")

    def expect_moved(self, keys, what):
        stuck = [key for key in keys if not self.moved(key)]
        if stuck:
            self.env.fail(f"{what}: {len(stuck)} of {len(keys)} requests never went, first "
                          f"{self.describe(stuck[0])}")

    # Waiting

    async def settle(self, quiet=QUIET, limit=40000):
        env = self.env
        last = None
        still = 0
        for _ in range(limit):
            now = (env.axi.accepted, self.sends, env.axi.completed, len(self.read_beats_back))
            still = still + 1 if now == last else 0
            last = now
            if still >= quiet or env.errors:
                return
            await RisingEdge(env.dut.clk)
        env.fail(f"traffic still moving after {limit} cycles")

    async def wait_for(self, condition, what, limit=PROGRESS_LIMIT):
        start = self.env.cycle
        while not condition():
            if self.env.cycle - start >= limit:
                self.env.fail(f"{what} not seen within {limit} cycles")
                return False
            await RisingEdge(self.env.dut.clk)
        return True

    async def wait_sent(self, key, what):
        await self.wait_for(lambda: self.sent(key), f"{what}: {self.describe(key)} sent")
        request = self.request(key)
        return self.send_cycle.get(request.serial) if request is not None else None

    async def wait_done(self, key, what):
        await self.wait_for(lambda: self.done(key), f"{what}: {self.describe(key)} completed")
        request = self.request(key)
        return request.complete_cycle if request is not None else None

    # Held responses

    def take_response(self, key):
        request = self.request(key)
        held = self.env.remote.held.get(request.dest, []) if request is not None else []
        for index, message in enumerate(held):
            if message.header.tag == request.tag and message.header.gen == request.gen:
                return held.pop(index)
        self.env.fail(f"no held response for {self.describe(key)}")
        return None

    def release(self, keys, start=2, spacing=1):
        for index, key in enumerate(keys):
            message = self.take_response(key)
            if message is not None:
                self.env.remote.inject(message, self.env.cycle + start + index * spacing)

    def release_all(self, spacing=1):
        count = 0
        for dest in list(self.env.remote.held):
            for message in self.env.remote.held.pop(dest):
                self.env.remote.inject(message, self.env.cycle + 2 + count * spacing)
                count += 1
        return count

    async def return_one(self, key, what):
        """Release one held response and wait until its read has left on R; returns its last beat's cycle."""
        self.release([key])
        return await self.wait_done(key, what)


async def start(dut, seed, session=None):
    env = BridgeEnv(dut, seed=seed, memory="ram")
    credits = Credits(env)
    await env.bring_up(windows=16, session=session)
    await configure(env)
    return env, credits


async def configure(env):
    """Long timeouts, no low power, and the held, fast and slow destinations."""
    await env.set_timeouts(LONG_TIMEBASE, [105] * 4)
    await env.set_thresholds(15, 15)
    # IDLE_CYCLES 0 keeps the block out of low power, which would add to the latencies we log
    await env.write_reg("IDLE_CYCLES", 0)
    env.remote.behavior[window_dest(HELD_WINDOW)] = Behavior(silent=True)
    for window in FAST_WINDOWS:
        env.remote.behavior[window_dest(window)] = Behavior(latency=(10, 40))
    env.remote.behavior[window_dest(SLOW_WINDOW)] = Behavior(latency=(300, 900))
    env.axi.set_ready(1.0, env.rng)


async def drain(env, credits, limit=60000):
    """Everything held is answered, and requests still waiting are answered as they go."""
    dest = window_dest(HELD_WINDOW)
    env.remote.behavior[dest] = Behavior(latency=(10, 40))
    credits.release_all()
    await env.wait_quiet(limit=limit)
    env.remote.behavior[dest] = Behavior(silent=True)


# Full limits, exactly

async def probe_read_slots(env, credits, what, base_id=0x70):
    """128 reads of 256 B go and a 64 B read behind them waits; each returned read lets exactly its beats in."""
    held = [credits.read(base_id + index % 8, HELD_WINDOW, 4) for index in range(LONG_READS)]
    await credits.settle()
    sent = sum(1 for key in held if credits.sent(key))
    if sent != LONG_READS:
        env.fail(f"{what}: {sent} of {LONG_READS} reads of 256 B sent with every slot free")

    short = credits.read(base_id + 8, HELD_WINDOW, 1)
    long = credits.read(base_id + 9, HELD_WINDOW, 4)
    local = credits.local(base_id + 10)
    await credits.settle()
    credits.expect_waiting([short, long, local], f"{what}, every slot held")

    # One read of 256 B back: four slots, the 64 B read takes the first and the 256 B read must wait
    mark = len(credits.read_beats_taken)
    await credits.return_one(held[0], what)
    await credits.wait_sent(short, what)
    credits.expect_sent_after(short, credits.freed_at(credits.read_beats_taken, mark, 1), SLOT_WAIT,
                              f"{what}, first slot back")
    await credits.settle()
    credits.expect_waiting([long, local], f"{what}, three slots free")

    # Another back: the first of its beats is the fourth free slot, the 256 B read goes and the local
    # request behind it completes
    mark = len(credits.read_beats_taken)
    await credits.return_one(held[1], what)
    await credits.wait_sent(long, what)
    await credits.wait_done(local, what)
    credits.expect_sent_after(long, credits.freed_at(credits.read_beats_taken, mark, 1), SLOT_WAIT,
                              f"{what}, fourth slot back")
    await drain(env, credits)


async def probe_local_tokens(env, credits, what, base_id=0x90):
    """63 local requests blocked behind a held read leave room for one more, and 64 leave none."""
    head = credits.read(base_id, HELD_WINDOW, 1)
    await credits.wait_sent(head, what)
    blocked = [credits.local(base_id, beats=1 + index % 4, unsupported=index % 3 == 0)
               for index in range(NUM_LOCAL_TOKENS - 1)]
    await credits.settle()
    credits.expect_waiting(blocked, f"{what}, blocked behind a held read")

    # The 64th token
    spare = credits.local(base_id + 1, write=True)
    await credits.wait_done(spare, f"{what}, 64th local request")

    blocked.append(credits.local(base_id, unsupported=True))
    await credits.settle()
    over = credits.local(base_id + 1)
    await credits.wait_for(lambda: credits.request(over) is not None, f"{what}: 65th local request taken", 200)
    # The write comes after the read's AR, so the read is allocated right behind the 65th
    behind = [credits.read(base_id + 2, FAST_WINDOWS[1], 1)]
    await credits.wait_for(lambda: credits.request(behind[0]) is not None, f"{what}: read behind it taken", 200)
    behind.append(credits.local(base_id + 3, write=True))
    await credits.settle()
    credits.expect_waiting(blocked + [over] + behind, f"{what}, every local token held")

    # The first token back goes to the 65th, and the link read right behind it follows a cycle later
    mark = len(credits.local_done)
    credits.release([head])
    freed = await credits.wait_done(blocked[0], what)
    went = await credits.wait_done(over, what)
    if freed is not None and went is not None:
        env.log.info("%s: 65th local request completed %d cycles after the first token came back", what,
                     went - freed)
    await credits.wait_sent(behind[0], what)
    credits.expect_sent_after(behind[0], credits.freed_at(credits.local_done, mark, 1),
                              TOKEN_WAIT + NEXT_ALLOCATION, f"{what}, first token back")
    await env.wait_quiet()
    credits.expect_moved(blocked + [over] + behind, what)


# Read slots

@cocotb.test()
async def test_read_slots_at_the_edge(dut):
    """Every slot held by 128 reads of 256 B, then by a mix, and reads let in exactly as their beats fit."""
    env, credits = await start(dut, SEED + 600)
    await probe_read_slots(env, credits, "256 B reads")

    # 496 slots in 124 reads of 256 B on IDs 0 to 7, and 16 in 64 B reads on ID 0x20
    long_reads = [credits.read(index % 8, HELD_WINDOW, 4) for index in range(124)]
    short_reads = [credits.read(0x20, HELD_WINDOW, 1) for _ in range(16)]
    await credits.settle()
    credits.expect_moved(long_reads + short_reads, "filling the slots")

    # A 256 B read that cannot start, a write and a local read behind it, then another 256 B read
    first = credits.read(0x30, HELD_WINDOW, 4)
    await credits.wait_for(lambda: credits.request(first) is not None, "AR of the waiting read")
    write = credits.write(0x31, FAST_WINDOWS[0], 2)
    await credits.wait_for(lambda: credits.request(write) is not None, "AW and W of the write behind it")
    local = credits.local(0x32)
    await credits.wait_for(lambda: credits.request(local) is not None, "AR of the local read behind it")
    second = credits.read(0x30, HELD_WINDOW, 4)
    await credits.settle()
    credits.expect_waiting([first, write, local, second], "every slot held")

    # 64 B reads return one at a time: the first read goes with the fourth
    mark = len(credits.read_beats_taken)
    for index in range(8):
        await credits.return_one(short_reads[index], "single slot")
        if index in (3, 7):
            target = first if index == 3 else second
            await credits.wait_sent(target, f"{index + 1} slots returned")
            credits.expect_sent_after(target, credits.freed_at(credits.read_beats_taken, mark, index + 1),
                                      SLOT_WAIT, f"{index + 1} slots returned")
        await credits.settle()
        if index < 3:
            credits.expect_waiting([first, write, local, second], f"{index + 1} slots free")
        elif index < 7:
            credits.expect_moved([first, write, local], f"{index - 3} slots free after the first waiting read")
            credits.expect_waiting([second], f"{index - 3} slots free after the first waiting read")
    credits.expect_moved([second], "eight single slots returned")

    # The write and the local read waited behind the read, so neither may have gone before it
    request = {name: credits.request(key) for name, key in (("first", first), ("write", write), ("local", local))}
    if None not in request.values():
        if credits.send_cycle[request["write"].serial] <= credits.send_cycle[request["first"].serial]:
            env.fail("the write behind the waiting read was sent before it")
        fourth = credits.request(short_reads[3]).complete_cycle
        if request["local"].complete_cycle <= fourth:
            env.fail("the local read behind the waiting read completed before its slots came back")
    await drain(env, credits)

    # Same cycle: 32 single beats return back to back while 64 B reads wait for them
    long_reads = [credits.read(index % 8, HELD_WINDOW, 4) for index in range(120)]
    short_reads = [credits.read(0x40 + index % 8, HELD_WINDOW, 1) for index in range(32)]
    await credits.settle()
    credits.expect_moved(long_reads + short_reads, "filling the slots again")
    waiting = [credits.read(0x50 + index % 4, HELD_WINDOW, 1) for index in range(40)]
    await credits.settle()
    credits.expect_waiting(waiting, "every slot held by a mix")

    sends_before = credits.sends
    beats_before = len(credits.read_beats_back)
    mark = len(credits.read_beats_taken)
    credits.release(short_reads)
    await credits.wait_for(lambda: all(credits.done(key) for key in short_reads), "32 single-beat reads", 4000)
    await credits.settle()
    went = [key for key in waiting if credits.sent(key)]
    if went != waiting[:32]:
        env.fail(f"{len(went)} of the waiting 64 B reads sent after 32 slots came back, expected the first 32")
    returned = credits.read_beats_back[beats_before:beats_before + 32]
    sends = sorted(credits.send_cycle[credits.request(key).serial] for key in went)
    env.log.info("32 R beats in cycles %d to %d, the waiting reads sent in cycles %d to %d (%d sends)",
                 returned[0], returned[-1], sends[0] if sends else -1, sends[-1] if sends else -1,
                 credits.sends - sends_before)
    if returned[-1] - returned[0] > 48:
        env.fail(f"the 32 single beats took {returned[-1] - returned[0]} cycles on R, so returns and "
                 "allocations did not meet")
    credits.expect_slot_order(waiting[:32], mark, "32 single slots back to back")

    # One 256 B read back lets exactly four more in
    mark = len(credits.read_beats_taken)
    await credits.return_one(long_reads[0], "one 256 B read")
    await credits.settle()
    went = [key for key in waiting if credits.sent(key)]
    if went != waiting[:36]:
        env.fail(f"{len(went)} waiting 64 B reads sent after four more slots came back, expected 36")
    credits.expect_slot_order(waiting[32:36], mark, "four slots of one 256 B read")
    await drain(env, credits)
    env.log.info("slot count peaked at %d, reached %d %d times", credits.slots_peak, READ_SLOTS, credits.slots_full)
    await env.finish_bridge()


# Local tokens

@cocotb.test()
async def test_local_tokens_at_the_edge(dut):
    """64 local completions blocked behind held requests, the 65th and everything behind it wait, then R and
    B return local completions of two IDs in the same cycles while the waiting ones allocate."""
    env, credits = await start(dut, SEED + 610)
    await probe_local_tokens(env, credits, "one id")

    # A held read on ID 0x10 and a held write on ID 0x18, local reads and writes behind them
    held_read = credits.read(0x10, HELD_WINDOW, 1)
    await credits.wait_sent(held_read, "held read")
    held_write = credits.write(0x18, HELD_WINDOW, 1)
    await credits.wait_sent(held_write, "held write")
    blocked = []
    for index in range(NUM_LOCAL_TOKENS - 1):
        write = index % 2 == 1
        blocked.append(credits.local(0x18 if write else 0x10, write=write, unsupported=index % 5 == 0))
        await credits.wait_for(lambda: credits.request(blocked[-1]) is not None, "local request taken")
    spare = credits.local(0x11)
    await credits.wait_done(spare, "64th local token")
    blocked.append(credits.local(0x18, write=True))
    await credits.settle()
    credits.expect_waiting(blocked, "local requests blocked on IDs 0x10 and 0x18")

    # The 65th, a link read behind it, and more local requests on other IDs
    over = credits.local(0x11)
    await credits.wait_for(lambda: credits.request(over) is not None, "65th local request taken", 200)
    behind = [credits.read(0x12, FAST_WINDOWS[0], 1)]
    await credits.wait_for(lambda: credits.request(behind[0]) is not None, "read behind the 65th taken", 200)
    behind.append(credits.write(0x13, FAST_WINDOWS[1], 1))
    for index in range(24):
        behind.append(credits.local(0x14 + index % 2, write=index % 2 == 1, beats=1))
    await credits.settle()
    credits.expect_waiting(blocked + [over] + behind, "every local token held")

    # Both held responses arrive together, so R and B return local completions side by side
    same_before = credits.same_cycle_local_completions()
    mark = len(credits.local_done)
    credits.release([held_read, held_write], spacing=0)
    await env.wait_quiet()
    credits.expect_moved(blocked + [over] + behind, "after the held responses")
    credits.expect_sent_after(behind[0], credits.freed_at(credits.local_done, mark, 1),
                              TOKEN_WAIT + NEXT_ALLOCATION, "first token back on R or B")
    same = credits.same_cycle_local_completions() - same_before
    env.log.info("%d cycles with a local completion on R and on B at once", same)
    if same < 8:
        env.fail(f"only {same} cycles with local completions on R and B at once, the test needs more")
    finished = [credits.request(key).complete_cycle for key in blocked if credits.done(key)]
    if credits.done(over) and finished and credits.request(over).complete_cycle <= min(finished):
        env.fail("the 65th local request completed before any token came back")

    await probe_local_tokens(env, credits, "after the same-cycle returns", base_id=0xA0)
    await env.finish_bridge()


async def oldest_takes_the_token(env, credits, first_write, base_id):
    """Every token held, then an older local request that stays blocked on its ID and a newer one on a free
    ID: the first token back goes to the older, the second to the newer."""
    what = f"{'write' if first_write else 'read'} first"
    long_heads = [credits.read(base_id, HELD_WINDOW, 1), credits.write(base_id, HELD_WINDOW, 1)]
    short_heads = [credits.read(base_id + 1, HELD_WINDOW, 1), credits.read(base_id + 2, HELD_WINDOW, 1)]
    for key in long_heads + short_heads:
        await credits.wait_sent(key, what)
    blocked = [credits.local(base_id, write=index % 2 == 1) for index in range(NUM_LOCAL_TOKENS - 2)]
    blocked += [credits.local(base_id + 1), credits.local(base_id + 2)]
    await credits.settle()
    credits.expect_waiting(blocked, f"{what}, every token held")

    # The older one arrives whole on AXI before the newer one is offered
    older = credits.local(base_id, write=first_write)
    await credits.wait_for(lambda: credits.request(older) is not None, f"{what}: older request taken", 200)
    newer = credits.local(base_id + 3, write=not first_write)
    await credits.wait_for(lambda: credits.request(newer) is not None, f"{what}: newer request taken", 200)
    await credits.settle()
    credits.expect_waiting([older, newer], f"{what}, every token held")

    # One token back goes to the older request, which stays blocked behind the held requests on its ID
    credits.release(short_heads[:1])
    await credits.wait_done(blocked[-2], what)
    await credits.settle()
    credits.expect_waiting([older, newer], f"{what}, one token back")

    # The second goes to the newer one, which completes at once
    credits.release(short_heads[1:])
    await credits.wait_done(blocked[-1], what)
    await credits.wait_done(newer, f"{what}, two tokens back")
    credits.expect_waiting([older], f"{what}, two tokens back")

    credits.release(long_heads)
    await env.wait_quiet()
    credits.expect_moved(blocked + [older], what)


@cocotb.test()
async def test_local_token_goes_to_the_oldest(dut):
    """With every token held, a freed token goes to the request that arrived first, read or write."""
    env, credits = await start(dut, SEED + 615)
    await oldest_takes_the_token(env, credits, False, 0xB0)
    await oldest_takes_the_token(env, credits, True, 0xC0)
    await env.finish_bridge()


# Resets with slots and tokens in use

async def drive_reset(env, credits, length):
    """rst_n low for `length` edges, released at a falling edge like the other reset tests; returns edge n."""
    dut = env.dut

    # Counted edges only: the environment numbers an edge when it sees it
    await RisingEdge(dut.clk)
    await Timer(100, "ps")
    n = env.cycle + 1
    dut.rst_n.value = 0
    env.axi.clear_sources()
    while env.cycle < n:
        await RisingEdge(dut.clk)
        await Timer(100, "ps")
    env.in_reset = True
    while env.cycle < n + length - 1:
        await RisingEdge(dut.clk)
        await Timer(100, "ps")
    await FallingEdge(dut.clk)
    restart_models(env)
    credits.clear()
    dut.rst_n.value = 1
    env.in_reset = False
    return n


async def quiet_until_request(env, report):
    """No R or B may show before the first request after the reset has been taken."""
    while not env.axi.accepted:
        await FallingEdge(env.dut.clk)
        if not env.axi.accepted and (level(env.dut.s_axi_rvalid) or level(env.dut.s_axi_bvalid)):
            report.append(env.cycle)


async def reset_with_credits_in_use(dut, length, seed):
    env, credits = await start(dut, seed, session=3)
    monitor = PortMonitor(env)
    backpressure = Backpressure(seed + 1)
    backpressure.attach(env.axi)

    # 400 slots in held reads and 50 tokens blocked behind them, then a held write with 10 more
    held = [credits.read(index % 8, HELD_WINDOW, 4) for index in range(100)]
    for index in range(50):
        credits.local(index % 8, beats=1 + index % 2)
    held.append(credits.write(9, HELD_WINDOW, 2))
    for _ in range(10):
        credits.local(9, write=True)
    await credits.settle()

    # R and B held low while fast reads, writes and local requests finish behind them
    backpressure.hold = True
    for index in range(20):
        credits.read(8, FAST_WINDOWS[index % 4], 4)
    for index in range(4):
        credits.local(10 + index % 2, write=index % 2 == 1)
    for _ in range(3):
        credits.write(12, FAST_WINDOWS[0], 1)
    waiting = [credits.read(13, FAST_WINDOWS[1], 4) for _ in range(10)]
    await credits.settle()
    env.log.info("before the reset: %d read beats outstanding at most, %d local requests open at most",
                 credits.slots_peak, credits.open_locals_peak)
    credits.expect_waiting(waiting[8:], "slots full before the reset")
    if not (level(dut.s_axi_rvalid) and level(dut.s_axi_bvalid)):
        env.fail("R and B are not both waiting for READY before the reset")

    # Some held responses arrive around the reset, the rest after it
    credits.release(held[:12], start=1, spacing=2)
    early = len(env.remote.schedule)
    n = await drive_reset(env, credits, length)
    backpressure.hold = False
    env.axi.set_ready(1.0, env.rng)
    old = {dest: messages for dest, messages in env.remote.held.items()}
    env.remote.held.clear()
    stray = []
    cocotb.start_soon(quiet_until_request(env, stray))

    await env.wait_ready()
    await env.set_session(3 ^ 0x9)
    await env.program_map(16)
    await configure(env)
    late = 0
    for messages in old.values():
        for message in messages:
            env.remote.inject(message, env.cycle + 1 + late)
            late += 1
    await env.cycles(late + 200)
    env.log.info("reset at edge %d for %d cycles, %d responses in flight at it and %d sent after it",
                 n, length, early, late)

    await probe_read_slots(env, credits, f"after a {length}-cycle reset")
    await probe_local_tokens(env, credits, f"after a {length}-cycle reset")
    await env.finish_bridge()
    if stray:
        env.fail(f"R or B valid in cycle {stray[0]} after the reset, before any new request was taken")
    stale = await env.read_reg("CNT_RSP_STALE")
    if stale < late:
        env.fail(f"CNT_RSP_STALE reads {stale}, but {late} responses from before the reset arrived after it")
    assert not monitor.errors, f"{len(monitor.errors)} port errors, first: {monitor.errors[0]}"
    env.check_errors()


@cocotb.test()
async def test_reset_one_cycle_with_credits_in_use(dut):
    """A one-cycle reset with slots and tokens held, returns waiting on R and B and responses in flight,
    then exactly 512 slots and 64 tokens again."""
    await reset_with_credits_in_use(dut, 1, SEED + 620)


@cocotb.test()
async def test_reset_several_cycles_with_credits_in_use(dut):
    """The same with a six-cycle reset."""
    await reset_with_credits_in_use(dut, 6, SEED + 625)


# Random traffic

RANDOM_REQUESTS = 6000


@cocotb.test()
async def test_random_mix_wraps_credits(dut):
    """64 B and 256 B reads, writes and local requests on 12 IDs with long R and B stalls, many times round
    every slot and token, then the full limits again."""
    env, credits = await start(dut, SEED + 630)
    backpressure = Backpressure(SEED + 631, busy=0.06, long=(100, 400), long_share=0.08)
    backpressure.attach(env.axi)
    ids = list(range(12))
    windows = list(FAST_WINDOWS) + [SLOW_WINDOW]
    rng = env.rng
    issued = 0
    while issued < RANDOM_REQUESTS and not env.errors:
        if env.axi.ar.count() < 4 and env.axi.aw.count() < 4:
            axi_id = rng.choice(ids)
            choice = rng.random()
            if choice < 0.35:
                credits.read(axi_id, rng.choice(windows), 1)
            elif choice < 0.6:
                credits.read(axi_id, rng.choice(windows), 4)
            elif choice < 0.72:
                credits.write(axi_id, rng.choice(windows), rng.randint(1, 4))
            else:
                credits.local(axi_id, write=rng.random() < 0.4, beats=rng.randint(1, 4),
                              unsupported=rng.random() < 0.3)
            issued += 1
        await RisingEdge(dut.clk)
    await env.wait_quiet(limit=60000)

    beats = len(credits.read_beats_back)
    local_count = len(credits.local_done)
    env.log.info("%d read beats returned (%d times the slots), %d local completions (%d times the tokens); "
                 "slot count peaked at %d and reached %d %d times, open local requests peaked at %d and "
                 "passed %d %d times; R and B low for %d cycles, longest %d",
                 beats, beats // READ_SLOTS, local_count, local_count // NUM_LOCAL_TOKENS, credits.slots_peak,
                 READ_SLOTS, credits.slots_full, credits.open_locals_peak, NUM_LOCAL_TOKENS,
                 credits.locals_over, backpressure.low_cycles, backpressure.longest)
    env.log.info("a local completion was shown with at most %d more local requests open than tokens",
                 credits.tokens_overshoot)
    if beats < 4 * READ_SLOTS or local_count < 4 * NUM_LOCAL_TOKENS:
        env.fail("the traffic did not go round the slots and tokens four times")
    if credits.slots_full < 3 or credits.locals_over < 3:
        env.fail(f"the limits were reached too rarely ({credits.slots_full} full slot counts, "
                 f"{credits.locals_over} times over the local tokens)")

    env.axi.set_ready(1.0, rng)
    await probe_read_slots(env, credits, "after random traffic")
    await probe_local_tokens(env, credits, "after random traffic")
    await env.finish_bridge()
