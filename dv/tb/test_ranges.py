"""Top-level tests of the requester build at the ends of the tag, token and header field ranges."""

import os
from dataclasses import replace

import cocotb
from cocotb.triggers import RisingEdge

from atl_backpressure import Backpressure
from atl_defs import BURST_FIXED, GEN_MOD, NUM_LOCAL_TOKENS, NUM_TAGS, ErrCode, MsgType, RspStatus
from atl_env import Env
from atl_link_model import Message
from atl_port_monitor import PortMonitor
from atl_remote_node import Behavior, RemoteNode
from atl_wire import WireHeader

SEED = int(os.environ.get("ATL_SEED", "1"))
HCMD_FORCE_FAIL = 0
EDGE_TAGS = (0, NUM_TAGS - 1)
RESERVED_ONES = (1 << 13) - 1

# TIMEBASE_DIV 64 makes T = 32 x 105 x 64 cycles, so nothing times out however
# long a test holds responses or R and B
LONG_TIMEBASE = 64

# The block holds 512 beats of read data for outstanding reads, so all 512
# tags can be outstanding only with mostly 64 B reads. The interface
# specification does not give this limit.
READ_BEATS = 512

# The interface specification does not give the number of local completions
# that can wait at once. We offer more than the NUM_LOCAL_TOKENS slots of the
# model's definitions, so every slot is in use while the rest wait at AXI.
LOCAL_WANTED = NUM_LOCAL_TOKENS
FAILED_WINDOW = 15
INVALID_WINDOW = 100


async def bring_up_long(env, windows=16, session=None):
    await env.bring_up(windows=windows, session=session)
    await env.set_timeouts(LONG_TIMEBASE, [105] * 4)
    await env.set_thresholds(15, 15)


def open_link(env):
    return [request for request in env.model.outstanding() if request.link]


def sent_count(env):
    return sum(1 for request in open_link(env) if request.send_cycle is not None)


def open_local(env):
    return sum(1 for request in env.model.outstanding() if not request.link)


async def settle(env, quiet=400, limit=20000):
    """Wait until the block has taken and sent nothing new for a while; returns the peak of open local requests."""
    peak = open_local(env)
    last = None
    still = 0
    for _ in range(limit):
        now = (env.axi.accepted, sent_count(env), env.axi.completed)
        still = still + 1 if now == last else 0
        last = now
        peak = max(peak, open_local(env))
        if still >= quiet or env.errors:
            return peak
        await RisingEdge(env.dut.clk)
    env.fail(f"traffic still moving after {limit} cycles")
    return peak


def issue_link(env, axi_id, write, beats, window=None, addr=None, prot=0):
    if addr is None:
        addr = env.address(env.rng.randrange(FAILED_WINDOW) if window is None else window, beats)
    if write:
        env.axi.write(axi_id, addr, beats - 1, prot=prot)
    else:
        env.axi.read(axi_id, addr, beats - 1, prot=prot)


def window_address(env, window, beats, shift):
    """An address in a window of 2**shift bytes, at its first or its last line one time in eight each."""
    base = env.model.cfg.aperture_base + (window << shift)
    pages = (1 << shift) // 4096
    choice = env.rng.random()
    if choice < 0.125:
        return base
    if choice < 0.25:
        return base + (pages - 1) * 4096 + (64 - beats) * 64
    return base + env.rng.randrange(pages) * 4096 + env.rng.randrange(64 - beats + 1) * 64


class LinkPlan:
    """Kinds and lengths of a batch of link requests whose reads fit the block's read data."""

    def __init__(self, env, count, write_share):
        rng = env.rng
        writes = [rng.random() < write_share for _ in range(count)]
        spare = READ_BEATS - writes.count(False)
        self.requests = []
        for write in writes:
            if write:
                self.requests.append((True, rng.randint(1, 4)))
            else:
                extra = min(spare, rng.choice((0, 0, 0, 1, 3)))
                spare -= extra
                self.requests.append((False, 1 + extra))
        self.requests.reverse()

    def next(self):
        return self.requests.pop()


