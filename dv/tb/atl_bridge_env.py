"""Bridge-build environment: far requesters on the link, local memory on m_axi, and APB probing."""

import hashlib
import os
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

from atl_defs import BEAT_BYTES, Header, MsgType, RspStatus, message_beats, message_credits, message_vc
from atl_env import SRC_NODE, Env
from atl_link_model import LinkModel, Message
from atl_remote_node import FULL_STROBE, merge

TOP = os.environ.get("ATL_TOP", "atl_bridge_top")
BRIDGE = TOP == "atl_bridge_top"
LOCAL_BASE = 0x2_0000_0000
LOCAL_MEMORY_BYTES = 1 << 22
FAR_SOURCES = (0x031, 0x132, 0x233, 0x0A4)
AXI_SLVERR = 2
AXI_DECERR = 3


def line_seed(addr):
    digest = hashlib.blake2b(f"local:{addr:x}".encode(), digest_size=BEAT_BYTES).digest()
    return int.from_bytes(digest, "little")


class BridgeLink(LinkModel):
    """The shared link model, extended with VC 1 messages from the completer."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.completer_listeners = []

    def reset_state(self):
        super().reset_state()
        self.vc1_pending = deque()

    def sample(self, cycle):
        if not int(self.dut.tl_ready.value):
            self.vc1_pending.clear()
        super().sample(cycle)

    def sample_data_beat(self, cycle):
        dut = self.dut
        sop = int(dut.tl_tx_d_sop.value)
        vc = int(dut.tl_tx_d_vc.value)
        if not sop and (self.tx_open is None or self.tx_open.vc == 0):
            super().sample_data_beat(cycle)
            return
        if sop and vc == 0:
            super().sample_data_beat(cycle)
            return

        eop = int(dut.tl_tx_d_eop.value)
        data = int(dut.tl_tx_d_data.value)
        strobe = int(dut.tl_tx_d_be.value)
        self.tx_beats[vc] += 1
        if sop:
            if self.tx_open is not None:
                self.env.fail(f"new message started inside another on the TX data lane at cycle {cycle}")
            word = int(dut.tl_tx_d_hdr.value)
            header = Header.unpack(word)
            self.check_reserved(word, cycle)
            if message_vc(header) != vc:
                self.env.fail(f"type {header.mtype} sent on VC {vc} at cycle {cycle}")
            self.take_credits(vc, message_credits(header), cycle)
            self.tx_open = Message(header, [], vc, cycle, self.next_order(), raw_header=word)
            self.vc1_pending.append(self.tx_open)
        message = self.tx_open
        if vc != message.vc:
            self.env.fail(f"VC changed inside a message at cycle {cycle}")
        message.beats.append((data, strobe))
        expected = max(1, message_beats(message.header))
        if eop != (len(message.beats) == expected):
            self.env.fail(f"eop={eop} on beat {len(message.beats)} of a {expected}-beat message at cycle {cycle}")
        if eop or len(message.beats) >= expected:
            message.complete = True
            self.tx_open = None

    def deliver(self, cycle):
        super().deliver(cycle)
        while self.vc1_pending and self.vc1_pending[0].complete:
            message = self.vc1_pending.popleft()
            self.credit_pipe.append((cycle + self.credit_latency, 1, message_credits(message.header)))
            for listener in self.completer_listeners:
                listener(message, cycle)


@dataclass
class Inbound:
    src: int
    tag: int
    gen: int
    session: int
    mtype: int
    addr: int = 0
    beats: int = 1
    tclass: int = 0
    prot: int = 0
    marker: int = 0
    wdata: list = field(default_factory=list)
    wstrb: list = field(default_factory=list)
    post_cycle: int = 0
    arrival_cycle: int = None
    arrival: int = None
    expected: list = None
    status: int = RspStatus.OKAY
    allowed_status: frozenset = None
    before: list = None
    issued: bool = False
    answered_cycle: int = None
    dst: int = SRC_NODE

    def header(self):
        return Header(mtype=self.mtype, tag=self.tag, gen=self.gen, session=self.session, src=self.src,
                      dst=self.dst, tclass=self.tclass, len=self.beats - 1 if self.mtype != MsgType.DRAIN_MARKER else 0,
                      marker=self.marker, prot=self.prot,
                      addr=self.addr if self.mtype != MsgType.DRAIN_MARKER else 0)


class FarNode:
    """Requesters on other nodes that send inbound requests and check every answer.

    Each source keeps to its own address range, so the expected read data is
    the source's own writes applied in arrival order.
    """

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.reference = {}
        self.unknown = set()
        self.plan = {}
        self.next_tag = {src: 0 for src in FAR_SOURCES}
        self.gen = {}
        self.open = {}
        self.reset()

    def reset(self):
        # The reference takes a write at its arrival, but a reset can drop it
        # before or while it is written to local memory, so its lines are unknown
        for request in self.open.values():
            if request.mtype == MsgType.WR_REQ and request.arrival is not None:
                self.unknown.update(request.addr + index * BEAT_BYTES for index in range(request.beats))

        # Tag counters run on across a reset of the block, as the far nodes were not reset
        self.open = {}
        self.issue_queue = {}
        self.arrivals = 0
        self.answered = []
        self.markers_open = {}
        self.sent = 0
        self.session = {src: 3 for src in FAR_SOURCES}
        self.pre_reset = set()

    def region(self, src):
        return FAR_SOURCES.index(src) * (LOCAL_MEMORY_BYTES // len(FAR_SOURCES)) // 2

    def line(self, addr):
        if addr in self.reference:
            return self.reference[addr]
        return line_seed(LOCAL_BASE + addr)

    def allocate(self, src):
        for _ in range(512):
            tag = self.next_tag[src]
            self.next_tag[src] = (tag + 1) % 512
            if (src, tag) not in self.open:
                gen = (self.gen.get((src, tag), 0) + 1) % 16
                self.gen[(src, tag)] = gen
                return tag, gen
        raise AssertionError(f"source {src:#x} has no free tag")

    def random_address(self, src, beats, lines=256):
        line = self.rng.randrange(lines - beats + 1)
        line -= line % 64 if line % 64 > 64 - beats else 0
        return self.region(src) + line * BEAT_BYTES

    def read(self, src, addr, beats, tclass=0, prot=0):
        tag, gen = self.allocate(src)
        request = Inbound(src, tag, gen, self.session[src], MsgType.RD_REQ, addr, beats, tclass, prot)
        return self.post(request)

    def write(self, src, addr, beats, tclass=0, prot=0, strobes=None):
        tag, gen = self.allocate(src)
        request = Inbound(src, tag, gen, self.session[src], MsgType.WR_REQ, addr, beats, tclass, prot)
        request.wdata = [self.rng.getrandbits(512) for _ in range(beats)]
        request.wstrb = strobes or [FULL_STROBE if self.rng.random() < 0.7 else self.rng.getrandbits(64)
                                    for _ in range(beats)]
        return self.post(request)

    def marker(self, src, number):
        tag, gen = self.allocate(src)
        request = Inbound(src, tag, gen, self.session[src], MsgType.DRAIN_MARKER, marker=number)
        return self.post(request)

    def post(self, request):
        request.dst = self.env.src_node
        request.post_cycle = self.env.cycle
        self.open[(request.src, request.tag)] = request
        self.sent += 1
        if request.mtype == MsgType.WR_REQ:
            beats = list(zip(request.wdata, request.wstrb))
            message = Message(request.header(), beats, 0)
        else:
            message = Message(request.header(), [], 0)
        message.note = "inbound"
        message.request = request
        self.env.link.send(message)
        return request

    def busy_lines(self, write):
        """Lines that an open request of the other kind touches."""
        lines = set()
        for request in self.open.values():
            if (request.mtype == MsgType.WR_REQ) != write and request.mtype != MsgType.DRAIN_MARKER:
                lines.update(request.addr + index * BEAT_BYTES for index in range(request.beats))
        return lines

    def random_request(self, src=None, write_share=0.4, max_beats=4, lines=256):
        # A read and a write of one line are kept apart while either is open,
        # because AXI leaves their order free at local memory
        src = self.rng.choice(FAR_SOURCES) if src is None else src
        write = self.rng.random() < write_share
        busy = self.busy_lines(write)
        for _ in range(20):
            beats = self.rng.randint(1, max_beats)
            addr = self.random_address(src, beats, lines)
            if not any(addr + index * BEAT_BYTES in busy for index in range(beats)):
                return self.write(src, addr, beats) if write else self.read(src, addr, beats)
        return None

    # Arrival at the block, in VC 0 order

    def on_arrival(self, message, cycle):
        request = getattr(message, "request", None)
        if request is None:
            self.env.fail(f"VC 0 message that no far source posted at cycle {cycle}")
            return
        self.open.setdefault((request.src, request.tag), request)
        request.arrival_cycle = cycle
        self.arrivals += 1
        request.arrival = self.arrivals
        if request.mtype == MsgType.DRAIN_MARKER:
            # The requests themselves, not their tags, because a source may reuse a tag before the answer
            request.before = [other for other in self.open.values()
                              if other.src == request.src and other.arrival is not None and other is not request
                              and other.mtype != MsgType.DRAIN_MARKER]
            return
        behavior = self.plan.get(request.addr, ("okay",))
        kind = behavior[0]
        if kind == "okay":
            request.status = RspStatus.OKAY
        elif kind == "slverr":
            request.status = RspStatus.SLVERR
        elif kind == "decerr":
            request.status = RspStatus.DECERR
        elif kind == "late":
            request.status = RspStatus.TIMEOUT
        if request.mtype == MsgType.RD_REQ:
            lines = [request.addr + index * BEAT_BYTES for index in range(request.beats)]
            if any(line in self.unknown for line in lines):
                request.expected = None
            else:
                request.expected = [self.line(line) for line in lines]
        else:
            for index in range(request.beats):
                line = request.addr + index * BEAT_BYTES
                if kind == "okay":
                    self.reference[line] = merge(self.line(line), request.wdata[index], request.wstrb[index])
                else:
                    # A failed or timed-out write may or may not have reached memory
                    self.unknown.add(line)
        self.issue_queue.setdefault((request.src & 0xFF, request.mtype == MsgType.WR_REQ), deque()).append(request)

    # Answers from the completer

    def on_response(self, message, cycle):
        header = message.header
        key = (header.dst, header.tag)
        request = self.open.get(key)
        where = f"{MsgType(header.mtype).name if header.mtype in list(MsgType) else header.mtype} to source " \
                f"{header.dst:#x} tag {header.tag}"
        if request is None or request.arrival is None:
            self.env.fail(f"{where} at cycle {cycle} answers no open inbound request")
            return
        expected_type = {MsgType.RD_REQ: MsgType.RD_RSP, MsgType.WR_REQ: MsgType.WR_RSP,
                         MsgType.DRAIN_MARKER: MsgType.DRAIN_ANSWER}[request.mtype]
        problems = []
        if header.mtype != expected_type:
            problems.append(f"type {header.mtype} instead of {expected_type}")
        if header.src != self.env.src_node:
            problems.append(f"src {header.src:#x} instead of {self.env.src_node:#x}")
        for name in ("gen", "session", "tclass", "marker"):
            if getattr(header, name) != getattr(request, name):
                problems.append(f"{name} {getattr(header, name)} instead of {getattr(request, name)}")
        if request.mtype != MsgType.DRAIN_MARKER:
            if header.len != request.beats - 1:
                problems.append(f"len {header.len} instead of {request.beats - 1}")
            allowed = request.allowed_status or {request.status}
            if header.status not in allowed:
                problems.append(f"status {header.status} instead of {sorted(allowed)}")
        if header.addr:
            problems.append("address not zero in a response")
        if request.mtype == MsgType.RD_REQ:
            if header.status == RspStatus.OKAY:
                if len(message.beats) != request.beats:
                    problems.append(f"{len(message.beats)} data beats for {request.beats}")
                elif request.expected is not None:
                    for index, (data, _) in enumerate(message.beats):
                        if data != request.expected[index]:
                            problems.append(f"data beat {index} differs from local memory")
                            break
            elif len(message.beats) != 1:
                problems.append(f"error read response with {len(message.beats)} beats")
        elif len(message.beats) != 1:
            problems.append(f"{len(message.beats)} beats")
        if request.mtype == MsgType.DRAIN_MARKER:
            waiting = sorted(other.tag for other in request.before if other.answered_cycle is None)
            if waiting:
                problems.append(f"answered while {len(waiting)} earlier requests are open, first tag {waiting[0]}")
        if problems:
            self.env.fail(f"{where} at cycle {cycle}: " + "; ".join(problems))
        request.answered_cycle = cycle
        del self.open[key]
        self.answered.append(request)

    def outstanding(self):
        return list(self.open.values())


class LocalMemory:
    """Hand-driven AXI4 slave on m_axi with latency, error and reordering per address.

    Same-ID responses keep their channel's order, as AXI requires. Reads and
    writes are scheduled independently, so a B can pass an earlier R.
    """

    def __init__(self, env, read_latency=(5, 40), write_latency=(5, 40), ready=1.0):
        self.env = env
        self.dut = env.dut
        self.rng = env.rng
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.ready = ready
        self.plan = env.far.plan
        self.late_delay = 0
        self.gaps = 0.0
        self.memory = {}
        self.reset()
        cocotb.start_soon(self.run())

    def reset(self):
        self.reads = []
        self.writes = []
        self.aw_waiting = deque()
        self.w_bursts = deque()
        self.w_beats = []
        self.last_due = {}
        self.r_current = None
        self.r_index = 0
        self.b_current = None
        self.r_shown = False
        self.b_shown = False
        self.sequence = 0
        self.accepted = 0
        self.overtakes = 0

    def line(self, addr):
        return self.memory.get(addr, line_seed(addr))

    def schedule(self, queue, channel, axi_id, latency, extra):
        due = self.env.cycle + self.rng.randint(*latency) + extra
        due = max(due, self.last_due.get((channel, axi_id), 0) + 1)
        self.last_due[(channel, axi_id)] = due
        self.sequence += 1
        return due, self.sequence

    def outcome(self, addr):
        kind = self.plan.get(addr - LOCAL_BASE, ("okay",))
        if kind[0] == "slverr":
            return AXI_SLVERR, 0
        if kind[0] == "decerr":
            return AXI_DECERR, 0
        if kind[0] == "late":
            return 0, self.late_delay
        if kind[0] == "beats":
            # RRESP of each beat of a read, such as one bad beat inside an OKAY burst
            return tuple(kind[1]), 0
        return 0, 0

    async def run(self):
        dut = self.dut
        for name in ("m_axi_arready", "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_bvalid",
                     "m_axi_rlast"):
            getattr(dut, name).value = 0
        take = {"ar": False, "aw": False, "w": False, "r": False, "b": False}
        while True:
            await RisingEdge(dut.clk)

            # Reset from the rst_n of the block, sampled at this edge. The
            # environment's reset flag is set only after the first reset edge,
            # so a one-cycle pulse would never reach local memory through it.
            in_reset = str(dut.rst_n.value) != "1"
            if in_reset:
                self.reset()
                take = dict.fromkeys(take, False)
            if take["r"]:
                self.r_shown = False
                self.r_index += 1
                if self.r_index > self.r_current[3]:
                    self.reads.remove(self.r_current)
                    self.r_current = None
            if take["b"]:
                self.b_shown = False
                if any(read[2] == self.b_current[2] and read[1] < self.b_current[1] for read in self.reads):
                    self.overtakes += 1
                self.writes.remove(self.b_current)
                self.b_current = None

            for name in ("arready", "awready", "wready"):
                getattr(dut, f"m_axi_{name}").value = int(not in_reset and self.rng.random() < self.ready)

            if self.r_current is None:
                ready = [item for item in self.reads if item[0] <= self.env.cycle and self.head_of(item, self.reads)]
                if ready:
                    self.r_current = min(ready)
                    self.r_index = 0
            # With gaps, RVALID and BVALID may stay low for a cycle, between the beats of a burst too, but
            # never drop once shown until taken
            self.r_shown = self.r_current is not None and (self.r_shown or not self.gaps
                                                           or self.rng.random() >= self.gaps)
            if self.r_shown:
                _, _, axi_id, arlen, addr, resp = self.r_current
                if isinstance(resp, tuple):
                    resp = resp[self.r_index]
                dut.m_axi_rvalid.value = 1
                dut.m_axi_rid.value = axi_id
                dut.m_axi_rdata.value = self.line(addr + self.r_index * BEAT_BYTES) if resp == 0 else 0
                dut.m_axi_rresp.value = resp
                dut.m_axi_rlast.value = int(self.r_index == arlen)
            else:
                dut.m_axi_rvalid.value = 0
                dut.m_axi_rlast.value = 0

            if self.b_current is None:
                ready = [item for item in self.writes if item[0] <= self.env.cycle and self.head_of(item, self.writes)]
                if ready:
                    self.b_current = min(ready)
            self.b_shown = self.b_current is not None and (self.b_shown or not self.gaps
                                                           or self.rng.random() >= self.gaps)
            if self.b_shown:
                dut.m_axi_bvalid.value = 1
                dut.m_axi_bid.value = self.b_current[2]
                dut.m_axi_bresp.value = self.b_current[5]
            else:
                dut.m_axi_bvalid.value = 0

            await FallingEdge(dut.clk)
            take = dict.fromkeys(take, False)
            if in_reset:
                continue
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                addr = int(dut.m_axi_araddr.value)
                resp, extra = self.outcome(addr)
                due, sequence = self.schedule(self.reads, "r", int(dut.m_axi_arid.value), self.read_latency, extra)
                self.reads.append((due, sequence, int(dut.m_axi_arid.value), int(dut.m_axi_arlen.value), addr, resp))
                self.accepted += 1
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.aw_waiting.append((int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                                        int(dut.m_axi_awlen.value)))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self.w_beats.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value)))
                if int(dut.m_axi_wlast.value):
                    self.w_bursts.append(self.w_beats)
                    self.w_beats = []
            while self.aw_waiting and self.w_bursts:
                self.finish_write()
            take["r"] = self.r_shown and bool(int(dut.m_axi_rready.value))
            take["b"] = self.b_shown and bool(int(dut.m_axi_bready.value))

    def finish_write(self):
        axi_id, addr, awlen = self.aw_waiting.popleft()
        beats = self.w_bursts.popleft()
        resp, extra = self.outcome(addr)
        if resp == 0:
            for index, (data, strobe) in enumerate(beats):
                line = addr + index * BEAT_BYTES
                self.memory[line] = merge(self.line(line), data, strobe)
        due, sequence = self.schedule(self.writes, "b", axi_id, self.write_latency, extra)
        self.writes.append((due, sequence, axi_id, awlen, addr, resp))
        self.accepted += 1

    @staticmethod
    def head_of(item, queue):
        return all(other[1] >= item[1] for other in queue if other[2] == item[2])

    def idle(self):
        return not self.reads and not self.writes


class MasterMonitor:
    """Checks every m_axi request against the inbound request it carries."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.w_expected = deque()
        self.w_seen = deque()
        self.ar_count = 0
        self.aw_count = 0

    def reset(self):
        self.w_expected.clear()
        self.w_seen.clear()

    def pop(self, axi_id, write, addr, axlen, cycle):
        queue = self.env.far.issue_queue.get((axi_id, write))
        channel = "AW" if write else "AR"
        if not queue:
            self.env.fail(f"m_axi {channel} id {axi_id} addr {addr:#x} at cycle {cycle} carries no inbound request")
            return None
        request = queue.popleft()
        problems = []
        if addr != LOCAL_BASE + request.addr:
            problems.append(f"address {addr:#x} instead of {LOCAL_BASE + request.addr:#x}")
        if axlen != request.beats - 1:
            problems.append(f"length {axlen} instead of {request.beats - 1}")
        if problems:
            self.env.fail(f"m_axi {channel} id {axi_id} at cycle {cycle} (source {request.src:#x} tag {request.tag}): "
                          + "; ".join(problems))
        request.issued = True
        return request

    def sample(self, cycle):
        dut = self.dut
        for prefix, write in (("ar", False), ("aw", True)):
            if int(getattr(dut, f"m_axi_{prefix}valid").value) and int(getattr(dut, f"m_axi_{prefix}ready").value):
                size = int(getattr(dut, f"m_axi_{prefix}size").value)
                burst = int(getattr(dut, f"m_axi_{prefix}burst").value)
                if size != 6 or burst != 1:
                    self.env.fail(f"m_axi {prefix.upper()} with size {size} burst {burst} at cycle {cycle}")
                request = self.pop(int(getattr(dut, f"m_axi_{prefix}id").value), write,
                                   int(getattr(dut, f"m_axi_{prefix}addr").value),
                                   int(getattr(dut, f"m_axi_{prefix}len").value), cycle)
                if write:
                    self.aw_count += 1
                    if request is not None:
                        self.w_expected.append(request)
                else:
                    self.ar_count += 1
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            self.w_seen.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value), int(dut.m_axi_wlast.value)))
        while self.w_expected and len(self.w_seen) >= self.w_expected[0].beats:
            self.check_write(self.w_expected.popleft(), cycle)

    def check_write(self, request, cycle):
        for index in range(request.beats):
            data, strobe, last = self.w_seen.popleft()
            if strobe != request.wstrb[index] or merge(0, data, strobe) != merge(0, request.wdata[index], strobe):
                self.env.fail(f"m_axi W beat {index} of source {request.src:#x} tag {request.tag} differs "
                              f"from the inbound write at cycle {cycle}")
            if last != int(index == request.beats - 1):
                self.env.fail(f"m_axi WLAST={last} on beat {index} of {request.beats} at cycle {cycle}")


