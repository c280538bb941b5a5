"""Unit tests of atl_link against a model of the link layer."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

MSG_RD_REQ, MSG_WR_REQ, MSG_DRAIN_MARKER = 0, 1, 2
MSG_RD_RSP, MSG_WR_RSP, MSG_DRAIN_ANSWER = 4, 5, 6
RX_DEPTH = (32, 64)
FULL_BE = (1 << 64) - 1


def field_mask(*ranges):
    return sum(((1 << (high + 1)) - (1 << low)) for high, low in ranges)


# Header fields that the receive queues carry: the matcher reads marker,
# status, len, src, session, gen, tag and type of a response, and the
# completer reads all but the destination, status and reserved bits of a request
RSP_FIELDS = field_mask((47, 42), (29, 0))
REQ_FIELDS = field_mask((127, 64), (50, 46), (43, 40), (29, 0))


def make_hdr(mtype, tag=0, length=0, status=0, src=0, dst=0, addr=0):
    return (addr << 64) | (status << 44) | (length << 42) | (dst << 30) | (src << 20) \
        | (tag << 3) | mtype


def has_completer(dut):
    return dut.has_completer.value == 1


def hdr_type(hdr):
    return hdr & 7


def beats_of(hdr):
    mtype, length, status = hdr & 7, (hdr >> 42) & 3, (hdr >> 44) & 3
    if mtype == MSG_WR_REQ or (mtype == MSG_RD_RSP and status == 0):
        return length + 1
    return 1


# Header bits that decide a message's beats
BEAT_FIELDS = field_mask((45, 42), (2, 0))


def message(mtype, tag, length=0, status=0):
    """A message as a list of (hdr, data, be) beats, with random other header fields."""
    hdr = make_hdr(mtype, tag=tag, length=length, status=status, src=tag % 1024)
    hdr |= random.getrandbits(128) & ~BEAT_FIELDS
    count = beats_of(hdr)
    if mtype in (MSG_RD_REQ, MSG_DRAIN_MARKER):
        return [(hdr, 0, 0)]
    return [(hdr, random.getrandbits(512), random.getrandbits(64) if count == 1 else FULL_BE)
            for _ in range(count)]


IDLE_INPUTS = ("any_busy", "axi_activity", "ingress_busy", "rob_busy", "drain_busy",
               "completer_busy")


async def start(dut, idle_cycles=0):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("lk_tx_credit_vc0", "lk_tx_credit_vc1", "lk_rx_d_valid", "lk_rx_h_valid",
                 "lp_ack", "req_hdr_valid", "req_data_valid", "cpl_data_valid",
                 "lk_rx_d_sop", "lk_rx_d_eop", "lk_rx_d_vc", "lk_rx_d_hdr", "lk_rx_d_data",
                 "lk_rx_d_be", "lk_rx_h_hdr", "req_hdr_hdr", "req_data_sop", "req_data_eop",
                 "req_data_beats_m1", "req_data_hdr", "req_data_data", "req_data_be",
                 "cpl_data_sop", "cpl_data_eop", "cpl_data_beats_m1", "cpl_data_hdr",
                 "cpl_data_data", "cpl_data_be", *IDLE_INPUTS):
        getattr(dut, name).value = 0
    dut.rsp_ready.value = 1
    dut.inb_ready.value = 1
    dut.idle_cycles.value = idle_cycles
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert dut.tl_ready.value == 0, "tl_ready high in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


class LinkLayer:
    """Credits of the link layer: what it owes the block on TX and may send on RX."""

    def __init__(self, dut, tx_depth=(16, 16), drain_rate=0.7):
        self.dut = dut
        self.tx_depth = tx_depth
        self.drain_rate = drain_rate
        self.tx_owed = [0, 0]
        self.tx_held = [0, 0]        # credits the block holds, by our count
        self.tx_buffer = [0, 0]
        self.rx_credit = [0, 0]      # beats we may still send
        self.rx_total = [0, 0]
        self.ready_seen = False
        self.tx_messages = {"hdr": [], "data": []}
        self.tx_partial = None
        self.blocked_starts = 0
        self.credit_errors = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            give = [0, 0]
            if self.ready_seen:
                for vc in range(2):
                    give[vc] = min(2, self.tx_owed[vc], random.choice((0, 1, 2, 2)))
                    self.tx_owed[vc] -= give[vc]
                    self.tx_held[vc] += give[vc]
            dut.lk_tx_credit_vc0.value = give[0]
            dut.lk_tx_credit_vc1.value = give[1]
            await ReadOnly()
            ready = dut.tl_ready.value == 1
            if ready and not self.ready_seen:
                self.tx_owed = list(self.tx_depth)
            self.ready_seen = ready
            if not ready:
                # A message cut by a reset is dropped with the credit state
                self.tx_owed, self.tx_held, self.tx_buffer = [0, 0], [0, 0], [0, 0]
                self.rx_credit = [0, 0]
                self.tx_partial = None
                continue
            for vc in range(2):
                credit = int(getattr(dut, f"tl_rx_credit_vc{vc}").value)
                self.rx_credit[vc] += credit
                self.rx_total[vc] += credit
            self.sample_tx()
            for vc in range(2):
                if self.tx_buffer[vc] and random.random() < self.drain_rate:
                    self.tx_buffer[vc] -= 1
                    self.tx_owed[vc] += 1

    def take(self, vc, beats, what):
        if self.tx_held[vc] < beats:
            self.credit_errors.append(f"{what} on VC {vc} without credit")
        self.tx_held[vc] -= beats

    def sample_tx(self):
        dut = self.dut
        if dut.tl_tx_d_valid.value == 1:
            vc = int(dut.tl_tx_d_vc.value)
            beat = (int(dut.tl_tx_d_hdr.value), int(dut.tl_tx_d_data.value),
                    int(dut.tl_tx_d_be.value))
            if dut.tl_tx_d_sop.value == 1:
                assert self.tx_partial is None, "data lane interleaved"
                if dut.lp_block.value == 1:
                    self.blocked_starts += 1
                self.take(vc, beats_of(beat[0]), "data message")
                self.tx_partial = (vc, [beat])
            else:
                assert self.tx_partial is not None, "data beat outside a message"
                self.tx_partial[1].append(beat)
            self.tx_buffer[vc] += 1
            if dut.tl_tx_d_eop.value == 1:
                self.tx_messages["data"].append(self.tx_partial)
                self.tx_partial = None
        if dut.tl_tx_h_valid.value == 1:
            if dut.lp_block.value == 1:
                self.blocked_starts += 1
            self.take(0, 1, "header message")
            self.tx_messages["hdr"].append(int(dut.tl_tx_h_hdr.value))
            self.tx_buffer[0] += 1


async def drive_source(dut, prefix, messages, rate=0.8, single=False):
    """Drive a list of messages on a msg sink of the block, beat by beat."""
    beats = []
    for msg in messages:
        for index, beat in enumerate(msg):
            beats.append((index == 0, index == len(msg) - 1, len(msg) - 1, *beat))
    valid = getattr(dut, f"{prefix}_valid")
    ready = getattr(dut, f"{prefix}_ready")
    position = 0
    taken = False
    while position < len(beats):
        await RisingEdge(dut.clk)
        if taken:
            position += 1
            if position == len(beats):
                valid.value = 0
                break
        sop, eop, beats_m1, hdr, data, be = beats[position]
        # A started message keeps its beats coming, as the request queue does
        show = (not sop) or random.random() < rate
        valid.value = int(show)
        getattr(dut, f"{prefix}_hdr").value = hdr
        if not single:
            getattr(dut, f"{prefix}_sop").value = int(sop)
            getattr(dut, f"{prefix}_eop").value = int(eop)
            getattr(dut, f"{prefix}_beats_m1").value = beats_m1
            getattr(dut, f"{prefix}_data").value = data
            getattr(dut, f"{prefix}_be").value = be
        await ReadOnly()
        taken = show and ready.value == 1
    valid.value = 0


async def wait_cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


@cocotb.test()
async def test_credit_init_and_reset(dut):
    """tl_ready rises after reset and each RX queue's depth is returned, two per cycle."""
    await start(dut)
    link = LinkLayer(dut)
    await wait_cycles(dut, 60)
    assert link.rx_total == list(RX_DEPTH), f"credits returned {link.rx_total}"

    # Reset again in the middle of the credit return
    dut.rst_n.value = 0
    await wait_cycles(dut, 3)
    await ReadOnly()
    assert dut.tl_ready.value == 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    link.rx_total = [0, 0]
    await wait_cycles(dut, 10)
    dut.rst_n.value = 0
    await wait_cycles(dut, 2)
    dut.rst_n.value = 1
    link.rx_total = [0, 0]
    await wait_cycles(dut, 60)
    assert link.rx_total == list(RX_DEPTH), f"credits after reset {link.rx_total}"


