"""Unit smoke test of the request ingress against expectations from the specification."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_TAGS = 64
NUM_SLOTS = 64
NUM_LOCAL = NUM_TAGS // 8
RSV_RETURN_DELAY = 3
BASE = 0x40_0000_0000
SHIFT = 20
SESSION = 5
SRC_NODE = 0x155

# Pipeline latencies in cycles with everything empty and nothing stalling:
# AR handshake to allocation, last W beat to allocation, AW to allocation of a
# single-beat write whose W came first, and allocation to the first cycle at
# the head, which is also the earliest grant
READ_ALLOC_AFTER_AR = 6
WRITE_ALLOC_AFTER_LAST_W = 6
WRITE_ALLOC_AFTER_AW_W_FIRST = 7
HEAD_AFTER_ALLOC = 5

MSG_RD_REQ, MSG_WR_REQ, MSG_DRAIN_MARKER = 0, 1, 2
ERR_UNSUPPORTED, ERR_DECODE, ERR_DEST_FAILED, ERR_TAGS_QUARANTINED = 1, 2, 3, 4
DEST_HEALTHY, DEST_SUSPECT, DEST_FAILED, DEST_DRAINING = 0, 1, 2, 3


def field_of(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def decode_header(value):
    return {
        "mtype": field_of(value, 0, 3),
        "tag": field_of(value, 3, 9),
        "gen": field_of(value, 12, 4),
        "session": field_of(value, 16, 4),
        "src": field_of(value, 20, 10),
        "dst": field_of(value, 30, 10),
        "tclass": field_of(value, 40, 2),
        "len": field_of(value, 42, 2),
        "status": field_of(value, 44, 2),
        "marker": field_of(value, 46, 2),
        "prot": field_of(value, 48, 3),
        "addr": field_of(value, 64, 64),
    }


@dataclass
class Request:
    write: bool
    axi_id: int
    addr: int
    length: int = 0
    size: int = 6
    burst: int = 1
    prot: int = 0
    beats: list = field(default_factory=list)


class Harness:
    """Drives the harness one cycle at a time: inputs at the falling edge, sampling once settled."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.ar = deque()
        self.aw = deque()
        self.w = deque()
        self.w_hold = False
        self.w_shown = False
        self.tbl = deque()
        self.tbl_answers = []
        self.markers = deque()
        self.health = deque()
        self.unsent = deque()
        self.returns = deque()
        self.return_tags = True
        self.knobs = {
            "hdr_ready": 1,
            "data_ready": 1,
            "lp_block": 0,
            "session_valid": 1,
            "free_hold": 0,
            "all_quarantined": 0,
            "port_off": 0,
        }
        # Reorder buffer model: what the ingress has reserved or taken, and
        # when the model frees it. Frees wait for rob_latency cycles, for the
        # hold flags and for the cycles named in rsv_free_at and local_free_at.
        self.rob_latency = 6
        self.rsv_hold = False
        self.local_hold = False
        self.rsv_out = deque()
        self.local_out = [[], []]
        self.rsv_free_at = set()
        self.local_free_at = {}
        self.rsv_frees = []
        self.local_frees = []
        self.rsv_returns = []
        self.local_returns = []
        # Changes at given cycles, and changes at cycles counted from the
        # first cycle in which the next AR is shown (see plan_after_ar)
        self.health_at = {}
        self.knobs_at = {}
        self.ar_plan = []
        self.ar_shown = False
        self.ar_shown_cycles = []
        self.requests = []
        self.model_errors = 0
        self.headers = []
        self.beats = []
        self.allocs = []
        self.appends = []
        self.completions = []
        self.aborts = []
        self.discards = []
        self.events = [0, 0, 0, 0]
        self.ar_accept_cycles = []
        self.aw_accept_cycles = []
        self.w_accept_cycles = []
        self.w_accepted = 0
        self.port_off_cycles = []
        self.base = BASE

    def plan_after_ar(self, offset, kind, *args):
        """Schedule a health change, knob value or slot free OFFSET cycles after the next AR is shown."""
        self.ar_plan.append((offset, kind, args))

    def start_plan(self):
        for offset, kind, args in self.ar_plan:
            cycle = self.cycle + offset
            if kind == "health":
                self.health_at[cycle] = args
            elif kind == "knob":
                self.knobs_at.setdefault(cycle, {})[args[0]] = args[1]
            elif kind == "rsv_free":
                self.rsv_free_at.add(cycle)
            else:
                raise ValueError(kind)
        self.ar_plan = []

    def set_inputs(self):
        dut = self.dut
        if self.ar and not self.ar_shown:
            self.ar_shown = True
            self.ar_shown_cycles.append(self.cycle)
            self.start_plan()
        self.knobs.update(self.knobs_at.pop(self.cycle, {}))
        for name, value in self.knobs.items():
            getattr(dut, name).value = value
        dut.aperture_base.value = self.base
        dut.window_shift.value = SHIFT
        dut.session.value = SESSION
        dut.src_node.value = SRC_NODE

        if self.ar:
            req = self.ar[0]
            dut.arvalid.value = 1
            dut.arid.value = req.axi_id
            dut.araddr.value = req.addr
            dut.arlen.value = req.length
            dut.arsize.value = req.size
            dut.arburst.value = req.burst
            dut.arprot.value = req.prot
        else:
            dut.arvalid.value = 0
        if self.aw:
            req = self.aw[0]
            dut.awvalid.value = 1
            dut.awid.value = req.axi_id
            dut.awaddr.value = req.addr
            dut.awlen.value = req.length
            dut.awsize.value = req.size
            dut.awburst.value = req.burst
            dut.awprot.value = req.prot
        else:
            dut.awvalid.value = 0
        # A beat once shown stays until taken
        if self.w and (self.w_shown or not self.w_hold):
            data, strb, last = self.w[0]
            dut.wvalid.value = 1
            dut.wdata.value = data
            dut.wstrb.value = strb
            dut.wlast.value = last
        else:
            dut.wvalid.value = 0

        if self.tbl:
            write, sel, index, wdata = self.tbl[0]
            dut.tbl_req_valid.value = 1
            dut.tbl_req_write.value = write
            dut.tbl_req_sel.value = sel
            dut.tbl_req_index.value = index
            dut.tbl_req_wdata.value = wdata
        else:
            dut.tbl_req_valid.value = 0

        if self.markers:
            dest, num = self.markers[0]
            dut.marker_valid.value = 1
            dut.marker_dest.value = dest
            dut.marker_num.value = num
        else:
            dut.marker_valid.value = 0

        dut.hset_valid.value = 0
        if self.cycle in self.health_at:
            dest, state = self.health_at.pop(self.cycle)
            dut.hset_valid.value = 1
            dut.hset_dest.value = dest
            dut.hset_state.value = state
        elif self.health:
            dest, state = self.health.popleft()
            dut.hset_valid.value = 1
            dut.hset_dest.value = dest
            dut.hset_state.value = state
        self.set_rob_frees()
        dut.unsent_valid.value = 0
        if self.unsent:
            dut.unsent_valid.value = 1
            dut.unsent_tag.value = self.unsent.popleft()
        dut.ret_valid.value = 0
        if self.returns:
            dut.ret_valid.value = 1
            dut.ret_tag.value = self.returns.popleft()

    def set_rob_frees(self):
        """Free at most one read slot and one local token per lane, as the model allows."""
        dut = self.dut
        free = 0
        if self.rsv_out and (self.cycle in self.rsv_free_at or
                             (not self.rsv_hold and self.rsv_out[0] <= self.cycle)):
            self.rsv_out.popleft()
            self.rsv_frees.append(self.cycle)
            free = 1
        dut.rob_rsv_free.value = free

        valid = 0
        for lane in range(2):
            held = self.local_out[lane]
            chosen = None
            wanted = self.local_free_at.get((self.cycle, lane))
            if wanted is not None:
                chosen = next(item for item in held if item[1] == wanted)
            elif held and not self.local_hold and held[0][0] <= self.cycle:
                chosen = held[0]
            if chosen is not None:
                held.remove(chosen)
                self.local_frees.append((self.cycle, lane, chosen[1]))
                valid |= 1 << lane
                getattr(dut, f"rob_local_free_index_{lane}").value = chosen[1]
        dut.rob_local_free_valid.value = valid

    def reset_models(self):
        """A reset clears the reorder buffer model and the tags waiting to return."""
        self.rsv_out.clear()
        self.local_out = [[], []]
        self.returns.clear()
        self.unsent.clear()
        for record in (self.rsv_frees, self.rsv_returns, self.local_frees, self.local_returns):
            record.clear()

    def sample(self):
        dut = self.dut
        if dut.port_off.value:
            self.port_off_cycles.append(self.cycle)
        if not dut.rst_n.value:
            self.reset_models()
            return
        self.model_errors = int(dut.model_errors.value)
        assert self.model_errors == 0, f"reorder buffer model found {self.model_errors} errors"
        if dut.rob_rsv_return.value:
            self.rsv_returns.append(self.cycle)
        for lane in range(2):
            if (int(dut.rob_local_return_valid.value) >> lane) & 1:
                self.local_returns.append((self.cycle, lane))
        if dut.arvalid.value and dut.arready.value:
            self.ar.popleft()
            self.ar_shown = False
            self.ar_accept_cycles.append(self.cycle)
        if dut.awvalid.value and dut.awready.value:
            self.aw.popleft()
            self.aw_accept_cycles.append(self.cycle)
        self.w_shown = bool(dut.wvalid.value) and not dut.wready.value
        if dut.wvalid.value and dut.wready.value:
            self.w.popleft()
            self.w_accepted += 1
            self.w_accept_cycles.append(self.cycle)
        if self.tbl and dut.tbl_ack.value:
            write = self.tbl.popleft()[0]
            if not write:
                self.tbl_answers.append(dut.tbl_ack_rdata.value)
        if self.markers and dut.marker_ready.value:
            self.markers.popleft()

        if dut.alloc_valid.value:
            self.allocs.append((self.cycle, int(dut.alloc_tag.value), int(dut.alloc_gen.value)))
        if dut.append_valid.value:
            append = {
                "cycle": self.cycle,
                "token": int(dut.append_token.value),
                "id": int(dut.append_id.value),
                "write": int(dut.append_write.value),
                "len": int(dut.append_len.value),
                "axi_len": int(dut.append_axi_len.value),
                "reserve": int(dut.append_reserve.value),
            }
            self.appends.append(append)
            if append["reserve"]:
                self.rsv_out.extend([self.cycle + self.rob_latency] * (append["len"] + 1))
            if append["token"] >= NUM_TAGS:
                lane = append["write"]
                self.local_out[lane].append((self.cycle + self.rob_latency, append["token"] - NUM_TAGS))
        if dut.cpl_valid.value:
            self.completions.append((int(dut.cpl_token.value), int(dut.cpl_code.value)))
        events = int(dut.local_events.value)
        for bit in range(4):
            self.events[bit] += (events >> bit) & 1

        if dut.tx_req_valid.value:
            self.requests.append({
                "cycle": self.cycle,
                "tag": int(dut.tx_req_tag.value),
                "abort": int(dut.tx_req_abort.value),
                "grant": int(dut.tx_grant.value),
                "discard": int(dut.tx_discard.value),
            })
        if dut.tx_req_valid.value and dut.tx_req_abort.value:
            self.aborts.append(self.cycle)
        if dut.tx_req_valid.value and dut.tx_discard.value:
            self.discards.append(self.cycle)
            if self.return_tags:
                self.returns.append(int(dut.tx_req_tag.value))

        if dut.hdr_valid.value:
            header = decode_header(int(dut.hdr_hdr.value))
            header["cycle"] = self.cycle
            header["lane"] = "hdr"
            self.headers.append(header)
            if header["mtype"] != MSG_DRAIN_MARKER and self.return_tags:
                self.returns.append(header["tag"])
        if dut.data_valid.value and dut.data_ready.value:
            beat = {
                "cycle": self.cycle,
                "sop": int(dut.data_sop.value),
                "eop": int(dut.data_eop.value),
                "data": int(dut.data_data.value),
                "be": int(dut.data_be.value),
            }
            self.beats.append(beat)
            if beat["sop"]:
                header = decode_header(int(dut.data_hdr.value))
                header["cycle"] = self.cycle
                header["lane"] = "data"
                header["beats_m1"] = int(dut.data_beats_m1.value)
                self.headers.append(header)
                if self.return_tags:
                    self.returns.append(header["tag"])

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.set_inputs()
            await ReadOnly()
            self.sample()
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def rob_quiet(self):
        """Nothing the model may free is left, and every free has been returned."""
        return ((self.rsv_hold or not self.rsv_out) and
                (self.local_hold or not (self.local_out[0] or self.local_out[1])) and
                len(self.rsv_returns) == len(self.rsv_frees) and
                len(self.local_returns) == len(self.local_frees))

    async def settle(self, limit=2000):
        """Wait until every queued stimulus is taken, the ingress is idle and the model quiet."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            busy = int(self.dut.ingress_busy.value)
            if not (self.ar or self.aw or self.w or self.tbl or self.markers or busy) and self.rob_quiet():
                await RisingEdge(self.dut.clk)
                return
        raise AssertionError("ingress did not settle")

    def map_window(self, window, dest, valid=1):
        self.tbl.append((1, 0, window, (valid << 10) | dest))

    def set_class(self, axi_id, tclass):
        self.tbl.append((1, 1, axi_id, tclass))

    def read(self, axi_id, addr, length=0, **kwargs):
        self.ar.append(Request(False, axi_id, addr, length, **kwargs))

    def write(self, axi_id, addr, length=0, seed=0, **kwargs):
        req = Request(True, axi_id, addr, length, **kwargs)
        for beat in range(length + 1):
            data = (seed * 0x1_0000 + beat + 1) * 0x0123_4567_89AB_CDEF
            data = (data << 256) | data
            strb = (0xFFFF_FFFF_0000_FFFF ^ (seed + beat)) & ((1 << 64) - 1)
            req.beats.append((data, strb))
            self.w.append((data, strb, int(beat == length)))
        self.aw.append(req)
        return req


def window_addr(window, offset):
    return BASE + (window << SHIFT) + offset


async def start(dut, default_map=True):
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    harness = Harness(dut)
    dut.rst_n.value = 0
    harness.set_inputs()
    cocotb.start_soon(harness.run())
    await harness.cycles(5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    if default_map:
        for window in range(8):
            harness.map_window(window, 100 + window)
        for axi_id in range(4):
            harness.set_class(axi_id, axi_id)
        await harness.settle()
    return harness


def check_request_header(header, write, window, offset, length=0, tclass=0, prot=0):
    assert header["mtype"] == (MSG_WR_REQ if write else MSG_RD_REQ), header
    assert header["dst"] == 100 + window, header
    assert header["addr"] == offset, header
    assert header["len"] == length, header
    assert header["session"] == SESSION, header
    assert header["src"] == SRC_NODE, header
    assert header["tclass"] == tclass, header
    assert header["prot"] == prot, header
    assert header["status"] == 0, header


@cocotb.test()
async def reads_many_ids_one_per_cycle(dut):
    harness = await start(dut)
    count = 200
    for n in range(count):
        harness.read(n % 256, window_addr(n % 8, (n * 64) % 4096), prot=n % 8)
    await harness.settle()

    headers = [h for h in harness.headers if h["lane"] == "hdr"]
    assert len(headers) == count
    for n, header in enumerate(headers):
        tclass = n if n < 4 else 0
        check_request_header(header, False, n % 8, (n * 64) % 4096, tclass=tclass, prot=n % 8)
    span = headers[-1]["cycle"] - headers[0]["cycle"]
    assert span == count - 1, f"{count} reads took {span + 1} cycles on the header lane"
    accept_span = harness.ar_accept_cycles[-1] - harness.ar_accept_cycles[0]
    assert accept_span == count - 1, f"AR accepted over {accept_span + 1} cycles"
    assert all(a["reserve"] == 1 for a in harness.appends[-count:])


@cocotb.test()
async def reads_one_id_one_per_cycle(dut):
    harness = await start(dut)
    count = 150
    for n in range(count):
        harness.read(3, window_addr(2, n * 64 % 4096), length=0)
    await harness.settle()
    headers = [h for h in harness.headers if h["lane"] == "hdr"]
    assert len(headers) == count
    for n, header in enumerate(headers):
        check_request_header(header, False, 2, n * 64 % 4096, tclass=3)
    assert headers[-1]["cycle"] - headers[0]["cycle"] == count - 1
    appends = harness.appends[-count:]
    assert [a["token"] for a in appends] == [h["tag"] for h in headers]


def expected_write_beats(harness, writes):
    headers = [h for h in harness.headers if h["lane"] == "data"]
    assert len(headers) == len(writes)
    expected = []
    for req, header in zip(writes, headers):
        window = (req.addr - BASE) >> SHIFT
        offset = (req.addr - BASE) & ((1 << SHIFT) - 1)
        check_request_header(header, True, window, offset, req.length, tclass=req.axi_id)
        assert header["beats_m1"] == req.length
        expected += [(index == 0, index == req.length, data, strb)
                     for index, (data, strb) in enumerate(req.beats)]
    got = [(bool(b["sop"]), bool(b["eop"]), b["data"], b["be"]) for b in harness.beats]
    assert got == expected
    return len(expected)


@cocotb.test()
async def writes_one_beat_per_cycle(dut):
    harness = await start(dut)

    # Equal lengths stream without a gap once the first write is out
    for length in (3, 0):
        harness.beats.clear()
        harness.headers.clear()
        writes = [harness.write(n % 4, window_addr(n % 8, 0x1000 + n * 256 % 0x1000), length, seed=n)
                  for n in range(24)]
        await harness.settle()
        total = expected_write_beats(harness, writes)
        span = harness.beats[-1]["cycle"] - harness.beats[0]["cycle"]
        assert span == total - 1, f"{total} beats took {span + 1} cycles"

    # Mixed lengths with backpressure on the data lane
    harness.beats.clear()
    harness.headers.clear()
    writes = [harness.write(n % 4, window_addr(n % 8, 0x2000 + n * 256 % 0x1000), (0, 3, 1, 2)[n % 4],
                            seed=n + 100) for n in range(40)]
    for n in range(200):
        harness.knobs["data_ready"] = int(n % 5 != 2)
        await harness.cycles(1)
    harness.knobs["data_ready"] = 1
    await harness.settle()
    expected_write_beats(harness, writes)


@cocotb.test()
async def reads_pass_a_write_waiting_for_data(dut):
    harness = await start(dut)
    harness.w_hold = True
    harness.write(9, window_addr(1, 0x40), 3, seed=7)
    for n in range(40):
        harness.read(9, window_addr(0, n * 64 % 4096))
    await harness.cycles(80)
    assert len([h for h in harness.headers if h["lane"] == "hdr"]) == 40
    assert not [h for h in harness.headers if h["lane"] == "data"]
    harness.w_hold = False
    await harness.settle()
    data_headers = [h for h in harness.headers if h["lane"] == "data"]
    assert len(data_headers) == 1 and data_headers[0]["len"] == 3
    assert len(harness.beats) == 4


@cocotb.test()
async def local_completions(dut):
    harness = await start(dut)
    harness.map_window(5, 105, valid=0)
    harness.health.append((103, DEST_FAILED))
    harness.health.append((104, DEST_DRAINING))
    await harness.settle()

    cases = [
        (lambda: harness.read(1, window_addr(0, 0), size=5), ERR_UNSUPPORTED, 0),
        (lambda: harness.read(1, window_addr(0, 0xFC0), length=1), ERR_UNSUPPORTED, 1),
        (lambda: harness.read(1, window_addr(0, 0x20)), ERR_UNSUPPORTED, 0),
        (lambda: harness.read(1, window_addr(0, 0), length=15), ERR_UNSUPPORTED, 15),
        (lambda: harness.read(2, window_addr(0, 0), burst=2), ERR_UNSUPPORTED, 0),
        (lambda: harness.write(2, window_addr(0, 0), length=7), ERR_UNSUPPORTED, 7),
        (lambda: harness.read(2, BASE - 64), ERR_DECODE, 0),
        (lambda: harness.read(2, window_addr(1024, 0)), ERR_DECODE, 0),
        (lambda: harness.read(2, window_addr(5, 0)), ERR_DECODE, 0),
        (lambda: harness.write(3, window_addr(5, 0), length=2), ERR_DECODE, 2),
        (lambda: harness.read(3, window_addr(3, 0)), ERR_DEST_FAILED, 0),
        (lambda: harness.write(3, window_addr(4, 0), length=3), ERR_DEST_FAILED, 3),
    ]
    for issue, code, axi_len in cases:
        issue()
        await harness.settle()
        assert harness.completions, f"no completion for code {code}"
        token, got = harness.completions.pop()
        assert got == code, (got, code)
        assert token >= NUM_TAGS
        append = harness.appends[-1]
        assert append["token"] == token and append["axi_len"] == axi_len and append["reserve"] == 0
    assert not harness.headers
    assert harness.events[:3] == [6, 4, 2], harness.events

    # Free list empty with every tag quarantined
    harness.knobs["free_hold"] = 1
    harness.knobs["all_quarantined"] = 1
    harness.read(0, window_addr(0, 0))
    await harness.settle()
    assert harness.completions.pop()[1] == ERR_TAGS_QUARANTINED
    assert harness.events[3] == 1

    # Free list empty with live tags: wait for one
    harness.knobs["all_quarantined"] = 0
    harness.read(0, window_addr(0, 0x40))
    alloc_count = len(harness.allocs)
    await harness.cycles(30)
    assert len(harness.allocs) == alloc_count and not harness.completions
    harness.knobs["free_hold"] = 0
    await harness.settle()
    assert harness.headers[-1]["addr"] == 0x40
    assert not harness.completions

    # A read waits for its reservation and holds the requests behind it. The
    # model keeps every slot, so reads of 61 beats leave 3 free.
    harness.rsv_hold = True
    for n in range(15):
        harness.read(0, window_addr(0, 0x400 + n * 256 % 0x800), length=3)
    harness.read(0, window_addr(0, 0xC00))
    await harness.settle()
    alloc_count = len(harness.allocs)
    harness.read(0, window_addr(0, 0x100), length=3)
    await harness.cycles(20)
    assert len(harness.allocs) == alloc_count
    harness.write(1, window_addr(0, 0x200), 0, seed=1)
    await harness.cycles(20)
    assert len(harness.allocs) == alloc_count
    harness.rsv_free_at.add(harness.cycle + 1)
    await harness.settle()
    assert len(harness.allocs) == alloc_count + 2
    harness.rsv_hold = False
    await harness.settle()

    # The buffer must have every slot back after the dropped writes
    harness.headers.clear()
    for n in range(40):
        harness.write(1, window_addr(0, 0x100), 0, seed=n)
    await harness.settle()
    assert len([h for h in harness.headers if h["lane"] == "data"]) == 40


@cocotb.test()
async def head_abort_and_discard(dut):
    harness = await start(dut)
    harness.knobs["hdr_ready"] = 0
    harness.knobs["data_ready"] = 0
    harness.write(0, window_addr(6, 0x80), 3, seed=1)
    await harness.cycles(20)
    harness.read(0, window_addr(6, 0))
    harness.read(0, window_addr(7, 0))
    await harness.cycles(20)
    assert len(harness.allocs) == 3
    harness.health.append((106, DEST_FAILED))
    await harness.cycles(10)
    assert len(harness.discards) == 2 and len(harness.aborts) == 2
    harness.unsent.append(harness.allocs[2][1])
    await harness.cycles(5)
    harness.knobs["hdr_ready"] = 1
    harness.knobs["data_ready"] = 1
    await harness.settle()
    assert len(harness.discards) == 3 and len(harness.aborts) == 2
    assert not harness.headers

    # Settling above needs every buffer slot back; the slots must also work again
    writes = [harness.write(1, window_addr(0, 0x100), 3, seed=n) for n in range(12)]
    await harness.settle()
    expected_write_beats(harness, writes)


@cocotb.test()
async def aborted_write_discarded_without_credit(dut):
    harness = await start(dut)

    # No credit on either lane: 32 single-beat writes fill the data buffer
    harness.knobs["hdr_ready"] = 0
    harness.knobs["data_ready"] = 0
    writes = [harness.write(n % 4, window_addr(0, n * 64 % 4096), 0, seed=n) for n in range(40)]
    await harness.cycles(80)
    assert harness.w_accepted == 32 and len(harness.allocs) == 32
    assert not int(dut.wready.value) and not int(dut.awready.value)
    assert not harness.discards

    # The head write is aborted while low power blocks the port. It is discarded
    # at once, and nothing is sent or allocated.
    harness.knobs["lp_block"] = 1
    harness.unsent.append(harness.allocs[0][1])
    await harness.cycles(10)
    assert len(harness.discards) == 1
    assert len(harness.allocs) == 32
    assert not harness.headers and not harness.beats

    # Its slot takes one more beat once the block is lifted
    harness.knobs["lp_block"] = 0
    await harness.cycles(20)
    assert harness.w_accepted == 33 and len(harness.allocs) == 33

    # Every other write is aborted too, and the buffer keeps freeing without credit
    marked = 1
    for _ in range(400):
        while marked < len(harness.allocs):
            harness.unsent.append(harness.allocs[marked][1])
            marked += 1
        await harness.cycles(1)
        if len(harness.discards) == len(writes):
            break
    assert len(harness.discards) == len(writes) and harness.w_accepted == len(writes)
    assert not harness.aw and not harness.headers and not harness.beats
    assert not harness.aborts

    # With credit back, new writes go out with their data
    harness.knobs["hdr_ready"] = 1
    harness.knobs["data_ready"] = 1
    await harness.settle()
    writes = [harness.write(1, window_addr(2, 0x100), 1, seed=n) for n in range(20)]
    await harness.settle()
    expected_write_beats(harness, writes)


@cocotb.test()
async def markers_keep_queue_order(dut):
    harness = await start(dut)
    harness.knobs["hdr_ready"] = 0
    harness.read(0, window_addr(1, 0))
    await harness.cycles(10)
    harness.markers.append((101, 2))
    await harness.cycles(5)
    harness.read(0, window_addr(1, 0x40))
    await harness.cycles(10)
    harness.knobs["hdr_ready"] = 1
    await harness.settle()
    kinds = [h["mtype"] for h in harness.headers]
    assert kinds == [MSG_RD_REQ, MSG_DRAIN_MARKER, MSG_RD_REQ], kinds
    marker = harness.headers[1]
    assert marker["dst"] == 101 and marker["marker"] == 2
    assert marker["src"] == SRC_NODE and marker["session"] == SESSION


@cocotb.test()
async def low_power_and_session_hold_traffic(dut):
    harness = await start(dut)
    harness.knobs["lp_block"] = 1
    harness.read(0, window_addr(0, 0))
    harness.read(0, window_addr(9, 0))
    count_before = len(harness.appends)
    await harness.cycles(40)
    assert len(harness.appends) == count_before
    assert not harness.headers
    assert int(dut.ingress_busy.value) == 1

    harness.knobs["lp_block"] = 0
    harness.knobs["session_valid"] = 0
    await harness.cycles(30)
    assert len(harness.appends) == count_before + 2
    assert not harness.headers
    harness.knobs["session_valid"] = 1
    await harness.settle()
    assert len(harness.headers) == 1


@cocotb.test()
async def table_readback_and_reset(dut):
    harness = await start(dut, default_map=False)
    harness.map_window(17, 0x2AB)
    harness.set_class(200, 2)
    harness.tbl.append((0, 0, 17, 0))
    harness.tbl.append((0, 1, 200, 0))
    harness.tbl.append((0, 0, 18, 0))
    await harness.settle()
    # An entry never written reads as not valid, its destination bits are undefined
    answers = harness.tbl_answers[-3:]
    assert [int(answer) for answer in answers[:2]] == [(1 << 10) | 0x2AB, 2], answers
    assert str(answers[2][10]) == "0", answers

    # The readies fall at the first edge in reset and rise at the first edge
    # out of it, so a read that waits through the reset is taken right after
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    harness.read(0, window_addr(0, 0))
    for _ in range(3):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.arready.value) and not int(dut.awready.value) and not int(dut.wready.value)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    start_cycle = harness.cycle
    await harness.settle()
    assert harness.ar_accept_cycles[-1] == start_cycle + 1
    assert harness.completions[-1][1] == ERR_DECODE


@cocotb.test()
async def map_readback_with_valid_clear(dut):
    harness = await start(dut, default_map=False)
    for window in (3, 551, 1023):
        harness.map_window(window, 0x02A)
        harness.map_window(window, 0x142, valid=0)
        harness.tbl.append((0, 0, window, 0))
        harness.map_window(window, 0x142)
        harness.tbl.append((0, 0, window, 0))
    await harness.settle()
    answers = [int(answer) for answer in harness.tbl_answers[-6:]]
    assert answers == [0x142, (1 << 10) | 0x142] * 3, [hex(answer) for answer in answers]

def expected_outcome(req, failed_windows, invalid_windows):
    """Local error code of a request, or None for a link request, from the specification's rules."""
    page_end = (req.addr % 4096) + (req.length + 1) * 64
    if req.burst != 1 or req.size != 6 or req.length > 3 or req.addr % 64 or page_end > 4096:
        return ERR_UNSUPPORTED
    offset = req.addr - BASE
    if offset < 0 or (offset >> SHIFT) >= 1024:
        return ERR_DECODE
    window = offset >> SHIFT
    if window >= 8 or window in invalid_windows:
        return ERR_DECODE
    if window in failed_windows:
        return ERR_DEST_FAILED
    return None


