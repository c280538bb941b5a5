"""Unit tests of atl_completer with an AXI RAM as local memory."""
import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

MSG_RD_REQ, MSG_WR_REQ, MSG_DRAIN_MARKER = 0, 1, 2
MSG_RD_RSP, MSG_WR_RSP, MSG_DRAIN_ANSWER = 4, 5, 6
RSP_OKAY, RSP_TIMEOUT = 0, 3
SRC_NODE = 0x2A5
LOCAL_BASE = 0x40000
READ_REGION = 0x0
WRITE_REGION = 0x20000
FULL_BE = (1 << 64) - 1

FIELDS = {  # name: (low bit, width)
    "mtype": (0, 3), "tag": (3, 9), "gen": (12, 4), "session": (16, 4), "src": (20, 10),
    "dst": (30, 10), "tclass": (40, 2), "len": (42, 2), "status": (44, 2),
    "marker": (46, 2), "prot": (48, 3), "addr": (64, 64),
}


def make_hdr(**fields):
    value = 0
    for name, field in fields.items():
        low, width = FIELDS[name]
        value |= (field & ((1 << width) - 1)) << low
    return value


def field(hdr, name):
    low, width = FIELDS[name]
    return (hdr >> low) & ((1 << width) - 1)


class Request:
    def __init__(self, kind, src, tag, length=0, addr=0, data=None, marker=0):
        self.kind, self.src, self.tag, self.len, self.addr = kind, src, tag, length, addr
        self.gen = random.randrange(16)
        self.session = random.randrange(16)
        self.tclass = random.randrange(4)
        self.prot = random.randrange(8)
        self.marker = marker
        self.data = data or []

    def beats(self):
        hdr = make_hdr(mtype=self.kind, tag=self.tag, gen=self.gen, session=self.session,
                       src=self.src, dst=SRC_NODE, tclass=self.tclass, len=self.len,
                       marker=self.marker, prot=self.prot, addr=self.addr)
        if self.kind != MSG_WR_REQ:
            return [(hdr, 0, 0)]
        return [(hdr, word, FULL_BE) for word in self.data]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=1 << 20)
        self.responses = []     # (cycle, beats)
        self.accepted = []      # (cycle, request)
        self.cycle = 0
        self.ready_rate = 1.0
        self.late_drops = 0
        self.timeouts = 0
        self.queue = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.local_base.value = LOCAL_BASE
        dut.local_epoch_ticks.value = 16
        dut.src_node.value = SRC_NODE
        dut.tick.value = 0
        dut.lp_block.value = 0
        dut.inb_valid.value = 0
        dut.cpl_ready.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.driver())

    async def monitor(self):
        dut = self.dut
        partial = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            dut.cpl_ready.value = int(random.random() < self.ready_rate)
            await ReadOnly()
            self.late_drops += int(dut.cpl_late_dropped.value)
            self.timeouts += int(dut.cpl_local_timeout.value)
            if dut.cpl_valid.value == 1 and dut.cpl_ready.value == 1:
                beat = (int(dut.cpl_hdr.value), int(dut.cpl_data.value), int(dut.cpl_be.value))
                if dut.cpl_sop.value == 1:
                    assert partial is None
                    partial = [int(dut.cpl_beats_m1.value), beat]
                else:
                    partial.append(beat)
                if dut.cpl_eop.value == 1:
                    assert len(partial) - 1 == partial[0] + 1, "beat count differs from beats_m1"
                    self.responses.append((self.cycle, partial[1:]))
                    partial = None

    async def driver(self):
        dut = self.dut
        taken = False
        current = None
        while True:
            await RisingEdge(dut.clk)
            if taken:
                current[1].pop(0)
                if not current[1]:
                    self.accepted.append((self.cycle, current[0]))
                    current = None
            if current is None and self.queue:
                request = self.queue.pop(0)
                current = (request, request.beats())
            if current is None:
                dut.inb_valid.value = 0
                taken = False
                continue
            hdr, data, be = current[1][0]
            first = len(current[1]) == len(current[0].beats())
            dut.inb_valid.value = 1
            dut.inb_sop.value = int(first)
            dut.inb_eop.value = int(len(current[1]) == 1)
            dut.inb_beats_m1.value = len(current[0].beats()) - 1
            dut.inb_hdr.value = hdr
            dut.inb_data.value = data
            dut.inb_be.value = be
            await ReadOnly()
            taken = dut.inb_ready.value == 1

    def send(self, request):
        self.queue.append(request)

    async def wait_idle(self, limit=20000):
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not self.queue and dut.inb_valid.value == 0 and dut.completer_busy.value == 0:
                return
        raise AssertionError("completer did not go idle")


