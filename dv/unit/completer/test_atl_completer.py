"""Unit tests of atl_completer against an AXI RAM or a scripted local memory."""
import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

MSG_RD_REQ, MSG_WR_REQ, MSG_DRAIN_MARKER = 0, 1, 2
MSG_RD_RSP, MSG_WR_RSP, MSG_DRAIN_ANSWER = 4, 5, 6
RSP_OKAY, RSP_SLVERR, RSP_DECERR, RSP_TIMEOUT = 0, 1, 2, 3
AXI_OKAY, AXI_SLVERR, AXI_DECERR = 0, 2, 3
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
    def __init__(self, dut, ram=True):
        self.dut = dut
        self.ram = None
        if ram:
            self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                              reset_active_level=False, size=1 << 20)
        self.responses = []     # (cycle, beats)
        self.accepted = []      # (cycle, request)
        self.cycle = 0
        self.ready_rate = 1.0
        self.late_drops = 0
        self.timeouts = 0
        self.queue = []
        self.hold = False

    async def start(self, reset_cycles=5):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.local_base.value = LOCAL_BASE
        dut.local_epoch_ticks.value = 16
        dut.src_node.value = SRC_NODE
        dut.tick.value = 0
        dut.lp_block.value = 0
        dut.inb_valid.value = 0
        dut.inb_sop.value = 0
        dut.inb_eop.value = 0
        dut.inb_beats_m1.value = 0
        dut.inb_hdr.value = 0
        dut.inb_data.value = 0
        dut.inb_be.value = 0
        dut.cpl_ready.value = 0
        for _ in range(reset_cycles):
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
            if dut.rst_n.value == 0:
                partial = None
                continue
            self.late_drops += bin(int(dut.cpl_late_dropped.value)).count("1")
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
            if self.hold:
                current = None
                taken = False
                continue
            if dut.rst_n.value == 0:
                dut.inb_valid.value = 0
                current = None
                taken = False
                continue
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
async def test_unknown_inbound_dropped(dut):
    """VC 0 messages of other types are taken and dropped, and the reads around them are served."""
    bench = Bench(dut)
    await bench.start()
    fill_reads(bench)
    reads = [read_request(bench, 5, tag) for tag in range(8)]
    others = [Request(kind, 5, 100 + n) for n, kind in enumerate((3, 7, MSG_RD_RSP, MSG_DRAIN_ANSWER))]
    expected = {id(request): expected_read_words(bench, request) for request in reads}
    for read, other in itertools.zip_longest(reads, others):
        bench.send(read)
        if other is not None:
            bench.send(other)
    await bench.wait_idle()
    table = index_responses(bench)
    assert len(table) == len(reads), f"{len(table)} responses for {len(reads)} reads"
    for read in reads:
        _, beats = table[(MSG_RD_RSP, read.src, read.tag)]
        check_response(bench, read, beats, read_words=expected[id(read)])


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