@cocotb.test()
async def random_traffic_with_backpressure(dut):
    rng = random.Random(20)
    harness = await start(dut)
    failed_windows = {3}
    invalid_windows = {6}
    harness.health.append((103, DEST_FAILED))
    harness.map_window(6, 106, valid=0)
    await harness.settle()

    reads, writes = [], []
    for n in range(400):
        write = rng.random() < 0.4
        roll = rng.random()
        window = rng.randrange(10)
        offset = rng.randrange(64) * 64
        length = rng.randrange(4)
        kwargs = {}
        if roll < 0.05:
            kwargs["size"] = 5
        elif roll < 0.08:
            length = rng.choice((4, 9, 15))
        elif roll < 0.10:
            offset += 8
        elif roll < 0.12:
            offset = 4096 - 64
            length = max(length, 1)
        addr = window_addr(window, offset) if roll > 0.02 else BASE - 4096
        axi_id = rng.randrange(6)
        if write:
            writes.append(harness.write(axi_id, addr, length, seed=n, **kwargs))
        else:
            harness.read(axi_id, addr, length, **kwargs)
            reads.append(harness.ar[-1])

    while harness.ar or harness.aw or harness.w:
        # Rewrites with unchanged values steal pipeline cycles without changing outcomes
        if not harness.tbl and rng.random() < 0.1:
            window = rng.randrange(8)
            harness.map_window(window, 100 + window, valid=int(window not in invalid_windows))
            harness.tbl.append((0, 0, window, 0))
        harness.knobs["hdr_ready"] = int(rng.random() < 0.8)
        harness.knobs["data_ready"] = int(rng.random() < 0.8)
        harness.knobs["lp_block"] = int(rng.random() < 0.05)
        harness.knobs["free_hold"] = int(rng.random() < 0.1)
        harness.w_hold = rng.random() < 0.2
        harness.rsv_hold = rng.random() < 0.3
        harness.local_hold = rng.random() < 0.3
        await harness.cycles(1)
    for name, value in (("hdr_ready", 1), ("data_ready", 1), ("lp_block", 0), ("free_hold", 0)):
        harness.knobs[name] = value
    harness.w_hold = False
    harness.rsv_hold = False
    harness.local_hold = False
    await harness.settle()

    completions = iter(harness.completions)
    link_reads, link_writes = [], []
    for write, issued in ((False, reads), (True, writes)):
        appends = [a for a in harness.appends if a["write"] == int(write)]
        assert len(appends) == len(issued)
        for req, append in zip(issued, appends):
            assert (append["id"], append["axi_len"]) == (req.axi_id, req.length)
        for req, append in zip(issued, appends):
            code = expected_outcome(req, failed_windows, invalid_windows)
            if code is None:
                assert append["token"] < NUM_TAGS
                assert append["reserve"] == int(not write)
                (link_writes if write else link_reads).append(req)
            else:
                assert append["token"] >= NUM_TAGS
    local_appends = [a for a in harness.appends if a["token"] >= NUM_TAGS]
    assert len(local_appends) == len(harness.completions)
    for append, (token, _) in zip(local_appends, completions):
        assert append["token"] == token

    read_headers = [h for h in harness.headers if h["lane"] == "hdr"]
    assert len(read_headers) == len(link_reads)
    for req, header in zip(link_reads, read_headers):
        window = (req.addr - BASE) >> SHIFT
        tclass = req.axi_id if req.axi_id < 4 else 0
        check_request_header(header, False, window, (req.addr - BASE) & ((1 << SHIFT) - 1), req.length,
                             tclass=tclass)
    data_headers = [h for h in harness.headers if h["lane"] == "data"]
    assert len(data_headers) == len(link_writes)
    expected = []
    for req in link_writes:
        expected += [(index == 0, index == req.length, data, strb)
                     for index, (data, strb) in enumerate(req.beats)]
    got = [(bool(b["sop"]), bool(b["eop"]), b["data"], b["be"]) for b in harness.beats]
    assert got == expected


