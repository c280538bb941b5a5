"""Top-level tests of the completer with inbound header fields at the ends of their ranges."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from atl_backpressure import Backpressure
from atl_bridge_env import BridgeEnv, Inbound
from atl_defs import BEAT_BYTES, GEN_MOD, NUM_TAGS, RX_DEPTH, MsgType, RspStatus
from atl_link_model import Message
from atl_port_monitor import PortMonitor
from atl_remote_node import FULL_STROBE, Behavior
from atl_wire import WireHeader, differences, wire_word

SEED = int(os.environ.get("ATL_SEED", "1"))
EDGE_TAGS = (0, NUM_TAGS - 1)
RESERVED_ONES = (1 << 13) - 1
LOCAL_EPOCH = 16

# The top line of a 64-bit address once LOCAL_BASE (0x2_0000_0000) is added,
# so a 256 B request ends exactly at 2**64
TOP_OFFSET = (1 << 64) - 0x2_0000_0000 - 4 * BEAT_BYTES

# Local memory outcome of a pair of requests, in the order of the status field
OUTCOMES = (("okay",), ("slverr",), ("decerr",), ("late",))

AXI_OKAY, AXI_SLVERR, AXI_DECERR = 0, 2, 3
AXI_STATUS = {AXI_SLVERR: RspStatus.SLVERR, AXI_DECERR: RspStatus.DECERR}

RESPONSE_TYPE = {MsgType.RD_REQ: MsgType.RD_RSP, MsgType.WR_REQ: MsgType.WR_RSP,
                 MsgType.DRAIN_MARKER: MsgType.DRAIN_ANSWER}


class WireChecker:
    """Compares every completer message on the link, word for word, with the header that the interface
    specification gives for the answer to its request."""

    def __init__(self, env):
        self.env = env
        self.checked = 0
        self.timeouts = []
        self.fields = {"type": set(), "tag": set(), "gen": set(), "session": set(), "src": set(), "dst": set(),
                       "class": set(), "len": set(), "status": set(), "marker": set()}
        env.link.completer_listeners.insert(0, self.on_message)

    def on_message(self, message, cycle):
        header = message.header
        request = self.env.far.open.get((header.dst, header.tag))
        if request is None or message.raw_header is None:
            # The far node's own check reports an answer to nothing
            return
        marker = request.mtype == MsgType.DRAIN_MARKER
        status = request.status
        if request.allowed_status and header.status in request.allowed_status:
            status = header.status
        expected = wire_word(type=RESPONSE_TYPE[request.mtype], tag=request.tag, gen=request.gen,
                             session=request.session, src=self.env.src_node, dst=request.src,
                             **{"class": request.tclass}, len=0 if marker else request.beats - 1,
                             status=0 if marker else status, marker=request.marker if marker else 0,
                             prot=0, reserved=0, addr=0)

        # The specification gives no prot in a response, no marker outside a drain answer and no status in
        # a drain answer, so those fields are left out
        ignore = {"prot"} | ({"status"} if marker else {"marker"})
        problems = differences(message.raw_header, expected, ignore)
        if problems:
            self.env.fail(f"completer answer to source {request.src:#x} tag {request.tag} gen {request.gen} "
                          f"at cycle {cycle}: " + "; ".join(problems))
        self.checked += 1
        if not marker and header.status == RspStatus.TIMEOUT:
            self.timeouts.append((request, cycle))
        for name, value in (("type", RESPONSE_TYPE[request.mtype]), ("tag", request.tag), ("gen", request.gen),
                            ("session", request.session), ("src", self.env.src_node), ("dst", request.src),
                            ("class", request.tclass), ("len", 0 if marker else request.beats - 1),
                            ("status", header.status), ("marker", request.marker)):
            self.fields[name].add(int(value))


def post(env, request, reserved=0):
    """An inbound request as the far node would send it, with the header packed from the specification."""
    far = env.far
    request.dst = env.src_node
    request.post_cycle = env.cycle
    far.open[(request.src, request.tag)] = request
    far.sent += 1
    header = request.header()
    wire = WireHeader(**{name: getattr(header, name) for name in header.__dataclass_fields__}, reserved=reserved)
    beats = list(zip(request.wdata, request.wstrb)) if request.mtype == MsgType.WR_REQ else []
    message = Message(wire, beats, 0)
    message.note = "inbound"
    message.request = request
    env.link.send(message)
    return request


async def stream(env, src, tag, lane, late_posts):
    """Every generation of one source and tag: pairs of a write and its read-back, with drain markers between."""
    rng = env.rng
    gen = 0
    session_step = 1 + 2 * lane
    base = (0x100000 * (lane + 1)) if lane else TOP_OFFSET - 7 * 4 * BEAT_BYTES
    for pair in range(8):
        outcome = OUTCOMES[(pair + lane) % 4]
        beats = (1, 4)[(pair + lane // 2) % 2]
        addr = base + pair * 4 * BEAT_BYTES
        env.far.plan[addr] = outcome
        for write in (True, False):
            request = Inbound(src, tag, gen, (gen * session_step + lane) % 16,
                              MsgType.WR_REQ if write else MsgType.RD_REQ, addr, beats,
                              tclass=(gen + lane) % 4, prot=(gen + lane) % 8)
            if write:
                request.wdata = [rng.getrandbits(512) for _ in range(beats)]
                request.wstrb = [FULL_STROBE if index % 2 == 0 else rng.getrandbits(64) for index in range(beats)]

            # Local memory keeps AXI order per ID and channel, so a request queued behind a late answer on its
            # master ID can time out as well
            channel = (src & 0xFF, write)
            if env.cycle - late_posts.get(channel, -env.local.late_delay - 200) < env.local.late_delay + 200:
                request.allowed_status = frozenset({OUTCOMES.index(outcome), RspStatus.TIMEOUT})
            if outcome == ("late",):
                late_posts[channel] = env.cycle
            post(env, request, RESERVED_ONES if gen % 3 == 0 else 0)
            gen = (gen + 1) % GEN_MOD
            await answered(env, request)
        if pair % 2 == 1:
            marker = Inbound(src, tag, gen, (gen + lane) % 16, MsgType.DRAIN_MARKER,
                             tclass=(gen + 2 * lane) % 4, marker=(pair // 2 + lane) % 4)
            post(env, marker, RESERVED_ONES if pair == 3 else 0)
            gen = (gen + 1) % GEN_MOD
            await answered(env, marker)


async def answered(env, request, limit=20000):
    for _ in range(limit):
        if request.answered_cycle is not None or env.errors:
            return
        await RisingEdge(env.dut.clk)
    env.fail(f"source {request.src:#x} tag {request.tag} gen {request.gen} not answered in {limit} cycles")


async def burst(env, sources, count):
    """Many inbound requests at once, on tags from both ends of the range, so the completer's slots and
    answer queue fill while two sources share each master ID."""
    rng = env.rng
    tags = [tag for pair in zip(range(NUM_TAGS // 2), reversed(range(NUM_TAGS // 2, NUM_TAGS))) for tag in pair]
    requests = []
    for index in range(count):
        src = sources[index % len(sources)]
        addr = 0x1000000 + index * 4 * BEAT_BYTES
        outcome = rng.choice(OUTCOMES[:3])
        env.far.plan[addr] = outcome
        write = rng.random() < 0.5
        beats = rng.randint(1, 4)
        request = Inbound(src, tags[index // len(sources)], rng.randrange(GEN_MOD), rng.randrange(16),
                          MsgType.WR_REQ if write else MsgType.RD_REQ, addr, beats, tclass=rng.randrange(4),
                          prot=rng.randrange(8))
        if write:
            request.wdata = [rng.getrandbits(512) for _ in range(beats)]
            request.wstrb = [FULL_STROBE if rng.random() < 0.7 else rng.getrandbits(64) for _ in range(beats)]
        elif beats > 1 and rng.random() < 0.3:
            # Errors on some beats of an otherwise OKAY burst. The interface specification does not say which
            # status wins, but local memory returned an error, so OKAY is wrong.
            resps = [AXI_OKAY] * beats
            for bad in rng.sample(range(beats), rng.randint(1, 2)):
                resps[bad] = rng.choice((AXI_SLVERR, AXI_DECERR))
            env.far.plan[addr] = ("beats", resps)
            request.allowed_status = frozenset(AXI_STATUS[resp] for resp in resps if resp != AXI_OKAY)
        requests.append(post(env, request, rng.choice((0, RESERVED_ONES))))
    for request in requests:
        await answered(env, request)
    partial = sum(1 for request in requests if env.far.plan[request.addr][0] == "beats")
    env.log.info("burst of %d inbound requests answered, %d reads with errors on some beats", count, partial)
    if partial < 10:
        env.fail(f"only {partial} reads with errors on some beats in the burst")


def other_types(env, src):
    """VC 0 messages of every type that is not a request or a marker, which the completer takes and drops."""
    for index, mtype in enumerate((3, MsgType.RD_RSP, MsgType.WR_RSP, MsgType.DRAIN_ANSWER, 7)):
        header = WireHeader(mtype=mtype, tag=EDGE_TAGS[index % 2], gen=index, session=index, src=src,
                            dst=env.src_node, reserved=RESERVED_ONES if index % 2 else 0)
        message = Message(header, [(env.rng.getrandbits(512), FULL_STROBE)], 0, note="other type")
        env.link.send(message)


async def phase(env, checker, src_node, sources, session):
    env.src_node = src_node
    await env.bring_up(windows=4, session=session, local_epoch=LOCAL_EPOCH)
    for window in range(4):
        env.remote.behavior[env.model.address_map[window][1]] = Behavior(latency=(20, 80))
    # Late answers come after the latest local timeout the specification allows (33 epochs and a sweep), so
    # the completer must always answer them with status 3
    period = env.local_timeout()
    env.local.late_delay = period + period // 32 + 256 + 200

    timeouts_start = len(checker.timeouts)
    late_posts = {}
    streams = [cocotb.start_soon(stream(env, src, tag, 2 * index + side, late_posts))
               for index, src in enumerate(sources) for side, tag in enumerate(EDGE_TAGS)]
    other_types(env, sources[0])

    # Requester traffic beside the completer, so answers share the TX data lane with writes
    issued = 0
    while not all(task.done() for task in streams) and not env.errors:
        if issued < 300 and env.rng.random() < 0.2 and env.axi.ar.count() < 4 and env.axi.aw.count() < 4:
            env.random_request(list(range(8)), list(range(4)))
            issued += 1
        await RisingEdge(env.dut.clk)
    for task in streams:
        if not task.done():
            task.cancel()
    await env.wait_far_quiet(limit=4 * period)
    await burst(env, sources, 160)
    await env.wait_far_quiet(limit=4 * period)

    # Local timeout window of the interface specification's Completer section, 32E to 33E + 263 cycles
    # from the last beat of the request to the answer at the TX port
    late = checker.timeouts[timeouts_start:]
    for request, cycle in late:
        waited = cycle - request.arrival_cycle - (request.beats - 1 if request.mtype == MsgType.WR_REQ else 0)
        latest = period + period // 32 + 263
        if not period <= waited <= latest:
            env.fail(f"local timeout of source {request.src:#x} tag {request.tag} answered after {waited} cycles, "
                     f"expected {period} to {latest}")
    for _ in range(4 * period):
        if env.local.idle() or env.errors:
            break
        await RisingEdge(env.dut.clk)
    await env.cycles(50)
    await env.finish_bridge(local_counters={"CNT_CPL_LOCAL_TIMEOUT": len(late), "CNT_CPL_LATE_DROPPED": len(late)})

    # Every RX beat, dropped types included, has its credit back
    if env.link.rx_credits != [RX_DEPTH[0], RX_DEPTH[1]]:
        env.fail(f"link holds {env.link.rx_credits} RX credits when idle, expected the receive depths "
                 f"{[RX_DEPTH[0], RX_DEPTH[1]]}")
    env.check_errors()
    return late


@cocotb.test()
async def test_completer_header_extremes(dut):
    """Inbound requests on tags 0 and 511 from nodes 0, 255, 256 and 1,023 (two pairs that share an AXI ID)
    with every generation, session, class, marker and prot, 64 B and 256 B, read and write, up to the top
    of the address space, answered OKAY, SLVERR, DECERR and by local timeout; every answer is checked
    field by field, and this node is 0 and then 1,023."""
    env = BridgeEnv(dut, seed=SEED + 530, tx_depth=(6, 4), memory="hand", read_latency=(5, 40), write_latency=(5, 40),
                    local_ready=0.7)
    env.link.rx_listeners = [lambda message, cycle: None if message.note == "other type"
                             else env.on_link_receive(message, cycle)]
    env.local.gaps = 0.2
    PortMonitor(env)
    checker = WireChecker(env)
    Backpressure(SEED + 531).attach(env.axi)

    late = await phase(env, checker, 0x000, (0x3FF, 0x0FF, 0x100, 0x001), session=15)
    late += await phase(env, checker, 0x3FF, (0x000, 0x0FF, 0x100, 0x3FE), session=0)

    fields = checker.fields
    env.log.info("%d completer answers checked word for word, %d by local timeout", checker.checked, len(late))
    wanted = {"gen": set(range(GEN_MOD)), "session": set(range(16)), "class": set(range(4)),
              "len": {0, 3}, "status": set(range(4)), "marker": set(range(4)), "tag": set(EDGE_TAGS),
              "src": {0x000, 0x3FF}, "dst": {0x000, 0x3FF, 0x0FF, 0x100},
              "type": {MsgType.RD_RSP, MsgType.WR_RSP, MsgType.DRAIN_ANSWER}}
    for name, values in wanted.items():
        missing = sorted(values - fields[name])
        assert not missing, f"no completer answer had {name} {missing}"
    expected = 2 * (8 * 20 + 160)
    assert checker.checked == expected, f"{checker.checked} answers checked, expected {expected}"