class ScriptedMemory:
    """Local memory whose response codes the test sets per burst and beat.

    Bursts are answered in the order they were accepted, which keeps the
    per-ID order that AXI asks for. Data comes from a plain dict of words,
    and a burst without an entry in `faults` answers OKAY on every beat.
    """

    def __init__(self, dut, latency=6):
        self.dut = dut
        self.latency = latency
        self.words = {}
        self.faults = {}
        self.reads = []
        self.writes = []
        self.r_beats = []
        self.b_queue = []
        self.pause = 0.0
        self.hold = False
        self.written = {}
        self.r_last_cycles = []
        self.b_cycles = []

    def word(self, addr):
        return self.words.setdefault(addr, random.getrandbits(512))

    def read_codes(self, addr, length):
        return self.faults.get(addr, [AXI_OKAY] * (length + 1))

    def write_code(self, addr):
        return self.faults.get(addr, [AXI_OKAY])[0]

    def clear(self):
        self.reads.clear()
        self.writes.clear()
        self.r_beats.clear()
        self.b_queue.clear()

    async def run(self):
        dut = self.dut
        cycle = 0
        in_reset = True
        ar_fire = aw_fire = w_fire = r_fire = b_fire = False
        w_burst = None
        for name in ("arready", "awready", "wready", "rvalid", "bvalid"):
            getattr(dut, f"m_axi_{name}").value = 0
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            if in_reset:
                self.clear()
                w_burst = None
            else:
                if ar_fire:
                    self.reads.append((cycle + self.latency, ar))
                if aw_fire:
                    self.writes.append(aw)
                if w_fire:
                    w_burst = (w_burst or []) + [w_beat]
                    if w_beat[1]:
                        addr, ident, _ = self.writes.pop(0)
                        for n, (data, _) in enumerate(w_burst):
                            self.written[addr + 64 * n] = data
                        self.b_queue.append((cycle + self.latency, ident, self.write_code(addr)))
                        w_burst = None
                if r_fire:
                    self.r_beats.pop(0)
                if b_fire:
                    self.b_queue.pop(0)
            while self.reads and self.reads[0][0] <= cycle:
                _, (addr, ident, length) = self.reads.pop(0)
                codes = self.read_codes(addr, length)
                for n in range(length + 1):
                    self.r_beats.append((ident, self.word(addr + 64 * n), codes[n], n == length))

            # Drive the channels for this cycle
            dut.m_axi_arready.value = int(random.random() >= self.pause)
            dut.m_axi_awready.value = int(random.random() >= self.pause)
            dut.m_axi_wready.value = int(bool(self.writes) and random.random() >= self.pause)
            r_show = bool(self.r_beats) and not self.hold and random.random() >= self.pause
            dut.m_axi_rvalid.value = int(r_show)
            if r_show:
                ident, data, code, last = self.r_beats[0]
                dut.m_axi_rid.value = ident
                dut.m_axi_rdata.value = data
                dut.m_axi_rresp.value = code
                dut.m_axi_rlast.value = int(last)
            b_show = bool(self.b_queue) and self.b_queue[0][0] <= cycle and not self.hold and \
                random.random() >= self.pause
            dut.m_axi_bvalid.value = int(b_show)
            if b_show:
                dut.m_axi_bid.value = self.b_queue[0][1]
                dut.m_axi_bresp.value = self.b_queue[0][2]

            await ReadOnly()
            in_reset = dut.rst_n.value == 0
            ar_fire = dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1
            aw_fire = dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1
            w_fire = dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 1
            r_fire = r_show and dut.m_axi_rready.value == 1
            b_fire = b_show and dut.m_axi_bready.value == 1
            if r_fire and self.r_beats[0][3]:
                self.r_last_cycles.append(cycle)
            if b_fire:
                self.b_cycles.append(cycle)
            if ar_fire:
                ar = (int(dut.m_axi_araddr.value), int(dut.m_axi_arid.value),
                      int(dut.m_axi_arlen.value))
            if aw_fire:
                aw = (int(dut.m_axi_awaddr.value), int(dut.m_axi_awid.value),
                      int(dut.m_axi_awlen.value))
            if w_fire:
                w_beat = (int(dut.m_axi_wdata.value), dut.m_axi_wlast.value == 1)


@cocotb.test()
async def test_local_memory_errors(dut):
    """SLVERR and DECERR from local memory come back as the response status."""
    bench = Bench(dut, ram=False)
    memory = ScriptedMemory(dut)
    cocotb.start_soon(memory.run())
    await bench.start()
    bench.ready_rate = 0.8
    memory.pause = 0.2
    requests = []
    codes = {}
    tags = itertools.count()
    places = itertools.count()
    for src in (6, 7, 300, 6 + 256):
        for _ in range(12):
            tag = next(tags)
            kind = random.choice((MSG_RD_REQ, MSG_WR_REQ))
            make = read_request if kind == MSG_RD_REQ else write_request
            request = make(bench, src, tag)
            if kind == MSG_RD_REQ:
                request.addr = READ_REGION + next(places) * 256
            choice = random.choice(("okay", "slverr", "decerr", "one_beat"))
            local = LOCAL_BASE + request.addr
            beats = request.len + 1 if kind == MSG_RD_REQ else 1
            if choice == "okay":
                expected = RSP_OKAY
            elif choice == "one_beat":
                # A single bad beat anywhere in the burst decides the status
                bad = random.randrange(beats)
                code = random.choice((AXI_SLVERR, AXI_DECERR))
                memory.faults[local] = [code if n == bad else AXI_OKAY for n in range(beats)]
                expected = RSP_SLVERR if code == AXI_SLVERR else RSP_DECERR
            else:
                code = AXI_SLVERR if choice == "slverr" else AXI_DECERR
                memory.faults[local] = [code] * beats
                expected = RSP_SLVERR if code == AXI_SLVERR else RSP_DECERR
            codes[(request.src, request.tag)] = expected
            requests.append(request)
    for request in requests:
        bench.send(request)
    await bench.wait_idle()
    table = index_responses(bench)
    assert len(table) == len(requests)
    seen = set()
    for request in requests:
        kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
        status = codes[(request.src, request.tag)]
        seen.add(status)
        words = None
        if request.kind == MSG_RD_REQ and status == RSP_OKAY:
            words = [memory.word(LOCAL_BASE + request.addr + 64 * n)
                     for n in range(request.len + 1)]
        check_response(bench, request, table[(kind, request.src, request.tag)][1],
                       status=status, read_words=words)
        if request.kind == MSG_WR_REQ:
            stored = [memory.written.get(LOCAL_BASE + request.addr + 64 * n)
                      for n in range(request.len + 1)]
            assert stored == request.data, "write data not in memory"
    assert seen == {RSP_OKAY, RSP_SLVERR, RSP_DECERR}