@cocotb.test()
async def test_tx_lanes(dut):
    """Random traffic on the three TX sources against link-layer credits."""
    await start(dut)
    link = LinkLayer(dut, tx_depth=(12, 10), drain_rate=0.5)
    headers = [make_hdr(random.choice((MSG_RD_REQ, MSG_DRAIN_MARKER)), tag=n, src=n)
               for n in range(300)]
    writes = [message(MSG_WR_REQ, n, random.randrange(4)) for n in range(120)]
    responses = [message(random.choice((MSG_RD_RSP, MSG_WR_RSP, MSG_DRAIN_ANSWER)), n,
                         random.randrange(4), random.choice((0, 0, 0, 1)))
                 for n in range(120)] if has_completer(dut) else []
    tasks = [cocotb.start_soon(drive_source(dut, "req_hdr", [[(h, 0, 0)] for h in headers],
                                            single=True)),
             cocotb.start_soon(drive_source(dut, "req_data", writes, rate=0.6))]
    if has_completer(dut):
        tasks.append(cocotb.start_soon(drive_source(dut, "cpl_data", responses, rate=0.6)))
    for task in tasks:
        await task
    await wait_cycles(dut, 40)
    assert not link.credit_errors, link.credit_errors[:3]
    assert link.tx_messages["hdr"] == headers, "header lane order or content"
    sent_writes = [beats for vc, beats in link.tx_messages["data"] if vc == 0]
    sent_responses = [beats for vc, beats in link.tx_messages["data"] if vc == 1]
    assert sent_writes == writes, "write messages changed"
    assert sent_responses == responses, "response messages changed"
    assert link.blocked_starts == 0