@cocotb.test()
async def health_recheck_and_full_buffer(dut):
    harness = await start(dut)

    # The destination fails while the request waits for a tag
    harness.knobs["free_hold"] = 1
    harness.read(4, window_addr(2, 0))
    await harness.cycles(20)
    assert not harness.appends
    harness.health.append((102, DEST_FAILED))
    await harness.settle()
    assert harness.completions == [(NUM_TAGS, ERR_DEST_FAILED)]
    harness.knobs["free_hold"] = 0
    harness.health.append((102, DEST_HEALTHY))

    # Writes fill the data buffer while the data lane is held, then drain in order
    harness.knobs["data_ready"] = 0
    writes = [harness.write(n % 4, window_addr(0, n * 64 % 4096), 0, seed=n) for n in range(40)]
    await harness.cycles(80)
    assert harness.w_accepted == 32
    assert not int(dut.wready.value)
    harness.knobs["data_ready"] = 1
    await harness.settle()
    expected_write_beats(harness, writes)


def aperture_decode(addr, base, mapped):
    """Destination and message address of a 64 B request, or None where it decodes locally."""
    offset = addr - base
    if offset < 0 or (offset >> SHIFT) >= 1024:
        return None
    window = offset >> SHIFT
    if window not in mapped:
        return None
    return mapped[window], offset & ((1 << SHIFT) - 1)