def read_request(bench, src, tag, length=None):
    length = random.randrange(4) if length is None else length
    addr = READ_REGION + random.randrange(0, 0x10000 // 256) * 256
    return Request(MSG_RD_REQ, src, tag, length, addr)


WRITE_PLACES = itertools.count()


def write_request(bench, src, tag, length=None):
    length = random.randrange(4) if length is None else length
    addr = WRITE_REGION + (next(WRITE_PLACES) % 2048) * 256
    data = [random.getrandbits(512) for _ in range(length + 1)]
    return Request(MSG_WR_REQ, src, tag, length, addr, data)


def fill_reads(bench):
    bench.ram.write(LOCAL_BASE + READ_REGION, bytes(random.getrandbits(8) for _ in range(0x10000)))


def expected_read_words(bench, request):
    raw = bench.ram.read(LOCAL_BASE + request.addr, 64 * (request.len + 1))
    return [int.from_bytes(raw[64 * n:64 * (n + 1)], "little") for n in range(request.len + 1)]


def check_response(bench, request, beats, status=RSP_OKAY, read_words=None):
    hdr = beats[0][0]
    kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
    assert field(hdr, "mtype") == kind
    for name, value in (("tag", request.tag), ("gen", request.gen),
                        ("session", request.session), ("tclass", request.tclass),
                        ("len", request.len), ("dst", request.src), ("src", SRC_NODE),
                        ("status", status)):
        assert field(hdr, name) == value, f"{name} {field(hdr, name)} != {value}"
    if kind == MSG_RD_RSP and status == RSP_OKAY:
        assert len(beats) == request.len + 1
        assert [data for _, data, _ in beats] == read_words, "read data differs"
        assert all(be == FULL_BE for _, _, be in beats)
    else:
        assert len(beats) == 1 and beats[0][2] == 0


def index_responses(bench):
    table = {}
    for cycle, beats in bench.responses:
        hdr = beats[0][0]
        key = (field(hdr, "mtype"), field(hdr, "dst"), field(hdr, "tag"))
        assert key not in table, f"second response for {key}"
        table[key] = (cycle, beats)
    return table


def random_pause(probability):
    while True:
        yield random.random() < probability


@cocotb.test()
async def test_mixed_traffic(dut):
    """Reads and writes from several sources, two sharing an AXI ID, with stalls."""
    bench = Bench(dut)
    await bench.start()
    fill_reads(bench)
    bench.ready_rate = 0.7
    bench.ram.read_if.r_channel.set_pause_generator(random_pause(0.3))
    bench.ram.write_if.b_channel.set_pause_generator(random_pause(0.3))
    bench.ram.read_if.ar_channel.set_pause_generator(random_pause(0.2))
    sources = [1, 2, 3, 5, 261, 700, 1023, 40]
    requests = []
    for tag in range(40):
        for src in sources:
            request = read_request(bench, src, tag) if random.random() < 0.6 else \
                write_request(bench, src, tag)
            requests.append(request)
    random.shuffle(requests)
    expected_reads = {id(r): expected_read_words(bench, r) for r in requests
                      if r.kind == MSG_RD_REQ}
    for request in requests:
        bench.send(request)
    await bench.wait_idle()
    table = index_responses(bench)
    assert len(table) == len(requests)
    for request in requests:
        kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
        _, beats = table[(kind, request.src, request.tag)]
        check_response(bench, request, beats, read_words=expected_reads.get(id(request)))
        if request.kind == MSG_WR_REQ:
            raw = bench.ram.read(LOCAL_BASE + request.addr, 64 * (request.len + 1))
            words = [int.from_bytes(raw[64 * n:64 * (n + 1)], "little")
                     for n in range(request.len + 1)]
            assert words == request.data, "write data not in memory"


@cocotb.test()
async def test_writes_overtake_reads(dut):
    """One source: B responses come back while its earlier reads wait for R."""
    bench = Bench(dut)
    await bench.start()
    fill_reads(bench)
    bench.ram.read_if.r_channel.pause = True
    # Local memory takes only a few reads while R is held, so the first
    # phase keeps to two reads ahead of the writes
    held = [read_request(bench, 9, 0), read_request(bench, 9, 1)]
    writes = [write_request(bench, 9, tag) for tag in range(2, 8)]
    mixed = [(read_request if tag % 2 else write_request)(bench, 9, tag) for tag in range(8, 30)]
    requests = held + writes + mixed
    expected_reads = {id(r): expected_read_words(bench, r) for r in requests
                      if r.kind == MSG_RD_REQ}
    for request in held + writes:
        bench.send(request)
    for _ in range(200):
        await RisingEdge(dut.clk)
    table = index_responses(bench)
    assert sorted(table) == sorted((MSG_WR_RSP, 9, w.tag) for w in writes), \
        "writes did not complete ahead of the reads"
    for request in mixed:
        bench.send(request)
    bench.ram.read_if.r_channel.set_pause_generator(random_pause(0.5))
    await bench.wait_idle()
    table = index_responses(bench)
    assert len(table) == len(requests)
    for request in requests:
        kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
        check_response(bench, request, table[(kind, 9, request.tag)][1],
                       read_words=expected_reads.get(id(request)))


@cocotb.test()
async def test_drain_marker(dut):
    """A marker is answered after every earlier request of its source has responded."""
    bench = Bench(dut)
    await bench.start()
    fill_reads(bench)
    bench.ram.read_if.r_channel.pause = True
    before = [read_request(bench, 12, tag) for tag in range(2)] + \
        [write_request(bench, 12, tag) for tag in range(2, 6)]
    others = [write_request(bench, 13, tag) for tag in range(2)]
    marker = Request(MSG_DRAIN_MARKER, 12, 300, marker=2)
    after = [write_request(bench, 12, tag) for tag in range(20, 23)]
    idle_marker = Request(MSG_DRAIN_MARKER, 77, 301, marker=1)
    for request in before + others + [marker] + after + [idle_marker]:
        bench.send(request)
    for _ in range(200):
        await RisingEdge(dut.clk)
    answers = [(cycle, beats) for cycle, beats in bench.responses
               if field(beats[0][0], "mtype") == MSG_DRAIN_ANSWER]
    assert len(answers) == 1 and field(answers[0][1][0][0], "dst") == 77, \
        "only the marker with nothing outstanding may be answered"
    bench.ram.read_if.r_channel.set_pause_generator(random_pause(0.5))
    await bench.wait_idle()
    order = [(field(beats[0][0], "mtype"), field(beats[0][0], "dst"), field(beats[0][0], "tag"))
             for _, beats in bench.responses]
    answer_index = next(i for i, key in enumerate(order)
                        if key[0] == MSG_DRAIN_ANSWER and key[1] == 12)
    for request in before:
        kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
        assert order.index((kind, 12, request.tag)) < answer_index, "answer overtook a response"
    hdr = bench.responses[answer_index][1][0][0]
    assert field(hdr, "marker") == 2 and field(hdr, "session") == marker.session
    assert field(hdr, "src") == SRC_NODE
    assert len(bench.responses) == len(before) + len(others) + len(after) + 2


@cocotb.test()
async def test_local_timeout(dut):
    """Requests that local memory holds get RSP_TIMEOUT; their late responses are dropped."""
    bench = Bench(dut)
    await bench.start()
    fill_reads(bench)
    epoch = 16
    dut.local_epoch_ticks.value = epoch
    dut.tick.value = 1
    bench.ram.read_if.r_channel.pause = True
    bench.ram.write_if.b_channel.pause = True
    # Few enough that local memory takes them all while it holds R and B
    requests = [write_request(bench, 30, tag, length=0) for tag in range(3)] + \
        [read_request(bench, 30, tag, length=random.randrange(4)) for tag in range(3, 7)]
    for request in requests:
        bench.send(request)
    for _ in range(40 * epoch + 300):
        await RisingEdge(dut.clk)
    table = index_responses(bench)
    assert len(table) == len(requests), f"{len(table)} timeouts of {len(requests)}"
    accepted = {id(request): cycle for cycle, request in bench.accepted}
    for request in requests:
        kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
        cycle, beats = table[(kind, 30, request.tag)]
        check_response(bench, request, beats, status=RSP_TIMEOUT)
        age = cycle - accepted[id(request)]
        assert 32 * epoch <= age <= 34 * epoch + 256 + 8, f"timed out after {age} cycles"
    assert bench.timeouts == len(requests)
    bench.ram.read_if.r_channel.pause = False
    bench.ram.write_if.b_channel.pause = False
    await bench.wait_idle()
    assert len(bench.responses) == len(requests), "a late response was sent"
    assert bench.late_drops == len(requests)

    # The freed slots serve new requests normally
    await RisingEdge(dut.clk)
    dut.tick.value = 0
    fresh = [read_request(bench, 30, tag) for tag in range(40, 44)]
    expected = {id(r): expected_read_words(bench, r) for r in fresh}
    for request in fresh:
        bench.send(request)
    await bench.wait_idle()
    table = index_responses(bench)
    for request in fresh:
        check_response(bench, request, table[(MSG_RD_RSP, 30, request.tag)][1],
                       read_words=expected[id(request)])


@cocotb.test()
async def test_read_throughput(dut):
    """64 B reads are served at one per cycle."""
    bench = Bench(dut)
    await bench.start()
    fill_reads(bench)
    count = 400
    requests = [read_request(bench, n % 200, n // 200, length=0) for n in range(count)]
    for request in requests:
        bench.send(request)
    await bench.wait_idle()
    first = bench.accepted[0][0]
    last_accept = bench.accepted[-1][0]
    last = bench.responses[-1][0]
    dut._log.info("accepted %d reads in %d cycles, last response after %d", count,
                  last_accept - first, last - first)
    assert last_accept - first <= count + count // 20, "inbound reads not taken at full rate"
    assert last - first <= count + count // 20 + 40, "responses not sent at full rate"


@cocotb.test()
async def test_low_power_block(dut):
    """No request is taken or started on AXI while lp_block is high."""
    bench = Bench(dut)
    await bench.start()
    fill_reads(bench)
    dut.lp_block.value = 1
    request = read_request(bench, 4, 1)
    expected = expected_read_words(bench, request)
    bench.send(request)
    for _ in range(50):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert dut.inb_ready.value == 0 or dut.inb_valid.value == 0
        assert dut.m_axi_arvalid.value == 0
    await RisingEdge(dut.clk)
    dut.lp_block.value = 0
    await bench.wait_idle()
    table = index_responses(bench)
    check_response(bench, request, table[(MSG_RD_RSP, 4, 1)][1], read_words=expected)