@cocotb.test()
async def test_rx_queues(dut):
    """Random RX traffic within credits; VC 1 to rsp, VC 0 merged to inb or dropped."""
    await start(dut)
    link = LinkLayer(dut)
    vc1 = [message(random.choice((MSG_RD_RSP, MSG_WR_RSP, MSG_DRAIN_ANSWER)), n,
                   random.randrange(4), random.choice((0, 0, 0, 2))) for n in range(150)]
    vc0_data = [message(MSG_WR_REQ, n, random.randrange(4)) for n in range(100)]
    vc0_hdr = [make_hdr(random.choice((MSG_RD_REQ, MSG_DRAIN_MARKER)), tag=500 + n)
               | (random.getrandbits(128) & ~BEAT_FIELDS) for n in range(200)]
    expected_vc0 = []
    expected_vc1 = []
    received = {"rsp": [], "inb": []}
    dropped = [0]

    async def sink(prefix):
        valid, ready = getattr(dut, f"{prefix}_valid"), getattr(dut, f"{prefix}_ready")
        while True:
            await RisingEdge(dut.clk)
            ready.value = int(random.random() < 0.7)
            await ReadOnly()
            if dut.inbound_dropped.value == 1 and prefix == "inb":
                dropped[0] += 1
            if valid.value == 1 and ready.value == 1:
                sop = int(getattr(dut, f"{prefix}_sop").value)
                entry = (sop, int(getattr(dut, f"{prefix}_eop").value),
                         int(getattr(dut, f"{prefix}_hdr").value))
                if prefix == "rsp":
                    entry += (int(dut.rsp_data.value),)
                elif entry[2] & 7 not in (MSG_RD_REQ, MSG_DRAIN_MARKER):
                    entry += (int(dut.inb_data.value), int(dut.inb_be.value))
                if sop:
                    entry += (int(getattr(dut, f"{prefix}_beats_m1").value),)
                received[prefix].append(entry)

    cocotb.start_soon(sink("rsp"))
    cocotb.start_soon(sink("inb"))

    # Keep each VC's messages whole and in order, mixing the two VCs by message
    order = []
    queues = {0: [m for m in vc0_data], 1: [m for m in vc1]}
    while queues[0] or queues[1]:
        vc = random.choice([v for v in (0, 1) if queues[v]])
        msg = queues[vc].pop(0)
        for index, beat in enumerate(msg):
            order.append((vc, index == 0, index == len(msg) - 1, *beat, len(msg) - 1))
    hdr_queue = list(vc0_hdr)

    while order or hdr_queue:
        await RisingEdge(dut.clk)
        dut.lk_rx_d_valid.value = 0
        dut.lk_rx_h_valid.value = 0
        if dut.tl_ready.value != 1:
            continue
        cycle_vc0 = []
        if order and random.random() < 0.8:
            vc, sop, eop, hdr, data, be, beats_m1 = order[0]
            if link.rx_credit[vc] > 0:
                order.pop(0)
                link.rx_credit[vc] -= 1
                dut.lk_rx_d_valid.value = 1
                dut.lk_rx_d_vc.value = vc
                dut.lk_rx_d_sop.value = int(sop)
                dut.lk_rx_d_eop.value = int(eop)
                dut.lk_rx_d_hdr.value = hdr
                dut.lk_rx_d_data.value = data
                dut.lk_rx_d_be.value = be
                if vc:
                    entry = (int(sop), int(eop), hdr & RSP_FIELDS, data)
                else:
                    entry = (int(sop), int(eop), hdr & REQ_FIELDS, data, be)
                entry += (beats_m1,) if sop else ()
                (expected_vc1 if vc else cycle_vc0).append(entry)
        if hdr_queue and random.random() < 0.5 and link.rx_credit[0] > 0:
            hdr = hdr_queue.pop(0)
            link.rx_credit[0] -= 1
            dut.lk_rx_h_valid.value = 1
            dut.lk_rx_h_hdr.value = hdr
            cycle_vc0.append((1, 1, hdr & REQ_FIELDS, 0))
        expected_vc0.extend(cycle_vc0)
    await RisingEdge(dut.clk)
    dut.lk_rx_d_valid.value = 0
    dut.lk_rx_h_valid.value = 0
    await wait_cycles(dut, 200)

    assert received["rsp"] == expected_vc1, "VC 1 stream differs"
    if has_completer(dut):
        assert received["inb"] == expected_vc0, "VC 0 stream differs"
    else:
        assert received["inb"] == []
        assert dropped[0] == len(vc0_data) + len(vc0_hdr), f"dropped {dropped[0]}"
    total_beats = sum(len(m) for m in vc1), sum(len(m) for m in vc0_data) + len(vc0_hdr)
    assert link.rx_total[1] == RX_DEPTH[1] + total_beats[0]
    assert link.rx_total[0] == RX_DEPTH[0] + total_beats[1]


class AckModel:
    """Link layer side of the low-power handshake."""

    def __init__(self, dut, enter_delay=3, exit_delay=2):
        self.dut = dut
        self.enter_delay = enter_delay
        self.exit_delay = exit_delay
        self.leave_now = False
        self.errors = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        count = 0
        ack = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            req = int(dut.lp_req.value)
            await RisingEdge(dut.clk)
            if ack == 0:
                count = count + 1 if req else 0
                if req and count >= self.enter_delay and not self.leave_now:
                    ack = 1
                    count = 0
            else:
                count = count + 1 if (not req or self.leave_now) else 0
                if count >= self.exit_delay:
                    ack = 0
                    count = 0
                    self.leave_now = False
            dut.lp_ack.value = ack


async def watch_power(dut, log):
    prev_req = 0
    prev_ack = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        req, ack, block = int(dut.lp_req.value), int(dut.lp_ack.value), int(dut.lp_block.value)
        if prev_req and not req and not prev_ack and not ack:
            log.append("cancel")
        if (req or ack) and not block:
            log.append("unblocked in handshake")
        if req and not prev_req:
            log.append("rise")
        prev_req, prev_ack = req, ack


@cocotb.test()
async def test_low_power_entry(dut):
    """lp_req after idle_cycles quiet cycles, held off by every busy input."""
    idle = 25
    await start(dut, idle_cycles=idle)
    LinkLayer(dut)
    AckModel(dut)
    last_busy = 0
    cycle = 0
    rise = None
    # Each busy input in turn keeps the port awake for a while
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 1
        for _ in range(40):
            await RisingEdge(dut.clk)
            cycle += 1
            await ReadOnly()
            assert dut.lp_req.value == 0, f"lp_req with {name} high"
        await RisingEdge(dut.clk)
        cycle += 1
        getattr(dut, name).value = 0
        last_busy = cycle
    while rise is None:
        await RisingEdge(dut.clk)
        cycle += 1
        await ReadOnly()
        if dut.lp_req.value == 1:
            rise = cycle
    assert rise - last_busy >= idle, f"lp_req {rise - last_busy} cycles after busy"
    assert rise - last_busy <= idle + 2, f"lp_req late: {rise - last_busy}"
    for _ in range(10):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert dut.lp_ack.value == 1 and dut.lp_req.value == 1 and dut.lp_block.value == 1

    # A request from AXI wakes the port, and lp_block holds until lp_ack falls
    await RisingEdge(dut.clk)
    dut.axi_activity.value = 1
    await RisingEdge(dut.clk)
    dut.axi_activity.value = 0
    saw_req_low_ack_high = False
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.lp_req.value == 0 and dut.lp_ack.value == 1:
            saw_req_low_ack_high = True
            assert dut.lp_block.value == 1
        if dut.lp_ack.value == 0 and dut.lp_req.value == 0:
            break
    assert saw_req_low_ack_high
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert dut.lp_block.value == 0