@cocotb.test()
async def aperture_offset_on_both_channels(dut):
    harness = await start(dut)
    rng = random.Random(31)
    mapped = {window: 100 + window for window in range(8)}
    mapped[256] = 300
    mapped[1023] = 301
    harness.map_window(256, 300)
    harness.map_window(1023, 301)
    await harness.settle()

    # The low half of each base is above that of many addresses, so borrows cross bit 32
    for base in (0x3_F000_0000, 0xFFFF_FFFE_C000_0000, 0x7FFF_8000):
        harness.base = base
        harness.headers.clear()
        harness.beats.clear()
        harness.appends.clear()
        fixed = [base, base - 64, base + (256 << SHIFT) + 0x40, base + (1023 << SHIFT) + 0xFC0,
                 base + (1024 << SHIFT), 0x40, (1 << 64) - 4096, base + (7 << SHIFT) + 0x80]
        addresses = []
        for n in range(120):
            if n < len(fixed):
                addr = fixed[n]
            else:
                window = rng.choice(list(mapped) + [8, 1024, -1])
                addr = base + (window << SHIFT) + rng.randrange(64) * 64
            addresses.append(addr % (1 << 64))

        reads, writes = [], []
        for n, addr in enumerate(addresses):
            if n % 2:
                writes.append(harness.write(n % 4, addr, 0, seed=n))
            else:
                harness.read(n % 4, addr)
                reads.append(harness.ar[-1])
        await harness.settle()

        for write, issued, lane in ((False, reads, "hdr"), (True, writes, "data")):
            appends = [a for a in harness.appends if a["write"] == int(write)]
            assert len(appends) == len(issued)
            expected = []
            for req, append in zip(issued, appends):
                outcome = aperture_decode(req.addr, base, mapped)
                assert (append["token"] < NUM_TAGS) == (outcome is not None), (hex(base), hex(req.addr))
                if outcome is not None:
                    expected.append(outcome)
            got = [(h["dst"], h["addr"]) for h in harness.headers if h["lane"] == lane]
            assert got == expected, (hex(base), write)
        assert len(harness.beats) == len([h for h in harness.headers if h["lane"] == "data"])