def issue_local(env, axi_id, write, kind):
    """One request that the ingress completes without a link tag."""
    if kind == 0:
        # Map entry not valid
        addr = (INVALID_WINDOW << 30) + 0x100 * env.rng.randrange(16)
        write_args, read_args = {"addr": addr, "awlen": 1}, {"addr": addr, "arlen": 3}
    elif kind == 1:
        # Outside the aperture, window 1,024
        addr = (1024 << 30) + 0x80
        write_args, read_args = {"addr": addr, "awlen": 0}, {"addr": addr, "arlen": 2}
    elif kind == 2:
        addr = env.address(1, 2)
        write_args, read_args = {"addr": addr, "size": 5}, {"addr": addr, "arlen": 1, "burst": BURST_FIXED}
    else:
        addr = env.address(FAILED_WINDOW, 4)
        write_args, read_args = {"addr": addr, "awlen": 3}, {"addr": addr, "arlen": 0}
    if write:
        env.axi.write(axi_id, **write_args)
    else:
        env.axi.read(axi_id, **read_args)


def take_held(env):
    held = {}
    for messages in env.remote.held.values():
        for message in messages:
            held[message.header.tag] = message
    env.remote.held.clear()
    return held


def ends_first(tags, rng, ahead):
    """Tags 511 and 0 first, each after the link requests ahead of it on its ID."""
    first = []
    for edge in (NUM_TAGS - 1, 0):
        for tag in ahead[edge] + [edge]:
            if tag in tags and tag not in first:
                first.append(tag)
    middle = [tag for tag in tags if tag not in first]
    rng.shuffle(middle)
    return first + middle


def ends_last(tags, rng):
    middle = [tag for tag in tags if tag not in EDGE_TAGS]
    rng.shuffle(middle)
    return middle + [tag for tag in (0, NUM_TAGS - 1) if tag in tags]


async def release(env, held, order, backpressure, hold_cycles, split=None, gap=0):
    """Send the held responses in the given order of tags, one a cycle, with R and B held low for the first
    cycles, and a gap after the first split responses."""
    backpressure.hold = True
    start = env.cycle
    for index, tag in enumerate(order):
        env.remote.inject(held[tag], start + 2 + index + (gap if split is not None and index >= split else 0))
    await env.cycles(hold_cycles)
    backpressure.hold = False


def completion_positions(env, serials, start):
    """Where among the round's link completions the requests with these serial numbers finished."""
    done = [request.serial for request in env.model.history[start:] if request.link]
    return {serial: done.index(serial) for serial in serials if serial in done}


def tags_ahead(env, tag):
    """Tags of the link requests ahead of this tag's request in its ID's order."""
    request = env.model.tags[tag].request
    queue = env.model.order.get((request.write, request.axi_id), [])
    ahead = []
    for other in queue:
        if other is request:
            break
        if other.tag is not None:
            ahead.append(other.tag)
    return ahead


async def fail_window(env):
    dest = env.model.address_map[FAILED_WINDOW][1]
    assert await env.dest_command(dest, HCMD_FORCE_FAIL), "FORCE_FAIL refused"
    env.model.force_fail(dest, env.cycle)


async def check_all_tags_taken(env, what):
    sent = sent_count(env)
    tag_count = await env.read_reg("TAG_COUNT")
    free, held = tag_count & 0x3FF, (tag_count >> 16) & 0x3FF
    env.log.info("%s: %d link requests sent, TAG_COUNT %d free %d quarantined", what, sent, free, held)
    if sent != NUM_TAGS:
        env.fail(f"{what}: {sent} link requests outstanding, expected all {NUM_TAGS}")
    if free != 0 or held != 0:
        env.fail(f"{what}: TAG_COUNT shows {free} free and {held} quarantined with every tag outstanding")
    for tag in range(NUM_TAGS):
        if env.model.tags[tag].request is None:
            env.fail(f"{what}: tag {tag} never used")
            break