@cocotb.test()
async def test_low_power_wake_every_cycle(dut):
    """An inbound request in each cycle of entry and exit is still delivered."""
    idle = 8
    await start(dut, idle_cycles=idle)
    link = LinkLayer(dut)
    AckModel(dut, enter_delay=3, exit_delay=3)
    log = []
    cocotb.start_soon(watch_power(dut, log))
    delivered = []

    async def sink():
        while True:
            await RisingEdge(dut.clk)
            dut.inb_ready.value = 1
            await ReadOnly()
            if dut.inb_valid.value == 1:
                delivered.append(int(dut.inb_hdr.value))

    cocotb.start_soon(sink())
    for offset in range(0, 16):
        # Wait for lp_req
        while dut.lp_req.value != 1:
            await RisingEdge(dut.clk)
        for _ in range(offset):
            await RisingEdge(dut.clk)
        hdr = make_hdr(MSG_RD_REQ, tag=offset, src=offset)
        while link.rx_credit[0] == 0:
            await RisingEdge(dut.clk)
        link.rx_credit[0] -= 1
        dut.lk_rx_h_valid.value = 1
        dut.lk_rx_h_hdr.value = hdr
        await RisingEdge(dut.clk)
        dut.lk_rx_h_valid.value = 0
        for _ in range(60):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.lp_req.value == 0 and dut.lp_ack.value == 0 and dut.lp_block.value == 0:
                break
        else:
            assert False, f"port stuck in low power after a request at offset {offset}"
        if has_completer(dut):
            for _ in range(20):
                await RisingEdge(dut.clk)
                if hdr in delivered:
                    break
            assert hdr in delivered, f"request at offset {offset} not delivered"
    assert "unblocked in handshake" not in log
    assert log.count("rise") >= 16


@cocotb.test()
async def test_low_power_link_leaves(dut):
    """The link layer drops lp_ack on its own; a TX message waits for the exit."""
    idle = 6
    await start(dut, idle_cycles=idle)
    link = LinkLayer(dut)
    acks = AckModel(dut)
    while dut.lp_ack.value != 1:
        await RisingEdge(dut.clk)
    await wait_cycles(dut, 5)
    acks.leave_now = True
    falls = None
    for cycle in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.lp_req.value == 0 and falls is None:
            falls = cycle
            assert dut.lp_ack.value == 0, "lp_req fell before the link left"
    assert falls is not None, "lp_req stayed high after the link left"

    # A header message offered during the next entry goes out only after the exit
    while dut.lp_req.value != 1:
        await RisingEdge(dut.clk)
    hdr = make_hdr(MSG_RD_REQ, tag=77)
    await drive_source(dut, "req_hdr", [[(hdr, 0, 0)]], rate=1.0, single=True)
    await wait_cycles(dut, 30)
    assert link.tx_messages["hdr"] == [hdr]
    assert link.blocked_starts == 0


@cocotb.test()
async def test_low_power_wake_before_ack(dut):
    """Activity before lp_ack holds lp_req until lp_ack has risen, then drops it."""
    await start(dut, idle_cycles=5)
    LinkLayer(dut)
    AckModel(dut, enter_delay=8)
    log = []
    cocotb.start_soon(watch_power(dut, log))
    while dut.lp_req.value != 1:
        await RisingEdge(dut.clk)
    await wait_cycles(dut, 2)
    dut.completer_busy.value = 1

    # Four phases: lp_req stays up until the link layer has acknowledged
    while dut.lp_ack.value != 1:
        await ReadOnly()
        assert dut.lp_req.value == 1, "lp_req fell before lp_ack rose"
        assert dut.lp_block.value == 1
        await RisingEdge(dut.clk)
    for _ in range(4):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert dut.lp_req.value == 0, "lp_req still high after lp_ack and a wake"

    # Nothing goes out until lp_ack has fallen again
    while dut.lp_ack.value == 1:
        await ReadOnly()
        assert dut.lp_block.value == 1
        await RisingEdge(dut.clk)
    for _ in range(2):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert dut.lp_block.value == 0
    await RisingEdge(dut.clk)
    dut.completer_busy.value = 0
    assert "cancel" not in log


class PortTrace:
    """The port outputs after every clock edge, with the rst_n that the next edge samples."""

    NAMES = ("tl_ready", "tl_tx_d_valid", "tl_tx_d_sop", "tl_tx_h_valid", "tl_rx_credit_vc0",
             "tl_rx_credit_vc1", "lp_req", "lp_ack", "lp_block")

    def __init__(self, dut):
        self.dut = dut
        self.rows = []
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            row = {name: int(getattr(self.dut, name).value) for name in self.NAMES}
            row["rst_n"] = int(self.dut.rst_n.value)
            self.rows.append(row)

    def sampled_rst_n(self, edge):
        return self.rows[edge - 1]["rst_n"]

    def last_reset(self):
        """Edges n and m of the last reset, as indexes into rows."""
        low = [edge for edge in range(1, len(self.rows))
               if self.sampled_rst_n(edge) == 0 and self.sampled_rst_n(edge - 1) == 1]
        assert low, "no reset in the trace"
        first = low[-1]
        last = next(edge for edge in range(first, len(self.rows)) if self.sampled_rst_n(edge))
        return first, last


async def reset_pulse(dut, length):
    """Drive rst_n low so that exactly length edges sample it low."""
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(length):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


def check_reset_edges(trace, what):
    """Outputs idle from edge n through m + 1, tl_ready high from edge m + 2 on."""
    first, last = trace.last_reset()
    for edge in range(first, last + 2):
        row = trace.rows[edge]
        for name in ("tl_ready", "tl_tx_d_valid", "tl_tx_h_valid", "tl_rx_credit_vc0",
                     "tl_rx_credit_vc1", "lp_req"):
            assert row[name] == 0, f"{what}: {name} high after edge n+{edge - first}"
    assert trace.rows[last + 2]["tl_ready"] == 1, f"{what}: tl_ready low after edge m+2"
    return first, last


