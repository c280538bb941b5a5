"""Stimulus and checking around atl_rob_tb: ingress, matcher and table roles."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from rob_model import (
    ERR_DECODE,
    ERR_DEST_ABORT_READ,
    ERR_DEST_ABORT_WRITE_UNKNOWN,
    ERR_DEST_FAILED,
    ERR_NONE,
    ERR_NOT_SENT,
    ERR_READ_TIMEOUT,
    ERR_REMOTE_DECERR,
    ERR_REMOTE_SLVERR,
    ERR_REMOTE_TIMEOUT,
    ERR_TAGS_QUARANTINED,
    ERR_UNSUPPORTED,
    ERR_WRITE_UNKNOWN,
    ModelError,
    RobModel,
)

NUM_TAGS = 512
NUM_LOCAL = NUM_TAGS // 8
LOCAL_W = (NUM_LOCAL - 1).bit_length()
NUM_SLOTS = 512
TOKEN_W = 10
DATA_W = 512

SRC_MATCH = 0
SRC_LANE0 = 1
SRC_LANE1 = 2
SRC_TX_ABORT = 3
SRC_LOCAL = 4
NUM_SRC = 5

# Smallest gap from an append to the first data beat of its response. The real
# path (request queue, link, remote node, matcher) is far longer.
MIN_DATA_DELAY = 3
# A return done must follow its last beat or B within this many cycles
RETURN_LATENCY = 8
# A read beat's reservation comes back no earlier than this many cycles after the
# beat was taken, because its slot must first pass through the slot free list
RSV_RETURN_MIN = 2


class Request:
    def __init__(self, axi_id, write, beats, local, source, code, delay, axi_len=None):
        self.axi_id = axi_id
        self.write = write
        self.beats = beats
        self.local = local
        self.source = source
        self.code = code
        self.delay = delay
        self.axi_len = beats - 1 if axi_len is None else axi_len
        self.token = None
        self.append_cycle = None
        self.complete_cycle = None
        self.finish_cycle = None

    @property
    def reserve(self):
        return not self.local and not self.write


class RobEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RobModel(NUM_TAGS, NUM_SLOTS)
        self.cycle = 0
        self.p_rready = 1.0
        self.p_bready = 1.0
        self.ready_fn = None
        self.match_in_order = False
        self.match_with_last = None
        self.errors = []
        self.r_accept_cycles = []
        self.b_accept_cycles = []
        self.rsv_return_cycles = []
        self.local_return_cycles = []
        self.append_gate = None
        self.monitors = []
        self.clear()

    def clear(self):
        # Credits as ingress keeps them: read slots and local tokens, counted
        # down on allocation and up on the buffer's returns
        self.rsv_credits = NUM_SLOTS
        self.local_free = (1 << NUM_LOCAL) - 1
        self.rsv_released = deque()
        self.local_finished = {}
        self.free_tags = deque(range(NUM_TAGS))
        self.append_q = deque()
        self.pending = [[] for _ in range(NUM_SRC)]
        self.match_msgs = deque()
        self.match_cur = None
        self.live = {}
        self.model.reset()

    # Setup
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 3, unit="ns").start())
        self.dut.port_en.value = 0
        self._idle_inputs()
        await self.reset(4)

    async def reset(self, cycles, early=0):
        # port_en falls with the reset or, as at the top, a few cycles ahead of the
        # unit's copy of it, and rises with it.
        self.dut.port_en.value = 0
        for _ in range(early):
            await self.step()
            self._check_ports_off()
        self.dut.rst_n.value = 0
        self._idle_inputs()
        self.clear()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self._check_ports_off()
            if int(self.dut.rsv_return.value) or int(self.dut.local_return_valid.value):
                self.errors.append(f"credit returned in reset at cycle {self.cycle}")
        self.dut.rst_n.value = 1
        self.dut.port_en.value = 1

    def _check_ports_off(self):
        if int(self.dut.rvalid.value) or int(self.dut.bvalid.value):
            self.errors.append(f"valid high with port_en low at cycle {self.cycle}")

    def _idle_inputs(self):
        d = self.dut
        d.append_valid.value = 0
        d.append_token.value = 0
        d.append_id.value = 0
        d.append_write.value = 0
        d.append_len.value = 0
        d.append_axi_len.value = 0
        d.append_reserve.value = 0
        d.beat_valid.value = 0
        d.beat_tag.value = 0
        d.beat_index.value = 0
        d.beat_data.value = 0
        d.cpl_valid.value = 0
        d.cpl_token.value = 0
        d.cpl_code.value = 0
        d.cpl_prio.value = 0
        d.rready.value = 0
        d.bready.value = 0

    # Requests
    def random_request(self, ids, p_write=0.3, p_local=0.1, p_abort=0.1, p_remote=0.05,
                       max_delay=40, beats=(1, 2, 3, 4)):
        rng = self.rng
        axi_id = rng.choice(ids)
        write = rng.random() < p_write
        nbeats = 1 if write else rng.choice(beats)
        delay = rng.randint(0, max_delay)
        if rng.random() < p_local:
            code = rng.choice([ERR_UNSUPPORTED, ERR_DECODE, ERR_DEST_FAILED, ERR_TAGS_QUARANTINED])
            axi_len = nbeats - 1
            if code == ERR_UNSUPPORTED and not write and rng.random() < 0.3:
                axi_len = rng.randint(4, 15)
                nbeats = axi_len + 1
            return Request(axi_id, write, nbeats, True, SRC_LOCAL, code,
                           0 if rng.random() < 0.5 else delay, axi_len)
        if rng.random() < p_abort:
            if rng.random() < 0.3:
                return Request(axi_id, write, nbeats, False, SRC_TX_ABORT, ERR_NOT_SENT,
                               max(1, delay))
            if write:
                code = rng.choice([ERR_WRITE_UNKNOWN, ERR_DEST_ABORT_WRITE_UNKNOWN, ERR_NOT_SENT])
                return Request(axi_id, True, 1, False, SRC_LANE1, code, max(1, delay))
            code = rng.choice([ERR_READ_TIMEOUT, ERR_DEST_ABORT_READ, ERR_NOT_SENT])
            return Request(axi_id, False, nbeats, False, SRC_LANE0, code, max(1, delay))
        if rng.random() < p_remote:
            code = rng.choice([ERR_REMOTE_SLVERR, ERR_REMOTE_DECERR, ERR_REMOTE_TIMEOUT])
        else:
            code = ERR_NONE
        return Request(axi_id, write, nbeats, False, SRC_MATCH, code,
                       max(MIN_DATA_DELAY, delay))

    def submit(self, req):
        self.append_q.append(req)
        return req

    # One clock cycle
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for monitor in self.monitors:
            monitor()
        try:
            self._cycle()
        except ModelError as err:
            self.errors.append(f"cycle {self.cycle}: {err}")
            raise

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        for _ in range(limit):
            if self.quiet():
                break
            await self.step()
        else:
            raise ModelError(f"not drained after {limit} cycles: {len(self.model.tokens)} tokens "
                             f"in flight, {len(self.append_q)} waiting")
        await self.run(8)
        self.check_idle()

    def quiet(self):
        return (not self.append_q and self.model.idle() and not any(self.pending)
                and not self.match_msgs and self.match_cur is None)

    def check_idle(self):
        d = self.dut
        if int(d.rob_busy.value):
            raise ModelError("rob_busy high with nothing in flight")
        if self.rsv_credits != NUM_SLOTS:
            raise ModelError(f"{self.rsv_credits} read slot credits after drain")
        if self.local_free != (1 << NUM_LOCAL) - 1:
            raise ModelError(f"local tokens missing after drain: {self.local_free:#x}")
        if self.errors:
            raise ModelError(self.errors[0])

    def _returns(self):
        """Credits that the buffer returns in this cycle, added at the coming edge."""
        d = self.dut
        rsv = 0
        local = 0
        if int(d.rsv_return.value):
            if not self.rsv_released:
                raise ModelError("read slot returned with no reserved beat taken")
            age = self.cycle - self.rsv_released.popleft()
            if age < RSV_RETURN_MIN:
                raise ModelError(f"read slot returned {age} cycles after its beat")
            rsv = 1
            self.rsv_return_cycles.append(self.cycle)
        if self.rsv_released and self.cycle - self.rsv_released[0] > RETURN_LATENCY:
            raise ModelError("read slot reservation not returned")
        lanes = int(d.local_return_valid.value)
        # The index of an idle lane may be unknown, so each lane is read alone
        indexes = str(d.local_return_index.value)[::-1]
        tokens = []
        for lane in range(2):
            if not (lanes >> lane) & 1:
                continue
            index = int(indexes[LOCAL_W * lane:LOCAL_W * (lane + 1)][::-1], 2)
            token = NUM_TAGS + index
            if token not in self.local_finished:
                raise ModelError(f"local token {token} returned on lane {lane} while not finished")
            finish, write = self.local_finished.pop(token)
            if write != bool(lane):
                raise ModelError(f"local token {token} returned on lane {lane}")
            if self.cycle - finish < 1:
                raise ModelError(f"local token {token} returned in the cycle it finished")
            local |= 1 << index
            tokens.append(token)
        if lanes:
            self.local_return_cycles.append((self.cycle, lanes, tokens))
        for token, (finish, _) in self.local_finished.items():
            if self.cycle - finish > RETURN_LATENCY:
                raise ModelError(f"local token {token} not returned")
        return rsv, local

    def _cycle(self):
        d = self.dut
        m = self.model

        # Return done from the previous cycle
        if int(d.ret_valid.value):
            tag = int(d.ret_tag.value)
            finish = m.return_done(tag)
            if self.cycle - finish > RETURN_LATENCY:
                raise ModelError(f"return done for tag {tag} {self.cycle - finish} cycles late")
            self.free_tags.append(tag)
        for tag, finish in m.returns_owed.items():
            if self.cycle - finish > RETURN_LATENCY:
                raise ModelError(f"return done for tag {tag} missing")

        # Credits back from the buffer, never more than the model has released
        rsv_back, local_back = self._returns()
        if self.rsv_credits > NUM_SLOTS - m.reserved:
            raise ModelError(f"{self.rsv_credits} read slot credits, above "
                             f"{NUM_SLOTS - m.reserved}")

        # AXI R and B, accepted at the coming edge
        if self.ready_fn is None:
            rready = self.rng.random() < self.p_rready
            bready = self.rng.random() < self.p_bready
        else:
            rready, bready = self.ready_fn(self.cycle)
        d.rready.value = int(rready)
        d.bready.value = int(bready)
        if rready and int(d.rvalid.value):
            tok = m.r_beat(int(d.rid.value), int(d.rdata.value), int(d.rresp.value),
                           int(d.ruser.value), int(d.rlast.value), self.cycle)
            self.r_accept_cycles.append(self.cycle)
            if tok.reserve:
                self.rsv_released.append(self.cycle)
            if tok.finish_cycle is not None:
                self._finished(tok)
        if bready and int(d.bvalid.value):
            tok = m.b_resp(int(d.bid.value), int(d.bresp.value), int(d.buser.value), self.cycle)
            self.b_accept_cycles.append(self.cycle)
            self._finished(tok)

        # Completions and the matcher
        cpl = [None] * NUM_SRC
        appended = self._append(cpl)
        self.rsv_credits += rsv_back
        self.local_free |= local_back
        for src in range(NUM_SRC):
            if cpl[src] is None:
                cpl[src] = self._pick_completion(src)
        beat = self._matcher(cpl)
        if beat is None:
            d.beat_valid.value = 0
        else:
            tag, index, data = beat
            m.data_beat(tag, index, data)
            d.beat_valid.value = 1
            d.beat_tag.value = tag
            d.beat_index.value = index
            d.beat_data.value = data

        valid = 0
        tokens = 0
        codes = 0
        prios = 0
        for src, item in enumerate(cpl):
            if item is None:
                continue
            req = item
            prio = src in (SRC_LANE0, SRC_LANE1, SRC_TX_ABORT)
            m.complete(req.token, req.code, prio, self.cycle)
            req.complete_cycle = self.cycle
            valid |= 1 << src
            tokens |= req.token << (TOKEN_W * src)
            codes |= req.code << (4 * src)
            prios |= int(prio) << src
        d.cpl_valid.value = valid
        d.cpl_token.value = tokens
        d.cpl_code.value = codes
        d.cpl_prio.value = prios

        if not appended:
            d.append_valid.value = 0

    def _finished(self, tok):
        req = self.live.pop(tok.token)
        req.finish_cycle = self.cycle
        if req.local:
            self.local_finished[tok.token] = (self.cycle, req.write)

    def _append(self, cpl):
        d = self.dut
        if not self.append_q or (self.append_gate is not None and not self.append_gate()):
            return False
        req = self.append_q[0]
        if req.local:
            if not self.local_free:
                return False
            index = (self.local_free & -self.local_free).bit_length() - 1
            token = NUM_TAGS + index
            if token in self.live:
                raise ModelError(f"local token {token} handed out while in use")
            self.local_free &= ~(1 << index)
        else:
            if not self.free_tags or (req.reserve and self.rsv_credits < req.beats):
                return False
            token = self.free_tags.popleft()
            if req.reserve:
                self.rsv_credits -= req.beats
        self.append_q.popleft()
        req.token = token
        req.append_cycle = self.cycle
        self.live[token] = req
        self.model.append(token, req.axi_id, req.write, req.beats, req.reserve, self.cycle)
        d.append_valid.value = 1
        d.append_token.value = token
        d.append_id.value = req.axi_id
        d.append_write.value = int(req.write)
        d.append_len.value = min(req.axi_len, 3)
        d.append_axi_len.value = req.axi_len
        d.append_reserve.value = int(req.reserve)
        if req.delay is None:
            return True
        self._schedule(req, self.cycle + req.delay, cpl)
        return True

    def release(self, req):
        """Schedule a request that was appended without a completion time."""
        if req.source == SRC_MATCH:
            self.match_msgs.append((self.cycle, req))
        else:
            self.pending[req.source].append((self.cycle, req))

    def _schedule(self, req, due, cpl):
        if req.source == SRC_LOCAL and req.delay == 0:
            cpl[SRC_LOCAL] = req
        elif req.source == SRC_MATCH:
            self.match_msgs.append((due, req))
        else:
            self.pending[req.source].append((due, req))

    def _pick_completion(self, src):
        if src == SRC_MATCH:
            return None
        ready = [i for i, (due, _) in enumerate(self.pending[src]) if due <= self.cycle]
        if not ready:
            return None
        index = self.rng.choice(ready)
        return self.pending[src].pop(index)[1]

    def _matcher(self, cpl):
        # One message at a time, like the matcher: data beats in order, then the
        # completion with the last beat or a cycle after it.
        if self.match_cur is None:
            ready = [i for i, (due, _) in enumerate(self.match_msgs) if due <= self.cycle]
            if not ready:
                return None
            index = ready[0] if self.match_in_order else self.rng.choice(ready[:4])
            _, req = self.match_msgs[index]
            del self.match_msgs[index]
            has_data = not req.write and req.code == ERR_NONE
            with_last = self.match_with_last
            if with_last is None:
                with_last = self.rng.random() < 0.5
            self.match_cur = [req, 0 if has_data else req.beats, with_last]
        req, next_beat, with_last = self.match_cur
        if next_beat < req.beats:
            data = self.rng.getrandbits(DATA_W)
            self.match_cur[1] += 1
            if self.match_cur[1] == req.beats and with_last:
                cpl[SRC_MATCH] = req
                self.match_cur = None
            return (req.token, next_beat, data)
        cpl[SRC_MATCH] = req
        self.match_cur = None
        return None

    async def check_local_pool(self):
        """Every local token must be free again: take all of them in a row."""
        seen = set()
        p_rready, p_bready = self.p_rready, self.p_bready
        self.p_rready = 0.0
        for _ in range(NUM_LOCAL):
            req = self.submit(Request(self.rng.randrange(4), False, 1, True, SRC_LOCAL,
                                      ERR_DECODE, 0))
            await self.step()
            if req.token is None:
                raise ModelError("local token not available")
            seen.add(req.token)
        if seen != set(range(NUM_TAGS, NUM_TAGS + NUM_LOCAL)):
            raise ModelError("local free list lost tokens")
        self.p_rready = p_rready
        await self.drain()
        self.p_bready = p_bready