async def round_many_ids(env, backpressure, order_name, link_ids):
    """All tags outstanding on several IDs, local requests behind them and on an ID of their own."""
    rng = env.rng
    history_start = len(env.model.history)
    env.remote.default = Behavior(silent=True)
    lengths = LinkPlan(env, NUM_TAGS, 0.3)
    for index in range(NUM_TAGS):
        issue_link(env, rng.choice(link_ids), *lengths.next())
    await settle(env)
    await check_all_tags_taken(env, f"{order_name} round")

    # Local requests behind the requests that hold tags 0 and 511, on every
    # other ID in use, and on an ID with nothing ahead, then link requests that
    # must wait for a tag
    edges = [env.model.tags[tag].request for tag in EDGE_TAGS]
    plan = []
    for request in edges:
        plan += [(request.axi_id, request.write)] * 12
    plan += [(rng.choice(link_ids), rng.random() < 0.4) for _ in range(LOCAL_WANTED)]
    for index, (axi_id, write) in enumerate(plan):
        issue_local(env, axi_id, write, index % 4)
    for index in range(16):
        issue_local(env, 0x80, index % 2 == 1, index % 4)
    for index in range(8):
        issue_link(env, rng.choice(link_ids), index % 2 == 1, 1 + index % 4)
    peak = await settle(env)
    env.log.info("%s round: at most %d local requests open at once", order_name, peak)
    if peak < LOCAL_WANTED:
        env.fail(f"{order_name} round: only {peak} local requests open at once while every tag was outstanding")

    held = take_held(env)
    if len(held) != NUM_TAGS:
        env.fail(f"{order_name} round: {len(held)} responses held, expected one for every tag")
    env.remote.default = Behavior(latency=(20, 60))
    # R and B are held while the first responses arrive, and the tags that
    # should finish first or last are kept apart from the others by a gap
    if order_name == "ends first":
        ahead = {tag: tags_ahead(env, tag) for tag in EDGE_TAGS}
        order = ends_first(sorted(held), rng, ahead)
        split = len(set(ahead[0] + ahead[NUM_TAGS - 1] + list(EDGE_TAGS)))
    else:
        order = ends_last(sorted(held), rng)
        split = len(order) - 2
    await release(env, held, order, backpressure, 200, split, gap=800)
    await env.wait_quiet(limit=60000)

    positions = completion_positions(env, [request.serial for request in edges], history_start)
    round_links = sum(1 for request in env.model.history[history_start:] if request.link)
    env.log.info("%s round: tags 0 and 511 completed at places %s of %d link completions", order_name,
                 [positions.get(request.serial) for request in edges], round_links)


@cocotb.test()
async def test_all_tags_and_local_tokens_many_ids(dut):
    """512 link requests on 16 IDs held at a slow node with local requests waiting behind them, released
    with tags 511 and 0 first, then again with them last; long R and B stalls throughout."""
    env = Env(dut, seed=SEED + 500)
    env.bridge = False
    PortMonitor(env)
    await bring_up_long(env, session=15)
    await fail_window(env)
    backpressure = Backpressure(SEED + 501)
    backpressure.attach(env.axi)
    link_ids = [0x00, 0xFF] + list(range(1, 15))
    await round_many_ids(env, backpressure, "ends first", link_ids)
    await round_many_ids(env, backpressure, "ends last", link_ids)
    env.log.info("R and B low for %d cycles in all, longest stretch %d", backpressure.low_cycles,
                 backpressure.longest)
    await env.finish()


async def round_one_id(env, backpressure, axi_id, order_name):
    """Every tag and every local slot on one ID, interleaved, then more of both waiting at AXI."""
    rng = env.rng
    env.remote.default = Behavior(silent=True)
    links = locals_issued = 0
    lengths = LinkPlan(env, NUM_TAGS, 0.25)
    while links < NUM_TAGS or locals_issued < LOCAL_WANTED:
        if locals_issued < LOCAL_WANTED and (links >= NUM_TAGS or (links + locals_issued) % 9 == 8):
            issue_local(env, axi_id, rng.random() < 0.25, locals_issued % 4)
            locals_issued += 1
        else:
            issue_link(env, axi_id, *lengths.next())
            links += 1
    await settle(env)
    await check_all_tags_taken(env, f"one id {order_name}")

    for index in range(32):
        issue_local(env, axi_id, index % 3 == 0, index % 4)
    for index in range(6):
        issue_link(env, axi_id, index % 2 == 0, 4)
    peak = await settle(env)
    env.log.info("one id %s: at most %d local requests open at once", order_name, peak)
    if peak < LOCAL_WANTED:
        env.fail(f"one id {order_name}: only {peak} local requests open at once")

    held = take_held(env)
    if len(held) != NUM_TAGS:
        env.fail(f"one id {order_name}: {len(held)} responses held, expected {NUM_TAGS}")
    env.remote.default = Behavior(latency=(20, 60))
    if order_name == "descending":
        await release(env, held, sorted(held, reverse=True), backpressure, 1500)
    else:
        await release(env, held, ends_last(sorted(held), rng), backpressure, 200, NUM_TAGS - 2, gap=800)
    await env.wait_quiet(limit=60000)