@cocotb.test()
async def test_late_drops_back_to_back(dut):
    """Late R and B responses in the same consecutive cycles are each counted."""
    bench = Bench(dut, ram=False)
    memory = ScriptedMemory(dut)
    memory.hold = True
    cocotb.start_soon(memory.run())
    await bench.start()
    epoch = 16
    dut.local_epoch_ticks.value = epoch
    dut.tick.value = 1
    reads = [read_request(bench, 11, tag, length=0) for tag in range(3)]
    writes = [write_request(bench, 12, tag, length=0) for tag in range(3)]
    for request in reads + writes:
        bench.send(request)
    for _ in range(40 * epoch + 300):
        await RisingEdge(dut.clk)
    assert bench.timeouts == 6, f"{bench.timeouts} local timeouts of 6"
    assert len(bench.responses) == 6
    assert len(memory.r_beats) == 3 and len(memory.b_queue) == 3

    memory.hold = False
    await bench.wait_idle()
    for _ in range(20):
        await RisingEdge(dut.clk)
    first = memory.r_last_cycles[0]
    assert memory.r_last_cycles == [first, first + 1, first + 2], memory.r_last_cycles
    assert memory.b_cycles == [first, first + 1, first + 2], memory.b_cycles
    assert len(bench.responses) == 6, "a late response was sent"
    assert bench.late_drops == 6, f"{bench.late_drops} late drops counted of 6"


AXI_VALIDS = ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid")
AXI_READIES = ("m_axi_rready", "m_axi_bready")

# The unit sees rst_n through the registered reset: a top flop and a unit copy.
# With edge n the first to sample rst_n low, its state is reset from edge n + 2.
UNIT_RESET_DELAY = 2