@cocotb.test()
async def reads_stream_behind_withheld_write(dut):
    harness = await start(dut)

    # The AW is staged with half of its data, and the rest is withheld
    write = harness.write(2, window_addr(1, 0x100), 3, seed=3)
    while harness.w_accepted < 2:
        await harness.cycles(1)
    harness.w_hold = True

    count = 96
    for n in range(count):
        harness.read(8 + n % 16 if n < count // 2 else 3, window_addr(n % 8, n * 64 % 4096))
    await harness.cycles(count + 40)
    assert not harness.ar and harness.w_accepted == 2
    read_headers = [h for h in harness.headers if h["lane"] == "hdr"]
    assert len(read_headers) == count
    assert not [h for h in harness.headers if h["lane"] == "data"]
    accept_span = harness.ar_accept_cycles[-1] - harness.ar_accept_cycles[-count] + 1
    send_span = read_headers[-1]["cycle"] - read_headers[0]["cycle"] + 1
    assert accept_span == count, f"{count} ARs took {accept_span} cycles"
    assert send_span == count, f"{count} reads took {send_span} cycles on the header lane"
    for n, header in enumerate(read_headers):
        check_request_header(header, False, n % 8, n * 64 % 4096, tclass=3 if n >= count // 2 else 0)

    harness.w_hold = False
    await harness.settle()
    expected_write_beats(harness, [write])


@cocotb.test()
async def write_data_taken_with_its_address(dut):
    harness = await start(dut)

    # WREADY is a flop, so with no write open it can rise only for an AW that
    # is already waiting. A beat that comes with a fresh AW goes in the next
    # cycle, and a stream of single-beat writes still takes one beat a cycle.
    harness.beats.clear()
    harness.headers.clear()
    first_aw, first_w = len(harness.aw_accept_cycles), len(harness.w_accept_cycles)
    writes = [harness.write(n % 4, window_addr(n % 8, n * 64 % 4096), 0, seed=n) for n in range(16)]
    await harness.settle()
    aw_cycles = harness.aw_accept_cycles[first_aw:]
    w_cycles = harness.w_accept_cycles[first_w:]
    assert w_cycles == [cycle + 1 for cycle in aw_cycles], (aw_cycles, w_cycles)
    assert aw_cycles[-1] - aw_cycles[0] == len(writes) - 1, aw_cycles
    expected_write_beats(harness, writes)

    # A burst after a fresh AW: the beats follow one a cycle from the next cycle
    harness.beats.clear()
    harness.headers.clear()
    first_aw, first_w = len(harness.aw_accept_cycles), len(harness.w_accept_cycles)
    write = harness.write(1, window_addr(3, 0x400), 3, seed=40)
    await harness.settle()
    aw_cycle = harness.aw_accept_cycles[first_aw]
    assert harness.w_accept_cycles[first_w:] == [aw_cycle + 1 + beat for beat in range(4)]
    expected_write_beats(harness, [write])

    # An AW held back by the port waits, so its first beat goes with it, for a
    # single beat and for a burst
    for length, seed in ((0, 42), (3, 43)):
        harness.beats.clear()
        harness.headers.clear()
        first_aw, first_w = len(harness.aw_accept_cycles), len(harness.w_accept_cycles)
        harness.knobs["port_off"] = 1
        await harness.cycles(1)
        write = harness.write(1, window_addr(4, 0x100), length, seed=seed)
        await harness.cycles(4)
        harness.knobs["port_off"] = 0
        await harness.settle()
        aw_cycle = harness.aw_accept_cycles[first_aw]
        assert aw_cycle == harness.port_off_cycles[-1] + 2
        assert harness.w_accept_cycles[first_w:] == [aw_cycle + beat for beat in range(length + 1)]
        expected_write_beats(harness, [write])

    # An unsupported write: all of its beats are taken and dropped
    harness.beats.clear()
    harness.headers.clear()
    first_aw, first_w = len(harness.aw_accept_cycles), len(harness.w_accept_cycles)
    harness.write(2, window_addr(0, 0), length=7)
    await harness.settle()
    aw_cycle = harness.aw_accept_cycles[first_aw]
    assert harness.w_accept_cycles[first_w:] == [aw_cycle + 1 + beat for beat in range(8)]
    assert harness.completions.pop()[1] == ERR_UNSUPPORTED
    assert not harness.headers and not harness.beats

    # Beats sent ahead of their AW wait for it
    harness.beats.clear()
    harness.headers.clear()
    first_w = len(harness.w_accept_cycles)
    write = harness.write(3, window_addr(2, 0x80), 1, seed=41)
    harness.aw.pop()
    await harness.cycles(10)
    assert len(harness.w_accept_cycles) == first_w, "W beat taken with no AW"
    first_aw = len(harness.aw_accept_cycles)
    harness.aw.append(write)
    await harness.settle()
    aw_cycle = harness.aw_accept_cycles[first_aw]
    assert harness.w_accept_cycles[first_w:] == [aw_cycle + 1, aw_cycle + 2]
    expected_write_beats(harness, [write])

    # With the buffer full the AW is still taken, and its beat waits for a slot
    harness.beats.clear()
    harness.headers.clear()
    harness.knobs["data_ready"] = 0
    first_aw, first_w = len(harness.aw_accept_cycles), len(harness.w_accept_cycles)
    writes = [harness.write(n % 4, window_addr(1, n * 64 % 4096), 0, seed=n + 50) for n in range(33)]
    await harness.cycles(80)
    assert len(harness.w_accept_cycles) - first_w == 32
    assert len(harness.aw_accept_cycles) - first_aw == 33
    assert not int(dut.wready.value)
    release = harness.cycle
    harness.knobs["data_ready"] = 1
    await harness.settle()
    assert harness.aw_accept_cycles[-1] < release <= harness.w_accept_cycles[-1]
    expected_write_beats(harness, writes)


@cocotb.test()
async def first_cycle_after_reset(dut):
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    harness = Harness(dut)
    dut.rst_n.value = 0
    harness.read(1, window_addr(0, 0x40))
    harness.write(2, window_addr(0, 0x80), 0, seed=1)
    harness.set_inputs()
    cocotb.start_soon(harness.run())

    # Valids are held through reset. The readies are flops, so they hold no
    # value before the first edge, are low from it until the release, and rise
    # at the first edge out of reset. The beat goes with its AW, which waited.
    await RisingEdge(dut.clk)
    for _ in range(4):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.arready.value) and not int(dut.awready.value) and not int(dut.wready.value)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    release = harness.cycle
    await harness.settle()
    assert harness.ar_accept_cycles == [release + 1]
    assert harness.aw_accept_cycles == [release + 1]
    assert harness.w_accept_cycles == [release + 1]


def accepted_while_port_off(harness, cycles):
    """Transfers taken in a cycle whose ready flop loaded a low port enable."""
    off = set(harness.port_off_cycles)
    return [cycle for cycle in cycles if cycle - 1 in off]


@cocotb.test()
async def readies_full_rate_and_port_enable(dut):
    harness = await start(dut)

    # One AR a cycle into the pipeline
    first_ar = len(harness.ar_accept_cycles)
    count = 64
    for n in range(count):
        harness.read(n % 16, window_addr(n % 8, n * 64 % 4096))
    await harness.settle()
    ar_cycles = harness.ar_accept_cycles[first_ar:]
    assert ar_cycles == list(range(ar_cycles[0], ar_cycles[0] + count)), ar_cycles
    assert len([h for h in harness.headers if h["lane"] == "hdr"]) == count

    # One W beat a cycle across write boundaries, the first one cycle after the first AW
    harness.headers.clear()
    first_aw, first_w = len(harness.aw_accept_cycles), len(harness.w_accept_cycles)
    writes = [harness.write(n % 4, window_addr(n % 8, 0x800 + n * 256 % 0x800), 3, seed=n + 200)
              for n in range(16)]
    await harness.settle()
    w_cycles = harness.w_accept_cycles[first_w:]
    assert w_cycles == list(range(w_cycles[0], w_cycles[0] + 64)), w_cycles
    assert w_cycles[0] == harness.aw_accept_cycles[first_aw] + 1
    expected_write_beats(harness, writes)

    # Port enable low in mid-traffic, for several cycles and for one. No ready
    # is high in a cycle after one with the enable low, the readies are high
    # again one cycle after it rises, and nothing is lost or repeated.
    harness.headers.clear()
    harness.beats.clear()
    first_ar = len(harness.ar_accept_cycles)
    first_aw, first_w = len(harness.aw_accept_cycles), len(harness.w_accept_cycles)
    reads = []
    writes = []
    for n in range(60):
        harness.read(n % 8, window_addr(n % 8, n * 64 % 4096))
        reads.append(harness.ar[-1])
        if n % 3 == 0:
            writes.append(harness.write(n % 4, window_addr(n % 8, 0x400), 3, seed=n + 300))
    windows = []
    for off_cycles in (6, 1):
        await harness.cycles(8)
        harness.knobs["port_off"] = 1
        await harness.cycles(off_cycles)
        harness.knobs["port_off"] = 0
        await harness.cycles(1)
        windows.append(harness.port_off_cycles[-off_cycles:])
    await harness.settle()

    ar_cycles = harness.ar_accept_cycles[first_ar:]
    aw_cycles = harness.aw_accept_cycles[first_aw:]
    w_cycles = harness.w_accept_cycles[first_w:]
    for name, cycles in (("AR", ar_cycles), ("AW", aw_cycles), ("W", w_cycles)):
        assert not accepted_while_port_off(harness, cycles), (name, windows, cycles)
    for window in windows:
        assert window == list(range(window[0], window[0] + len(window))), window
        assert window[-1] + 2 in ar_cycles, (window, ar_cycles)
        assert window[-1] + 2 in w_cycles, (window, w_cycles)

    read_headers = [h for h in harness.headers if h["lane"] == "hdr"]
    assert len(read_headers) == len(reads)
    for req, header in zip(reads, read_headers):
        window = (req.addr - BASE) >> SHIFT
        check_request_header(header, False, window, (req.addr - BASE) & ((1 << SHIFT) - 1),
                             tclass=req.axi_id if req.axi_id < 4 else 0)
    expected_write_beats(harness, writes)


def head_history(harness, alloc):
    """Every cycle in which the request of ALLOC was at the head, up to its grant or discard."""
    cycle, tag, _ = alloc
    history = []
    for entry in harness.requests:
        if entry["cycle"] > cycle and entry["tag"] == tag:
            history.append(entry)
            if entry["grant"] or entry["discard"]:
                break
    return history


def state_timeline(changes, initial=DEST_HEALTHY):
    """State of one destination by cycle, from (first cycle, state) pairs."""
    def state_at(cycle):
        state = initial
        for first, new in sorted(changes):
            if cycle >= first:
                state = new
        return state
    return state_at


def check_judged(harness, append, state_at):
    """A request is judged in its allocation cycle and, once a link request, in every cycle at the head.

    Returns "local", "sent" or "discarded".
    """
    if state_at(append["cycle"]) in (DEST_FAILED, DEST_DRAINING):
        assert append["token"] >= NUM_TAGS, append
        assert (append["token"], ERR_DEST_FAILED) in harness.completions, append
        return "local"
    assert append["token"] < NUM_TAGS, append
    alloc = next(a for a in harness.allocs if a[0] == append["cycle"])
    history = head_history(harness, alloc)
    assert history, append
    for entry in history:
        assert entry["abort"] == int(state_at(entry["cycle"]) == DEST_FAILED), (entry, append)
    last = history[-1]
    if last["grant"]:
        assert not last["abort"]
        return "sent"
    assert last["discard"] and last["abort"], last
    return "discarded"


@cocotb.test()
async def pipeline_latencies(dut):
    harness = await start(dut)

    # A read, from its AR handshake to the grant
    harness.read(1, window_addr(1, 0x40))
    await harness.settle()
    ar_cycle = harness.ar_accept_cycles[-1]
    alloc = harness.allocs[-1]
    assert alloc[0] - ar_cycle == READ_ALLOC_AFTER_AR, (ar_cycle, alloc)
    history = head_history(harness, alloc)
    assert history[0]["cycle"] - alloc[0] == HEAD_AFTER_ALLOC, (alloc, history)
    assert history[0]["grant"] and harness.headers[-1]["cycle"] == history[0]["cycle"]

    # Writes whose AW is taken first and whose data follows later
    for length in (0, 3):
        harness.beats.clear()
        harness.headers.clear()
        harness.w_hold = True
        first_aw = len(harness.aw_accept_cycles)
        write = harness.write(2, window_addr(2, 0x100), length, seed=length)
        await harness.cycles(8)
        assert len(harness.aw_accept_cycles) == first_aw + 1
        harness.w_hold = False
        await harness.settle()
        last_w = harness.w_accept_cycles[-1]
        alloc = harness.allocs[-1]
        assert harness.aw_accept_cycles[-1] < last_w - length
        assert alloc[0] - last_w == WRITE_ALLOC_AFTER_LAST_W, (last_w, alloc)
        assert harness.beats[0]["cycle"] - alloc[0] == HEAD_AFTER_ALLOC, (alloc, harness.beats[0])
        expected_write_beats(harness, [write])

    # A single-beat write whose W is shown before its AW
    harness.beats.clear()
    harness.headers.clear()
    write = harness.write(3, window_addr(3, 0x80), 0, seed=9)
    harness.aw.pop()
    await harness.cycles(4)
    harness.aw.append(write)
    await harness.settle()
    aw_cycle = harness.aw_accept_cycles[-1]
    alloc = harness.allocs[-1]
    assert alloc[0] - aw_cycle == WRITE_ALLOC_AFTER_AW_W_FIRST, (aw_cycle, alloc)
    assert alloc[0] - harness.w_accept_cycles[-1] == WRITE_ALLOC_AFTER_LAST_W
    assert harness.beats[0]["cycle"] - alloc[0] == HEAD_AFTER_ALLOC
    expected_write_beats(harness, [write])


@cocotb.test()
async def health_change_in_every_pipeline_cycle(dut):
    harness = await start(dut)
    outcomes = {"local": 0, "sent": 0, "discarded": 0}

    # The destination fails in each cycle from the AR handshake to after the
    # grant, and is re-admitted likewise after a drain. A request allocated in
    # the first cycle of the new state or later takes that state.
    for initial, new in ((DEST_HEALTHY, DEST_FAILED), (DEST_DRAINING, DEST_HEALTHY)):
        for offset in range(15):
            harness.health.append((105, initial))
            await harness.settle()
            harness.plan_after_ar(offset, "health", 105, new)
            harness.read(offset % 4, window_addr(5, offset * 64))
            await harness.settle()
            ar_cycle = harness.ar_accept_cycles[-1]
            assert ar_cycle == harness.ar_shown_cycles[-1]
            append = harness.appends[-1]
            assert append["cycle"] == ar_cycle + READ_ALLOC_AFTER_AR
            state_at = state_timeline([(ar_cycle + offset + 1, new)], initial)
            outcome = check_judged(harness, append, state_at)
            outcomes[outcome] += 1
            if outcome == "sent":
                assert harness.headers[-1]["tag"] == append["token"]
    assert min(outcomes.values()) > 0, outcomes

    # Allocation held by low power while the state changes every few cycles,
    # with a request to a healthy destination behind it. The first request
    # takes the state of the cycle in which low power lifts.
    harness.health.append((105, DEST_HEALTHY))
    await harness.settle()
    changes = [(9, DEST_FAILED), (12, DEST_HEALTHY), (14, DEST_FAILED), (15, DEST_DRAINING), (17, DEST_HEALTHY)]
    for release in range(7, 19):
        harness.plan_after_ar(0, "knob", "lp_block", 1)
        for first, state in changes:
            harness.plan_after_ar(first - 1, "health", 105, state)
        harness.plan_after_ar(release, "knob", "lp_block", 0)
        harness.read(1, window_addr(5, release * 64))
        harness.read(2, window_addr(6, release * 64))
        await harness.settle()
        ar_cycle = harness.ar_accept_cycles[-2]
        append = harness.appends[-2]
        assert append["cycle"] == ar_cycle + release
        state_at = state_timeline([(ar_cycle + first, state) for first, state in changes])
        outcomes[check_judged(harness, append, state_at)] += 1
        assert harness.appends[-1]["cycle"] == append["cycle"] + 1
        assert check_judged(harness, harness.appends[-1], state_timeline([])) == "sent"

    # A request waiting for a free tag is failed in the first cycle of the failure
    harness.knobs["free_hold"] = 1
    harness.plan_after_ar(11, "health", 105, DEST_FAILED)
    harness.read(2, window_addr(5, 0))
    await harness.cycles(30)
    ar_cycle = harness.ar_accept_cycles[-1]
    append = harness.appends[-1]
    assert append["cycle"] == ar_cycle + 12
    assert check_judged(harness, append, state_timeline([(ar_cycle + 12, DEST_FAILED)])) == "local"
    harness.knobs["free_hold"] = 0
    harness.health.append((105, DEST_HEALTHY))
    await harness.settle()


@cocotb.test()
async def head_held_for_credit_while_destination_fails(dut):
    harness = await start(dut)
    harness.knobs["hdr_ready"] = 0

    # Three reads wait at the head, the pre-head and the queue. The first is
    # sent in one cycle of credit, and the destination of the second fails
    # around the cycle it reaches the head, while it waits there for credit.
    for fail_offset in range(-3, 5):
        first = len(harness.allocs)
        for window in (1, 2, 3):
            harness.read(0, window_addr(window, 0x200))
        await harness.cycles(30)
        allocs = harness.allocs[first:]
        assert len(allocs) == 3
        assert harness.requests[-1]["tag"] == allocs[0][1]
        grant_cycle = harness.cycle + 4
        harness.knobs_at[grant_cycle] = {"hdr_ready": 1}
        harness.knobs_at[grant_cycle + 1] = {"hdr_ready": 0}
        failed_from = grant_cycle + 1 + fail_offset
        harness.health_at[failed_from - 1] = (102, DEST_FAILED)
        await harness.cycles(20)

        first_history = head_history(harness, allocs[0])
        assert first_history[-1]["cycle"] == grant_cycle and first_history[-1]["grant"]
        second_history = head_history(harness, allocs[1])
        assert second_history[0]["cycle"] == grant_cycle + 1
        failed = state_timeline([(failed_from, DEST_FAILED)])
        for entry in second_history:
            assert entry["abort"] == int(failed(entry["cycle"]) == DEST_FAILED), (fail_offset, entry)
            assert not entry["grant"]
        assert second_history[-1]["cycle"] == max(grant_cycle + 1, failed_from), (fail_offset, second_history)
        assert second_history[-1]["discard"]
        third_history = head_history(harness, allocs[2])
        assert third_history[0]["cycle"] == second_history[-1]["cycle"] + 1
        assert not any(entry["abort"] or entry["discard"] for entry in third_history)

        harness.knobs["hdr_ready"] = 1
        await harness.settle()
        assert harness.headers[-1]["tag"] == allocs[2][1] and harness.headers[-1]["dst"] == 103
        assert harness.headers[-2]["tag"] == allocs[0][1] and harness.headers[-2]["dst"] == 101
        harness.health.append((102, DEST_HEALTHY))
        harness.knobs["hdr_ready"] = 0
        await harness.settle()


@cocotb.test()
async def credits_at_zero_with_same_cycle_return(dut):
    harness = await start(dut)

    # The model keeps every slot: reads of 63 beats leave one
    harness.rsv_hold = True
    for n in range(18):
        harness.read(n % 4, window_addr(0, n * 256 % 4096), length=3 if n < 15 else 0)
    await harness.settle()
    assert len(harness.allocs) == 18

    # The first of three reads takes the last slot in the cycle in which one
    # comes back, the second takes that one, and the third waits
    first = len(harness.allocs)
    harness.plan_after_ar(READ_ALLOC_AFTER_AR - RSV_RETURN_DELAY, "rsv_free")
    for n in range(3):
        harness.read(0, window_addr(1, n * 64))
    await harness.cycles(40)
    ar_cycle = harness.ar_shown_cycles[-3]
    allocated = [alloc[0] for alloc in harness.allocs[first:]]
    assert ar_cycle + READ_ALLOC_AFTER_AR in harness.rsv_returns
    assert allocated == [ar_cycle + READ_ALLOC_AFTER_AR, ar_cycle + READ_ALLOC_AFTER_AR + 1], (ar_cycle, allocated)

    # With none left, the third read goes in the cycle after the next return
    harness.rsv_free_at.add(harness.cycle + 2)
    await harness.cycles(20)
    assert len(harness.allocs) == first + 3
    assert harness.allocs[-1][0] == harness.rsv_returns[-1] + 1

    # A write allocates with none left in the cycle a slot comes back, and the
    # read behind it takes that slot in the next cycle
    first = len(harness.allocs)
    harness.knobs["lp_block"] = 1
    harness.write(1, window_addr(2, 0x40), 0, seed=5)
    await harness.cycles(20)
    harness.read(1, window_addr(2, 0x80))
    await harness.cycles(20)
    release = harness.cycle + 6
    harness.knobs_at[release] = {"lp_block": 0}
    harness.rsv_free_at.add(release - RSV_RETURN_DELAY)
    await harness.cycles(20)
    assert release in harness.rsv_returns
    assert [alloc[0] for alloc in harness.allocs[first:]] == [release, release + 1]
    assert harness.appends[-2]["write"] == 1 and harness.appends[-1]["reserve"] == 1

    # Local tokens: four reads and four writes to an unmapped window take all eight
    harness.local_hold = True
    for n in range(NUM_LOCAL):
        if n % 2:
            harness.write(2, window_addr(9, n * 64), 0, seed=n)
        else:
            harness.read(2, window_addr(9, n * 64))
    await harness.settle()
    tokens = [token for token, code in harness.completions[-NUM_LOCAL:]]
    assert tokens == [NUM_TAGS + index for index in range(NUM_LOCAL)]

    # Token 3 comes back first. Then one request takes it in the cycle in
    # which tokens 4 (read lane) and 1 (write lane) come back.
    harness.local_free_at[(harness.cycle + 2, 1)] = 3
    await harness.cycles(10)
    harness.knobs["lp_block"] = 1
    harness.read(2, window_addr(9, 0x800))
    await harness.cycles(20)
    release = harness.cycle + 4
    harness.knobs_at[release] = {"lp_block": 0}
    harness.local_free_at[(release - 1, 0)] = 4
    harness.local_free_at[(release - 1, 1)] = 1
    await harness.cycles(10)
    assert (release, 0) in harness.local_returns and (release, 1) in harness.local_returns
    assert harness.appends[-1]["cycle"] == release
    assert harness.completions[-1] == (NUM_TAGS + 3, ERR_DECODE)

    # The two returned tokens go out lowest first
    for n in range(2):
        harness.read(2, window_addr(9, 0x900 + n * 64))
    await harness.settle()
    assert [token for token, _ in harness.completions[-2:]] == [NUM_TAGS + 1, NUM_TAGS + 4]

    # Everything comes back once the model lets go
    harness.local_hold = False
    harness.rsv_hold = False
    await harness.settle()
    harness.headers.clear()
    harness.beats.clear()
    writes = [harness.write(0, window_addr(0, n * 64), 0, seed=n) for n in range(8)]
    await harness.settle()
    expected_write_beats(harness, writes)


@cocotb.test()
async def reset_in_mid_traffic_with_credits_out(dut):
    harness = await start(dut)

    # Slots and local tokens are out, requests wait for them, and frees are
    # on their way back when the reset comes
    harness.rsv_hold = True
    harness.local_hold = True
    for n in range(6):
        harness.read(n % 4, window_addr(9, n * 64))
    for n in range(20):
        harness.read(n % 4, window_addr(n % 8, n * 256 % 4096), length=3)
        if n % 3 == 0:
            harness.write(n % 4, window_addr(n % 8, 0x800), 3, seed=n)
    harness.knobs["hdr_ready"] = 0
    await harness.cycles(60)
    assert len([a for a in harness.appends if a["reserve"]]) == NUM_SLOTS // 4
    harness.rsv_free_at.add(harness.cycle + 1)
    harness.local_free_at[(harness.cycle + 1, 0)] = 2

    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    harness.ar.clear()
    harness.aw.clear()
    harness.w.clear()
    await harness.cycles(3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    release = harness.cycle
    harness.knobs["hdr_ready"] = 1
    for window in range(8):
        harness.map_window(window, 100 + window)

    # Every slot and token is free again: eight local completions take the
    # tokens in order and a ninth waits, then reads take all the slots and
    # the read after them waits. The first read is shown in the first cycle.
    harness.read(0, window_addr(9, 0))
    await harness.cycles(1)
    for n in range(1, NUM_LOCAL + 1):
        harness.read(0, window_addr(9, n * 64))
    await harness.cycles(40)
    assert harness.ar_accept_cycles[-NUM_LOCAL - 1] == release + 1
    local = [c for c in harness.completions[-NUM_LOCAL:]]
    assert local == [(NUM_TAGS + index, ERR_DECODE) for index in range(NUM_LOCAL)], local
    appends = len(harness.appends)
    harness.local_hold = False
    await harness.settle()
    assert len(harness.appends) == appends + 1

    first = len(harness.allocs)
    for n in range(NUM_SLOTS // 4 + 1):
        harness.read(1, window_addr(n % 8, n * 256 % 4096), length=3)
    await harness.cycles(60)
    assert len(harness.allocs) - first == NUM_SLOTS // 4
    harness.rsv_hold = False
    await harness.settle()
    assert len(harness.allocs) - first == NUM_SLOTS // 4 + 1