def known_value(signal_value, may_be_unknown=0):
    """The value of a bus, with the unknown bits that may_be_unknown allows read as 0."""
    text = str(signal_value)
    unknown = 0
    for index, bit in enumerate(reversed(text)):
        if bit not in "01":
            unknown |= 1 << index
    if unknown & ~may_be_unknown:
        raise ValueError(f"unknown bits {unknown:#x} in {text}")
    return int("".join(bit if bit in "01" else "0" for bit in text), 2)


class ApbProbe:
    """APB4 accesses driven by hand, returning data, PSLVERR and the wait states."""

    def __init__(self, dut):
        self.dut = dut

    async def access(self, addr, write=False, data=0, strobe=0xF, limit=64, may_be_unknown=0):
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strobe if write else 0
        dut.apb_pprot.value = 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        waits = 0
        while True:
            await FallingEdge(dut.clk)
            if int(dut.apb_pready.value):
                value = known_value(dut.apb_prdata.value, may_be_unknown)
                error = bool(int(dut.apb_pslverr.value))
                break
            waits += 1
            if waits >= limit:
                value, error = None, None
                break
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return value, error, waits

    async def read(self, addr, may_be_unknown=0):
        return await self.access(addr, may_be_unknown=may_be_unknown)

    async def write(self, addr, data, strobe=0xF):
        return await self.access(addr, True, data, strobe)


