"""Environment additions for the timeout, quarantine, health and drain tests."""

from collections import deque
from dataclasses import replace

from cocotb.triggers import RisingEdge

from atl_defs import NUM_TAGS, DestState, ErrCode, Header, LinkState, MsgType, Verdict
from atl_env import Env
from atl_link_model import Message
from atl_model import RequesterModel
from atl_remote_node import RemoteNode

TIMEOUT_CODES = frozenset({ErrCode.READ_TIMEOUT, ErrCode.WRITE_UNKNOWN})
WALK_CODES = frozenset({ErrCode.DEST_ABORT_READ, ErrCode.DEST_ABORT_WRITE_UNKNOWN})
QUARANTINE_CODES = TIMEOUT_CODES | WALK_CODES

# A request accepted this close to a failure may still sit in the ingress
# pipeline, where allocation looks up the health again
PIPELINE_CYCLES = 32


class FaultModel(RequesterModel):
    """The reference model with the outcomes that only a race at the ports can decide.

    A destination that has answered its drain marker turns HEALTHY once its
    release walk is done, which the ports do not show to the cycle, so a
    request to it may complete with DEST_FAILED or go on the link. A late
    response to a tag whose release walk may already have run is either late
    or a duplicate.
    """

    def __init__(self, config):
        super().__init__(config)
        self.settling = set()
        self.aw_cycles = {}
        self.transmit_hooks = []
        self.completion_hooks = []
        self.response_hooks = []

    def reset(self, cycle):
        super().reset(cycle)
        self.settling = set()
        self.aw_cycles = {}

    def accept(self, *args, **kwargs):
        request = super().accept(*args, **kwargs)
        request.either_local = False
        request.aw_cycle = request.accept_cycle
        if request.write:
            queue = self.aw_cycles.get(request.axi_id)
            if queue:
                request.aw_cycle = queue.popleft()
        if request.local_codes == frozenset({ErrCode.DEST_FAILED}) and request.dest in self.settling:
            request.link = True
            request.either_local = True
            self.counters["local_dest_failed"].low -= 1
            self.unsent.append(request)
        return request

    def allow_local(self, request):
        """Let a request that was not sent yet complete with DEST_FAILED instead."""
        if request.link and request.send_cycle is None and not request.either_local:
            request.either_local = True
            self.counters["local_dest_failed"].high += 1

    def on_transmit(self, header, data_beats, cycle):
        request = super().on_transmit(header, data_beats, cycle)
        if request.either_local:
            request.either_local = False
            self.counters["local_dest_failed"].high -= 1
        for hook in self.transmit_hooks:
            hook(request, header, cycle)
        return request

    def judge(self, header, cycle, fits=True, broken=False):
        verdicts = super().judge(header, cycle, fits, broken)
        entry = self.tags[header.tag]
        if verdicts == {Verdict.LATE} and entry.releasable:
            return {Verdict.LATE, Verdict.DUPLICATE}
        return verdicts

    def on_response(self, header, data_beats, cycle, fits=None):
        verdicts = super().on_response(header, data_beats, cycle, fits)
        for hook in self.response_hooks:
            hook(header, verdicts, cycle)
        return verdicts

    def expected_codes(self, request, cycle):
        codes = super().expected_codes(request, cycle)
        if getattr(request, "either_local", False) and request.send_cycle is None:
            codes.add(ErrCode.DEST_FAILED)
        return codes

    def on_completion(self, write, axi_id, code, resp, data_beats, cycle):
        queue = self.order.get((write, axi_id))
        head = queue[0] if queue else None
        if head is not None and getattr(head, "either_local", False) and head.send_cycle is None:
            head.either_local = False
            if code == ErrCode.DEST_FAILED:
                head.link = False
                head.local_codes = frozenset({ErrCode.DEST_FAILED})
                if head in self.unsent:
                    self.unsent.remove(head)
                self.counters["local_dest_failed"].low += 1
            else:
                self.counters["local_dest_failed"].high -= 1
        request = super().on_completion(write, axi_id, code, resp, data_beats, cycle)
        for hook in self.completion_hooks:
            hook(request, cycle)
        return request

    def drain_answered(self, dest):
        super().drain_answered(dest)
        self.settling.add(dest)

    def drain_done(self, dest, cycle):
        super().drain_done(dest, cycle)
        self.settling.discard(dest)