@cocotb.test()
async def test_all_tags_and_local_tokens_one_id(dut):
    """512 link requests and 64 local ones interleaved on one ID, answered from tag 511 down to tag 0,
    then again with tags 0 and 511 answered last; long R and B stalls throughout."""
    env = Env(dut, seed=SEED + 510)
    env.bridge = False
    PortMonitor(env)
    await bring_up_long(env, session=0)
    await fail_window(env)
    backpressure = Backpressure(SEED + 511)
    backpressure.attach(env.axi)
    await round_one_id(env, backpressure, 0x00, "descending")
    await round_one_id(env, backpressure, 0xFF, "ends last")
    env.log.info("R and B low for %d cycles in all, longest stretch %d", backpressure.low_cycles,
                 backpressure.longest)
    await env.finish()


class EdgeRemote(RemoteNode):
    """Remote nodes whose answers to tags 0 and 511 take every status, set every reserved bit, and come with
    stale copies under every other generation and a duplicate after them."""

    def __init__(self, env, rng):
        super().__init__(env, rng)
        self.current = None
        self.stale_sent = 0
        self.duplicates_sent = 0
        self.extra_share = 0.05

    def on_request(self, message, cycle):
        self.current = message.header
        super().on_request(message, cycle)
        self.current = None

    def behavior_of(self, dest):
        behavior = super().behavior_of(dest)
        header = self.current
        if header is not None and header.tag in EDGE_TAGS:
            status = RspStatus((header.gen + EDGE_TAGS.index(header.tag)) % 4)
            return replace(behavior, status=status)
        return behavior

    def post(self, dest, response, cycle, behavior):
        header = response.header
        if response.note != "genuine":
            super().post(dest, response, cycle, behavior)
            return
        edge = header.tag in EDGE_TAGS
        if not edge and self.rng.random() >= self.extra_share:
            super().post(dest, response, cycle, behavior)
            return

        if edge:
            wrong = [(header.gen + step) % GEN_MOD for step in range(1, GEN_MOD)]
        else:
            wrong = [(header.gen - 1) % GEN_MOD, (header.gen + 1) % GEN_MOD]
        copies = [header.with_fields(gen=gen) for gen in wrong]
        copies.append(header.with_fields(session=header.session ^ 0xF))
        before, after = copies[: len(copies) // 2], copies[len(copies) // 2:]
        for copy in before:
            self.post_copy(dest, copy, len(response.beats), cycle, behavior, "stale")
        wire = WireHeader(**{name: getattr(header, name) for name in header.__dataclass_fields__},
                          reserved=RESERVED_ONES if edge else 0)
        super().post(dest, Message(wire, response.beats, 1, note="genuine"), cycle, behavior)
        for copy in after:
            self.post_copy(dest, copy, len(response.beats), cycle, behavior, "stale")
        self.post_copy(dest, header, len(response.beats), cycle, behavior, "duplicate")

    def post_copy(self, dest, header, beats, cycle, behavior, note):
        if note == "stale":
            self.stale_sent += 1
        else:
            self.duplicates_sent += 1
        super().post(dest, Message(header, self.poison(beats), 1, note=note), cycle, behavior)


async def edge_responses(env, backpressure, count, dests, shift=30, every_generation=False):
    """Reads and writes through the given windows and destinations until count requests have gone, most of
    them 64 B reads, on 32 IDs in all four classes and with every prot value. With every_generation, it goes
    on until tags 0 and 511 have each been sent under every generation, because a tag that some stall holds
    longer than the others is handed out fewer times."""
    await env.write_reg("WINDOW_SHIFT", shift)
    env.model.cfg.window_shift = shift
    for window, dest in dests.items():
        await env.set_map(window, True, dest)
    for axi_id in range(32):
        await env.set_class(axi_id, axi_id % 4)
    seen = {tag: set() for tag in EDGE_TAGS}
    codes = {tag: set() for tag in EDGE_TAGS}

    def on_transmit(message, cycle):
        if message.header.tag in EDGE_TAGS and message.header.mtype in (MsgType.RD_REQ, MsgType.WR_REQ):
            seen[message.header.tag].add(message.header.gen)

    env.link.tx_listeners.append(on_transmit)
    history_start = len(env.model.history)
    copies_start = env.remote.stale_sent + env.remote.duplicates_sent
    issued = 0
    while not env.errors:
        covered = not every_generation or all(len(gens) == GEN_MOD for gens in seen.values())
        if (issued >= count and covered) or issued >= 2 * count:
            break
        if env.axi.ar.count() < 8 and env.axi.aw.count() < 4:
            share = env.rng.random()
            beats = 1 if share < 0.8 else env.rng.randint(2, 4)
            addr = window_address(env, env.rng.choice(list(dests)), beats, shift)
            issue_link(env, env.rng.randrange(32), share > 0.9, beats, addr=addr, prot=env.rng.randrange(8))
            issued += 1
        else:
            await RisingEdge(env.dut.clk)
    await env.wait_quiet(limit=60000)
    env.link.tx_listeners.remove(on_transmit)
    for request in env.model.history[history_start:]:
        if request.tag in EDGE_TAGS:
            codes[request.tag].add(request.code)

    # Every copy is stale or a duplicate and every genuine answer is claimed,
    # so the counters must add up exactly
    for _ in range(20000):
        if env.remote.idle() and env.link.rx_idle():
            break
        await RisingEdge(env.dut.clk)
    await env.cycles(20)
    counts = {name: await env.read_reg(f"CNT_RSP_{name.upper()}")
              for name in ("claimed", "late", "stale", "duplicate", "malformed")}
    copies = env.remote.stale_sent + env.remote.duplicates_sent - copies_start
    links = sum(1 for request in env.model.history[history_start:] if request.link)
    env.log.info("counters %s after %d link requests and %d copies", counts, links, copies)
    if counts["stale"] + counts["duplicate"] != copies:
        env.fail(f"CNT_RSP_STALE {counts['stale']} and CNT_RSP_DUPLICATE {counts['duplicate']} add up to "
                 f"{counts['stale'] + counts['duplicate']}, expected the {copies} copies sent")
    if counts["claimed"] != links or counts["late"] or counts["malformed"]:
        env.fail(f"CNT_RSP_CLAIMED {counts['claimed']} for {links} link requests, CNT_RSP_LATE {counts['late']}, "
                 f"CNT_RSP_MALFORMED {counts['malformed']}, expected 0 for both")
    return seen, codes


@cocotb.test()
async def test_response_header_extremes(dut):
    """Responses to tags 0 and 511 under every generation and status, with reserved bits set, and stale and
    duplicate copies around them, from destinations 0 and 1,022 to node 1,023, then from 1,023 to node 0."""
    env = Env(dut, seed=SEED + 520)
    env.bridge = False
    env.remote = EdgeRemote(env, env.rng)
    PortMonitor(env)
    backpressure = Backpressure(SEED + 521, busy=0.05, long=(100, 400), long_share=0.02)
    backpressure.attach(env.axi)

    # Node 1,023: every generation of both edge tags
    env.src_node = 0x3FF
    await bring_up_long(env, windows=0, session=15)
    env.remote.default = Behavior(latency=(10, 60))
    seen, codes = await edge_responses(env, backpressure, 17 * NUM_TAGS, {0: 0x000, 1: 0x3FE, 2: 0x001, 3: 0x200},
                                       every_generation=True)
    expected_codes = {ErrCode.NONE, ErrCode.REMOTE_SLVERR, ErrCode.REMOTE_DECERR, ErrCode.REMOTE_TIMEOUT}
    for tag in EDGE_TAGS:
        missing = sorted(set(range(GEN_MOD)) - seen[tag])
        if missing:
            env.fail(f"tag {tag} was never sent with generations {missing}")
        if codes[tag] != expected_codes:
            env.fail(f"tag {tag} completed with codes {sorted(codes[tag])}, expected each of "
                     f"{sorted(int(code) for code in expected_codes)}")
    env.log.info("node 0x3ff: %d stale and %d duplicate copies sent", env.remote.stale_sent,
                 env.remote.duplicates_sent)
    await env.finish()

    # Node 0, with the largest destination, and windows of 2**54 bytes, so
    # the message address takes 54 bits and window 1,023 ends at 2**64
    env.src_node = 0x000
    await bring_up_long(env, windows=0, session=0)
    env.remote.default = Behavior(latency=(10, 60))
    await edge_responses(env, backpressure, 2 * NUM_TAGS + 64, {0: 0x3FF, 1: 0x001, 2: 0x155, 1023: 0x2AA}, 54)
    env.log.info("node 0x000: %d stale and %d duplicate copies sent in both parts", env.remote.stale_sent,
                 env.remote.duplicates_sent)
    await env.finish()