@cocotb.test()
async def test_credit_return_after_reset(dut):
    """After resets of 1, 2 and 5 cycles, tl_ready rises after edge m+2 and exactly the depth comes back."""
    await start(dut)
    trace = PortTrace(dut)
    await wait_cycles(dut, 12)
    for length in (1, 2, 5):
        await reset_pulse(dut, length)
        await wait_cycles(dut, 80)
        first, last = check_reset_edges(trace, f"reset of {length}")
        rise = last + 2
        totals = [0, 0]
        for edge in range(first, len(trace.rows)):
            row = trace.rows[edge]
            for vc in range(2):
                credit = row[f"tl_rx_credit_vc{vc}"]
                assert credit <= 2, f"{credit} credits in one cycle"
                if credit:
                    assert row["tl_ready"] == 1, f"credit with tl_ready low after edge {edge}"
                    assert edge > rise, "credit before tl_ready rose"
                totals[vc] += credit
            assert row["tl_ready"] == (edge >= rise), f"tl_ready {row['tl_ready']} at edge {edge}"
        assert totals == list(RX_DEPTH), f"reset of {length}: credits returned {totals}"

        # Two per cycle from the cycle after tl_ready rose
        for vc in range(2):
            given = [trace.rows[edge][f"tl_rx_credit_vc{vc}"]
                     for edge in range(rise + 1, rise + 1 + RX_DEPTH[vc] // 2)]
            assert given == [2] * (RX_DEPTH[vc] // 2), f"VC {vc} credit pace {given}"

        # Reset again partway through the next return
        await wait_cycles(dut, random.randrange(3, 20))


@cocotb.test()
async def test_reset_pulse_mid_message(dut):
    """A one-cycle reset in mid-message leaves the TX valids low until tl_ready rises."""
    await start(dut)
    trace = PortTrace(dut)
    link = LinkLayer(dut, tx_depth=(16, 16), drain_rate=1.0)
    writes = [message(MSG_WR_REQ, n, 3) for n in range(40)]
    headers = [[(make_hdr(MSG_RD_REQ, tag=n, src=n), 0, 0)] for n in range(200)]
    tasks = [cocotb.start_soon(drive_source(dut, "req_data", writes, rate=1.0)),
             cocotb.start_soon(drive_source(dut, "req_hdr", headers, rate=0.3, single=True))]
    if has_completer(dut):
        responses = [message(MSG_RD_RSP, n, 3) for n in range(40)]
        tasks.append(cocotb.start_soon(drive_source(dut, "cpl_data", responses, rate=1.0)))

    # Wait for a data beat in the middle of a message
    for _ in range(200):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.tl_tx_d_valid.value == 1 and dut.tl_tx_d_sop.value == 0 \
                and dut.tl_tx_d_eop.value == 0:
            break
    else:
        assert False, "no multi-beat message on the data lane"
    await reset_pulse(dut, 1)

    # The sources stand for units that are reset two edges later
    await wait_cycles(dut, 2)
    for task in tasks:
        task.cancel()
    for name in ("req_data_valid", "req_hdr_valid", "cpl_data_valid"):
        getattr(dut, name).value = 0
    await wait_cycles(dut, 20)

    first, last = check_reset_edges(trace, "one-cycle reset")
    assert last == first + 1
    rise = next(edge for edge in range(first, len(trace.rows)) if trace.rows[edge]["tl_ready"])
    assert rise == last + 2, f"tl_ready rose after edge n+{rise - first}"
    for edge in range(first, rise + 1):
        row = trace.rows[edge]
        assert row["tl_tx_d_valid"] == 0 and row["tl_tx_h_valid"] == 0, \
            f"TX valid after edge n+{edge - first}"
    sent_before = len(link.tx_messages["data"]), len(link.tx_messages["hdr"])

    # A message offered after the reset goes out whole
    fresh = [message(MSG_WR_REQ, 900 + n, random.randrange(4)) for n in range(6)]
    fresh_headers = [make_hdr(MSG_RD_REQ, tag=300 + n, src=n) for n in range(6)]
    tasks = [cocotb.start_soon(drive_source(dut, "req_data", fresh, rate=1.0)),
             cocotb.start_soon(drive_source(dut, "req_hdr", [[(h, 0, 0)] for h in fresh_headers],
                                            rate=1.0, single=True))]
    for task in tasks:
        await task
    await wait_cycles(dut, 20)
    assert not link.credit_errors, link.credit_errors[:3]
    assert [beats for _, beats in link.tx_messages["data"][sent_before[0]:]] == fresh
    assert link.tx_messages["hdr"][sent_before[1]:] == fresh_headers


@cocotb.test()
async def test_lp_req_across_reset(dut):
    """A reset in low power clears lp_req at once, and nothing goes out while lp_ack stays high."""
    await start(dut, idle_cycles=6)
    trace = PortTrace(dut)
    link = LinkLayer(dut)
    for length, ack_hold in ((1, 12), (3, 4)):
        # Enter low power
        for _ in range(200):
            await RisingEdge(dut.clk)
            if dut.lp_req.value == 1:
                break
        else:
            assert False, "lp_req never rose"
        await wait_cycles(dut, 2)
        dut.lp_ack.value = 1
        await wait_cycles(dut, 4)
        await ReadOnly()
        assert dut.lp_req.value == 1 and dut.lp_block.value == 1

        # Reset while the link layer is in low power; it keeps lp_ack high
        # for a while after the reset, and a header message waits meanwhile
        await reset_pulse(dut, length)
        hdr = make_hdr(MSG_RD_REQ, tag=length, src=length)
        sent_before = len(link.tx_messages["hdr"])
        offer = cocotb.start_soon(drive_source(dut, "req_hdr", [[(hdr, 0, 0)]], rate=1.0,
                                               single=True))
        await wait_cycles(dut, ack_hold)
        dut.lp_ack.value = 0
        await offer
        await wait_cycles(dut, 10)

        first, last = check_reset_edges(trace, f"reset of {length} in low power")
        ack_fall = next(edge for edge in range(first, len(trace.rows))
                        if trace.rows[edge]["lp_ack"] == 0)
        for edge in range(first, ack_fall + 1):
            row = trace.rows[edge]
            assert row["lp_req"] == 0, f"lp_req high after edge n+{edge - first}"
            assert row["tl_tx_h_valid"] == 0 and row["tl_tx_d_valid"] == 0, \
                f"sent while lp_ack was high, after edge n+{edge - first}"
            if edge >= last + 2:
                assert row["lp_block"] == 1, "lp_block low while lp_ack high"
        assert link.tx_messages["hdr"][sent_before:] == [hdr], "message lost or repeated"

        # The four-phase handshake runs as before: acknowledge, wake, release
        for _ in range(200):
            await RisingEdge(dut.clk)
            if dut.lp_req.value == 1:
                break
        else:
            assert False, "lp_req never rose after the reset"
        dut.lp_ack.value = 1
        await wait_cycles(dut, 2)
        dut.axi_activity.value = 1
        await RisingEdge(dut.clk)
        dut.axi_activity.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await ReadOnly()
        assert dut.lp_req.value == 0 and dut.lp_block.value == 1
        await RisingEdge(dut.clk)
        dut.lp_ack.value = 0
        await wait_cycles(dut, 2)
        await ReadOnly()
        assert dut.lp_block.value == 0
        await RisingEdge(dut.clk)


# Type that the RX queues give a message whose beats cannot be a message
MSG_BROKEN = 7


class Cycles:
    """A cycle count shared by the drivers and monitors of one test."""

    def __init__(self, dut):
        self.now = 0
        cocotb.start_soon(self.run(dut))

    async def run(self, dut):
        while True:
            await RisingEdge(dut.clk)
            self.now += 1


class StreamMonitor:
    """Messages taken from rsp or inb, with the cycle of each beat."""

    def __init__(self, dut, prefix, cycles, ready_rate=1.0):
        self.dut = dut
        self.prefix = prefix
        self.cycles = cycles
        self.ready_rate = ready_rate
        self.messages = []
        self.open = None
        self.errors = []
        cocotb.start_soon(self.run())

    def signal(self, name):
        return int(getattr(self.dut, f"{self.prefix}_{name}").value)

    async def run(self):
        dut = self.dut
        ready = getattr(dut, f"{self.prefix}_ready")
        while True:
            await RisingEdge(dut.clk)
            ready.value = int(random.random() < self.ready_rate)
            await ReadOnly()
            if not (self.signal("valid") and ready.value == 1):
                continue
            now = self.cycles.now
            sop, eop, data = self.signal("sop"), self.signal("eop"), self.signal("data")
            if sop:
                message = {"hdr": self.signal("hdr"), "beats_m1": self.signal("beats_m1"),
                           "data": [data], "cycles": [now]}
                self.messages.append(message)
                # On VC 0 a header-lane message can sit between the beats of a write
                if self.open is None:
                    self.open = None if eop else message
                elif not (self.prefix == "inb" and eop):
                    self.errors.append(f"{self.prefix}: start inside a message in cycle {now}")
            elif self.open is None:
                self.errors.append(f"{self.prefix}: beat outside a message in cycle {now}")
            else:
                self.open["data"].append(data)
                self.open["cycles"].append(now)
                if eop:
                    self.open = None


class RxDriver:
    """Drives the RX lanes within the link layer's credits and records the cycle of every beat."""

    def __init__(self, dut, link, cycles):
        self.dut = dut
        self.link = link
        self.cycles = cycles
        self.data_lane = []
        self.header_lane = []
        self.sent = []
        self.headers = 0

    def add_message(self, vc, beats, gaps=None, sops=None, eops=None, header_at=None):
        """Queues a data-lane message of (hdr, data, be) beats, gaps[i] idle cycles after beat i.

        header_at = (i, hdr) sends a header-lane message in the cycle of beat i."""
        record = {"vc": vc, "beats": beats, "cycles": []}
        for index, (hdr, data, be) in enumerate(beats):
            sop = sops[index] if sops else index == 0
            eop = eops[index] if eops else index == len(beats) - 1
            lane = header_at[1] if header_at and header_at[0] == index else None
            self.data_lane.append((record, vc, int(sop), int(eop), hdr, data, be, lane))
            self.data_lane.extend([None] * (gaps[index] if gaps else 0))
        self.sent.append(record)
        return record

    def add_header(self, hdr):
        self.header_lane.append(hdr)

    def beats_sent(self):
        sent = [self.headers, 0]
        for record in self.sent:
            sent[record["vc"]] += len(record["beats"])
        return sent

    async def run(self):
        dut = self.dut
        while self.data_lane or self.header_lane:
            await RisingEdge(dut.clk)
            dut.lk_rx_d_valid.value = 0
            dut.lk_rx_h_valid.value = 0
            if dut.tl_ready.value != 1:
                continue
            # The link layer model replaces its credit list on a reset
            credit = self.link.rx_credit
            taken = None
            item = self.data_lane[0] if self.data_lane else None
            if self.data_lane and item is None:
                self.data_lane.pop(0)
            elif item is not None and credit[item[1]] > 0:
                self.data_lane.pop(0)
                taken, vc, sop, eop, hdr, data, be, lane = item
                credit[vc] -= 1
                dut.lk_rx_d_valid.value = 1
                dut.lk_rx_d_vc.value = vc
                dut.lk_rx_d_sop.value = sop
                dut.lk_rx_d_eop.value = eop
                dut.lk_rx_d_hdr.value = hdr
                dut.lk_rx_d_data.value = data
                dut.lk_rx_d_be.value = be
                if lane is not None:
                    self.header_lane.insert(0, lane)
            if self.header_lane and credit[0] > 0:
                credit[0] -= 1
                self.headers += 1
                dut.lk_rx_h_valid.value = 1
                dut.lk_rx_h_hdr.value = self.header_lane.pop(0)
            # The monitors read the cycle count in this phase too
            await ReadOnly()
            if taken is not None:
                taken["cycles"].append(self.cycles.now)
        await RisingEdge(dut.clk)
        dut.lk_rx_d_valid.value = 0
        dut.lk_rx_h_valid.value = 0


def with_beats(mtype, tag, length, status, count):
    """A message whose header gives len and status but that has count beats."""
    hdr = make_hdr(mtype, tag=tag, length=length, status=status, src=tag % 1024)
    hdr |= random.getrandbits(128) & ~BEAT_FIELDS
    return [(hdr, random.getrandbits(512), FULL_BE) for _ in range(count)]


def random_header(mtype, tag):
    return make_hdr(mtype, tag=tag) | (random.getrandbits(128) & ~BEAT_FIELDS)


async def settle(dut, link, driver):
    """Waits for the queues to drain and checks that every beat gave its credit back."""
    await wait_cycles(dut, 200)
    sent = driver.beats_sent()
    for vc in range(2):
        assert link.rx_total[vc] == RX_DEPTH[vc] + sent[vc], \
            f"VC {vc}: {link.rx_total[vc]} credits for {sent[vc]} beats"


def check_messages(monitor, expected, fields):
    """expected holds (type, beats_m1, beats) per message, beats_m1 None where it is undefined."""
    for index, (got, (mtype, beats_m1, beats)) in enumerate(zip(monitor.messages, expected)):
        what = f"{monitor.prefix} message {index}"
        assert got["hdr"] & 7 == mtype, f"{what}: type {got['hdr'] & 7}, expected {mtype}"
        assert got["hdr"] & fields & ~7 == beats[0][0] & fields & ~7, f"{what}: header"
        if beats_m1 is not None:
            assert got["beats_m1"] == beats_m1, \
                f"{what}: beats_m1 {got['beats_m1']} for a message of {beats_m1 + 1} beats"
        if beats[0][1] is not None:
            assert got["data"] == [data for _, data, _ in beats], f"{what}: data"
    assert not monitor.errors, monitor.errors[:3]
    assert len(monitor.messages) == len(expected), \
        f"{len(monitor.messages)} messages at {monitor.prefix}, expected {len(expected)}"


@cocotb.test()
async def test_rx_response_beats(dut):
    """Responses whose beats do not fit their header reach the matcher whole with the real count."""
    await start(dut)
    link = LinkLayer(dut)
    cycles = Cycles(dut)
    monitor = StreamMonitor(dut, "rsp", cycles, ready_rate=0.8)
    driver = RxDriver(dut, link, cycles)
    # Type, len, status and beats. All but the last two are misfits.
    cases = [(MSG_RD_RSP, 0, 0, 3), (MSG_RD_RSP, 0, 1, 4), (MSG_RD_RSP, 0, 2, 4),
             (MSG_RD_RSP, 0, 3, 4), (MSG_WR_RSP, 0, 0, 4), (MSG_RD_RSP, 3, 0, 2),
             (MSG_RD_RSP, 1, 0, 4), (MSG_RD_RSP, 3, 0, 1), (MSG_DRAIN_ANSWER, 0, 0, 2),
             (MSG_WR_RSP, 0, 0, 2), (MSG_DRAIN_ANSWER, 0, 0, 1), (MSG_RD_RSP, 2, 0, 3)]
    expected = []
    for tag, (mtype, length, status, count) in enumerate(cases):
        beats = with_beats(mtype, tag, length, status, count)
        driver.add_message(1, beats, gaps=[random.choice((0, 0, 2)) for _ in beats])
        expected.append((mtype, count - 1, beats))
    await driver.run()
    await settle(dut, link, driver)
    check_messages(monitor, expected, RSP_FIELDS)


@cocotb.test()
async def test_rx_broken_framing(dut):
    """Messages of more than four beats, a stray beat without sop and a sop inside a message
    reach the matcher as whole messages of type 7, and the messages around them are kept."""
    await start(dut)
    link = LinkLayer(dut)
    cycles = Cycles(dut)
    monitor = StreamMonitor(dut, "rsp", cycles, ready_rate=0.8)
    driver = RxDriver(dut, link, cycles)
    expected = []
    for tag, (mtype, length, count) in enumerate(((MSG_RD_RSP, 3, 5), (MSG_WR_RSP, 0, 7),
                                                  (MSG_RD_RSP, 3, 4))):
        beats = with_beats(mtype, tag, length, 0, count)
        driver.add_message(1, beats, gaps=[random.choice((0, 0, 2)) for _ in beats])
        expected.append((MSG_BROKEN if count > 4 else mtype, count - 1 if count <= 4 else None,
                         beats))
    stray = with_beats(MSG_WR_RSP, 40, 0, 0, 1)
    driver.add_message(1, stray, sops=[0], eops=[1])
    expected.append((MSG_BROKEN, None, stray))
    cut = with_beats(MSG_RD_RSP, 41, 1, 0, 2) + with_beats(MSG_RD_RSP, 42, 0, 0, 1)
    driver.add_message(1, cut, sops=[1, 0, 1], eops=[0, 0, 1])
    expected.append((MSG_BROKEN, None, cut))
    tail = with_beats(MSG_RD_RSP, 43, 1, 0, 2)
    driver.add_message(1, tail)
    expected.append((MSG_RD_RSP, 1, tail))
    # A message longer than the whole queue still drains
    long = with_beats(MSG_RD_RSP, 44, 3, 0, RX_DEPTH[1] + 6)
    driver.add_message(1, long)
    expected.append((MSG_BROKEN, None, long))
    await driver.run()
    await settle(dut, link, driver)
    check_messages(monitor, expected, RSP_FIELDS)


@cocotb.test()
async def test_rx_inbound_write_beats(dut):
    """Inbound writes whose beats are not len+1, one-beat requests sent with more beats and a
    write on the header lane reach the completer whole with type 7, so that it drops them.
    Requests around them pass unchanged. The requester build drops and counts every one."""
    await start(dut)
    link = LinkLayer(dut)
    cycles = Cycles(dut)
    monitor = StreamMonitor(dut, "inb", cycles, ready_rate=0.8)
    driver = RxDriver(dut, link, cycles)
    dropped = [0]

    async def count_drops():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            dropped[0] += int(dut.inbound_dropped.value)

    cocotb.start_soon(count_drops())
    cases = [(MSG_WR_REQ, 0, 3), (MSG_WR_REQ, 3, 2), (MSG_WR_REQ, 1, 1), (MSG_WR_REQ, 2, 4),
             (MSG_WR_REQ, 3, 5), (MSG_DRAIN_MARKER, 0, 2), (MSG_RD_REQ, 0, 3), (MSG_WR_REQ, 0, 1),
             (MSG_WR_REQ, 3, 4)]
    expected = []
    for tag, (mtype, length, count) in enumerate(cases):
        beats = with_beats(mtype, tag, length, 0, count)
        fits = count == (length + 1 if mtype == MSG_WR_REQ else 1)
        expected.append((mtype if fits else MSG_BROKEN, count - 1 if fits else None, beats))
        # A read request on the header lane arrives while a message is open
        header_at = None
        if count > 1:
            read = random_header(MSG_RD_REQ, 100 + tag)
            header_at = (count - 2, read)
            expected.append((MSG_RD_REQ, 0, [(read, None, None)]))
        driver.add_message(0, beats, gaps=[random.choice((0, 1, 3)) for _ in beats],
                           header_at=header_at)
    await driver.run()

    # A write request on the header lane has no data beats
    lane_write = random_header(MSG_WR_REQ, 200) & ~(3 << 42)
    driver.add_header(lane_write)
    expected.append((MSG_BROKEN, None, [(lane_write, None, None)]))
    await driver.run()
    await settle(dut, link, driver)
    if not has_completer(dut):
        assert monitor.messages == []
        assert dropped[0] == len(driver.sent) + driver.headers, f"dropped {dropped[0]}"
        return
    check_messages(monitor, expected, REQ_FIELDS)


@cocotb.test()
async def test_rx_idle_between_beats(dut):
    """Valid messages with idle cycles between their beats pass whole, and a multi-beat message
    leaves its queue only after its last beat has arrived."""
    await start(dut)
    link = LinkLayer(dut)
    cycles = Cycles(dut)
    monitors = {1: StreamMonitor(dut, "rsp", cycles, ready_rate=0.9),
                0: StreamMonitor(dut, "inb", cycles, ready_rate=0.9)}
    driver = RxDriver(dut, link, cycles)
    for tag in range(80):
        vc = random.choice((0, 1))
        if vc:
            mtype = random.choice((MSG_RD_RSP, MSG_RD_RSP, MSG_WR_RSP, MSG_DRAIN_ANSWER))
            beats = message(mtype, tag, random.randrange(4), random.choice((0, 0, 0, 1)))
        else:
            beats = message(MSG_WR_REQ, tag, random.randrange(4))
        driver.add_message(vc, beats, gaps=[random.choice((0, 1, 2, 5, 9)) for _ in beats])
    await driver.run()
    await settle(dut, link, driver)
    for vc, fields in ((1, RSP_FIELDS), (0, REQ_FIELDS)):
        records = [record for record in driver.sent if record["vc"] == vc]
        monitor = monitors[vc]
        if vc == 0 and not has_completer(dut):
            assert monitor.messages == []
            continue
        check_messages(monitor, [(beats[0][0] & 7, len(beats) - 1, beats)
                                 for beats in (record["beats"] for record in records)], fields)
        for record, got in zip(records, monitor.messages):
            assert got["cycles"][0] > record["cycles"][-1], \
                f"VC {vc}: first beat out in cycle {got['cycles'][0]}, " \
                f"last beat in at {record['cycles'][-1]}"


@cocotb.test()
async def test_rx_back_to_back(dut):
    """Whole messages back to back on the data lane leave at one beat per cycle with no bubble."""
    await start(dut)
    link = LinkLayer(dut)
    cycles = Cycles(dut)
    monitors = {1: StreamMonitor(dut, "rsp", cycles), 0: StreamMonitor(dut, "inb", cycles)}
    await wait_cycles(dut, 60)
    for vc, count in ((1, 48), (0, 24)):
        if vc == 0 and not has_completer(dut):
            break
        monitor = monitors[vc]
        driver = RxDriver(dut, link, cycles)
        lengths = [3] * (count // 2) + [random.randrange(4) for _ in range(count // 2)]
        for tag, length in enumerate(lengths):
            driver.add_message(vc, message(MSG_RD_RSP if vc else MSG_WR_REQ, tag, length))
        before = len(monitor.messages)
        await driver.run()
        await wait_cycles(dut, 40)
        sent = [cycle for record in driver.sent for cycle in record["cycles"]]
        assert sent == list(range(sent[0], sent[0] + len(sent))), \
            f"VC {vc}: the link waited for credit"
        got = monitor.messages[before:]
        assert len(got) == count, f"VC {vc}: {len(got)} messages"
        out = [cycle for message_got in got for cycle in message_got["cycles"]]
        assert out == list(range(out[0], out[0] + len(out))), \
            f"VC {vc}: {len(out)} beats took {out[-1] - out[0] + 1} cycles"
        for record, message_got in zip(driver.sent, got):
            assert message_got["data"] == [data for _, data, _ in record["beats"]]
            assert message_got["beats_m1"] == len(record["beats"]) - 1


@cocotb.test()
async def test_rx_verdicts_wait_for_reader(dut):
    """Multi-beat messages that pile up behind a stalled reader keep their own counts and types,
    fits and misfits alike, and leave in order once the reader takes them."""
    await start(dut)
    link = LinkLayer(dut)
    cycles = Cycles(dut)
    monitors = {1: StreamMonitor(dut, "rsp", cycles, ready_rate=0.0),
                0: StreamMonitor(dut, "inb", cycles, ready_rate=0.0)}
    driver = RxDriver(dut, link, cycles)
    expected = {0: [], 1: []}

    # Two-beat responses fill most of VC 1, one in four with a header that asks for other beats
    for tag in range(28):
        length = 1 if tag % 4 else random.choice((0, 2, 3))
        beats = with_beats(MSG_RD_RSP, tag, length, 0, 2)
        driver.add_message(1, beats, gaps=[random.choice((0, 0, 1)) for _ in beats])
        expected[1].append((MSG_RD_RSP, 1, beats))

    # Two-beat requests fill most of VC 0, and only a write with len 1 fits
    for tag in range(14):
        mtype = MSG_RD_REQ if tag % 5 == 4 else MSG_WR_REQ
        length = 1 if tag % 3 else random.choice((0, 2, 3))
        beats = with_beats(mtype, 50 + tag, length, 0, 2)
        driver.add_message(0, beats, gaps=[random.choice((0, 0, 1)) for _ in beats])
        fits = mtype == MSG_WR_REQ and length == 1
        expected[0].append((mtype if fits else MSG_BROKEN, 1 if fits else None, beats))

    await driver.run()
    await wait_cycles(dut, 20)
    for monitor in monitors.values():
        assert monitor.messages == [], f"{monitor.prefix} taken while its ready was low"
    for monitor in monitors.values():
        monitor.ready_rate = 0.6
    await settle(dut, link, driver)
    check_messages(monitors[1], expected[1], RSP_FIELDS)
    if has_completer(dut):
        check_messages(monitors[0], expected[0], REQ_FIELDS)
    else:
        assert monitors[0].messages == []