async def expect_quiet_in_reset(dut, cycles):
    """Hold reset and check that no port takes or offers a transfer.

    The AXI outputs are idle from the cycle after the first edge that samples
    rst_n low. The inbound ready and the response valid are internal and follow
    the unit copy of the reset, one and two cycles later.
    """
    dut.rst_n.value = 0
    for n in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in AXI_VALIDS + AXI_READIES:
            assert getattr(dut, name).value == 0, f"{name} high in reset"
        if n >= UNIT_RESET_DELAY - 1:
            assert dut.inb_ready.value == 0, "inbound request taken in reset"
        if n >= UNIT_RESET_DELAY:
            assert dut.cpl_valid.value == 0, "cpl_valid high in reset"
    await RisingEdge(dut.clk)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset with requests at every stage drops them all; traffic then resumes at once."""
    bench = Bench(dut)
    await bench.start()
    fill_reads(bench)
    bench.ready_rate = 0.6
    bench.ram.read_if.r_channel.set_pause_generator(random_pause(0.4))
    bench.ram.write_if.b_channel.set_pause_generator(random_pause(0.4))
    before = []
    for tag in range(60):
        src = random.choice((3, 4, 500))
        make = read_request if random.random() < 0.5 else write_request
        before.append(make(bench, src, tag))
    for request in before:
        bench.send(request)
    for _ in range(150):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert dut.completer_busy.value == 1, "nothing in flight at the reset"
    await RisingEdge(dut.clk)
    bench.queue.clear()
    bench.hold = True
    await expect_quiet_in_reset(dut, 4)
    dut.rst_n.value = 1
    cut = bench.cycle
    old_tags = {(r.src, r.tag) for r in before}

    # An inbound read presented in the first cycle after reset waits while the
    # unit is still in reset, and is taken in the first cycle after that. The
    # AXI readies rise one cycle later, and nothing is offered before them.
    bench.ram.read_if.r_channel.set_pause_generator(random_pause(0.2))
    first = read_request(bench, 3, 200, length=0)
    expected_first = expected_read_words(bench, first)
    hdr, _, _ = first.beats()[0]
    dut.inb_valid.value = 1
    dut.inb_sop.value = 1
    dut.inb_eop.value = 1
    dut.inb_beats_m1.value = 0
    dut.inb_hdr.value = hdr
    for cycle in range(UNIT_RESET_DELAY + 1):
        await ReadOnly()
        taken = dut.inb_ready.value == 1
        assert taken == (cycle == UNIT_RESET_DELAY), \
            f"inbound ready is {int(taken)} in cycle {cycle} after reset"
        for name in AXI_VALIDS + AXI_READIES:
            assert getattr(dut, name).value == 0, f"{name} high before the unit left reset"
        await RisingEdge(dut.clk)
    dut.inb_valid.value = 0
    await ReadOnly()
    for name in AXI_READIES:
        assert getattr(dut, name).value == 1, f"{name} low after the unit left reset"
    assert dut.m_axi_arvalid.value == 1, "first read not issued after it was taken"
    await RisingEdge(dut.clk)
    bench.hold = False

    after = [read_request(bench, random.choice((3, 4, 500)), 201 + n) for n in range(10)] + \
        [write_request(bench, random.choice((3, 4, 500)), 211 + n) for n in range(10)]
    expected = {id(r): expected_read_words(bench, r) for r in after if r.kind == MSG_RD_REQ}
    expected[id(first)] = expected_first
    for request in after:
        bench.send(request)
    await bench.wait_idle()
    late = [beats for cycle, beats in bench.responses if cycle > cut and
            (field(beats[0][0], "dst"), field(beats[0][0], "tag")) in old_tags]
    assert not late, "a request from before the reset was answered after it"
    table = {}
    for cycle, beats in bench.responses:
        if cycle > cut:
            hdr = beats[0][0]
            table[(field(hdr, "mtype"), field(hdr, "dst"), field(hdr, "tag"))] = beats
    assert len(table) == len(after) + 1
    for request in [first] + after:
        kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
        check_response(bench, request, table[(kind, request.src, request.tag)],
                       read_words=expected.get(id(request)))


@cocotb.test()
async def test_random_start(dut):
    """From any initial state, one reset cycle leaves every output known and idle."""
    bench = Bench(dut)
    await bench.start(reset_cycles=1)

    # The AXI outputs are cleared by the edge that samples rst_n low, and the
    # rest by the unit reset two edges later
    for cycle in range(UNIT_RESET_DELAY + 1):
        await ReadOnly()
        for name in AXI_VALIDS + AXI_READIES:
            assert getattr(dut, name).value == 0, f"{name} not low {cycle} cycles after reset"
        await RisingEdge(dut.clk)
    await ReadOnly()
    for name in ("inb_ready", "cpl_valid", "completer_busy", "cpl_local_timeout",
                 "cpl_late_dropped") + AXI_VALIDS + AXI_READIES:
        value = str(getattr(dut, name).value)
        assert all(bit in "01" for bit in value), f"{name} is {value} after reset"
    for name in ("cpl_valid", "completer_busy", "cpl_local_timeout",
                 "cpl_late_dropped") + AXI_VALIDS:
        assert getattr(dut, name).value == 0, f"{name} set after reset"
    await RisingEdge(dut.clk)
    fill_reads(bench)
    requests = [read_request(bench, n, n) for n in range(24)] + \
        [write_request(bench, n, 100 + n) for n in range(24)]
    random.shuffle(requests)
    expected = {id(r): expected_read_words(bench, r) for r in requests if r.kind == MSG_RD_REQ}
    for request in requests:
        bench.send(request)
    await bench.wait_idle()
    table = index_responses(bench)
    assert len(table) == len(requests)
    for request in requests:
        kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
        check_response(bench, request, table[(kind, request.src, request.tag)][1],
                       read_words=expected.get(id(request)))


@cocotb.test()
async def test_reset_pulse_in_flight(dut):
    """A one-cycle reset with AR, AW and W held by local memory drops them at once."""
    bench = Bench(dut, ram=False)
    memory = ScriptedMemory(dut)
    cocotb.start_soon(memory.run())
    await bench.start()
    memory.pause = 1.0
    old = [read_request(bench, 8, 1, length=2), read_request(bench, 9, 2, length=0),
           write_request(bench, 8, 3, length=3)]
    for request in old:
        bench.send(request)
    for _ in range(50):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if all(getattr(dut, name).value == 1 for name in AXI_VALIDS):
            break
    else:
        raise AssertionError("AR, AW and W never all in flight")
    await RisingEdge(dut.clk)
    bench.hold = True
    dut.inb_valid.value = 0

    # Edge n samples the pulse, and the unit leaves reset after edge n + 3
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for cycle in range(UNIT_RESET_DELAY + 1):
        await ReadOnly()
        for name in AXI_VALIDS + AXI_READIES:
            assert getattr(dut, name).value == 0, f"{name} high {cycle} cycles after the pulse"
        await RisingEdge(dut.clk)
    memory.pause = 0.0
    for cycle in range(20):
        await ReadOnly()
        for name in AXI_READIES:
            assert getattr(dut, name).value == 1, f"{name} low after the unit left reset"
        for name in AXI_VALIDS:
            assert getattr(dut, name).value == 0, f"{name} offered a request from before reset"
        await RisingEdge(dut.clk)

    # New requests are served, and nothing from before the pulse reaches memory
    memory.pause = 0.2
    bench.hold = False
    new = [read_request(bench, 8, 10 + n) for n in range(6)] + \
        [write_request(bench, 9, 20 + n) for n in range(6)]
    for request in new:
        bench.send(request)
    await bench.wait_idle()
    table = index_responses(bench)
    assert sorted(table) == sorted(
        (MSG_RD_RSP if r.kind == MSG_RD_REQ else MSG_WR_RSP, r.src, r.tag) for r in new)
    for request in new:
        kind = MSG_RD_RSP if request.kind == MSG_RD_REQ else MSG_WR_RSP
        words = None
        if request.kind == MSG_RD_REQ:
            words = [memory.word(LOCAL_BASE + request.addr + 64 * n)
                     for n in range(request.len + 1)]
        check_response(bench, request, table[(kind, request.src, request.tag)][1],
                       read_words=words)
    stale = [n for n in range(old[2].len + 1)
             if LOCAL_BASE + old[2].addr + 64 * n in memory.written]
    assert not stale, "a write beat from before the reset reached local memory"


async def watch_master(dut, log):
    """Record every AR taken by local memory and count R beats that wait for rready."""
    log.update(ar=[], r_waits=0, r_beats=0)
    cycle = 0
    while True:
        await RisingEdge(dut.clk)
        cycle += 1
        await ReadOnly()
        if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
            log["ar"].append((cycle, int(dut.m_axi_araddr.value), int(dut.m_axi_arid.value)))
        if dut.m_axi_rvalid.value == 1:
            log["r_beats"] += 1
            log["r_waits"] += int(dut.m_axi_rready.value == 0)


@cocotb.test()
async def test_read_full_rate(dut):
    """64 B reads leave on AR one per cycle and R is taken as it comes, also under stalls."""
    bench = Bench(dut, ram=False)
    memory = ScriptedMemory(dut)
    cocotb.start_soon(memory.run())
    await bench.start()
    log = {}
    cocotb.start_soon(watch_master(dut, log))
    count = 300
    for phase, pause in enumerate((0.0, 0.3)):
        memory.pause = pause
        bench.ready_rate = 1.0 if pause == 0.0 else 0.7
        bench.responses.clear()
        log.update(ar=[], r_waits=0, r_beats=0)
        requests = [read_request(bench, n % 200, 2 * (n // 200) + phase, length=0)
                    for n in range(count)]
        for request in requests:
            bench.send(request)
        await bench.wait_idle()

        # Every read reaches memory exactly once, in arrival order
        issued = [(addr, ident) for _, addr, ident in log["ar"]]
        assert issued == [(LOCAL_BASE + r.addr, r.src & 0xFF) for r in requests], \
            "reads lost, repeated or reordered on AR"
        table = index_responses(bench)
        assert len(table) == count
        for request in requests:
            words = [memory.word(LOCAL_BASE + request.addr)]
            check_response(bench, request, table[(MSG_RD_RSP, request.src, request.tag)][1],
                           read_words=words)
        if pause == 0.0:
            span = log["ar"][-1][0] - log["ar"][0][0] + 1
            dut._log.info("%d reads on AR in %d cycles, %d of %d R beats waited", count, span,
                          log["r_waits"], log["r_beats"])
            assert span <= count + count // 20, "AR not issued at full rate"
            assert log["r_waits"] <= count // 20, "R not taken at full rate"