class BridgeEnv(Env):
    """The shared environment on either top, with the far requesters and local memory of the bridge build."""

    def __init__(self, dut, seed=1, tx_depth=(64, 64), memory="ram", local_ready=1.0,
                 read_latency=(5, 40), write_latency=(5, 40)):
        super().__init__(dut, seed, tx_depth)
        self.bridge = BRIDGE
        self.link = BridgeLink(dut, self, tx_depth, self.rng)
        self.link.tx_listeners.append(self.on_link_transmit)
        self.link.rx_listeners.append(self.on_link_receive)
        self.link.completer_listeners.append(self.on_completer_transmit)
        self.far = FarNode(self)
        self.probe = ApbProbe(dut)
        self.power = PowerMonitor(self)
        self.master = None
        self.local = None
        self.ram = None
        self.local_epoch_ticks = 105
        if self.bridge:
            self.master = MasterMonitor(self)
            if memory == "ram":
                self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                                  size=LOCAL_MEMORY_BYTES)
                for name in ("write_if", "read_if"):
                    getattr(self.ram, name).log.setLevel("WARNING")
            else:
                self.local = LocalMemory(self, read_latency, write_latency, local_ready)
        cocotb.start_soon(self.watch())

    async def watch(self):
        while True:
            await FallingEdge(self.dut.clk)
            # The clock starts low, and the outputs have no value before the
            # first rising edge has sampled rst_n
            if self.cycle == 0:
                continue
            if self.in_reset:
                self.check_quiet_master()
                continue
            self.power.sample(self.cycle)
            if self.master is not None:
                self.master.sample(self.cycle)

    def check_quiet_master(self):
        if not self.bridge:
            return
        dut = self.dut
        for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid"):
            if int(getattr(dut, name).value):
                self.fail(f"{name} high in reset")

    def check_quiet_in_reset(self):
        super().check_quiet_in_reset()
        if int(self.dut.tl_tx_d_valid.value) or int(self.dut.tl_tx_h_valid.value):
            self.fail("message sent in reset")

    def on_link_receive(self, message, cycle):
        if message.vc == 0 and getattr(message, "note", "") == "inbound":
            if self.bridge:
                self.far.on_arrival(message, cycle)
            else:
                self.model.on_inbound_request()
                self.far.open.pop((message.header.src, message.header.tag), None)
            return
        super().on_link_receive(message, cycle)

    def on_completer_transmit(self, message, cycle):
        if not self.bridge:
            self.fail(f"VC 1 message from the requester build at cycle {cycle}")
            return
        self.far.on_response(message, cycle)

    async def reset(self, cycles=10):
        self.far.reset()
        if self.master is not None:
            self.master.reset()
        self.power.reset()
        await super().reset(cycles)
        # Reset clears every map entry's VALID bit and sets every ID to class 0
        self.model.address_map = {}
        self.model.class_of_id = [0] * len(self.model.class_of_id)

    async def bring_up(self, windows=16, session=None, classes=None, invalid_windows=(100, 101), local_epoch=105):
        await super().bring_up(windows, session, classes, invalid_windows)
        if self.bridge:
            await self.write_reg("LOCAL_BASE_LO", LOCAL_BASE & 0xFFFFFFFF)
            await self.write_reg("LOCAL_BASE_HI", LOCAL_BASE >> 32)
            await self.write_reg("LOCAL_EPOCH_TICKS", local_epoch)
            self.local_epoch_ticks = local_epoch

    def local_timeout(self):
        return 32 * self.local_epoch_ticks * self.model.cfg.timebase_div

    async def wait_far_quiet(self, limit=20000):
        for _ in range(limit):
            if self.errors:
                return False
            if not self.far.open and self.link.rx_idle():
                return True
            await RisingEdge(self.dut.clk)
        left = self.far.outstanding()
        first = left[0] if left else None
        self.fail(f"{len(left)} inbound requests unanswered after {limit} cycles"
                  + (f", first source {first.src:#x} tag {first.tag} type {first.mtype} arrived "
                     f"{first.arrival_cycle}" if first else ""))
        return False

    async def finish_bridge(self, quarantined=0, local_counters=None):
        """End of a bridge test: the requester side as usual, every inbound request answered once."""
        if self.bridge:
            await self.wait_far_quiet()
        await self.finish(quarantined)
        if self.bridge and local_counters:
            for name, expected in local_counters.items():
                seen = await self.read_reg(name)
                if seen != expected:
                    self.fail(f"{name} reads {seen}, expected {expected}")
        if self.ram is not None:
            for addr, value in self.far.reference.items():
                if addr in self.far.unknown:
                    continue
                stored = int.from_bytes(self.ram.read(addr, BEAT_BYTES), "little")
                if stored != value:
                    self.fail(f"local memory line {LOCAL_BASE + addr:#x} differs from the writes sent to it")
                    break
        self.check_errors()

    def preload_ram(self, lines):
        if self.ram is None:
            return
        for src in FAR_SOURCES:
            base = self.far.region(src)
            for index in range(lines):
                # AxiRam wraps the address at its size, so LOCAL_BASE drops out
                addr = base + index * BEAT_BYTES
                self.ram.write(addr, line_seed(LOCAL_BASE + addr).to_bytes(BEAT_BYTES, "little"))