class FaultRemote(RemoteNode):
    """Remote nodes that also log every request, answer drain markers on demand and hold chosen responses."""

    def __init__(self, env, rng):
        super().__init__(env, rng)
        self.sent = []
        self.marker_latency = {}
        self.held_answers = {}
        self.hold_filter = None
        self.hooks = []

    def on_request(self, message, cycle):
        header = message.header
        self.sent.append((cycle, header))
        for hook in self.hooks:
            hook(header, cycle)

        if header.mtype == MsgType.DRAIN_MARKER and header.dst in self.marker_latency:
            self.requests_seen += 1
            answer = Header(mtype=MsgType.DRAIN_ANSWER, tag=header.tag, gen=header.gen, session=header.session,
                            src=header.dst, dst=header.src, marker=header.marker)
            response = Message(answer, [(0, 0)], 1, note="drain answer")
            latency = self.marker_latency[header.dst]
            if latency is None:
                self.held_answers.setdefault(header.dst, []).append(response)
            else:
                self.post_after(response, cycle + latency)
            return

        if self.hold_filter is not None and header.mtype != MsgType.DRAIN_MARKER and self.hold_filter(header):
            dest = header.dst
            own = self.behavior.get(dest)
            self.behavior[dest] = replace(self.behavior_of(dest), silent=True)
            try:
                super().on_request(message, cycle)
            finally:
                if own is None:
                    del self.behavior[dest]
                else:
                    self.behavior[dest] = own
            return

        super().on_request(message, cycle)

    def post_after(self, response, due):
        # Keeps VC 1 order behind everything this destination already has scheduled
        dest = response.header.src
        due = max(due, self.last_release.get(dest, 0))
        self.last_release[dest] = due
        self.inject(response, due)

    def held_response(self, dest, tag):
        for response in self.held.get(dest, []):
            if response.header.tag == tag:
                return response
        return None

    def release_tag(self, dest, tag, cycle):
        response = self.held_response(dest, tag)
        if response is None:
            return False
        self.held[dest].remove(response)
        self.inject(response, cycle)
        return True

    def release_answers(self, dest, cycle):
        for index, response in enumerate(self.held_answers.pop(dest, [])):
            self.inject(response, cycle + index)

    def requests_to(self, dest):
        return [(cycle, header) for cycle, header in self.sent
                if header.dst == dest and header.mtype in (MsgType.RD_REQ, MsgType.WR_REQ)]

    def clear(self):
        self.schedule = []
        self.held = {}
        self.held_answers = {}
        self.last_release = {}


