"""Unit tests of the outstanding-request table together with the response matcher."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

# Link states, abort kinds, verdicts and error codes as the specification numbers them
FREE, PENDING, OUTSTANDING, QUARANTINED, ABORTED_UNSENT = range(5)
ABORT_TIMEOUT, ABORT_DEST, RELEASE_DRAIN = range(3)
CLAIM, LATE, STALE, DUPLICATE, MALFORMED = range(5)
ERR_NONE, ERR_NOT_SENT, ERR_READ_TIMEOUT, ERR_WRITE_UNKNOWN = 0, 5, 6, 7
ERR_DEST_ABORT_READ, ERR_DEST_ABORT_WRITE_UNKNOWN = 8, 9
REMOTE_CODE = {1: 10, 2: 11, 3: 12}
MSG_RD_REQ, MSG_RD_RSP, MSG_WR_RSP, MSG_DRAIN_ANSWER = 0, 4, 5, 6
SESSION = 5

# Event struct, most significant field first
EVT_FIELDS = [("rsp_claimed", 1), ("rsp_late", 1), ("rsp_stale", 1), ("rsp_duplicate", 1),
              ("rsp_malformed", 1), ("timeout_abort", 2), ("dest_abort", 2), ("not_sent", 3),
              ("local_unsupported", 1), ("local_decode", 1), ("local_dest_failed", 1),
              ("local_tags_quarantined", 1), ("inbound_dropped", 1), ("cpl_local_timeout", 1),
              ("cpl_late_dropped", 2), ("drain_timeout", 1), ("dest_suspect", 1),
              ("dest_failed", 1), ("drain_done", 1)]


def payload(signal):
    """Value of a data field; bits that are unknown while its valid is low read as 0."""
    text = str(signal.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2)


def unpack(value, fields):
    total = sum(width for _, width in fields)
    out = {}
    for name, width in fields:
        total -= width
        out[name] = (value >> total) & ((1 << width) - 1)
    return out


LOG_QUEUE_DEPTH = 8
LOG_WAIT_LIMIT = 16
LOG_FIELDS = [("code", 4), ("tag", 9), ("gen", 4), ("dest", 10), ("id", 8), ("addr", 64)]


def header(mtype, tag=0, gen=0, session=0, src=0, length=0, status=0, marker=0, addr=0):
    return (addr << 64) | (marker << 46) | (status << 44) | (length << 42) | (src << 20) | \
        (session << 16) | (gen << 12) | (tag << 3) | mtype


def abort_code(state, kind, write):
    if state == PENDING:
        return ERR_NOT_SENT
    if kind == ABORT_TIMEOUT:
        return ERR_WRITE_UNKNOWN if write else ERR_READ_TIMEOUT
    return ERR_DEST_ABORT_WRITE_UNKNOWN if write else ERR_DEST_ABORT_READ


class Table:
    """Reference model of the tag table rules, one call of step() per clock cycle."""

    def __init__(self, num_tags):
        self.num_tags = num_tags
        self.reset()

    def reset(self):
        n = self.num_tags
        self.state = [FREE] * n
        self.gen = [0] * n
        self.ret_busy = [False] * n
        self.ctx = [None] * n
        self.available = set(range(n))
        self.completed = set()
        self.reset_order = list(range(n))
        self.log_queue = []
        self.log_out = None
        self.log_wait = 0

    def steal_due(self):
        """True in a cycle where the oldest record has waited its limit and takes the port."""
        return len(self.log_queue) > 0 and self.log_wait >= LOG_WAIT_LIMIT

    def queued_tags(self):
        return {record[1] for record in self.log_queue}

    def idle(self, tag):
        return self.state[tag] == FREE and not self.ret_busy[tag]

    def verdict(self, msg, session_valid):
        tag = msg["tag"]
        if not (session_valid and msg["session"] == SESSION and msg["gen"] == self.gen[tag]):
            return STALE
        ctx = msg["ctx"]
        src_ok = msg["src"] == ctx["dest"]
        if msg["mtype"] == MSG_RD_RSP:
            if msg["status"] == 0:
                fits = not ctx["write"] and msg["len"] == ctx["len"] and \
                    msg["beats_m1"] == ctx["len"]
            else:
                fits = not ctx["write"] and msg["beats_m1"] == 0
        else:
            fits = ctx["write"] and msg["beats_m1"] == 0
        if self.state[tag] == OUTSTANDING:
            return CLAIM if fits and src_ok else MALFORMED
        if self.state[tag] == QUARANTINED:
            return LATE if src_ok else MALFORMED
        return DUPLICATE

    def step(self, inp, session_valid, port_busy):
        """Applies one cycle of events; returns the combinational outputs expected."""
        out = {"grant": 0, "discard": 0, "accepted": [0, 0], "cpl": [None, None, None],
               "strike": [None, None], "verdict": None, "timeout": [0, 0], "dest": [0, 0],
               "not_sent": 0, "log": None, "lost": [0, 0], "releases": []}
        start = list(self.state)
        new = list(self.state)
        log_waiting = len(self.log_queue) > 0
        assert not (self.steal_due() and port_busy), "port taken by the matcher in a steal cycle"

        # Send, discard and head abort. Only the grant needs req_send.
        tx = inp.get("tx")
        if tx is not None:
            tag, abort, send = tx
            if start[tag] == PENDING and not abort:
                if send:
                    out["grant"] = 1
                    new[tag] = OUTSTANDING
            elif start[tag] == PENDING:
                out["discard"] = 1
                out["cpl"][2] = (tag, ERR_NOT_SENT)
                out["not_sent"] |= 4
                new[tag] = FREE
            elif start[tag] == ABORTED_UNSENT:
                out["discard"] = 1
                new[tag] = FREE

        # Response
        msg = inp.get("rsp")
        if msg is not None:
            verdict = self.verdict(msg, session_valid)
            out["verdict"] = verdict
            if verdict in (CLAIM, LATE):
                new[msg["tag"]] = FREE

        # Abort lanes in order
        for lane in range(2):
            event = inp["lanes"][lane]
            if event is None:
                continue
            tag, kind, write, dest = event
            state = new[tag]
            if kind == RELEASE_DRAIN:
                if state == QUARANTINED:
                    out["accepted"][lane] = 1
                    new[tag] = FREE
                continue
            if state not in (PENDING, OUTSTANDING):
                continue
            out["accepted"][lane] = 1
            code = abort_code(state, kind, write)
            out["cpl"][lane] = (tag, code)
            if state == PENDING:
                out["not_sent"] |= 1 << lane
            new[tag] = ABORTED_UNSENT if state == PENDING else QUARANTINED
            if kind == ABORT_TIMEOUT:
                out["timeout"][lane] = 1
                if state == OUTSTANDING:
                    out["strike"][lane] = dest
                record = (code, tag, self.gen[tag], dest, self.ctx[tag]["id"],
                          self.ctx[tag]["addr"])
                if len(self.log_queue) < LOG_QUEUE_DEPTH:
                    self.log_queue.append(record)
                else:
                    out["lost"][lane] = 1
            else:
                out["dest"][lane] = 1

        # Log record: the oldest queued record reads its context in a cycle the
        # matcher leaves the port alone, and comes out one cycle later. A record
        # queued in this cycle is not read before the next one. After waiting
        # LOG_WAIT_LIMIT cycles it stalls the matcher for one cycle and reads.
        out["log"] = self.log_out
        self.log_out = None
        if log_waiting and not port_busy:
            self.log_out = self.log_queue.pop(0)
            self.log_wait = 0
        elif log_waiting:
            self.log_wait += 1

        # Allocation and return done
        alloc = inp.get("alloc")
        if alloc is not None:
            tag, gen, ctx = alloc
            assert tag in self.available, f"allocation of tag {tag} not in the free list"
            self.available.discard(tag)
            new[tag] = PENDING
            self.gen[tag] = gen
            self.ctx[tag] = ctx
        busy = list(self.ret_busy)
        if alloc is not None:
            busy[alloc[0]] = True
        done = inp.get("ret")
        if done is not None:
            assert busy[done], "return done on an idle return"
            busy[done] = False
            self.completed.discard(done)

        # Tags that became idle go back to the free list
        for tag in range(self.num_tags):
            was_idle = start[tag] == FREE and not self.ret_busy[tag]
            if not was_idle and new[tag] == FREE and not busy[tag]:
                out["releases"].append(tag)
                self.available.add(tag)
        self.state = new
        self.ret_busy = busy
        for entry in out["cpl"]:
            if entry is not None:
                self.completed.add(entry[0])
        return out


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tag_w = len(dut.free_tag)
        self.num_tags = 1 << self.tag_w
        self.data_w = len(dut.rx_data)
        self.model = Table(self.num_tags)
        self.cycle = 0
        self.expect = {}
        self.queue = []
        self.messages = []
        self.beats = []
        self.stage1 = None
        self.session_valid = 1
        self.hits = {}
        self.last_msg = None
        self.previous_claim = None

    def hit(self, name):
        self.hits[name] = self.hits.get(name, 0) + 1

    def later(self, cycle, key, value):
        self.expect.setdefault(cycle, {}).setdefault(key, []).append(value)

    def idle_inputs(self):
        d = self.dut
        d.alloc_valid.value = 0
        d.tx_req_valid.value = 0
        d.tx_req_send.value = 0
        d.tx_req_abort.value = 0
        d.lane_valid.value = 0
        d.ret_valid.value = 0
        d.rx_valid.value = 0
        d.rx_sop.value = 0
        d.rx_eop.value = 0

    async def reset(self, cycles=3):
        d = self.dut
        await FallingEdge(d.clk)
        d.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        self.model.reset()
        self.cycle = 0
        self.expect = {}
        self.queue = []
        self.messages = []
        self.beats = []
        self.stage1 = None

    # Stimulus

    def new_ctx(self):
        return {"write": self.rng.random() < 0.4, "len": self.rng.randrange(4),
                "dest": self.rng.randrange(4), "id": self.rng.randrange(256),
                "addr": self.rng.getrandbits(64) & ~0x3F}

    def make_message(self):
        m = self.model
        r = self.rng.random()
        outstanding = [t for t in range(self.num_tags) if m.state[t] == OUTSTANDING]
        quarantined = [t for t in range(self.num_tags) if m.state[t] == QUARANTINED]
        if r < 0.45 and outstanding:
            tag = self.rng.choice(outstanding)
            ctx = m.ctx[tag]
            msg = {"tag": tag, "gen": m.gen[tag], "session": SESSION, "src": ctx["dest"]}
            if ctx["write"]:
                msg.update(mtype=MSG_WR_RSP, status=self.rng.choice([0, 0, 0, 1, 2, 3]),
                           len=0, beats_m1=0)
            elif self.rng.random() < 0.8:
                msg.update(mtype=MSG_RD_RSP, status=0, len=ctx["len"], beats_m1=ctx["len"])
            else:
                msg.update(mtype=MSG_RD_RSP, status=self.rng.choice([1, 2, 3]), len=ctx["len"],
                           beats_m1=0)
            shape = self.rng.random()
            if shape < 0.08:
                msg["src"] ^= 1
            elif shape < 0.12:
                msg["session"] ^= 2
            elif shape < 0.15:
                msg["mtype"] ^= MSG_RD_RSP ^ MSG_WR_RSP
            elif shape < 0.18:
                wrong = self.rng.randrange(1, 4)
                if self.rng.random() < 0.7:
                    msg["beats_m1"] = (msg["beats_m1"] + wrong) % 4
                if self.rng.random() < 0.7:
                    msg["len"] = (msg["len"] + wrong) % 4
            elif shape < 0.2:
                msg.update(mtype=MSG_RD_RSP, status=self.rng.choice([1, 2, 3]),
                           beats_m1=self.rng.randrange(1, 4))
        elif r < 0.55 and self.last_msg is not None:
            msg = dict(self.last_msg)
            self.hit("resend")
        elif r < 0.7 and quarantined:
            tag = self.rng.choice(quarantined)
            ctx = m.ctx[tag]
            msg = {"tag": tag, "gen": m.gen[tag], "session": SESSION, "src": ctx["dest"],
                   "mtype": MSG_WR_RSP if ctx["write"] else MSG_RD_RSP, "status": 0,
                   "len": ctx["len"], "beats_m1": 0 if ctx["write"] else ctx["len"]}
            if self.rng.random() < 0.1:
                msg["src"] ^= 1
        elif r < 0.8:
            tag = self.rng.randrange(self.num_tags)
            msg = {"tag": tag, "gen": (m.gen[tag] - 1) % 16, "session": SESSION, "src": 0,
                   "mtype": MSG_RD_RSP, "status": 0, "len": 0, "beats_m1": 0}
        elif r < 0.9:
            msg = {"tag": 0, "gen": 0, "session": self.rng.randrange(16),
                   "src": self.rng.randrange(1024), "mtype": MSG_DRAIN_ANSWER, "status": 0,
                   "len": 0, "beats_m1": 0, "marker": self.rng.randrange(4)}
        else:
            msg = {"tag": self.rng.randrange(512), "gen": 0, "session": SESSION, "src": 0,
                   "mtype": self.rng.choice([MSG_RD_REQ, MSG_RD_RSP]), "status": 0, "len": 0,
                   "beats_m1": 0}
        msg.setdefault("marker", 0)
        msg["data"] = [self.rng.getrandbits(self.data_w) for _ in range(msg["beats_m1"] + 1)]
        self.last_msg = msg
        return msg

    def pick_lane(self, lane, tx_tag, rsp_tag):
        m = self.model
        r = self.rng.random()
        if r < 0.2 and tx_tag is not None:
            tag = tx_tag
        elif r < 0.4 and rsp_tag is not None:
            tag = rsp_tag
        else:
            busy = [t for t in range(self.num_tags) if m.state[t] != FREE]
            tag = self.rng.choice(busy) if busy and self.rng.random() < 0.9 else \
                self.rng.randrange(self.num_tags)
        kind = self.rng.choice([ABORT_TIMEOUT, ABORT_TIMEOUT, ABORT_DEST, RELEASE_DRAIN])
        dest = m.ctx[tag]["dest"] if m.ctx[tag] else 0
        return (tag, kind, lane, dest)

    # One clock cycle

    async def cycle_step(self, traffic=True, rates=None):
        d = self.dut
        m = self.model
        rates = rates or {}
        await FallingEdge(d.clk)
        self.idle_inputs()
        inp = {"lanes": [None, None]}

        # Registered outputs seen at the start of the cycle
        free_valid = int(d.free_valid.value)
        if free_valid:
            tag = int(d.free_tag.value)
            assert tag in m.available, f"free list offers tag {tag}, which is in use"
            assert tag not in m.queued_tags(), f"free list offers tag {tag} before its log read"
            assert int(d.free_gen.value) == (m.gen[tag] + 1) % 16, "free_gen is not gen + 1"
            if m.reset_order:
                assert tag == m.reset_order[0], "reset order of the free list"

        # Allocation
        if free_valid and self.rng.random() < rates.get("alloc", 0.5) and traffic:
            tag = int(d.free_tag.value)
            gen = int(d.free_gen.value)
            ctx = self.new_ctx()
            d.alloc_valid.value = 1
            d.alloc_tag.value = tag
            d.alloc_gen.value = gen
            d.alloc_id.value = ctx["id"]
            d.alloc_write.value = int(ctx["write"])
            d.alloc_len.value = ctx["len"]
            d.alloc_dest.value = ctx["dest"]
            d.alloc_tclass.value = 0
            d.alloc_prot.value = 0
            d.alloc_addr.value = ctx["addr"]
            inp["alloc"] = (tag, gen, ctx)
            if m.reset_order:
                m.reset_order.pop(0)

        # Request queue head. req_send comes and goes like link credit, and is also
        # driven while no head is shown, where it must not grant anything.
        tx_tag = None
        send = self.rng.random() < rates.get("send", 0.75)
        d.tx_req_send.value = int(send)
        if self.queue and self.rng.random() < rates.get("tx", 0.6):
            tx_tag = self.queue[0]
            abort = self.rng.random() < rates.get("head_abort", 0.1)
            d.tx_req_valid.value = 1
            d.tx_req_abort.value = int(abort)
            d.tx_req_tag.value = tx_tag
            inp["tx"] = (tx_tag, abort, send)
        elif self.queue:
            d.tx_req_tag.value = self.queue[0]

        # Receive stream
        if not self.beats and traffic and self.rng.random() < rates.get("rsp", 0.5):
            if self.rng.random() < rates.get("stale", 0.0):
                msg = stale_beat(self, self.rng.randrange(self.num_tags))
                msg.update(marker=0, data=[self.rng.getrandbits(self.data_w)])
                self.last_msg = msg
            else:
                msg = self.make_message()
            for index, data in enumerate(msg["data"]):
                self.beats.append((msg, index))
        ready = self.check_ready()
        accepted_beat = None
        if self.beats and self.rng.random() < rates.get("beat", 0.9):
            msg, index = self.beats[0]
            last = index == msg["beats_m1"]
            d.rx_valid.value = 1
            d.rx_sop.value = int(index == 0)
            d.rx_eop.value = int(last)
            d.rx_beats_m1.value = msg["beats_m1"]
            d.rx_hdr.value = header(msg["mtype"], msg["tag"], msg["gen"], msg["session"],
                                    msg["src"], msg["len"], msg["status"], msg["marker"])
            d.rx_data.value = msg["data"][index]
            if ready:
                self.beats.pop(0)
                accepted_beat = (msg, index)
            else:
                self.hit("beat_held")
        in_range = lambda msg: msg["tag"] < self.num_tags
        is_rsp = lambda msg: msg["mtype"] in (MSG_RD_RSP, MSG_WR_RSP) and in_range(msg)
        port_busy = accepted_beat is not None and accepted_beat[1] == 0 and \
            is_rsp(accepted_beat[0])

        # Stage 1 message judged this cycle
        rsp_tag = None
        stage = self.stage1
        if stage is not None and stage[1] == 0 and is_rsp(stage[0]):
            stage[0]["ctx"] = m.ctx[stage[0]["tag"]] or {"write": 0, "len": 0, "dest": -1}
            inp["rsp"] = stage[0]
            rsp_tag = stage[0]["tag"]

        # Abort lanes
        lane_fields = {"valid": 0, "tag": 0, "kind": 0, "write": 0, "dest": 0}
        for lane in range(2):
            if traffic and self.rng.random() < rates.get("lane", 0.3):
                event = self.pick_lane(lane, tx_tag, rsp_tag)
                tag, kind, write, dest = event
                lane_fields["valid"] |= 1 << lane
                lane_fields["tag"] |= tag << (lane * self.tag_w)
                lane_fields["kind"] |= kind << (2 * lane)
                lane_fields["write"] |= write << lane
                lane_fields["dest"] |= dest << (10 * lane)
                inp["lanes"][lane] = event
        d.lane_valid.value = lane_fields["valid"]
        d.lane_tag.value = lane_fields["tag"]
        d.lane_kind.value = lane_fields["kind"]
        d.lane_write.value = lane_fields["write"]
        d.lane_dest.value = lane_fields["dest"]

        # Return done for a tag whose completion has gone out
        ready = sorted(t for t in m.completed if m.ret_busy[t])
        if ready and self.rng.random() < rates.get("ret", 0.4):
            tag = self.rng.choice(ready)
            for candidate in (tx_tag, rsp_tag):
                if candidate in ready and self.rng.random() < 0.5:
                    tag = candidate
            d.ret_valid.value = 1
            d.ret_tag.value = tag
            inp["ret"] = tag

        await ReadOnly()
        before = list(m.state)
        out = m.step(inp, self.session_valid, port_busy)
        self.check_now(inp, out, before)

        # Matcher outputs one cycle after the verdict
        if stage is not None:
            self.expect_matcher(stage, out)
        self.stage1 = accepted_beat

        if "alloc" in inp:
            self.queue.append(inp["alloc"][0])
        if out["grant"] or out["discard"]:
            self.queue.pop(0)
        self.cycle += 1

    async def directed_step(self, alloc=None, tx=None, lanes=(None, None), beat=None, ret=None,
                            alloc_if_free=False):
        """One cycle with the given events, checked against the model like a random cycle.

        alloc is a context to allocate on the free-list head, tx a (tag, abort) pair or a
        (tag, abort, send) triple for the request queue head (send defaults to 1), lanes two (tag, kind, write, dest) events or None, and beat a
        one-beat message for the receive stream. With alloc_if_free the allocation is made
        only if the free list offers a tag. The result tells whether the beat was held back
        (held) and which tag was allocated (allocated).
        """
        d = self.dut
        m = self.model
        await FallingEdge(d.clk)
        self.idle_inputs()
        inp = {"lanes": list(lanes)}
        ready = self.check_ready()
        allocated = None

        if alloc_if_free and not int(d.free_valid.value):
            alloc = None
        if alloc is not None:
            assert int(d.free_valid.value) == 1, "directed allocation without a free tag"
            tag = int(d.free_tag.value)
            gen = int(d.free_gen.value)
            assert tag in m.available and tag not in m.queued_tags()
            d.alloc_valid.value = 1
            d.alloc_tag.value = tag
            d.alloc_gen.value = gen
            d.alloc_id.value = alloc["id"]
            d.alloc_write.value = int(alloc["write"])
            d.alloc_len.value = alloc["len"]
            d.alloc_dest.value = alloc["dest"]
            d.alloc_tclass.value = 0
            d.alloc_prot.value = 0
            d.alloc_addr.value = alloc["addr"]
            inp["alloc"] = (tag, gen, alloc)
            self.last_alloc_tag = tag
            allocated = tag
            if m.reset_order:
                m.reset_order.pop(0)

        if tx is not None:
            tx = (tx[0], tx[1], tx[2] if len(tx) > 2 else True)
            d.tx_req_valid.value = 1
            d.tx_req_send.value = int(tx[2])
            d.tx_req_abort.value = int(tx[1])
            d.tx_req_tag.value = tx[0]
            inp["tx"] = tx

        port_busy = False
        if beat is not None:
            beat.setdefault("marker", 0)
            beat.setdefault("data", [0])
            d.rx_valid.value = 1
            d.rx_sop.value = 1
            d.rx_eop.value = 1
            d.rx_beats_m1.value = 0
            d.rx_hdr.value = header(beat["mtype"], beat["tag"], beat["gen"], beat["session"],
                                    beat["src"], beat["len"], beat["status"], beat["marker"])
            d.rx_data.value = beat["data"][0]
            port_busy = ready and beat["mtype"] in (MSG_RD_RSP, MSG_WR_RSP) and \
                beat["tag"] < self.num_tags

        stage = self.stage1
        if stage is not None and stage[0]["mtype"] in (MSG_RD_RSP, MSG_WR_RSP) and \
                stage[0]["tag"] < self.num_tags:
            stage[0]["ctx"] = m.ctx[stage[0]["tag"]] or {"write": 0, "len": 0, "dest": -1}
            inp["rsp"] = stage[0]

        fields = {"valid": 0, "tag": 0, "kind": 0, "write": 0, "dest": 0}
        for lane, event in enumerate(lanes):
            if event is None:
                continue
            tag, kind, write, dest = event
            fields["valid"] |= 1 << lane
            fields["tag"] |= tag << (lane * self.tag_w)
            fields["kind"] |= kind << (2 * lane)
            fields["write"] |= write << lane
            fields["dest"] |= dest << (10 * lane)
        d.lane_valid.value = fields["valid"]
        d.lane_tag.value = fields["tag"]
        d.lane_kind.value = fields["kind"]
        d.lane_write.value = fields["write"]
        d.lane_dest.value = fields["dest"]

        if ret is not None:
            d.ret_valid.value = 1
            d.ret_tag.value = ret
            inp["ret"] = ret

        await ReadOnly()
        before = list(m.state)
        out = m.step(inp, self.session_valid, port_busy)
        self.check_now(inp, out, before)
        if stage is not None:
            self.expect_matcher(stage, out)
        self.stage1 = (beat, 0) if beat is not None and ready else None
        out["held"] = beat is not None and not ready
        out["allocated"] = allocated
        self.cycle += 1
        return out

    def expect_matcher(self, stage, out):
        msg, index = stage
        nxt = self.cycle + 1
        if index == 0:
            if msg["mtype"] == MSG_DRAIN_ANSWER:
                self.later(nxt, "answer", (msg["src"], msg["marker"], msg["session"]))
                msg["claim"] = False
            elif out["verdict"] is None:
                self.later(nxt, "evt", "rsp_malformed")
                msg["claim"] = False
            else:
                name = ["rsp_claimed", "rsp_late", "rsp_stale", "rsp_duplicate",
                        "rsp_malformed"][out["verdict"]]
                self.later(nxt, "evt", name)
                msg["claim"] = out["verdict"] == CLAIM
                if msg["claim"]:
                    self.later(nxt, "clear", msg["ctx"]["dest"])
        if msg["claim"]:
            if msg["mtype"] == MSG_RD_RSP and msg["status"] == 0:
                self.later(nxt, "rob", (msg["tag"], index, msg["data"][index]))
            if index == msg["beats_m1"]:
                code = ERR_NONE if msg["status"] == 0 else REMOTE_CODE[msg["status"]]
                self.later(nxt, "cpl", (msg["tag"], code))
                self.model.completed.add(msg["tag"])

    # Checks

    def check_ready(self):
        """The matcher takes a beat in every cycle but a steal cycle of the log."""
        ready = int(self.dut.rx_ready.value)
        assert ready == int(not self.model.steal_due()), \
            f"matcher ready {ready} at cycle {self.cycle}, log wait {self.model.log_wait}"
        if not ready:
            self.hit("steal")
        return ready

    def check_now(self, inp, out, before):
        d = self.dut
        m = self.model
        assert int(d.tx_grant.value) == out["grant"], f"grant at cycle {self.cycle}"
        assert int(d.tx_discard.value) == out["discard"], f"discard at cycle {self.cycle}"
        accepted = int(d.lane_accepted.value)
        for lane in range(2):
            assert (accepted >> lane) & 1 == out["accepted"][lane], \
                f"lane {lane} accepted at cycle {self.cycle}: {inp['lanes'][lane]}"
        cpl_valid = int(d.cpl_valid.value)
        tokens = payload(d.cpl_token)
        codes = payload(d.cpl_code)
        prio = payload(d.cpl_priority)
        token_w = self.tag_w + 1
        for source in range(3):
            exp = out["cpl"][source]
            assert (cpl_valid >> source) & 1 == (exp is not None), \
                f"completion source {source} at cycle {self.cycle}"
            if exp is not None:
                assert (tokens >> (source * token_w)) & ((1 << token_w) - 1) == exp[0]
                assert (codes >> (source * 4)) & 15 == exp[1], f"completion code {source}"
                assert (prio >> source) & 1 == 1
        strikes = int(d.strike_valid.value)
        strike_dest = payload(d.strike_dest)
        for lane in range(2):
            exp = out["strike"][lane]
            assert (strikes >> lane) & 1 == (exp is not None), f"strike {lane}"
            if exp is not None:
                assert (strike_dest >> (10 * lane)) & 1023 == exp
        if out["verdict"] is not None:
            assert int(d.rsp_evt_valid.value) == 1
            assert int(d.rsp_verdict.value) == out["verdict"], \
                f"verdict at cycle {self.cycle} for {inp['rsp']}"
        else:
            assert int(d.rsp_evt_valid.value) == 0
        evt = unpack(int(d.evt_ort.value), EVT_FIELDS)
        assert evt["timeout_abort"] == out["timeout"][0] | (out["timeout"][1] << 1)
        assert evt["dest_abort"] == out["dest"][0] | (out["dest"][1] << 1)
        assert evt["not_sent"] == out["not_sent"]
        assert int(d.log_lost.value) == out["lost"][0] | (out["lost"][1] << 1), "lost records"
        if out["log"] is not None:
            assert int(d.log_valid.value) == 1, f"log record missing at cycle {self.cycle}"
            rec = unpack(payload(d.log_rec), LOG_FIELDS)
            got = (rec["code"], rec["tag"], rec["gen"], rec["dest"], rec["id"], rec["addr"])
            assert got == out["log"], f"log record {got} != {out['log']}"
            self.hit("log")
        else:
            assert int(d.log_valid.value) == 0, f"unexpected log record at cycle {self.cycle}"

        # State vectors, from the state at the start of the cycle
        live = int(d.live.value)
        quarantined = int(d.quarantined.value)
        for tag in range(self.num_tags):
            assert (live >> tag) & 1 == (before[tag] in (PENDING, OUTSTANDING)), "live vector"
            assert (quarantined >> tag) & 1 == (before[tag] == QUARANTINED), "quarantined vector"
        assert int(d.all_quarantined.value) == all(s == QUARANTINED for s in before)
        assert int(d.tags_quarantined.value) == before.count(QUARANTINED), "quarantine count"

        # Registered matcher outputs due this cycle
        due = self.expect.pop(self.cycle, {})
        rob = due.get("rob", [])
        assert int(d.rob_valid.value) == len(rob), f"ROB write at cycle {self.cycle}"
        if rob:
            assert (payload(d.rob_tag), payload(d.rob_beat), payload(d.rob_data)) == rob[0]
        cpl = due.get("cpl", [])
        assert (cpl_valid >> 3) & 1 == len(cpl), f"matcher completion at cycle {self.cycle}"
        if cpl:
            token = (tokens >> (3 * token_w)) & ((1 << token_w) - 1)
            assert (token, (codes >> 12) & 15) == cpl[0]
            assert (prio >> 3) & 1 == 0
        clear = due.get("clear", [])
        assert int(d.clear_valid.value) == len(clear)
        if clear:
            assert payload(d.clear_dest) == clear[0]
        answer = due.get("answer", [])
        assert int(d.answer_valid.value) == len(answer)
        if answer:
            got = (payload(d.answer_src), payload(d.answer_num),
                   payload(d.answer_session))
            assert got == answer[0]
        evt_match = unpack(int(d.evt_match.value), EVT_FIELDS)
        names = due.get("evt", [])
        for name in ("rsp_claimed", "rsp_late", "rsp_stale", "rsp_duplicate", "rsp_malformed"):
            assert evt_match[name] == (name in names), f"{name} at cycle {self.cycle}"

        # Corner cases reached
        if inp.get("rsp") and out["verdict"] in (CLAIM, LATE):
            if any(e and e[0] == inp["rsp"]["tag"] for e in inp["lanes"]):
                self.hit("response_and_abort")
            if inp.get("ret") == inp["rsp"]["tag"]:
                self.hit("late_and_return")
        if out["grant"] and any(e and e[0] == inp["tx"][0] and out["cpl"][i]
                                for i, e in enumerate(inp["lanes"])):
            self.hit("grant_and_abort")
        if out["cpl"][2] and any(e and e[0] == inp["tx"][0] for e in inp["lanes"]):
            self.hit("head_abort_and_lane")
        if inp.get("tx") and not inp["tx"][2]:
            if out["discard"] and not inp["tx"][1]:
                self.hit("discard_without_send")
            elif not out["discard"]:
                self.hit("held_without_send")
        if out["verdict"] is not None:
            self.hit(["claim", "late", "stale", "duplicate", "malformed"][out["verdict"]])
            key = (inp["rsp"]["tag"], inp["rsp"]["gen"])
            if out["verdict"] == DUPLICATE and self.previous_claim == (key, self.cycle - 1):
                self.hit("duplicate_after_claim")
            if out["verdict"] == CLAIM:
                self.previous_claim = (key, self.cycle)
        if len(out["releases"]) >= 2:
            self.hit("multi_release")
        if any(out["lost"]):
            self.hit("log_lost")

    async def quiesce(self, limit=4000):
        """Finishes every request and returns every tag to the free list."""
        m = self.model
        for _ in range(limit):
            if all(m.idle(t) for t in range(self.num_tags)) and not self.beats and \
                    self.stage1 is None:
                break
            await self.cycle_step(traffic=False, rates={"tx": 1.0, "ret": 0.9})
            # Answer what is outstanding and release what is quarantined
            if not self.beats:
                for tag in range(self.num_tags):
                    if m.state[tag] in (OUTSTANDING, QUARANTINED):
                        ctx = m.ctx[tag]
                        msg = {"tag": tag, "gen": m.gen[tag], "session": SESSION,
                               "src": ctx["dest"], "status": 0, "marker": 0, "len": ctx["len"],
                               "mtype": MSG_WR_RSP if ctx["write"] else MSG_RD_RSP,
                               "beats_m1": 0 if ctx["write"] else ctx["len"]}
                        msg["data"] = [self.rng.getrandbits(self.data_w)
                                       for _ in range(msg["beats_m1"] + 1)]
                        self.beats += [(msg, i) for i in range(msg["beats_m1"] + 1)]
                        break
        assert all(m.idle(t) for t in range(self.num_tags)), "table did not drain"


async def start(dut, seed):
    dut.rst_n.value = 0
    Clock(dut.clk, 10, unit="ns").start()
    bench = Bench(dut, seed)
    dut.session_valid.value = 1
    dut.session.value = SESSION
    dut.lane_tag.value = 0
    dut.lane_kind.value = 0
    dut.lane_write.value = 0
    dut.lane_dest.value = 0
    dut.rx_hdr.value = 0
    dut.rx_data.value = 0
    dut.rx_beats_m1.value = 0
    await bench.reset()
    return bench


async def drain_and_reuse(bench):
    """Empties the table, then checks that every tag can be allocated again, once."""
    await bench.quiesce()
    d = bench.dut
    for _ in range(8):
        await FallingEdge(d.clk)
        bench.idle_inputs()
        bench.cycle += 1
    await ReadOnly()
    assert int(d.any_busy.value) == 0, "any_busy stays high with every tag idle"
    assert int(d.tags_free.value) == bench.num_tags, "free count with every tag idle"
    seen = set()
    for _ in range(bench.num_tags):
        await FallingEdge(d.clk)
        bench.idle_inputs()
        assert int(d.free_valid.value) == 1, "free list stalls with every tag idle"
        tag = int(d.free_tag.value)
        assert tag not in seen, f"tag {tag} handed out twice"
        seen.add(tag)
        d.alloc_valid.value = 1
        d.alloc_tag.value = tag
        d.alloc_gen.value = int(d.free_gen.value)
    await FallingEdge(d.clk)
    bench.idle_inputs()
    await ReadOnly()
    assert seen == set(range(bench.num_tags))
    assert int(d.free_valid.value) == 0, "free list offers a tag with every tag allocated"
    assert int(d.tags_free.value) == 0


@cocotb.test()
async def test_reset_order(dut):
    """After reset the free list hands out 0, 1, 2 and so on at once, one per cycle."""
    bench = await start(dut, 1)
    d = dut
    for expected in range(bench.num_tags):
        await FallingEdge(d.clk)
        assert int(d.tags_free.value) == bench.num_tags - expected
        assert int(d.free_valid.value) == 1
        assert int(d.free_tag.value) == expected
        assert int(d.free_gen.value) == 1
        d.alloc_valid.value = 1
        d.alloc_tag.value = expected
        d.alloc_gen.value = 1
    await FallingEdge(d.clk)
    d.alloc_valid.value = 0
    await ReadOnly()
    assert int(d.free_valid.value) == 0
    assert int(d.live.value) == (1 << bench.num_tags) - 1
    assert int(d.any_live.value) == 1


@cocotb.test()
async def test_random_events(dut):
    """Random events with same-cycle collisions, checked against the model every cycle."""
    bench = await start(dut, 7)
    for phase in range(4):
        for _ in range(3000):
            await bench.cycle_step()
        if phase == 1:
            # Reset in mid-traffic, then traffic again in the first cycle after it
            await bench.reset(cycles=2)

    # Dense aborts under steady responses, so that the log queue fills and drops
    for _ in range(1500):
        await bench.cycle_step(rates={"lane": 0.9, "rsp": 1.0, "alloc": 0.9, "tx": 0.9,
                                      "stale": 0.8, "beat": 0.97})
    await drain_and_reuse(bench)
    dut._log.info("corner cases reached: %s", bench.hits)
    corners = ["response_and_abort", "grant_and_abort", "head_abort_and_lane", "multi_release",
               "discard_without_send", "held_without_send",
               "log", "late_and_return", "claim", "late", "stale", "duplicate", "malformed",
               "duplicate_after_claim", "steal", "beat_held"]
    # Every queued record holds its own tag until its context is read, so with
    # no more tags than queue entries a record can never be dropped
    if bench.num_tags > LOG_QUEUE_DEPTH:
        corners.append("log_lost")
    else:
        assert bench.hits.get("log_lost", 0) == 0
    for name in corners:
        assert bench.hits.get(name, 0) > 0, f"corner case {name} never reached"


@cocotb.test()
async def test_session_invalid(dut):
    """Without a valid session every response is stale and nothing is claimed."""
    bench = await start(dut, 11)
    bench.session_valid = 0
    dut.session_valid.value = 0
    for _ in range(1500):
        await bench.cycle_step()
    assert bench.hits.get("claim", 0) == 0 and bench.hits.get("late", 0) == 0
    assert bench.hits.get("stale", 0) > 0


@cocotb.test()
async def test_short_random_events(dut):
    """A short random run, kept for the full-size table, where the header tag has no spare bits."""
    bench = await start(dut, 23)
    for _ in range(1500):
        await bench.cycle_step()
    for name in ("claim", "stale"):
        assert bench.hits.get(name, 0) > 0, f"no {name} verdict in the run"


def fixed_ctx(bench, dest, write=False):
    """A one-beat request context with a random ID and address."""
    return {"write": write, "len": 0, "dest": dest, "id": bench.rng.randrange(256),
            "addr": bench.rng.getrandbits(64) & ~0x3F}


def stale_beat(bench, tag):
    """A response header whose generation is old: it holds the context port and changes nothing."""
    return {"tag": tag, "gen": (bench.model.gen[tag] - 1) % 16, "session": SESSION, "src": 0,
            "mtype": MSG_RD_RSP, "status": 0, "len": 0, "beats_m1": 0}


async def fill_outstanding(bench, count):
    """Allocates count one-beat reads to destinations 0 to 3 and sends them."""
    tags = []
    for index in range(count):
        await bench.directed_step(alloc=fixed_ctx(bench, index % 4))
        tags.append(bench.last_alloc_tag)
    for tag in tags:
        await bench.directed_step(tx=(tag, False))
    assert all(bench.model.state[tag] == OUTSTANDING for tag in tags)
    return tags


@cocotb.test()
async def test_log_burst_port_busy(dut):
    """Timeouts on both lanes on consecutive cycles while the matcher reads the context port every cycle."""
    bench = await start(dut, 31)
    m = bench.model
    count = min(bench.num_tags, 12)
    tags = await fill_outstanding(bench, count)
    stream = [tag for tag in range(bench.num_tags) if tag not in tags] or tags

    # Responses hold the port from here on
    for index in range(2):
        await bench.directed_step(beat=stale_beat(bench, stream[index % len(stream)]))

    # One capture on lane 0 alone, then pairs, so that the queue reaches 7
    # with a pair coming and then stays full
    captured = []
    lost = 0
    plan = [(tags[0], None)] + [(tags[i], tags[i + 1]) for i in range(1, count - 1, 2)]
    for index, (read_tag, write_tag) in enumerate(plan):
        lanes = [(read_tag, ABORT_TIMEOUT, 0, m.ctx[read_tag]["dest"]), None]
        if write_tag is not None:
            lanes[1] = (write_tag, ABORT_TIMEOUT, 1, m.ctx[write_tag]["dest"])
        out = await bench.directed_step(lanes=lanes,
                                        beat=stale_beat(bench, stream[index % len(stream)]))
        assert out["timeout"] == [1, int(write_tag is not None)]
        assert out["log"] is None
        for lane, tag in enumerate((read_tag, write_tag)):
            if tag is None:
                continue
            if out["lost"][lane]:
                lost += 1
            else:
                captured.append(tag)
    total = len(captured) + lost
    if total > LOG_QUEUE_DEPTH:
        assert len(captured) == LOG_QUEUE_DEPTH and lost == total - LOG_QUEUE_DEPTH, \
            f"{len(captured)} captures queued and {lost} lost"

    # While the port stays busy a record leaves only by taking the port, once
    # the oldest has waited its limit, and every such read holds back one beat
    records = []
    record_cycles = []
    held = 0
    for index in range(40):
        out = await bench.directed_step(beat=stale_beat(bench, stream[index % len(stream)]))
        held += int(out["held"])
        if out["log"] is not None:
            records.append(out["log"])
            record_cycles.append(bench.cycle)
    assert records, "no record read while the port was busy"
    assert held == len(records), f"{held} beats held back for {len(records)} records"
    gaps = [b - a for a, b in zip(record_cycles, record_cycles[1:])]
    assert all(gap == LOG_WAIT_LIMIT + 1 for gap in gaps), f"records {gaps} cycles apart"

    # Stream ends: the rest come out oldest first, one per cycle
    for _ in range(LOG_QUEUE_DEPTH + 4):
        out = await bench.directed_step()
        if out["log"] is not None:
            records.append(out["log"])
    assert [record[1] for record in records] == captured, \
        f"log records {[record[1] for record in records]} against captures {captured}"
    assert all(record[0] in (ERR_READ_TIMEOUT, ERR_WRITE_UNKNOWN) for record in records)


@cocotb.test()
async def test_log_queued_tag_held(dut):
    """A queued tag that is freed and reaches the free-list head is not handed out before its log read."""
    bench = await start(dut, 37)
    m = bench.model
    d = dut

    # Allocate every tag so that the free list hands out released tags next
    tags = []
    for index in range(bench.num_tags):
        await bench.directed_step(alloc=fixed_ctx(bench, index % 4, write=bool(index % 2)))
        tags.append(bench.last_alloc_tag)
    for tag in tags:
        await bench.directed_step(tx=(tag, False))
    victim = tags[bench.num_tags // 2]
    victim_ctx = dict(m.ctx[victim])
    stream = [tag for tag in tags if tag != victim]

    # Timeout while the port is busy, then its late response and its return
    await bench.directed_step(beat=stale_beat(bench, stream[0]))
    out = await bench.directed_step(
        lanes=[(victim, ABORT_TIMEOUT, int(victim_ctx["write"]), victim_ctx["dest"]), None],
        beat=stale_beat(bench, stream[1]))
    assert out["timeout"][0] == 1 and m.state[victim] == QUARANTINED
    late = {"tag": victim, "gen": m.gen[victim], "session": SESSION, "src": victim_ctx["dest"],
            "mtype": MSG_WR_RSP if victim_ctx["write"] else MSG_RD_RSP, "status": 0, "len": 0,
            "beats_m1": 0}
    await bench.directed_step(beat=late)
    await bench.directed_step(beat=stale_beat(bench, stream[2]), ret=victim)
    assert victim in m.available, "the victim tag was not released"

    # The tag reaches the free-list head but stays held while the port is busy,
    # for fewer cycles than the log waits before it takes the port
    held_cycles = 0
    for index in range(LOG_WAIT_LIMIT - 4):
        await bench.directed_step(beat=stale_beat(bench, stream[(3 + index) % len(stream)]))
        if int(d.tags_free.value) >= 1 and int(d.free_tag.value) == victim:
            assert int(d.free_valid.value) == 0, "queued tag offered before its log read"
            held_cycles += 1
    assert held_cycles > 0, "the victim tag never reached the free-list head"
    assert m.log_queue and m.log_queue[0][1] == victim

    # The port goes idle: the context is read, then the tag is offered and reused
    await bench.directed_step()
    assert int(d.free_valid.value) == 0, "tag offered in the cycle of its context read"
    out = await bench.directed_step(alloc=fixed_ctx(bench, 1))
    assert out["log"] is not None and out["log"][1] == victim
    assert out["log"][4:] == (victim_ctx["id"], victim_ctx["addr"]), "record took a new context"


@cocotb.test()
async def test_log_wait_bounded(dut):
    """With the context port busy every cycle, queued records whose tags are free still read within the wait limit, and allocation resumes."""
    bench = await start(dut, 41)
    m = bench.model
    d = dut

    # Every tag allocated and sent, so the free list can only offer the victims
    tags = []
    for index in range(bench.num_tags):
        await bench.directed_step(alloc=fixed_ctx(bench, index % 4, write=bool(index % 3 == 0)))
        tags.append(bench.last_alloc_tag)
    for tag in tags:
        await bench.directed_step(tx=(tag, False))
    victims = tags[1::2][:4]
    contexts = {tag: dict(m.ctx[tag]) for tag in victims}
    stream = [tag for tag in tags if tag not in victims]
    beats = (stale_beat(bench, stream[index % len(stream)]) for index in range(10 ** 6))

    # From here on a response header arrives in every cycle. Held beats are offered again.
    pending_beat = None
    captured = []
    records = []
    held = 0
    last_progress = None

    async def step(**events):
        nonlocal pending_beat, held, last_progress
        beat = events.pop("beat", None) or pending_beat or next(beats)
        out = await bench.directed_step(beat=beat, **events)
        pending_beat = beat if out["held"] else None
        held += int(out["held"])
        for lane in range(2):
            if out["timeout"][lane]:
                captured.append(events["lanes"][lane][0])
        if out["log"] is not None:
            records.append(out["log"])
        if out["log"] is not None or any(out["timeout"]):
            last_progress = bench.cycle
        # No record waits for the port longer than the limit, counted from the
        # DUT's captures and records alone
        if len(captured) > len(records):
            assert bench.cycle - last_progress <= LOG_WAIT_LIMIT + 2, \
                f"log record waiting {bench.cycle - last_progress} cycles at cycle {bench.cycle}"
        return out

    for _ in range(3):
        await step()

    # Timeouts, then the late responses and the returns, so that each victim
    # is released into the free list while its record may still be queued
    for tag in victims:
        ctx = contexts[tag]
        await step(lanes=[(tag, ABORT_TIMEOUT, int(ctx["write"]), ctx["dest"]), None])
    assert captured == victims
    for tag in victims:
        ctx = contexts[tag]
        late = {"tag": tag, "gen": m.gen[tag], "session": SESSION, "src": ctx["dest"],
                "mtype": MSG_WR_RSP if ctx["write"] else MSG_RD_RSP, "status": 0, "len": 0,
                "beats_m1": 0}
        while True:
            out = await step(beat=late)
            if not out["held"]:
                break
        pending_beat = None
        await step()
        await step(ret=tag)
    assert all(tag in m.available for tag in victims), "a victim tag was not released"

    # Records come out while the stream runs, and every victim is allocated again
    reused = []
    limit = len(victims) * (LOG_WAIT_LIMIT + 2) + 40
    for _ in range(limit):
        out = await step(alloc=fixed_ctx(bench, 2), alloc_if_free=True)
        if out["allocated"] is not None:
            reused.append(out["allocated"])
        if len(reused) == len(victims):
            break
    assert [record[1] for record in records] == victims, "records out of capture order"
    for record in records:
        assert record[4:] == (contexts[record[1]]["id"], contexts[record[1]]["addr"]), \
            f"record of tag {record[1]} took a new context"
    assert sorted(reused) == sorted(victims), f"allocation stalled, reused {reused}"
    assert held == len(victims), f"{held} beats held back for {len(victims)} records"


@cocotb.test()
async def test_head_without_send(dut):
    """Without req_send a PENDING head waits, while an aborted head is still discarded and its tag freed."""
    bench = await start(dut, 43)
    m = bench.model
    d = dut
    tags = []
    for index in range(4):
        await bench.directed_step(alloc=fixed_ctx(bench, index % 4, write=bool(index % 2)))
        tags.append(bench.last_alloc_tag)

    def timeout_lanes(tag):
        ctx = m.ctx[tag]
        lanes = [None, None]
        lanes[int(ctx["write"])] = (tag, ABORT_TIMEOUT, int(ctx["write"]), ctx["dest"])
        return lanes

    # A PENDING head that cannot launch gets no answer
    for _ in range(3):
        await bench.directed_step(tx=(tags[1], False, False))
        assert int(d.tx_grant.value) == 0 and int(d.tx_discard.value) == 0
    assert m.state[tags[1]] == PENDING

    # The timer aborts it while it waits, then it is discarded without req_send
    out = await bench.directed_step(tx=(tags[1], False, False), lanes=timeout_lanes(tags[1]))
    assert int(d.tx_grant.value) == 0 and int(d.tx_discard.value) == 0
    assert out["cpl"][1] == (tags[1], ERR_NOT_SENT)
    assert m.state[tags[1]] == ABORTED_UNSENT
    await bench.directed_step(tx=(tags[1], False, False))
    assert int(d.tx_grant.value) == 0 and int(d.tx_discard.value) == 1
    assert m.state[tags[1]] == FREE
    out = await bench.directed_step(ret=tags[1])
    assert out["releases"] == [tags[1]], "discarded tag not released after its return"

    # A head abort without req_send completes the head and discards it
    out = await bench.directed_step(tx=(tags[0], True, False))
    assert int(d.tx_grant.value) == 0 and int(d.tx_discard.value) == 1
    assert out["cpl"][2] == (tags[0], ERR_NOT_SENT)

    # With req_send the next head is granted, and a grant beats a same-cycle abort
    await bench.directed_step(tx=(tags[2], False, True))
    assert int(d.tx_grant.value) == 1 and int(d.tx_discard.value) == 0
    await bench.directed_step(tx=(tags[3], False, True), lanes=timeout_lanes(tags[3]))
    assert int(d.tx_grant.value) == 1 and int(d.tx_discard.value) == 0
    assert m.state[tags[3]] == QUARANTINED
    await drain_and_reuse(bench)