class PowerMonitor:
    """Follows lp_req and lp_ack and checks the four-phase order and the idle count."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.reset()

    def reset(self):
        self.req = 0
        self.ack = 0
        self.ack_seen = False
        self.rises = []
        self.falls = []
        self.ack_rises = []
        self.ack_falls = []
        self.last_activity = 0
        self.answer_only = False
        self.rises_after_answer = []
        self.history = deque(maxlen=64)

    def active(self):
        dut = self.dut
        names = ["s_axi_arvalid", "s_axi_awvalid", "s_axi_wvalid", "s_axi_rvalid", "s_axi_bvalid",
                 "lk_rx_d_valid", "lk_rx_h_valid", "tl_tx_d_valid", "tl_tx_h_valid"]
        if self.env.bridge:
            names += ["m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rvalid", "m_axi_bvalid"]
        return [name for name in names if int(getattr(dut, name).value)]

    def completer_answer_only(self, names):
        """The only activity is a completer answer on the TX data lane."""
        return names == ["tl_tx_d_valid"] and int(self.dut.tl_tx_d_vc.value) == 1

    def sample(self, cycle):
        dut = self.dut
        req = int(dut.lp_req.value)
        ack = int(dut.lp_ack.value)
        names = self.active()
        if names:
            self.last_activity = cycle
            self.answer_only = self.completer_answer_only(names)
        if req and not self.req:
            if ack:
                self.env.fail(f"lp_req rose at cycle {cycle} while lp_ack is still high")
            self.rises.append((cycle, cycle - self.last_activity))
            self.rises_after_answer.append(self.answer_only)
            self.ack_seen = False
        if ack and not self.ack:
            self.ack_rises.append(cycle)
        if not ack and self.ack:
            self.ack_falls.append(cycle)
        if req and ack:
            self.ack_seen = True
        if self.req and not req:
            if not self.ack_seen:
                self.env.fail(f"lp_req fell at cycle {cycle} before lp_ack rose")
            self.falls.append(cycle)
        self.req, self.ack = req, ack
        self.history.append((cycle, req, ack))