class FaultEnv(Env):
    """The shared environment with the fault model, the fault remote and a quarantine watch at the link."""

    def __init__(self, dut, seed=1, tx_depth=(64, 64)):
        super().__init__(dut, seed, tx_depth)
        self.model = FaultModel(self.model.cfg)
        self.remote = FaultRemote(self, self.rng)
        self.remote.hooks.append(self.watch_transmit)
        self.model.completion_hooks.append(self.watch_completion)
        self.model.response_hooks.append(self.watch_response)
        self.watched = {}
        self.watch_violations = 0
        self.findings = []

        sample = self.axi.sample

        def sample_with_aw(cycle):
            dut = self.dut
            if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                self.model.aw_cycles.setdefault(int(dut.s_axi_awid.value), deque()).append(cycle)
            sample(cycle)

        self.axi.sample = sample_with_aw

    def reg(self, name):
        return self.regs[name]

    def expect(self, holds, message):
        """A register or outcome check that lets the test go on, so that later checks still run."""
        if not holds:
            self.log.error("cycle %d: %s", self.cycle, message)
            self.findings.append(message)
        return holds

    def check_findings(self):
        assert not self.findings, f"{len(self.findings)} checks failed, first: {self.findings[0]}"

    async def reset(self, *args, **kwargs):
        # The link leaves its low-power state with the reset, so that the
        # block never leaves reset with lp_ack already high
        self.link.lp_ack = 0
        self.link.lp_counter = 0
        self.dut.lp_ack.value = 0
        await super().reset(*args, **kwargs)
        self.remote.clear()
        self.watched = {}

    # Quarantine watch at the link

    def watch_completion(self, request, cycle):
        if request.tag is None or request.code not in QUARANTINE_CODES:
            return
        if self.model.tags[request.tag].state == LinkState.QUARANTINED:
            self.watched[request.tag] = request

    def watch_response(self, header, verdicts, cycle):
        if verdicts == {Verdict.LATE}:
            self.watched.pop(header.tag, None)

    def watch_transmit(self, header, cycle):
        if header.mtype not in (MsgType.RD_REQ, MsgType.WR_REQ):
            return
        request = self.watched.get(header.tag)
        if request is None:
            return
        if self.model.tags[header.tag].releasable:
            self.watched.pop(header.tag)
            return
        self.watch_violations += 1
        self.fail(f"tag {header.tag} sent while quarantined (request {request.serial} to "
                  f"{request.dest:#x} completed {ErrCode(request.code).name} at cycle {request.complete_cycle})")

    def drain_done(self, dest):
        self.model.drain_done(dest, self.cycle)
        for tag in [tag for tag, request in self.watched.items() if self.model.tags[tag].state == LinkState.FREE]:
            self.watched.pop(tag)

    # Registers

    async def tag_count(self):
        value = await self.read_reg("TAG_COUNT")
        return value & 0x3FF, (value >> 16) & 0x3FF

    async def settle_tags(self, quarantined=0, limit=2000):
        """Waits until TAG_COUNT shows every tag free but the quarantined ones; returns the cycles taken."""
        start = self.cycle
        while self.cycle - start < limit:
            free, held = await self.tag_count()
            if free == NUM_TAGS - quarantined and held == quarantined:
                return self.cycle - start
            await self.cycles(8)
        return None

    async def counter(self, name):
        return await self.read_reg(name)

    async def read_log(self):
        records = []
        count = (await self.read_reg("LOG_STATUS")) & self.reg("LOG_STATUS_COUNT_MASK")
        for _ in range(count):
            info = await self.read_reg("LOG_INFO")
            dest = await self.read_reg("LOG_DEST")
            low = await self.read_reg("LOG_ADDR_LO")
            high = await self.read_reg("LOG_ADDR_HI")
            records.append({
                "code": (info & self.reg("LOG_INFO_CODE_MASK")) >> self.reg("LOG_INFO_CODE_SHIFT"),
                "gen": (info & self.reg("LOG_INFO_GEN_MASK")) >> self.reg("LOG_INFO_GEN_SHIFT"),
                "tag": (info & self.reg("LOG_INFO_TAG_MASK")) >> self.reg("LOG_INFO_TAG_SHIFT"),
                "id": (info & self.reg("LOG_INFO_ID_MASK")) >> self.reg("LOG_INFO_ID_SHIFT"),
                "dest": dest & self.reg("LOG_DEST_DEST_MASK"),
                "addr": (high << 32) | low,
            })
            await self.write_reg("LOG_POP", 1)
        return records

    async def int_status(self):
        return await self.read_reg("INT_STATUS")

    # Health commands

    async def force_fail(self, dest):
        """Force FAILED through the command register; returns the cycle the write started."""
        start = self.cycle
        for request in list(self.model.unsent):
            if request.dest == dest and start - request.accept_cycle <= PIPELINE_CYCLES:
                self.model.allow_local(request)
        self.model.force_fail(dest, start)
        accepted = await self.dest_command(dest, self.reg("HCMD_FORCE_FAIL"))
        if not accepted:
            self.fail(f"FORCE_FAIL of {dest:#x} refused")
        return start

    async def start_drain(self, dest):
        previous = self.model.dests[dest].state
        self.model.set_dest_state(dest, DestState.DRAINING, self.cycle)
        accepted = await self.dest_command(dest, self.reg("HCMD_START_DRAIN"))
        if not accepted:
            self.model.set_dest_state(dest, previous, self.cycle)
        return accepted

    async def wait_walk(self, dest, limit=400):
        for _ in range(limit):
            state, strikes, walking = await self.dest_status(dest)
            if not walking:
                return state, strikes
        self.fail(f"walk of {dest:#x} still busy")
        return state, strikes

    async def wait_state(self, dest, wanted, limit=5000):
        """Polls DEST_STATUS until the state is reached; returns the cycle or None."""
        start = self.cycle
        while self.cycle - start < limit and not self.errors:
            state, _, _ = await self.dest_status(dest)
            if state == wanted:
                return self.cycle
        return None

    async def wait_drained(self, dest, limit=5000):
        seen = await self.wait_state(dest, DestState.HEALTHY, limit)
        if seen is None:
            self.fail(f"destination {dest:#x} did not return to HEALTHY after its drain")
        else:
            self.drain_done(dest)
        return seen

    # Traffic

    def quiet(self):
        return (not self.model.outstanding() and self.axi.idle() and not self.axi.aw_accepted
                and not self.axi.w_bursts)

    async def until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit):
        start = self.cycle
        while not condition():
            if self.cycle - start >= limit or self.errors:
                return False
            await RisingEdge(self.dut.clk)
        return True

    async def stream(self, ids, windows, stop, write_share=0.25, depth=4, address=None):
        """Keeps the AR queue (and some writes) topped up until stop() holds."""
        count = 0
        while not stop() and not self.errors:
            while self.axi.ar.count() < depth:
                window = windows[count % len(windows)]
                self.axi.read(ids[count % len(ids)], address(window, count) if address else self.address(window))
                count += 1
            if self.rng.random() < write_share and self.axi.aw.count() < 2:
                window = self.rng.choice(windows)
                self.axi.write(self.rng.choice(ids), self.address(window))
            await RisingEdge(self.dut.clk)
        return count

    def history_of(self, dest=None, codes=None, since=0):
        return [request for request in self.model.history
                if (dest is None or request.dest == dest) and (codes is None or request.code in codes)
                and request.serial > since]

    def code_counts(self, since=0):
        counts = {}
        for request in self.model.history:
            if request.serial > since:
                counts[request.code] = counts.get(request.code, 0) + 1
        return counts

    def sent_requests(self):
        return [request for queue in self.model.order.values() for request in queue if request.send_cycle is not None]


def all_tags_free(free, quarantined):
    return free == NUM_TAGS and quarantined == 0
